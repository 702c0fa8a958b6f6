# =============================================================================
# bpdc_tests.py : top-level tests
# =============================================================================

import hashlib
import importlib
import json
import math
import os
import pathlib
import sys
from fractions import Fraction

import bpdc_model as bm
import bpdc_peer as bp
import bpdc_subst_model as sm
from bpdc_model import Reg

CASES = pathlib.Path(__file__).resolve().parent / "cases"

# Scaled time base: one base period of 1 ms holds R slots
BASE_NS = 1_000_000
PHC_START_SEC = int(os.environ.get("BPDC_PHC_SEC", "0"))

# PTP seconds of early 2026, and a time past 2^32 seconds
PTP_TIMES = (1_767_225_600, (1 << 32) + 100)
LATENCY_LIMIT = 480

# With BPDC_ALL_STREAMS=1 (the 512-stream end) the tests that support it
# enable every stream of the build. Their slots then last 400 us of a 20 ms
# base, which holds a record of every stream on the way in and both
# real-time frames on the way out.
ALL_STREAMS = os.environ.get("BPDC_ALL_STREAMS", "0") == "1"
ALL_STREAMS_BASE_NS = 20_000_000
RECORD_PACKET_NS = 200


CTRL_CLEAR = 0x1
CTRL_ALIGN = 0x2
CTRL_TX = 0x4
CTRL_HOLD = 0x8
STATUS_ALIGN_SWEEP = 0x20

PHC_SNAPSHOT = 0x1
PHC_SET = 0x2
PHC_ADD = 0x4
PHC_NEGATIVE = 0x8

KEY_COMMIT = 1 << 31
KEY_PHASE = 1 << 16
KEY_BUSY = 0x1
KEY_POLL_LIMIT = 1024
DEST_KEY_PHASE = 0x10
STREAM_TX_PHASE = 0x4


# =============================================================================
# Bench
# =============================================================================

