# =============================================================================
# bpdc_tests_gcm.py : top-level tests of sealing and rekeying
# =============================================================================

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests import Bench, restart_after_core_reset

# Ticks of 100 ns and short delays, so acks reach the stations within a slot
FAST_TICK_DIV = 48
FAST_ACK_DELAY = 30


# =============================================================================
# Helpers
# =============================================================================

def tamper(packet, part, rng):
    """Flip one bit of the header's epoch and sequence, the ciphertext or the tag."""
    data = bytearray(packet)
    if part == "header":
        index = rng.randrange(8, 16)
    elif part == "ciphertext":
        index = rng.randrange(bm.THDR_BYTES, len(data) - bm.TAG_BYTES)
    else:
        index = rng.randrange(len(data) - bm.TAG_BYTES, len(data))
    data[index] ^= 1 << rng.randrange(8)
    return bytes(data)


def fast_acks(bench):
    """Bring-up with a short ack delay, so every accepted packet is acked."""
    env = bench.env
    bench.network()
    bench.set_phc()
    env.write(Reg.TICK_DIV, FAST_TICK_DIV)
    env.write(Reg.ACK_DELAY, FAST_ACK_DELAY)
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()


def block_packets(center, kind=None):
    """Packets the block sent to a control center, as (cycle, header)."""
    return [(cycle, header) for cycle, header, _ in center.packets
            if kind is None or header.stream == kind]


# =============================================================================
# Tests
# =============================================================================

def test_gcm_tamper(env):
    """A tampered header, ciphertext and tag, a wrong key phase and a slot
    never written: each packet is dropped and counted, and the same
    sequence sent intact afterwards is accepted, so none of them touched
    the stream's state."""
    bench = Bench(env)
    bench.network()
    bench.set_phc()
    bench.slots()
    bench.destinations()
    unkeyed = bench.stream_count - 1
    bench.enable_streams(unkeyed)
    bench.enable_streams(1, first=unkeyed, keys=False)
    bench.stations[unkeyed].keys.load(0, bench.new_key(unkeyed, 0))
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.send_slot(first)

    slot = first + 1
    bench.advance_ns(mapping.slot_time(slot) + 1_000)
    for index, part in ((1, "header"), (2, "ciphertext"), (3, "tag")):
        station = bench.stations[index]
        packet = station.packet([bench.slot_record(station, slot)])
        station.transmit(tamper(packet, part, env.rng))
        station.transmit(packet)
        env.log(f"stream {index}: tampered {part}, then intact, sequence "
                f"{bm.TransportHeader.unpack(packet).seq:#x}")

    # Phase 1 of stream 4 was never written
    station = bench.stations[4]
    seq = station.next_seq
    wrong = station.packet([bench.slot_record(station, slot)], phase=1,
                           key=bench.new_key(4, 1))
    station.transmit(wrong)
    station.transmit(station.packet([bench.slot_record(station, slot)], seq=seq))

    # The unkeyed slot gets its key, then the sequence refused in the first slot
    station = bench.stations[unkeyed]
    bench.rekey(station, 0)
    refused = bm.TransportHeader.unpack(station.sent[min(station.sent)]).seq
    station.transmit(station.packet([bench.slot_record(station, slot)], seq=refused))
    for index in range(len(bench.stations)):
        if index not in (1, 2, 3, 4, unkeyed):
            station = bench.stations[index]
            bench.send_record(station, bench.slot_record(station, slot))

    bench.send_slot(first + 2)
    bench.end_slot(first + 2)
    bench.compare()
    bench.check_counters(["cr_auth_fail", "cr_no_key", "cr_data", "rxt_accept", "rxt_duplicate",
                          "rxt_too_old", "al_records"])
    env.expect_eq(bench.model.counters[bm.COUNTER_INDEX["cr_auth_fail"]], 3,
                  "model counts three tag failures")


