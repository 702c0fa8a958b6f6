# =============================================================================
# bpdc_tests_deadline.py : arrivals and writes at the slot closes
# =============================================================================

import os

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests import DEST_KEY_PHASE, PHC_ADD, PHC_NEGATIVE
from bpdc_tests_settled import SettledBench

# =============================================================================
# Windows
# =============================================================================

# Cycles from the close cycle (the first cycle in which the PHC is at or past
# the close time) to the event: the last beat of a one-record packet at the
# MAC port, the completion of an APB write, or the cycle in which a step
# reaches the PHC. At or below LOW the event goes before the close, at or
# above HIGH after it, and in between either order is allowed.
WINDOWS = {
    "deadline":       (-110, -45),
    "horizon":        (-140, -75),
    "stream_disable": (10, 65),
    "dest_disable":   (70, 130),
    "key_phase":      (145, 205),
    "phc_step":       (-25, 30),
}

# Records ahead of the probe's own in its packet move the deadline window
# 16 cycles earlier each
AHEAD = 2
WINDOWS["deadline_ahead"] = tuple(bound - 16 * AHEAD for bound in WINDOWS["deadline"])

# The specification gives no window for a KEY_PHASE change of the primary,
# so its sweep covers this span and only reports where the side changed
MEASURED_ONLY = {"key_phase_primary": (-120, 240)}

# With BPDC_DEADLINE_MEASURE=1 every event is taken as the block orders it,
# and the sweep only reports where each order was seen. BPDC_DEADLINE_RANGES
# (name:first:last, comma-separated) then narrows the offsets swept.
MEASURE = os.environ.get("BPDC_DEADLINE_MEASURE", "0") == "1"
RANGES = {}
for item in os.environ.get("BPDC_DEADLINE_RANGES", "").split(","):
    if item.count(":") == 2:
        name, first, last = item.split(":")
        RANGES[name] = (int(first), int(last))

# Offsets swept across each window, and the points of the short sweep
SWEEP_MARGIN = 40
SHORT_POINTS = 24
PHC_STEP_NS = 3_000


# =============================================================================
# Bench
# =============================================================================

