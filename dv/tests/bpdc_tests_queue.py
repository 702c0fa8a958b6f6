# =============================================================================
# bpdc_tests_queue.py : settled close queue under steps, lag and stop
# =============================================================================

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests import LATENCY_LIMIT, PHC_ADD
from bpdc_tests_cover_tx import MAC_CYCLES_PER_NS, compare_with_drops
from bpdc_tests_load import (ACK_WAIT_NS, DRAIN_PERIODS, DRAIN_STEP_NS, SEND_FIRST_NS,
                             SETTLED_DONE_NS, load_bench, load_run)
from bpdc_tests_settled import cycles

# Slots of 10 us on a 200 us base in every test here
BASE_NS = 200_000
RATE = 20
PERIOD_NS = BASE_NS // RATE
MTU = 240

# Records are queued 1 to 2.5 us into their slot. The real-time deadline
# falls 6 us into the second period after the slot time and the settled
# close 4.5 us into the fourth, 1.5 us before a deadline, so the settled
# walk pauses for the slack and is still in hand a few hundred cycles
# after its close. Every record that a settled job can take as its later
# end has arrived by the close, and the next ones arrive after the walk.
DEADLINE_NS = 26_000
HORIZON_NS = DEADLINE_NS + 2 * PERIOD_NS - 1_500
FUTURE_NS = 10_000

# APB writes of a PHC step, from the PHC read to the command
STEP_WRITE_NS = 50


# =============================================================================
# Helpers
# =============================================================================

def queue_bench(env, stations, **shape):
    """Stations on sealed streams, both destinations with both streams at
    MTU 240, so every segment holds one record."""
    shape.setdefault("rate", RATE)
    shape.setdefault("base_ns", BASE_NS)
    shape.setdefault("deadline_ns", DEADLINE_NS)
    shape.setdefault("horizon_ns", HORIZON_NS)
    shape.setdefault("future_ns", FUTURE_NS)
    return load_bench(env, stations, MTU, (True, True), **shape)


def traffic_start(bench):
    """First slot whose records can still be sent on time from now."""
    mapping = bench.mapping()
    slot = bench.model.rt_next + 1
    while mapping.slot_time(slot) + SEND_FIRST_NS <= bench.now_ns():
        slot += 1
    return slot


