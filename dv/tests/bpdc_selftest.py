#!/usr/bin/env python3
# =============================================================================
# bpdc_selftest.py : checks of the model's formats and arithmetic
# =============================================================================

import json
import os
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))

import bpdc_model as bm  # noqa: E402
import bpdc_subst_model as sm  # noqa: E402
import bpdc_settled as bs  # noqa: E402

passed = 0
failed = 0


def check(condition, text):
    global passed, failed
    if condition:
        passed += 1
    else:
        failed += 1
        print(f"FAIL {text}")


# =============================================================================
# Formats
# =============================================================================

header = bm.TransportHeader(ptype=bm.PTYPE_NAK, stream=0x0123, flags=bm.FLAG_TAIL | bm.FLAG_DIR_OUT,
                            count=2, length=0, epoch=0x11223344, seq=0x55667788,
                            ack_epoch=0x99AABBCC, ack_high=0xDDEEFF00,
                            ranges=[(1, 2), (5, 1), (0, 0), (0, 0)])
raw = header.pack()
check(len(raw) == 32, "header is 32 bytes")
check(raw[0] == 1 and raw[1] == 3, "version and type at bytes 0 and 1")
check(raw[2:4] == b"\x01\x23" and raw[4] == 0x05 and raw[5] == 2, "stream, flags and count")
check(raw[8:12] == bytes.fromhex("11223344") and raw[20:24] == bytes.fromhex("ddeeff00"),
      "epoch at 8 and ack high at 20")
check(raw[24:28] == bytes([1, 2, 5, 1]), "ranges at 24")
check(bm.TransportHeader.unpack(raw) == header, "header round trip")
check(header.sequences() == [0xDDEEFEFF, 0xDDEEFEFE, 0xDDEEFEFB], "NAK range sequences")

record = bm.Record(station=0xBEEF, status=0x0102, code=bm.CODE_HELD, late=True, offnom=True,
                   stream=7, sec=1000, ns=999_999_999, freq=-1500, rocof=20,
                   phasors=[(-(2**31), 2**31 - 1)] + [(k, -k) for k in range(1, 12)])
raw = record.pack()
check(len(raw) == 128, "record is 128 bytes")
check(raw[4] == 12 and raw[5] == 0x38 and raw[6:8] == b"\x00\x07", "count, flags and stream")
check(raw[120:] == bytes(8), "word 15 zero")
back = bm.Record.unpack(raw)
check((back.code, back.late, back.offnom, back.freq, back.phasors[0]) ==
      (bm.CODE_HELD, True, True, -1500, (-(2**31), 2**31 - 1)), "record round trip")

segment = bm.SegmentHeader(slot_sec=1000, slot_ns=16_666_666, seg_index=3, first_stream=8,
                           rate=60, last=True, slot_index=1)
raw = segment.pack()
check(len(raw) == 16 and raw[13] == 1 and raw[12] == 60, "segment header layout")
check(bm.SegmentHeader.unpack(raw).slot_ns == 16_666_666, "segment header round trip")

# =============================================================================
# Sealing
# =============================================================================

key = bytes(range(32))
data = bm.TransportHeader(stream=5, count=1, length=128, epoch=7, seq=0xFFFFFFFF)
payload = bm.Record(station=1, phasors=[(1, 2)] * 12, sec=1, ns=2).pack()
sealed = bm.seal(data, payload, key=key, direction=0)
check(len(sealed) == 32 + 128 + 16, "sealed length")
check(sealed[32:160] != payload, "payload encrypted")
opened = bm.unseal(sealed, key=key, direction=0)
check(opened[1] == payload, "seal and open round trip")
tampered = bytearray(sealed)
tampered[40] ^= 1
check(bm.unseal(bytes(tampered), key=key, direction=0)[1] is None, "tampered payload refused")
tampered = bytearray(sealed)
tampered[13] ^= 1
check(bm.unseal(bytes(tampered), key=key, direction=0)[1] is None, "tampered header refused")
check(bm.unseal(sealed, key=key, direction=1)[1] is None, "wrong direction refused")
check(bm.nonce(0x0102, 1, 0x0A0B0C0D, 0x01020304) == bytes.fromhex("010200010a0b0c0d01020304"),
      "nonce layout")
