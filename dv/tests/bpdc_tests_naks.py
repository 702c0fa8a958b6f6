# =============================================================================
# bpdc_tests_naks.py : NAK order and the NAK bound at the port
# =============================================================================

import bpdc_model as bm
import bpdc_peer as bp
from bpdc_tests import LATENCY_LIMIT, Bench
from bpdc_tests_settled import SettledBench

# -----------------------------------------------------------------------------
# Timers and the burst
# -----------------------------------------------------------------------------

TICK = 48
ACK_DELAY = 40
NAK_DELAY = 20
ARRIVAL_ALLOW = 200
MTU = 1500
LEAD_RECORDS = 4

# NAKs fall due from 1.5 us before a real-time deadline to 6 us after it,
# across the burst of real-time segments and settled frames of that close
DUE_OFFSETS_NS = (-1_500, 6_000)
NAK_STREAMS = range(0, 12)
TAIL_STREAMS = range(4, 16)

# -----------------------------------------------------------------------------
# Worst-case NAK wait
# -----------------------------------------------------------------------------

WIRE_OVERHEAD = 4 + 8 + 12
CYCLES_PER_NS = 0.48
FRAME_HEADERS = 14 + 40 + 8
CONTROL_FRAME = FRAME_HEADERS + bm.THDR_BYTES + bm.TAG_BYTES
CROSSING_CYCLES = 100
TAG_CYCLES = 60

# Time to seal one control packet, allowed for each NAK sealed ahead of the
# one followed. The specification gives no figure; this is one pass of the
# cipher pipeline and GHASH with room to spare.
CONTROL_SEAL_CYCLES = 48


def wire_cycles(length):
    """Core cycles that a frame of length bytes holds the 10 Gb/s wire."""
    return int((length + WIRE_OVERHEAD) / 1.25 * CYCLES_PER_NS) + 1


def receive_bound(streams):
    """Counted cycles from the expiry to the NAK's hand-off, from the
    receive transport chapter."""
    return 15 + 12 * streams


def nak_bound(streams, mtu=MTU):
    """Cycles from a NAK's expiry to its first beat at the MAC port when
    everything that may go first does: its hand-off, one frame of the
    largest segment on the wire, a segment being sealed, the wire guard and
    both leads of a deadline, a PTP and a host frame on their share, and an
    ack sealed earlier and a NAK due on every stream. The test sends no
    frame longer than its largest segment."""
    largest = wire_cycles(mtu + FRAME_HEADERS)
    control = wire_cycles(CONTROL_FRAME)
    lead = wire_cycles(FRAME_HEADERS + bm.THDR_BYTES + bm.SEG_HDR_BYTES +
                       bm.RECORD_BYTES * LEAD_RECORDS + bm.TAG_BYTES)
    sealing = (mtu + FRAME_HEADERS) // 8 + TAG_CYCLES
    guard = control + LATENCY_LIMIT + 2 * lead
    return (receive_bound(streams) + largest + sealing + guard + 2 * largest +
            2 * streams * control + CROSSING_CYCLES)


