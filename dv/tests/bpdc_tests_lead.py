# =============================================================================
# bpdc_tests_lead.py : lead latency with poisoned records, moved leads and load
# =============================================================================

import bpdc_model as bm
import bpdc_tests as bt
from bpdc_model import Reg
from bpdc_tests_settled import SettledBench, cycles
from bpdc_tests_subst import ECC_ONE_BIT, ECC_TWO_BITS, codes_of, frequency_of, report_error

# 100 reports per second at a 1 ms base, so slots of 10 us. The deadline
# falls 3 us into the second period after the slot time and the horizon 7 us
# into the fifth, so the real-time and settled closes never meet.
RATE = 100
DEADLINE_NS = 23_000
HORIZON_NS = 47_000
FUTURE_NS = 10_000

NS_PER_BYTE = 0.8
WIRE_OVERHEAD = 24
INJECT_POLLS = 40
INJECT_POLL_CYCLES = 32


# =============================================================================
# Helpers
# =============================================================================

def check_leads(env, latency, slots, what):
    """Every lead of the slots within the limit, one per slot and
    destination, with the range of each destination noted."""
    for dest, slot, cycles in latency:
        if slot in slots:
            env.log(f"lead latency dest {dest} slot {slot}: {cycles} core cycles")
            env.check(0 <= cycles <= bt.LATENCY_LIMIT,
                      f"dest {dest} slot {slot} lead latency {cycles} cycles "
                      f"(limit {bt.LATENCY_LIMIT})")
    for dest in range(2):
        values = [c for d, s, c in latency if d == dest and s in slots]
        if values:
            env.notes.append(f"dest {dest} lead latency {min(values)} to {max(values)} core "
                             f"cycles, {what}")
    env.expect_eq(len([1 for _, s, _ in latency if s in slots]), 2 * len(slots),
                  "latency measured for every slot and destination")


def injected_record(env, bench, station, slot, word, mode=ECC_TWO_BITS):
    """One record written with a one-bit or two-bit error in word, sent
    alone, and the injection seen taken before anything else is written."""
    env.write(Reg.ECC_INJECT, (word << 16) | mode)
    record = bench.slot_record(station, slot)
    record.freq = frequency_of(station.stream)
    bench.send_record(station, record)
    for _ in range(INJECT_POLLS):
        env.wait(INJECT_POLL_CYCLES)
        if not env.read(Reg.ECC_INJECT)[0] & 0x3:
            return True
    return False


# =============================================================================
# Tests
# =============================================================================

def test_lead_poison(env):
    """Six streams, so the lead holds streams 0 to 3 and a second segment
    the rest. In every slot after the first, none to all four of the lead's
    records are written with a two-bit error, so they read back poisoned
    and go out extrapolated from their anchors. Each count of 0 to 4 comes
    twice, in a shuffled order. Acks and arrival watchdogs are set out of
    reach and the records arrive 5 us after their slot time, 2 us clear of
    the deadlines, so nothing else meets the leads at the port. Both leads
    start within the latency limit in every slot."""
    bench = bt.Bench(env, streams=6, rate=RATE, deadline_ns=DEADLINE_NS,
                     horizon_ns=HORIZON_NS, future_ns=FUTURE_NS)
    bench.network()
    bench.set_phc()
    env.write(Reg.ACK_DELAY, 0xFFFFFF)
    env.write(Reg.ARRIVAL_ALLOW, 0xFFFFFF)
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    lead = bench.model.lead_records
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    counts = list(range(lead + 1)) * 2
    env.rng.shuffle(counts)
    slots = range(first + 1, first + 1 + len(counts))
    poisoned = {first: []}
    for slot, count in zip(slots, counts):
        poisoned[slot] = sorted(env.rng.sample(range(lead), count))

    # Poisoned records first, each alone, then the rest of the slot
    for slot in range(first, slots[-1] + 1):
        bench.advance_ns(mapping.slot_time(slot) + 5_000)
        for index in poisoned[slot]:
            word = env.rng.randrange(16)
            taken = injected_record(env, bench, bench.stations[index], slot, word)
            env.check(taken, f"slot {slot} stream {index}: injection into word {word} taken")
        for station in bench.stations:
            if station.stream not in poisoned[slot]:
                record = bench.slot_record(station, slot)
                record.freq = frequency_of(station.stream)
                bench.send_record(station, record)
    bench.end_slot(slots[-1])

    # Flags the model gives, then every record against it
    for slot in range(first, slots[-1] + 1):
        codes = codes_of(bench, slot)
        want = {s: bm.CODE_EXTRAP if s in poisoned[slot] else bm.CODE_NONE
                for s in range(len(bench.stations))}
        env.expect_eq(codes, want, f"model: slot {slot} codes with {poisoned[slot]} poisoned")
    latency = []
    bench.compare(latency=latency)
    by_count = {}
    for dest, slot, cycles in latency:
        if slot in slots:
            key = (dest, len(poisoned[slot]))
            by_count[key] = max(by_count.get(key, 0), cycles)
    for (dest, count), cycles in sorted(by_count.items()):
        env.log(f"dest {dest} with {count} lead records poisoned: worst lead latency {cycles}")
    check_leads(env, latency, slots, "0 to 4 lead records poisoned")
    report_error(env, bench)
    env.expect_eq(env.read(Reg.ECC_INJECT)[0] & 0x3, 0, "ECC_INJECT MODE reads 0 once used")
    bench.check_counters(["rs_poison", "sb_extrap", "sb_nodata", "al_records", "rxt_accept"])


