# =============================================================================
# bpdc_tests_load.py : real-time leads and settled pace under egress load
# =============================================================================

import math

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests import LATENCY_LIMIT
from bpdc_tests_settled import SettledBench, cycles

# Slots of 10 us on a 200 us base. The deadline falls 3 us into the third
# period from the slot time and the horizon 7 us into the fifth, so the
# real-time and settled closes never meet.
BASE_NS = 200_000
RATE = 20
DEADLINE_NS = 23_000
HORIZON_NS = 47_000
FUTURE_NS = 10_000
LEAD_RECORDS = 4
SLOTS = 12

# Each station queues its packet at its own time in this span of the slot,
# and the port takes the packets back to back
SEND_FIRST_NS = 1_000
SEND_LAST_NS = 2_500

# Wire time of a frame: FCS, preamble and the minimum gap on top of its bytes
NS_PER_BYTE = 0.8
WIRE_OVERHEAD = 24

# Load from the fourth real-time close of the run to the twelfth
LOAD_FIRST_CLOSE = 3
LOAD_LAST_CLOSE = 11

ETHER_OFFSETS = {0x0800: 42, 0x86DD: 62}

DRAIN_PERIODS = 40
DRAIN_STEP_NS = 1_000
ACK_WAIT_NS = 20_000
SETTLED_DONE_NS = 52_000


# =============================================================================
# Bench
# =============================================================================

class LoadBench(SettledBench):
    """Settled bench that spreads the stations' sends over the start of
    each slot and reads every data packet back from the wire with the
    cycles of its first and last beat."""

    def __init__(self, env, **kwargs):
        super().__init__(env, **kwargs)
        self.wire = []
        self.wire_read = 0
        self.arrivals = {}

    def send_spread(self, slot):
        start = self.mapping().slot_time(slot)
        count = len(self.stations)
        numbers = []
        for index, station in enumerate(self.stations):
            offset = SEND_FIRST_NS + (SEND_LAST_NS - SEND_FIRST_NS) * index / max(1, count - 1)
            self.advance_ns(start + offset)
            self.send_record(station, self.slot_record(station, slot))
            numbers.append(self.bridge.rx_frames - 1)
        self.arrivals[slot] = numbers

    def arrival_span(self, slot):
        """ns from the slot time to the last beat of the first and of the
        last packet of the slot at the port."""
        ends = self.bridge.rx_ends
        numbers = [n for n in self.arrivals.get(slot, []) if n < len(ends)]
        if not numbers:
            return None
        start = self.mapping().slot_time(slot)
        return tuple(float(self.phc.at(ends[n][0]) - start) for n in (numbers[0], numbers[-1]))

    def data_packets(self):
        """Every real-time and settled packet on the wire as (kind, dest,
        slot, segment, first cycle, last cycle, aborted). A packet that
        does not open has slot None."""
        bridge = self.bridge
        while self.wire_read < len(bridge.tx):
            number = self.wire_read
            self.wire_read += 1
            cycle, frame, abort = bridge.tx[number]
            center = next((c for c in self.centers if bytes(frame[0:6]) == c.mac), None)
            offset = ETHER_OFFSETS.get(int.from_bytes(frame[12:14], "big")) \
                if len(frame) >= 14 else None
            if center is None or offset is None or \
                    len(frame) < offset + bm.THDR_BYTES + bm.SEG_HDR_BYTES:
                continue
            payload = bytes(frame[offset:])
            header = bm.TransportHeader.unpack(payload)
            kind = {center.rt_stream: "rt", center.settled_stream: "st"}.get(header.stream)
            if header.ptype != bm.PTYPE_DATA or kind is None:
                continue
            opened = None if abort else center.keys.open(payload)
            segment = bm.SegmentHeader.unpack(opened) if opened else None
            slot = self.slot_from_header(segment) if segment else None
            self.wire.append((kind, center.index, slot, segment, cycle,
                              bridge.tx_last[number], bool(abort)))
        return self.wire

    def settled_ends(self, dest):
        """Per settled slot, the last beat of the last segment of its frame
        to dest, or None while that segment has not left. A frame whose
        other segments are missing is found by the comparison with the
        model."""
        seen = {}
        for kind, index, slot, segment, _, last, abort in self.data_packets():
            if kind == "st" and index == dest and slot is not None and not abort and \
                    segment.last:
                seen.setdefault(slot, last)
        return {slot: seen.get(slot) if expect["packets"].get(dest) else None
                for slot, expect in self.settled_expected.items()}

    def backlog(self, dests, closed_by=None):
        """Settled slots closed by the model, by cycle closed_by if given,
        whose frame has not ended for every destination."""
        closes = self.settled_expected
        return sorted({slot for dest in dests for slot, end in self.settled_ends(dest).items()
                       if end is None and (closed_by is None
                                           or closes[slot]["close_cycle"] <= closed_by)})

    def pace_bound(self, slot):
        """The test's own limit for a settled frame: its last beat before
        the settled close of the next slot plus one period."""
        mapping = self.mapping()
        return self.phc.cycle_of(mapping.slot_time(slot + 1) + self.horizon_ns + mapping.period)


