# =============================================================================
# bpdc_tests_cover_tx.py : top-level tests of transmit-side corner cases
# =============================================================================

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests import Bench, host_frame, queue_host_frame
from bpdc_tests_settled import SettledBench, cycles, recovery_parameters

RESET_CORE = "core"
RANGE_MAX = 255
MAC_CYCLES_PER_NS = 0.15625

# Slot rates of a 1 ms base, MTUs of one, two and three records per
# segment, and slots run at each pair
OVERRUN_BASE_NS = 1_000_000
OVERRUN_RATES = [240, 230, 220, 210]
OVERRUN_MTUS = [240, 368, 496]
OVERRUN_SLOTS = 3

# How long before a deadline each stall of the stalled-deadline test ends
STALL_ENDS_NS = [300, 400, 500, 600, 700, 800, 900, 1_000]

# Core cycles from the end of one core reset to the start of the next
ABORT_GAPS = [2, 4, 6, 8, 10, 12, 14, 16, 20, 30, 45, 60, 90, 120]
ABORT_RESET_CYCLES = 40


def stall_mac(env, ns):
    """Hold tx_tready low for about ns."""
    env.bridge.tready("stall", int(ns * MAC_CYCLES_PER_NS))


def compare_with_drops(env, bench, leads=True, counted_before=0):
    """Real-time copies where the block may drop copies at a deadline: every
    copy on the wire equals the model's, the copies of each slot on the wire
    are a prefix of its sealing order (segment by segment, primary first),
    the missing ones agree with CNT_OB_RT_DROP and, with leads, both lead
    copies of every slot left. Returns the copies compared and dropped."""
    observed = bench.observed()
    dropped = 0
    compared = 0
    order_errors = []
    missing_leads = []
    bench.rate_fields = []
    for slot, expect in sorted(bench.expected.items()):
        sequence = sorted(((packet[1].seg_index, index, packet)
                           for index in range(2) for packet in expect["packets"].get(index, [])),
                          key=lambda item: (item[0], item[1]))
        seen = {}
        for index in range(2):
            for cycle, decoded, header, payload, plain in observed[index]:
                segment = bm.SegmentHeader.unpack(plain[bm.THDR_BYTES:])
                if bench.slot_from_header(segment) == slot:
                    seen[(segment.seg_index, index)] = (cycle, decoded, header, segment, payload)
        present = [(seg, index) in seen for seg, index, _ in sequence]
        if False in present and True in present[present.index(False):]:
            order_errors.append(slot)
        if not all(present[:2]):
            missing_leads.append(slot)
        dropped += present.count(False)
        if False in present:
            pattern = " ".join(f"{seg}/{index}{'+' if shown else '-'}"
                               for (seg, index, _), shown in zip(sequence, present))
            env.log(f"slot {slot}: {present.count(False)} of {len(present)} copies missing "
                    f"(segment/destination, + on the wire): {pattern}")
        for seg, index, packet in sequence:
            if (seg, index) in seen:
                bench.compare_segment(index, slot, seen[(seg, index)], packet, exact_seq=False)
                compared += 1
    env.expect_eq(order_errors, [], "slots whose copies on the wire are no prefix of their "
                                    "sealing order")
    if leads:
        env.expect_eq(missing_leads, [], "slots without both lead copies on the wire")
    elif missing_leads:
        env.log(f"slots without both lead copies on the wire: {missing_leads}")
    # CNT_OB_RT_DROP counts a copy dropped by the transmit path once and a
    # segment that the builder discards from a late frame once, and such a
    # segment misses a copy at both destinations
    counted = bench.counter("ob_rt_drop") - counted_before
    env.check(counted <= dropped <= 2 * counted,
              f"CNT_OB_RT_DROP {counted} against {dropped} copies missing from the wire, "
              f"one or two copies per count")
    env.log(f"CNT_OB_SEGMENTS {bench.counter('ob_segments')}, the model's "
            f"{bench.model.counters[bm.COUNTER_INDEX['ob_segments']]}")
    return compared, dropped, missing_leads


# =============================================================================
# Stalled MAC under a silent backup
# =============================================================================

