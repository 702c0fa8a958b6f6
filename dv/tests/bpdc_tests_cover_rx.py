# =============================================================================
# bpdc_tests_cover_rx.py : top-level tests of receive-side corner cases
# =============================================================================

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests import PHC_ADD, Bench, host_frame, read_host_frame

HRX_FRAMES = 32
HRX_BEATS = 2048


# =============================================================================
# Helpers
# =============================================================================

def udp_offset(station):
    ip_start = 18 if station.vlan is not None else 14
    return ip_start + (40 if station.ipv6 else 20)


def zero_udp_checksum(station, frame):
    raw = bytearray(frame)
    offset = udp_offset(station)
    raw[offset + 6:offset + 8] = bytes(2)
    return bytes(raw)


def set_shape(station, shape):
    """0 IPv4, 1 IPv6, 2 IPv4 with a VLAN tag, 3 IPv6 with a VLAN tag."""
    station.ipv6 = shape in (1, 3)
    station.vlan = 200 + station.stream if shape >= 2 else None


def step_phc(env, bench, step_ns):
    env.write(Reg.PHC_SEC_HI, 0)
    env.write(Reg.PHC_SEC_LO, step_ns // bm.NS_PER_SEC)
    env.write(Reg.PHC_NS, step_ns % bm.NS_PER_SEC)
    env.write(Reg.PHC_CMD, PHC_ADD)
    bench.phc.step(env.bridge.cycle_of_last_access + 8, step_ns)
    env.wait(16)


def rt_segments(bench, slot):
    """Segments of slot per destination in the capture, by segment index."""
    seen = {}
    for index, packets in bench.observed().items():
        for cycle, decoded, header, payload, plain in packets:
            segment = bm.SegmentHeader.unpack(plain[bm.THDR_BYTES:])
            if bench.slot_from_header(segment) == slot:
                seen.setdefault(index, []).append(segment.seg_index)
    return seen


# =============================================================================
# Receive parser
# =============================================================================

def test_rx_udp_zero(env):
    """A zero UDP checksum field means none over IPv4 and passes, with or
    without a VLAN tag. Over IPv6 it fails and counts CNT_RX_UDP_CSUM."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    bench.send_slot(first)
    slot = first + 1
    bench.advance_ns(bench.mapping().slot_time(slot) + 1_000)
    for station in bench.stations:
        set_shape(station, station.stream % 4)
        packet = station.packet([bench.slot_record(station, slot)])
        env.bridge.rx(zero_udp_checksum(station, station.frame(packet)))
        if station.ipv6:
            bench.model.count("rx_udp_csum")
        else:
            bench.on_wire(station, packet)
    for station in bench.stations:
        set_shape(station, 0)
    bench.send_slot(first + 2)
    bench.end_slot(first + 3)
    bench.compare()
    bench.check_counters(["rx_udp_csum", "rx_ip4_csum", "rx_malformed", "rxt_accept"])
    bench.check_traffic_counters()


def test_rx_trailer(env):
    """Ethernet padding behind the UDP datagram, 0 to 15 bytes, for each of
    the four header forms. The UDP length ends the payload, so every record
    is placed."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    for round_index in range(4):
        slot = first + round_index
        bench.advance_ns(bench.mapping().slot_time(slot) + 1_000)
        for station in bench.stations:
            set_shape(station, station.stream % 4)
            trailer = (station.stream // 4 + 4 * round_index) % 16
            packet = station.packet([bench.slot_record(station, slot)])
            filler = bytes((0xA5 + k) & 0xFF for k in range(trailer))
            env.bridge.rx(station.frame(packet) + filler)
            bench.on_wire(station, packet)
    bench.end_slot(first + 4)
    bench.compare()
    bench.check_counters(["rx_udp_csum", "rx_ip4_csum", "rx_malformed", "rxt_accept"])
    bench.check_traffic_counters()


def test_rx_mac_cut(env):
    """Short MAC resets inside long host frames at several beat phases. A
    frame cut on the core side is closed with good clear and never reaches
    the host queue, every frame sent after a reset arrives whole, and the
    transport runs on."""
    bench = Bench(env)
    bench.bring_up()
    trials_from = bench.first_slot()

    def run(cycles):
        bench.advance_to(env.bridge.cycle + cycles)

    for trial in range(12):
        long_frame = host_frame(bench, 1200, index=trial)
        env.bridge.rx(long_frame, gap=0)
        env.bridge.rx(host_frame(bench, 300, index=50 + trial), gap=0)
        run(60 + 7 * trial)
        env.bridge.reset("mac", 1 + trial % 3)
        run(400)
        after = host_frame(bench, 100 + trial, index=100 + trial)
        env.bridge.rx(after)
        run(300)
        got = []
        while True:
            frame = read_host_frame(env)
            if frame is None:
                break
            got.append(frame[0])
        env.check(long_frame not in got, f"trial {trial}: cut host frame not delivered")
        env.check(after in got, f"trial {trial}: host frame after the reset delivered whole")
    env.expect_eq(env.read(Reg.HRX_STATUS), (0, 0), "host queue empty")

    # The resets also cut the block's own frames of these slots
    first = bench.first_slot() + 1
    for slot in range(first, first + 2):
        bench.send_slot(slot)
    bench.end_slot(first + 2)
    bench.compare(skip_slots=range(trials_from, first), exact_seq=False)


# =============================================================================
# Host receive queue
# =============================================================================

def fill_host_queue(env, bench, frames, what):
    """Send frames back to back without reading. Returns the frames that
    must be queued: those that fit the descriptor FIFO and the data RAM in
    arrival order."""
    beats = 0
    kept = []
    for frame in frames:
        env.bridge.rx(frame)
        need = -(-len(frame) // 8)
        if len(kept) < HRX_FRAMES and beats + need <= HRX_BEATS:
            kept.append(frame)
            beats += need
            bench.model.count("rx_host")
        else:
            bench.model.count("rx_host")
            bench.model.count("rx_host_drop")
    # 0.8 ns a byte on the wire, with preamble, FCS and gap
    env.wait(2_000 + sum(int((len(frame) + 24) * 0.4) for frame in frames))
    env.log(f"{what}: {len(frames)} sent, {len(kept)} fit")
    return kept


def drain_host_queue(env, kept, what):
    for index, frame in enumerate(kept):
        got = read_host_frame(env)
        if not env.check(got is not None, f"{what}: frame {index} queued"):
            return
        env.check(got[0] == frame, f"{what}: frame {index} contents")
    env.expect_eq(env.read(Reg.HRX_STATUS), (0, 0), f"{what}: queue empty after the drain")


def test_host_rx_full(env):
    """33 short host frames with no read between them fill the descriptor
    FIFO, and the last is dropped and counted. Eleven 1,500-byte frames
    overrun the 16 KiB data RAM, and the eleventh is dropped. After each
    drain a new frame is queued again."""
    bench = Bench(env)
    bench.network()
    bench.set_phc()
    env.write(Reg.IRQ_ENABLE, 1 << bm.IRQ_BITS["host_rx"])

    short = [host_frame(bench, 64, index=k) for k in range(HRX_FRAMES + 1)]
    kept = fill_host_queue(env, bench, short, "descriptors")
    env.expect_eq(len(kept), HRX_FRAMES, "descriptors: frames that fit")
    bench.check_counters(["rx_host", "rx_host_drop"])
    env.check(any(level for level, _ in env.bridge.irq), "host receive interrupt raised")
    drain_host_queue(env, kept, "descriptors")

    long = [host_frame(bench, 1500, index=40 + k) for k in range(11)]
    kept = fill_host_queue(env, bench, long, "data RAM")
    env.expect_eq(len(kept), 10, "data RAM: frames that fit")
    bench.check_counters(["rx_host", "rx_host_drop"])
    drain_host_queue(env, kept, "data RAM")

    last = host_frame(bench, 1500, index=60)
    kept = fill_host_queue(env, bench, [last], "after the drain")
    drain_host_queue(env, kept, "after the drain")
    bench.check_counters(["rx_host", "rx_host_drop", "rx_other", "rx_malformed"])


# =============================================================================
# Crypto
# =============================================================================

def test_sealed_short_runs(env):
    """Runs of sealed packets back to back on the wire: packets cut short
    of their header length after 2 to 9 ciphertext blocks, which fail as bad
    frames, then whole one-record packets of every station, each run with
    no idle beat between frames. Every whole packet opens and its record is
    placed."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    for round_index in range(3):
        slot = first + round_index
        bench.advance_ns(mapping.slot_time(slot) + 1_000)
        for blocks in range(2, 10):
            station = bench.stations[(blocks + round_index) % len(bench.stations)]
            whole = station.packet([bench.slot_record(station, slot + 20, seed=blocks)],
                                   seq=0x4000_0000 + 16 * round_index + blocks)
            cut = whole[:bm.THDR_BYTES + 16 * blocks] + whole[-bm.TAG_BYTES:]
            env.bridge.rx(station.frame(cut), gap=0)
            bench.on_wire(station, cut)
        for station in bench.stations:
            packet = station.packet([bench.slot_record(station, slot)])
            env.bridge.rx(station.frame(packet), gap=0)
            bench.on_wire(station, packet)
    bench.end_slot(first + 3)
    bench.compare()
    bench.check_counters(["cr_bad_frame", "cr_data", "cr_auth_fail", "rxt_accept"])
    bench.check_traffic_counters()


# =============================================================================
# Timer wheel and aligner
# =============================================================================

def test_rt_far_deadline(env):
    """A real-time deadline seven and a half periods after the slot time,
    so each real-time close lies many slots ahead of the newest slot."""
    bench = Bench(env, deadline_ns=150_000, horizon_ns=200_000, future_ns=20_000,
                  offnom_ns=2_000)
    bench.bring_up()
    first = bench.first_slot() + 1
    for slot in range(first, first + 4):
        bench.send_slot(slot, [s for s in range(len(bench.stations)) if (s + slot) % 5])
    bench.end_slot(first + 4)
    bench.compare()
    bench.check_counters(["al_rt_close", "al_records", "sb_held", "sb_extrap", "sb_nodata",
                          "rxt_accept"])


def test_stale_close(env):
    """ALIGN_EN cleared while two slots still hold records for their
    settled close, the PHC moved ahead by a whole ring while it is off,
    then set again once STATUS.ALIGN_SWEEP has cleared, so the first
    real-time close of the restart lands on a position that held records
    before the stop. The sweep has released them, the first slots get
    substitutes from the anchors, and the block runs on."""
    bench = Bench(env)
    bench.bring_up()
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    for slot in range(first, first + 3):
        bench.send_slot(slot)
    bench.advance_ns(mapping.slot_time(first + 2) + bench.deadline_ns + 6_000)
    env.check(bench.now_ns() < mapping.slot_time(first + 1) + bench.horizon_ns,
              "records of two slots still held at the stop")
    bench.control(align=False)

    # The new start slot is first + 33, whose ring position is first + 1's
    target = mapping.slot_time(first + 32) + bench.deadline_ns + 2_000
    step_phc(env, bench, int(target - bench.now_ns()))
    bench.control()
    start = bench.first_slot()
    env.expect_eq(start % bm.RING_SLOTS, (first + 1) % bm.RING_SLOTS,
                  "start slot on a position that held records")
    for slot in range(start + 2, start + 5):
        bench.send_slot(slot)
    bench.end_slot(start + 5)
    bench.compare()
    bench.check_counters(["al_rt_close", "al_records", "al_future", "al_past", "sb_held",
                          "sb_extrap", "sb_nodata", "rxt_accept"])


def test_close_backlog(env):
    """One stream. A forward PHC step of four periods just after a record
    of slot k is placed makes the real-time closes of k to k + 3 due at
    once, so the job of k, which reads the record, is followed by the job
    of k + 1, which reads it again as the anchor. A second step makes
    both kinds 32 periods overdue, so each tracker restarts at the slot the
    timer wheel chapter gives and closes only its last 32 due slots. The
    slots after the backlogs are compared with the model."""
    bench = Bench(env, streams=1)
    bench.bring_up()
    model = bench.model
    mapping = bench.mapping()
    period = mapping.period
    skipped = set()

    def drain():
        before = set(bench.expected)
        bench.advance_to(env.bridge.cycle + 3_000)
        skipped.update(set(bench.expected) - before)

    # Short step with a record just placed
    k = bench.first_slot() + 2
    bench.send_slot(k)
    bench.advance_ns(mapping.slot_time(k) + 4_000)
    step_phc(env, bench, int(4 * period))
    drain()
    first = model.rt_next + 1
    for slot in range(first, first + 2):
        bench.send_slot(slot)
    bench.end_slot(first + 1)

    # Long step: the real-time boundary falls 5 us into a period and the
    # settled one 15 us, so both restart slots are clear of rounding
    x = model.rt_next + 2
    target = mapping.slot_time(x) + bench.deadline_ns + 32 * period + 5_000
    step_phc(env, bench, int(target - bench.now_ns() - 200))
    landed = bench.now_ns()
    rt_restart = mapping.slot_of(int(landed - bench.deadline_ns - 32 * period)) + 1
    st_restart = mapping.slot_of(int(landed - bench.horizon_ns - 32 * period)) + 1
    while mapping.slot_time(rt_restart - 1) > landed - bench.deadline_ns - 32 * period:
        rt_restart -= 1
    while mapping.slot_time(st_restart - 1) > landed - bench.horizon_ns - 32 * period:
        st_restart -= 1
    env.log(f"long step: real-time restart at slot {rt_restart}, settled at {st_restart}")
    model.rt_next = rt_restart
    model.st_next = st_restart
    drain()
    rt_closed = sorted(slot for slot in skipped if slot >= rt_restart)
    env.expect_eq(rt_closed, list(range(rt_restart, rt_restart + 32)),
                  "model: the last 32 due real-time slots close after the long step")
    first = model.rt_next + 1
    for slot in range(first, first + 3):
        bench.send_slot(slot)
    bench.end_slot(first + 2)

    # Lead segments in slot order, each slot once
    for index, packets in bench.observed().items():
        leads = [bench.slot_from_header(bm.SegmentHeader.unpack(plain[bm.THDR_BYTES:]))
                 for _, _, _, _, plain in packets
                 if bm.SegmentHeader.unpack(plain[bm.THDR_BYTES:]).seg_index == 0]
        env.check(leads == sorted(set(leads)), f"dest {index} slots close once, in order")
        env.check(not [slot for slot in leads if x <= slot < rt_restart],
                  f"dest {index}: no slot before the real-time restart closes")
    bench.compare(skip_slots=skipped, exact_seq=False)
    bench.check_counters(["al_rt_close", "al_st_close", "al_records", "rxt_accept"])


# =============================================================================
# Substitution and output builder
# =============================================================================

def test_subst_reread(env):
    """One stream. Its record of slot k is read by the settled job of k,
    and the next job, the real-time close of k + 2 a little later, finds no
    record and reads the same record again as its anchor. The settled
    close falls 6 us before the real-time close, and in a second round the
    output path is stalled over both."""
    period = 20_000
    deadline = 10_000
    bench = Bench(env, streams=1, deadline_ns=deadline, horizon_ns=deadline + 2 * period - 6_000,
                  future_ns=10_000, offnom_ns=2_000)
    bench.bring_up()
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    for round_index, stall in enumerate((0, 4_000)):
        base = first + 6 * round_index
        bench.send_slot(base)
        close_ns = mapping.slot_time(base) + bench.horizon_ns
        if stall:
            bench.advance_ns(close_ns - 1_500)
            env.bridge.tready("stall", stall)
        bench.advance_ns(close_ns + 8_000)
        env.bridge.tready("always")
        bench.send_slot(base + 3)
        bench.send_slot(base + 4)
    bench.end_slot(first + 12)
    bench.compare()
    bench.check_counters(["al_rt_close", "al_st_close", "sb_held", "sb_extrap", "sb_nodata",
                          "sb_interp", "rxt_accept"])


def test_late_frame(env):
    """The output path is stalled from a real-time deadline for longer than
    a period, with a 500-byte MTU, so the six segments of the frame cannot
    all be built before the next deadline. The frame is cut there: the
    segments that leave are the first of the frame, the rest are dropped
    and counted on CNT_OB_RT_DROP with IRQ_RT_DROP, and the next slots are
    whole."""
    bench = Bench(env)
    bench.bring_up()
    env.write(Reg.MTU, 500)
    env.write(Reg.IRQ_ENABLE, 1 << bm.IRQ_BITS["rt_drop"])
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    late = first + 1
    for slot in range(first, first + 4):
        bench.send_slot(slot)
        if slot == late:
            bench.advance_ns(mapping.slot_time(slot) + bench.deadline_ns - 200)
            env.bridge.tready("stall", 4_000)
    bench.end_slot(first + 3)

    drops = bench.counter("ob_rt_drop")
    expected = bench.expected.get(late, {}).get("packets", {})
    seen = rt_segments(bench, late)
    missing = 0
    for index, packets in expected.items():
        got = seen.get(index, [])
        env.check(got == list(range(len(got))), f"dest {index} slot {late}: segments sent "
                                                 f"{got} are the first of the frame")
        missing += len(packets) - len(got)
    env.check(missing > 0, f"slot {late}: {missing} copies of its frame not sent")
    env.check(missing // 2 <= drops <= missing,
              f"CNT_OB_RT_DROP {drops} against {missing} copies not sent")
    status, _ = env.read(Reg.IRQ_STATUS)
    env.check(status >> bm.IRQ_BITS["rt_drop"] & 1, "IRQ_RT_DROP set")
    env.notes.append(f"slot {late}: {missing} copies not sent, CNT_OB_RT_DROP {drops}")
    bench.compare(skip_slots=(late,), exact_seq=False)
    bench.check_counters(["al_rt_close", "rxt_accept"])


# =============================================================================
# Record store
# =============================================================================

def test_records_full(env):
    """Every record of the store held. 128 streams at a span of 6 with
    NUM_RECORDS 1,024 place seven slots each beside the anchors of the slot
    before, so a packet that needs one more record is rejected with no
    state change and counts CNT_RXT_NO_RECORDS. After the settled close of
    the oldest slot the same packet is accepted, and traffic goes on."""
    streams = env.model.num_streams
    period = 200_000
    bench = Bench(env, streams=streams, base_ns=50 * period, deadline_ns=3 * period // 5,
                  horizon_ns=19 * period // 4, future_ns=5 * period // 4,
                  offnom_ns=period // 2)
    bench.bring_up()
    model = bench.model
    mapping = bench.mapping()
    env.expect_eq(env.read(Reg.SLOT_SPAN)[0], 6, "span")
    env.check(streams * 8 >= model.num_records,
              f"{streams} streams can hold all {model.num_records} records")
    base = bench.first_slot() + 2
    start = mapping.slot_time(base)

    def at(periods):
        bench.advance_ns(start + int(periods * period))

    def record(station, slot, offset_ns=0):
        return bench.slot_record(station, slot, offset_ns=offset_ns)

    bench.send_slot(base - 1)

    # Slots base to base + 5 in one packet per stream, after the settled
    # close of base - 1 and before the real-time close of base + 4, then
    # base + 6 as early as the future window allows
    at(3.8)
    for station in bench.stations:
        station.transmit(station.packet([record(station, base + k) for k in range(6)]))
    at(4.3)
    early = 1 - period // 2
    for station in bench.stations:
        bench.send_record(station, record(station, base + 6, early))

    at(4.5)
    env.expect_eq(model.held_records(), model.num_records, "model: every record held")
    station = bench.stations[0]
    extra = station.packet([record(station, base + 6, early)])
    station.transmit(extra)
    at(4.6)
    env.check(model.counters[bm.COUNTER_INDEX["rxt_no_records"]] == 1,
              "model: the packet is refused")
    bench.check_counters(["rxt_no_records", "rxt_accept"])

    # The settled close of base frees the records of base - 1
    at(4.9)
    station.transmit(extra)
    at(5.0)
    bench.check_counters(["rxt_no_records", "rxt_accept", "al_duplicate"])
    bench.send_slot(base + 7, lead_ns=-int(1.15 * period))
    # Both copies of a frame of every stream take about 250 ns per record
    bench.end_slot(base + 7, extra_ns=250 * streams)
    bench.compare()
    bench.check_counters(["rxt_no_records", "rxt_accept", "rxt_duplicate", "al_records",
                          "al_late", "al_duplicate", "al_future", "al_past"])
