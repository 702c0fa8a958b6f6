# =============================================================================
# bpdc_tests_subst.py : top-level tests of extrapolation and interpolation
# =============================================================================

import bpdc_model as bm
import bpdc_peer as bp
import bpdc_subst_model as sm
import bpdc_tests as bt
from bpdc_model import Reg

# Frequency deviations in µHz given to the streams in turn, so that a 20 µs
# slot turns a phasor by up to about a quarter of a radian
FREQUENCIES = (0, 1_000_000, -1_000_000, 250_000_000, -250_000_000, 2**31 - 1, -2**31,
               37_000_123)

ECC_ONE_BIT = 1
ECC_TWO_BITS = 2

IRQ_POISON = 1 << bm.IRQ_BITS["poison"]


# =============================================================================
# Helpers
# =============================================================================

def frequency_of(stream):
    return FREQUENCIES[stream % len(FREQUENCIES)]


def send_slot(bench, slot, streams=None, lead_ns=1_000):
    """Like the bench's own, with each stream's fixed frequency deviation."""
    streams = range(len(bench.stations)) if streams is None else streams
    bench.advance_ns(bench.mapping().slot_time(slot) + lead_ns)
    for index in streams:
        station = bench.stations[index]
        record = bench.slot_record(station, slot)
        record.freq = frequency_of(index)
        bench.send_record(station, record)


def codes_of(bench, slot):
    """Codes the model gave the real-time records of a slot, per stream."""
    packets = bench.expected.get(slot, {}).get("packets", {}).get(0, [])
    return {record.stream: record.code for _, _, records, *_ in packets for record in records}


def ecc_inject(env, mode, word):
    env.write(Reg.ECC_INJECT, (word << 16) | mode)


def report_error(env, bench):
    env.log(f"worst substituted phasor error {bench.worst_phasor_error} LSB "
            f"(limit {sm.TOLERANCE_LSB})")
    env.notes.append(f"worst substituted phasor error {bench.worst_phasor_error} LSB")


# =============================================================================
# Real-time stream
# =============================================================================

def test_subst_extrap(env):
    """Missing records extrapolated from the real-time anchor over one to
    four slots at frequencies up to full scale, a stream with no anchor yet,
    and every record and counter checked."""
    bench = bt.Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    streams = range(len(bench.stations))
    missing = {first: {15}, first + 1: {1, 2, 3, 15}, first + 2: {2, 3, 4, 15},
               first + 3: {3, 4, 5, 6, 7, 15}, first + 4: {4, 5, 6, 7, 15},
               first + 5: set(range(8, 15)), first + 6: {0, 5, 9}}
    for slot in range(first, first + 8):
        send_slot(bench, slot, [s for s in streams if s not in missing.get(slot, set())])
    bench.end_slot(first + 8)

    codes = [code for slot in range(first, first + 8) for code in codes_of(bench, slot).values()]
    env.check(codes.count(bm.CODE_EXTRAP) >= 20,
              f"{codes.count(bm.CODE_EXTRAP)} extrapolated records predicted")
    env.check(codes.count(bm.CODE_NODATA) >= 1, "a stream with no anchor gives no data")
    bench.compare()
    report_error(env, bench)
    bench.check_counters(["sb_extrap", "sb_held", "sb_nodata", "al_records", "rxt_accept"])
    bench.check_traffic_counters()


def test_subst_extrap_long_gap(env):
    """At 10 reports per second (100 µs slots in the scaled base) streams
    miss one to ten slots in a row, so a phasor at a 32-bit end of the
    frequency deviation turns by more than a turn before the next record."""
    bench = bt.Bench(env, rate=10, deadline_ns=20_000, horizon_ns=150_000)
    bench.bring_up()
    first = bench.first_slot() + 1
    streams = range(len(bench.stations))
    send_slot(bench, first)
    for slot in range(first + 1, first + 12):
        gap = slot - first
        send_slot(bench, slot, [s for s in streams if not 0 < gap <= s % 11])
    bench.end_slot(first + 12)

    codes = [code for slot in range(first + 1, first + 12)
             for code in codes_of(bench, slot).values()]
    env.check(codes.count(bm.CODE_EXTRAP) >= 50,
              f"{codes.count(bm.CODE_EXTRAP)} extrapolated records predicted")
    bench.compare()
    report_error(env, bench)
    bench.check_counters(["sb_extrap", "sb_held", "sb_nodata"])