def silent_backup_run(env, mtu, slots, stalls, timeout_ticks, rt=(True, True)):
    """Both destinations on both streams at MTU mtu. The backup's center
    neither acks nor NAKs, so its buffer fills and the retransmit timer
    resends its oldest entry while the abandon rule frees room for each new
    commit. stalls maps a slot's place in the run to the offset from the
    next settled close and the length of a MAC stall, in ns."""
    bench = SettledBench(env, **recovery_parameters(), rt=rt,
                         timers={"RETX_TIMEOUT": timeout_ticks, "GIVEUP": 255})
    bench.bring_up()
    env.write(Reg.MTU, mtu)
    backup = bench.centers[1].settled
    backup.acking = False
    backup.naking = False
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    for index, slot in enumerate(range(first, first + slots)):
        bench.send_slot(slot)
        if index not in stalls:
            continue
        # The settled close of slot - 4 falls on the next slot time
        offset, length = stalls[index]
        bench.advance_ns(mapping.slot_time(slot - 4) + bench.horizon_ns + offset)
        stall_mac(env, length)
    bench.settle(first + slots - 1)
    return bench, first


def finish_silent_backup(env, bench, first, slots, stalled=False):
    """The backup's center answers again and acks what it holds with a
    burst of acks as a close is sealed, which must all be taken. Both streams of the primary,
    the real-time stream of the backup and the sender rules are checked."""
    backup = bench.centers[1].settled
    skipped = bench.counter_at("tt_buf_full")
    abandoned = bench.counter_at("tt_abandon")

    # Acks of everything received, eight back to back, reaching the port
    # as the next closes are sealed
    bench.quiet_point()
    acks_before = bench.counter("cr_control")
    close = bench.model.next_close()
    if close is not None:
        bench.advance_ns(close[2] - 300)
    burst = 8
    ranges = backup_ranges(backup)
    env.log(f"backup acks of high {backup.receiver.high} and ranges {ranges} at cycle "
            f"{env.bridge.cycle}")
    sent = sorted(seq for _, seq in backup.first)
    gaps = sorted(set(range(sent[0], sent[-1] + 1)) - set(sent)) if sent else []
    env.log(f"backup sequences never sent: {gaps}")
    for _ in range(burst):
        backup.send_control(bm.PTYPE_ACK, False, ranges)
    bench.advance_to(env.bridge.cycle + cycles(5_000))
    backup.acking = True
    backup.naking = True
    bench.settle(first + slots + 2)
    bench.quiet_point()
    bench.control(align=False)
    bench.advance_to(env.bridge.cycle + cycles(40_000))

    bench.compare_settled(dests=(0,))
    counts = bench.check_sender(0)
    if not stalled:
        env.expect_eq(sum(count - 1 for count in counts.values()), 0,
                      "primary settled resends with every ack delivered")
        env.expect_eq(bench.counter_at("ob_rt_drop"), 0, "counter ob_rt_drop")
    bench.check_sender(1, skipped=skipped)
    env.check(bench.counter("cr_control") - acks_before >= burst,
              f"the {burst} acks of the backup's burst all accepted")
    for name in ("tt_ctl_drop", "tt_ctl_replay", "tt_giveup"):
        env.expect_eq(bench.counter_at(name), 0, f"counter {name}")
    bench.check_tx_counts()
    bench.check_settled_wire()
    resends = len(backup.sends) - len({key for _, key, _ in backup.sends})
    env.notes.append(f"backup: {len(backup.first)} entries sent, {resends} resends, "
                     f"{abandoned} abandoned, {skipped} skipped for ring room")
    return skipped, abandoned


def backup_ranges(backup):
    """The four widest runs of sequences that the backup center received,
    as ranges below its highest sequence. Offset and length are one byte
    each, so a run is cut at 255 sequences."""
    high = backup.receiver.high
    held = sorted({(high - seq) & 0xFFFFFFFF for (_, seq) in backup.first
                   if ((high - seq) & 0xFFFFFFFF) <= RANGE_MAX})
    runs = []
    for offset in held:
        if runs and runs[-1][0] + runs[-1][1] == offset and runs[-1][1] < RANGE_MAX:
            runs[-1][1] += 1
        else:
            runs.append([offset, 1])
    runs = sorted(runs, key=lambda run: -run[1])[:4]
    runs = [tuple(run) for run in sorted(runs)]
    return runs + [(0, 0)] * (4 - len(runs))