def test_gcm_replay(env):
    """A replayed authentic packet opens, and the transport rejects it as a
    duplicate inside the window and as too old below it."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    station = bench.stations[6]
    first_seq = station.next_seq
    for slot in range(first, first + 2):
        bench.send_slot(slot)
    replay = station.sent[first_seq]
    station.transmit(replay)

    bench.advance_ns(mapping.slot_time(first + 2) + 500)
    for _ in range(bench.model.window):
        bench.send_record(station, bench.slot_record(station, first + 2))
    station.transmit(replay)
    bench.send_slot(first + 3)
    bench.end_slot(first + 3)
    bench.compare()
    bench.check_counters(["cr_data", "cr_auth_fail", "rxt_duplicate", "rxt_too_old",
                          "rxt_accept"])
    env.check(bench.model.counters[bm.COUNTER_INDEX["rxt_too_old"]] == 1 and
              bench.model.counters[bm.COUNTER_INDEX["rxt_duplicate"]] == 1,
              "model rejects one replay as duplicate and one as too old")


def test_gcm_replay_nak(env):
    """A replayed authentic NAK from a control center opens, is rejected by
    the control replay rule and counted, and nothing is resent for it. A
    NAK with a tampered tag in between leaves the replay state alone."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    center = bench.centers[0]
    bench.send_slot(first)

    bench.advance_ns(mapping.slot_time(first + 1) + 500)
    nak = center.control(ptype=bm.PTYPE_NAK, ack_epoch=0x10, ack_high=3, ranges=[(0, 2)])
    center.transmit(nak)
    second = center.control(ptype=bm.PTYPE_NAK, ack_epoch=0x10, ack_high=4, ranges=[(0, 1)])
    center.transmit(tamper(second, "tag", env.rng))
    center.transmit(center.control(ptype=bm.PTYPE_NAK, seq=center.ctl_seq, phase=1,
                                   key=bench.new_key(bench.slot_of(center), 1)))
    center.transmit(center.control(ptype=bm.PTYPE_NAK, seq=center.ctl_seq, clear=True))
    center.transmit(second)
    env.wait(2_000)
    sent_before = len(block_packets(center, center.settled_stream))

    # Both replays reach the rule
    center.transmit(nak)
    center.transmit(second)
    bench.send_slot(first + 1)
    bench.end_slot(first + 2)
    env.expect_eq(len(block_packets(center, center.settled_stream)), sent_before,
                  "packets on the settled stream after the replayed NAKs")
    bench.compare()
    bench.check_counters(["cr_control", "cr_auth_fail", "cr_no_key", "cr_clear_refused",
                          "tt_ctl_replay"])
    env.expect_eq(bench.model.counters[bm.COUNTER_INDEX["tt_ctl_replay"]], 2,
                  "model rejects both replays")


