#!/usr/bin/env python3
# =============================================================================
# bpdc_peer.py : test director and network peers
# =============================================================================

import argparse
import importlib
import os
import pathlib
import queue
import random
import subprocess
import sys
import threading
import traceback

from scapy.layers.inet import IP, UDP
from scapy.layers.inet6 import IPv6
from scapy.layers.l2 import Dot1Q, Ether
from scapy.packet import Raw

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent / "tests"))

import bpdc_model as bm  # noqa: E402


# =============================================================================
# Bridge to the testbench
# =============================================================================

class TestbenchGone(Exception):
    pass


class Bridge:
    """Line protocol of the DPI-C bridge, with a reader thread so that
    frames sent by the testbench never block it."""

    def __init__(self):
        read_fd, write_fd = (int(x) for x in os.environ["BPDC_BRIDGE_FDS"].split(","))
        self.down = os.fdopen(write_fd, "w", buffering=1)
        self.up = os.fdopen(read_fd, "r")
        self.lines = queue.Queue()
        self.cycle = 0
        self.cycle_of_last_access = 0
        self.rx_frames = 0
        self.rx_ends = []
        self.rx_waiters = {}
        self.tx = []
        self.tx_last = []
        self.tx_shown = []
        self.irq = []
        self.pps = []
        self.tx_listeners = []
        self.closed = False
        threading.Thread(target=self._reader, daemon=True).start()

    def _reader(self):
        for line in self.up:
            self.lines.put(line.rstrip("\n"))
        self.lines.put(None)

    def _send(self, text):
        if self.closed:
            raise TestbenchGone()
        self.down.write(text + "\n")

    def _expect(self, word):
        while True:
            line = self.lines.get()
            if line is None:
                self.closed = True
                raise TestbenchGone()
            parts = line.split()
            if parts[0] == "TX":
                frame = b"" if parts[2] == "-" else bytes.fromhex(parts[2])
                item = (int(parts[1]), frame, int(parts[3]))
                self.cycle = max(self.cycle, item[0])
                self.tx.append(item)
                self.tx_last.append(int(parts[4]) if len(parts) > 4 else item[0])
                self.tx_shown.append(int(parts[5]) if len(parts) > 5 else self.tx_last[-1])
                for listener in list(self.tx_listeners):
                    listener(*item)
            elif parts[0] == "IRQ":
                self.irq.append((int(parts[2]), int(parts[1])))
            elif parts[0] == "PPS":
                self.pps.append(int(parts[1]))
            elif parts[0] == "RXEND":
                number = len(self.rx_ends)
                self.rx_ends.append((int(parts[1]), bool(int(parts[2]))))
                for waiter in self.rx_waiters.pop(number, []):
                    waiter(*self.rx_ends[number])
            elif parts[0] == word:
                return parts

    # Commands

    def wait(self, cycles):
        self._send(f"WAIT {int(cycles)}")
        self.cycle = int(self._expect("NOW")[1])
        return self.cycle

    def rx(self, frame, err=False, gap=None):
        self.rx_frames += 1
        text = f"RX {bytes(frame).hex()} {int(bool(err))}"
        if gap is not None:
            text += f" {int(gap)}"
        self._send(text)

    def when_received(self, waiter, number=None):
        """Call waiter(cycle, cut) once the port has taken the last beat of
        a queued frame, the last one queued unless number is given."""
        number = self.rx_frames - 1 if number is None else number
        if number < len(self.rx_ends):
            waiter(*self.rx_ends[number])
        else:
            self.rx_waiters.setdefault(number, []).append(waiter)

    def apb_write(self, addr, data, strobe=0xF):
        self._send(f"APBW {addr:x} {data & 0xFFFFFFFF:x} {strobe:x}")
        parts = self._expect("APBW")
        self.cycle = self.cycle_of_last_access = int(parts[3])
        return int(parts[2])

    def apb_read(self, addr):
        self._send(f"APBR {addr:x}")
        parts = self._expect("APBR")
        self.cycle = self.cycle_of_last_access = int(parts[4])
        return int(parts[2], 16), int(parts[3])

    def reset(self, which, cycles):
        self._send(f"RESET {which} {int(cycles)}")

    def reset_at_beat(self, which, cycles, beat):
        """Assert a reset once an open transmit frame has beat beats taken.
        Returns the cycle after which the reset starts, on the next edge."""
        self._send(f"RESET {which} {int(cycles)} {int(beat)}")
        self.cycle = int(self._expect("NOW")[1])
        return self.cycle

    def pps_in(self, cycles):
        """Raise pps_i for the given core cycles. Returns the first cycle in
        which it is high, counted as the PHC model counts."""
        self._send(f"PPSIN {int(cycles)}")
        self.cycle = int(self._expect("NOW")[1])
        return self.cycle + 1

    def tready(self, mode, value=0):
        self._send(f"TREADY {mode} {int(value)}" if mode != "always" else "TREADY always")

    def stall_at_beat(self, cycles, beat):
        """Hold tx_tready low for cycles MAC cycles once an open transmit
        frame has beat beats taken. Returns the cycle of the start."""
        self._send(f"TREADY stall {int(cycles)} {int(beat)}")
        self.cycle = int(self._expect("NOW")[1])
        return self.cycle

    def done(self, passed, text):
        self._send(f"DONE {'pass' if passed else 'fail'} {text}")
        self.closed = True