clear = bm.seal(bm.TransportHeader(flags=bm.FLAG_CLEAR, count=1, length=128), payload)
check(clear[-16:] == bytes(16) and clear[32:160] == payload, "clear packet has a zero tag")

# =============================================================================
# Slot mapping
# =============================================================================

for case in json.loads((HERE / "cases" / "slot_map.json").read_text()):
    mapping = bm.SlotMap(case["rate"], case["base_ns"])
    slot = mapping.slot_of(case["time_ns"])
    check(slot == case["slot"], f"slot of {case}: {slot}")
    check(int(mapping.slot_time(slot)) == case["slot_ns_floor"], f"slot time of {case}")
    check(mapping.slot_index(slot) == case["index"], f"slot index of {case}")

# Seconds extension of a record's low 32 bits
check(bm.extend_seconds(101, ((1 << 32) + 101) * 10**9) == (1 << 32) + 101, "extension past 2^32")
check(bm.extend_seconds(0xFFFFFFFF, (1 << 32) * 10**9 + 5) == 0xFFFFFFFF,
      "extension just before a 2^32 boundary")
check(bm.extend_seconds(3, 0xFFFFFFFE * 10**9) == (1 << 32) + 3, "extension just after the boundary")

# =============================================================================
# Receive rules
# =============================================================================

model = bm.Model({"NUM_STREAMS": 16, "WINDOW": 16, "NUM_RECORDS": 1024})
model.stream_ctrl(0, True)
model.clear_en = True


def verdict(epoch, seq, flags=bm.FLAG_CLEAR, key=None, tamper=None):
    header = bm.TransportHeader(stream=0, epoch=epoch, seq=seq, count=1, length=128, flags=flags)
    packet = bytearray(bm.seal(header, bm.Record().pack(), key=key, direction=0))
    if tamper is not None:
        packet[tamper] ^= 0x01
    return model.receive(bytes(packet))


check(verdict(0x90000000, 0x80000100) == "accept", "first packet accepted at any epoch and sequence")
check(verdict(0x90000000, 0x80000100) == "duplicate", "same sequence is a duplicate")
check(verdict(0x90000000, 0x80000103) == "accept", "gap jumps ahead")
check(verdict(0x90000000, 0x80000101) == "accept", "skipped sequence filled")
check(verdict(0x90000000, 0x80000103 - 16) == "too_old", "below the window")
check(verdict(0x8FFFFFFF, 0x80000104) == "stale", "older epoch stale")
check(verdict(0x90000001, 0x00000005) == "accept", "newer epoch resets the window")
check(verdict(0x90000001, 0x00000004) == "accept", "inside the new window")
model.streams[0].high = 0xFFFFFFFE
model.streams[0].bitmap = {0xFFFFFFFE}
check(verdict(0x90000001, 0x00000001) == "accept", "wrap through zero")
check(verdict(0x90000001, 0xFFFFFFFF) == "accept", "old side of the wrap inside the window")
check(verdict(0x90000001, 0x00000001) == "duplicate", "duplicate after the wrap")

# Sealed packets, opened with the key of the phase the header names
stream_key = bytes(range(32))
check(verdict(0x90000001, 9, flags=0, key=stream_key) == "no_key", "no key in phase 0")
model.keys[(0, 0)] = stream_key
check(verdict(0x90000001, 9, flags=0, key=bytes(32)) == "auth_fail", "wrong key fails its tag")
check(verdict(0x90000001, 9, flags=bm.FLAG_KEY_PHASE, key=stream_key) == "no_key",
      "no key in phase 1")
for where, text in ((20, "header"), (40, "ciphertext"), (-1, "tag")):
    check(verdict(0x90000001, 9, flags=0, key=stream_key, tamper=where) == "auth_fail",
          f"tampered {text} fails its tag")
check(model.streams[0].high == 1, "failed packets leave the window alone")
check(verdict(0x90000001, 9, flags=0, key=stream_key) == "accept", "sealed packet accepted")
check(verdict(0x90000001, 10, flags=bm.FLAG_CLEAR | bm.FLAG_DIR_OUT) == "bad_frame",
      "outbound direction refused")

