# =============================================================================
# bpdc_tests_time.py : top-level tests of the PHC, PPS and egress stamps
# =============================================================================

import copy

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests import PHC_ADD, PHC_NEGATIVE, PHC_SET, PHC_SNAPSHOT, Bench, host_frame, \
    queue_host_frame

# A command strobes the cycle after its write completes and shows seven
# cycles later. A new increment is presented at the same strobe and is first
# added six cycles later.
CMD_SHOW = 8
INC_SHOW = 7

PPS_OUT = 0x1
PPS_CAP = 0x2
STATUS_PHC_STEP = 0x8
ETS_DEPTH = 16


# =============================================================================
# PHC access
# =============================================================================

class Clock:
    """PHC registers driven beside the model's PHC."""

    def __init__(self, env, bench):
        self.env = env
        self.phc = bench.phc
        self.inc_ns = 2
        self.inc_frac = 0x15555555
        self.history = [copy.copy(self.phc)]

    def record(self):
        """Keep the PHC of every change, so a value before a change that
        has not landed yet can still be found."""
        self.history.append(copy.copy(self.phc))

    def fields_at(self, cycle):
        earlier = [phc for phc in self.history if phc.base_cycle <= cycle]
        return (earlier[-1] if earlier else self.history[0]).fields(cycle)

    def stage(self, sec, ns, frac=0):
        self.env.write(Reg.PHC_SEC_HI, sec >> 32)
        self.env.write(Reg.PHC_SEC_LO, sec & 0xFFFFFFFF)
        self.env.write(Reg.PHC_NS, ns)
        self.env.write(Reg.PHC_FRAC, frac)

    def set(self, sec, ns, frac=0, snapshot=False):
        self.stage(sec, ns, frac)
        self.env.write(Reg.PHC_CMD, PHC_SET | (PHC_SNAPSHOT if snapshot else 0))
        taken = self.env.bridge.cycle_of_last_access
        expected = self.phc.fields(taken)
        self.phc.set(taken + CMD_SHOW, sec, ns, frac)
        self.record()
        return taken, expected

    def add(self, delta_ns, snapshot=False):
        sec, ns = divmod(abs(delta_ns), bm.NS_PER_SEC)
        self.stage(sec, ns)
        command = PHC_ADD | (PHC_NEGATIVE if delta_ns < 0 else 0)
        self.env.write(Reg.PHC_CMD, command | (PHC_SNAPSHOT if snapshot else 0))
        taken = self.env.bridge.cycle_of_last_access
        expected = self.phc.fields(taken)
        self.phc.step(taken + CMD_SHOW, delta_ns)
        self.record()
        return taken, expected

    def increment(self, ns=None, frac=None):
        if ns is not None:
            self.env.write(Reg.PHC_INC_NS, ns)
            self.inc_ns = ns
            self.phc.set_inc(self.env.bridge.cycle_of_last_access + INC_SHOW - 1, inc_ns=ns)
            self.record()
        if frac is not None:
            self.env.write(Reg.PHC_INC_FRAC, frac)
            self.inc_frac = frac
            self.phc.set_inc(self.env.bridge.cycle_of_last_access + INC_SHOW - 1, inc_frac=frac)
            self.record()

    def read_snapshot(self):
        sec_hi, _ = self.env.read(Reg.PHC_SEC_HI)
        sec_lo, _ = self.env.read(Reg.PHC_SEC_LO)
        ns, _ = self.env.read(Reg.PHC_NS)
        frac, _ = self.env.read(Reg.PHC_FRAC)
        return (sec_hi << 32) | sec_lo, ns, frac

    def snapshot(self):
        self.env.write(Reg.PHC_CMD, PHC_SNAPSHOT)
        expected = self.phc.fields(self.env.bridge.cycle_of_last_access)
        return self.read_snapshot(), expected

    def check_snapshot(self, what, observed=None, expected=None):
        if observed is None:
            observed, expected = self.snapshot()
        self.env.check(observed == expected,
                       f"{what}: PHC read {observed[0]} s {observed[1]} ns {observed[2]:#010x}, "
                       f"model {expected[0]} s {expected[1]} ns {expected[2]:#010x}")

    def check_capture(self, rise, what):
        sec_hi, _ = self.env.read(Reg.PPS_CAP_SEC_HI)
        sec_lo, _ = self.env.read(Reg.PPS_CAP_SEC_LO)
        ns, _ = self.env.read(Reg.PPS_CAP_NS)
        sec, want_ns, _ = self.fields_at(rise)
        self.env.check(((sec_hi << 32) | sec_lo, ns) == (sec, want_ns),
                       f"{what}: PPS capture {(sec_hi << 32) | sec_lo} s {ns} ns, "
                       f"model {sec} s {want_ns} ns")

    def pps_edges_since(self, start):
        """PHC cycles of the pps_o rising edges seen since index start.
        pps_o follows phc_o by one cycle, and the monitor reports the cycle
        in which it is high."""
        return [edge - 1 for edge in self.env.bridge.pps[start:]]