# =============================================================================
# Capture decode
# =============================================================================

def tshark_udp(pcap_path):
    """Frames of the egress capture as decoded by tshark: one dict per frame
    with addresses, ports, checksum status and the UDP payload."""
    fields = ["frame.number", "frame.time_epoch", "eth.src", "eth.dst", "eth.type",
              "ip.src", "ip.dst", "ip.ttl", "ip.flags.df", "ip.checksum.status",
              "ipv6.src", "ipv6.dst", "ipv6.hlim", "udp.srcport", "udp.dstport",
              "udp.checksum.status", "udp.payload", "ptp.v2.sequenceid"]
    command = ["tshark", "-r", str(pcap_path), "-o", "ip.check_checksum:TRUE",
               "-o", "udp.check_checksum:TRUE", "-T", "fields", "-E", "separator=\t",
               "-E", "occurrence=f"]
    for field in fields:
        command += ["-e", field]
    result = subprocess.run(command, capture_output=True, text=True, check=False,
                            env={**os.environ, "HOME": os.environ.get("HOME", "/tmp")})
    if result.returncode != 0:
        raise RuntimeError(f"tshark failed: {result.stderr.strip()}")
    frames = []
    for line in result.stdout.splitlines():
        values = line.split("\t")
        values += [""] * (len(fields) - len(values))
        frames.append(dict(zip(fields, values)))
    return frames


# =============================================================================
# Keys
# =============================================================================

class KeyRing:
    """Keys of one slot as a peer holds them: the current key of each phase,
    and every key a phase has held, so a packet sealed before a rekey still
    opens when it is decoded later."""

    def __init__(self):
        self.current = {}
        self.history = {0: [], 1: []}

    def load(self, phase, key):
        self.current[phase] = key
        self.history[phase].insert(0, key)

    def open(self, packet, direction=1):
        """Payload of a packet the block sent, or None if no key of its
        phase opens it. A clear packet must carry a zero tag."""
        header = bm.TransportHeader.unpack(packet)
        if header.flags & bm.FLAG_CLEAR:
            return bm.unseal(packet, key=None)[1]
        phase = int(bool(header.flags & bm.FLAG_KEY_PHASE))
        for key in self.history[phase]:
            payload = bm.unseal(packet, key=key, direction=direction)[1]
            if payload is not None:
                return payload
        return None


# =============================================================================
# Stations
# =============================================================================