def test_lead_egress_load(env):
    """Ten stations send one record a slot for eight slots at MTU 240, so
    every segment holds one record and both destinations take a real-time
    and a settled frame of ten segments each per slot. With the stations'
    acks the egress fills about 85 % of the port from the fifth slot on,
    when the settled closes start. Both leads start within the latency
    limit in every slot, and every real-time and settled frame matches the
    model."""
    bench = SettledBench(env, streams=10, rate=RATE, deadline_ns=DEADLINE_NS,
                         horizon_ns=HORIZON_NS, future_ns=FUTURE_NS)
    bench.bring_up(writes=[(Reg.MTU, 240)])
    env.expect_eq(bench.model.records_per_segment(), 1, "model: one record a segment")
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    slots = range(first, first + 8)
    for slot in slots:
        bench.send_slot(slot)
    bench.settle(slots[-1])

    latency = []
    bench.compare(latency=latency)
    check_leads(env, latency, slots, "egress under load")
    frames = bench.compare_settled()
    for index in range(2):
        got = [slot for slot in slots if len(frames[index].get(slot, {})) == len(bench.stations)]
        env.expect_eq(got, list(slots), f"dest {index} settled frames of every slot complete")
        bench.check_sender(index)

    # Stop the closes and let the egress drain before reading the counts.
    # DEST_TX_COUNT takes a frame once its last beat is in the FIFO, while
    # the port is still sending it, and every close sends substitutes.
    bench.quiet_point()
    bench.control(align=False)
    bench.advance_to(env.bridge.cycle + cycles(20_000))
    bench.check_tx_counts()

    # Port load over the slots with both kinds of close
    start = bench.phc.cycle_of(mapping.slot_time(first + 5) + DEADLINE_NS)
    end = bench.phc.cycle_of(mapping.slot_time(slots[-1]) + DEADLINE_NS)
    busy = sum(len(frame) + WIRE_OVERHEAD for cycle, frame, abort in env.bridge.tx
               if not abort and start <= cycle < end) * NS_PER_BYTE
    share = busy / float(bench.phc.at(end) - bench.phc.at(start))
    env.notes.append(f"egress {100 * share:.0f} % of the port over slots {first + 5} to "
                     f"{slots[-1] - 1} after their deadlines")


# =============================================================================
# Settled segments of 69 records near a deadline
# =============================================================================

# Slots of 50 us at 20 reports per second on a 1 ms base. The settled close
# of slot k falls 5.8 us before the deadline of slot k + 2, so each settled
# walk starts with that much slack, above the pause threshold that a 69-record
# segment would have with one copy and below the one it has with two.
WIDE_RATE = 20
WIDE_DEADLINE_NS = 20_000
WIDE_SLACK_NS = 5_800
WIDE_HORIZON_NS = WIDE_DEADLINE_NS + 2 * 50_000 - WIDE_SLACK_NS
WIDE_STREAMS = 72


def wide_bench(env, mtu, **kwargs):
    """72 streams, both destinations with real-time and settled streams,
    arrival watchdogs out of reach."""
    bench = SettledBench(env, streams=WIDE_STREAMS, rate=WIDE_RATE,
                         deadline_ns=WIDE_DEADLINE_NS, horizon_ns=WIDE_HORIZON_NS,
                         future_ns=20_000, offnom_ns=5_000,
                         timers={"ARRIVAL_ALLOW": 0xFFFFFF}, **kwargs)
    bench.bring_up(writes=[(Reg.MTU, mtu)])
    return bench


def check_settled_frames(env, bench, slots):
    """Every settled frame of the slots complete at both centers and equal
    to the model, and each sender's state sound."""
    frames = bench.compare_settled()
    for index in range(2):
        got = [slot for slot in slots
               if sum(len(seen[2]) for seen in frames[index].get(slot, {}).values())
               == len(bench.settled_expected.get(slot, {}).get("records", [None]))]
        env.expect_eq(got, list(slots), f"dest {index} settled frames of every slot complete")
        bench.check_sender(index)


def test_lead_settled_copies(env):
    """72 streams at MTU 9,000, so a settled frame is a segment of 69
    records and one of 3, sealed once for each destination. Every station
    sends in the even slots only, so the settled frames of the odd slots
    are interpolated, at 32 read cycles a record. Each settled walk starts
    5.8 us before a real-time deadline. Both leads start within the latency
    limit in every slot, and every real-time and settled frame matches the
    model."""
    bench = wide_bench(env, 9000)
    env.expect_eq(bench.model.records_per_segment(), 69, "model: 69 records a segment")
    first = bench.first_slot() + 1
    slots = range(first, first + 8)
    for slot in slots:
        if (slot - first) % 2 == 0:
            bench.send_slot(slot)
    bench.settle(slots[-2])

    interpolated = [slot for slot in slots[:-2] if (slot - first) % 2 == 1]
    for slot in interpolated:
        codes = {record.code for record in bench.model.settled_out.get(slot, [])}
        env.expect_eq(codes, {bm.CODE_INTERP}, f"model: slot {slot} settled frame interpolated")
    latency = []
    bench.compare(latency=latency)
    check_leads(env, latency, slots, "69-record settled segments near the deadline")
    check_settled_frames(env, bench, slots[:-2])


def test_mtu_mid_walk(env):
    """72 streams. The MTU is written from 9,000 to 1,500 bytes just after a
    settled close, while the walk's first job passes the output path, and
    later from 1,500 back to 9,000 in the same way. Each settled frame keeps
    the segments of the MTU at its close, the real-time frames after a
    write take the new MTU, nothing hangs, and both leads start within the
    latency limit in every slot."""
    bench = wide_bench(env, 9000)
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    slots = range(first, first + 10)
    writes = {first + 1: 1500, first + 5: 9000}
    for slot in slots:
        bench.send_slot(slot)
        if slot - 2 in writes:
            close = bench.phc.cycle_of(mapping.slot_time(slot - 2) + WIDE_HORIZON_NS)
            bench.advance_to(close + 100)
            env.write(Reg.MTU, writes[slot - 2])
            env.log(f"MTU {writes[slot - 2]} written {env.bridge.cycle - close} cycles after "
                    f"the settled close of slot {slot - 2}")
    bench.settle(slots[-2])

    sizes = {len(chunk) for slot in bench.settled_expected
             for packets in bench.settled_expected[slot]["packets"].values()
             for _, _, chunk, _ in packets}
    env.check({69, 10} <= sizes, f"model: settled segments of 69 and of 10 records ({sizes})")
    latency = []
    bench.compare(latency=latency)
    check_leads(env, latency, slots, "MTU written inside settled walks")
    check_settled_frames(env, bench, slots[:-2])


