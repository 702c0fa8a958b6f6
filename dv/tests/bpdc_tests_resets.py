# =============================================================================
# bpdc_tests_resets.py : frames at the MAC port cut by core resets
# =============================================================================

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests import CTRL_TX, Bench, host_frame, queue_host_frame
from bpdc_tests_settled import SettledBench

RESET_CORE = "core"
KINDS = ("host", "ptp", "rt", "settled")

# Spacings of the CI run; the full sweep takes every spacing up to 40. At 50
# cycles the report of a frame aborted at once is taken before the next
# reset, so the count must read 0.
SPACINGS_SHORT = (1, 4, 8, 13, 40, 50)
SPACINGS_FULL = tuple(range(1, 41))
RESET_LENGTHS = (40, 3, 12)

# The abort beat follows the beat presented at the reset, so it leaves
# within a few MAC cycles of the reset or of the end of a stall; the bound
# leaves room for random ready
ABORT_BOUND = 200
CORE_CYCLES_PER_MAC_CYCLE = 6_400 / 2_083.33

# The MAC side sees a core reset on the fourth MAC edge after it asserts at
# the latest, and a last beat presented by then ends its frame whole even
# when the MAC takes it after the resets. One cycle is allowed for each
# edge as the test knows it.
RESET_SEEN_BY_MAC = int(4 * CORE_CYCLES_PER_MAC_CYCLE) + 2

HOST_LENGTH = 1_400
PROBE_LENGTH = 64
STREAMS = 4


# =============================================================================
# Frame checks
# =============================================================================

def ip_frame_whole(frame):
    """An IP frame whose length fields match its bytes, the Ethernet
    padding to 60 bytes allowed."""
    if len(frame) < 14:
        return False
    ethertype = int.from_bytes(frame[12:14], "big")
    if ethertype == 0x0800 and len(frame) >= 34:
        length = 14 + int.from_bytes(frame[16:18], "big")
    elif ethertype == 0x86DD and len(frame) >= 54:
        length = 54 + int.from_bytes(frame[18:20], "big")
    else:
        return False
    return len(frame) == length or (len(frame) == 60 and length < 60)


def cut_kind(frame, centers):
    """What a cut frame was, from the bytes that left before its abort."""
    if len(frame) >= 14 and frame[12:14] == b"\x88\xf7":
        return "ptp"
    if len(frame) >= 14 and frame[12:14] == b"\x88\xb5":
        return "host"
    offset = {0x0800: 42, 0x86DD: 62}.get(int.from_bytes(frame[12:14], "big"))
    if offset is None or len(frame) < offset + 8:
        return "unknown"
    stream = int.from_bytes(frame[offset + 2:offset + 4], "big")
    for center in centers:
        if stream == center.rt_stream:
            return "rt"
        if stream == center.settled_stream:
            return "settled"
    return "control"


def expected_count(starts, length, shown):
    """CNT_TX_ABORT after the last reset of a train, as a set of allowed
    values, from the model's rule for each reset and the one after it. A
    report taken before the next reset is cleared by it, and one still
    waiting is withdrawn and made again after it."""
    if shown is None:
        return {0}
    allowed = set()
    for start, following in zip(starts, starts[1:]):
        pair = bm.tx_abort_counts(start + length, shown, following)
        if 0 in pair:
            allowed.add(0)
        if 1 not in pair:
            return allowed
    allowed.add(1)
    return allowed


# =============================================================================
# One reset train
# =============================================================================