# =============================================================================
# Run and checks
# =============================================================================

def load_bench(env, stations, mtu, dests, rate=RATE, base_ns=BASE_NS,
               deadline_ns=DEADLINE_NS, horizon_ns=HORIZON_NS, future_ns=FUTURE_NS):
    """Stations with one sealed stream each, real-time and settled streams
    to the enabled destinations, no loss, arrival watchdogs out of reach."""
    bench = LoadBench(env, streams=stations, rate=rate, base_ns=base_ns,
                      deadline_ns=deadline_ns, horizon_ns=horizon_ns, future_ns=future_ns,
                      dests=dests, timers={"ARRIVAL_ALLOW": 0xFFFFFF})
    env.check(bench.stream_count == stations,
              f"build holds {stations} streams (NUM_STREAMS {bench.model.num_streams})")
    bench.bring_up(writes=[(Reg.MTU, mtu), (Reg.LEAD_RECORDS, LEAD_RECORDS)])
    return bench


def run_slots(env, bench, slots):
    """Traffic of every slot and closes on until the last slot's settled
    frame is due. The aligner is stopped at a quiet point once the settled
    walks are less than a period behind the closes, then the egress is
    drained of every settled frame that the model closed."""
    for slot in slots:
        bench.send_spread(slot)
    bench.advance_to(bench.pace_bound(slots[-1]))

    # A close still waiting at the stop would never be taken, while the
    # model takes every close on time
    dests = [d for d in range(2) if bench.dest_on[d]]
    period = cycles(bench.mapping().period)
    limit = bench.bridge.cycle + DRAIN_PERIODS * period
    while bench.backlog(dests, bench.bridge.cycle - period) and bench.bridge.cycle < limit:
        bench.advance_to(bench.bridge.cycle + cycles(DRAIN_STEP_NS))
    env.expect_eq(bench.backlog(dests, bench.bridge.cycle - period), [],
                  f"settled frames more than a period behind their close after "
                  f"{DRAIN_PERIODS} more periods")
    bench.quiet_point()
    bench.control(align=False)

    limit = bench.bridge.cycle + DRAIN_PERIODS * period
    while bench.backlog(dests) and bench.bridge.cycle < limit:
        bench.advance_to(bench.bridge.cycle + cycles(DRAIN_STEP_NS))
    env.expect_eq(bench.backlog(dests), [], f"settled frames still not on the wire "
                                            f"{DRAIN_PERIODS} periods after the stop")
    bench.advance_to(bench.bridge.cycle + cycles(ACK_WAIT_NS))
    last_close = max(expect["close_cycle"] for expect in bench.settled_expected.values())
    bench.advance_to(max(bench.bridge.cycle, last_close + cycles(SETTLED_DONE_NS)))


def check_leads(env, bench, dests):
    """Every real-time frame against the model, and every lead within the
    latency limit. Returns {(dest, slot): cycles}."""
    latency = []
    bench.compare(latency=latency)
    leads = {(dest, slot): value for dest, slot, value in latency}
    for (dest, slot), value in sorted(leads.items()):
        env.check(0 <= value <= LATENCY_LIMIT,
                  f"dest {dest} slot {slot} lead latency {value} cycles (limit {LATENCY_LIMIT})")
    for dest in dests:
        measured = sorted(slot for d, slot in leads if d == dest)
        env.expect_eq(measured, sorted(bench.expected), f"dest {dest} leads measured")
        values = [value for (d, _), value in leads.items() if d == dest]
        if values:
            env.notes.append(f"dest {dest} lead latency {min(values)} to {max(values)} core "
                             f"cycles over {len(values)} slots")
    return leads