def test_lead_shift(env):
    """Streams 1 to 4 hold the four lead positions for two slots. Stream 0
    is then enabled and sends the record of the slot still open, so at the
    next close streams 1 to 3 move up one lead position, stream 4 leaves
    the lead and stream 0 joins it at position 0. The lead
    records of streams 1 to 3 are poisoned in that close and all four in
    the two closes after it, and both leads start within the latency limit
    in every one of them. Stream 0 is then disabled, so stream 4 returns to
    the lead at position 3 with its anchor read outside it, and its record
    is poisoned there. Every anchor carries a one-bit error, so each anchor
    read counts a corrected word, and the count shows that no poisoned
    record read its anchor."""
    bench = bt.Bench(env, streams=5, rate=RATE, deadline_ns=DEADLINE_NS,
                     horizon_ns=HORIZON_NS, future_ns=FUTURE_NS)
    bench.network()
    bench.set_phc()
    env.write(Reg.ACK_DELAY, 0xFFFFFF)
    env.write(Reg.ARRIVAL_ALLOW, 0xFFFFFF)
    bench.slots()
    bench.destinations()
    bench.enable_streams(count=4, first=1)
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    shift = first + 2
    miss = first + 5
    one, two = ECC_ONE_BIT, ECC_TWO_BITS
    errors = {first: {},
              first + 1: {1: one, 2: one, 3: one, 4: one},
              shift: {0: one, 1: two, 2: two, 3: two},
              shift + 1: {0: two, 1: two, 2: two, 3: two},
              shift + 2: {0: two, 1: two, 2: two, 3: two, 4: one},
              miss: {4: two}}
    by_stream = {station.stream: station for station in bench.stations}

    def send(slot, streams):
        """Records with errors first, each alone, then the rest."""
        for stream in streams:
            if stream in errors[slot]:
                word = env.rng.randrange(16)
                taken = injected_record(env, bench, by_stream[stream], slot, word,
                                        errors[slot][stream])
                env.check(taken, f"slot {slot} stream {stream}: injection into word {word} taken")
        for stream in streams:
            if stream not in errors[slot]:
                record = bench.slot_record(by_stream[stream], slot)
                record.freq = frequency_of(stream)
                bench.send_record(by_stream[stream], record)

    for slot in range(first, miss + 1):
        # Stream 0 joins after the close of slot shift - 1, in time to send
        # its record of slot shift
        if slot == shift + 1:
            bench.advance_ns(mapping.slot_time(slot) + 4_000)
            bench.enable_streams(count=1, first=0)
            by_stream[0] = bench.stations[-1]
            send(shift, [0])
        bench.advance_ns(mapping.slot_time(slot) + 5_000)
        send(slot, [0, 1, 2, 3, 4] if shift < slot < miss else [1, 2, 3, 4])

    # Stream 0 leaves after the close of slot miss - 1
    bench.advance_ns(mapping.slot_time(miss + 1) + 4_000)
    env.write(Reg.STREAM_SEL, 0)
    env.write(Reg.STREAM_CTRL, 0)
    bench.end_slot(miss)

    # Flags the model gives, then every record against it
    for slot in range(first, miss + 1):
        codes = codes_of(bench, slot)
        members = [0, 1, 2, 3, 4] if shift <= slot < miss else [1, 2, 3, 4]
        want = {s: bm.CODE_EXTRAP if errors[slot].get(s) == two else bm.CODE_NONE
                for s in members}
        env.expect_eq(codes, want, f"model: slot {slot} codes with errors {errors[slot]}")
    latency = []
    bench.compare(latency=latency)
    check_leads(env, latency, range(first, miss), "lead positions shifted")
    for dest, slot, cycles in latency:
        if slot == miss:
            env.log(f"dest {dest} with stream 4 back in the lead: lead latency {cycles}")
            env.notes.append(f"dest {dest} lead latency {cycles} core cycles, one poisoned "
                             f"lead record at position 3 after a read outside the lead")
    report_error(env, bench)
    env.log(f"corrected words {bench.counter('rs_corrected')}, "
            f"model {bench.model.counters[bm.COUNTER_INDEX['rs_corrected']]}")
    bench.check_counters(["rs_corrected", "rs_poison", "sb_extrap", "sb_nodata", "al_records",
                          "rxt_accept"])


# =============================================================================
# Poisoned records of streams joining the lead
# =============================================================================

# 20 reports per second on a 200 us base, so slots of 10 us again. The
# poisoned records of a round go out at the times listed.
JOIN_RATE = 20
JOIN_BASE_NS = 200_000
JOIN_STREAMS = 16
SEND_NS = 1_000
POISON_NS = (2_000, 3_500, 5_000, 6_500)
POISON_COUNTS = (1, 2, 4)

# A record reaches the store about 250 ns after the port takes the last beat
# of its frame, so a clean frame that would end later than QUIET_NS before
# an injection is held back until the poisoned record is in.
FRAME_HEADERS = 42
RECORD_FRAME_NS = (FRAME_HEADERS + bm.THDR_BYTES + bm.RECORD_BYTES + bm.TAG_BYTES +
                   WIRE_OVERHEAD) * NS_PER_BYTE
QUIET_NS = 500

# Lead of a close with poisoned records against the same close clean
SAME_LEAD_CYCLES = 3


def port_idle(env, bench):
    """Every queued frame has left the MAC model and every record that
    reached the port is in the store."""
    placed = env.read(Reg.CNT_BASE + 4 * bm.COUNTER_INDEX["al_records"])[0]
    return (len(env.bridge.rx_ends) == env.bridge.rx_frames
            and placed == bench.model.counters[bm.COUNTER_INDEX["al_records"]])