# Clear packets refused while clear mode is off
model.clear_en = False
check(verdict(0x90000001, 10) == "clear_refused", "clear packet refused")
check(model.counters[bm.COUNTER_INDEX["cr_auth_fail"]] == 4, "four tag failures counted")

# Control replay rule of the transmit transport
model.dest_write(0, bm.Reg.DEST_STREAMS, (0x8001 << 16) | 0x8000)
model.dest_write(0, bm.Reg.DEST_CTRL, 0x1)
model.keys[(16, 0)] = stream_key


def control(epoch, seq):
    header = bm.TransportHeader(ptype=bm.PTYPE_NAK, stream=0x8001, epoch=epoch, seq=seq)
    return model.receive(bm.seal(header, b"", key=stream_key, direction=0))


check(control(5, 100) == "accept", "first control packet loads the peer")
check(control(5, 100) == "replay", "same control sequence is a replay")
check(control(5, 99) == "replay", "older control sequence is a replay")
check(control(5, 101) == "accept", "newer control sequence")
check(control(4, 200) == "replay", "older control epoch")
check(control(6, 0) == "accept", "newer control epoch restarts the sequence")
check(model.counters[bm.COUNTER_INDEX["tt_ctl_replay"]] == 3, "three replays counted")

# Control replay rule of a station
peer_rx = bm.ControlReceiver()


def peer_control(epoch, seq):
    return peer_rx.receive(bm.TransportHeader(ptype=bm.PTYPE_ACK, epoch=epoch, seq=seq))


check(peer_control(0x10, 0) == "accept", "station: first control packet loads the peer")
check(peer_control(0x10, 2) == "accept", "station: a skipped sequence is still newer")
check(peer_control(0x10, 1) == "replay", "station: an older control sequence is a replay")
check(peer_control(0x0F, 9) == "stale", "station: an older epoch is rejected")
check(peer_control(0x11, 0) == "accept", "station: a newer epoch restarts the sequence")
check(len(peer_rx.replays) == 1 and peer_rx.stale == 1, "station: one replay, one stale")

# Sealing of the block's own packets
model.clear_en = False
check(model.seal_key(16, 0) == (bm.FLAG_DIR_OUT, stream_key), "sealed in phase 0")
check(model.seal_key(16, 1) == (bm.FLAG_DIR_OUT | bm.FLAG_KEY_PHASE, False), "no key in phase 1")
model.clear_en = True
check(model.seal_key(16, 1) == (bm.FLAG_DIR_OUT | bm.FLAG_CLEAR, None), "clear in clear mode")
model.clear_en = False
model.apb_write(bm.Reg.KEY_STAGE, 0x01020304)
model.apb_write(bm.Reg.KEY_STAGE + 28, 0xA0B0C0D0)
check(model.apb_write(bm.Reg.KEY_CMD, (1 << 31) | (1 << 16) | 3) == 0, "key commit")
check(model.keys[(3, 1)] == bytes.fromhex("01020304") + bytes(24) + bytes.fromhex("a0b0c0d0"),
      "committed key is the staged words, most significant first")
check(model.key_stage == [0] * 8, "commit clears the staging registers")
check(model.apb_write(bm.Reg.KEY_CMD, (1 << 31) | 18) == 1, "commit to a slot past the last")
check(model.apb_write(bm.Reg.KEY_STATUS, 0) == 1, "KEY_STATUS is read only")

# =============================================================================
# Segmenting and slot rules
# =============================================================================

model.mtu = 9000
check(model.records_per_segment() == 69, "69 records per 9000-byte segment")
for mtu in (9071, 9072, 9216, 16000, 16383):
    model.mtu = mtu
    check(model.records_per_segment() == 69, f"69 records per {mtu}-byte segment")
for mtu in (0, 239):
    model.mtu = mtu
    check(model.records_per_segment() == 1, f"one record per {mtu}-byte segment")