class Station:
    """A PMU sender on one input stream. It keeps its own epoch and sequence,
    seals (or sends clear) and resends on NAK as the sender rules say."""

    def __init__(self, env, stream, station_id=None, ipv6=False, vlan=None, epoch=1,
                 seq=0, key=None, clear=True, phasors=None, phase=0):
        self.env = env
        self.stream = stream
        self.station_id = station_id if station_id is not None else 0x100 + stream
        self.ipv6 = ipv6
        self.vlan = vlan
        self.epoch = epoch
        self.next_seq = seq
        self.keys = KeyRing()
        if key is not None:
            self.keys.load(phase, key)
        self.phase = phase
        self.clear = clear
        self.phasors = phasors or env.model.num_phasors
        self.mac = bytes([0x02, 0x50, 0x4D, 0x55, stream >> 8, stream & 0xFF])
        self.ip4 = f"10.{16 + (stream >> 8)}.{stream & 0xFF}.1"
        self.ip6 = f"fd00:1::{stream + 1:x}"
        self.port = 40000 + stream
        self.sent = {}
        self.naks = []
        self.acks = []
        self.resent = []
        self.resend_on_nak = True
        self.wire_hook = None
        self.ctl_synced = False
        self.ctl_epoch = 0
        self.ctl_seq = 0
        self.ctl_replayed = []
        self.ctl_stale = []
        env.attach(self)

    def record(self, sec, ns, seed=0, phasors=None):
        rng = random.Random((self.stream << 40) ^ (sec << 32) ^ ns ^ seed)
        values = phasors if phasors is not None else [
            (rng.randint(-2**31, 2**31 - 1), rng.randint(-2**31, 2**31 - 1))
            for _ in range(self.phasors)]
        return bm.Record(station=self.station_id, status=rng.randrange(1 << 16), phasors=values,
                         sec=sec, ns=ns, freq=rng.randint(-500_000, 500_000),
                         rocof=rng.randint(-100_000, 100_000))

    def packet(self, records, seq=None, epoch=None, clear=None, flags_extra=0, phase=None,
               key=None):
        """One data packet, sealed in the station's phase unless clear. A
        key given here replaces the phase's own."""
        seq = self.next_seq if seq is None else seq
        epoch = self.epoch if epoch is None else epoch
        clear = self.clear if clear is None else clear
        phase = self.phase if phase is None else phase
        flags = bm.FLAG_CLEAR if clear else bm.FLAG_KEY_PHASE * phase
        header = bm.TransportHeader(ptype=bm.PTYPE_DATA, stream=self.stream,
                                    flags=flags | flags_extra, count=len(records),
                                    length=128 * len(records), epoch=epoch, seq=seq)
        payload = b"".join(r.pack() for r in records)
        key = None if clear else key or self.keys.current[phase]
        sealed = bm.seal(header, payload, key=key, direction=0)
        self.sent[seq] = sealed
        if seq == self.next_seq:
            self.next_seq = (seq + 1) & 0xFFFFFFFF
        return sealed

    def frame(self, udp_payload, bad_udp=False, bad_ip=False, dst_port=None):
        block = self.env.model.net
        ether = Ether(src=self.mac, dst=bm.mac_text(block["mac"]))
        if self.vlan is not None:
            ether = ether / Dot1Q(vlan=self.vlan)
        if self.ipv6:
            ip = IPv6(src=self.ip6, dst=block["ip6_text"], hlim=64)
        else:
            ip = IP(src=self.ip4, dst=block["ip4_text"], ttl=64, flags="DF")
        udp = UDP(sport=self.port, dport=dst_port or block["port"])
        raw = bytearray(bytes(ether / ip / udp / Raw(udp_payload)))
        return bm.corrupt(raw, bad_ip=bad_ip, bad_udp=bad_udp, vlan=self.vlan is not None,
                          ipv6=self.ipv6)

    def transmit(self, packet, err=False, bad_ip=False, bad_udp=False, gap=None):
        """Put one packet on the wire. The wire hook sees every packet that
        reaches the block intact, resends included."""
        self.env.bridge.rx(self.frame(packet, bad_ip=bad_ip, bad_udp=bad_udp), err=err, gap=gap)
        if self.wire_hook and not (err or bad_ip or bad_udp):
            self.wire_hook(self, packet)

    def send(self, records, channel=None, **kwargs):
        packet = self.packet(records)
        if channel is None:
            self.transmit(packet, **kwargs)
        else:
            channel.offer(self, packet)
        return packet

    def control_accept(self, cycle, header, payload):
        """Replay rule for an ack or NAK from the block: epoch first, then
        the control sequence within the epoch. A rejected packet is kept
        with its cycle. A packet that no key opens changes nothing."""
        if self.keys.open(payload) is None:
            return False
        if not self.ctl_synced or bm.seq_newer(header.epoch, self.ctl_epoch):
            self.ctl_synced = True
            self.ctl_epoch = header.epoch
            self.ctl_seq = header.seq
            return True
        if header.epoch != self.ctl_epoch:
            self.ctl_stale.append((cycle, header))
            return False
        if not bm.seq_newer(header.seq, self.ctl_seq):
            self.ctl_replayed.append((cycle, header))
            return False
        self.ctl_seq = header.seq
        return True

    def on_packet(self, cycle, header, payload):
        """Ack and NAK from the block. A NAK is answered at once by resending
        what it lists, and a tail NAK also resends everything after ack high
        that was sent, as the sender rules say. A replayed or stale control
        packet is discarded."""
        if header.ptype in (bm.PTYPE_ACK, bm.PTYPE_NAK) and \
                not self.control_accept(cycle, header, payload):
            return
        if header.ptype == bm.PTYPE_ACK:
            self.acks.append((cycle, header))
            return
        if header.ptype != bm.PTYPE_NAK:
            return
        self.naks.append((cycle, header))
        wanted = header.sequences()
        if header.flags & bm.FLAG_TAIL:
            wanted += [seq for seq in self.sent if bm.seq_newer(seq, header.ack_high)]
        for seq in wanted:
            if seq in self.sent and self.resend_on_nak:
                self.transmit(self.sent[seq])
                self.resent.append(seq)