def wait_port_idle(env, bench, what):
    """An injection only once nothing else can reach the store before its
    record."""
    for _ in range(INJECT_POLLS):
        if port_idle(env, bench):
            return True
        env.wait(INJECT_POLL_CYCLES)
    return env.check(False, f"{what}: port idle before the injection")


def latency_of(latency):
    return {(dest, slot): cycles for dest, slot, cycles in latency}


def compare_leads(env, latency, slot, reference, what):
    """Both leads of slot no later than those of the reference close by
    more than SAME_LEAD_CYCLES."""
    leads = latency_of(latency)
    for dest in range(2):
        got = leads.get((dest, slot))
        want = leads.get((dest, reference))
        if not env.check(got is not None and want is not None,
                         f"dest {dest} leads of slots {slot} and {reference} measured"):
            continue
        env.log(f"dest {dest} {what}: lead {got} cycles, clean close {want}")
        env.notes.append(f"dest {dest} lead latency {got} core cycles {what}, "
                         f"{want} with clean records")
        env.check(got - want <= SAME_LEAD_CYCLES,
                  f"dest {dest} slot {slot} lead {got} cycles, {got - want} after the same "
                  f"close with clean records in slot {reference} (at most {SAME_LEAD_CYCLES})")


def test_lead_join_poison(env):
    """Sixteen streams in 10 us slots, both destinations over IPv4 with
    real-time and settled streams. In three rounds of three slots n to
    n + 2, the next four streams send one, two and then four poisoned
    records in slot n + 2, each alone after an ECC_INJECT write of MODE 2,
    at 2, 3.5, 5 and 6.5 us into the slot. The clean records go out from
    1 us in the gaps between them. Then 2 us before the real-time close of
    n + 2, after the real-time close of n + 1 and the settled close between
    them, the four lowest enabled streams are disabled. The poisoned
    records thus lead their close from streams whose anchors were read
    outside the lead. Both leads start within the latency limit in every
    slot, and every real-time and settled frame and every counter matches
    the model."""
    join_poison(env, (False, False))


def test_lead_join_poison_ip6(env):
    """The run of lead_join_poison with the primary over IPv6 and the
    backup over IPv4, so the backup's lead follows the primary's longer
    IPv6 lead on the wire."""
    join_poison(env, (True, False))


def join_poison(env, dest_ipv6):
    bench = SettledBench(env, streams=JOIN_STREAMS, rate=JOIN_RATE, base_ns=JOIN_BASE_NS,
                         deadline_ns=DEADLINE_NS, horizon_ns=HORIZON_NS, future_ns=FUTURE_NS,
                         dest_ipv6=dest_ipv6)
    bench.bring_up()
    if not env.expect_eq(len(bench.stations), JOIN_STREAMS, "streams of the build"):
        return
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    rounds = [first + 2 + 3 * index for index in range(len(POISON_COUNTS))]
    last = rounds[-1] + 5
    poisoned = {n + 2: [4 * (index + 1) + k for k in range(count)]
                for index, (n, count) in enumerate(zip(rounds, POISON_COUNTS))}
    disables = {n + 4: (n, range(4 * index, 4 * index + 4)) for index, n in enumerate(rounds)}
    enabled = set(range(JOIN_STREAMS))
    disabled_at = {}

    for slot in range(first, last + 1):
        start = mapping.slot_time(slot)

        # Lowest four streams off 2 us before the real-time close of n + 2
        if slot in disables:
            n, streams = disables[slot]
            when = mapping.slot_time(n + 2) + DEADLINE_NS - 2_000
            bench.advance_ns(when)
            for stream in streams:
                env.write(Reg.STREAM_SEL, stream)
                env.write(Reg.STREAM_CTRL, 0)
                enabled.discard(stream)
            disabled_at[n] = env.bridge.cycle

        stations = [bench.stations[stream] for stream in sorted(enabled)]
        if slot not in poisoned:
            bench.send_slot(slot, streams=sorted(enabled), lead_ns=SEND_NS)
            continue

        # Clean records in the gaps, each poisoned one alone at its time
        bench.advance_ns(start + SEND_NS)
        clean = [s for s in stations if s.stream not in poisoned[slot]]
        wire_free = bench.now_ns()
        for stream, offset in zip(poisoned[slot], POISON_NS):
            while clean:
                end = max(wire_free, bench.now_ns()) + RECORD_FRAME_NS
                if end > start + offset - QUIET_NS:
                    break
                station = clean.pop(0)
                bench.send_record(station, bench.slot_record(station, slot))
                wire_free = end
            bench.advance_ns(start + offset)
            wait_port_idle(env, bench, f"slot {slot} stream {stream}")
            env.log(f"slot {slot} stream {stream} poisoned "
                    f"{float(bench.now_ns() - start) / 1000:.2f} us into the slot")
            word = env.rng.randrange(16)
            taken = injected_record(env, bench, bench.stations[stream], slot, word)
            env.check(taken, f"slot {slot} stream {stream}: injection into word {word} taken")
        for station in clean:
            bench.send_record(station, bench.slot_record(station, slot))
    bench.settle(last - 2)

    # Codes the model gives: extrapolated for the poisoned records only
    for slot in range(first, last + 1):
        codes = codes_of(bench, slot)
        want = {stream: bm.CODE_EXTRAP if stream in poisoned.get(slot, []) else bm.CODE_NONE
                for stream in codes}
        env.expect_eq(codes, want, f"model: slot {slot} codes")
        if slot in poisoned:
            env.expect_eq(sorted(codes)[:4], [poisoned[slot][0] + k for k in range(4)],
                          f"model: slot {slot} led by the streams that joined the lead")

    # Where the settled frame of the close before each disable ended
    for n, cycle in sorted(disabled_at.items()):
        ends = [entry[0] for center in bench.centers
                for entry in center.settled.segments.values()
                if entry[2].last and bench.slot_from_header(entry[2]) == n - 1]
        if env.check(ends, f"settled frame of slot {n - 1} received"):
            offset = (min(ends) - cycle) / bm.CORE_MHZ * 1000
            env.notes.append(f"settled frame of slot {n - 1} ended {offset:+.0f} ns from the "
                             f"disable in slot {n + 4}")

    latency = []
    bench.compare(latency=latency)
    leads = latency_of(latency)
    for slot in sorted(poisoned):
        for dest in range(2):
            cycles = leads.get((dest, slot))
            env.notes.append(f"dest {dest} lead latency {cycles} core cycles with "
                             f"{len(poisoned[slot])} poisoned records of streams joining the "
                             f"lead (slot {slot})")
    others = [entry for entry in latency if entry[1] not in poisoned]
    for dest in range(2):
        values = [c for d, s, c in others if d == dest]
        if values:
            env.notes.append(f"dest {dest} lead latency {min(values)} to {max(values)} core "
                             f"cycles in the other slots")
    check_leads(env, latency, range(first, last + 1), "every slot")
    check_settled_frames(env, bench, range(first, last - 1))
    report_error(env, bench)
    bench.quiet_point()
    bench.check_counters(["rs_corrected", "rs_poison", "sb_extrap", "sb_interp", "sb_held",
                          "sb_nodata", "al_records", "rxt_accept"])