def test_subst_hold_toggle(env):
    """HOLD_MODE set and cleared between slots: each slot's substitutes are
    held or extrapolated by the bit at its deadline."""
    bench = bt.Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    streams = range(len(bench.stations))
    send_slot(bench, first)
    hold = False
    for slot in range(first + 1, first + 9):
        send_slot(bench, slot, [s for s in streams if s % 3 != slot % 3])

        # Halfway between the arrivals and the deadline
        if slot % 2 == 0:
            hold = not hold
            bench.advance_ns(mapping.slot_time(slot) + 5_000)
            bench.control(hold=hold)
    bench.end_slot(first + 9)

    held = [slot for slot in range(first + 1, first + 9)
            if bm.CODE_HELD in codes_of(bench, slot).values()]
    extrapolated = [slot for slot in range(first + 1, first + 9)
                    if bm.CODE_EXTRAP in codes_of(bench, slot).values()]
    env.log(f"slots held {held}, extrapolated {extrapolated}")
    env.check(held and extrapolated and not set(held) & set(extrapolated),
              "each slot either held or extrapolated, and both seen")
    bench.compare()
    report_error(env, bench)
    bench.check_counters(["sb_extrap", "sb_held", "sb_nodata"])


def test_subst_poison(env):
    """Records poisoned through ECC_INJECT never become the anchor. A
    poisoned record with an anchor is extrapolated from it, the next
    missing slot is extrapolated from the same older anchor, and a poisoned
    first record of a stream gives no data. A one-bit error is corrected."""
    bench = bt.Bench(env)
    bench.bring_up()
    env.write(Reg.IRQ_ENABLE, IRQ_POISON)
    first = bench.first_slot() + 1
    streams = list(range(len(bench.stations)))
    mapping = bench.mapping()

    # Stream 0 starts with a poisoned record, so it has no anchor
    bench.advance_ns(mapping.slot_time(first) + 1_000)
    ecc_inject(env, ECC_TWO_BITS, 7)
    send_slot(bench, first, streams)
    send_slot(bench, first + 1, streams)

    # Stream 5: poisoned, then missing, then back
    bench.advance_ns(mapping.slot_time(first + 2) + 500)
    ecc_inject(env, ECC_TWO_BITS, 3)
    send_slot(bench, first + 2, [5] + [s for s in streams if s != 5])
    send_slot(bench, first + 3, [s for s in streams if s != 5])

    # Stream 9: a one-bit error in its phasor word, corrected on every read
    bench.advance_ns(mapping.slot_time(first + 4) + 500)
    ecc_inject(env, ECC_ONE_BIT, 12)
    send_slot(bench, first + 4, [9] + [s for s in streams if s != 9])
    send_slot(bench, first + 5, [s for s in streams if s != 9])
    send_slot(bench, first + 6, streams)
    bench.end_slot(first + 6)

    env.expect_eq(codes_of(bench, first).get(0), bm.CODE_NODATA, "model: poisoned first record")
    env.expect_eq(codes_of(bench, first + 2).get(5), bm.CODE_EXTRAP,
                  "model: poisoned record with an anchor")
    env.expect_eq(env.read(Reg.ECC_INJECT)[0] & 0x3, 0, "ECC_INJECT MODE reads 0 once used")
    bench.compare()
    report_error(env, bench)
    bench.check_counters(["rs_poison", "rs_corrected", "sb_extrap", "sb_nodata"])
    status, _ = env.read(Reg.IRQ_STATUS)
    env.check(status & IRQ_POISON, f"poison interrupt raised (IRQ_STATUS {status:#x})")


def test_subst_latency(env):
    """Lead latency at both destinations when every record of the lead
    segment is extrapolated, with acks due at the deadline."""
    bench = bt.Bench(env)
    bench.network()
    bench.set_phc()
    env.write(Reg.TICK_DIV, 48)
    env.write(Reg.ACK_DELAY, 85)
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    first = bench.first_slot() + 1
    lead = bench.model.lead_records
    streams = range(len(bench.stations))
    send_slot(bench, first)
    slots = range(first + 1, first + 9)
    for slot in slots:
        send_slot(bench, slot, [s for s in streams if s >= lead and s % 5 != slot % 5])
    bench.end_slot(slots[-1])

    for slot in slots:
        leads = [codes_of(bench, slot).get(stream) for stream in range(lead)]
        env.check(leads == [bm.CODE_EXTRAP] * lead, f"model: slot {slot} lead records {leads}")
    latency = []
    bench.compare(latency=latency)
    for dest, slot, cycles in latency:
        if slot in slots:
            env.log(f"lead latency dest {dest} slot {slot}: {cycles} core cycles")
            env.check(0 <= cycles <= bt.LATENCY_LIMIT,
                      f"dest {dest} slot {slot} lead latency {cycles} cycles")
    for dest in range(2):
        values = [c for d, s, c in latency if d == dest and s in slots]
        if values:
            env.notes.append(f"dest {dest} lead latency {min(values)} to {max(values)} core "
                             f"cycles, every lead record extrapolated")
    env.expect_eq(len([1 for _, s, _ in latency if s in slots]), 2 * len(slots),
                  "latency measured for every slot and destination")
    report_error(env, bench)