def irq_bit(env, name):
    status, _ = env.read(Reg.IRQ_STATUS)
    return (status >> bm.IRQ_BITS[name]) & 1


def clear_irq(env, name):
    env.write(Reg.IRQ_STATUS, 1 << bm.IRQ_BITS[name])


# =============================================================================
# Tests
# =============================================================================

def test_phc_frac(env):
    """A set loads seconds, nanoseconds and fraction together, including a
    fraction that carries into the nanoseconds and a second boundary in the
    first cycles."""
    bench = Bench(env)
    clock = Clock(env, bench)
    cases = ((0x1234_5678_9A, 123_456_789, 0x8000_0000),
             (5, bm.NS_PER_SEC - 3, 0xFFFF_FFFF),
             ((1 << 48) - 1, bm.NS_PER_SEC - 1, 0xF000_0000),
             (77, 0, 0))
    for sec, ns, frac in cases:
        clock.set(sec, ns, frac)
        env.wait(9)
        clock.check_snapshot(f"set to {sec} s {ns} ns {frac:#x}, 10 cycles on")
        env.wait(1000)
        clock.check_snapshot(f"set to {sec} s {ns} ns {frac:#x}, 1000 cycles on")

    # The staged fraction stays for the next set
    clock.stage(9, 1000, 0x4000_0000)
    env.write(Reg.PHC_CMD, PHC_SET)
    clock.phc.set(env.bridge.cycle_of_last_access + CMD_SHOW, 9, 1000, 0x4000_0000)
    clock.record()
    env.write(Reg.PHC_SEC_LO, 10)
    env.write(Reg.PHC_CMD, PHC_SET)
    clock.phc.set(env.bridge.cycle_of_last_access + CMD_SHOW, 10, 1000, 0x4000_0000)
    clock.record()
    env.wait(20)
    clock.check_snapshot("second set with the fraction left staged")

    # Set with snapshot reads the value before the set
    taken, expected = clock.set(11, 500, 0x1234_5678, snapshot=True)
    clock.check_snapshot("snapshot combined with set", clock.read_snapshot(), expected)
    clock.check_snapshot("after the combined set")


def test_phc_adjust(env):
    """Increment changes and atomic steps against the model's PHC, with the
    refused commands and the step flag."""
    bench = Bench(env)
    clock = Clock(env, bench)
    clock.set(1000, 900_000_000, 0)
    env.wait(2000)
    clock.check_snapshot("after set")

    # Increment about 80 ppm fast, then a whole-ns change and back
    clock.increment(frac=0x1555_A8F6)
    env.wait(5000)
    clock.check_snapshot("fractional increment change")
    clock.increment(ns=3)
    env.wait(777)
    clock.check_snapshot("whole-ns increment change")
    clock.increment(ns=2, frac=0x1555_5555)
    env.wait(3333)
    clock.check_snapshot("increment restored")

    # Steps forward and back, across second boundaries
    env.write(Reg.STATUS, STATUS_PHC_STEP)
    for delta in (1_500_000_000, -700_000_000, -(2 * bm.NS_PER_SEC + 99_999_999), 123, -1):
        clock.add(delta)
        env.wait(12)
        clock.check_snapshot(f"step of {delta} ns")
        status, _ = env.read(Reg.STATUS)
        env.check(status & STATUS_PHC_STEP, f"STATUS.PHC_STEP after the step of {delta} ns")
        env.write(Reg.STATUS, STATUS_PHC_STEP)
        status, _ = env.read(Reg.STATUS)
        env.check(not status & STATUS_PHC_STEP, "STATUS.PHC_STEP cleared")

    # Snapshot combined with a step reads the value before it
    taken, expected = clock.add(5_000_000, snapshot=True)
    clock.check_snapshot("snapshot combined with a step", clock.read_snapshot(), expected)
    env.wait(20)
    clock.check_snapshot("after the combined step")

    # Back-to-back steps and an increment change in one burst
    clock.add(250_000)
    clock.increment(frac=0x1555_0000)
    clock.add(-100_000)
    env.wait(50)
    clock.check_snapshot("steps around an increment change")

    # Refused commands change nothing
    clock.stage(0, 10)
    env.write(Reg.PHC_CMD, PHC_SET | PHC_ADD, expect_err=True)
    env.write(Reg.PHC_NS, bm.NS_PER_SEC)
    env.write(Reg.PHC_CMD, PHC_ADD, expect_err=True)
    env.write(Reg.PHC_CMD, PHC_SET, expect_err=True)
    env.wait(20)
    clock.check_snapshot("after the refused commands")
    clock.increment(frac=0x1555_5555)