# =============================================================================
# Lead streams moved by enables and disables
# =============================================================================

# Streams move just after the real-time close of the slot two before, and
# every record of a slot is sent 5 us into it
MOVE_NS = 4_000
RECORD_NS = 5_000


def moves_bench(env, streams):
    """Real-time streams of 10 us slots to both destinations, acks and
    arrival watchdogs out of reach, the streams listed enabled."""
    bench = bt.Bench(env, streams=JOIN_STREAMS, rate=RATE, deadline_ns=DEADLINE_NS,
                     horizon_ns=HORIZON_NS, future_ns=FUTURE_NS)
    bench.network()
    bench.set_phc()
    env.write(Reg.ACK_DELAY, 0xFFFFFF)
    env.write(Reg.ARRIVAL_ALLOW, 0xFFFFFF)
    bench.slots()
    bench.destinations()
    bench.enable_streams(count=len(streams), first=streams[0])
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    return bench


def send_records(env, bench, stations, slot, streams, errors):
    """Records with errors first, each alone, then the rest."""
    for stream in streams:
        if stream in errors:
            wait_port_idle(env, bench, f"slot {slot} stream {stream}")
            word = env.rng.randrange(16)
            taken = injected_record(env, bench, stations[stream], slot, word, errors[stream])
            env.check(taken, f"slot {slot} stream {stream}: injection into word {word} taken")
    for stream in streams:
        if stream not in errors:
            record = bench.slot_record(stations[stream], slot)
            record.freq = frequency_of(stream)
            bench.send_record(stations[stream], record)


def run_moves(env, bench, slots, moves, errors):
    """moves maps a slot to the streams enabled and disabled just after
    the real-time close before its own, and errors a slot to the ECC_INJECT
    MODE of each stream's record. A stream enabled for the close of slot
    sends its record of that slot once enabled, and a stream disabled for
    it sends none. Returns the streams of each close."""
    mapping = bench.mapping()
    stations = {station.stream: station for station in bench.stations}
    current = set(stations)
    members = {}
    for slot in slots:
        if slot - 1 in moves:
            enable, disable = moves[slot - 1]
            bench.advance_ns(mapping.slot_time(slot) + MOVE_NS)
            for stream in disable:
                env.write(Reg.STREAM_SEL, stream)
                env.write(Reg.STREAM_CTRL, 0)
            for stream in enable:
                bench.enable_streams(count=1, first=stream)
                stations[stream] = bench.stations[-1]
            current = (current - set(disable)) | set(enable)
            send_records(env, bench, stations, slot - 1, enable, errors.get(slot - 1, {}))
        enable, disable = moves.get(slot, ((), ()))
        senders = sorted(current - set(disable))
        members[slot] = sorted(set(senders) | set(enable))
        bench.advance_ns(mapping.slot_time(slot) + RECORD_NS)
        send_records(env, bench, stations, slot, senders, errors.get(slot, {}))
    bench.end_slot(slots[-1])
    return members


def check_moves(env, bench, slots, members, errors):
    """Codes the model gives, every record against it, and every lead
    within the limit. Returns the leads."""
    for slot in slots:
        want = {stream: bm.CODE_EXTRAP if errors.get(slot, {}).get(stream) == ECC_TWO_BITS
                else bm.CODE_NONE for stream in members[slot]}
        env.expect_eq(codes_of(bench, slot), want, f"model: slot {slot} codes")
    latency = []
    bench.compare(latency=latency)
    check_leads(env, latency, slots, "streams moved")
    return latency


def check_moved_counters(env, bench):
    """Corrected words count the anchors read from the store."""
    report_error(env, bench)
    env.log(f"corrected words {bench.counter('rs_corrected')}, "
            f"model {bench.model.counters[bm.COUNTER_INDEX['rs_corrected']]}")
    bench.check_counters(["rs_corrected", "rs_poison", "sb_extrap", "sb_nodata", "al_records",
                          "rxt_accept"])