def watchdog_ticks(bench, allow, tick=TICK):
    """Arrival watchdog in ticks: the slot period as the block holds it,
    in ticks of at least 16 core cycles rounded up, plus the allowance."""
    _, period_ns, period_frac = bm.derived_slot_registers(bench.rate, bench.base_ns)
    scaled = (period_ns + (1 if period_frac else 0)) * 12
    period = -(-scaled // (25 * max(tick, 16)))
    return min(period + allow, (1 << 24) - 1)


def seal_margin(streams, mtu=MTU):
    """Cycles after a NAK's expiry by which it is sealed: its hand-off, a
    segment being sealed and every other control packet due."""
    return receive_bound(streams) + (mtu + FRAME_HEADERS) // 8 + streams * CONTROL_SEAL_CYCLES


# =============================================================================
# Bench
# =============================================================================

class NakBench(SettledBench):
    """Settled bench that follows every accepted data packet with the
    model's control timers, so each ack and NAK has a predicted due cycle."""

    def __init__(self, env, **kwargs):
        super().__init__(env, timers={"TICK_DIV": TICK, "ACK_DELAY": ACK_DELAY,
                                      "NAK_DELAY": NAK_DELAY, "ARRIVAL_ALLOW": ARRIVAL_ALLOW},
                         **kwargs)
        self.control_timers = {}
        self.last_accept = {}

    def bring_up(self, epoch=0x10, **station_args):
        super().bring_up(epoch=epoch, **station_args)
        self.env.write(bm.Reg.MTU, MTU)
        self.env.write(bm.Reg.LEAD_RECORDS, LEAD_RECORDS)

    def on_port(self, peer, packet, cycle, verdict):
        if verdict != "accept" or not isinstance(peer, bp.Station):
            return
        header = bm.TransportHeader.unpack(packet)
        timers = self.control_timers.setdefault(
            peer.stream, bm.ControlTimers(TICK, ACK_DELAY, NAK_DELAY))
        timers.accept(cycle, header.seq)
        self.last_accept[peer.stream] = cycle


# =============================================================================
# Frames at the port
# =============================================================================

def classify(bench, frame):
    """Kind of a frame the block sent: ack or nak with the station's
    stream, rt with its segment index, settled, or other."""
    peer = bench.env.peers.get(bytes(frame[0:6]))
    offset = {0x0800: 42, 0x86DD: 62}.get(int.from_bytes(frame[12:14], "big"))
    if peer is None or offset is None or len(frame) < offset + bm.THDR_BYTES:
        return "other", None
    payload = bytes(frame[offset:])
    header = bm.TransportHeader.unpack(payload)
    if isinstance(peer, bp.Station):
        kind = {bm.PTYPE_ACK: "ack", bm.PTYPE_NAK: "nak"}.get(header.ptype, "other")
        return kind, (peer.stream, header)
    if header.stream == peer.rt_stream:
        plain = peer.keys.open(payload)
        if plain is None:
            return "rt", None
        return "rt", bm.SegmentHeader.unpack(plain).seg_index
    if header.stream == peer.settled_stream and header.ptype == bm.PTYPE_DATA:
        return "settled", header.seq
    return "other", None


def port_frames(bench, start):
    frames = []
    for (cycle, frame, abort), last in zip(bench.bridge.tx[start:], bench.bridge.tx_last[start:]):
        kind, info = ("abort", None) if abort else classify(bench, frame)
        frames.append((cycle, last, kind, info))
    return frames


# =============================================================================
# Stimulus
# =============================================================================

def offsets(count):
    low, high = DUE_OFFSETS_NS
    return [low + (high - low) * k // max(1, count - 1) for k in range(count)]


def gap_naks_at(bench, slot):
    """Streams of NAK_STREAMS lose their packet of slot and open a gap with
    their record of the next slot, timed so that their NAK timers fall due
    across the deadline of slot. The other streams send as usual."""
    mapping = bench.mapping()
    deadline = mapping.slot_time(slot) + bench.deadline_ns
    others = [s for s in range(len(bench.stations)) if s not in NAK_STREAMS]
    bench.send_slot(slot, streams=others)
    nak_ns = NAK_DELAY * TICK / CYCLES_PER_NS
    plan = sorted(zip((deadline + offset - nak_ns for offset in offsets(len(NAK_STREAMS))),
                      NAK_STREAMS))
    for send_ns, index in plan:
        station = bench.stations[index]
        station.packet([bench.slot_record(station, slot)])
        bench.advance_ns(send_ns)
        bench.send_record(station, bench.slot_record(station, slot + 1))
    bench.send_slot(slot + 1, streams=others)


def tail_naks_at(bench, slot):
    """Streams of TAIL_STREAMS send their record of slot - 2 late and lose
    those of slot - 1 and slot, so their arrival watchdogs expire across
    the deadline of slot."""
    mapping = bench.mapping()
    deadline = mapping.slot_time(slot) + bench.deadline_ns
    allow_ns = watchdog_ticks(bench, ARRIVAL_ALLOW) * TICK / CYCLES_PER_NS
    others = [s for s in range(len(bench.stations)) if s not in TAIL_STREAMS]
    bench.send_slot(slot - 2, streams=others)
    plan = sorted(zip((deadline + offset - allow_ns for offset in offsets(len(TAIL_STREAMS))),
                      TAIL_STREAMS))
    for send_ns, index in plan:
        station = bench.stations[index]
        bench.advance_ns(send_ns)
        bench.send_record(station, bench.slot_record(station, slot - 2))
    for index in TAIL_STREAMS:
        station = bench.stations[index]
        station.packet([bench.slot_record(station, slot - 1)])
        station.packet([bench.slot_record(station, slot)])
    bench.send_slot(slot - 1, streams=others)
    bench.send_slot(slot, streams=others)


# =============================================================================
# Checks
# =============================================================================

def due_naks(bench, tail_due):
    """(stream, earliest, latest, tail, sequences) of every NAK the model
    predicts: one per gap of the control timers and one per watchdog
    expiry given."""
    due = []
    for stream, timers in sorted(bench.control_timers.items()):
        for low, high, gap in timers.naks:
            due.append((stream, low, high, False, gap))
    for stream, cycle in sorted(tail_due.items()):
        due.append((stream, cycle, cycle + TICK, True, []))
    return due


def check_naks(env, bench, start, due, bound, margin):
    frames = port_frames(bench, start)
    naks = [(cycle, info) for cycle, _, kind, info in frames if kind == "nak"]
    departures = {}
    worst = 0
    for stream, low, high, tail, gap in due:
        where = f"{'tail ' if tail else ''}NAK of stream {stream} due by cycle {high}"
        sent = [cycle for cycle, (s, header) in naks
                if s == stream and cycle >= low and
                (bool(header.flags & bm.FLAG_TAIL) if tail else set(gap) <= set(header.sequences()))]
        if not env.check(sent, f"{where} reached the wire"):
            continue
        departures[(stream, tail)] = sent[0]
        worst = max(worst, sent[0] - high)
        env.check(sent[0] - high <= bound, f"{where} left at cycle {sent[0]}, {sent[0] - high} "
                                           f"cycles after its expiry (bound {bound})")

    # An ack whose timer expired after a NAK was due is built after it
    order = []
    for stream, timers in sorted(bench.control_timers.items()):
        acks = [cycle for cycle, _, kind, info in frames if kind == "ack" and info[0] == stream]
        for ack_low, _ in timers.acks:
            left = [cycle for cycle in acks if cycle >= ack_low]
            if not left:
                continue
            for nak_stream, _, high, tail, _ in due:
                gone = departures.get((nak_stream, tail))
                if gone is not None and high + 2 * TICK < ack_low and left[0] < gone:
                    order.append((stream, ack_low, left[0], nak_stream, high, gone))
    env.expect_eq(order[:4], [], "acks (stream, due, left) that left ahead of a NAK (stream, due, "
                                 "left) due before them")

    # Once a NAK is sealed, no data frame but a lead starts before it
    passed = []
    data = [(cycle, kind, info) for cycle, _, kind, info in frames
            if kind == "settled" or (kind == "rt" and info != 0)]
    largest = wire_cycles(MTU + FRAME_HEADERS)
    for stream, _, high, tail, _ in due:
        gone = departures.get((stream, tail))
        if gone is None:
            continue
        late = [(cycle, kind) for cycle, kind, _ in data if high + margin + largest < cycle < gone]
        if late:
            passed.append((stream, high, gone, late[:3]))
    env.expect_eq(passed[:4], [], "data frames (stream, due, left, frames) that started after a "
                                  "NAK was sealed and ahead of it")
    return worst, departures


def test_nak_order(env):
    """NAK timers of twelve streams, then the arrival watchdogs of twelve
    streams, expire across a real-time deadline whose close meets a
    settled close, so the NAKs fall due during the burst of real-time
    segments and settled frames. Every due NAK reaches the wire within the
    worst-case bound after its expiry, no ack whose timer expired after a NAK
    was due leaves ahead of that NAK, and no data frame but a lead starts
    between a NAK's sealing and its departure. Resent records reach the
    settled stream as the model predicts."""
    bench = NakBench(env, streams=16, rate=50, deadline_ns=10_000, horizon_ns=50_000,
                     future_ns=20_000)
    bench.bring_up()
    streams = bench.model.num_streams
    bound = nak_bound(streams)
    margin = seal_margin(streams)
    first = bench.first_slot() + 1
    for slot in range(first, first + 3):
        bench.send_slot(slot)
    start = len(env.bridge.tx)

    gap_naks_at(bench, first + 3)
    bench.send_slot(first + 5)
    tail_naks_at(bench, first + 8)
    tail_due = {stream: bench.last_accept[stream] + watchdog_ticks(bench, ARRIVAL_ALLOW) * TICK
                for stream in TAIL_STREAMS}
    for slot in range(first + 9, first + 11):
        bench.send_slot(slot)
    bench.settle(first + 10)

    due = due_naks(bench, tail_due)
    env.check(len(due) >= len(NAK_STREAMS) + len(TAIL_STREAMS),
              f"{len(due)} NAKs due from the gaps and watchdogs")
    worst, departures = check_naks(env, bench, start, due, bound, margin)
    resent = sum(len(station.resent) for station in bench.stations)
    env.check(resent > 0, f"stations resent {resent} packets on NAK")
    bench.compare()
    bench.compare_settled()
    bench.check_counters(["rxt_accept", "rxt_duplicate", "al_late", "al_records"])
    env.notes.append(f"{len(departures)} NAKs of {len(due)} due on the wire, worst {worst} cycles "
                     f"after expiry against the worst-case bound of {bound}")


# =============================================================================
# Control sequence order
# =============================================================================

# Acks and NAKs after 20 ticks of 48 cycles, 100 reports per second at a
# 1 ms base, and real-time and settled closes on every slot boundary
CTL_TICK = 48
CTL_DELAY = 20
CTL_MTU = 9000
CTL_ROUNDS = 6
CTL_SPACING = 100
CTL_PAIR_GAP = 420

# NAK bound to the wire W of the receive transport chapter, by stream count
NAK_WIRE_BOUND = {4: 78_793, 16: 92_012, 64: 144_890, 512: 571_207}


class ControlOrderBench(SettledBench):
    """Settled bench at MTU 9,000 that keeps the NAK due from every gap an
    accepted packet opens. Each round's gap is filled by the resend long
    before the next one opens, so the NAK timer is idle again and the new
    gap arms it for the NAK delay."""

    def __init__(self, env):
        super().__init__(env, streams=16, rate=100, deadline_ns=20_000, horizon_ns=40_000,
                         future_ns=10_000, timers={"TICK_DIV": CTL_TICK, "ACK_DELAY": CTL_DELAY,
                                                   "NAK_DELAY": CTL_DELAY})
        self.high = {}
        self.naks_due = []

    def bring_up(self, epoch=0x10, **station_args):
        self.network()
        self.set_phc()
        self.slots()
        self.timers()
        self.destinations()
        self.enable_streams(**station_args)
        self.env.write(bm.Reg.MTU, CTL_MTU)
        self.env.write(bm.Reg.EPOCH, epoch)
        self.control()

    def on_port(self, peer, packet, cycle, verdict):
        if verdict != "accept" or not isinstance(peer, bp.Station):
            return
        seq = bm.TransportHeader.unpack(packet).seq
        high = self.high.get(peer.stream)
        if high is None or bm.seq_newer(seq, high):
            if high is not None and (seq - high) & 0xFFFFFFFF > 1:
                gap = [(high + k) & 0xFFFFFFFF for k in range(1, (seq - high) & 0xFFFFFFFF)]
                due = cycle + CTL_DELAY * CTL_TICK
                self.naks_due.append((peer.stream, due, due + CTL_TICK, gap))
            self.high[peer.stream] = seq


def control_at_port(bench):
    """Acks and NAKs to each station in the order they left the port, as
    (cycle, type, header)."""
    sent = {}
    for cycle, frame, abort in bench.bridge.tx:
        kind, info = ("abort", None) if abort else classify(bench, frame)
        if kind in ("ack", "nak"):
            stream, header = info
            sent.setdefault(stream, []).append((cycle, kind, header))
    return sent


def control_order(env, rounds=CTL_ROUNDS):
    """Every three slots each station sends a packet, loses the next, sends
    the first again, which arms the ack timer as a duplicate, and 0 to 420
    cycles later the packet after the lost one, which arms the NAK timer.
    The duplicates are queued station by station 100 cycles apart, so that
    the acks fall due from 400 cycles before the closes of a slot boundary
    to 1,100 cycles after it, or later where frames wait for the receive
    wire. An ack and a NAK of one stream thus fall due together while the
    sealer is busy with the real-time and settled segments. The acks and NAKs to each station must
    leave in increasing control sequence from 0 with none skipped, the
    stations find no replay, and every NAK leaves within the NAK bound to
    the wire."""
    bench = ControlOrderBench(env)
    bench.bring_up()
    streams = bench.model.num_streams
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    lost = 0
    for number in range(rounds):
        slot = first + 3 * number
        bench.send_slot(slot)
        sent = {station.stream: (station.next_seq - 1) & 0xFFFFFFFF for station in bench.stations}
        for station in bench.stations:
            station.packet([bench.slot_record(station, slot + 1)])
            lost += 1

        # Duplicate and next packet of each station around the closes
        close = bench.phc.cycle_of(mapping.slot_time(slot + 2))
        plan = []
        for position, station in enumerate(bench.stations):
            duplicate = close - CTL_DELAY * CTL_TICK + (position - 4) * CTL_SPACING
            plan.append((duplicate, 0, station))
            plan.append((duplicate + env.rng.randint(0, CTL_PAIR_GAP), 1, station))
        for cycle, kind, station in sorted(plan, key=lambda item: item[:2]):
            bench.advance_to(cycle)
            if kind == 0:
                station.transmit(station.sent[sent[station.stream]])
            else:
                bench.send_record(station, bench.slot_record(station, slot + 2))
    bench.settle(first + 3 * rounds - 1)

    # Control sequences at the port
    port = control_at_port(bench)
    behind = 0
    for station in bench.stations:
        packets = port.get(station.stream, [])
        seqs = [header.seq for _, _, header in packets]
        kinds = [kind for _, kind, _ in packets]
        env.check(kinds.count("ack") >= rounds and kinds.count("nak") >= rounds,
                  f"stream {station.stream}: {kinds.count('ack')} acks and "
                  f"{kinds.count('nak')} NAKs at the port, at least {rounds} of each")
        out_of_order = [(kind, header.seq, seqs[k - 1]) for k, (_, kind, header)
                        in enumerate(packets) if k and header.seq < max(seqs[:k])]
        behind += len(out_of_order)
        env.expect_eq(seqs, list(range(len(seqs))),
                      f"stream {station.stream}: control sequences at the port "
                      f"(first left behind a higher one: {out_of_order[:3]})")
        env.expect_eq({header.epoch for _, _, header in packets}, {bench.model.epoch},
                      f"stream {station.stream}: control epoch")
        env.expect_eq(station.control_rx.replays[:3], [],
                      f"stream {station.stream}: control packets the station finds replayed "
                      f"(cycle, type, sequence, last accepted)")

    # NAK bound to the wire
    bound = NAK_WIRE_BOUND.get(streams)
    env.check(bound is not None, f"NAK bound to the wire given for {streams} streams")
    env.expect_eq(len(bench.naks_due), rounds * len(bench.stations), "model: NAKs due")
    worst = 0
    for stream, low, high, gap in bench.naks_due:
        where = f"NAK of stream {stream} due by cycle {high} for {gap}"
        left = [cycle for cycle, kind, header in port.get(stream, [])
                if kind == "nak" and cycle >= low and set(gap) <= set(header.sequences())]
        if not env.check(left, f"{where} reached the wire"):
            continue
        worst = max(worst, left[0] - high)
        env.check(bound is not None and left[0] - high <= bound,
                  f"{where} left {left[0] - high} cycles after its expiry (bound {bound})")

    resent = sum(len(station.resent) for station in bench.stations)
    env.check(resent >= lost, f"stations resent {resent} packets for {lost} lost")
    bench.compare()
    bench.compare_settled()
    for index in range(2):
        bench.check_sender(index)
    bench.check_counters(["rxt_accept", "rxt_duplicate", "al_records"])
    env.notes.append(f"{rounds} rounds: {behind} acks and NAKs left behind a higher control "
                     f"sequence, worst NAK {worst} cycles after expiry (bound {bound})")


def test_ctl_seq_order(env):
    """Control sequence order at the port with acks and NAKs due together."""
    control_order(env)


def test_ctl_seq_order_min(env):
    """The same at the minimum build."""
    control_order(env)