def test_cover_tx_table(env):
    """Silent backup at MTU 240, so the descriptor table bounds its entries,
    with the MAC stalled for 3 us around the settled closes once the table
    is full. Resends of the oldest entry are held by the stall while each
    commit abandons it and gives its table slot to a new entry."""
    slots = 20
    offsets = [-1_500, -500, 500, 1_500, 2_500, 4_000]
    stalls = {10 + k: (offset, 3_000) for k, offset in enumerate(offsets * 2) if 10 + k < slots}
    bench, first = silent_backup_run(env, 240, slots, stalls, timeout_ticks=60)
    bench.compare()
    skipped, abandoned = finish_silent_backup(env, bench, first, slots)
    env.check(abandoned > 0, f"backup entries abandoned for descriptors ({abandoned})")
    env.notes.append(f"{len(stalls)} MAC stalls of 3 us")


def test_cover_tx_ring(env):
    """Silent backup at MTU 600, so ring room bounds its entries, and only
    the settled streams enabled, so that settled sealing never waits for the
    port. Once the ring is full, the MAC stalls for 110 us, more than five
    slot periods, starting after the slot's frames have left and before the
    retransmit timer resends the backup's oldest entry. The abandon rule
    then frees the held entry's ring words, so no grant is skipped while the
    read is held. The appends of five closes stay within the ring's reserve
    and do not reach the words still to be read, so no read is expected to be
    cut here (the transport unit test cuts one); an abort beat may only come
    from a counted cut."""
    slots = 56
    stalls = {20 + 9 * k: (offset, 110_000) for k, offset in enumerate((8_000, 9_500, 11_000,
                                                                      12_500))}
    bench, first = silent_backup_run(env, 600, slots, stalls, timeout_ticks=100,
                                     rt=(False, False))
    bench.compare()
    skipped, abandoned = finish_silent_backup(env, bench, first, slots, stalled=True)
    env.check(abandoned > 0, f"backup entries abandoned for ring room ({abandoned})")
    cuts = bench.counter_at("tt_read_cut")
    aborted = sum(1 for _, _, abort in env.bridge.tx if abort)
    env.log(f"{cuts} reads cut, {aborted} frames ended with an abort beat")
    env.check(aborted <= cuts, f"abort beats ({aborted}) only for cut reads ({cuts})")
    env.expect_eq(skipped, 0, "grants skipped while a read is held")
    env.notes.append(f"{len(stalls)} MAC stalls of 110 us, {cuts} reads cut")


# =============================================================================
# Both rings offering, read queue full
# =============================================================================

def test_cover_tx_both_rings(env):
    """Settled frames to both destinations at MTU 600 with the MAC stalled
    as the settled frames are sealed, so both buffers offer while the
    scheduler waits and a settled frame's read is held by the port. At the
    end both centers NAK their newest sequences during a stall, so both
    buffers offer resends when it ends, and each NAKed entry is sent again."""
    bench = SettledBench(env, **recovery_parameters())
    bench.bring_up()
    env.write(Reg.MTU, 600)
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    offsets = [1_000, 2_000, 3_000, 4_000, 5_000, 6_000]
    for index, slot in enumerate(range(first, first + 12)):
        bench.send_slot(slot)
        if index >= 5:
            closing = slot - 5
            bench.advance_ns(mapping.slot_time(closing) + bench.horizon_ns +
                             offsets[index % len(offsets)])
            stall_mac(env, 2_000)
    bench.settle(first + 11)

    # Resends to both destinations waiting together: both centers stop
    # acking, then NAK their three newest sequences, once in a stall after
    # the settled frames have left and once as the next close's real-time
    # copies take the port, then ack again
    nacked = {0: [], 1: []}
    for stall in (True, False):
        for center in bench.centers:
            center.settled.acking = False
        last = mapping.slot_of(int(bench.now_ns())) + 2
        bench.send_slot(last)
        close = mapping.slot_time(last - 4) + bench.horizon_ns
        if stall:
            bench.advance_ns(close + 12_000)
            stall_mac(env, 3_000)
        else:
            bench.advance_ns(close + 12_000)
            bench.send_slot(last + 1)
            bench.advance_ns(close + mapping.period + 500)
        for center in bench.centers:
            peer = center.settled
            high = peer.receiver.high
            nacked[center.index] += [(peer.receiver.epoch, (high - k) & 0xFFFFFFFF)
                                     for k in range(3)]
            peer.send_control(bm.PTYPE_NAK, False, [(0, 3), (0, 0), (0, 0), (0, 0)])
        bench.advance_to(env.bridge.cycle + cycles(10_000))
        for center in bench.centers:
            peer = center.settled
            peer.acking = True
            peer.receiver.ack_due = env.bridge.cycle
            peer.schedule()
        bench.settle(last + 1)
    bench.quiet_point()
    bench.compare()
    bench.compare_settled()
    for index in range(2):
        counts = bench.check_sender(index)
        resent = [key for key in nacked[index] if counts.get(key, 0) < 2]
        env.expect_eq(resent, [], f"dest {index} NAKed sequences not sent again")
    for name in ("tt_abandon", "tt_buf_full", "tt_giveup", "ob_rt_drop"):
        env.expect_eq(bench.counter_at(name), 0, f"counter {name}")
    bench.check_tx_counts()
    bench.check_settled_wire()