def test_lead_poison_outside(env):
    """Streams 12 to 15 lead. A stream enabled below them moves stream 15
    to position 4, where its record is read clean, and is disabled for the
    next close, so stream 15 returns to position 3 with the anchor read
    outside the lead. Four streams enabled below move all four out and back
    in the same way. Each move is made once with clean records and once
    with the returning records poisoned. Every anchor carries a one-bit
    error, so an anchor read counts a corrected word. Both leads start
    within the latency limit in every slot and no later than in the same
    close with clean records, and every record and counter matches the
    model."""
    bench = moves_bench(env, [12, 13, 14, 15])
    first = bench.first_slot() + 1
    one, two = ECC_ONE_BIT, ECC_TWO_BITS
    out_one = first + 2
    one_poisoned = out_one + 3
    out_four = one_poisoned + 3
    four_poisoned = out_four + 3
    slots = range(first, four_poisoned + 4)
    moves = {}
    errors = {}
    for close, joiners, poison in ((out_one, [11], False), (one_poisoned, [10], True),
                                   (out_four, [6, 7, 8, 9], False),
                                   (four_poisoned, [2, 3, 4, 5], True)):
        returning = [15] if len(joiners) == 1 else [12, 13, 14, 15]
        moves[close] = (joiners, [])
        moves[close + 1] = ([], joiners)
        errors[close] = {stream: one for stream in returning}
        if poison:
            errors[close + 1] = {stream: two for stream in returning}
    members = run_moves(env, bench, slots, moves, errors)

    for close in (out_one, one_poisoned, out_four, four_poisoned):
        returning = sorted(errors[close])
        env.expect_eq([members[close].index(s) for s in returning],
                      list(range(4, 4 + len(returning))),
                      f"model: slot {close} reads streams {returning} outside the lead")
        env.expect_eq([members[close + 1].index(s) for s in returning],
                      list(range(4 - len(returning), 4)),
                      f"model: slot {close + 1} has streams {returning} back in the lead")
    latency = check_moves(env, bench, slots, members, errors)
    compare_leads(env, latency, one_poisoned + 1, out_one + 1,
                  "with stream 15 poisoned at position 3 after a read outside the lead")
    compare_leads(env, latency, four_poisoned + 1, out_four + 1,
                  "with four lead records poisoned after reads outside the lead")
    check_moved_counters(env, bench)


def test_lead_poison_takeover(env):
    """Streams 5 to 8 lead and 9 to 12 follow. A stream is enabled below
    the lead while the three lowest lead streams are disabled, so the
    joining stream leads at position 0 and the highest lead stream moves
    to position 1, into the place that a disabled stream left. The move is made once with clean records and once more, from
    the new lead, with the record at position 1 poisoned. Streams 13 and 14
    are enabled between the two, so both moved closes hold six streams.
    The anchor at position 1 carries a one-bit error, so its read counts a
    corrected word. Both leads start within the latency limit in every
    slot and no later than in the same close with clean records, and every
    record and counter matches the model."""
    bench = moves_bench(env, list(range(5, 13)))
    first = bench.first_slot() + 1
    one, two = ECC_ONE_BIT, ECC_TWO_BITS
    clean = first + 3
    victim = clean + 4
    slots = range(first, victim + 3)
    moves = {clean: ([4], [5, 6, 7]), clean + 2: ([13, 14], []), victim: ([3], [4, 8, 9])}
    taken = {clean: 8, victim: 10}
    errors = {clean - 1: {8: one}, victim - 1: {10: one}, victim: {10: two}}
    members = run_moves(env, bench, slots, moves, errors)

    for close, stream in taken.items():
        joiner, leavers = moves[close]
        env.expect_eq(max(members[close - 1][:4]), stream,
                      f"model: stream {stream} the highest lead stream before slot {close}")
        env.expect_eq(members[close][:2], [joiner[0], stream],
                      f"model: slot {close} led by stream {joiner[0]} and stream {stream}, "
                      f"streams {leavers} out")
        env.expect_eq(len(members[close]), 6, f"model: slot {close} of six streams")
    latency = check_moves(env, bench, slots, members, errors)
    compare_leads(env, latency, victim, clean,
                  "with position 1 poisoned after its entry was taken")
    check_moved_counters(env, bench)


# =============================================================================
# Real-time closes of one stream back to back
# =============================================================================

# A forward PHC step from 2 us after the slot time lands 3.5 us after the
# next one, past the real-time closes of the two slots before.
STEP_FROM_NS = 2_000
STEP_NS = 11_500


def test_lead_poison_back_to_back(env):
    """One stream. Its records of slots k and k + 1 are placed, and a
    forward PHC step just before the real-time close of k makes the closes
    of k and k + 1 due at once, so the two jobs of the stream follow each
    other. The record of k carries a one-bit error and is the anchor of
    k + 1, so an anchor read counts a corrected word. The step is made once
    with the record of k + 1 clean and once with it poisoned. Both leads of
    every close start within the latency limit, those of the two closes of
    a step counted from the step, and the leads of the second close are no
    later with the poisoned record than with the clean one. Every record
    and counter matches the model."""
    bench = moves_bench(env, [0])
    mapping = bench.mapping()
    stations = {0: bench.stations[0]}
    first = bench.first_slot() + 1
    one, two = ECC_ONE_BIT, ECC_TWO_BITS
    clean = first + 2
    poisoned = clean + 6
    slots = range(first, poisoned + 5)
    errors = {clean: {0: one}, poisoned: {0: one}, poisoned + 1: {0: two}}
    landed = {}

    for slot in slots:
        bench.advance_ns(mapping.slot_time(slot) + RECORD_NS)
        send_records(env, bench, stations, slot, [0], errors.get(slot, {}))

        # Step over the real-time closes of the two slots before
        if slot - 1 in (clean, poisoned):
            bench.advance_ns(mapping.slot_time(slot + 1) + STEP_FROM_NS)
            env.write(Reg.PHC_SEC_HI, 0)
            env.write(Reg.PHC_SEC_LO, 0)
            env.write(Reg.PHC_NS, STEP_NS)
            env.write(Reg.PHC_CMD, bt.PHC_ADD)
            landed[slot - 1] = env.bridge.cycle_of_last_access + 8
            bench.phc.step(landed[slot - 1], STEP_NS)
    bench.end_slot(slots[-1])

    for slot in slots:
        want = {0: bm.CODE_EXTRAP if errors.get(slot, {}).get(0) == two else bm.CODE_NONE}
        env.expect_eq(codes_of(bench, slot), want, f"model: slot {slot} codes")
    for k, cycle in landed.items():
        for slot in (k, k + 1):
            env.expect_eq(bench.expected.get(slot, {}).get("deadline_cycle"), cycle,
                          f"model: slot {slot} closed at the step")
    latency = []
    bench.compare(latency=latency)
    check_leads(env, latency, slots, "every close, those of a step counted from the step")
    compare_leads(env, latency, poisoned + 1, clean + 1,
                  "from the step, second of two closes back to back, poisoned")
    check_moved_counters(env, bench)