# =============================================================================
# Channel
# =============================================================================

class Channel:
    """A lossy path from the stations: drops, duplicates and reorders the
    packets offered to it, and delivers them on flush. Resends on NAK go
    straight to the wire."""

    def __init__(self, rng, loss=0.0, duplicate=0.0, reorder=0.0):
        self.rng = rng
        self.loss = loss
        self.duplicate = duplicate
        self.reorder = reorder
        self.pending = []
        self.lost = []

    def offer(self, station, packet):
        if self.rng.random() < self.loss:
            self.lost.append((station.stream, bm.TransportHeader.unpack(packet).seq))
            return
        self.pending.append((station, packet))
        if self.rng.random() < self.duplicate:
            self.pending.append((station, packet))

    def flush(self):
        for k in range(len(self.pending) - 1):
            if self.rng.random() < self.reorder:
                self.pending[k], self.pending[k + 1] = self.pending[k + 1], self.pending[k]
        for station, packet in self.pending:
            station.transmit(packet)
        self.pending = []


# =============================================================================
# Control centers
# =============================================================================

class ControlCenter:
    """One destination of the block. It keeps the block's packets addressed
    to it, with the cycle of their first beat."""

    def __init__(self, env, index, ipv6=False):
        self.env = env
        self.index = index
        self.ipv6 = ipv6
        self.mac = bytes([0x02, 0x43, 0x43, 0x00, 0x00, index + 1])
        self.port = 50000 + index
        self.src_port = 4800 + index
        self.rt_stream = 0x8000 + 2 * index
        self.settled_stream = 0x8001 + 2 * index
        self.ip4 = f"10.9.0.{index + 1}"
        self.ip6 = f"fd00:9::{index + 1:x}"
        self.keys = KeyRing()
        self.phase = 0
        self.epoch = 0x100 + index
        self.ctl_seq = 0
        self.packets = []
        self.sent = []
        self.wire_hook = None
        env.attach(self)

    def on_packet(self, cycle, header, payload):
        self.packets.append((cycle, header, payload))

    def control(self, ptype=bm.PTYPE_ACK, ack_epoch=0, ack_high=0, ranges=None, seq=None,
                epoch=None, phase=None, tail=False, clear=False, key=None):
        """An ack or NAK to the block on the settled stream, sealed with the
        destination's key of the center's phase."""
        seq = self.ctl_seq if seq is None else seq
        if seq == self.ctl_seq:
            self.ctl_seq = (seq + 1) & 0xFFFFFFFF
        phase = self.phase if phase is None else phase
        flags = bm.FLAG_CLEAR if clear else bm.FLAG_KEY_PHASE * phase
        ranges = list(ranges or [])
        header = bm.TransportHeader(ptype=ptype, stream=self.settled_stream,
                                    flags=flags | (bm.FLAG_TAIL if tail else 0),
                                    count=len(ranges), length=0,
                                    epoch=self.epoch if epoch is None else epoch, seq=seq,
                                    ack_epoch=ack_epoch, ack_high=ack_high,
                                    ranges=ranges + [(0, 0)] * (4 - len(ranges)))
        key = None if clear else key or self.keys.current[phase]
        return bm.seal(header, b"", key=key, direction=0)

    def frame(self, udp_payload):
        block = self.env.model.net
        ether = Ether(src=self.mac, dst=bm.mac_text(block["mac"]))
        if self.ipv6:
            ip = IPv6(src=self.ip6, dst=block["ip6_text"], hlim=64)
        else:
            ip = IP(src=self.ip4, dst=block["ip4_text"], ttl=64, flags="DF")
        return bytes(ether / ip / UDP(sport=self.port, dport=block["port"]) / Raw(udp_payload))

    def transmit(self, packet, gap=None):
        self.env.bridge.rx(self.frame(packet), gap=gap)
        self.sent.append(packet)
        if self.wire_hook:
            self.wire_hook(self, packet)


