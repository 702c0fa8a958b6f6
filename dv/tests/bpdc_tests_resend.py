# =============================================================================
# bpdc_tests_resend.py : resends held by the MAC while the ring fills
# =============================================================================

import bpdc_model as bm
from bpdc_model import Reg
from bpdc_tests_resets import ip_frame_whole
from bpdc_tests_settled import SettledBench, cycles, recovery_parameters

MTU = 9_000
DOWN_LOSS = 0.25
RETX_TIMEOUT = 100

# Once the backup's ring is full, the MAC is held for 320 us, 16 slot
# periods, from beat STALL_BEAT of the first long frame after a slot's
# first sends have left. Only the backup's settled stream is on, so that
# frame is a resend of one of its oldest entries, by a NAK or by the
# retransmit timer. The abandon rule keeps two maximum segments (about
# 18 KB) free ahead of the appends, so the appends of the 16 closes in the
# stall, about 35 KB, reach the ring words that the held read has still to
# fetch. The last stall ends before the run.
SLOTS = 80
STALLS = {12 + 24 * k: offset for k, offset in enumerate((6_000, 8_000, 10_000))}
STALL_NS = 320_000
STALL_BEAT = 100
MAC_CYCLES_PER_NS = 0.15625

# CNT_TT_READ_CUT counts every cut read, also one cut before its first word
# left, which the port never shows
CNT_TT_READ_CUT = 62


def settled_key(frame):
    """(stream, epoch, seq) of a settled data frame or of the part of one
    that left before its abort, if its transport header left."""
    offset = {0x0800: 42, 0x86DD: 62}.get(int.from_bytes(frame[12:14], "big"))
    if offset is None or len(frame) < offset + 17:
        return None
    header = bm.TransportHeader.unpack(bytes(frame[offset:offset + bm.THDR_BYTES]).ljust(
        bm.THDR_BYTES, b"\x00"))
    if header.ptype != bm.PTYPE_DATA:
        return None
    return header.stream, header.epoch, header.seq


def test_held_resends(env):
    """The backup's settled stream only, MTU 9000. Its center acks nothing
    and loses a quarter of what reaches it, so it NAKs, and its ring fills
    and is kept free by the abandon rule. The MAC is held for 320 us at
    three points, each from a beat inside a resend, while the builder
    appends. Every frame at the port is whole or ends in one abort beat,
    every settled frame is byte for byte its first send, an entry whose
    read was cut is never sent again, every cut is counted and no grant is
    skipped for ring room."""
    bench = SettledBench(env, **recovery_parameters(), rt=(False, False), settled=(False, True),
                         timers={"RETX_TIMEOUT": RETX_TIMEOUT, "GIVEUP": 255})
    bench.bring_up()
    env.write(Reg.MTU, MTU)
    backup = bench.centers[1].settled
    backup.acking = False
    backup.down.loss = DOWN_LOSS
    mapping = bench.mapping()
    first = bench.first_slot() + 1
    held = []
    for index, slot in enumerate(range(first, first + SLOTS)):
        bench.send_slot(slot)
        if index in STALLS:
            # The settled close of slot - 4 falls on the next slot time
            bench.advance_ns(mapping.slot_time(slot - 4) + bench.horizon_ns + STALLS[index])
            held.append(env.bridge.stall_at_beat(int(STALL_NS * MAC_CYCLES_PER_NS), STALL_BEAT))
    bench.settle(first + SLOTS - 1)
    bench.quiet_point()
    bench.control(align=False)
    bench.advance_to(env.bridge.cycle + cycles(40_000))

    # Port rule
    broken = []
    cut = []
    for (cycle, frame, abort) in env.bridge.tx:
        if abort:
            if frame[-1:] != b"\x00":
                broken.append((cycle, len(frame), "abort beat"))
            key = settled_key(frame)
            if key is not None:
                cut.append((cycle, key))
        elif not ip_frame_whole(frame):
            broken.append((cycle, len(frame), "length"))
    env.expect_eq(broken[:4], [], "frames neither whole nor ended by one abort beat")
    env.expect_eq([c.settled.unopened for c in bench.centers], [0, 0],
                  "settled frames that fail to open at their center")

    # Resends are their first send, and a cut entry is not sent again
    peer = bench.centers[1].settled
    first_send = {}
    changed = []
    for cycle, key, payload in peer.sends:
        if first_send.setdefault(key, payload) != payload:
            changed.append(key)
    env.expect_eq(changed[:4], [], "backup resends that differ from their first send")
    stream = bench.centers[1].settled_stream
    again = [(key, cycle) for cycle, key in cut if key[0] == stream
             for sent, (epoch, seq), _ in peer.sends
             if (epoch, seq) == key[1:] and sent > cycle]
    env.expect_eq(again[:4], [], "cut entries sent again after their cut")

    # The scenario must cut reads, and each cut is counted
    counted, err = env.read(Reg.CNT_BASE + 4 * CNT_TT_READ_CUT)
    skipped = bench.counter_at("tt_buf_full")
    env.log(f"{len(cut)} cut frames at the port, CNT_TT_READ_CUT {counted}, {len(peer.sends)} "
            f"backup sends, {bench.counter_at('tt_abandon')} abandoned, {skipped} grants "
            f"skipped for ring room")
    env.check(err == 0 and counted > 0, f"reads held by the MAC cut by appends (CNT_TT_READ_CUT "
                                        f"{counted})")
    env.check(counted >= len(cut), f"CNT_TT_READ_CUT {counted} counts the {len(cut)} cut frames "
                                   f"seen at the port")
    env.expect_eq(skipped, 0, "grants skipped for ring room (CNT_TT_BUF_FULL)")
    env.log(f"stalls from cycles {held}")
    env.notes.append(f"{len(STALLS)} MAC stalls of {STALL_NS // 1000} us, {len(cut)} cut frames "
                     f"at the port, {counted} reads cut, {len(peer.sends)} backup sends")