def test_pps_out(env):
    """pps_o rises in the cycle the model's PHC reaches each second, also
    after an increment change and a step in the same second."""
    bench = Bench(env)
    clock = Clock(env, bench)
    clock.set(40, bm.NS_PER_SEC - 30_000)
    env.wait(16)
    env.write(Reg.PPS_CTRL, PPS_OUT)
    start = len(env.bridge.pps)
    bench.advance_ns(41 * bm.NS_PER_SEC + 5_000)
    edges = clock.pps_edges_since(start)
    env.expect_eq(edges, [clock.phc.cycle_of(41 * bm.NS_PER_SEC)], "pps_o edge at 41 s")

    # Increment change and a forward step before the next second
    clock.set(41, bm.NS_PER_SEC - 60_000)
    env.wait(100)
    clock.increment(frac=0x1560_0000)
    bench.advance_ns(42 * bm.NS_PER_SEC - 40_000)
    start = len(env.bridge.pps)
    clock.add(25_000)
    bench.advance_ns(42 * bm.NS_PER_SEC + 5_000)
    env.expect_eq(clock.pps_edges_since(start), [clock.phc.cycle_of(42 * bm.NS_PER_SEC)],
                  "pps_o edge after an increment change and a step in the second")

    # A backward step just after the edge makes the second come again
    start = len(env.bridge.pps)
    clock.add(-20_000)
    back = env.bridge.cycle_of_last_access + CMD_SHOW
    bench.advance_ns(42 * bm.NS_PER_SEC + 5_000)
    second = clock.phc.cycle_of(42 * bm.NS_PER_SEC)
    env.check(second > back, "model PHC crosses 42 s again after the step")
    env.expect_eq(clock.pps_edges_since(start), [second], "pps_o edge after a backward step")

    # No edge while OUT_EN is 0
    env.write(Reg.PPS_CTRL, 0)
    start = len(env.bridge.pps)
    clock.set(42, bm.NS_PER_SEC - 10_000)
    bench.advance_ns(43 * bm.NS_PER_SEC + 5_000)
    env.expect_eq(clock.pps_edges_since(start), [], "no pps_o edge with OUT_EN 0")
    clock.increment(frac=0x1555_5555)