class ResetRun:
    """One frame of a kind in flight, cut at a chosen beat by a train of
    core resets, then the block configured again and the count read."""

    def __init__(self, env, kind, resets, spacing, length, beat, ready):
        self.env = env
        self.kind = kind
        self.resets = resets
        self.spacing = spacing
        self.length = length
        self.beat = beat
        self.ready = ready
        self.bench = None
        self.queued = []
        self.probe = None
        self.stall_end = 0
        self.held_whole = 0
        self.where = f"{kind} {resets} resets of {length} cycles {spacing} apart at beat {beat}, " \
                     f"tready {ready[0]}"

    # -------------------------------------------------------------------------
    # Set-up before the frame
    # -------------------------------------------------------------------------

    def bring_up(self):
        env = self.env
        env.peers.clear()
        if self.kind in ("host", "ptp"):
            bench = Bench(env, streams=STREAMS)
            bench.network()
            env.write(Reg.EPOCH, 0x30)
            env.write(Reg.CTRL, CTRL_TX)
        elif self.kind == "rt":
            bench = Bench(env, streams=STREAMS)
            bench.network()
            bench.set_phc(calibrate=False)
            env.wait(16)
            bench.slots()
            bench.destinations()
            bench.enable_streams()
            env.write(Reg.EPOCH, 0x30)
            bench.control()
        else:
            bench = SettledBench(env, streams=STREAMS, rt=(False, False))
            bench.network()
            bench.set_phc(calibrate=False)
            env.wait(16)
            bench.slots()
            bench.timers()
            bench.destinations()
            bench.enable_streams()
            env.write(Reg.EPOCH, 0x30)
            bench.control()
        self.bench = bench

    def start_frame(self):
        """Queue or bring on the frame that the first reset cuts."""
        env = self.env
        bench = self.bench
        if self.kind == "host":
            frame = host_frame(bench, HOST_LENGTH, index=self.spacing)
            queue_host_frame(env, frame)
            self.queued.append(frame)
        elif self.kind == "ptp":
            frame = host_frame(bench, 60, ptp=True, index=self.spacing)
            queue_host_frame(env, frame, ptp=True)
            self.queued.append(frame)
        else:
            mapping = bench.mapping()
            first = bench.first_slot() + 1
            bench.send_slot(first)
            close = bench.deadline_ns if self.kind == "rt" else bench.horizon_ns
            bench.advance_ns(mapping.slot_time(first) + close - 300)

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------

    def run(self, counts):
        env = self.env
        env.log(f"run {self.where} from cycle {env.bridge.cycle}")
        self.bring_up()
        start = len(env.bridge.tx)
        mode, value = self.ready
        if mode == "random":
            env.bridge.tready("random", value)
        self.start_frame()

        # Each reset asserts on the edge after the command, so the first
        # starts one cycle after the reply and the gaps are exact. A held
        # run stalls the MAC at the beat and resets at once, so the beat
        # after the next one is presented before the reset and held.
        if mode == "held":
            trigger = env.bridge.stall_at_beat(value, self.beat)
            env.bridge.reset(RESET_CORE, self.length)
        else:
            trigger = env.bridge.reset_at_beat(RESET_CORE, self.length, self.beat)
        self.stall_end = trigger
        if mode == "held":
            self.stall_end = trigger + int(value * CORE_CYCLES_PER_MAC_CYCLE) + 1
        elif mode == "stall":
            env.bridge.tready("stall", value)
            self.stall_end = trigger + int(value * CORE_CYCLES_PER_MAC_CYCLE) + 1
        starts = [trigger + 1]
        for _ in range(self.resets - 1):
            env.wait(self.length + self.spacing)
            env.bridge.reset(RESET_CORE, self.length)
            starts.append(env.bridge.cycle + 1)
        env.wait(self.length + 40)
        env.bridge.tready("always")
        env.wait(1_500)
        count = self.finish()
        self.check_port(start, starts, count, counts)

    def check_port(self, start, starts, count, counts):
        """Frames from the start of the run to the probe frame after it."""
        env = self.env
        where = self.where
        frames = env.bridge.tx[start:]
        lasts = env.bridge.tx_last[start:]
        shown = env.bridge.tx_shown[start:]
        end = starts[-1] + self.length
        env.log(f"resets from {starts} for {self.length} cycles, frames " + ", ".join(
            f"{len(frame)} bytes {first}-{last} shown {seen}{' aborted' if abort else ''}"
            for (first, frame, abort), last, seen in zip(frames, lasts, shown)
            if last > starts[0] - 1_000))
        aborted = [(item, last, seen) for item, last, seen in zip(frames, lasts, shown)
                   if item[2]]
        env.check(len(aborted) <= 1, f"{where}: at most one abort beat ({len(aborted)})")
        abort_shown = None
        if aborted:
            (first_cycle, frame, _), abort_cycle, abort_shown = aborted[0]
            env.check(first_cycle < starts[0], f"{where}: the cut frame started before the reset")
            env.expect_eq(frame[-1:], b"\x00", f"{where}: abort beat carries one zero byte")
            bound = max(end, self.stall_end) + ABORT_BOUND
            env.check(abort_cycle <= bound, f"{where}: abort beat at cycle {abort_cycle}, "
                                            f"{abort_cycle - end} cycles after the last reset "
                                            f"ended (limit {bound})")
            kind = cut_kind(frame, self.bench.centers)
            counts.setdefault(self.kind, {}).setdefault(kind, 0)
            counts[self.kind][kind] += 1
            if self.queued and kind in ("host", "ptp"):
                body = frame[:-1]
                env.check(any(q.startswith(body) and len(body) < len(q) for q in self.queued),
                          f"{where}: cut frame is a prefix of the queued frame")
        else:
            counts.setdefault(self.kind, {}).setdefault("none", 0)
            counts[self.kind]["none"] += 1
        self.held_whole = 0
        for (first_cycle, frame, abort), last, seen in zip(frames, lasts, shown):
            if abort:
                continue
            if first_cycle < starts[0]:
                held = seen <= starts[0] + RESET_SEEN_BY_MAC
                env.check(last <= end or held,
                          f"{where}: frame of {len(frame)} bytes open at the reset, cycles "
                          f"{first_cycle} to {last}, last beat shown in cycle {seen}, ended "
                          f"without an abort beat after the resets")
                if last > end and held:
                    self.held_whole += 1
            else:
                env.check(first_cycle > end + 4,
                          f"{where}: no frame starts during the resets (frame at {first_cycle})")
            env.check(frame in self.queued or ip_frame_whole(frame),
                      f"{where}: frame of {len(frame)} bytes at cycle {first_cycle} is whole")
        env.expect_eq([frame for _, frame, _ in frames[-1:]], [self.probe],
                      f"{where}: probe frame alone and whole after the resets")
        allowed = expected_count(starts, self.length, abort_shown)
        env.check(count in allowed,
                  f"{where}: CNT_TX_ABORT {count} after the resets, allowed {sorted(allowed)}")

    # -------------------------------------------------------------------------
    # After the resets
    # -------------------------------------------------------------------------

    def finish(self):
        """Configure the block again, read the count and send a probe frame,
        which must leave whole and alone, so a frame left open by the resets
        would show."""
        env = self.env
        env.model.reset_core()
        env.peers.clear()
        env.wait(max(env.model.num_records, env.model.num_streams) + 500)
        bench = Bench(env, streams=STREAMS)
        bench.network()
        env.write(Reg.EPOCH, 0x31)
        env.write(Reg.CTRL, CTRL_TX)
        count, err = env.read(Reg.CNT_BASE + 4 * bm.COUNTER_INDEX["tx_abort"])
        env.expect_eq(err, 0, f"{self.where}: CNT_TX_ABORT read")
        self.probe = host_frame(bench, PROBE_LENGTH, index=0x55)
        self.queued.append(self.probe)
        queue_host_frame(env, self.probe)
        env.wait(1_000)
        env.model.reset_core()
        env.peers.clear()
        env.wait(16)
        return count


