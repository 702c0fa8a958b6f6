# =============================================================================
# bpdc_tests_limits.py : watchdog, seconds wrap, segment and epoch limits
# =============================================================================

import bpdc_model as bm
import bpdc_peer as bp
from bpdc_model import Reg
from bpdc_tests import CTRL_TX, PHC_SET, Bench
from bpdc_tests_settled import SettledBench

# =============================================================================
# Arrival watchdog
# =============================================================================

WATCHDOG_PACKETS = 8

# Ticks either side of the watchdog for the rounding of the slot period to
# ticks, and one more below for the tick in which the arm lands
WATCHDOG_SLACK_TICKS = 2

# Core cycles from the last beat of a packet at the port to its accept, and
# from the watchdog's expiry to the first beat of its NAK on an idle port
WATCHDOG_PATH_CYCLES = 960


class WatchdogBench(Bench):
    """Bench that follows the accepts of each station with the model's
    control timers, arrival watchdog included."""

    def __init__(self, env, tick_div, ack_delay, nak_delay, allow, **kwargs):
        super().__init__(env, **kwargs)
        self.watchdog = bm.arrival_ticks(self.mapping().period, tick_div, allow)
        self.timers = {}
        self.timer_args = (tick_div, ack_delay, nak_delay)
        self.accepts = {}

    def on_port(self, peer, packet, cycle, verdict):
        if verdict != "accept" or not isinstance(peer, bp.Station):
            return
        header = bm.TransportHeader.unpack(packet)
        timers = self.timers.setdefault(
            peer.stream, bm.ControlTimers(*self.timer_args, arrival=self.watchdog))
        timers.accept(cycle, header.seq)
        self.accepts.setdefault(peer.stream, []).append((cycle, header.seq))


def watchdog_run(env, rate, base_ns, timers):
    """One keyed stream with the aligner off. Its station sends a sealed
    packet every slot period, WATCHDOG_PACKETS in all, then stops. The
    watchdog is one slot period plus the allowance, so the only tail NAK
    comes that long after the last packet. Registers left out of timers
    keep their reset values."""
    values = {"TICK_DIV": 480, "ACK_DELAY": 1000, "NAK_DELAY": 2000, "ARRIVAL_ALLOW": 5000}
    values.update(timers)
    tick = values["TICK_DIV"]
    bench = WatchdogBench(env, tick, values["ACK_DELAY"], values["NAK_DELAY"],
                          values["ARRIVAL_ALLOW"], streams=1, rate=rate, base_ns=base_ns)
    bench.network()
    bench.slots()
    for name, value in timers.items():
        env.write(getattr(Reg, name), value)
    bench.enable_streams(count=1)
    station = bench.stations[0]
    station.resend_on_nak = False
    env.write(Reg.EPOCH, 0x10)
    env.write(Reg.CTRL, CTRL_TX)

    # One packet a slot period, on exact core cycles
    period = bench.mapping().period
    period_cycles = int(period * bm.CORE_MHZ / 1_000)
    watchdog_cycles = bench.watchdog * tick
    env.log(f"slot period {period} ns ({period_cycles} cycles), watchdog "
            f"{float(bench.watchdog):.2f} ticks of {tick} cycles")
    start = env.bridge.cycle + 1_000
    for index in range(WATCHDOG_PACKETS):
        env.wait(max(0, start + index * period_cycles - env.bridge.cycle))
        station.send([station.record(0, index * 10_000)])

    # The expiry, a window past it and as long again to see no second NAK
    last_send = env.bridge.cycle
    env.wait(int(watchdog_cycles) + 2 * WATCHDOG_PATH_CYCLES)
    accepts = bench.accepts.get(station.stream, [])
    if not env.expect_eq(len(accepts), WATCHDOG_PACKETS, "packets accepted by the model"):
        return bench
    last_accept, last_seq = accepts[-1]
    env.check(last_accept >= last_send, "last packet reached the port after it was sent")
    env.wait(max(0, int(last_accept + 2 * watchdog_cycles - env.bridge.cycle)))

    # Tail NAKs against the watchdog's due cycles
    due = bench.timers[station.stream].tail_naks(env.bridge.cycle)
    env.expect_eq(len(due), 1, "tail NAKs due from the model")
    tails = [(cycle, header) for cycle, header in station.naks if header.flags & bm.FLAG_TAIL]
    for cycle, header in tails:
        before = [c for c, _ in accepts if c <= cycle]
        offset = (cycle - before[-1]) / tick if before else None
        env.log(f"tail NAK at cycle {cycle}, ack high {header.ack_high:#x}, "
                + (f"{offset:.1f} ticks after the accept before it" if before else
                   "before any accept"))
    early = [cycle for cycle, _ in tails if cycle < last_accept]
    env.expect_eq(early, [], "tail NAKs while the station keeps to its period")
    low = last_accept + (bench.watchdog - WATCHDOG_SLACK_TICKS - 1) * tick
    high = last_accept + (bench.watchdog + WATCHDOG_SLACK_TICKS) * tick + WATCHDOG_PATH_CYCLES
    after = [(cycle, header) for cycle, header in tails if cycle >= last_accept]
    inside = [(cycle, header) for cycle, header in after if low <= cycle <= high]
    env.expect_eq([c for c, _ in after if not low <= c <= high], [],
                  f"tail NAKs after the last packet outside cycles {int(low)} to {int(high)}")
    if env.expect_eq(len(inside), 1, "tail NAK one slot period and the allowance after the "
                                     "last packet"):
        cycle, header = inside[0]
        env.expect_eq((header.stream, header.ack_epoch, header.ack_high),
                      (station.stream, station.epoch, last_seq),
                      "tail NAK stream, ack epoch and ack high")
        env.expect_eq(header.sequences(), [], "tail NAK lists no missing range")
        env.notes.append(f"tail NAK {(cycle - last_accept) / tick:.1f} ticks after the last "
                         f"packet, watchdog {float(bench.watchdog):.1f} ticks")
    others = [header.seq for _, header in station.naks if not header.flags & bm.FLAG_TAIL]
    env.expect_eq(others, [], "NAKs without the tail flag")
    bench.check_counters(["rxt_accept", "rxt_stale", "rxt_duplicate", "cr_auth_fail"])
    return bench