# =============================================================================
# Test environment
# =============================================================================

class Env:
    def __init__(self, name, seed, pcap, params):
        self.name = name
        self.seed = seed
        self.rng = random.Random(seed)
        self.pcap = pcap
        self.params = params
        self.bridge = Bridge()
        self.model = bm.Model(params)
        self.peers = {}
        self.bridge.tx_listeners.append(self.dispatch)
        self.passed = 0
        self.failed = 0
        self.notes = []

    def attach(self, peer):
        self.peers[bytes(peer.mac)] = peer

    def dispatch(self, cycle, frame, abort):
        """Hand each transport packet sent by the block to the peer that owns
        its destination MAC."""
        peer = self.peers.get(bytes(frame[0:6]))
        if abort or peer is None or len(frame) < 14:
            return
        offset = {0x0800: 42, 0x86DD: 62}.get(int.from_bytes(frame[12:14], "big"))
        if offset is None or len(frame) < offset + bm.THDR_BYTES:
            return
        payload = bytes(frame[offset:])
        header = bm.TransportHeader.unpack(payload)
        self.check(peer.keys.open(payload) is not None,
                   f"packet of type {header.ptype} on stream {header.stream:#x} sequence "
                   f"{header.seq:#x} at cycle {cycle} opens at its peer")
        peer.on_packet(cycle, header, payload)

    def log(self, text):
        print(f"[{self.name}] {text}", flush=True)

    def check(self, condition, text):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            self.log(f"FAIL {text}")
        return condition

    def expect_eq(self, observed, expected, text):
        return self.check(observed == expected,
                          f"{text}: expected {expected!r}, observed {observed!r}")

    # Registers through the model, so its configuration follows every write

    def write(self, addr, data, expect_err=None):
        err = self.bridge.apb_write(addr, data)
        predicted = self.model.apb_write(addr, data)
        if expect_err is None:
            expect_err = predicted
        self.check(err == int(expect_err),
                   f"APB write {addr:#06x} = {data:#x}: PSLVERR {err}, expected {int(expect_err)}")
        return err

    def read(self, addr):
        return self.bridge.apb_read(addr)

    def wait(self, cycles):
        return self.bridge.wait(cycles)


def parse_params(text):
    params = {}
    for item in text.split(","):
        if "=" in item:
            key, value = item.split("=", 1)
            params[key] = int(value)
    return params


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pcap", default="bpdc_tx.pcap")
    parser.add_argument("--params", default="")
    args = parser.parse_args()

    env = Env(args.test, args.seed, args.pcap, parse_params(args.params))
    tests = importlib.import_module("bpdc_tests")
    try:
        tests.run(env, args.test)
    except TestbenchGone:
        return 1
    except Exception:
        traceback.print_exc()
        env.failed += 1
    summary = f"{env.passed} passed, {env.failed} failed"
    for note in env.notes:
        env.log(note)
    try:
        env.bridge.done(env.failed == 0 and env.passed > 0, summary)
    except TestbenchGone:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