def test_gcm_rekey_rx(env):
    """Every station rekeys mid-traffic. The idle phase is committed while
    packets of the current phase are on the wire, half the stations switch
    one slot before the others, and no record is lost."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    half = len(bench.stations) // 2
    phase = 0
    for round_index in range(2):
        base = first + 3 * round_index
        bench.send_slot(base)

        # Commits of the idle phase while this slot's packets arrive
        bench.advance_ns(mapping.slot_time(base + 1) + 500)
        for station in bench.stations:
            bench.send_record(station, bench.slot_record(station, base + 1))
        start = env.bridge.cycle
        for station in bench.stations:
            bench.rekey(station, 1 - phase)
        env.log(f"round {round_index}: phase {1 - phase} committed for every stream in "
                f"{env.bridge.cycle - start} cycles while phase {phase} packets arrived")

        # Half switch now, the rest one slot later
        for station in bench.stations[:half]:
            station.phase = 1 - phase
        bench.send_slot(base + 2)
        for station in bench.stations[half:]:
            station.phase = 1 - phase
        phase = 1 - phase
    bench.send_slot(first + 6)
    bench.end_slot(first + 6)
    bench.compare()
    bench.check_counters(["cr_data", "cr_no_key", "cr_auth_fail", "rxt_accept", "al_records"])


def test_gcm_rekey_tx(env):
    """The block's own keys change mid-traffic. Software commits the idle
    phase of each destination and station while the slot's segments are
    sealed and sent, then switches DEST_CTRL.KEY_PHASE and
    STREAM_CTRL.TX_PHASE. Every real-time segment arrives with the expected
    sequence and phase, and every ack opens at its station."""
    bench = Bench(env)
    fast_acks(bench)
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    phase = 0
    for round_index in range(3):
        slot = first + 2 * round_index
        deadline = mapping.slot_time(slot) + bench.deadline_ns
        bench.send_slot(slot)
        for center in bench.centers:
            center.transmit(center.control(ack_epoch=0x10, ack_high=slot & 0xFFFF))
        bench.advance_ns(deadline + 100)
        for peer in bench.centers + bench.stations:
            bench.rekey(peer, 1 - phase)
        bench.advance_ns(deadline + 8_000)
        for center in bench.centers:
            bench.set_dest_phase(center, 1 - phase)
        for station in bench.stations:
            bench.set_station_phase(station, 1 - phase)
        phase = 1 - phase
        bench.send_slot(slot + 1)
    bench.end_slot(first + 6)

    ack_phases = set()
    for station in bench.stations:
        ack_phases |= {int(bool(header.flags & bm.FLAG_KEY_PHASE)) for _, header in station.acks}
    acks = sum(len(station.acks) for station in bench.stations)
    env.log(f"{acks} acks to the stations, key phases {sorted(ack_phases)}")
    env.check(acks > 0 and ack_phases == {0, 1}, "acks sealed in both phases")
    bench.compare()
    bench.check_counters(["cr_tx_no_key", "cr_data", "rxt_accept", "cr_control", "tt_ctl_replay",
                          "cr_auth_fail", "cr_no_key"])


def test_gcm_reset_packet(env):
    """A core reset at a random point inside a sealed packet, then a fresh
    bring-up: the cut packet leaves nothing, and good packets pass."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.send_slot(first)

    # About 2,700 bytes, so roughly 1,000 core cycles on the wire
    bench.advance_ns(mapping.slot_time(first + 1) + 500)
    station = bench.stations[3]
    records = [bench.slot_record(station, first + 1, seed=k) for k in range(20)]
    station.transmit(station.packet(records))
    offset = env.rng.randrange(150, 900)
    length = env.rng.randrange(4, 64)
    env.log(f"core reset {offset} cycles after the packet was queued, for {length} cycles")
    env.wait(offset)
    env.bridge.reset("core", length)
    env.wait(length + 20)
    env.expect_eq(env.read(Reg.CTRL), (0, 0), "CTRL cleared by the core reset")
    restart_after_core_reset(bench, epoch=0x20)

    # A second reset while a commit computes its powers leaves no busy commit behind
    key = bench.new_key(5, 1)
    for index in range(8):
        env.write(Reg.KEY_STAGE + 4 * index, int.from_bytes(key[4 * index:4 * index + 4], "big"))
    env.write(Reg.KEY_CMD, (1 << 31) | (1 << 16) | 5)
    env.bridge.reset("core", 8)
    env.wait(30)
    env.expect_eq(env.read(Reg.KEY_STATUS), (0, 0), "KEY_STATUS idle after a reset during a commit")
    restart_after_core_reset(bench, epoch=0x30)
    first = bench.first_slot() + 1
    for slot in range(first, first + 2):
        bench.send_slot(slot)
    bench.end_slot(first + 1)
    bench.compare()
    bench.check_counters(["cr_data", "cr_auth_fail", "cr_no_key", "cr_bad_frame", "rxt_accept"])


def test_gcm_tx_no_key(env):
    """The backup is switched to a phase whose key was never written: its
    segments are not sent and count CNT_CR_TX_NO_KEY, the primary is not
    affected, and the backup resumes once the key is written."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    backup = bench.centers[1]
    bench.send_slot(first)
    bench.advance_ns(mapping.slot_time(first) + 3_000)
    bench.set_dest_phase(backup, 1)
    bench.send_slot(first + 1)
    bench.send_slot(first + 2)
    # Copies read their key as they are sealed, so key the phase once the frame has left
    bench.advance_ns(mapping.slot_time(first + 2) + bench.deadline_ns + 8_000)
    bench.rekey(backup, 1)
    bench.send_slot(first + 3)
    bench.end_slot(first + 3)
    env.check(bench.model.counters[bm.COUNTER_INDEX["cr_tx_no_key"]] > 0,
              "model drops backup segments for want of a key")
    bench.compare(exact_seq=False)
    bench.check_counters(["cr_tx_no_key"])
    bench.check_traffic_counters()


def test_gcm_key_busy(env):
    """KEY_STATUS.BUSY is set right after a commit, a second commit while
    it is set completes with PSLVERR and changes nothing, and the first key
    then opens the station's packets."""
    bench = Bench(env)
    bench.bring_up()
    station = bench.stations[2]
    key = bench.new_key(2, 1)
    for index in range(8):
        env.write(Reg.KEY_STAGE + 4 * index, int.from_bytes(key[4 * index:4 * index + 4], "big"))
    env.write(Reg.KEY_CMD, (1 << 31) | (1 << 16) | 2)
    status, err = env.read(Reg.KEY_STATUS)
    env.expect_eq((status & 1, err), (1, 0), "KEY_STATUS.BUSY right after the commit")

    # The staging registers are clear, so an accepted second commit would load a zero key
    err = env.bridge.apb_write(Reg.KEY_CMD, (1 << 31) | (1 << 16) | 2)
    env.expect_eq(err, 1, "PSLVERR of a commit while BUSY")
    bench.wait_key_idle()
    station.keys.load(1, key)
    env.expect_eq(env.read(Reg.KEY_STAGE), (0, 0), "KEY_STAGE reads 0")
    env.write(Reg.KEY_STATUS, 1)

    first = bench.first_slot() + 1
    bench.send_slot(first)
    station.phase = 1
    bench.send_slot(first + 1)
    bench.end_slot(first + 1)
    bench.compare()
    bench.check_counters(["cr_no_key", "cr_auth_fail", "rxt_accept"])