def step_phc(env, bench, delta_ns):
    """Forward PHC step. Returns the cycle in which it lands."""
    env.write(Reg.PHC_SEC_HI, 0)
    env.write(Reg.PHC_SEC_LO, delta_ns // bm.NS_PER_SEC)
    env.write(Reg.PHC_NS, delta_ns % bm.NS_PER_SEC)
    env.write(Reg.PHC_CMD, PHC_ADD)
    landed = env.bridge.cycle_of_last_access + 8
    bench.phc.step(landed, delta_ns)
    return landed


def first_slot_after(mapping, time_ns):
    slot = mapping.slot_of(int(time_ns))
    while mapping.slot_time(slot) <= time_ns:
        slot += 1
    while mapping.slot_time(slot - 1) > time_ns:
        slot -= 1
    return slot


def restart_trackers(bench, landed):
    """Tracker restarts of the timer wheel chapter after a long forward
    step, applied to the model. Slots skipped by the restart never close,
    and the block releases their entries with the closes of the backlog,
    so the model drops them. Returns the restart slots."""
    model = bench.model
    mapping = bench.mapping()
    span = bm.RING_SLOTS * mapping.period
    now = bench.phc.at(landed)
    restarts = []
    for kind, offset in (("rt_next", bench.deadline_ns), ("st_next", bench.horizon_ns)):
        slot = getattr(model, kind)
        if mapping.slot_time(slot) + offset + span <= now:
            slot = first_slot_after(mapping, now - offset - span)
            setattr(model, kind, slot)
        restarts.append(slot)
    for slot in [s for s in model.slots if s < model.st_next]:
        model.slots.pop(slot)
        model.closed_rt.discard(slot)
    return tuple(restarts)


def await_settled(bench, dests, periods):
    """Run until every settled frame that the model closed has left for
    every destination, at most periods slot periods. Returns True when
    none is left."""
    limit = bench.bridge.cycle + periods * cycles(PERIOD_NS)
    while bench.backlog(dests) and bench.bridge.cycle < limit:
        bench.advance_to(bench.bridge.cycle + cycles(DRAIN_STEP_NS))
    return not bench.backlog(dests)


def close_counts(bench):
    """Closes walked by the block and taken by the model, as text."""
    model = bench.model.counters
    return ", ".join(f"{name.upper()} {bench.counter(name)} (model "
                     f"{model[bm.COUNTER_INDEX[name]]})" for name in ("al_rt_close", "al_st_close"))


def finish(env, bench, dests, droppable=()):
    """Stop the aligner once the settled frames are less than a period
    behind their closes, then let every frame leave and every ack return.
    Slots in droppable may lose settled copies and are not waited for."""
    period = cycles(PERIOD_NS)

    def pending(closed_by=None):
        return [slot for slot in bench.backlog(dests, closed_by) if slot not in droppable]

    limit = bench.bridge.cycle + DRAIN_PERIODS * period
    while pending(bench.bridge.cycle - period) and bench.bridge.cycle < limit:
        bench.advance_to(bench.bridge.cycle + cycles(DRAIN_STEP_NS))
    env.expect_eq(pending(bench.bridge.cycle - period), [],
                  "settled frames more than a period behind their close before the stop")
    if bench.model.align_en:
        bench.quiet_point()
        bench.control(align=False)
    limit = bench.bridge.cycle + DRAIN_PERIODS * period
    while pending() and bench.bridge.cycle < limit:
        bench.advance_to(bench.bridge.cycle + cycles(DRAIN_STEP_NS))
    bench.advance_to(bench.bridge.cycle + cycles(ACK_WAIT_NS))
    last_close = max(expect["close_cycle"] for expect in bench.settled_expected.values())
    bench.advance_to(max(bench.bridge.cycle, last_close + cycles(SETTLED_DONE_NS)))


def leads_on_wire(bench, observed):
    """First beat of each lead copy from its deadline, per (dest, slot),
    and every slot with a real-time copy on the wire."""
    leads = {}
    slots = set()
    for dest, packets in observed.items():
        for cycle, _, _, _, plain in packets:
            segment = bm.SegmentHeader.unpack(plain[bm.THDR_BYTES:])
            slot = bench.slot_from_header(segment)
            slots.add(slot)
            if segment.seg_index == 0 and slot in bench.expected:
                leads.setdefault((dest, slot), cycle - bench.expected[slot]["deadline_cycle"])
    return leads, slots


def check_real_time(env, bench, dests, disturbed, compared=False):
    """Every real-time copy on the wire against the model, copies missing
    only where the transmit path dropped and counted them, no frame of a
    slot that never closed, and both leads within the latency limit for
    every slot whose deadline lies outside the disturbed windows, given as
    (first, last) cycles. Leads inside them are logged. With compared the
    caller has already compared the copies."""
    if not compared:
        compare_with_drops(env, bench, leads=False)
    leads, slots = leads_on_wire(bench, bench.observed())
    env.expect_eq(sorted(slots - set(bench.expected)), [],
                  "real-time frames of slots the model never closed")
    promised = [slot for slot, expect in sorted(bench.expected.items())
                if not any(first <= expect["deadline_cycle"] < last for first, last in disturbed)]
    env.check(promised, "slots outside the disturbed windows")
    for dest in dests:
        values = []
        for slot in promised:
            lead = leads.get((dest, slot))
            if env.check(lead is not None, f"dest {dest} lead copy of slot {slot} on the wire"):
                values.append(lead)
                env.check(0 <= lead <= LATENCY_LIMIT,
                          f"dest {dest} slot {slot} lead latency {lead} cycles "
                          f"(limit {LATENCY_LIMIT})")
        if values:
            env.notes.append(f"dest {dest} lead latency {min(values)} to {max(values)} core "
                             f"cycles over {len(values)} slots outside the disturbed windows")
        others = [(slot, leads.get((dest, slot))) for slot in sorted(bench.expected)
                  if slot not in promised]
        if others:
            text = " ".join(f"{slot}:{'-' if lead is None else lead}" for slot, lead in others)
            env.log(f"dest {dest} leads in the disturbed windows (slot:cycles): {text}")


def check_settled(env, bench, dests):
    """Every settled frame that the model closed against the frames the
    centers received, and the slots whose frame never arrived whole."""
    frames = bench.compare_settled(dests=dests)
    for dest in dests:
        lost = [slot for slot, expect in sorted(bench.settled_expected.items())
                if expect["packets"].get(dest)
                and len(frames[dest].get(slot, {})) < len(expect["packets"][dest])]
        env.expect_eq(lost, [], f"dest {dest} settled frames not received whole")
        bench.check_sender(dest)
    return frames


def trails(bench, dest):
    """Cycles from each settled close to the last beat of its frame."""
    ends = bench.settled_ends(dest)
    return {slot: ends[slot] - expect["close_cycle"]
            for slot, expect in sorted(bench.settled_expected.items())
            if ends.get(slot) is not None}


def check_totals(env, bench):
    bench.check_counters(["rxt_accept", "cr_data", "al_records", "al_late", "al_past",
                          "al_future", "al_duplicate", "al_rt_close", "al_st_close", "sb_held",
                          "sb_extrap", "sb_interp", "sb_nodata", "cr_tx_no_key"])
    for name in ("tt_abandon", "tt_buf_full"):
        env.expect_eq(bench.counter_at(name), 0, f"counter CNT_{name.upper()}")
    bench.check_traffic_counters()
    bench.check_tx_counts()
    env.notes.append(f"CNT_OB_RT_DROP {bench.counter_at('ob_rt_drop')}, CNT_OB_SEGMENTS "
                     f"{bench.counter('ob_segments')} (model "
                     f"{bench.model.counters[bm.COUNTER_INDEX['ob_segments']]})")


# =============================================================================
# Forward step with the settled walk in hand
# =============================================================================

STEP_STATIONS = 4
STEP_TRAFFIC_SLOTS = 6
STEP_AFTER_SLOTS = 5
STEP_WATCHDOG_PERIODS = 20

# Round 1 steps 300 cycles after the settled close of slot k. Round 2 first
# steps from 0.5 us before that close over one period and 1 us, so the
# settled closes of k and k + 1 are due at once, and 250 cycles later steps
# again. The long steps land 5 us past a period boundary of the real-time
# restart, at slot k + 70 or k + 65 (about 100 and 94 periods).
STEP_WALK_CYCLES = 300
STEP_SHORT_FROM_NS = 500
STEP_SHORT_NS = PERIOD_NS + 1_000
STEP_GAP_CYCLES = 250
STEP_BOUNDARY_NS = 5_000
STEP_RESTART = {False: 70, True: 65}


def step_round(env, bench, queued):
    """One round of lead_queue_step. Returns the disturbed window as
    (landing of the first step, first cycle from which leads are
    promised), and after a hang the cycle past which the closes of the
    model are left out, else None. The aligner is stopped at a hang."""
    mapping = bench.mapping()
    period = mapping.period
    dests = [0, 1]
    name = "queued" if queued else "in hand"
    first = traffic_start(bench)
    k = first + 2
    for slot in range(first, first + STEP_TRAFFIC_SLOTS):
        bench.send_spread(slot)

    # Settled walk of k in hand, and with queued the close of k + 1 behind it
    close_ns = mapping.slot_time(k) + bench.horizon_ns
    if queued:
        bench.advance_ns(close_ns - STEP_SHORT_FROM_NS)
        start = step_phc(env, bench, STEP_SHORT_NS)
        bench.advance_to(start + STEP_GAP_CYCLES)
    else:
        bench.advance_to(bench.phc.cycle_of(close_ns) + STEP_WALK_CYCLES)
        start = None
    taken = [slot for slot in (k, k + 1) if slot in bench.settled_expected]
    env.expect_eq(taken, [k, k + 1] if queued else [k],
                  f"model: settled closes taken before the long step ({name})")

    # Long step
    restart = k + STEP_RESTART[queued]
    target = mapping.slot_time(restart - 1) + STEP_BOUNDARY_NS + bench.deadline_ns + \
        bm.RING_SLOTS * period
    landed = step_phc(env, bench, int(target - bench.now_ns() - STEP_WRITE_NS))
    start = landed if start is None else start
    rt_restart, st_restart = restart_trackers(bench, landed)
    env.expect_eq(rt_restart, restart, f"model: real-time restart slot ({name})")
    env.log(f"{name}: settled walk of slot {k}, steps landed at cycles {start} and {landed}, "
            f"real-time restart at slot {rt_restart}, settled at slot {st_restart}, "
            f"position of slot {k} closed in real time at slot "
            f"{rt_restart + (k - rt_restart) % bm.RING_SLOTS}")

    # Both kinds must close again and every settled frame must leave
    bench.advance_to(landed + 100)
    done = await_settled(bench, dests, STEP_WATCHDOG_PERIODS)
    counts = close_counts(bench)
    if not done:
        pending = bench.backlog(dests)
        walked = all(bench.counter(counter) == bench.model.counters[bm.COUNTER_INDEX[counter]]
                     for counter in ("al_rt_close", "al_st_close"))
        env.check(walked, f"{name}: closes walked within {STEP_WATCHDOG_PERIODS} periods of "
                          f"the step: {counts}")
        env.check(False, f"{name}: settled frames of slots {pending[:8]} (of {len(pending)}) "
                         f"not on the wire {STEP_WATCHDOG_PERIODS} periods after the step")
        if not walked:
            bench.quiet_point()
            bench.control(align=False)
            return (start, 1 << 62), landed
    else:
        env.log(f"{name}: every settled frame left by cycle {bench.bridge.cycle}, "
                f"{bench.bridge.cycle - landed} cycles after the step, {counts}")
    promised = bench.bridge.cycle + cycles(period)

    after = traffic_start(bench)
    for slot in range(after, after + STEP_AFTER_SLOTS):
        bench.send_spread(slot)
    bench.advance_to(bench.pace_bound(after + STEP_AFTER_SLOTS - 1))
    return (start, promised), None


def leave_out_after(env, bench, cut):
    """Closes that the model took after cut, the landing of the step that
    hung the block, are left out of the comparison. The block took none of
    them before the stop, which withdrew the close it was offered."""
    late_rt = [slot for slot, expect in bench.expected.items() if expect["deadline_cycle"] > cut]
    late_st = [slot for slot, expect in bench.settled_expected.items()
               if expect["close_cycle"] > cut]
    for slot in late_rt:
        del bench.expected[slot]
    for slot in late_st:
        del bench.settled_expected[slot]
    env.notes.append(f"after the hang, {len(late_rt)} real-time and {len(late_st)} settled "
                     f"closes of the model from cycle {cut} on are not compared, nor are "
                     f"the counters")


def test_lead_queue_step(env):
    """Four stations, both destinations with both streams at MTU 240,
    10 us slots, the settled close 1.5 us before a real-time deadline.
    Round 1 steps the PHC forward by about 100 periods while the settled
    walk of slot k is in hand. Round 2 first makes the settled closes of k
    and k + 1 due at once, so k + 1 waits in the queue behind the walk of
    k, then steps by about 94 periods, so that 31 of the 32 settled closes
    of the backlog fit the queue and the real-time close on the position
    of k is the last of its backlog. In each round both kinds must close
    again by the rules of the aligner chapter's Closes after a clock step,
    every settled frame must reach both centers within 20 periods, and
    records sent after that must make their frames. Every frame and
    counter is compared with the model, real-time copies may be dropped
    only where counted, and both leads must start within 480 cycles for
    every slot outside the time from the first step until a period after
    the last settled frame of the backlog left."""
    bench = queue_bench(env, STEP_STATIONS)
    disturbed = []
    cut = None
    for queued in (False, True):
        window, cut = step_round(env, bench, queued)
        disturbed.append(window)
        if cut is not None:
            break
    if cut is not None:
        leave_out_after(env, bench, cut)
    finish(env, bench, [0, 1])
    env.notes.append(f"closes at the end: {close_counts(bench)}")
    check_real_time(env, bench, [0, 1], disturbed)
    check_settled(env, bench, [0, 1])
    if cut is None:
        check_totals(env, bench)


# =============================================================================
# Settled walks a few periods behind with little room to ring reuse
# =============================================================================

# 32 periods less the horizon and the future window leave 11 us, 1.1
# periods, before the position of a settled close is due for the slot 32
# above it
LAG_STATIONS = 6
LAG_DEADLINE_NS = 5_000
LAG_HORIZON_NS = 305_000
LAG_FUTURE_NS = 4_000
LAG_SLOTS = 56
LAG_STALL_SLOT = 4
LAG_STALL_BEFORE_NS = 200
LAG_STALL_NS = 5 * PERIOD_NS

# A record is sent only once the settled frame of the slot 32 below it has
# left for both centers this long ago, so its position has been retagged
REUSE_GUARD_CYCLES = 480


def position_held(bench, slot, dests):
    """The settled frame of the slot 32 below has not left for every
    destination at least REUSE_GUARD_CYCLES ago."""
    older = slot - bm.RING_SLOTS
    if older not in bench.settled_expected:
        return False
    limit = bench.bridge.cycle - REUSE_GUARD_CYCLES
    for dest in dests:
        end = bench.settled_ends(dest).get(older)
        if end is None or end > limit:
            return True
    return False


def test_settled_lag_reuse(env):
    """Six stations, both destinations with both streams at MTU 240, 10 us
    slots, deadline 5 us, horizon 305 us and future window 4 us (span 31,
    1.1 periods to ring reuse). The MAC holds tx_tready_i low for five
    periods from just before a settled close, so the settled walks fall
    several periods behind their closes and the real-time closes of the
    slots 32 above the queued settled closes come while they wait. A
    station sends its record only when the settled frame of the slot 32
    below has left, so no record meets a position still held. Every
    settled close the model takes must give its whole frame at both
    centers, so no real-time close may overtake a queued settled close of
    its ring position. Frames and counters are compared with the model,
    real-time copies may be dropped only where counted, and both leads
    must start within 480 cycles outside the time from a period before
    the stall until a period after the settled frames are back within a
    period of their closes."""
    bench = queue_bench(env, LAG_STATIONS, deadline_ns=LAG_DEADLINE_NS,
                        horizon_ns=LAG_HORIZON_NS, future_ns=LAG_FUTURE_NS)
    dests = [0, 1]
    mapping = bench.mapping()
    period = cycles(PERIOD_NS)
    env.expect_eq(bench.model.span(), 31, "model: span")
    first = traffic_start(bench)
    stall_ns = mapping.slot_time(first + LAG_STALL_SLOT) + bench.horizon_ns - LAG_STALL_BEFORE_NS
    stall = None
    skipped = []
    for slot in range(first, first + LAG_SLOTS):
        send_ns = mapping.slot_time(slot) + SEND_FIRST_NS
        if stall is None and stall_ns <= send_ns:
            bench.advance_ns(stall_ns)
            env.bridge.tready("stall", int(LAG_STALL_NS * MAC_CYCLES_PER_NS))
            stall = bench.bridge.cycle
        bench.advance_ns(send_ns - 100)
        if position_held(bench, slot, dests):
            skipped.append(slot)
            continue
        bench.send_spread(slot)
    env.check(stall is not None, "stall started")
    finish(env, bench, dests)

    # Lag of every settled frame, and when the last one more than a period
    # behind its close left
    lags = {dest: trails(bench, dest) for dest in dests}
    worst = max((lag for values in lags.values() for lag in values.values()), default=0)
    recovered = max((bench.settled_ends(dest)[slot] for dest in dests
                     for slot, lag in lags[dest].items() if lag > period), default=stall)
    env.notes.append(f"stall from cycle {stall} for {LAG_STALL_NS} ns, settled frames up to "
                     f"{worst / period:.2f} periods after their close, all within a period of "
                     f"it from cycle {recovered}")
    env.notes.append(f"records not sent while the slot 32 below was held: slots {skipped}")
    for dest in dests:
        text = " ".join(f"{slot}:{lag / period:.2f}" for slot, lag in lags[dest].items()
                        if lag > period)
        env.log(f"dest {dest} settled frames more than a period after their close "
                f"(slot:periods): {text}")
    env.check(skipped, "records held back for a position still in use")

    check_real_time(env, bench, dests, [(stall - period, recovered + period)])
    check_settled(env, bench, dests)
    check_totals(env, bench)


# =============================================================================
# Stop with settled closes queued
# =============================================================================

STOP_STATIONS = 6
STOP_TRAFFIC_SLOTS = 9
STOP_AFTER_SLOTS = 4

# The MAC stalls from 3 us into slot first + 5, after its records and
# before the settled close of first + 1, until 7.5 us into first + 8, so
# the walk of first + 1 is in hand and first + 2 to first + 4 are queued.
# The stop follows 0.3 us later, clear of every close.
STOP_STALL_SLOT = 5
STOP_STALL_FROM_NS = 3_000
STOP_STALL_TO_SLOT = 8
STOP_STALL_TO_NS = 7_500
STOP_AFTER_STALL_NS = 300

# ALIGN_SWEEP time that the register interface states. With TX_EN clear
# the queued closes take up to 0.6 ms before the sweep of 36 us.
SWEEP_LIMIT_NS = 36_000
SWEEP_LIMIT_TX_OFF_NS = 600_000 + SWEEP_LIMIT_NS
SWEEP_POLL_CYCLES = 16
SWEEP_WAIT_NS = 200_000


def poll_sweep(env, bench, since, limit_ns):
    """Read STATUS until ALIGN_SWEEP reads 0, at most limit_ns from since.
    Returns the cycles from since to that read, or None, and whether the
    first read showed the sweep."""
    first = None
    while True:
        status, _ = env.read(Reg.STATUS)
        running = bool(status & bm.STATUS_ALIGN_SWEEP)
        first = running if first is None else first
        if not running:
            return env.bridge.cycle_of_last_access - since, first
        if env.bridge.cycle - since > cycles(limit_ns):
            return None, first
        bench.advance_to(env.bridge.cycle + SWEEP_POLL_CYCLES)


def stop_round(env, bench, keep_tx):
    """One round of align_stop_queued. Returns the disturbed window, False
    once the aligner could not be enabled again, and the cycle of the
    stop."""
    mapping = bench.mapping()
    name = "ALIGN_EN cleared alone" if keep_tx else "CTRL written 0"
    first = traffic_start(bench)
    stall_from = mapping.slot_time(first + STOP_STALL_SLOT) + STOP_STALL_FROM_NS
    stall_to = mapping.slot_time(first + STOP_STALL_TO_SLOT) + STOP_STALL_TO_NS
    stall = None
    for slot in range(first, first + STOP_TRAFFIC_SLOTS):
        bench.send_spread(slot)
        if slot == first + STOP_STALL_SLOT:
            bench.advance_ns(stall_from)
            env.bridge.tready("stall", int((stall_to - stall_from) * MAC_CYCLES_PER_NS))
            stall = bench.bridge.cycle
    bench.advance_ns(stall_to + STOP_AFTER_STALL_NS)
    queued = [slot for slot, expect in sorted(bench.settled_expected.items())
              if expect["close_cycle"] >= stall]
    env.expect_eq(queued, list(range(first + 1, first + 5)),
                  f"model: settled closes taken during the stall ({name})")
    close = bench.model.next_close()
    env.check(close[2] - bench.now_ns() > 2_000, f"{name}: stop clear of the next close")
    bench.control(align=False, tx=keep_tx)
    stop = env.bridge.cycle_of_last_access
    bench.model.sweep(True)
    limit_ns = SWEEP_LIMIT_NS if keep_tx else SWEEP_LIMIT_TX_OFF_NS
    wait_ns = max(SWEEP_WAIT_NS, limit_ns)
    elapsed, shown = poll_sweep(env, bench, stop, wait_ns)
    env.check(shown, f"{name}: STATUS.ALIGN_SWEEP set after the stop")
    limit = cycles(limit_ns)
    if elapsed is None:
        env.check(False, f"{name}: STATUS.ALIGN_SWEEP still set {wait_ns} ns after the "
                         f"stop (limit {limit} cycles)")
        if not keep_tx:
            bench.control(align=False, tx=True)
            again = env.bridge.cycle_of_last_access
            elapsed, _ = poll_sweep(env, bench, again, SWEEP_WAIT_NS)
            if env.check(elapsed is not None, f"{name}: STATUS.ALIGN_SWEEP clear once TX_EN "
                                              f"is set again"):
                env.notes.append(f"{name}: ALIGN_SWEEP still set {wait_ns} ns after the "
                                 f"stop, clear {elapsed} cycles after TX_EN was set again")
                bench.model.sweep(False)
    else:
        env.check(elapsed <= limit, f"{name}: STATUS.ALIGN_SWEEP clear {elapsed} cycles after "
                                    f"the stop (limit {limit})")
        env.notes.append(f"{name}: ALIGN_SWEEP set for {elapsed} cycles with settled closes "
                         f"of slots {queued} taken during the stall")
        bench.model.sweep(False)

    err = bench.control(expect_err=0)
    if not env.expect_eq(err, 0, f"{name}: ALIGN_EN set again"):
        return (stall, 1 << 62), False, stop
    enabled = env.bridge.cycle_of_last_access
    after = traffic_start(bench)
    for slot in range(after, after + STOP_AFTER_SLOTS):
        bench.send_spread(slot)
    bench.advance_to(bench.pace_bound(after + STOP_AFTER_SLOTS - 1))
    return (stall, enabled), True, stop


def settled_drops(env, bench, dests, stop):
    """Settled copies of the closes taken before a stop that cleared TX_EN.
    The copies on the wire must be a prefix of the sealing order (close by
    close, segment by segment, destination 0 first), and the rest were
    dropped. The dropped copies leave the model's frames, so the frames are
    compared as far as they were sent. Returns the number dropped."""
    frames = {dest: bench.received_frames(dest) for dest in dests}
    order = []
    for slot, expect in sorted(bench.settled_expected.items()):
        if expect["close_cycle"] >= stop:
            continue
        packets = expect["packets"]
        segments = sorted({packet[1].seg_index for dest in dests
                           for packet in packets.get(dest, [])})
        for seg_index in segments:
            for dest in dests:
                if any(packet[1].seg_index == seg_index for packet in packets.get(dest, [])):
                    order.append((slot, seg_index, dest))
    present = [seg_index in frames[dest].get(slot, {}) for slot, seg_index, dest in order]
    cut = present.index(False) if False in present else len(present)
    env.expect_eq([copy for copy, shown in zip(order[cut:], present[cut:]) if shown], [],
                  "settled copies on the wire after the first copy dropped at the stop")
    dropped = [copy for copy, shown in zip(order, present) if not shown]
    for slot, seg_index, dest in dropped:
        packets = bench.settled_expected[slot]["packets"]
        packets[dest] = [packet for packet in packets[dest] if packet[1].seg_index != seg_index]
    slots = sorted({slot for slot, _, _ in dropped})
    env.notes.append(f"CTRL written 0: {len(dropped)} settled copies of slots {slots} dropped "
                     f"at the stop, {cut} of the {len(order)} copies closed before it on the "
                     f"wire")
    return len(dropped)


def test_align_stop_queued(env):
    """Six stations, both destinations with both streams at MTU 240, 10 us
    slots, the settled close 1.5 us before a real-time deadline. The MAC
    stalls for three periods, so one settled walk is in hand and three
    settled closes wait behind it, and 0.3 us after the stall ALIGN_EN is
    cleared, first alone (CTRL = TX_EN) and in a second round together
    with TX_EN (CTRL = 0). STATUS.ALIGN_SWEEP must be set after the write
    and clear within the 36 us that the register interface gives, or with
    TX_EN clear within 0.6 ms and 36 us, after which ALIGN_EN must be
    accepted again and the next slots must close normally. Where the sweep
    does not clear with TX_EN off, TX_EN is set again and the time until it
    clears is reported. With TX_EN kept every settled close taken before
    the stop must give its frame. With CTRL = 0 the settled copies on the
    wire must be a prefix of their sealing order, and each copy missing
    counts once in CNT_OB_RT_DROP. Frames and counters are compared with
    the model, real-time copies may be dropped only where counted, and
    both leads must start within 480 cycles outside the time from the stall
    until the enable."""
    bench = queue_bench(env, STOP_STATIONS)
    disturbed = []
    tx_stop = None
    for keep_tx in (True, False):
        window, enabled, stop = stop_round(env, bench, keep_tx)
        disturbed.append(window)
        if not keep_tx:
            tx_stop = stop
        if not enabled:
            break
    droppable = [] if tx_stop is None else \
        [slot for slot, expect in bench.settled_expected.items() if expect["close_cycle"] < tx_stop]
    finish(env, bench, [0, 1], droppable)

    # Settled copies dropped at the stop count in CNT_OB_RT_DROP ahead of
    # the real-time copies
    dropped = 0 if tx_stop is None else settled_drops(env, bench, [0, 1], tx_stop)
    compare_with_drops(env, bench, leads=False, counted_before=dropped)
    check_real_time(env, bench, [0, 1], disturbed, compared=True)
    check_settled(env, bench, [0, 1])
    check_totals(env, bench)


# =============================================================================
# Settled trail over 40 slots
# =============================================================================

TRAIL_SLOTS = 40
TRAIL_WINDOW = 10


def test_lead_load_one_dest_20_long(env):
    """lead_load_one_dest_20 over 40 slots of traffic. The trail of each
    slot, from its settled close to the last beat of its settled frame, is
    reported, and the largest trail of the last ten slots may exceed the
    largest of the first ten by at most one period. The specification
    gives no bound of the trail, so this limit is the test's own."""
    bench = load_run(env, 20, slot_count=TRAIL_SLOTS)
    period = cycles(bench.mapping().period)
    slots = sorted(bench.arrivals)
    trail = trails(bench, 0)
    env.expect_eq([slot for slot in slots if slot not in trail], [],
                  "traffic slots without a settled frame on the wire")
    env.notes.append("settled trail (periods): " +
                     " ".join(f"{trail[slot] / period:.2f}" for slot in slots if slot in trail))
    early = [trail[slot] for slot in slots[:TRAIL_WINDOW] if slot in trail]
    late = [trail[slot] for slot in slots[-TRAIL_WINDOW:] if slot in trail]
    if env.check(early and late, "trail measured in the first and the last ten slots"):
        env.check(max(late) <= max(early) + period,
                  f"settled trail of the last ten slots up to {max(late) / period:.2f} periods, "
                  f"of the first ten up to {max(early) / period:.2f} (limit the first ten's "
                  f"plus one period)")


# =============================================================================
# Settled segment cap of a 10 us period
# =============================================================================

CAP_STATIONS = 30
CAP_MTU = 9_000
CAP_RECORDS = 25


def test_settled_cap_10us(env):
    """The primary alone at MTU 9,000 with 30 stations in 10 us slots. A
    real-time segment holds up to 69 records, while the settled segments
    are capped at 25 records by the slot period, so each settled frame is a
    segment of 25 records and one of 5. Every lead within 480 cycles, no
    copy dropped, and every frame and counter as the model predicts."""
    bench = load_run(env, CAP_STATIONS, mtu=CAP_MTU)
    env.expect_eq(bench.model.settled_records_per_segment(), CAP_RECORDS,
                  "model: settled segment size at 10 us")
    sizes = sorted({len(records) for expect in bench.settled_expected.values()
                    for packets in expect["packets"].values() for _, _, records, _ in packets})
    env.expect_eq(sizes, [CAP_STATIONS - CAP_RECORDS, CAP_RECORDS], "model: settled segment sizes")