def test_pps_capture(env):
    """pps_i captures the model's PHC at its rising edge, before or after a
    step and an increment change in the same second, and raises IRQ_PPS."""
    bench = Bench(env)
    clock = Clock(env, bench)
    clock.set(500, 100_000_000, 0x8000_0000)
    env.wait(20)

    # Capture off: nothing is taken
    env.write(Reg.PPS_CTRL, 0)
    clear_irq(env, "pps")
    env.bridge.pps_in(4)
    env.wait(20)
    env.expect_eq(irq_bit(env, "pps"), 0, "IRQ_PPS with CAP_EN 0")
    sec_lo, _ = env.read(Reg.PPS_CAP_SEC_LO)
    ns, _ = env.read(Reg.PPS_CAP_NS)
    env.expect_eq((sec_lo, ns), (0, 0), "PPS capture with CAP_EN 0")

    # Plain captures at several offsets in the cycle
    env.write(Reg.PPS_CTRL, PPS_CAP | PPS_OUT)
    for gap in (50, 51, 52, 1000):
        env.wait(gap)
        rise = env.bridge.pps_in(3 + gap % 3)
        env.wait(20)
        clock.check_capture(rise, f"capture after {gap} cycles")
        env.expect_eq(irq_bit(env, "pps"), 1, "IRQ_PPS after a capture")
        clear_irq(env, "pps")

    # A step that lands just after the edge does not move the capture
    clock.add(300_000)
    rise = env.bridge.pps_in(4)
    env.check(rise < env.bridge.cycle_of_last_access + CMD_SHOW, "pulse rises before the step")
    env.wait(20)
    clock.check_capture(rise, "capture with a step landing after the edge")

    # A step and an increment change before the edge, in the same second
    clock.set(501, bm.NS_PER_SEC - 80_000)
    env.wait(50)
    clock.increment(frac=0x1556_0000)
    clock.add(-15_000)
    env.wait(30)
    rise = env.bridge.pps_in(4)
    env.wait(20)
    clock.check_capture(rise, "capture after a step and an increment change")

    # pps_i at the second that pps_o marks
    second = clock.phc.cycle_of(502 * bm.NS_PER_SEC)
    env.wait(second - env.bridge.cycle - 2)
    rise = env.bridge.pps_in(4)
    env.wait(20)
    clock.check_capture(rise, "capture at the second")
    clock.increment(frac=0x1555_5555)
    env.wait(4000)
    clock.check_snapshot("PHC after the captures")


def test_egress_fifo(env):
    """Egress stamps of PTP event frames fill the 16-entry FIFO in order,
    later stamps are dropped, the stamps follow the model's PHC through a
    step and an increment change, and a pop of an empty FIFO does nothing."""
    bench = Bench(env)
    bench.network()
    clock = Clock(env, bench)
    clock.set(2_000, 0)
    env.wait(400)
    env.write(Reg.IRQ_ENABLE, 0)
    clear_irq(env, "egress_ts")
    env.write(Reg.ETS_POP, 1)

    sent = []
    for batch in range(3):
        if batch == 1:
            clock.add(-250_000)
        if batch == 2:
            clock.increment(frac=0x1556_0000)
            clock.add(3 * bm.NS_PER_SEC)
        env.wait(400)
        start = len(env.bridge.tx)
        count = 8 if batch < 2 else 4
        frames = [host_frame(bench, 64, ptp=True, index=len(sent) + i) for i in range(count)]
        for frame in frames:
            queue_host_frame(env, frame, ptp=True)
        env.wait(3000)
        wire = [(cycle, frame) for cycle, frame, abort in env.bridge.tx[start:] if not abort]
        env.expect_eq(len(wire), count, f"batch {batch} on the wire")
        sent += [(cycle, frame, clock.phc.at(cycle)) for cycle, frame in wire]

    env.expect_eq(irq_bit(env, "egress_ts"), 1, "IRQ_EGRESS_TS with stamps waiting")
    for index in range(ETS_DEPTH):
        status, _ = env.read(Reg.ETS_STATUS)
        if not env.check(status & 1, f"egress stamp {index} present"):
            break
        info, _ = env.read(Reg.ETS_INFO)
        sec_hi, _ = env.read(Reg.ETS_SEC_HI)
        sec_lo, _ = env.read(Reg.ETS_SEC_LO)
        ns, _ = env.read(Reg.ETS_NS)
        env.write(Reg.ETS_POP, 1)
        _, frame, at = sent[index]
        env.expect_eq(info & 0xFFFF, int.from_bytes(frame[14 + 30:14 + 32], "big"),
                      f"egress stamp {index} sequence ID")
        error = ((sec_hi << 32) | sec_lo) * bm.NS_PER_SEC + ns - at
        env.check(-12 <= error <= 12, f"egress stamp {index} error {float(error):.1f} ns")
    status, _ = env.read(Reg.ETS_STATUS)
    env.expect_eq(status & 1, 0, f"stamps past {ETS_DEPTH} dropped")
    env.write(Reg.ETS_POP, 1)
    status, _ = env.read(Reg.ETS_STATUS)
    env.expect_eq(status & 1, 0, "ETS_POP of an empty FIFO")
    clock.increment(frac=0x1555_5555)