def test_gcm_large(env):
    """Sealed packets of up to 69 records. Each station sends one packet
    with records for 20 slots ahead, and four of them repeat records up to
    69, which the aligner drops as duplicates. The packets take about 54 us
    on the wire, so their first slot starts three periods later."""
    bench = Bench(env, future_ns=500_000)
    bench.bring_up()
    first = bench.first_slot() + 2
    mapping = bench.mapping()
    bench.advance_ns(mapping.slot_time(first) + 1_000)
    for station in bench.stations:
        count = 69 if station.stream < 4 else 20
        records = [bench.slot_record(station, first + 3 + k % 20, offset_ns=k // 20, seed=k)
                   for k in range(count)]
        station.transmit(station.packet(records))
    bench.end_slot(first + 23)
    bench.compare()
    bench.check_counters(["cr_data", "cr_auth_fail", "rxt_accept", "al_records", "al_duplicate",
                          "rxt_no_records"])


def test_gcm_jumbo(env):
    """A 9,000-byte MTU with 128 streams, so the block seals segments of 69
    records for both destinations. Slots of 100 us leave room for both
    copies on the port."""
    bench = Bench(env, streams=128, rate=10, deadline_ns=40_000, horizon_ns=150_000,
                  future_ns=20_000, offnom_ns=5_000)
    bench.network()
    bench.set_phc()
    env.write(Reg.MTU, 9000)
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    env.notes.append(f"{bench.stream_count} streams, {bench.model.records_per_segment()} "
                     f"records per segment")
    first = bench.first_slot() + 1
    latency = []
    for slot in range(first, first + 3):
        bench.send_slot(slot)
    bench.end_slot(first + 2, extra_ns=30_000)
    bench.compare(latency=latency)
    for dest in range(2):
        values = [cycles for index, _, cycles in latency if index == dest]
        if values:
            env.notes.append(f"dest {dest} lead latency {min(values)} to {max(values)} core cycles")
        env.check(values and max(values) <= 480, f"dest {dest} lead latency within 480 cycles")
    bench.check_counters(["cr_data", "rxt_accept", "ob_segments", "cr_tx_no_key"])
    bench.check_traffic_counters()


def test_gcm_rate_rekey(env):
    """Sealed one-record packets back to back at 10 Gb/s over every stream
    while the idle phase of 64 streams is committed, then those stations
    switch phase for the next slot. Nothing is dropped and every commit
    completes."""
    streams = env.model.num_streams
    bench = Bench(env, streams=streams, dests=(True, False), rate=10,
                  deadline_ns=110_000, horizon_ns=250_000, future_ns=20_000, offnom_ns=5_000)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    moved = bench.stations[::max(1, streams // 64)][:64]
    for round_index, slot in enumerate(range(first, first + 2)):
        bench.advance_ns(mapping.slot_time(slot) + 500)
        for station in bench.stations:
            bench.send_record(station, bench.slot_record(station, slot))
        if round_index == 0:
            start = env.bridge.cycle
            for station in moved:
                bench.rekey(station, 1)
            env.notes.append(f"{len(moved)} commits in {env.bridge.cycle - start} cycles "
                             f"under line-rate traffic")
            for station in moved:
                station.phase = 1
    bench.end_slot(first + 1, extra_ns=60_000)
    bench.compare()
    bench.check_counters(["rx_fifo_drop", "cr_hold_full", "cr_no_key", "cr_auth_fail",
                          "rxt_accept", "rxt_no_records"])


def test_gcm_ack_no_key(env):
    """One station's TX_PHASE names a phase never written: the acks due to
    it are not sent and count CNT_CR_TX_NO_KEY, while the others are acked
    as before, and its acks return once the phase is keyed."""
    bench = Bench(env)
    fast_acks(bench)
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    target = bench.stations[2]
    bench.send_slot(first)
    bench.advance_ns(mapping.slot_time(first) + bench.deadline_ns + 8_000)
    acked = len(target.acks)
    bench.set_station_phase(target, 1)
    bench.send_slot(first + 1)
    bench.send_slot(first + 2)
    bench.advance_ns(mapping.slot_time(first + 2) + bench.deadline_ns + 8_000)
    env.expect_eq(len(target.acks), acked, "acks to the station with no key in its phase")
    dropped = bench.counter("cr_tx_no_key")
    env.log(f"{dropped} acks dropped for want of a key")
    env.check(dropped >= 2, "CNT_CR_TX_NO_KEY counts the acks not sent")
    others = [len(station.acks) for station in bench.stations if station is not target]
    env.check(min(others) >= 3, f"every other station acked in each slot ({min(others)} at least)")

    bench.rekey(target, 1)
    bench.send_slot(first + 3)
    bench.end_slot(first + 3)
    env.check(len(target.acks) > acked, "acks return once the phase is keyed")
    bench.compare()
    bench.check_counters(["cr_data", "rxt_accept", "cr_auth_fail"])


def test_gcm_phase_regs(env):
    """Readback of the key phase bits: DEST_CTRL.KEY_PHASE per destination,
    STREAM_CTRL.TX_PHASE per stream through STREAM_SEL, on a disabled
    stream, and unchanged by an enable that is refused while the stream
    drains."""
    bench = Bench(env)
    bench.bring_up()
    model = bench.model
    first = bench.first_slot() + 1
    mapping = bench.mapping()

    bench.set_dest_phase(bench.centers[1], 1)
    for index in range(2):
        env.expect_eq(env.read(Reg.dest(index, Reg.DEST_CTRL))[0] & 0x1F,
                      0x5 | (0x10 if index else 0), f"DEST_CTRL readback of dest {index}")
    bench.set_dest_phase(bench.centers[1], 0)

    for station in bench.stations[3:6]:
        bench.set_station_phase(station, 1)
    for index in (2, 3, 4, 5, 6):
        env.write(Reg.STREAM_SEL, index)
        env.expect_eq(env.read(Reg.STREAM_CTRL)[0], model.stream_state(index),
                      f"STREAM_CTRL readback of stream {index}")

    # A stream past the enabled ones takes TX_PHASE while disabled
    spare = bench.stream_count
    if spare < model.num_streams:
        env.write(Reg.STREAM_SEL, spare)
        env.write(Reg.STREAM_CTRL, 0x4)
        env.expect_eq(env.read(Reg.STREAM_CTRL)[0], model.stream_state(spare),
                      "TX_PHASE of a disabled stream")

    # Draining: an enable with TX_PHASE is refused and changes nothing
    bench.send_slot(first)
    bench.advance_ns(mapping.slot_time(first) + 6_000)
    env.write(Reg.STREAM_SEL, 7)
    env.write(Reg.STREAM_CTRL, 0)
    env.write(Reg.STREAM_CTRL, 0x5, expect_err=1)
    env.expect_eq(env.read(Reg.STREAM_CTRL)[0], model.stream_state(7),
                  "stream 7 draining, TX_PHASE unchanged by the refused enable")
    bench.end_slot(first)
    bench.compare()


def test_gcm_cut_mac(env):
    """A MAC reset cuts a sealed packet at a seeded point. The cut packet
    is never delivered, and the same sequence sent intact afterwards, and
    every later sealed packet, open and are accepted."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.send_slot(first)

    # About 2,700 bytes, so roughly 340 MAC cycles on the wire; the model never sees it
    bench.advance_ns(mapping.slot_time(first + 1) + 500)
    station = bench.stations[3]
    seq = station.next_seq
    records = [bench.slot_record(station, first + 1, seed=k) for k in range(20)]
    env.bridge.rx(station.frame(station.packet(records)))
    offset = env.rng.randrange(60, 900)
    env.log(f"MAC reset {offset} core cycles after the packet was queued")
    env.wait(offset)
    env.bridge.reset("mac", 30)
    env.wait(200)

    station.transmit(station.packet(records, seq=seq))
    for other in bench.stations:
        if other is not station:
            bench.send_record(other, bench.slot_record(other, first + 1))
    bench.send_slot(first + 2)
    bench.end_slot(first + 2)
    bench.compare()
    bench.check_counters(["cr_data", "cr_auth_fail", "cr_no_key", "rxt_accept", "rxt_duplicate"])