class DeadlineBench(SettledBench):
    """Settled bench that holds the model's closes at a fence while an event
    near a close is decided, and then puts the event on the side of the
    close that the window requires or, inside the window, that the block
    took."""

    def __init__(self, env, **kwargs):
        kwargs.setdefault("streams", 4)
        kwargs.setdefault("settled", (True, False))
        super().__init__(env, **kwargs)
        self.fence = None
        self.rx_delay = {}
        self.write_delay = 3
        self.seen = {name: {} for name in [*WINDOWS, *MEASURED_ONLY]}
        self.tx_scanned = 0
        self.rt_seen = {}

    def take_closes_to(self, cycle):
        if self.fence is not None:
            cycle = min(cycle, self.fence - 1)
        super().take_closes_to(cycle)

    # -------------------------------------------------------------------------
    # Landing events
    # -------------------------------------------------------------------------

    def run_until(self, cycle):
        """Run the block to cycle without taking model closes past the fence."""
        if cycle > self.bridge.cycle:
            self.bridge.wait(cycle - self.bridge.cycle)

    def land_packet(self, station, packet, target):
        """Queue packet so that the port takes its last beat close to target.
        Returns the cycle in which it did."""
        frame = station.frame(packet)
        beats = -(-len(frame) // 8)
        delay = self.rx_delay.get(len(frame), 3 * beats + 4)
        self.run_until(target - delay)
        sent = self.bridge.cycle
        self.bridge.rx(frame)
        landing = {}
        self.bridge.when_received(lambda cycle, cut: landing.update(cycle=cycle, cut=cut))
        self.run_until(max(target, sent) + 16)
        while "cycle" not in landing and self.bridge.cycle < sent + 4_000:
            self.run_until(self.bridge.cycle + 16)
        if not self.env.check("cycle" in landing and not landing["cut"],
                              f"probe packet reached the port by cycle {self.bridge.cycle}"):
            return None
        self.rx_delay[len(frame)] = landing["cycle"] - sent
        return landing["cycle"]

    def land_write(self, addr, data, target):
        """APB write that completes close to target. Returns the cycle of
        completion and PSLVERR. The model is not told."""
        self.run_until(target - self.write_delay)
        issued = self.bridge.cycle
        err = self.bridge.apb_write(addr, data)
        done = self.bridge.cycle_of_last_access
        self.write_delay = done - issued
        return done, err

    def order(self, name, offset, observed):
        """Side of the close for an event at offset: 'before' or 'after'.
        Outside the window the side is fixed, and a block that took the
        other side fails the check."""
        self.seen[name].setdefault(offset, set()).add(observed)
        self.env.log(f"{name} at {offset:+d}: {observed} the close")
        if name in MEASURED_ONLY:
            return observed
        low, high = WINDOWS[name]
        if MEASURE or low < offset < high:
            return observed
        required = "before" if offset <= low else "after"
        self.env.check(observed == required,
                       f"{name} at {offset:+d} cycles from the close: expected {required} the "
                       f"close outside the window ({low:+d}, {high:+d}), observed {observed}")
        return required

    def report(self):
        """Offsets at which each side was seen, as a compact log line."""
        for name, offsets in self.seen.items():
            if not offsets:
                continue
            before = [k for k, sides in offsets.items() if "before" in sides]
            after = [k for k, sides in offsets.items() if "after" in sides]
            both = sorted(k for k, sides in offsets.items() if len(sides) > 1)
            if before and after:
                text = (f"{name}: {len(offsets)} offsets, before the close up to "
                        f"{max(before):+}, after from {min(after):+}, both at {both[:6]}")
            else:
                text = (f"{name}: {len(offsets)} offsets, only {'before' if before else 'after'} "
                        f"the close ({min(offsets)} to {max(offsets)})")
            self.env.log(text)
            self.env.notes.append(text)

    # -------------------------------------------------------------------------
    # Observation
    # -------------------------------------------------------------------------

    def counter_value(self, name):
        value, _ = self.env.read(Reg.CNT_BASE + 4 * bm.COUNTER_INDEX[name])
        return value

    def counter_rose(self, name):
        """The block's counter is above the model's."""
        return self.counter_value(name) > self.model.counters[bm.COUNTER_INDEX[name]]

    def rt_packets(self, slot, index):
        """Real-time packets of slot to a destination seen so far: cycle,
        header, segment header and records, opened with the key of the
        header's phase."""
        center = self.centers[index]
        for cycle, frame, abort in self.bridge.tx[self.tx_scanned:]:
            self.tx_scanned += 1
            if abort or len(frame) < 14:
                continue
            offset = {0x0800: 42, 0x86DD: 62}.get(int.from_bytes(frame[12:14], "big"))
            if offset is None or len(frame) < offset + bm.THDR_BYTES + bm.SEG_HDR_BYTES:
                continue
            payload = bytes(frame[offset:])
            header = bm.TransportHeader.unpack(payload)
            owner = [c for c in self.centers if bytes(frame[0:6]) == bytes(c.mac)]
            if not owner or header.stream != owner[0].rt_stream or \
                    header.ptype != bm.PTYPE_DATA:
                continue
            opened = owner[0].keys.open(payload)
            if opened is None:
                continue
            segment = bm.SegmentHeader.unpack(opened)
            body = opened[bm.SEG_HDR_BYTES:]
            records = [bm.Record.unpack(body[128 * k:128 * (k + 1)])
                       for k in range(len(body) // 128)]
            key = (self.slot_from_header(segment), owner[0].index)
            self.rt_seen.setdefault(key, []).append((cycle, header, segment, records))
        return self.rt_seen.get((slot, center.index), [])

    # -------------------------------------------------------------------------
    # Resolution
    # -------------------------------------------------------------------------

    def resolve(self, close_cycle, apply, side):
        """Lift the fence and apply the event to the model on its side of
        the close at close_cycle."""
        self.fence = None
        if side == "after":
            self.take_closes_to(close_cycle)
        apply()

    def deadline_cycle(self, slot):
        return self.phc.cycle_of(self.mapping().slot_time(slot) + self.deadline_ns)

    def horizon_cycle(self, slot):
        return self.phc.cycle_of(self.mapping().slot_time(slot) + self.horizon_ns)


# =============================================================================
# Sweeps
# =============================================================================

def sweep_offsets(name, points):
    """Offsets across the window and SWEEP_MARGIN beyond it, spread over the
    given number of points."""
    low, high = WINDOWS[name] if name in WINDOWS else MEASURED_ONLY[name]
    first, last = RANGES.get(name, (low - SWEEP_MARGIN, high + SWEEP_MARGIN))
    span = last - first
    return [first + (k * span) // max(1, points - 1) for k in range(points)]


# Close cycle of each probe kind, and the counter that rises when the record
# goes after that close
PROBES = {"deadline": ("deadline_cycle", "al_late"), "horizon": ("horizon_cycle", "al_past"),
          "deadline_ahead": ("deadline_cycle", "al_late")}


def probe(bench, kind, station, slot, offset):
    """Land station's record of slot offset cycles from the slot's deadline
    or horizon, and take it in the model on the side the block took, or
    the side that the window requires. A probe with records ahead resends
    the station's records of the slots before, which the aligner drops as
    duplicates or past records."""
    close_of, counter = PROBES[kind]
    close = getattr(bench, close_of)(slot)
    ahead = AHEAD if kind == "deadline_ahead" else 0
    records = [bench.slot_record(station, slot - ahead + k) for k in range(ahead + 1)]
    packet = station.packet(records)
    bench.advance_to(close + offset - 200)
    bench.fence = close
    cycle = bench.land_packet(station, packet, close + offset)
    if cycle is None:
        bench.fence = None
        return
    bench.run_until(max(cycle, close) + 400)
    observed = "after" if bench.counter_rose(counter) else "before"
    side = bench.order(kind, cycle - close, observed)

    def arrive():
        bench.take_closes_to(cycle)
        bench.model.receive(packet, now_ns=bench.phc.at(cycle))

    bench.resolve(close, arrive, side)


def run_probe_sweep(env, points, deadline="deadline"):
    """Stream 3 lands its record of every slot across the real-time
    deadline and stream 2 lands its record of the slot before across the
    settled horizon. Streams 0 and 1 send on time. Stream 3's first probes
    carry no records ahead, so that the records they resend were sent."""
    bench = DeadlineBench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    deadline_offsets = sweep_offsets(deadline, points)
    horizon_offsets = sweep_offsets("horizon", points)
    on_time, horizon_station, deadline_station = bench.stations[:2], bench.stations[2], \
        bench.stations[3]
    slot = first
    for k in range(points + 1):
        slot = first + k
        bench.advance_ns(bench.mapping().slot_time(slot) + 1_000)
        for station in on_time:
            bench.send_record(station, bench.slot_record(station, slot))
        if k < points:
            kind = deadline if k >= AHEAD else "deadline"
            offset = deadline_offsets[k] + WINDOWS[kind][0] - WINDOWS[deadline][0]
            probe(bench, kind, deadline_station, slot, offset)
        if k > 0:
            probe(bench, "horizon", horizon_station, slot - 1, horizon_offsets[k - 1])
    bench.settle(slot + 2)
    note_latency(bench, range(first, first + points))
    frames = bench.compare_settled()
    late_marked = check_outcomes(bench, frames[0], range(first, first + points))
    late_counted = bench.model.counters[bm.COUNTER_INDEX["al_late"]]
    env.check(late_marked > 0, f"{late_marked} settled records of stream 3 marked late")
    bench.report()
    bench.quiet_point()
    bench.check_counters(["al_records", "al_late", "al_past", "al_rt_close", "al_st_close",
                          "sb_extrap", "sb_held", "sb_nodata", "sb_interp", "rxt_accept",
                          "rxt_duplicate"])
    env.notes.append(f"{late_counted} records placed late, {late_marked} of stream 3 marked late "
                     f"in the settled frames of dest 0")


def note_latency(bench, slots):
    """Real-time frames against the model, with every lead within the
    latency limit, and the range of each destination as a note."""
    values = bench.lead_latency(set(slots))
    for dest, cycles in sorted(values.items()):
        bench.env.notes.append(f"dest {dest} lead latency {min(cycles)} to {max(cycles)} core "
                               f"cycles over {len(cycles)} slots")


def check_outcomes(bench, settled, slots):
    """What must follow from either outcome, read from the frames alone:
    stream 3 is measured in the real-time frame exactly when its settled
    record is not marked late, stream 2 is either sent late or substituted
    in the settled frame, and no frame holds a stream twice. Returns the
    number of settled records of stream 3 marked late."""
    env = bench.env
    late_marked = 0
    for slot in slots:
        rt = [record for _, _, _, records in bench.rt_packets(slot, 0) for record in records]
        st = [record for _, _, records in settled.get(slot, {}).values() for record in records]
        for name, records in (("real-time", rt), ("settled", st)):
            streams = [record.stream for record in records]
            env.expect_eq(len(streams), len(set(streams)),
                          f"{name} frame of slot {slot} holds each stream once")
        rt_probe = [record for record in rt if record.stream == 3]
        st_probe = [record for record in st if record.stream == 3]
        late = [record for record in st if record.stream == 2]
        if not env.check(len(rt_probe) == 1 and len(st_probe) == 1 and len(late) == 1,
                         f"slot {slot} frames hold streams 2 and 3"):
            continue
        measured = rt_probe[0].code == bm.CODE_NONE
        env.check(st_probe[0].code == bm.CODE_NONE and st_probe[0].late != measured,
                  f"slot {slot} stream 3: measured in the real-time frame ({measured}) exactly "
                  f"when not marked late in the settled frame (code {st_probe[0].code}, late "
                  f"{st_probe[0].late})")
        late_marked += int(bool(st_probe[0].late))
        env.check((late[0].code == bm.CODE_NONE) == bool(late[0].late),
                  f"slot {slot} stream 2 sent late or substituted in the settled frame (code "
                  f"{late[0].code}, late {late[0].late})")
    return late_marked


# =============================================================================
# Variants
# =============================================================================

def variant_stream_disable(bench, slot, offset, station):
    """Disable the station's stream at offset cycles from the deadline of
    slot. The stream is in the real-time frame of slot or absent from it,
    never cut, and is absent from every later frame."""
    env = bench.env
    close = bench.deadline_cycle(slot)
    bench.advance_to(close + offset - 200)
    env.write(Reg.STREAM_SEL, station.stream)
    bench.fence = close
    done, err = bench.land_write(Reg.STREAM_CTRL, 0, close + offset)
    bench.run_until(max(done, close) + 1_200)
    packets = bench.rt_packets(slot, 0)
    streams = [record.stream for _, _, _, records in packets for record in records]
    observed = "after" if station.stream in streams else "before"
    side = bench.order("stream_disable", done - close, observed)

    def write():
        predicted = bench.model.apb_write(Reg.STREAM_CTRL, 0)
        env.expect_eq(err, predicted, "PSLVERR of the stream disable")

    bench.resolve(close, write, side)


def variant_dest(bench, slot, offset, value, index=1):
    """Write DEST_CTRL of a destination at offset cycles from the deadline
    of slot, and return the real-time packets of slot to it."""
    close = bench.deadline_cycle(slot)
    addr = Reg.dest(index, Reg.DEST_CTRL)
    bench.advance_to(close + offset - 200)
    bench.fence = close
    done, err = bench.land_write(addr, value, close + offset)
    bench.run_until(max(done, close) + 1_200)
    packets = bench.rt_packets(slot, index)
    return close, done, err, packets


def dest_ctrl_value(bench, enable, phase, index=1):
    dest = bench.model.dests[index]
    return int(enable) | (int(dest.ipv6) << 1) | (int(dest.rt_en) << 2) | \
        (int(dest.settled_en) << 3) | (DEST_KEY_PHASE if phase else 0)


def resolve_dest(bench, close, done, err, value, name, observed, index=1):
    env = bench.env
    side = bench.order(name, done - close, observed)

    def write():
        predicted = bench.model.apb_write(Reg.dest(index, Reg.DEST_CTRL), value)
        env.expect_eq(err, predicted, f"PSLVERR of the {name} write")

    bench.resolve(close, write, side)


def run_variants(env, points, kinds):
    """Each kind lands its write at offsets across its window, one slot
    each, with every stream on time."""
    # The settled peers hold one key, so a KEY_PHASE change of the primary
    # runs with its settled stream off
    if "key_phase_primary" in kinds:
        bench = DeadlineBench(env, settled=(False, False))
    else:
        bench = DeadlineBench(env)
    bench.bring_up()
    center = bench.centers[1]
    bench.rekey(center, 1)
    if "key_phase_primary" in kinds:
        bench.rekey(bench.centers[0], 1)
    mapping = bench.mapping()
    first = slot = bench.first_slot() + 1
    disabled = None
    phase = 0
    primary_phase = 0

    for kind in kinds:
        for offset in sweep_offsets(kind, points):
            bench.advance_ns(mapping.slot_time(slot) + 1_000)
            for station in bench.stations:
                if station is not disabled:
                    bench.send_record(station, bench.slot_record(station, slot))

            if kind == "stream_disable":
                disabled = bench.stations[1]
                variant_stream_disable(bench, slot, offset, disabled)
            elif kind == "dest_disable":
                value = dest_ctrl_value(bench, False, phase)
                close, done, err, packets = variant_dest(bench, slot, offset, value)
                resolve_dest(bench, close, done, err, value, kind,
                             "before" if not packets else "after")
            elif kind == "key_phase":
                phase ^= 1
                value = dest_ctrl_value(bench, True, phase)
                close, done, err, packets = variant_dest(bench, slot, offset, value)
                phases = {int(bool(header.flags & bm.FLAG_KEY_PHASE))
                          for _, header, _, _ in packets}
                env.expect_eq(len(phases), 1, f"key phases of slot {slot} to dest 1")
                resolve_dest(bench, close, done, err, value, kind,
                             "before" if phase in phases else "after")
            elif kind == "key_phase_primary":
                primary_phase ^= 1
                value = dest_ctrl_value(bench, True, primary_phase, 0)
                close, done, err, packets = variant_dest(bench, slot, offset, value, 0)
                phases = {int(bool(header.flags & bm.FLAG_KEY_PHASE))
                          for _, header, _, _ in packets}
                env.expect_eq(len(phases), 1, f"key phases of slot {slot} to dest 0")
                resolve_dest(bench, close, done, err, value, kind,
                             "before" if primary_phase in phases else "after", 0)
            elif kind == "phc_step":
                variant_phc_step(bench, slot, offset)

            # Undo the change two slots on, once its effects have left
            slot += 1
            bench.advance_ns(mapping.slot_time(slot) + 1_000)
            for station in bench.stations:
                if station is not disabled:
                    bench.send_record(station, bench.slot_record(station, slot))
            slot += 1
            if kind == "dest_disable":
                bench.quiet_point()
                env.write(Reg.dest(1, Reg.DEST_CTRL), dest_ctrl_value(bench, True, phase))
            if disabled is not None:
                bench.settle(slot)
                bench.quiet_point()
                env.write(Reg.STREAM_SEL, disabled.stream)
                env.write(Reg.STREAM_CTRL, 1)
                disabled = None
                slot = bench.model.rt_next + 1

    bench.settle(slot)
    note_latency(bench, range(first, slot))
    bench.compare_settled()
    bench.report()
    bench.quiet_point()
    bench.check_counters(["al_records", "al_late", "al_rt_close", "al_st_close", "al_drain_drop",
                          "sb_extrap", "sb_held", "sb_nodata", "rxt_accept", "rxt_disabled"])


def variant_phc_step(bench, slot, offset):
    """Step the PHC back by PHC_STEP_NS so that the step reaches the PHC at
    offset cycles from the deadline of slot. A step before the deadline
    delays the close, a step after it changes nothing, and the slot closes
    exactly once."""
    env = bench.env
    close = bench.deadline_cycle(slot)
    bench.advance_to(close + offset - 200)
    env.write(Reg.PHC_SEC_HI, 0)
    env.write(Reg.PHC_SEC_LO, 0)
    env.write(Reg.PHC_NS, PHC_STEP_NS)
    bench.fence = close
    # The step reaches the PHC 8 cycles after the command completes
    done, err = bench.land_write(Reg.PHC_CMD, PHC_ADD | PHC_NEGATIVE, close + offset - 8)
    landed = done + 8
    delay = int(PHC_STEP_NS / bench.phc.inc)
    bench.run_until(close + delay + 1_200)
    packets = bench.rt_packets(slot, 0)
    leads = sorted(cycle for cycle, _, segment, _ in packets if segment.seg_index == 0)
    env.expect_eq(len(leads), 1, f"lead segments of slot {slot} to dest 0 around the step")
    observed = "before" if leads and leads[0] - close > delay // 2 else "after"
    side = bench.order("phc_step", landed - close, observed)

    def step():
        bench.phc.step(landed, -PHC_STEP_NS)

    bench.resolve(close, step, side)
    env.expect_eq(err, 0, "PSLVERR of the PHC step")


# =============================================================================
# Tests
# =============================================================================

def test_deadline_short(env):
    """Short sweep for CI: a few tens of probes across the real-time
    deadline and the settled horizon, and each write variant at three
    offsets."""
    run_probe_sweep(env, SHORT_POINTS)


def test_deadline_variants_short(env):
    run_variants(env, 3, ["stream_disable", "dest_disable", "key_phase", "phc_step"])


def test_deadline_sweep(env):
    """Full sweep outside CI: 300 probes across each close."""
    run_probe_sweep(env, int(os.environ.get("BPDC_DEADLINE_POINTS", "300")))


def test_deadline_ahead(env):
    """Full sweep outside CI with two records ahead of the probe's own."""
    run_probe_sweep(env, int(os.environ.get("BPDC_DEADLINE_POINTS", "300")) // 3,
                    "deadline_ahead")


def test_deadline_variants(env):
    points = int(os.environ.get("BPDC_DEADLINE_VARIANT_POINTS", "40"))
    run_variants(env, points, ["stream_disable", "dest_disable", "key_phase", "phc_step"])


def test_deadline_key_phase_primary(env):
    """Outside CI: KEY_PHASE of the primary written at offsets around a
    deadline, with the settled stream off. The specification gives no window
    for it, so the test reports where the side changed, and every frame is
    checked against the side the block took."""
    points = int(os.environ.get("BPDC_DEADLINE_VARIANT_POINTS", "40"))
    run_variants(env, points, ["key_phase_primary"])