class Bench:
    """Bring-up, timing and comparison shared by the tests."""

    def __init__(self, env, streams=16, rate=50, deadline_ns=10_000, horizon_ns=40_000,
                 future_ns=10_000, offnom_ns=2_000, clear=False, dest_ipv6=(False, False),
                 dests=(True, True), base_ns=BASE_NS):
        self.env = env
        self.model = env.model
        self.bridge = env.bridge
        self.stopped = False
        self.rate = rate
        self.base_ns = base_ns
        self.deadline_ns = deadline_ns
        self.horizon_ns = horizon_ns
        self.future_ns = future_ns
        self.offnom_ns = offnom_ns
        self.clear = clear
        self.stream_count = min(streams, self.model.num_streams)
        self.dest_on = dests
        self.dest_ipv6 = dest_ipv6
        self.phc = bm.Phc()
        self.stations = []
        self.centers = []
        self.expected = {}
        self.capture_start = 0
        self.worst_phasor_error = 0
        self.key_generation = 0

    # -------------------------------------------------------------------------
    # Bring-up
    # -------------------------------------------------------------------------

    def network(self):
        env = self.env
        env.write(Reg.MAC_LO, 0x00AABBCC)
        env.write(Reg.MAC_HI, 0x0002)
        env.write(Reg.IP4, 0x0A000064)
        for index, word in enumerate((0xFD000000, 0, 0, 0x64)):
            env.write(Reg.IP6_BASE + 4 * index, word)
        env.write(Reg.UDP_PORT, 4713)

    def set_phc(self, sec=PHC_START_SEC, calibrate=True):
        """Set the PHC just before a second, then take the exact cycle of the
        next second from the rising edge of pps_o."""
        env = self.env
        lead_ns = 20_000
        env.write(Reg.PPS_CTRL, 0)
        env.write(Reg.PHC_SEC_HI, sec >> 32)
        env.write(Reg.PHC_SEC_LO, sec & 0xFFFFFFFF)
        env.write(Reg.PHC_NS, bm.NS_PER_SEC - lead_ns)
        env.write(Reg.PHC_CMD, PHC_SET)
        # The command reaches the PHC in the cycle after the write and shows 7 cycles later
        self.phc.set(self.bridge.cycle_of_last_access + 8, sec, bm.NS_PER_SEC - lead_ns)
        if not calibrate:
            return

        # pps_o would rise on the old time if enabled before the set lands
        env.wait(16)
        env.write(Reg.PPS_CTRL, 1)
        edges = len(self.bridge.pps)
        self.advance_ns((sec + 1) * bm.NS_PER_SEC + 200)
        if not env.check(len(self.bridge.pps) > edges, "pps_o rose at the second"):
            return
        # pps_o follows phc_o by one cycle and is seen by the monitor one cycle later
        edge = self.bridge.pps[edges] - 2
        estimate = self.phc.cycle_of((sec + 1) * bm.NS_PER_SEC)
        env.log(f"PHC second at cycle {edge}, {edge - estimate:+d} cycles from the APB estimate")
        env.check(abs(edge - estimate) <= 3, f"PHC set lands as stated ({edge - estimate:+d} cycles)")
        self.phc.set(edge, sec + 1, 0)
        self.phc.base += self.phc.inc / 2

    def slots(self, rate=None, base_ns=None):
        env = self.env
        self.rate = rate or self.rate
        self.base_ns = base_ns or self.base_ns
        recip, period_ns, period_frac = bm.derived_slot_registers(self.rate, self.base_ns)
        env.write(Reg.SLOT_RATE, self.rate)
        env.write(Reg.SLOT_BASE, self.base_ns)
        env.write(Reg.SLOT_RECIP, recip)
        env.write(Reg.SLOT_PERIOD, period_ns)
        env.write(Reg.SLOT_FRAC, period_frac)
        env.write(Reg.DEADLINE, self.deadline_ns)
        env.write(Reg.HORIZON, self.horizon_ns)
        env.write(Reg.FUTURE, self.future_ns)
        env.write(Reg.OFFNOM_TOL, self.offnom_ns)

    def destinations(self):
        for index in range(2):
            center = bp.ControlCenter(self.env, index, ipv6=self.dest_ipv6[index])
            center.wire_hook = self.on_wire
            self.centers.append(center)
            self.rekey(center, 0)
            self.program_destination(center, self.dest_on[index])

    # -------------------------------------------------------------------------
    # Keys
    # -------------------------------------------------------------------------

    def new_key(self, slot, phase):
        self.key_generation += 1
        text = f"{self.env.seed}:{slot}:{phase}:{self.key_generation}"
        return hashlib.sha256(text.encode()).digest()

    def slot_of(self, peer):
        if isinstance(peer, bp.ControlCenter):
            return self.model.num_streams + peer.index
        return peer.stream

    def program_key(self, slot, phase, key, expect_err=None, wait=True):
        """Stage the key, commit it and wait until KEY_STATUS shows the
        commit done."""
        env = self.env
        for index in range(8):
            env.write(Reg.KEY_STAGE + 4 * index, int.from_bytes(key[4 * index:4 * index + 4], "big"))
        err = env.write(Reg.KEY_CMD, KEY_COMMIT | (KEY_PHASE if phase else 0) | slot,
                        expect_err=expect_err)
        if wait:
            self.wait_key_idle()
        return err

    def wait_key_idle(self):
        for _ in range(KEY_POLL_LIMIT):
            status, err = self.env.read(Reg.KEY_STATUS)
            if err or not status & KEY_BUSY:
                break
        else:
            status, err = 1, 0
        return self.env.check(err == 0 and not status & KEY_BUSY,
                              f"KEY_STATUS idle after a commit (read {status:#x}, PSLVERR {err})")

    def rekey(self, peer, phase, key=None):
        """A new key for a peer's slot in one phase, in the block and at the peer."""
        key = key or self.new_key(self.slot_of(peer), phase)
        self.program_key(self.slot_of(peer), phase, key)
        peer.keys.load(phase, key)
        return key

    def set_dest_phase(self, center, phase):
        center.phase = phase
        dest = self.model.dests[center.index]
        value = int(dest.enable) | (int(dest.ipv6) << 1) | (int(dest.rt_en) << 2) | \
            (int(dest.settled_en) << 3) | (DEST_KEY_PHASE if phase else 0)
        self.env.write(Reg.dest(center.index, Reg.DEST_CTRL), value)

    def set_station_phase(self, station, phase):
        """TX_PHASE of the station's stream, keeping its enable."""
        station.tx_phase = phase
        self.env.write(Reg.STREAM_SEL, station.stream)
        enable = self.model.streams[station.stream].enabled
        self.env.write(Reg.STREAM_CTRL, int(enable) | (STREAM_TX_PHASE if phase else 0))

    def program_destination(self, center, enable, rt=True, settled=False):
        env = self.env
        mac = int.from_bytes(center.mac, "big")
        env.write(Reg.dest(center.index, Reg.DEST_MAC_LO), mac & 0xFFFFFFFF)
        env.write(Reg.dest(center.index, Reg.DEST_MAC_HI), mac >> 32)
        env.write(Reg.dest(center.index, Reg.DEST_IP4), 0x0A090000 + center.index + 1)
        for index, word in enumerate((0xFD000009, 0, 0, center.index + 1)):
            env.write(Reg.dest(center.index, Reg.DEST_IP6_BASE + 4 * index), word)
        env.write(Reg.dest(center.index, Reg.DEST_PORTS), (center.port << 16) | center.src_port)
        env.write(Reg.dest(center.index, Reg.DEST_STREAMS),
                  (center.settled_stream << 16) | center.rt_stream)
        env.write(Reg.dest(center.index, Reg.DEST_CTRL),
                  int(enable) | (int(center.ipv6) << 1) | (int(rt) << 2) | (int(settled) << 3) |
                  (DEST_KEY_PHASE if center.phase else 0))

    def enable_streams(self, count=None, first=0, keys=True, **station_args):
        """Enable streams with a station each, keyed in phase 0 unless keys
        is False."""
        count = self.stream_count if count is None else count
        station_args.setdefault("clear", self.clear)
        for index in range(first, first + count):
            self.env.write(Reg.STREAM_SEL, index)
            self.env.write(Reg.STREAM_CTRL, 1)
            station = bp.Station(self.env, index, **station_args)
            station.wire_hook = self.on_wire
            if keys:
                self.rekey(station, 0)
            self.stations.append(station)

    def control(self, align=True, tx=True, clear=None, hold=False, expect_err=None):
        """CTRL write. An aligner enable is placed away from any deadline, so
        the start slot of the block and of the model is the same."""
        clear = self.clear if clear is None else clear
        if align and not self.model.align_en and expect_err is None and self.stopped:
            self.wait_sweep()
        if align and not self.model.align_en:
            mapping = self.mapping()
            now = self.now_ns()
            slot = mapping.slot_of(int(now))
            while mapping.slot_time(slot) + self.deadline_ns - now < 3_000:
                slot += 1
            deadline = mapping.slot_time(slot) + self.deadline_ns
            previous = deadline - mapping.period
            if now - previous < 1_000:
                self.wait_ns(previous + 1_000)
        value = (CTRL_CLEAR if clear else 0) | (CTRL_ALIGN if align else 0) | \
            (CTRL_TX if tx else 0) | (CTRL_HOLD if hold else 0)
        was_on = self.model.align_en
        err = self.env.write(Reg.CTRL, value, expect_err=expect_err)
        if align and not was_on and self.model.align_en:
            self.model.start_alignment(self.phc.at(self.bridge.cycle_of_last_access))
            self.stopped = False
        if was_on and not align:
            self.stopped = True
        return err

    def wait_sweep(self, limit=200):
        """Poll STATUS until the aligner has released its ring after a
        stop, as software must before it sets ALIGN_EN again."""
        for _ in range(limit):
            if not self.env.read(Reg.STATUS)[0] & STATUS_ALIGN_SWEEP:
                return True
            self.env.wait(32)
        return self.env.check(False, "STATUS.ALIGN_SWEEP still set after a stop")

    def bring_up(self, epoch=0x10, **station_args):
        self.network()
        self.set_phc()
        self.slots()
        self.destinations()
        self.enable_streams(**station_args)
        self.env.write(Reg.EPOCH, epoch)
        self.control()

    # -------------------------------------------------------------------------
    # Time
    # -------------------------------------------------------------------------

    def mapping(self):
        return bm.SlotMap(self.rate, self.base_ns)

    def now_ns(self):
        return self.phc.at(self.bridge.cycle)

    def wait_ns(self, time_ns):
        cycle = self.phc.cycle_of(time_ns)
        if cycle > self.bridge.cycle:
            self.bridge.wait(cycle - self.bridge.cycle)

    def advance_to(self, cycle):
        """Run to a core cycle, stopping at every slot close on the way so
        that packets that reached the port before it reach the model first."""
        while True:
            close = self.model.next_close()
            if close is None or self.phc.cycle_of(close[2]) > cycle:
                break
            close_cycle = self.phc.cycle_of(close[2])
            if close_cycle > self.bridge.cycle:
                self.bridge.wait(close_cycle - self.bridge.cycle)
            self.take_closes_to(close_cycle)
        if cycle > self.bridge.cycle:
            self.bridge.wait(cycle - self.bridge.cycle)

    def take_closes_to(self, cycle):
        """Every model close due at or before cycle, in order."""
        while True:
            close = self.model.next_close()
            if close is None or self.phc.cycle_of(close[2]) > cycle:
                break
            self.take_close(self.phc.cycle_of(close[2]))

    def take_close(self, close_cycle):
        kind, slot, time = self.model.take_close()
        if kind == "rt":
            records = self.model.close_rt(slot)
            packets = self.model.predict_rt_frame(slot, records)
            self.expected[slot] = {"deadline_cycle": close_cycle, "packets": packets}
        else:
            records = self.model.close_settled(slot)
            self.model.predict_settled_frame(slot, records)

    def advance_ns(self, time_ns):
        self.advance_to(self.phc.cycle_of(time_ns))

    def first_slot(self):
        return self.model.rt_next

    def end_slot(self, slot, extra_ns=1_000):
        """Run until slot's real-time frame has left the port. Both copies
        of a frame of every stream take about 250 ns per record."""
        if ALL_STREAMS:
            extra_ns += 250 * self.stream_count
        self.advance_ns(self.mapping().slot_time(slot) + self.deadline_ns + 8_000 + extra_ns)

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------

    def slot_record(self, station, slot, offset_ns=0, **record_args):
        time = self.mapping().slot_time(slot) + offset_ns
        whole = int(time)
        return station.record(whole // bm.NS_PER_SEC, whole % bm.NS_PER_SEC, **record_args)

    def on_wire(self, peer, packet):
        """Every intact packet a peer puts on the wire goes to the model in
        the cycle in which the port takes its last beat, after the closes
        due by then. A packet cut by a MAC reset, or still on the wire when
        the model was reset, is not taken."""
        generation = self.model.generation

        def received(cycle, cut):
            if cut or self.model.generation != generation:
                return
            self.take_closes_to(cycle)
            self.on_port(peer, packet, cycle, self.model.receive(packet,
                                                                 now_ns=self.phc.at(cycle)))

        self.bridge.when_received(received)

    def on_port(self, peer, packet, cycle, verdict):
        """Hook for tests that follow each packet's verdict."""

    def send_record(self, station, record, **frame_args):
        """One record in one packet of the station's mode."""
        station.transmit(station.packet([record]), **frame_args)

    def send_slot(self, slot, streams=None, offset_ns=0, lead_ns=1_000):
        """Every listed station sends its record of one slot, shortly after
        the slot time."""
        streams = range(len(self.stations)) if streams is None else streams
        self.advance_ns(self.mapping().slot_time(slot) + lead_ns)
        for index in streams:
            self.send_record(self.stations[index],
                             self.slot_record(self.stations[index], slot, offset_ns))

    # -------------------------------------------------------------------------
    # Comparison
    # -------------------------------------------------------------------------

    def decoded(self):
        """tshark's decode of the capture, joined with the cycle of each
        frame's first beat, from capture_start on."""
        frames = bp.tshark_udp(self.env.pcap)
        captured = [cycle for cycle, frame, abort in self.bridge.tx if not abort]
        self.env.expect_eq(len(frames), len(captured), "frames in the capture")
        return list(zip(frames, captured))[self.capture_start:]

    def observed(self):
        """Real-time packets per destination, in the order they left."""
        per_dest = {0: [], 1: []}
        for decoded, cycle in self.decoded():
            payload = bytes.fromhex(decoded["udp.payload"].replace(":", ""))
            if len(payload) < bm.THDR_BYTES + bm.SEG_HDR_BYTES:
                continue
            for center in self.centers:
                if decoded["eth.dst"].lower() != bm.mac_text(center.mac):
                    continue
                header = bm.TransportHeader.unpack(payload)
                if header.stream != center.rt_stream or header.ptype != bm.PTYPE_DATA:
                    continue
                opened = center.keys.open(payload)
                if not self.env.check(opened is not None, f"dest {center.index} sequence "
                                      f"{header.seq:#x} at cycle {cycle} opens"):
                    continue
                plain = payload[:bm.THDR_BYTES] + opened
                per_dest[center.index].append((cycle, decoded, header, payload, plain))
        return per_dest

    def compare(self, latency=None, skip_slots=(), exact_seq=True):
        """Every real-time packet against the model. Where copies may have
        been dropped (exact_seq False), sequences need only increase."""
        env = self.env
        observed = self.observed()
        self.rate_fields = []
        for index in range(len(self.centers)):
            by_slot = {}
            previous = None
            for cycle, decoded, header, payload, plain in observed[index]:
                segment = bm.SegmentHeader.unpack(plain[bm.THDR_BYTES:])
                slot = self.slot_from_header(segment)
                by_slot.setdefault(slot, []).append((cycle, decoded, header, segment, payload))
                if previous is not None and not exact_seq:
                    env.check(bm.seq_newer(header.seq, previous),
                              f"dest {index} sequence {header.seq:#x} after {previous:#x}")
                previous = header.seq
            unexpected = sorted(set(by_slot) - set(self.expected) - set(skip_slots))
            env.expect_eq(unexpected, [], f"dest {index} frames of slots never closed")
            for slot, expect in sorted(self.expected.items()):
                if slot in skip_slots:
                    continue
                got = by_slot.get(slot, [])
                want = expect["packets"].get(index, [])
                env.expect_eq(len(got), len(want), f"dest {index} slot {slot} segments")
                order = [seen[3].seg_index for seen in got]
                env.check(order == sorted(order), f"dest {index} slot {slot} segment order {order}")
                by_index = {seen[3].seg_index: seen for seen in got}
                for predicted in want:
                    seen = by_index.get(predicted[1].seg_index)
                    if seen is None:
                        continue
                    self.compare_segment(index, slot, seen, predicted, exact_seq)
                    if predicted[1].seg_index == 0 and latency is not None:
                        latency.append((index, slot, seen[0] - expect["deadline_cycle"]))

        # One verdict for the rate field of every segment compared
        wrong = [(got, want) for got, want in self.rate_fields if got != want]
        env.check(not wrong, f"segment header rate in {len(wrong)} of {len(self.rate_fields)} "
                             f"segments: expected {wrong[0][1] if wrong else ''}, "
                             f"observed {wrong[0][0] if wrong else ''}")

    def slot_from_header(self, segment):
        sec = bm.extend_seconds(segment.slot_sec, self.now_ns())
        return self.mapping().slot_of(sec * bm.NS_PER_SEC + segment.slot_ns)

    def check_wire(self, where, decoded, ipv6, index):
        env = self.env
        dest = self.model.dests[index]
        env.expect_eq(decoded["eth.type"] in ("0x86dd", "0x000086dd"), ipv6, f"{where} IPv6")
        if ipv6:
            env.expect_eq(decoded["ipv6.hlim"], "64", f"{where} hop limit")
            env.expect_eq(decoded["ipv6.dst"], f"fd00:9::{index + 1:x}", f"{where} IPv6 destination")
        else:
            env.expect_eq(decoded["ip.checksum.status"], "1", f"{where} IPv4 checksum")
            env.expect_eq(decoded["ip.ttl"], "64", f"{where} TTL")
            env.check(decoded["ip.flags.df"] in ("1", "True"), f"{where} DF set")
            env.expect_eq(decoded["ip.dst"], f"10.9.0.{index + 1}", f"{where} IPv4 destination")
            env.expect_eq(decoded["ip.src"], self.model.net["ip4_text"], f"{where} IPv4 source")
        env.expect_eq(decoded["udp.checksum.status"], "1", f"{where} UDP checksum")
        env.expect_eq(int(decoded["udp.dstport"] or -1), dest.peer_port, f"{where} UDP port")
        env.expect_eq(int(decoded["udp.srcport"] or -1), dest.src_port, f"{where} source port")
        env.expect_eq(decoded["eth.src"].lower(), bm.mac_text(self.model.net["mac"]),
                      f"{where} source MAC")

    def compare_segment(self, index, slot, seen, predicted, exact_seq=True):
        env = self.env
        _, decoded, header, segment, payload = seen
        eh, es, records, ipv6, key = predicted
        where = f"dest {index} slot {slot} segment {es.seg_index}"
        self.check_wire(where, decoded, ipv6, index)
        names = ("ptype", "stream", "flags", "count", "length", "epoch") + \
            (("seq",) if exact_seq else ())
        for name in names:
            env.expect_eq(getattr(header, name), getattr(eh, name), f"{where} header {name}")
        env.expect_eq(payload[16:bm.THDR_BYTES], bytes(16), f"{where} ack fields zero")
        for name in ("slot_sec", "slot_ns", "seg_index", "first_stream", "last", "slot_index"):
            env.expect_eq(getattr(segment, name), getattr(es, name), f"{where} {name}")
        self.rate_fields.append((segment.rate, es.rate))
        env.expect_eq(segment.flag_byte & 0xFE, 0, f"{where} reserved segment flags")
        env.expect_eq(len(payload), bm.THDR_BYTES + eh.length + bm.TAG_BYTES, f"{where} length")
        opened = bm.unseal(payload, key=key, direction=1)[1]
        if not env.check(opened is not None, f"{where} opens with the model's key of phase "
                                             f"{int(bool(eh.flags & bm.FLAG_KEY_PHASE))}"):
            return
        body = opened[bm.SEG_HDR_BYTES:]
        if not env.expect_eq(len(body), 128 * len(records), f"{where} record bytes"):
            return
        for position, want in enumerate(records):
            got = bm.Record.unpack(body[128 * position:128 * (position + 1)])
            self.compare_record(f"{where} stream {want.stream}", got, want)

    def compare_record(self, where, got, want):
        env = self.env
        for name in ("code", "late", "offnom", "stream", "station", "status", "phasor_count",
                     "sec", "ns", "freq", "rocof", "low_flags"):
            expected = getattr(want, name, 0)
            env.expect_eq(getattr(got, name), expected, f"{where} {name}")
        expected = [tuple(p) for p in want.phasors] + [(0, 0)] * (12 - len(want.phasors))
        if want.code in (bm.CODE_EXTRAP, bm.CODE_INTERP):
            # A phasor at a wrap tie is held to the target by its magnitude alone
            ties = getattr(want, "wrap_ties", [])
            for k in ties:
                error = sm.magnitude_error(got.phasors[k], expected[k])
                env.check(error <= sm.TOLERANCE_LSB,
                          f"{where} phasor {k} at a wrap tie: magnitude {error:.0f} LSB from the "
                          f"model, limit {sm.TOLERANCE_LSB}")
            error = sm.phasor_error([p for k, p in enumerate(got.phasors) if k not in ties],
                                    [p for k, p in enumerate(expected) if k not in ties])
            self.worst_phasor_error = max(self.worst_phasor_error, error)
            env.check(error <= sm.TOLERANCE_LSB,
                      f"{where} phasors {error} LSB from the model, limit {sm.TOLERANCE_LSB}: "
                      f"expected {expected!r}, observed {got.phasors!r}")
        else:
            env.expect_eq(got.phasors, expected, f"{where} phasors")
        env.expect_eq(got.spare, bytes(8), f"{where} word 15")

    # -------------------------------------------------------------------------
    # Counters
    # -------------------------------------------------------------------------

    def counter(self, name):
        value, _ = self.env.read(Reg.CNT_BASE + 4 * bm.COUNTER_INDEX[name])
        return value

    def check_traffic_counters(self):
        """Frames in and out of the port, when no reset has cut any."""
        env = self.env
        env.expect_eq(self.counter("rx_frames"), self.bridge.rx_frames, "counter rx_frames")
        sent = [frame for _, frame, abort in self.bridge.tx if not abort]
        rt = sum(len(p) for p in self.observed().values())
        env.expect_eq(self.counter("tx_rt"), rt, "counter tx_rt")
        env.expect_eq(self.counter("tx_frames"), len(sent), "counter tx_frames")

    def log_counters(self):
        """Every nonzero counter, for the log of a failing test."""
        values = []
        for index, name in enumerate(bm.COUNTERS):
            value, _ = self.env.read(Reg.CNT_BASE + 4 * index)
            if value:
                values.append(f"{name}={value}")
        self.env.log("counters: " + " ".join(values))

    def check_counters(self, names):
        for name in names:
            self.env.expect_eq(self.counter(name), self.model.counters[bm.COUNTER_INDEX[name]],
                               f"counter {name}")
        if self.env.failed:
            self.log_counters()


# =============================================================================
# Helpers
# =============================================================================

def traffic_shape(env):
    """Bench arguments of the all-streams runs, none otherwise."""
    if not ALL_STREAMS:
        return {}
    return dict(streams=env.model.num_streams, base_ns=ALL_STREAMS_BASE_NS,
                deadline_ns=120_000, horizon_ns=160_000, future_ns=20_000, offnom_ns=20_000)


def step_before_boundary(env, bench, period):
    """Step the PHC forward to three periods before the next base period,
    so that a long base is not waited out. The aligner must be off."""
    now = bench.now_ns()
    boundary = (int(now) // bench.base_ns + 1) * bench.base_ns
    target = boundary - 3 * period - 20_000
    if target <= now:
        target += bench.base_ns
    step = int(target - now)
    env.write(Reg.PHC_SEC_HI, 0)
    env.write(Reg.PHC_SEC_LO, step // bm.NS_PER_SEC)
    env.write(Reg.PHC_NS, step % bm.NS_PER_SEC)
    env.write(Reg.PHC_CMD, PHC_ADD)
    bench.phc.step(env.bridge.cycle_of_last_access + 8, step)
    env.wait(16)


def host_frame(bench, length, ptp=False, index=0, udp=False):
    """A host frame to the block's MAC, or a two-step PTP Sync with sequence
    ID index over layer 2 or over UDP to port 319."""
    src = bytes.fromhex("021122334455")
    dst = bm.mac_text(bench.model.net["mac"]).replace(":", "")
    if ptp:
        body = bytes([0x00, 0x02]) + (44).to_bytes(2, "big") + bytes([0, 0, 0x02, 0]) + \
            bytes(22) + index.to_bytes(2, "big") + bytes(12)
        if udp:
            from scapy.layers.inet import IP, UDP
            from scapy.layers.l2 import Ether
            from scapy.packet import Raw
            return bytes(Ether(src="02:11:22:33:44:55", dst=bm.mac_text(bench.model.net["mac"]))
                         / IP(src="10.7.0.1", dst=bench.model.net["ip4_text"], ttl=64)
                         / UDP(sport=319, dport=319) / Raw(body))
        return bytes.fromhex(dst) + src + b"\x88\xf7" + body + bytes(max(0, 46 - len(body)))
    payload = bytes((index * 7 + k) & 0xFF for k in range(max(46, length - 14)))
    return bytes.fromhex(dst) + src + b"\x88\xb5" + payload


def queue_host_frame(env, frame, ptp=False):
    padded = frame + bytes(-len(frame) % 4)
    for k in range(0, len(padded), 4):
        env.write(Reg.HTX_DATA, int.from_bytes(padded[k:k + 4], "little"))
    env.write(Reg.HTX_SEND, len(frame) | (int(ptp) << 16))


def read_host_frame(env):
    status, _ = env.read(Reg.HRX_STATUS)
    if not status & 1:
        return None
    length = (status >> 16) & 0x3FFF
    data = b""
    for _ in range((length + 3) // 4):
        word, _ = env.read(Reg.HRX_DATA)
        data += word.to_bytes(4, "little")
    sec_hi, _ = env.read(Reg.HRX_SEC_HI)
    sec_lo, _ = env.read(Reg.HRX_SEC_LO)
    ns, _ = env.read(Reg.HRX_NS)
    env.write(Reg.HRX_POP, 1)
    return data[:length], ((sec_hi << 32) | sec_lo) * bm.NS_PER_SEC + ns, bool(status >> 31)


def restart_after_core_reset(bench, epoch):
    """Start again from a cleared block; frames before this point are not compared."""
    env = bench.env
    bench.model.reset_core()
    bench.capture_start = sum(1 for _, _, abort in env.bridge.tx if not abort)
    env.peers.clear()
    bench.centers.clear()
    bench.stations.clear()
    bench.expected = {}
    bench.phc = bm.Phc()
    # The record store and the stream state are swept after a core reset
    env.wait(max(bench.model.num_records, bench.model.num_streams) + 500)
    bench.bring_up(epoch=epoch)


# =============================================================================
# Tests
# =============================================================================

def test_smoke(env):
    value, err = env.read(Reg.ID)
    env.expect_eq((value, err), (bm.BLOCK_ID, 0), "block ID")
    env.write(Reg.IP4, 0x0A000001)
    env.wait(int(os.environ.get("BPDC_SMOKE_CYCLES", "100")))


def test_bringup(env):
    streams = env.model.num_streams if ALL_STREAMS else env.model.num_streams - 4
    bench = Bench(env, streams=streams)
    model = env.model
    env.expect_eq(env.read(Reg.ID), (bm.BLOCK_ID, 0), "block ID")
    build0, _ = env.read(Reg.BUILD0)
    build1, _ = env.read(Reg.BUILD1)
    env.expect_eq(((build0 >> 24) & 0xFF, (build0 >> 7) & 0x3FF, build0 & 0x7F),
                  (model.window & 0xFF, model.num_streams & 0x3FF, 64), "BUILD0 fields")
    env.expect_eq(((build1 >> 24) & 0xFF, (build1 >> 16) & 0xFF, build1 & 0xFFFF),
                  (model.num_phasors, 8, model.num_records & 0xFFFF), "BUILD1 fields")

    # Reset values
    resets = {Reg.CTRL: 0, Reg.SLOT_RATE: 50, Reg.SLOT_BASE: 10**9, Reg.SLOT_PERIOD: 20_000_000,
              Reg.DEADLINE: 20_000_000, Reg.HORIZON: 100_000_000, Reg.FUTURE: 20_000_000,
              Reg.OFFNOM_TOL: 1_000_000, Reg.TICK_DIV: 480, Reg.ACK_DELAY: 1000,
              Reg.NAK_DELAY: 2000, Reg.NAK_BACKOFF: 16000, Reg.GIVEUP: 8, Reg.MTU: 1500,
              Reg.LEAD_RECORDS: 4, Reg.PHC_INC_NS: 2, Reg.PHC_INC_FRAC: 0x15555555,
              Reg.HTX_STATUS: 0x4000, Reg.STREAMS_ON: 0, Reg.SLOT_SPAN: 0,
              Reg.KEY_STATUS: 0}
    for reg, value in resets.items():
        env.expect_eq(env.read(reg), (value, 0), f"reset value of {reg:#06x}")

    # Errors: read-only, unmapped, unaligned, partial strobes
    env.write(Reg.ID, 0x12345678, expect_err=1)
    env.expect_eq(env.read(Reg.ID), (bm.BLOCK_ID, 0), "ID unchanged after write")
    env.expect_eq(env.read(0x0FF0), (0, 1), "unmapped read")
    env.write(0x0FF0, 1, expect_err=1)
    env.expect_eq(env.read(Reg.IP4 + 2)[1], 1, "unaligned read")
    err = env.bridge.apb_write(Reg.IP4, 0xDEADBEEF, strobe=0x3)
    env.expect_eq(err, 1, "partial strobe write PSLVERR")
    env.expect_eq(env.read(Reg.IP4), (0, 0), "partial strobe write changed nothing")
    env.write(Reg.STREAM_SEL, model.num_streams, expect_err=1)
    env.write(Reg.PHC_CMD, PHC_SET | PHC_ADD, expect_err=1)

    # Read back what bring-up writes
    bench.network()
    env.expect_eq(env.read(Reg.IP4), (0x0A000064, 0), "IP4 readback")
    env.expect_eq(env.read(Reg.UDP_PORT), (4713, 0), "UDP port readback")
    bench.slots()
    recip, period_ns, period_frac = bm.derived_slot_registers(bench.rate, bench.base_ns)
    for reg, value in ((Reg.SLOT_RATE, bench.rate), (Reg.SLOT_RECIP, recip),
                       (Reg.SLOT_PERIOD, period_ns), (Reg.DEADLINE, bench.deadline_ns)):
        env.expect_eq(env.read(reg), (value, 0), f"slot register {reg:#06x} readback")
    bench.destinations()
    center = bench.centers[1]
    env.expect_eq(env.read(Reg.dest(1, Reg.DEST_STREAMS))[0],
                  (center.settled_stream << 16) | center.rt_stream, "dest 1 streams readback")
    env.expect_eq(env.read(Reg.dest(0, Reg.DEST_CTRL))[0], 0x5, "dest 0 control readback")
    last = model.num_streams - 1
    env.write(Reg.STREAM_SEL, last)
    env.expect_eq(env.read(Reg.STREAM_CTRL)[0], 0x2, f"stream {last} disabled and drained")
    bench.enable_streams()
    env.expect_eq(env.read(Reg.STREAMS_ON)[0], bench.stream_count, "STREAMS_ON")
    env.write(Reg.STREAM_SEL, 3)
    env.write(Reg.STREAM_CTRL, 1)
    wrong = []
    for stream in range(model.num_streams):
        env.write(Reg.STREAM_SEL, stream)
        value, err = env.read(Reg.STREAM_CTRL)
        if (value, err) != (model.stream_state(stream), 0):
            wrong.append((stream, value, err))
    env.expect_eq(wrong[:4], [], f"STREAM_CTRL of all {model.num_streams} streams "
                                 f"({bench.stream_count} enabled)")

    # Epoch and the aligner enable
    env.expect_eq(env.read(Reg.STATUS)[0] & 0x10, 0, "EPOCH_VALID clear after reset")
    env.write(Reg.EPOCH, 0x55)
    env.expect_eq(env.read(Reg.EPOCH), (0x55, 0), "epoch readback")
    env.expect_eq(env.read(Reg.STATUS)[0] & 0x10, 0x10, "EPOCH_VALID set")
    bench.set_phc()
    env.expect_eq(bench.control(), 0, "aligner enable accepted")
    env.expect_eq(env.read(Reg.CTRL)[0], (CTRL_CLEAR if bench.clear else 0) | CTRL_ALIGN | CTRL_TX,
                  "control readback")
    env.expect_eq(env.read(Reg.SLOT_SPAN)[0], model.span(), "SLOT_SPAN loaded")
    env.write(Reg.DEADLINE, 5_000, expect_err=1)

    # PHC snapshot against the calibrated clock
    env.write(Reg.PHC_CMD, PHC_SNAPSHOT)
    taken = bench.phc.at(env.bridge.cycle_of_last_access)
    sec_lo, _ = env.read(Reg.PHC_SEC_LO)
    ns, _ = env.read(Reg.PHC_NS)
    error = sec_lo * bm.NS_PER_SEC + ns - taken
    env.check(abs(error) <= 8, f"PHC snapshot error {float(error):.1f} ns")
    status, _ = env.read(Reg.STATUS)
    env.check(status & 0x8, "PHC_STEP set by the set command")
    env.write(Reg.STATUS, 0x8)
    env.expect_eq(env.read(Reg.STATUS)[0] & 0x8, 0, "PHC_STEP cleared by W1C")

    # Interrupt from the PPS capture source
    env.write(Reg.IRQ_ENABLE, 1 << bm.IRQ_BITS["pps"])
    env.write(Reg.PPS_CTRL, 0x3)
    env.expect_eq(env.read(Reg.IRQ_ENABLE), (1 << bm.IRQ_BITS["pps"], 0), "IRQ_ENABLE readback")


def test_align_hold(env):
    """Records from every stream for eight slots, some missing, so the last
    value is held; every record is checked against the model."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    missing = {first + 2: {3, 7}, first + 3: {3}, first + 5: set(range(8)), first + 6: {0, 15}}
    for slot in range(first, first + 8):
        present = [s for s in range(len(bench.stations)) if s not in missing.get(slot, set())]
        bench.send_slot(slot, present)
    bench.end_slot(first + 8)
    bench.compare()
    bench.check_counters(["sb_held", "sb_nodata", "al_records", "al_rt_close", "rxt_accept",
                          "cr_data", "ob_segments"])
    bench.check_traffic_counters()


def test_align_restart(env):
    """ALIGN_EN cleared while records wait for their settled close, then set
    again: the held records are released, the anchors kept from before the
    restart feed the first substitutes, and the block runs on. Three rounds,
    so records that leaked would run the store short."""
    bench = Bench(env)
    bench.bring_up()
    for restart in range(3):
        first = bench.first_slot() + 1
        mapping = bench.mapping()
        for slot in range(first, first + 3):
            bench.send_slot(slot)
        bench.end_slot(first + 2)
        held = mapping.slot_time(first + 2) + bench.horizon_ns
        env.check(bench.now_ns() < held, f"restart {restart}: records still wait for settlement")
        bench.control(align=False)
        bench.advance_ns(held + 2 * mapping.period)
        bench.control()

        # Streams 2 and 5 send nothing at first, so their substitutes come
        # from records placed before the restart
        first = bench.first_slot() + 1
        missing = {first: {2, 5}, first + 1: {5}}
        for slot in range(first, first + 3):
            bench.send_slot(slot, [s for s in range(len(bench.stations))
                                   if s not in missing.get(slot, set())])
        bench.end_slot(first + 2)
    bench.compare()
    bench.check_counters(["al_records", "al_rt_close", "sb_held", "sb_extrap", "sb_nodata",
                          "al_past", "al_future", "rxt_accept", "rxt_no_records"])


def test_ingress_ip(env):
    """Stations over IPv4, IPv6 and with a VLAN tag all land in the frame."""
    bench = Bench(env)
    bench.bring_up()
    for station in bench.stations:
        station.ipv6 = station.stream % 3 == 1
        station.vlan = 100 + station.stream if station.stream % 3 == 2 else None
    first = bench.first_slot() + 1
    for slot in range(first, first + 3):
        bench.send_slot(slot)
    bench.end_slot(first + 3)
    bench.compare()
    bench.check_counters(["rxt_accept", "rx_ip4_csum", "rx_udp_csum", "rx_malformed"])
    bench.check_traffic_counters()


def test_checksums(env):
    """Bad IPv4 header and UDP checksums: the packet is dropped and counted."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    bench.send_slot(first)
    slot = first + 1
    bench.advance_ns(bench.mapping().slot_time(slot) + 1_000)
    for station in bench.stations:
        record = bench.slot_record(station, slot)
        if station.stream % 4 == 1:
            bench.send_record(station, record, bad_ip=True)
            bench.model.count("rx_ip4_csum")
        elif station.stream % 4 == 2:
            station.ipv6 = station.stream % 8 == 2
            bench.send_record(station, record, bad_udp=True)
            bench.model.count("rx_udp_csum")
        else:
            bench.send_record(station, record)
    bench.end_slot(first + 2)
    bench.compare()
    bench.check_counters(["rx_ip4_csum", "rx_udp_csum", "rxt_accept"])
    bench.check_traffic_counters()


def test_mac_errors(env):
    """A frame with tuser set on its last beat is never delivered."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    bench.send_slot(first)
    slot = first + 1
    bench.advance_ns(bench.mapping().slot_time(slot) + 1_000)
    for station in bench.stations:
        record = bench.slot_record(station, slot)
        if station.stream % 2:
            bench.send_record(station, record, err=True)
            bench.model.count("rx_mac_error")
        else:
            bench.send_record(station, record)
    bench.end_slot(first + 2)
    bench.compare()
    bench.check_counters(["rx_mac_error", "rxt_accept"])
    bench.check_traffic_counters()


def test_clear_refused(env):
    """Clear packets are refused while clear mode is off, and pass once it
    is on. The block's own packets turn clear with the mode."""
    bench = Bench(env, clear=False)
    bench.bring_up(clear=True)
    first = bench.first_slot() + 1
    bench.send_slot(first)
    bench.send_slot(first + 1)

    # The mode is read for each copy as it is sealed, so switch once the frame has left
    bench.advance_ns(bench.mapping().slot_time(first + 1) + bench.deadline_ns + 8_000)
    bench.clear = True
    bench.control()
    bench.send_slot(first + 3)
    bench.end_slot(first + 4)
    bench.compare()
    bench.check_counters(["cr_clear_refused", "rxt_accept", "cr_data"])


def test_sealed(env):
    """Clear-text mode takes sealed packets beside clear ones. A sealed
    packet in a phase with no key is refused, and so is one sealed with a
    key the block does not hold."""
    bench = Bench(env, clear=True)
    bench.bring_up()
    bench.program_key(bench.model.num_streams + 2, 0, bytes(range(32)), expect_err=1,
                      wait=False)
    for index in (3, 4, 5, 6):
        bench.stations[index].clear = False
    bench.stations[5].phase = 1
    bench.stations[5].keys.load(1, bench.new_key(5, 1))
    bench.stations[6].keys.load(0, bench.new_key(6, 0))
    first = bench.first_slot() + 1
    for slot in range(first, first + 3):
        bench.send_slot(slot)
    bench.end_slot(first + 2)
    bench.compare()
    bench.check_counters(["cr_no_key", "cr_auth_fail", "cr_data", "rxt_accept"])


def test_host_rx(env):
    """Host and PTP frames reach the host queue with their ingress stamps."""
    bench = Bench(env)
    bench.network()
    bench.set_phc()
    env.write(Reg.IRQ_ENABLE, 1 << bm.IRQ_BITS["host_rx"])
    sent = []
    for index in range(6):
        ptp = index % 2 == 1
        frame = host_frame(bench, 60 + 37 * index, ptp=ptp, index=index, udp=index == 5)
        env.wait(200 + 50 * index)
        bench.bridge.rx(frame)
        sent.append((frame, bench.phc.at(env.bridge.cycle), ptp))
    env.wait(3000)
    env.check(any(level for level, _ in env.bridge.irq), "host receive interrupt raised")
    for index, (frame, stamp, ptp) in enumerate(sent):
        got = read_host_frame(env)
        if not env.check(got is not None, f"host frame {index} queued"):
            break
        data, observed, ptp_flag = got
        env.expect_eq(data, frame, f"host frame {index} contents")
        env.expect_eq(ptp_flag, ptp, f"host frame {index} PTP flag")
        # The first beat is presented at the next MAC edge and sampled one edge later
        error = observed - stamp
        env.check(-10 <= error <= 23, f"host frame {index} ingress stamp error {float(error):.1f} ns")
        env.log(f"host frame {index} ingress stamp error {float(error):.1f} ns")
    env.expect_eq(env.read(Reg.HRX_STATUS), (0, 0), "host queue empty")
    bench.model.count("rx_host", 3)
    bench.model.count("rx_ptp", 3)
    bench.check_counters(["rx_host", "rx_ptp"])


def test_host_tx(env):
    """Frames from the host transmit queue leave the port unchanged, and
    PTP event messages leave an egress stamp."""
    bench = Bench(env)
    bench.network()
    bench.set_phc()
    frames = [host_frame(bench, 64 + 40 * i, ptp=i % 2 == 0, index=i, udp=i == 2)
              for i in range(4)]
    start = len(env.bridge.tx)
    for number, frame in enumerate(frames):
        queue_host_frame(env, frame, ptp=number % 2 == 0)
    env.wait(4000)
    sent = [(cycle, frame) for cycle, frame, abort in env.bridge.tx[start:] if not abort]
    env.expect_eq(len(sent), len(frames), "host frames on the wire")
    for number, ((_, got), want) in enumerate(zip(sent, frames)):
        env.check(got == want, f"host frame {number} on the wire: {got[:32].hex()}... "
                               f"expected {want[:32].hex()}...")
    for number, (cycle, frame) in enumerate(sent):
        offset = {b"\x88\xf7": 14, b"\x08\x00": 42}.get(frame[12:14])
        if offset is None:
            continue
        status, _ = env.read(Reg.ETS_STATUS)
        if not env.check(status & 1, f"egress stamp {number} present"):
            continue
        info, _ = env.read(Reg.ETS_INFO)
        sec_lo, _ = env.read(Reg.ETS_SEC_LO)
        ns, _ = env.read(Reg.ETS_NS)
        env.write(Reg.ETS_POP, 1)
        env.expect_eq(info & 0xFFFF, int.from_bytes(frame[offset + 30:offset + 32], "big"),
                      f"egress stamp {number} sequence ID")
        env.expect_eq((info >> 16) & 0xF, frame[offset] & 0xF, f"egress stamp {number} message type")
        error = sec_lo * bm.NS_PER_SEC + ns - bench.phc.at(cycle)
        env.check(-12 <= error <= 12, f"egress stamp {number} error {float(error):.1f} ns")
        env.log(f"egress stamp {number} error {float(error):.1f} ns")
    env.expect_eq(env.read(Reg.ETS_STATUS)[0] & 1, 0, "egress stamps all read")
    bench.model.count("tx_host", 2)
    bench.model.count("tx_ptp", 2)
    bench.check_counters(["tx_host", "tx_ptp"])


def run_rate(env, bench, rate, slots_each):
    """One rate: reprogram, enable, then records at exact, tolerated and
    off-nominal times, across the end of a base period, until every slot
    with records has passed its horizon. Returns the slots closed before
    the first one with records."""
    period = Fraction(bench.base_ns, rate)

    # Every spread-th station sends in each slot, so that a slot's records
    # take at most half a period on the port
    spread = 1
    ingress_ns = 0
    if ALL_STREAMS:
        spread = math.ceil(len(bench.stations) * RECORD_PACKET_NS / (period / 2))
        ingress_ns = -(-len(bench.stations) // spread) * RECORD_PACKET_NS
    bench.deadline_ns = int(period / 2) + 6_000 + ingress_ns
    bench.horizon_ns = bench.deadline_ns + int(2 * period)
    bench.future_ns = int(period)
    bench.offnom_ns = int(period / 8)
    bench.slots(rate=rate)
    if ALL_STREAMS:
        step_before_boundary(env, bench, period)
    bench.control()
    mapping = bench.mapping()

    # Start two slots before the end of a base period
    now = int(bench.now_ns())
    first = mapping.slot_of((now // bench.base_ns + 1) * bench.base_ns) - 2
    while first <= bench.first_slot():
        first += rate
    skip = range(bench.first_slot(), first)
    cases = [Fraction(text) for text in json.loads((CASES / "slot_offsets.json").read_text())]
    for k, slot in enumerate(range(first, first + slots_each)):
        bench.advance_ns(mapping.slot_time(slot) + period / 2 + 100)
        for station in bench.stations:
            if (station.stream + k) % spread:
                continue
            offset = int(cases[(station.stream + k) % len(cases)] * period)
            bench.send_record(station, bench.slot_record(station, slot, offset_ns=offset))

    # No stale entry may be left in the ring at the next restart
    bench.advance_ns(mapping.slot_time(first + slots_each - 1) + bench.horizon_ns + 1_000)
    return skip


def finish_rate(env, bench, skip):
    """Stop the aligner, let the last frames leave, compare the phase."""
    bench.control(align=False)
    env.wait(10_000 + (120 * bench.stream_count if ALL_STREAMS else 0))
    bench.compare(skip_slots=skip)
    bench.capture_start = sum(1 for _, _, abort in env.bridge.tx if not abort)
    bench.expected = {}


def test_slot_map(env, slots_each=3):
    """Slot mapping at every rate through the scaled base length, including
    periods that are not whole ns and the ends of each base period. Only
    the primary is enabled, since two copies at 240 slots per ms would
    need more than the port. Over all streams the base is 20 ms, a slot
    carries records of some of the streams, and the stations' acks and
    arrival watchdogs are set out of reach, because most streams send only
    now and then."""
    shape = traffic_shape(env)
    shape.pop("deadline_ns", None)
    bench = Bench(env, dests=(True, False), **shape)
    bench.network()
    bench.set_phc()
    bench.destinations()
    bench.enable_streams()
    if ALL_STREAMS:
        env.write(Reg.ACK_DELAY, 0xFFFFFF)
        env.write(Reg.ARRIVAL_ALLOW, 0xFFFFFF)
    env.write(Reg.EPOCH, 0x10)
    for rate in (10, 25, 50, 60, 120, 240):
        env.log(f"rate {rate} per {bench.base_ns} ns")
        skip = run_rate(env, bench, rate, slots_each)
        finish_rate(env, bench, skip)
    bench.check_counters(["al_offnom", "al_records", "al_future", "al_past"])


def test_slot_map_full(env):
    test_slot_map(env, slots_each=8)


def test_slot_map_all(env):
    """slot_map at 512 streams with every stream enabled, in the long set.
    It is the same test as slot_map where BPDC_ALL_STREAMS is not set."""
    test_slot_map(env)


def test_ptp_time(env):
    """Alignment at PTP times of today and past 2^32 seconds, where slot
    numbers wrap their 16 bits and records carry only the low 32 bits of
    their seconds."""
    bench = Bench(env)
    bench.network()
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    for sec in PTP_TIMES:
        env.log(f"PHC at {sec} s")
        bench.set_phc(sec)
        env.write(Reg.PHC_CMD, PHC_SNAPSHOT)
        taken = bench.phc.at(env.bridge.cycle_of_last_access)
        sec_hi, _ = env.read(Reg.PHC_SEC_HI)
        sec_lo, _ = env.read(Reg.PHC_SEC_LO)
        ns, _ = env.read(Reg.PHC_NS)
        error = ((sec_hi << 32) | sec_lo) * bm.NS_PER_SEC + ns - taken
        env.check(abs(error) <= 8, f"PHC snapshot at {sec} s: read {(sec_hi << 32) | sec_lo} s "
                                   f"{ns} ns, expected {float(taken) / 1e9:.9f} s")
        bench.control()
        first = bench.first_slot() + 1
        for slot in range(first, first + 3):
            bench.send_slot(slot, [s for s in range(len(bench.stations)) if (s + slot) % 5])
        bench.advance_ns(bench.mapping().slot_time(first + 2) + bench.horizon_ns + 1_000)
        finish_rate(env, bench, ())
    bench.check_counters(["al_records", "al_past", "al_future", "sb_held"])


def test_late_past(env):
    """A record after its real-time deadline is late; one past the horizon
    is counted and dropped, and so is one too far in the future."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.send_slot(first)
    bench.send_slot(first + 1, streams=range(1, len(bench.stations)))
    bench.advance_ns(mapping.slot_time(first + 1) + bench.deadline_ns + 2_000)
    bench.send_record(bench.stations[0], bench.slot_record(bench.stations[0], first + 1))
    bench.send_slot(first + 2, streams=range(2, len(bench.stations)))
    bench.advance_ns(mapping.slot_time(first + 2) + bench.horizon_ns + 2_000)
    bench.send_record(bench.stations[1], bench.slot_record(bench.stations[1], first + 2))
    future = bench.slot_record(bench.stations[2], first + 10)
    bench.send_record(bench.stations[2], future)
    bench.end_slot(first + 5)
    bench.compare()
    bench.check_counters(["al_late", "al_past", "al_future", "al_records"])


def test_duplicates(env):
    """The same packet twice is a transport duplicate; a second record for
    a filled slot under a new sequence is an aligner duplicate."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    bench.send_slot(first)
    station = bench.stations[5]
    station.transmit(station.sent[(station.next_seq - 1) & 0xFFFFFFFF])
    bench.send_record(station, bench.slot_record(station, first, offset_ns=100, seed=9))
    bench.send_slot(first + 1)
    bench.end_slot(first + 2)
    bench.compare()
    bench.check_counters(["rxt_duplicate", "al_duplicate", "rxt_accept"])


def test_stream_drain(env):
    """A stream disabled in traffic drains; enabling it early is refused;
    once drained it is enabled again and resynchronizes."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.send_slot(first)

    # Disable once the records are in and before the slot closes
    bench.advance_ns(mapping.slot_time(first) + 6_000)
    env.write(Reg.STREAM_SEL, 4)
    env.write(Reg.STREAM_CTRL, 0)
    env.expect_eq(env.read(Reg.STREAM_CTRL)[0], bench.model.stream_state(4), "stream 4 draining")
    env.write(Reg.STREAM_CTRL, 1, expect_err=1)
    bench.send_slot(first + 1)
    bench.advance_ns(mapping.slot_time(first + 1) + bench.horizon_ns + mapping.period)
    env.expect_eq(env.read(Reg.STREAM_CTRL)[0], bench.model.stream_state(4), "stream 4 drained")
    env.write(Reg.STREAM_CTRL, 1)
    bench.stations[4].epoch += 7
    bench.stations[4].next_seq = 0x4000
    slot = bench.model.rt_next + 1
    bench.send_slot(slot)
    bench.end_slot(slot + 1)
    bench.compare()
    bench.check_counters(["rxt_disabled", "al_drain_drop", "rxt_accept"])


def test_slot_rules(env):
    """Writes that break a slot rule complete with PSLVERR and change nothing."""
    bench = Bench(env)
    model = env.model
    bench.network()
    bench.set_phc()
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 1)
    period = bench.base_ns // bench.rate

    # Span of 32 or more, and a period of zero
    env.write(Reg.HORIZON, 32 * period - bench.future_ns)
    bench.control(expect_err=1)
    env.expect_eq(env.read(Reg.CTRL)[0] & CTRL_ALIGN, 0, "aligner stays off")
    env.expect_eq(env.read(Reg.SLOT_SPAN)[0], 0, "SLOT_SPAN unchanged")
    env.write(Reg.HORIZON, bench.horizon_ns)
    env.write(Reg.SLOT_PERIOD, 0)
    bench.control(expect_err=1)
    env.write(Reg.SLOT_PERIOD, period)

    # Horizon one below the real-time deadline, then at it
    env.write(Reg.HORIZON, bench.deadline_ns - 1)
    bench.control(expect_err=1)
    env.expect_eq(env.read(Reg.CTRL)[0] & CTRL_ALIGN, 0, "aligner stays off, horizon below deadline")
    env.expect_eq(env.read(Reg.SLOT_SPAN)[0], 0, "SLOT_SPAN unchanged, horizon below deadline")
    env.write(Reg.HORIZON, bench.deadline_ns)
    bench.control()
    env.expect_eq(env.read(Reg.SLOT_SPAN)[0], model.span(), "SLOT_SPAN, horizon at the deadline")
    bench.control(align=False)
    env.write(Reg.HORIZON, bench.horizon_ns)

    # Span not below the window
    if model.window < 32:
        env.write(Reg.HORIZON, model.window * period - bench.future_ns)
        bench.control(expect_err=1)

    # Streams times (span + 2) above the record store
    span = min(31, model.window - 1)
    env.write(Reg.HORIZON, span * period - bench.future_ns)
    needed = model.num_records // (span + 2) + 1
    if needed <= model.num_streams:
        bench.enable_streams(needed - bench.stream_count, first=bench.stream_count)
        bench.control(expect_err=1)
        env.write(Reg.STREAM_SEL, needed - 1)
        env.write(Reg.STREAM_CTRL, 0)
        bench.control()
        env.expect_eq(env.read(Reg.SLOT_SPAN)[0], span, "SLOT_SPAN at the largest legal span")
        env.write(Reg.STREAM_CTRL, 1, expect_err=1)
        bench.control(align=False)
        for index in range(bench.stream_count, needed - 1):
            env.write(Reg.STREAM_SEL, index)
            env.write(Reg.STREAM_CTRL, 0)

    # A legal configuration, then shaping writes while it runs
    env.write(Reg.HORIZON, bench.horizon_ns)
    bench.control()
    for reg in (Reg.DEADLINE, Reg.SLOT_RATE, Reg.SLOT_RECIP, Reg.OFFNOM_TOL):
        env.write(reg, 5_000, expect_err=1)
    env.expect_eq(env.read(Reg.DEADLINE)[0], bench.deadline_ns, "deadline unchanged")


def test_dest_ip6(env):
    """An IPv6 primary and an IPv4 backup get the same frames, and then the
    other way round."""
    bench = Bench(env, dest_ipv6=(True, False))
    bench.bring_up()
    first = bench.first_slot() + 1
    bench.send_slot(first)
    bench.send_slot(first + 1)
    for center in bench.centers:
        center.ipv6 = not center.ipv6
        bench.program_destination(center, True)
    bench.send_slot(first + 3)
    bench.end_slot(first + 4)
    bench.compare()


def test_backpressure(env):
    """Random and long MAC stalls: frames stay intact and complete."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    env.bridge.tready("random", 50)
    for slot in range(first, first + 3):
        bench.send_slot(slot)
    env.bridge.tready("stall", 300)
    bench.send_slot(first + 3)
    env.bridge.tready("always")
    bench.end_slot(first + 4)
    bench.compare()


def test_reset_core(env):
    """Core reset in mid-traffic with an APB read queued in it, which
    completes in the first cycle after; then a fresh bring-up."""
    bench = Bench(env, **traffic_shape(env))
    bench.bring_up()
    first = bench.first_slot() + 1
    bench.send_slot(first)
    # The reset lands while the primary's lead is on the wire
    env.bridge.tready("random", 30)
    bench.advance_ns(bench.mapping().slot_time(first + 1) + bench.deadline_ns + 700)
    env.bridge.reset("core", 40)
    value, err = env.read(Reg.ID)
    env.expect_eq((value, err), (bm.BLOCK_ID, 0), "read set up during core reset")
    env.expect_eq(env.read(Reg.CTRL), (0, 0), "CTRL cleared by core reset")

    # A second reset, with the setup cycle of a read in the first cycle after it
    env.bridge.reset("core", 20)
    env.wait(20)
    value, err = env.read(Reg.ID)
    env.expect_eq((value, err), (bm.BLOCK_ID, 0), "read set up in the first cycle after reset")

    # A third, with a frame that starts while it lasts: dropped whole and counted
    env.bridge.reset("core", 400)
    env.wait(100)
    env.bridge.rx(host_frame(bench, 64, index=7))
    env.wait(600)
    env.expect_eq(env.read(Reg.CNT_BASE + 4 * bm.COUNTER_INDEX["rx_fifo_drop"]), (1, 0),
                  "counter rx_fifo_drop after a frame during core reset")
    env.expect_eq(read_host_frame(env), None, "frame during core reset not queued")
    env.bridge.tready("always")
    env.wait(200)
    aborted = [f for _, f, abort in env.bridge.tx if abort]
    env.log(f"{len(aborted)} frames ended with an abort beat")
    env.expect_eq(len(aborted), 1, "frame cut by the core reset ends with an abort beat")
    if aborted:
        env.expect_eq(aborted[0][-1], 0, "abort beat carries one zero byte")
    env.expect_eq(env.read(Reg.CNT_BASE + 4 * bm.COUNTER_INDEX["tx_abort"]), (1, 0),
                  "counter tx_abort after the reset")
    restart_after_core_reset(bench, epoch=0x20)
    first = bench.first_slot() + 1
    for slot in range(first, first + 2):
        bench.send_slot(slot)
    bench.end_slot(first + 2)
    bench.compare()


def test_reset_mac(env):
    """MAC reset in mid-traffic with frames queued during it: the one that
    starts in the first cycle after the reset is dropped and counted, and
    the rest arrive."""
    bench = Bench(env, **traffic_shape(env))
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.send_slot(first)
    bench.advance_ns(mapping.slot_time(first + 1) + 300)
    env.bridge.reset("mac", 30)
    env.wait(4)
    # The first of these starts in the first MAC cycle after the reset
    sacrificial = host_frame(bench, 64, index=99)
    bench.bridge.rx(sacrificial)
    for station in bench.stations:
        bench.send_record(station, bench.slot_record(station, first + 1))
    bench.send_slot(first + 2)
    bench.end_slot(first + 3)
    bench.compare()
    env.expect_eq(read_host_frame(env), None, "frame in the first cycle after MAC reset dropped")
    env.expect_eq(bench.counter("rx_reset_drop"), 1,
                  "counter rx_reset_drop after the frame in the first cycle after MAC reset")


def test_phc_step(env):
    """A forward step closes every passed slot once and in order; a
    backward step reopens nothing."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.send_slot(first)
    bench.advance_ns(mapping.slot_time(first) + bench.deadline_ns + 9_000)

    # Forward by five periods: the backlog closes back to back, so copies
    # still waiting at each following close may be dropped
    step = int(5 * mapping.period)
    before = set(bench.expected)
    env.write(Reg.PHC_SEC_HI, 0)
    env.write(Reg.PHC_SEC_LO, 0)
    env.write(Reg.PHC_NS, step)
    env.write(Reg.PHC_CMD, PHC_ADD)
    bench.phc.step(env.bridge.cycle_of_last_access + 8, step)
    bench.advance_to(env.bridge.cycle + 200)
    backlog = set(bench.expected) - before
    env.wait(20_000)

    # Backward by two periods
    back = int(2 * mapping.period)
    env.write(Reg.PHC_NS, back)
    env.write(Reg.PHC_CMD, PHC_ADD | PHC_NEGATIVE)
    bench.phc.step(env.bridge.cycle_of_last_access + 8, -back)
    slot = bench.model.rt_next + 2
    bench.send_slot(slot)
    bench.end_slot(slot + 1)

    # Lead segments in slot order, each slot once
    observed = bench.observed()
    for index in range(2):
        leads = [bench.slot_from_header(bm.SegmentHeader.unpack(p[bm.THDR_BYTES:]))
                 for _, _, h, _, p in observed[index]
                 if bm.SegmentHeader.unpack(p[bm.THDR_BYTES:]).seg_index == 0]
        env.check(leads == sorted(set(leads)), f"dest {index} slots close once, in order: {leads}")
    env.log(f"slots closed by the forward step: {sorted(backlog)}")
    bench.compare(skip_slots=backlog, exact_seq=False)
    bench.check_counters(["al_rt_close"])


def test_seq_wrap(env):
    """Sequences wrap through zero inside an open window, with reordering."""
    bench = Bench(env)
    bench.bring_up(seq=0xFFFFFFFC)
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    for slot in range(first, first + 4):
        bench.advance_ns(mapping.slot_time(slot) + 1_000)
        records = {s.stream: bench.slot_record(s, slot) for s in bench.stations}
        packets = [(s, s.packet([records[s.stream]])) for s in bench.stations]
        env.rng.shuffle(packets)
        for station, packet in packets:
            station.transmit(packet)
    # Two packets swapped across the wrap; the later one is also too far
    # ahead for the aligner
    station = bench.stations[0]
    slot = first + 4
    bench.advance_ns(mapping.slot_time(slot) + 1_000)
    late_seq = station.next_seq
    early = station.packet([bench.slot_record(station, slot)])
    later = station.packet([bench.slot_record(station, slot + 1)])
    for packet in (later, early):
        station.transmit(packet)
    env.log(f"swapped sequences {late_seq:#x} and {late_seq + 1:#x}")
    bench.end_slot(first + 5)
    bench.compare()
    bench.check_counters(["rxt_accept", "rxt_too_old", "rxt_duplicate"])


def test_epoch_change(env):
    """A station restarts with a newer epoch mid-window; its old epoch is stale."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.send_slot(first)
    bench.send_slot(first + 1)
    station = bench.stations[2]
    old_epoch = station.epoch
    station.epoch = old_epoch + 1
    station.next_seq = 5
    bench.send_slot(first + 2)
    bench.advance_ns(mapping.slot_time(first + 3) + 1_000)
    bench.send_record(station, bench.slot_record(station, first + 3))
    station.epoch = old_epoch
    bench.send_record(station, bench.slot_record(station, first + 3, offset_ns=50))
    station.epoch = old_epoch + 1
    bench.end_slot(first + 4)
    bench.compare()
    bench.check_counters(["rxt_stale", "rxt_accept"])


def test_replay(env):
    """A replayed authentic packet is rejected: inside the window as a
    duplicate, below it as too old."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    station = bench.stations[6]
    first_seq = station.next_seq
    for slot in range(first, first + 3):
        bench.send_slot(slot)
    replay = station.sent[first_seq]
    station.transmit(replay)

    # Push the first sequence out of the window, then replay it again
    bench.advance_ns(mapping.slot_time(first + 3) + 500)
    for _ in range(bench.model.window):
        bench.send_record(station, bench.slot_record(station, first + 3))
    station.transmit(replay)
    bench.end_slot(first + 4)
    bench.compare()
    bench.check_counters(["rxt_duplicate", "rxt_too_old", "al_duplicate"])


def test_epoch_half(env):
    """A packet of an epoch exactly 2^31 from the stream's, with a sequence
    1,000 ahead, as a sender that restarted twice makes of a stored packet,
    is stale and changes nothing. The station's own packets that follow are
    accepted."""
    bench = Bench(env)
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    for slot in range(first, first + 2):
        bench.send_slot(slot)
    station = bench.stations[5]
    own_epoch, own_seq = station.epoch, station.next_seq
    station.epoch = (own_epoch + (1 << 31)) & 0xFFFFFFFF
    station.next_seq = (own_seq + 1_000) & 0xFFFFFFFF
    bench.advance_ns(mapping.slot_time(first + 2) + 500)
    bench.send_record(station, bench.slot_record(station, first + 2))
    station.epoch, station.next_seq = own_epoch, own_seq
    for slot in range(first + 2, first + 4):
        bench.send_slot(slot)
    bench.end_slot(first + 4)
    bench.compare()
    bench.check_counters(["rxt_stale", "rxt_accept", "rxt_too_old"])


def test_latency(env):
    """Deadline to the first beat of each destination's lead segment, with
    acks to the stations falling due at the deadline and a host frame
    waiting for the port. Over all streams the ack delay is stretched so
    that the acks of the last records still fall due at the deadline."""
    bench = Bench(env, **traffic_shape(env))
    bench.network()
    bench.set_phc()
    env.write(Reg.TICK_DIV, 48)
    env.write(Reg.ACK_DELAY, 200 if ALL_STREAMS else 85)
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    slots = range(first, first + 6)
    for slot in slots:
        bench.send_slot(slot)
        bench.advance_ns(mapping.slot_time(slot) + bench.deadline_ns - 6_000)
        queue_host_frame(env, host_frame(bench, 1500, index=slot & 0xFF))
    bench.end_slot(slots[-1])
    acks = sum(len(s.acks) for s in bench.stations)
    env.log(f"{acks} acks sent to the stations")
    latency = []
    bench.compare(latency=latency)
    for dest, slot, cycles in latency:
        env.log(f"lead latency dest {dest} slot {slot}: {cycles} core cycles")
        env.check(0 <= cycles <= LATENCY_LIMIT, f"dest {dest} slot {slot} lead latency {cycles} cycles")
    for dest in range(2):
        values = [c for d, s, c in latency if d == dest and s in slots]
        if values:
            env.notes.append(f"dest {dest} lead latency {min(values)} to {max(values)} core cycles")
    env.expect_eq(len([1 for _, s, _ in latency if s in slots]), 2 * len(slots),
                  "latency measured for every slot and destination")



PTP_ETHERTYPE = bytes.fromhex("88f7")


def wire_bound_ns(length):
    """Shortest time left to a deadline at which a queued frame of length
    bytes may still start ahead of it."""
    return (max(length, 60) + 224) * Fraction(4, 5)


def test_wire_guard_short(env):
    """PTP and host frames of 60 to 1,500 bytes queued shortly before a
    real-time deadline: one queued 100 ns before its own bound leaves ahead
    of the deadline and ends on the wire before the lead segment starts, one
    queued 20 ns after its bound waits until both lead segments have
    started, and every lead starts within the latency limit. Acks and the
    arrival watchdog are set out of reach, so the port is free when each
    frame is queued."""
    bench = Bench(env)
    bench.network()
    bench.set_phc()
    env.write(Reg.ACK_DELAY, 0xFFFFFF)
    env.write(Reg.ARRIVAL_ALLOW, 0xFFFFFF)
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    cases = [(ptp, length, fits) for ptp, length in ((True, 60), (False, 64), (False, 400),
                                                   (True, 400), (False, 1500))
             for fits in (True, False)]
    queued = []
    for number, (ptp, length, fits) in enumerate(cases):
        slot = first + number
        bench.send_slot(slot)
        if ptp:
            frame = host_frame(bench, 0, ptp=True, index=0x40 + number)
            frame += bytes(k & 0xFF for k in range(length - len(frame)))
        else:
            frame = host_frame(bench, length, index=0x40 + number)
        padded = frame + bytes(-len(frame) % 4)
        for k in range(0, len(padded), 4):
            env.write(Reg.HTX_DATA, int.from_bytes(padded[k:k + 4], "little"))
        deadline = mapping.slot_time(slot) + bench.deadline_ns
        lead = wire_bound_ns(len(frame)) + (100 if fits else -20)
        bench.wait_ns(deadline - lead - 2)
        env.write(Reg.HTX_SEND, len(frame) | (int(ptp) << 16))
        left = deadline - bench.phc.at(env.bridge.cycle_of_last_access)
        queued.append((slot, frame, fits, left))
        if ptp:
            bench.end_slot(slot)
            env.write(Reg.ETS_POP, 1)
    bench.end_slot(first + len(cases) - 1)

    latency = []
    bench.compare(latency=latency)
    for dest, slot, cycles in latency:
        env.check(0 <= cycles <= LATENCY_LIMIT, f"dest {dest} slot {slot} lead latency {cycles} cycles")
    env.expect_eq(len([1 for _, s, _ in latency if first <= s < first + len(cases)]),
                  2 * len(cases), "latency measured for every slot and destination")
    leads = {}
    for dest, slot, cycles in latency:
        deadline_cycle = bench.expected[slot]["deadline_cycle"]
        leads.setdefault(slot, []).append(deadline_cycle + cycles)
    sent = {bytes(frame): cycle for cycle, frame, abort in env.bridge.tx if not abort}
    for slot, frame, fits, left in queued:
        kind = "PTP" if frame[12:14] == PTP_ETHERTYPE else "host"
        where = (f"{kind} frame of {len(frame)} bytes "
                 f"queued {float(left):.0f} ns before the deadline of slot {slot} "
                 f"(bound {float(wire_bound_ns(len(frame))):.0f} ns)")
        cycle = sent.get(bytes(frame))
        if not env.check(cycle is not None and slot in leads, f"{where}: sent"):
            continue
        deadline_cycle = bench.expected[slot]["deadline_cycle"]
        end = bench.phc.at(cycle) + (len(frame) + 24) * Fraction(4, 5)
        env.log(f"{where}: first beat {cycle - deadline_cycle:+d} cycles from the deadline")
        if fits:
            if env.check(cycle < deadline_cycle, f"{where}: starts ahead of the deadline"):
                env.check(end <= bench.phc.at(min(leads[slot])),
                          f"{where}: off the wire before the lead starts")
        else:
            env.check(cycle > max(leads[slot]), f"{where}: starts after both leads")
    env.notes.append(f"{len(queued)} short frames around their wire bound, lead latency "
                     f"{min(c for _, _, c in latency)} to {max(c for _, _, c in latency)} cycles")

def test_nak_resend(env):
    """A lost packet is NAKed by the block and resent by its station in time
    for the real-time deadline."""
    bench = Bench(env, deadline_ns=15_000, horizon_ns=40_000, future_ns=30_000)
    bench.network()
    bench.set_phc()
    env.write(Reg.TICK_DIV, 48)
    env.write(Reg.NAK_DELAY, 20)
    env.write(Reg.ACK_DELAY, 30)
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    bench.send_slot(first)

    # The packet of the next slot is lost, the one after arrives early
    station = bench.stations[9]
    bench.advance_ns(mapping.slot_time(first + 1) + 500)
    lost_record = bench.slot_record(station, first + 1)
    lost = station.packet([lost_record])
    lost_seq = bm.TransportHeader.unpack(lost).seq
    bench.send_record(station, bench.slot_record(station, first + 2))
    bench.advance_ns(mapping.slot_time(first + 1) + 8_000)
    env.check(station.naks, "block sent a NAK for the lost sequence")
    if station.naks:
        header = station.naks[0][1]
        env.check(lost_seq in header.sequences(), f"NAK lists sequence {lost_seq}")
        env.expect_eq(header.flags & ~bm.FLAG_TAIL, bench.model.seal_key(9, 0)[0], "NAK flags")
        env.expect_eq(header.ack_high, lost_seq + 1, "NAK ack high")
    env.check(lost_seq in station.resent, "station resent the lost sequence")
    bench.send_slot(first + 2, streams=[s for s in range(len(bench.stations)) if s != 9])
    bench.end_slot(first + 2)
    bench.compare()
    env.check(station.acks, "block acknowledged the station")


def test_lossy(env):
    """Stations behind a channel that drops, duplicates and reorders, with
    their own resends on NAK; every real-time record is checked."""
    bench = Bench(env, deadline_ns=15_000, horizon_ns=40_000)
    bench.network()
    bench.set_phc()
    env.write(Reg.TICK_DIV, 48)
    env.write(Reg.NAK_DELAY, 20)
    env.write(Reg.ACK_DELAY, 30)
    bench.slots()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    bench.control()
    channel = bp.Channel(env.rng, loss=0.08, duplicate=0.05, reorder=0.3)
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    for slot in range(first, first + 8):
        bench.advance_ns(mapping.slot_time(slot) + 1_000)
        for station in bench.stations:
            station.send([bench.slot_record(station, slot)], channel=channel)
        channel.flush()
    bench.end_slot(first + 8)
    resent = sum(len(s.resent) for s in bench.stations)
    env.log(f"{len(channel.lost)} packets lost, {resent} resent on NAK")
    env.check(resent > 0, "losses were recovered by resends")
    bench.compare()
    bench.check_counters(["rxt_accept", "rxt_duplicate", "al_late", "sb_held"])
    bench.check_traffic_counters()


def test_line_rate(env):
    """One-record packets back to back at 10 Gb/s over every stream, with a
    burst of minimum control packets. Only the real-time stream to the
    primary is enabled, since four copies at this rate need twice the port."""
    streams = env.model.num_streams
    bench = Bench(env, streams=streams, dests=(True, False), rate=10,
                  deadline_ns=110_000, horizon_ns=250_000, future_ns=20_000, offnom_ns=5_000)
    bench.bring_up()
    env.notes.append("outputs enabled: real-time stream to the primary only")
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    sent = 0
    for slot in range(first, first + 2):
        bench.advance_ns(mapping.slot_time(slot) + 500)
        for station in bench.stations:
            bench.send_record(station, bench.slot_record(station, slot))
            sent += 1
        for k in range(32):
            center = bench.centers[0]
            center.transmit(center.control(ack_epoch=1, ack_high=slot * 32 + k))
    # A frame of 512 records takes about 56 us on the wire
    bench.end_slot(first + 1, extra_ns=60_000)
    bench.compare()
    env.notes.append(f"{sent} one-record packets and 64 control packets at line rate, "
                     f"{'clear' if bench.clear else 'sealed'}")
    bench.check_counters(["rx_fifo_drop", "cr_hold_full", "rxt_accept", "rxt_no_records",
                          "cr_data", "cr_control", "cr_auth_fail", "tt_ctl_replay"])


def collect_tests():
    """Tests of this module and of every bpdc_tests_*.py beside it. A name
    defined twice is refused."""
    modules = [sys.modules[__name__]]
    for path in sorted(pathlib.Path(__file__).resolve().parent.glob("bpdc_tests_*.py")):
        modules.append(importlib.import_module(path.stem))
    tests = {}
    for module in modules:
        for name, function in vars(module).items():
            if name.startswith("test_") and callable(function):
                if tests.get(name[5:], function) is not function:
                    raise RuntimeError(f"test {name[5:]} defined twice")
                tests[name[5:]] = function
    return tests


def run(env, name):
    collect_tests()[name](env)