model.mtu = 1500
check(model.records_per_segment() == 10, "10 records per 1500-byte segment")
model.lead_records = 4
segments = model.segments([bm.Record(stream=s) for s in range(16)])
check([len(c) for _, c, _ in segments] == [4, 10, 2], "lead of 4, then 10 and 2")
check([f for f, _, _ in segments] == [0, 4, 14] and segments[-1][2], "first streams and last flag")

model.rate, model.base_ns, model.period_ns = 50, 1_000_000, 20_000
model.deadline_ns, model.horizon_ns, model.future_ns = 10_000, 40_000, 10_000
check(model.span() == 3, "span of 50 us over 20 us periods is 3")
check(model.slot_rules_hold(), "span 3 with the horizon past the deadline keeps the rules")
model.deadline_ns = 40_000
check(model.slot_rules_hold(), "horizon at the deadline keeps the rules")
model.deadline_ns = 40_001
check(not model.slot_rules_hold(), "horizon one below the deadline breaks the horizon rule")
model.deadline_ns = 10_000
model.horizon_ns = 620_000
check(model.span() == 32 and not model.slot_rules_hold(), "span 32 breaks the ring rule")
model.period_ns = 0
check(not model.slot_rules_hold(), "period 0 breaks the ring rule")

# Derived registers and fractional slot times
check(bm.derived_slot_registers(50, 10**9) == ((1 << 44) // 10**9, 20_000_000, 0),
      "derived registers at 50 per second")
recip, period_ns, period_frac = bm.derived_slot_registers(60, 10**6)
check((period_ns, period_frac) == (16_666, 0xAAAAAAAB), "period of 60 per ms rounds up")
mapping = bm.SlotMap(60, 10**6)
check(mapping.slot_ns(59) == (0, 983_333) and mapping.slot_ns(60) == (0, 1_000_000),
      "slot times restart at each base period")
check(mapping.slot_time(3) > bm.Fraction(50_000), "rounded-up period lies above the exact one")

# =============================================================================
# Substitution
# =============================================================================

quarter = sm.extrapolate([(1 << 30, 0)], 1_000_000, 250_000_000, 1)[0]
check(quarter == (0, 1 << 30), f"a quarter turn at 1 Hz over 250 ms: {quarter}")
check(sm.extrapolate([(1 << 30, 0)], -1_000_000, 250_000_000, 1)[0] == (0, -(1 << 30)),
      "negative deviation turns the other way")
check(sm.extrapolate([(2**31 - 1, 2**31 - 1)], 1_250_000, 100_000_000, 1)[0] ==
      (0, 2**31 - 1), "full-scale corner turned onto an axis saturates")
eighth = sm.interpolate([(1 << 30, 0)], [(0, 1 << 30)], 0, 0, 60_000_000, 1, 2, 1)[0]
check(eighth == (759250125, 759250125), f"halfway between 0 and a quarter turn: {eighth}")

# Ends 3.25 turns apart, as the mean deviation of 32.5 Hz over 100 ms predicts
turns = sm.interpolate([(1 << 30, 0)], [(0, 1 << 30)], 32_000_000, 33_000_000, 100_000_000, 1,
                       2, 1)[0]
check(turns == (-759250125, -759250125), f"1.625 turns halfway through 3.25: {turns}")
check(sm.delta_ns(0, 5, 0xFFFFFFFF, 999_999_995) == 10, "age across the 32-bit seconds wrap")
earlier = bm.Record(phasors=[(1 << 30, 0), (1 << 30, 0)], phasor_count=2, sec=0, ns=0)
later = bm.Record(phasors=[(-(1 << 30), 1), (0, 1 << 30)], phasor_count=2, sec=0, ns=40_000_000)
check(sm.wrap_ties(earlier, later) == [0], "a residual a hair from half a turn is a wrap tie")
check(sm.extrapolated(bm.Record(phasors=[(5, 0)], sec=0, ns=0), 1, 73_741_824, False)[0] ==
      sm.CODE_HELD, "age 2^30 ns is held")
check(sm.extrapolated(bm.Record(phasors=[(5, 0)], sec=0, ns=0), 1, 73_741_823, False)[0] ==
      sm.CODE_EXTRAP, "age 2^30 - 1 ns is extrapolated")

# Settled closes of one stream: present at 100, 103, 106 (poisoned), 116
model = bm.Model({"NUM_STREAMS": 16, "NUM_PHASORS": 12})
model.rate, model.base_ns = 50, 1_000_000
model.streams[0].enabled = True
mapping = model.slot_map()
phase = {100: (1 << 30, 0), 103: (0, 1 << 30), 106: (-(1 << 30), 0), 116: (1 << 30, 0)}
for slot, phasor in phase.items():
    record = bm.Record(station=7, phasors=[phasor] * 12, sec=0, ns=mapping.slot_ns(slot)[1])
    if slot == 106:
        record.ecc_mode = 2
    model.slots[slot] = {"records": {0: (record, False, slot == 103)}}
settled = {}
for slot in range(100, 117):
    settled[slot] = model.settled_records(slot)[0]
    model.slots.pop(slot, None)
codes = [settled[slot].code for slot in range(100, 117)]
check(codes == [sm.CODE_NONE, sm.CODE_INTERP, sm.CODE_INTERP, sm.CODE_NONE] +
      [sm.CODE_EXTRAP] * 12 + [sm.CODE_NONE], f"settled codes {codes}")
check(settled[103].late and not settled[101].late, "late record sent as measured with late")
check(settled[101].phasors[0] == (929887697, 536870912), f"a third of a quarter turn: "
      f"{settled[101].phasors[0]}")
check(model.settled_anchors[0][1] == 116, "poisoned record never the settled anchor")
counts = [model.counters[bm.COUNTER_INDEX[name]] for name in ("sb_interp", "sb_extrap", "rs_poison")]
check(counts == [2, 12, 3], f"settled codes and poisoned reads counted: {counts}")

# Settled copies: two segments of 16 records at MTU 1500, none for a phase without a key
model.streams = [bm.StreamState() for _ in range(16)]
for stream in model.streams:
    stream.enabled = True
model.tx_en, model.epoch, model.keys = True, 0x10, {(16, 0): bytes(32)}
for index, dest in enumerate(model.dests):
    dest.enable = dest.settled_en = True
    dest.key_phase = index
model.slots[200] = {"records": {}}
frame = model.predict_settled_frame(200, model.settled_records(200))
check([len(frame[0]), len(frame[1])] == [2, 0], "settled copies of a phase without a key dropped")
check(model.counters[bm.COUNTER_INDEX["cr_tx_no_key"]] == 2, "and counted once per segment")

# =============================================================================
# Settled sender rules
# =============================================================================


def control(kind, epoch, high, ranges=(), tail=False):
    ranges = list(ranges) + [(0, 0)] * (4 - len(ranges))
    return bm.TransportHeader(ptype=kind, ack_epoch=epoch, ack_high=high, ranges=ranges,
                              flags=bm.FLAG_TAIL if tail else 0)


sender = bs.TxSender(entries=128, ring_bytes=65536, window=2, giveup=1)
sender.renew_epoch(0x10)
for _ in range(4):
    sender.append(bs.frame_words(1))
check(sender.first_send_offer() == 0, "first send offers entry 0")
sender.take(0)
sender.take(sender.first_send_offer())
check(sender.first_send_offer() is None, "window of 2 holds entry 2 back")
check(sender.ack(control(bm.PTYPE_ACK, 0x10, 0)) == [0], "ack of sequence 0 frees entry 0")
check(sender.first_send_offer() == 2, "freed entry opens the window")
check(sender.ack(control(bm.PTYPE_ACK, 0x11, 1)) == [], "ack of another epoch frees nothing")
check(sender.ack(control(bm.PTYPE_ACK, 0x10, 3)) == [], "ack of an unsent sequence frees nothing")
check(sender.nak(control(bm.PTYPE_NAK, 0x10, 0, tail=True)) == [1],
      "tail NAK marks every sent entry after ack high")
check(sender.resend_offer() == 1, "resend class offers the marked entry")
sender.take(1)
check(sender.expire() == ("resend", 1), "timeout resends the oldest sent entry")
check(sender.expire() == ("giveup", 1) and sender.given_up == 1,
      "timeout at the give-up count abandons it")

sender.renew_epoch(0x11)
sender.append(bs.frame_words(1))
sender.take(sender.first_send_offer())
sender.take(sender.first_send_offer())
check(sender.first_send_offer() is None, "epoch gate holds the new epoch while old entries stay")
sender.ack(control(bm.PTYPE_ACK, 0x10, 3, [(1, 1)]))
check(sender.first_send_offer() == 4, "new epoch starts once the old entries are freed")

sender = bs.TxSender(entries=128, ring_bytes=65536)
sender.renew_epoch(1)
for _ in range(300):
    sender.append(bs.frame_words(1))
check(sender.head - sender.drop == 127 and sender.abandoned == 173,
      "table of 128 keeps 127 entries")
sender = bs.TxSender(entries=1024, ring_bytes=65536)
sender.renew_epoch(1)
for _ in range(100):
    sender.append(bs.frame_words(16))
check(sender.head - sender.drop == 21, "ring keeps 2,254 words free")

receiver = bs.SettledReceiver(window=8, ack_delay=10, nak_delay=10, nak_backoff=40, giveup=1)
check(receiver.receive(5, 100, 0) == "accept", "first packet synchronizes")
check(receiver.receive(5, 103, 1) == "accept" and receiver.missing() == [102, 101],
      "a gap marks sequences missing")
check(receiver.expire(10) == [(bm.PTYPE_ACK, False, [(0, 1), (3, 1), (0, 0), (0, 0)])],
      "ack lists the received runs")
check(receiver.expire(11) == [(bm.PTYPE_NAK, False, [(1, 2), (0, 0), (0, 0), (0, 0)])],
      "NAK lists the missing run")
check(receiver.expire(31) == [] and receiver.floor == 103, "give-up moves the NAK floor")
check(receiver.receive(5, 101, 31) == "accept", "a late resend inside the window is accepted")
check(receiver.receive(5, 101, 32) == "duplicate", "and only once")

# =============================================================================
# Control timers and the aligner sweep
# =============================================================================

timers = bm.ControlTimers(tick=48, ack_delay=40, nak_delay=20)
check(timers.accept(1_000, 7) == [] and timers.acks == [(2_920, 2_968)] and not timers.naks,
      "first accept arms the ack timer only")
check(timers.accept(2_000, 10) == [8, 9] and timers.naks == [(2_960, 3_008, [8, 9])],
      "a gap arms the NAK timer for the NAK delay")
check(len(timers.acks) == 1, "an accept while the ack timer runs arms nothing")
check(timers.accept(2_500, 12) == [11] and len(timers.naks) == 1,
      "a second gap while the NAK timer runs arms nothing")
check(timers.accept(3_100, 8) == [] and timers.acks[-1] == (5_020, 5_068),
      "an accept after the ack expiry arms the ack timer again")

check(bm.arrival_ticks(10_000, 48, 64) == 164, "watchdog of a 10 us period at 0.1 us ticks")
check(bm.arrival_ticks(20_000_000, 480, 5_000) == 25_000, "watchdog at the reset values")
timers = bm.ControlTimers(tick=48, ack_delay=40, nak_delay=20, arrival=164)
for step in range(8):
    timers.accept(1_000 + 4_800 * step, step)
check(timers.tail_naks(1_000 + 4_800 * 7 + 164 * 48 - 1) == [],
      "no tail NAK while packets come every slot period")
check(timers.tail_naks(1_000 + 4_800 * 7 + 164 * 48) == [1_000 + 4_800 * 7 + 164 * 48],
      "one tail NAK a period and the allowance after the last packet")

model = bm.Model({"NUM_STREAMS": 4})
model.slots = {7: {"records": {0: None}}}
model.align_en = True
check(model.apb_write(bm.Reg.CTRL, 0x4) == 0 and model.slots == {},
      "a stop releases every slot entry")
model.sweep(True)
check(model.apb_write(bm.Reg.CTRL, 0x6) == 1 and not model.align_en,
      "an enable during the sweep is refused and changes nothing")
model.sweep(False)
check(model.apb_write(bm.Reg.CTRL, 0x6) == 0 and model.align_en, "an enable after it is taken")

print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)