# =============================================================================
# Settled stream
# =============================================================================

def settled_observed(bench):
    """Records of the settled stream per (destination, slot, stream), from
    the first copy of each segment that left."""
    found = {}
    for decoded, _ in bench.decoded():
        payload = bytes.fromhex(decoded["udp.payload"].replace(":", ""))
        if len(payload) < bm.THDR_BYTES + bm.SEG_HDR_BYTES:
            continue
        for center in bench.centers:
            header = bm.TransportHeader.unpack(payload)
            if decoded["eth.dst"].lower() != bm.mac_text(center.mac) or \
                    header.stream != center.settled_stream or header.ptype != bm.PTYPE_DATA:
                continue
            plain = center.keys.open(payload)
            if plain is None:
                continue
            segment = bm.SegmentHeader.unpack(plain)
            slot = bench.slot_from_header(segment)
            body = plain[bm.SEG_HDR_BYTES:]
            for position in range(len(body) // bm.RECORD_BYTES):
                record = bm.Record.unpack(body[128 * position:128 * (position + 1)])
                found.setdefault((center.index, slot, record.stream), record)
    return found


def test_subst_settled_interp(env):
    """Settled frames fill gaps of one to nine missing slots between two
    records: interpolated up to eight, extrapolated past the gap limit, a
    late record sent as measured with the late bit, and a poisoned later
    end extrapolated."""
    bench = bt.Bench(env, horizon_ns=200_000)
    bench.network()
    bench.set_phc()
    bench.slots()
    for index in range(2):
        center = bp.ControlCenter(env, index)
        bench.centers.append(center)
        bench.rekey(center, 0)
        bench.program_destination(center, True, rt=True, settled=True)
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    streams = list(range(len(bench.stations)))

    # Stream s misses slots first+1 to first+gap[s]
    gaps = {0: 1, 1: 2, 2: 3, 3: 8, 4: 8, 5: 9, 6: 4, 7: 1, 8: 5, 9: 6, 10: 7, 11: 8}
    late_stream = 12
    poison_stream = 13
    last = first + 12
    for slot in range(first, last):
        present = [s for s in streams if not 0 < slot - first <= gaps.get(s, 0)]
        if slot == first + 3:
            present.remove(late_stream)
        if slot == first + 4:
            # The later end of stream 13's gap reads poisoned
            present.remove(poison_stream)
            bench.advance_ns(mapping.slot_time(slot) + 500)
            ecc_inject(env, ECC_TWO_BITS, 4)
            present.insert(0, poison_stream)
        if slot in (first + 2, first + 3):
            present.remove(poison_stream)
        send_slot(bench, slot, present)
        if slot == first + 3:
            # After the real-time deadline, before the horizon
            bench.advance_ns(mapping.slot_time(slot) + bench.deadline_ns + 2_000)
            station = bench.stations[late_stream]
            record = bench.slot_record(station, slot)
            record.freq = frequency_of(late_stream)
            bench.send_record(station, record)
    bench.advance_ns(mapping.slot_time(last) + bench.horizon_ns + 30_000)
    bench.end_slot(bench.model.rt_next - 1)

    observed = settled_observed(bench)
    predicted = {slot: records for slot, records in bench.model.settled_out.items()
                 if first <= slot < last}
    codes = [r.code for records in predicted.values() for r in records]
    env.log(f"model: {codes.count(bm.CODE_INTERP)} interpolated, "
            f"{codes.count(bm.CODE_EXTRAP)} extrapolated, "
            f"{sum(1 for records in predicted.values() for r in records if r.late)} late")
    env.check(codes.count(bm.CODE_INTERP) > 40, "model: interpolated records predicted")
    for (dest, slot, stream), got in sorted(observed.items()):
        if slot not in predicted:
            continue
        want = next((r for r in predicted[slot] if r.stream == stream), None)
        if env.check(want is not None, f"dest {dest} slot {slot} stream {stream} expected"):
            bench.compare_record(f"settled dest {dest} slot {slot} stream {stream}", got, want)
    missing = [(dest, slot) for dest in range(2) for slot in predicted
               if not any(key[:2] == (dest, slot) for key in observed)]
    env.expect_eq(missing, [], "settled frames of every slot at both destinations")
    bench.compare()
    report_error(env, bench)