# =============================================================================
# Leads behind draining streams
# =============================================================================

# 40 us slots of a 1 ms base keep the egress of 64 streams at MTU 1,500 with
# both streams to both centers below 75 % of the port, where 10 us slots
# would need three times the port. The deadline falls 20 us into the second
# period after the slot time, after the records of 64 stations have reached
# the port, and the horizon 28 us into the fourth.
DRAIN_RATE = 25
DRAIN_BASE_NS = 1_000_000
DRAIN_DEADLINE_NS = 100_000
DRAIN_HORIZON_NS = 188_000
DRAIN_FUTURE_NS = 40_000
DRAIN_MTU = 1_500
DRAIN_LEAD_RECORDS = 4

# Stations queue their records 1 to 2 us into each slot. The streams are
# disabled 2 us before the real-time close that follows the normal slots.
# From then on DRAINED is read 5 us into each slot, after the settled walk
# of the slot before, and 24 us into it, between the real-time and the
# settled close.
DRAIN_SEND_NS = (1_000, 2_000)
DRAIN_BEFORE_NS = 2_000
DRAIN_POLL_NS = (5_000, 24_000)
DRAIN_NORMAL_SLOTS = 3
DRAIN_AFTER_SLOTS = 2
DRAIN_SLOT_LIMIT = 12
DRAIN_EGRESS_NS = 30_000
DRAIN_AWAIT_GUARD_NS = 2_000


class DrainBench(SettledBench):
    """Settled bench that notes the streams still draining at each
    real-time close, which its walk visits without a job."""

    def __init__(self, env, **kwargs):
        super().__init__(env, **kwargs)
        self.draining_at = {}

    def take_close(self, close_cycle):
        kind, slot, _ = self.model.next_close()
        if kind == "rt":
            self.draining_at[slot] = sorted(self.model.draining)
        super().take_close(close_cycle)


def drain_bench(env, streams, dest_ipv6):
    """A station with one sealed stream on each of the first streams
    streams, both centers with real-time and settled streams, and acks to
    the stations and arrival watchdogs out of reach."""
    bench = DrainBench(env, streams=streams, rate=DRAIN_RATE, base_ns=DRAIN_BASE_NS,
                       deadline_ns=DRAIN_DEADLINE_NS, horizon_ns=DRAIN_HORIZON_NS,
                       future_ns=DRAIN_FUTURE_NS, dest_ipv6=dest_ipv6,
                       timers={"ACK_DELAY": 0xFFFFFF, "ARRIVAL_ALLOW": 0xFFFFFF})
    if not env.expect_eq(bench.stream_count, streams,
                         f"streams of the build (NUM_STREAMS {bench.model.num_streams})"):
        return None
    bench.bring_up(writes=[(Reg.MTU, DRAIN_MTU), (Reg.LEAD_RECORDS, DRAIN_LEAD_RECORDS)])
    return bench


def send_spread(bench, slot, streams):
    """Each listed station queues its record of slot at its own time 1 to
    2 us into the slot, and the port takes them back to back."""
    start = bench.mapping().slot_time(slot)
    first, last = DRAIN_SEND_NS
    for position, stream in enumerate(streams):
        bench.advance_ns(start + first + (last - first) * position / max(1, len(streams) - 1))
        station = bench.stations[stream]
        bench.send_record(station, bench.slot_record(station, slot))


def poll_drained(env, bench, streams, where):
    """STREAM_CTRL of every disabled stream against the model. A stream
    that the model drained in a settled close is read only once that
    close's walk has ended, which the last segment of its frame shows.
    Returns the streams that read DRAINED."""
    walks = {bench.model.drain_walk(stream) for stream in streams} - {None}
    limit = bench.model.next_close()[2] - DRAIN_AWAIT_GUARD_NS
    for kind, slot in sorted(walks):
        if kind == "st":
            env.check(bench.await_settled_end(slot, limit),
                      f"{where}: settled walk of slot {slot} ended before the next close")
    wrong = []
    drained = set()
    for stream in streams:
        env.write(Reg.STREAM_SEL, stream)
        value, err = env.read(Reg.STREAM_CTRL)
        if (value, err) != (bench.model.stream_state(stream), 0):
            wrong.append((stream, value, err))
        if value & 0x2:
            drained.add(stream)
    env.expect_eq(wrong[:4], [], f"{where}: STREAM_CTRL of the {len(streams)} disabled streams "
                                 f"(stream, value, PSLVERR)")
    return drained


def disable_streams(env, bench, streams, close_slot):
    """ENABLE 0 written to every listed stream, all before the real-time
    close of close_slot."""
    close = bench.mapping().slot_time(close_slot) + DRAIN_DEADLINE_NS
    began = bench.now_ns()
    for stream in streams:
        env.write(Reg.STREAM_SEL, stream)
        env.write(Reg.STREAM_CTRL, 0)
    ended = bench.now_ns()
    env.log(f"disables written {float(close - began) / 1000:.2f} to "
            f"{float(close - ended) / 1000:.2f} us before the real-time close of slot "
            f"{close_slot}")
    env.check(ended < close, "disables written before the close")


def egress_share(env, bench, first, last):
    """Bytes on the wire with FCS, preamble and gap from the real-time
    close of first to that of last, over that time."""
    start = bench.expected[first]["deadline_cycle"]
    end = bench.expected[last]["deadline_cycle"]
    wire = sum(len(frame) + WIRE_OVERHEAD for cycle, frame, abort in bench.bridge.tx
               if not abort and start <= cycle < end)
    share = wire * NS_PER_BYTE / float(bench.phc.at(end) - bench.phc.at(start))
    env.notes.append(f"egress {100 * share:.0f} % of the port from the real-time close of slot "
                     f"{first} to that of slot {last}")