# =============================================================================
# Host frame on its share, abort withdrawn by a second reset
# =============================================================================

def test_cover_tx_host_share(env):
    """A host frame queued while the MAC is stalled and acks to the
    stations wait must start within sixteen frames, on its share, even
    though control packets are ready. Pairs of core resets then cut an open
    frame, the second reset of a pair starting before or after the abort
    is reported."""
    bench = SettledBench(env, **recovery_parameters())
    bench.bring_up()
    mapping = bench.mapping()
    first = bench.first_slot() + 1

    # One host frame early, so that the share counts from it
    early = host_frame(bench, 80, index=1)
    queue_host_frame(env, early)
    env.wait(2_000)
    bench.send_slot(first)
    bench.send_slot(first + 1)

    # Stall as the acks of the next slot fall due, queue the frame in it
    late = host_frame(bench, 120, index=2)
    bench.send_slot(first + 2, lead_ns=500)
    bench.advance_ns(mapping.slot_time(first + 2) + 2_500)
    stall_mac(env, 4_000)
    start = len(env.bridge.tx)
    queue_host_frame(env, late)
    bench.advance_ns(mapping.slot_time(first + 2) + 15_000)
    sent = [frame for _, frame, abort in env.bridge.tx[start:] if not abort]
    position = next((k for k, frame in enumerate(sent) if frame == late), None)
    if env.check(position is not None, "host frame queued in the stall on the wire unchanged"):
        env.check(position < 16, f"host frame started as frame {position + 1} after its queueing, "
                                 f"within its share of one in sixteen")
        acks_after = sum(1 for frame in sent[position + 1:] if len(frame) in (90, 110))
        env.notes.append(f"host frame left as frame {position + 1} of {len(sent)} after the "
                         f"stall, {acks_after} control frames after it")
    env.expect_eq(sum(1 for _, frame, _ in env.bridge.tx if frame == early), 1,
                  "early host frame on the wire once")
    bench.settle(first + 2, extra_ns=0)
    bench.quiet_point()
    bench.compare()
    env.expect_eq(bench.counter("tx_host"), 2, "counter tx_host")

    # Pairs of core resets, the first cutting a long host frame that a slow
    # MAC holds open, the second after a growing gap. The MAC may take the
    # presented beat only after either reset, so the count each pair must
    # leave follows from when the abort beat showed at the port.
    counts = []
    shown_after = []
    outcomes = {0: 0, 1: 0}
    for gap in ABORT_GAPS:
        env.bridge.tready("random", 10)
        queue_host_frame(env, host_frame(bench, 1_400, index=gap))
        before = len(env.bridge.tx)
        now = env.wait(300)
        env.bridge.reset(RESET_CORE, ABORT_RESET_CYCLES)
        first_end = now + 1 + ABORT_RESET_CYCLES
        second_start = env.wait(ABORT_RESET_CYCLES + 1 + gap) + 1
        env.bridge.reset(RESET_CORE, ABORT_RESET_CYCLES)
        env.wait(2 * ABORT_RESET_CYCLES)
        env.bridge.tready("always")
        env.wait(2_000)
        cut = [index for index in range(before, len(env.bridge.tx)) if env.bridge.tx[index][2]]
        env.expect_eq(len(cut), 1, f"gap {gap}: frame cut by the first reset ends with one abort beat")
        count, _ = env.read(Reg.CNT_BASE + 4 * bm.COUNTER_INDEX["tx_abort"])
        counts.append(count)
        if len(cut) != 1:
            continue
        shown = env.bridge.tx_shown[cut[0]]
        shown_after.append(shown - first_end)
        allowed = bm.tx_abort_counts(first_end, shown, second_start)
        env.check(count in allowed,
                  f"gap {gap}: abort count {count} with the abort beat shown "
                  f"{shown - first_end} cycles after the first reset ended, "
                  f"{second_start - first_end} before the second started (allowed {sorted(allowed)})")
        if len(allowed) == 1:
            outcomes[count] += 1
    env.log(f"CNT_TX_ABORT after reset pairs with gaps {ABORT_GAPS}: {counts}")
    env.log(f"abort beats shown at {shown_after} cycles after the first reset ended")
    env.notes.append(f"{outcomes[1]} reset pairs with the abort reported after the second reset, "
                     f"{outcomes[0]} with the report cleared by it")


