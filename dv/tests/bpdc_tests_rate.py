# =============================================================================
# bpdc_tests_rate.py : sustained line-rate tests
# =============================================================================

import os

import bpdc_model as bm
from bpdc_tests_settled import SettledBench

# One burst of one-record packets per slot, back to back at 10 Gb/s. The
# real-time deadline falls one period plus 50 us after the slot time and the
# settled horizon two periods plus 20 us after it, so both closes and their
# sealing fall inside the next bursts.
RATE = 10
BASE_NS = 2_000_000
DEADLINE_NS = 250_000
HORIZON_NS = 420_000
FUTURE_NS = 20_000
OFFNOM_NS = 10_000

# Ticks of 100 ns (TICK_DIV of 48). The arrival watchdog must outlast a
# period, and the retransmit timeout an ack that waits behind a whole burst
# at the port, or the stations and the block resend what is only queued.
TICK_NS = 100
ARRIVAL_ALLOW_TICKS = 2 * BASE_NS // RATE // TICK_NS
RETX_TIMEOUT_TICKS = 3 * BASE_NS // RATE // TICK_NS

# Frame, FCS, preamble and gap of one record packet at 0.8 ns per byte
WIRE_OVERHEAD = 24
NS_PER_BYTE = 0.8


def line_rate_settled(env, slots):
    """Bursts of one-record packets from every stream at line rate, with
    the primary's real-time and settled streams on."""
    streams = env.model.num_streams
    bench = SettledBench(env, streams=streams, rate=RATE, base_ns=BASE_NS,
                         deadline_ns=DEADLINE_NS, horizon_ns=HORIZON_NS, future_ns=FUTURE_NS,
                         offnom_ns=OFFNOM_NS, dests=(True, False), rt=(True, False),
                         settled=(True, False),
                         timers={"ARRIVAL_ALLOW": ARRIVAL_ALLOW_TICKS,
                                 "RETX_TIMEOUT": RETX_TIMEOUT_TICKS})
    bench.bring_up()
    mapping = bench.mapping()
    period_ns = mapping.period
    first = bench.first_slot() + 1

    # Bursts
    sent = 0
    burst_bytes = 0
    for slot in range(first, first + slots):
        bench.advance_ns(mapping.slot_time(slot) + 500)
        for station in bench.stations:
            packet = station.packet([bench.slot_record(station, slot)])
            burst_bytes += len(station.frame(packet)) + WIRE_OVERHEAD
            station.transmit(packet)
            sent += 1

    # Drain: the last settled frame leaves about 60 us after its close, and
    # its acks need the settled margin of the comparison beyond that
    frame_ns = streams * bm.RECORD_BYTES * NS_PER_BYTE
    bench.settle(first + slots - 1, extra_ns=110_000 + int(frame_ns))
    bench.quiet_point()
    bench.control(align=False)
    bench.advance_to(env.bridge.cycle + 20_000)

    # Frames against the model
    bench.compare()
    bench.compare_settled(dests=(0,))
    counts = bench.check_sender(0)
    resent = sum(count - 1 for count in counts.values())
    env.expect_eq(resent, 0, "settled resends with every ack delivered")
    settled = bench.check_settled_wire()

    # No drop anywhere on the way
    bench.check_counters(["rx_fifo_drop", "cr_hold_full", "rxt_accept", "rxt_no_records",
                          "cr_data", "cr_auth_fail", "al_rt_close", "al_st_close"])
    env.expect_eq(bench.counter("rxt_accept"), sent, "counter CNT_RXT_ACCEPT against packets sent")
    env.expect_eq(bench.counter("cr_control"), len(bench.centers[0].settled.delivered),
                  "counter CNT_CR_CONTROL against the primary's acks")
    for name in ("ob_rt_drop", "tt_abandon", "tt_buf_full", "tt_ctl_drop", "tt_giveup",
                 "tt_ctl_replay"):
        env.expect_eq(bench.counter_at(name), 0, f"counter {name}")
    bench.check_traffic_counters()
    bench.check_tx_counts()

    # Port load of the run
    burst_ns = burst_bytes * NS_PER_BYTE / slots
    egress = [frame for cycle, frame, abort in env.bridge.tx[bench.capture_start:] if not abort]
    egress_ns = sum(len(frame) + WIRE_OVERHEAD for frame in egress) * NS_PER_BYTE
    closes = len(bench.expected) or 1
    env.notes.append(f"{sent} one-record packets from {streams} streams over {slots} slots of "
                     f"{float(period_ns) / 1000:.0f} us, each burst {burst_ns / 1000:.1f} us at "
                     f"10 Gb/s")
    env.notes.append(f"{len(egress)} frames out ({settled} settled), egress "
                     f"{egress_ns / closes / 1000:.1f} us of port time per slot closed, "
                     f"no drop, no resend")


def test_line_rate_settled(env):
    """Two slots at line rate with the primary's real-time and settled
    streams (the CI length)."""
    line_rate_settled(env, int(os.environ.get("BPDC_RATE_SLOTS", "2")))


def test_line_rate_long(env):
    """The same over ten slots."""
    line_rate_settled(env, int(os.environ.get("BPDC_RATE_SLOTS", "10")))