# =============================================================================
# Sweeps
# =============================================================================

def beats_of(kind, index):
    """A beat inside the frame that the kind puts on the port first."""
    if kind == "host":
        return 1 + (index * 37) % 160
    if kind == "ptp":
        return 1 + index % 6
    if kind == "rt":
        return 20 + (index * 11) % 50
    return 20 + (index * 29) % 50


def ready_of(kind, index):
    """MAC ready pattern of a run: always in most, a stall from the first
    reset in some and random in others. A PTP frame is short, so it always
    takes random ready to stay open."""
    if kind == "ptp":
        return ("random", 30)
    if index % 3 == 1:
        return ("stall", 4 + (index * 7) % 40)
    if index % 3 == 2:
        return ("random", 50)
    return ("always", 0)


def reset_sweep(env, spacings, every_length=False):
    """Trains of each kind at each spacing. The reset length, the beat and
    the ready pattern move on with every train, or every length is taken at
    each spacing."""
    counts = {}
    index = 0
    env.expect_eq(env.read(Reg.CNT_BASE + 4 * bm.COUNTER_INDEX["tx_abort"]), (0, 0),
                  "CNT_TX_ABORT zero at the start")
    for kind in KINDS:
        for resets in (2, 3):
            for spacing in spacings:
                lengths = RESET_LENGTHS if every_length else \
                    (RESET_LENGTHS[index % len(RESET_LENGTHS)],)
                for length in lengths:
                    ResetRun(env, kind, resets, spacing, length, beats_of(kind, index),
                             ready_of(kind, index)).run(counts)
                    index += 1
    env.log(f"frames cut per kind: {counts}")
    for kind in KINDS:
        cut = counts.get(kind, {}).get(kind, 0)
        runs = sum(counts.get(kind, {}).values())
        env.check(cut >= runs // 2, f"{kind}: the resets cut a {kind} frame in {cut} of {runs} runs")
    env.notes.append(f"{index} reset trains, frames cut per kind {counts}")


def test_reset_spacing(env):
    """Two and three core resets at a few spacings cut a host, PTP,
    real-time or settled frame at a chosen beat. Every frame ends with its
    last beat or one abort beat, nothing starts during the resets, and the
    abort count read after the block is configured again follows the
    report rule."""
    reset_sweep(env, SPACINGS_SHORT)


def test_reset_held_last(env):
    """Two core resets 2 cycles apart while the MAC holds the last beat of
    a PTP frame, which was presented before the resets. The frame ends
    whole with its own last beat after the resets, with no abort beat and
    no count."""
    counts = {}
    for length in RESET_LENGTHS:
        run = ResetRun(env, "ptp", 2, 2, length, 6, ("held", 40))
        run.run(counts)
        env.expect_eq(run.held_whole, 1, f"{run.where}: frames ended whole after the resets "
                                         f"with their last beat held")
    env.log(f"frames cut per kind: {counts}")


def test_reset_spacing_full(env):
    """The reset spacing test at every spacing from 1 to 40 core cycles,
    each with resets of 3, 12 and 40 cycles."""
    reset_sweep(env, SPACINGS_FULL, every_length=True)