def drain_run(env, streams, disabled, dest_ipv6=(False, False)):
    """streams stations send a record every slot. After the normal slots
    the disabled streams are switched off 2 us before a real-time close,
    and the rest send on until every disabled stream reads DRAINED, plus
    two slots. Every lead is checked against the limit, every real-time
    and settled frame and the counters against the model, and DRAINED
    against the model at every poll."""
    bench = drain_bench(env, streams, dest_ipv6)
    if bench is None:
        return
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    while mapping.slot_time(first) + DRAIN_SEND_NS[0] <= bench.now_ns():
        first += 1
    close_slot = first + DRAIN_NORMAL_SLOTS
    disable_ns = mapping.slot_time(close_slot) + DRAIN_DEADLINE_NS - DRAIN_BEFORE_NS
    enabled = list(range(streams))
    lead = [stream for stream in enabled if stream not in disabled][:DRAIN_LEAD_RECORDS]
    env.log(f"{streams} streams, {len(disabled)} disabled {DRAIN_BEFORE_NS} ns before the "
            f"real-time close of slot {close_slot}, lead streams {lead}, "
            f"{bench.model.records_per_segment()} records a segment")

    # Traffic, the disable and two DRAINED polls in every slot after it
    drained = set()
    drained_slot = None
    polls = []
    slot = first
    while True:
        send_spread(bench, slot, enabled)
        start = mapping.slot_time(slot)
        steps = [(start + offset, "poll") for offset in DRAIN_POLL_NS]
        if start <= disable_ns < mapping.slot_time(slot + 1):
            steps.append((disable_ns, "disable"))
        for when, step in sorted(steps):
            if step == "disable":
                bench.advance_ns(when)
                disable_streams(env, bench, disabled, close_slot)
                enabled = [stream for stream in enabled if stream not in disabled]
                continue
            if when <= disable_ns:
                continue
            bench.advance_ns(when)
            where = f"slot {slot} + {float(when - start) / 1000:.0f} us"
            drained = poll_drained(env, bench, disabled, where)
            polls.append((where, len(drained)))

            # An enable before the stream has drained is refused
            if len(polls) == 1:
                env.write(Reg.STREAM_SEL, disabled[0])
                env.write(Reg.STREAM_CTRL, 1)
                env.expect_eq(env.read(Reg.STREAMS_ON)[0], streams - len(disabled),
                              "STREAMS_ON while the disabled streams drain")
        if drained_slot is None and len(drained) == len(disabled):
            drained_slot = slot
        if drained_slot is not None and slot >= drained_slot + DRAIN_AFTER_SLOTS:
            break
        if slot >= close_slot + DRAIN_SLOT_LIMIT:
            break
        slot += 1
    last = slot
    if not env.check(drained_slot is not None, f"every disabled stream drained by slot {last}"):
        bench.log_counters()
    for where, count in polls:
        env.log(f"{where}: {count} of {len(disabled)} disabled streams read DRAINED")

    # Last settled frame out, then the closes stop and the egress drains
    limit = mapping.slot_time(last) + DRAIN_HORIZON_NS + mapping.period
    env.check(bench.await_settled_end(last, limit),
              f"settled frame of slot {last} on the wire within a period of its close")
    bench.quiet_point()
    bench.control(align=False)
    bench.advance_to(bench.bridge.cycle + cycles(DRAIN_EGRESS_NS))

    # Leads, with the streams that each close still visits ahead of its lead
    latency = []
    bench.compare(latency=latency)
    slots = sorted(bench.expected)
    check_leads(env, latency, slots, "every close")
    leads = latency_of(latency)
    groups = {}
    for close in slots:
        visited = bench.draining_at.get(close, [])
        ahead = len([stream for stream in visited if stream < lead[-1]])
        values = [leads.get((dest, close)) for dest in range(2)]
        env.log(f"slot {close}: {len(visited)} streams draining, {ahead} before the last lead "
                f"stream, leads {values[0]} and {values[1]} core cycles")
        groups.setdefault(ahead, []).append(values)
    for ahead, values in sorted(groups.items()):
        for dest in range(2):
            seen = [value[dest] for value in values if value[dest] is not None]
            if seen:
                env.notes.append(f"dest {dest} lead {min(seen)} to {max(seen)} core cycles in "
                                 f"{len(seen)} closes with {ahead} draining streams before the "
                                 f"last lead stream")

    # Settled frames, senders and counters
    egress_share(env, bench, first, close_slot)
    check_settled_frames(env, bench, range(first, last + 1))
    env.expect_eq(bench.counter("ob_rt_drop"), 0, "counter CNT_OB_RT_DROP")
    bench.check_counters(["rxt_accept", "rxt_disabled", "cr_data", "al_records", "al_late",
                          "al_past", "al_drain_drop", "al_rt_close", "al_st_close", "sb_held",
                          "sb_extrap", "sb_interp", "sb_nodata", "ob_segments"])
    bench.check_traffic_counters()
    bench.check_tx_counts()


def test_lead_drain_ahead(env):
    """64 streams, streams 0 to 59 disabled, so 60 draining streams come
    before the four lead streams in every real-time walk until they have
    drained."""
    drain_run(env, 64, list(range(60)))


def test_lead_drain_ahead_ip6(env):
    """lead_drain_ahead with an IPv6 primary and an IPv4 backup."""
    drain_run(env, 64, list(range(60)), dest_ipv6=(True, False))


def test_lead_drain_between(env):
    """40 streams, the even streams disabled, so streams 1, 3, 5 and 7 lead
    with draining streams before and between them."""
    drain_run(env, 40, list(range(0, 40, 2)))


def test_lead_drain_between_ip6(env):
    """lead_drain_between with an IPv6 primary and an IPv4 backup."""
    drain_run(env, 40, list(range(0, 40, 2)), dest_ipv6=(True, False))
