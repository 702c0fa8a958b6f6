# =============================================================================
# bpdc_tests_restart.py : aligner restart with the ring full
# =============================================================================

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests import CTRL_ALIGN, CTRL_TX, Bench

# Slot shapes of the rounds: (rate, deadline, horizon, future). Each spans
# 31 or 30 ring slots, so records of one lap fill nearly every position.
SHAPES = ((50, 10_000, 40_000, 580_000), (40, 12_000, 50_000, 700_000),
          (50, 10_000, 40_000, 580_000))
RECORDS_PER_PACKET = 8
FUTURE_MARGIN_NS = 20_000
SWEEP_POLLS = 4_000
RX_DRAIN_STEPS = 400
COUNTERS = ["al_records", "al_future", "al_past", "al_duplicate", "al_late", "al_drain_drop",
            "rxt_accept", "rxt_no_records", "sb_held", "sb_extrap", "sb_nodata"]


def send_lap(bench, slots):
    """Records of the listed slots from every station, several to a packet,
    the earliest slots of every station first."""
    for k in range(0, len(slots), RECORDS_PER_PACKET):
        for station in bench.stations:
            records = [bench.slot_record(station, slot) for slot in slots[k:k + RECORDS_PER_PACKET]]
            station.transmit(station.packet(records))


def finish_frames(bench):
    """Run until the real-time frame of the last slot closed has left."""
    bench.end_slot(bench.model.rt_next - 1)


def drain_rx(env, bench):
    """Run until every queued frame has left the MAC model and the block
    has had time to place its records."""
    for _ in range(RX_DRAIN_STEPS):
        if len(env.bridge.rx_ends) >= env.bridge.rx_frames:
            break
        bench.advance_to(env.bridge.cycle + 500)
    env.check(len(env.bridge.rx_ends) >= env.bridge.rx_frames, "every queued frame received")
    bench.advance_to(env.bridge.cycle + 2_000)


def reachable(bench, first):
    """Slots from first whose time is inside the future window now."""
    mapping = bench.mapping()
    limit = bench.now_ns() + bench.future_ns - FUTURE_MARGIN_NS
    slots = []
    slot = first
    while mapping.slot_time(slot) <= limit and slot < first + bm.RING_SLOTS:
        slots.append(slot)
        slot += 1
    return slots


def shape(bench, rate, deadline, horizon, future):
    bench.deadline_ns = deadline
    bench.horizon_ns = horizon
    bench.future_ns = future
    bench.slots(rate=rate)


def sweep_status(env):
    return bool(env.read(Reg.STATUS)[0] & bm.STATUS_ALIGN_SWEEP)


def fill_ring(env, bench, round_index):
    """Records for every ring position that the future window reaches,
    then, once the first slots have had their real-time close, the rest
    up to the last position. Returns the slots held at the stop."""
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.advance_ns(mapping.slot_time(first - 1) + bench.deadline_ns + 2_000)
    early = reachable(bench, first)
    send_lap(bench, early)
    bench.end_slot(first + 1)
    late = reachable(bench, early[-1] + 1)
    send_lap(bench, late)
    drain_rx(env, bench)
    held = [slot for slot in early + late
            if mapping.slot_time(slot) + bench.horizon_ns > bench.now_ns()]
    env.log(f"round {round_index}: records of slots {held[0]} to {held[-1]} held at the stop, "
            f"{len(held)} ring positions of {len(bench.stations)} streams")
    env.check(len(held) >= bm.RING_SLOTS - 4,
              f"round {round_index}: {len(held)} ring positions hold records at the stop")
    return first


def stop_with_sweep(env, bench, round_index):
    """Stop the aligner with the ring full. The sweep releases one position
    per cycle, so an enable written a few cycles after the stop lands in
    it, is refused and changes nothing. Returns the cycles from the stop
    to the first STATUS read with the sweep done."""
    bench.control(align=False)
    stopped = env.bridge.cycle_of_last_access
    env.model.sweep(True)
    err = env.write(Reg.CTRL, CTRL_ALIGN | CTRL_TX)
    written = env.bridge.cycle_of_last_access
    if err == 0:
        # Stopped again, so the block and the model go on from the same state
        env.write(Reg.CTRL, CTRL_TX, expect_err=0)
    env.check(sweep_status(env), f"round {round_index}: STATUS.ALIGN_SWEEP set after the enable "
                                 f"write {written - stopped} cycles after the stop")
    env.expect_eq(env.read(Reg.CTRL)[0] & CTRL_ALIGN, 0,
                  f"round {round_index}: ALIGN_EN clear after the refused enable")
    for _ in range(SWEEP_POLLS):
        if not sweep_status(env):
            break
    else:
        env.check(False, f"round {round_index}: sweep still running after {SWEEP_POLLS} reads")
    env.model.sweep(False)
    return env.bridge.cycle_of_last_access - stopped


def test_align_sweep(env):
    """The aligner is stopped with records of one lap held in nearly every
    ring position of every stream. An enable during the release sweep is
    refused. The slot shape is then changed, the aligner enabled after the
    sweep, and the records of the whole first lap sent at once: every one
    is placed, the first slots go out measured (code none), and the
    counters agree with the model. Three rounds, so records that a sweep
    failed to free would run the store short."""
    rate, deadline, horizon, future = SHAPES[0]
    bench = Bench(env, rate=rate, deadline_ns=deadline, horizon_ns=horizon, future_ns=future)
    bench.bring_up()
    sweeps = []
    for round_index in range(len(SHAPES)):
        fill_ring(env, bench, round_index)
        finish_frames(bench)
        bench.compare()
        bench.check_counters(COUNTERS)
        bench.capture_start = sum(1 for _, _, abort in env.bridge.tx if not abort)
        bench.expected = {}
        sweeps.append(stop_with_sweep(env, bench, round_index))
        bench.check_counters(COUNTERS)
        if round_index + 1 < len(SHAPES):
            shape(bench, *SHAPES[round_index + 1])
            env.expect_eq(bench.control(), 0, f"round {round_index}: enable after the sweep")
    env.log(f"sweeps seen for {sweeps} cycles")
    env.notes.append(f"{len(SHAPES)} stops with the ring full, sweeps seen for {sweeps} cycles")
    env.expect_eq(bench.counter("rxt_no_records"), 0, "no packet refused for want of records")