def test_watchdog_period(env):
    """Arrival watchdog at 0.1 us ticks: a 10 us slot period is 100 ticks
    and the allowance 64, so the tail NAK comes 164 ticks after the last
    packet and never between packets 100 ticks apart."""
    watchdog_run(env, rate=100, base_ns=1_000_000,
                 timers={"TICK_DIV": 48, "ARRIVAL_ALLOW": 64})


def test_watchdog_period_reset(env):
    """The same at the reset tick and allowance (1 us and 5,000 ticks), with
    a 100 us slot period, so the tail NAK comes 5,100 ticks after the last
    packet."""
    watchdog_run(env, rate=10, base_ns=1_000_000, timers={})


# =============================================================================
# Seconds past a multiple of 2^32
# =============================================================================

WRAP_NS = 999_940_000
WRAP_SLOTS = 14


def sec_wrap_run(env, sec):
    """Five sealed streams at 10 us slots, with the PHC set 60 us before
    the second that follows sec, a multiple of 2^32. The lead segment takes
    four records, so every real-time frame has a second segment."""
    bench = SettledBench(env, streams=5, rate=20, base_ns=200_000, deadline_ns=23_000,
                         horizon_ns=56_000, future_ns=20_000)
    model = bench.model
    bench.network()
    bench.slots()
    bench.timers()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    records = [bm.Record(stream=s) for s in range(bench.stream_count)]
    env.check(len(model.segments(records)) >= 2, "real-time frames of two segments or more")

    # PHC just before the crossing, with pps_o on to time it
    env.write(Reg.PPS_CTRL, 0)
    env.write(Reg.PHC_SEC_HI, sec >> 32)
    env.write(Reg.PHC_SEC_LO, sec & 0xFFFFFFFF)
    env.write(Reg.PHC_NS, WRAP_NS)
    env.write(Reg.PHC_CMD, PHC_SET)
    bench.phc.set(env.bridge.cycle_of_last_access + 8, sec, WRAP_NS)
    env.wait(16)
    env.write(Reg.PPS_CTRL, 1)
    edges = len(env.bridge.pps)
    bench.control()

    first = bench.first_slot() + 1
    mapping = bench.mapping()
    crossing = (sec + 1) * bm.NS_PER_SEC
    env.check(mapping.slot_time(first) < crossing < mapping.slot_time(first + WRAP_SLOTS - 1),
              f"seconds {sec + 1:#x} start inside the run")
    for slot in range(first, first + WRAP_SLOTS):
        bench.send_slot_linked(slot)
    bench.settle(first + WRAP_SLOTS - 1)

    # pps_o follows phc_o by one cycle and is seen one cycle later
    if env.check(len(env.bridge.pps) > edges, "pps_o rose at the crossing"):
        edge = env.bridge.pps[edges] - 2
        estimate = bench.phc.cycle_of(crossing)
        env.check(abs(edge - estimate) <= 3, f"PHC reached {sec + 1:#x} s at cycle {edge}, "
                                             f"{edge - estimate:+d} from the set")

    bench.compare()
    bench.compare_settled()
    for index in range(2):
        bench.check_sender(index)
    env.expect_eq(bench.counter_at("ob_rt_drop"), 0, "counter CNT_OB_RT_DROP")
    bench.quiet_point()
    bench.check_counters(["rxt_accept", "al_records", "al_past", "al_future", "al_rt_close",
                          "al_st_close"])
    closed = sorted(slot for slot in bench.expected if first <= slot < first + WRAP_SLOTS)
    env.expect_eq(closed, list(range(first, first + WRAP_SLOTS)), "real-time closes of the run")
    return bench