def check_drops(env, bench):
    """No real-time copy dropped and no frame cut. Returns the real-time
    segments missing per (dest, slot) against the model."""
    aborted = [(cycle, len(frame)) for cycle, frame, abort in bench.bridge.tx if abort]
    env.expect_eq(aborted[:4], [], "frames ended by an abort beat")
    env.expect_eq(bench.counter_at("ob_rt_drop"), 0, "counter CNT_OB_RT_DROP")
    env.expect_eq(bench.counter("tx_abort"), 0, "counter CNT_TX_ABORT")
    for name in ("tt_abandon", "tt_buf_full"):
        env.expect_eq(bench.counter_at(name), 0, f"counter CNT_{name.upper()}")
    seen = {}
    for kind, dest, slot, segment, _, _, abort in bench.data_packets():
        if kind == "rt" and slot is not None and not abort:
            seen.setdefault((dest, slot), set()).add(segment.seg_index)
    missing = {}
    for slot, expect in bench.expected.items():
        for dest, packets in expect["packets"].items():
            want = {es.seg_index for _, es, _, _, _ in packets}
            missing[(dest, slot)] = len(want - seen.get((dest, slot), set()))
    return missing


def check_pace(env, bench, dests, slots):
    """Each traffic slot's settled frame has left the port before the
    settled close of the next slot plus one period. Neither the
    requirements nor the specification bound this time, so the limit is
    the test's own. Returns {(dest, slot): cycles from the settled close
    to the frame's last beat}."""
    period = cycles(bench.mapping().period)
    lags = {}
    for dest in dests:
        ends = bench.settled_ends(dest)
        for slot in slots:
            expect = bench.settled_expected.get(slot)
            if not env.check(expect is not None, f"model: settled close of slot {slot} taken"):
                continue
            end = ends.get(slot)
            if not env.check(end is not None, f"dest {dest} settled frame of slot {slot} ended"):
                continue
            lag = lags[(dest, slot)] = end - expect["close_cycle"]
            limit = bench.pace_bound(slot) - expect["close_cycle"]
            env.check(lag <= limit, f"dest {dest} settled frame of slot {slot} left {lag} cycles "
                                    f"after its close (limit {limit}, the next settled close "
                                    f"plus one period)")
        values = [lags[(dest, slot)] for slot in slots if (dest, slot) in lags]
        if values:
            env.notes.append(f"dest {dest} settled frame {min(values)} to {max(values)} cycles "
                             f"after its close ({min(values) / period:.2f} to "
                             f"{max(values) / period:.2f} periods)")
    return lags


def measure_load(env, bench):
    """Bytes on the wire with FCS, preamble and gap from the fourth
    real-time close of the run to the twelfth, over that time."""
    closes = sorted(bench.expected)
    first, last = closes[LOAD_FIRST_CLOSE], closes[LOAD_LAST_CLOSE]
    start = bench.expected[first]["deadline_cycle"]
    end = bench.expected[last]["deadline_cycle"]
    wire = sum(len(frame) + WIRE_OVERHEAD for cycle, frame, abort in bench.bridge.tx
               if not abort and start <= cycle < end)
    share = wire * NS_PER_BYTE / float(bench.phc.at(end) - bench.phc.at(start))
    env.notes.append(f"egress {100 * share:.1f} % of the port from the real-time close of slot "
                     f"{first} to that of slot {last} "
                     f"({wire} bytes with FCS, preamble and gap)")
    return share


