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
    bench.network()
    bench.set_phc()
    bench.slots()
    bench.timers()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.MTU, 240)
    env.write(Reg.EPOCH, 0x10)
    bench.control()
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
    bench.network()
    bench.set_phc()
    bench.slots()
    bench.timers()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.MTU, mtu)
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    return bench


def check_settled_frames(env, bench, slots):
    """Every settled frame of the slots complete at both centers and equal
    to the model, and each sender's state sound."""
    frames = bench.compare_settled()
    for index in range(2):
        got = [slot for slot in slots
               if sum(len(seen[2]) for seen in frames[index].get(slot, {}).values())
               == len(bench.stations)]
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
    the lead and stream 0 takes an entry of the lead cache. The lead
    records of streams 1 to 3 are poisoned in that close and all four in
    the two closes after it, and both leads start within the latency limit
    in every one of them. Stream 0 is then disabled, so stream 4 returns to
    the lead with its anchor read outside it, and its record poisoned there
    gives the latency of a lead record whose anchor is not cached. Every
    anchor carries a one-bit error, so each anchor read counts a corrected
    word, and the count shows which anchors came from the cache."""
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
            env.log(f"dest {dest} with stream 4's anchor not cached: lead latency {cycles}")
            env.notes.append(f"dest {dest} lead latency {cycles} core cycles, one poisoned "
                             f"lead record at position 3 with no cached anchor")
    report_error(env, bench)
    env.log(f"corrected words {bench.counter('rs_corrected')}, "
            f"model {bench.model.counters[bm.COUNTER_INDEX['rs_corrected']]}")
    bench.check_counters(["rs_corrected", "rs_poison", "sb_extrap", "sb_nodata", "al_records",
                          "rxt_accept"])