def test_sec_wrap(env):
    """Crossing from 0xEC93_FFFF_FFFF to 0xEC94_0000_0000 seconds."""
    sec_wrap_run(env, 0xEC93_FFFF_FFFF)


def test_sec_wrap_low(env):
    """Crossing from 0x0000_FFFF_FFFF to 0x0001_0000_0000 seconds."""
    sec_wrap_run(env, 0x0000_FFFF_FFFF)


# =============================================================================
# Segment size at large MTUs
# =============================================================================

CAP_STREAMS = 100


def segment_cap_run(env, mtu):
    """An MTU past the 69 records a data packet carries, with 100 streams
    and the primary's real-time and settled streams on. Slots of 100 us
    hold a record of every stream on the way in and both frames out."""
    bench = SettledBench(env, streams=CAP_STREAMS, rate=10, deadline_ns=40_000,
                         horizon_ns=150_000, future_ns=20_000, offnom_ns=5_000,
                         dests=(True, False), settled=(True, False), rt=(True, False))
    if not env.check(bench.stream_count == CAP_STREAMS,
                     f"build holds {CAP_STREAMS} streams (NUM_STREAMS {bench.model.num_streams})"):
        return bench
    env.write(Reg.MTU, mtu)
    bench.bring_up()
    env.expect_eq(bench.model.records_per_segment(), bm.MAX_PACKET_RECORDS,
                  f"records per segment at MTU {mtu}")

    first = bench.first_slot() + 1
    for slot in (first, first + 1):
        bench.send_slot_linked(slot)
    bench.settle(first + 1)

    # Every data packet the block sent, real-time and settled
    counts = []
    for decoded, _ in bench.decoded():
        payload = bytes.fromhex(decoded["udp.payload"].replace(":", ""))
        if len(payload) < bm.THDR_BYTES:
            continue
        header = bm.TransportHeader.unpack(payload)
        if header.ptype == bm.PTYPE_DATA and header.flags & bm.FLAG_DIR_OUT:
            counts.append(header.count)
    env.check(counts, "data packets sent")
    over = [count for count in counts if count > bm.MAX_PACKET_RECORDS]
    env.expect_eq(over, [], f"segments over {bm.MAX_PACKET_RECORDS} records among {len(counts)}")
    env.notes.append(f"MTU {mtu}: {len(counts)} data packets, largest {max(counts or [0])} records")

    bench.compare()
    frames = bench.compare_settled(dests=(0,))
    for slot in (first, first + 1):
        streams = sorted(r.stream for _, _, rs in frames[0].get(slot, {}).values() for r in rs
                         if r.code == bm.CODE_NONE)
        env.expect_eq(streams, list(range(CAP_STREAMS)),
                      f"settled slot {slot} carries every stream's record as measured")
    bench.check_sender(0)
    bench.quiet_point()
    bench.check_counters(["rxt_accept", "al_records", "ob_segments"])
    return bench