def report_slots(env, bench, slots, dests, leads, missing, lags):
    period = cycles(bench.mapping().period)
    for slot in sorted(set(bench.expected) | set(slots)):
        parts = []
        for dest in dests:
            lead = leads.get((dest, slot))
            parts.append(f"dest {dest} lead {lead if lead is not None else '-'}")
            if missing.get((dest, slot)):
                parts.append(f"{missing[(dest, slot)]} real-time segments missing")
            if (dest, slot) in lags:
                lag = lags[(dest, slot)]
                parts.append(f"settled frame {lag} cycles ({lag / period:.2f} periods) after "
                             f"its close")
        env.log(f"slot {slot}: " + ", ".join(parts))


def load_run(env, stations, mtu=240, dests=(True, False), slot_count=SLOTS, **shape):
    bench = load_bench(env, stations, mtu, dests, **shape)
    enabled = [d for d in range(2) if dests[d]]
    per = bench.model.records_per_segment()
    env.log(f"{stations} stations, MTU {mtu}: {per} records a segment, "
            f"{math.ceil(stations / per)} settled segments a slot, destinations {enabled}")
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    while mapping.slot_time(first) + SEND_FIRST_NS <= bench.now_ns():
        first += 1
    slots = list(range(first, first + slot_count))
    run_slots(env, bench, slots)

    span = bench.arrival_span(slots[0])
    if span:
        env.notes.append(f"records of a slot reach the port {span[0] / 1000:.2f} to "
                         f"{span[1] / 1000:.2f} us after its slot time")
    leads = check_leads(env, bench, enabled)
    missing = check_drops(env, bench)
    lags = check_pace(env, bench, enabled, slots)
    report_slots(env, bench, slots, enabled, leads, missing, lags)
    frames = bench.compare_settled(dests=enabled)
    for dest in enabled:
        complete = [slot for slot in slots if frames[dest].get(slot)]
        env.expect_eq(complete, slots, f"dest {dest} settled frames of every slot received")
        bench.check_sender(dest)
    bench.check_counters(["rxt_accept", "cr_data", "al_records", "al_late", "al_past",
                          "al_rt_close", "al_st_close", "sb_held", "sb_extrap", "sb_interp",
                          "sb_nodata", "ob_segments", "cr_tx_no_key"])
    bench.check_traffic_counters()
    bench.check_tx_counts()
    measure_load(env, bench)
    return bench


# =============================================================================
# Tests
# =============================================================================

def test_lead_load_one_dest(env):
    """The primary alone, with its real-time and settled streams, at MTU
    240, so every segment holds one record. 18 stations send one sealed
    record a slot for 12 slots, queued 1 to 2.5 us into the slot, with no
    loss and the MAC always ready. Every lead within 480 cycles of its
    deadline, no real-time copy dropped or cut, every frame and counter as
    the model predicts, and each settled frame on the wire before the next
    slot's settled close plus one period."""
    load_run(env, 18)


def test_lead_load_long(env):
    """lead_load_one_dest over 24 slots of traffic."""
    load_run(env, 18, slot_count=24)


def test_lead_load_one_dest_20(env):
    """lead_load_one_dest with 20 stations."""
    load_run(env, 20)


def test_lead_load_two_dest(env):
    """Both destinations with both streams at MTU 240 and 11 stations."""
    load_run(env, 11, dests=(True, True))


def test_lead_load_mtu576(env):
    """The primary alone at MTU 576, three records a segment, with 24
    stations."""
    load_run(env, 24, mtu=576)


# 113 streams at MTU 9,000 make settled frames of a 69-record and a
# 44-record segment. Slots of 40 us keep the egress near 85 % of the port,
# and the closes keep the shape of the 10 us slots.
JUMBO_STATIONS = 113
JUMBO_RATE = 25
JUMBO_BASE_NS = 1_000_000
JUMBO_PERIOD_NS = JUMBO_BASE_NS // JUMBO_RATE


def test_lead_load_jumbo(env):
    """The primary alone at MTU 9,000 with 113 stations in 40 us slots,
    deadline and horizon scaled with the period."""
    load_run(env, JUMBO_STATIONS, mtu=9_000, rate=JUMBO_RATE, base_ns=JUMBO_BASE_NS,
             deadline_ns=JUMBO_PERIOD_NS * DEADLINE_NS // (BASE_NS // RATE),
             horizon_ns=JUMBO_PERIOD_NS * HORIZON_NS // (BASE_NS // RATE),
             future_ns=JUMBO_PERIOD_NS)