# =============================================================================
# Real-time frames longer than the slot period
# =============================================================================

def test_cover_tx_rt_overrun(env):
    """At 210 to 240 slots per second of a 1 ms base and MTUs of one to
    three records, the real-time copies of 16 streams need more port time
    than a slot period, so the next deadline falls while copies are still
    sealed. Copies that have not started by then are dropped and counted,
    and those that left are exact and form a prefix of the sealing order.
    Leads are counted but not required, because the specification bounds
    the lead only for periods of 9,600 ns and more."""
    bench = Bench(env, rate=240, base_ns=OVERRUN_BASE_NS, deadline_ns=3_000, horizon_ns=12_000,
                  future_ns=6_000, offnom_ns=400)
    bench.bring_up()
    env.write(Reg.IRQ_ENABLE, 1 << bm.IRQ_BITS["rt_drop"])
    senders = range(0, len(bench.stations), 2)

    # Every slot of one setting meets the next deadline at the same point of
    # the copy being sealed, so the rate and the MTU move that point
    periods = []
    compared = dropped = slots = drop_base = 0
    missing_leads = []
    for rate in OVERRUN_RATES:
        for mtu in OVERRUN_MTUS:
            bench.slots(rate=rate)
            env.write(Reg.MTU, mtu)
            bench.control()
            mapping = bench.mapping()
            periods.append(float(mapping.period) / 1000)
            first = bench.first_slot() + 2
            for slot in range(first, first + OVERRUN_SLOTS):
                bench.send_slot(slot, streams=senders, lead_ns=200)
            bench.end_slot(first + OVERRUN_SLOTS)

            # Slot numbers depend on the rate, so each setting is compared alone
            bench.control(align=False)
            env.wait(6_000)
            done = compare_with_drops(env, bench, leads=False, counted_before=drop_base)
            missing_leads += done[2]
            compared += done[0]
            dropped += done[1]
            slots += len(bench.expected)
            bench.capture_start = sum(1 for _, _, abort in env.bridge.tx if not abort)
            bench.expected = {}
            drop_base = bench.counter("ob_rt_drop")
    env.check(dropped > 0, f"copies dropped at the next deadline ({dropped})")
    status, _ = env.read(Reg.IRQ_STATUS)
    env.check(status & (1 << bm.IRQ_BITS["rt_drop"]), "IRQ_RT_DROP set")
    env.notes.append(f"{len(missing_leads)} slots without both leads on the wire")
    env.notes.append(f"{compared} real-time copies compared, {dropped} dropped over "
                     f"{slots} slots of {min(periods):.2f} to {max(periods):.2f} us "
                     f"at MTU {', '.join(str(mtu) for mtu in OVERRUN_MTUS)}")


# =============================================================================
# Deadline while a copy is sealed
# =============================================================================

def test_cover_tx_stalled_deadline(env):
    """The MAC stalls from just after each deadline until shortly before the
    next, so the primary's lead is held in the middle of its push and the
    slot's other copies wait for the sealed buffer. When the stall ends, the
    lead's push completes and the next copy of ten records is sealed, with
    the next deadline falling at a new point of that seal in every slot.
    Copies that have not started by then are dropped and counted, and those
    that left are exact and form a prefix of the sealing order."""
    bench = Bench(env)
    bench.bring_up()
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    for index, slot in enumerate(range(first, first + len(STALL_ENDS_NS))):
        bench.send_slot(slot)
        deadline = mapping.slot_time(slot) + bench.deadline_ns
        bench.advance_ns(deadline + 100)
        stall_mac(env, float(mapping.period) - 100 - STALL_ENDS_NS[index])
    bench.end_slot(first + len(STALL_ENDS_NS) + 1)
    bench.control(align=False)
    env.wait(6_000)
    compared, dropped, missing_leads = compare_with_drops(env, bench, leads=False)
    env.check(dropped > 0, f"copies dropped at the deadline after a stall ({dropped})")
    env.notes.append(f"{compared} real-time copies compared, {dropped} dropped, "
                     f"{len(missing_leads)} slots without both leads, stalls ending "
                     f"{min(STALL_ENDS_NS)} to {max(STALL_ENDS_NS)} ns before a deadline")