def test_segment_cap(env):
    segment_cap_run(env, 9_216)


def test_segment_cap_16000(env):
    segment_cap_run(env, 16_000)


# =============================================================================
# Epoch half the serial space away
# =============================================================================

def test_epoch_half(env):
    """A stream at epoch E and highest sequence H after four packets gets an
    authentic packet of epoch E + 2^31 and sequence H + 1,000. That epoch
    is not newer, so the packet is stale: rejected, counted, not acked, and
    the stream's state stays as it was, so H + 1 of epoch E is accepted in
    order and acked."""
    bench = Bench(env)
    bench.network()
    bench.set_phc()
    env.write(Reg.TICK_DIV, 48)
    env.write(Reg.ACK_DELAY, 20)
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    verdicts = []
    bench.on_port = lambda peer, packet, cycle, verdict: verdicts.append(
        (getattr(peer, "stream", None), bm.TransportHeader.unpack(packet).seq, verdict))

    first = bench.first_slot() + 1
    mapping = bench.mapping()
    station = bench.stations[3]
    for slot in range(first, first + 4):
        bench.send_slot(slot)
    high = (station.next_seq - 1) & 0xFFFFFFFF
    epoch = station.epoch
    far = (epoch + (1 << 31)) & 0xFFFFFFFF

    slot = first + 4
    bench.advance_ns(mapping.slot_time(slot) + 1_000)
    accept_before = bench.counter("rxt_accept")
    stale_before = bench.counter("rxt_stale")
    acks_before = len(station.acks)
    stale = station.packet([bench.slot_record(station, slot, seed=7)], epoch=far,
                           seq=(high + 1_000) & 0xFFFFFFFF)
    station.transmit(stale)
    bench.advance_ns(mapping.slot_time(slot) + 5_000)
    env.expect_eq(bench.counter("rxt_stale") - stale_before, 1, "CNT_RXT_STALE step")
    env.expect_eq(bench.counter("rxt_accept") - accept_before, 0, "CNT_RXT_ACCEPT step")
    env.expect_eq(station.acks[acks_before:], [], "acks after the stale packet")
    env.expect_eq((station.stream, high + 1_000, "stale") in verdicts, True,
                  "model verdict for the packet of epoch E + 2^31")

    # H + 1 of epoch E, then the other streams of the slot
    resume_cycle = env.bridge.cycle
    bench.send_record(station, bench.slot_record(station, slot))
    env.expect_eq(station.next_seq, (high + 2) & 0xFFFFFFFF, "station sent H + 1")
    bench.send_slot(slot, [s for s in range(len(bench.stations)) if s != 3], lead_ns=5_500)
    bench.end_slot(slot + 1)

    acks = [header for cycle, header in station.acks if cycle > resume_cycle]
    if env.check(acks, "ack after H + 1"):
        header = acks[0]
        env.expect_eq((header.ack_epoch, header.ack_high), (epoch, (high + 1) & 0xFFFFFFFF),
                      "ack epoch and ack high after H + 1")
        wanted = {(high + 1 - k) & 0xFFFFFFFF for k in range(5)}
        env.check(wanted <= set(header.sequences()),
                  f"ack lists H - 3 to H + 1 as received ({header.sequences()})")
    far_controls = [header for _, header in station.acks + station.naks
                    if header.ack_epoch == far]
    env.expect_eq(far_controls, [], "acks and NAKs that name epoch E + 2^31")
    bench.compare()
    bench.check_counters(["rxt_accept", "rxt_stale", "rxt_duplicate", "rxt_too_old",
                          "al_records"])
