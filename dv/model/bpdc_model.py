# =============================================================================
# bpdc_model.py : transaction-level reference model of Bhilai-PDC
# =============================================================================

import math
import struct
from dataclasses import dataclass, field
from fractions import Fraction

from cryptography.exceptions import InvalidTag
from cryptography.hazmat.primitives.ciphers.aead import AESGCM

import bpdc_subst_model as sm

# =============================================================================
# Constants
# =============================================================================

NS_PER_SEC = 1_000_000_000

PTYPE_DATA = 1
PTYPE_ACK = 2
PTYPE_NAK = 3

FLAG_DIR_OUT = 0x01
FLAG_KEY_PHASE = 0x02
FLAG_TAIL = 0x04
FLAG_CLEAR = 0x08

CODE_NONE = 0
CODE_HELD = 1
CODE_EXTRAP = 2
CODE_INTERP = 3
CODE_NODATA = 4

THDR_BYTES = 32
SEG_HDR_BYTES = 16
RECORD_BYTES = 128
TAG_BYTES = 16
IP_HDR_ALLOWANCE = 40
UDP_BYTES = 8
RING_SLOTS = 32
MAX_PACKET_RECORDS = 69
CORE_MHZ = 480

# Settled sealing bound of the aligner, in core cycles stretched to
# 2,955 / 1,024 ns: passage 101, control headers 640, margin 30
BOUND_NS_PER_CYCLE = Fraction(2955, 1024)
BOUND_FIXED_CYCLES = 101 + 640 + 30

# STATUS bit of the aligner release sweep
STATUS_ALIGN_SWEEP = 1 << 5

BLOCK_ID = 0x42504443

# Counter indices, in the order of the counter block
COUNTERS = [
    "rx_frames", "rx_fifo_drop", "rx_mac_error", "rx_ip4_csum", "rx_udp_csum",
    "rx_malformed", "rx_other", "rx_host", "rx_ptp", "rx_host_drop",
    "cr_data", "cr_control", "cr_clear_refused", "cr_auth_fail", "cr_no_key",
    "cr_hold_full", "cr_bad_frame",
    "rxt_accept", "rxt_stale", "rxt_duplicate", "rxt_too_old", "rxt_ctl_replay",
    "rxt_no_records", "rxt_disabled",
    "rs_corrected", "rs_poison",
    "al_records", "al_duplicate", "al_future", "al_past", "al_late", "al_offnom",
    "al_drain_drop", "al_rt_close", "al_st_close",
    "sb_held", "sb_extrap", "sb_interp", "sb_nodata",
    "ob_segments", "ob_rt_drop",
    "tx_frames", "tx_rt", "tx_settled", "tx_control", "tx_retx", "tx_ptp", "tx_host",
    "tx_abort", "tt_limit_stop", "tt_abandon", "tx_reset_drop", "tt_ctl_replay",
    "cr_tx_no_key",
]
COUNTER_INDEX = {name: index for index, name in enumerate(COUNTERS)}
COUNTER_INDEX["rx_reset_drop"] = 55
# SECDED events of the anchor copies that a poisoned real-time record uses.
# Copies are written from corrected words and nothing injects into them, so
# both stay at zero at the top level.
COUNTER_INDEX["sb_corrected"] = 56
COUNTER_INDEX["sb_poison"] = 57

SUBST_COUNTERS = {CODE_HELD: "sb_held", CODE_EXTRAP: "sb_extrap", CODE_INTERP: "sb_interp",
                  CODE_NODATA: "sb_nodata"}

IRQ_BITS = {"host_rx": 0, "egress_ts": 1, "pps": 2, "epoch_limit": 3, "poison": 4,
            "rt_drop": 5, "mac_reset": 6, "host_tx": 7}


# =============================================================================
# Register addresses
# =============================================================================

class Reg:
    ID = 0x0000
    BUILD0 = 0x0004
    BUILD1 = 0x0008
    CTRL = 0x0010
    STATUS = 0x0014
    IRQ_STATUS = 0x0018
    IRQ_ENABLE = 0x001C
    EPOCH = 0x0020
    ECC_INJECT = 0x0024
    MAC_LO = 0x0040
    MAC_HI = 0x0044
    IP4 = 0x0048
    UDP_PORT = 0x004C
    IP6_BASE = 0x0050
    SLOT_RATE = 0x0080
    SLOT_BASE = 0x0084
    SLOT_RECIP = 0x0088
    SLOT_PERIOD = 0x008C
    SLOT_FRAC = 0x0090
    DEADLINE = 0x0094
    HORIZON = 0x0098
    FUTURE = 0x009C
    OFFNOM_TOL = 0x00A0
    SLOT_SPAN = 0x00A4
    TICK_DIV = 0x00C0
    ACK_DELAY = 0x00C4
    NAK_DELAY = 0x00C8
    NAK_BACKOFF = 0x00CC
    GIVEUP = 0x00D0
    ARRIVAL_ALLOW = 0x00D4
    RETX_TIMEOUT = 0x00D8
    SEND_WINDOW = 0x00DC
    MTU = 0x00E0
    LEAD_RECORDS = 0x00E4
    DEST_BASE = 0x0100
    DEST_STRIDE = 0x0040
    DEST_CTRL = 0x00
    DEST_MAC_LO = 0x04
    DEST_MAC_HI = 0x08
    DEST_IP4 = 0x0C
    DEST_IP6_BASE = 0x10
    DEST_PORTS = 0x20
    DEST_STREAMS = 0x24
    DEST_TX_COUNT = 0x28
    PHC_CMD = 0x0200
    PHC_SEC_HI = 0x0204
    PHC_SEC_LO = 0x0208
    PHC_NS = 0x020C
    PHC_FRAC = 0x0210
    PHC_INC_NS = 0x0214
    PHC_INC_FRAC = 0x0218
    PPS_CTRL = 0x0220
    PPS_CAP_SEC_HI = 0x0224
    PPS_CAP_SEC_LO = 0x0228
    PPS_CAP_NS = 0x022C
    ETS_STATUS = 0x0230
    ETS_INFO = 0x0234
    ETS_SEC_HI = 0x0238
    ETS_SEC_LO = 0x023C
    ETS_NS = 0x0240
    ETS_POP = 0x0244
    STREAM_SEL = 0x0300
    STREAM_CTRL = 0x0304
    STREAMS_ON = 0x0308
    KEY_STAGE = 0x0400
    KEY_CMD = 0x0420
    KEY_STATUS = 0x0424
    CNT_BASE = 0x0800
    HRX_STATUS = 0x0C00
    HRX_DATA = 0x0C04
    HRX_SEC_HI = 0x0C08
    HRX_SEC_LO = 0x0C0C
    HRX_NS = 0x0C10
    HRX_POP = 0x0C14
    HTX_DATA = 0x0C20
    HTX_SEND = 0x0C24
    HTX_STATUS = 0x0C28

    @staticmethod
    def dest(index, offset):
        return Reg.DEST_BASE + index * Reg.DEST_STRIDE + offset


# =============================================================================
# Formats
# =============================================================================

@dataclass
class TransportHeader:
    ptype: int = PTYPE_DATA
    stream: int = 0
    flags: int = 0
    count: int = 0
    length: int = 0
    epoch: int = 0
    seq: int = 0
    ack_epoch: int = 0
    ack_high: int = 0
    ranges: list = field(default_factory=lambda: [(0, 0)] * 4)
    version: int = 1

    def pack(self):
        ranges = b"".join(bytes([offset & 0xFF, length & 0xFF]) for offset, length in self.ranges)
        return struct.pack(">BBHBBHIIII", self.version, self.ptype, self.stream, self.flags,
                           self.count, self.length, self.epoch & 0xFFFFFFFF,
                           self.seq & 0xFFFFFFFF, self.ack_epoch & 0xFFFFFFFF,
                           self.ack_high & 0xFFFFFFFF) + ranges

    @classmethod
    def unpack(cls, data):
        fields = struct.unpack(">BBHBBHIIII", data[:24])
        ranges = [(data[24 + 2 * i], data[25 + 2 * i]) for i in range(4)]
        return cls(version=fields[0], ptype=fields[1], stream=fields[2], flags=fields[3],
                   count=fields[4], length=fields[5], epoch=fields[6], seq=fields[7],
                   ack_epoch=fields[8], ack_high=fields[9], ranges=ranges)

    def sequences(self):
        """Sequences covered by the ranges (received in an ack, missing in a NAK)."""
        covered = []
        for offset, length in self.ranges:
            for k in range(length):
                covered.append((self.ack_high - offset - k) & 0xFFFFFFFF)
        return covered


@dataclass
class Record:
    station: int = 0
    status: int = 0
    phasor_count: int = None
    code: int = 0
    late: bool = False
    offnom: bool = False
    stream: int = 0
    sec: int = 0
    ns: int = 0
    freq: int = 0
    rocof: int = 0
    phasors: list = field(default_factory=list)

    def __post_init__(self):
        if self.phasor_count is None:
            self.phasor_count = len(self.phasors)

    @property
    def flags(self):
        return (self.code << 5) | (int(self.late) << 4) | (int(self.offnom) << 3)

    def pack(self):
        words = struct.pack(">HHBBH", self.station, self.status, self.phasor_count,
                            self.flags, self.stream)
        words += struct.pack(">II", self.sec & 0xFFFFFFFF, self.ns)
        words += struct.pack(">ii", self.freq, self.rocof)
        for index in range(12):
            re, im = self.phasors[index] if index < len(self.phasors) else (0, 0)
            words += struct.pack(">ii", re, im)
        return words + bytes(8)

    @classmethod
    def unpack(cls, data):
        station, status, count, flags, stream = struct.unpack(">HHBBH", data[0:8])
        sec, ns = struct.unpack(">II", data[8:16])
        freq, rocof = struct.unpack(">ii", data[16:24])
        phasors = [struct.unpack(">ii", data[24 + 8 * i:32 + 8 * i]) for i in range(12)]
        record = cls(station=station, status=status, phasor_count=count, code=flags >> 5,
                     late=bool(flags & 0x10), offnom=bool(flags & 0x08), stream=stream,
                     sec=sec, ns=ns, freq=freq, rocof=rocof, phasors=phasors)
        record.spare = data[120:128]
        record.low_flags = flags & 0x07
        return record

    def time_ns(self):
        return self.sec * NS_PER_SEC + self.ns


@dataclass
class SegmentHeader:
    slot_sec: int = 0
    slot_ns: int = 0
    seg_index: int = 0
    first_stream: int = 0
    rate: int = 0
    last: bool = False
    slot_index: int = 0

    def pack(self):
        return struct.pack(">IIHHBBH", self.slot_sec & 0xFFFFFFFF, self.slot_ns,
                           self.seg_index, self.first_stream, self.rate, int(self.last),
                           self.slot_index)

    @classmethod
    def unpack(cls, data):
        fields = struct.unpack(">IIHHBBH", data[:16])
        header = cls(slot_sec=fields[0], slot_ns=fields[1], seg_index=fields[2],
                     first_stream=fields[3], rate=fields[4], last=bool(fields[5] & 1),
                     slot_index=fields[6])
        header.flag_byte = fields[5]
        return header


# =============================================================================
# Sealing
# =============================================================================

def nonce(stream, direction, epoch, seq):
    # Direction in the low bit of its 16-bit field
    return struct.pack(">HHII", stream & 0xFFFF, direction & 0xFF, epoch & 0xFFFFFFFF,
                       seq & 0xFFFFFFFF)


def seal(header, payload, key=None, direction=0):
    """Header, payload and tag. A clear packet carries a zero tag."""
    aad = header.pack()
    if key is None:
        return aad + payload + bytes(TAG_BYTES)
    sealed = AESGCM(key).encrypt(nonce(header.stream, direction, header.epoch, header.seq),
                                 payload, aad)
    return aad + sealed


def unseal(packet, key=None, direction=1):
    """Header and payload of a packet, or None if its tag does not check."""
    header = TransportHeader.unpack(packet[:THDR_BYTES])
    body = packet[THDR_BYTES:]
    if header.flags & FLAG_CLEAR or key is None:
        if body[-TAG_BYTES:] != bytes(TAG_BYTES):
            return header, None
        return header, body[:-TAG_BYTES]
    try:
        payload = AESGCM(key).decrypt(nonce(header.stream, direction, header.epoch, header.seq),
                                      body, packet[:THDR_BYTES])
    except Exception:
        return header, None
    return header, payload


# =============================================================================
# Frame helpers
# =============================================================================

def corrupt(raw, bad_ip=False, bad_udp=False, vlan=False, ipv6=False):
    """Flip one checksum of a built frame, leaving the rest intact."""
    ip_start = 18 if vlan else 14
    if bad_ip and not ipv6:
        raw[ip_start + 10] ^= 0x5A
    if bad_udp:
        udp_start = ip_start + (40 if ipv6 else 20)
        raw[udp_start + 6] ^= 0xA5
    return bytes(raw)


def mac_text(value):
    if isinstance(value, (bytes, bytearray)):
        return ":".join(f"{b:02x}" for b in value)
    return ":".join(f"{(value >> (8 * (5 - i))) & 0xFF:02x}" for i in range(6))


def extend_seconds(low, reference_ns):
    """Full seconds nearest the reference whose low 32 bits are low."""
    reference = int(reference_ns) // NS_PER_SEC
    candidate = (reference & ~0xFFFFFFFF) | (low & 0xFFFFFFFF)
    if candidate - reference > 1 << 31:
        candidate -= 1 << 32
    elif reference - candidate > 1 << 31:
        candidate += 1 << 32
    return candidate


def seq_newer(a, b):
    diff = (a - b) & 0xFFFFFFFF
    return 0 < diff < 0x80000000


# =============================================================================
# Slot mapping
# =============================================================================

def derived_slot_registers(rate, base_ns):
    """recip, period_ns and period_frac as software writes them."""
    recip = (1 << 44) // base_ns
    period_ns = base_ns // rate
    period_frac = -(-((base_ns % rate) << 32) // rate)
    return recip, period_ns, period_frac


class SlotMap:
    """Slot n is b*R + j for a time b*L + t with j = round(t*R/L), half-way
    going to the later slot. Its time is b*L + j*P, with P held as whole ns
    and a 32-bit fraction rounded up, as the block holds it."""

    def __init__(self, rate, base_ns):
        self.rate = rate
        self.base_ns = base_ns
        _, period_ns, period_frac = derived_slot_registers(rate, base_ns)
        self.period = Fraction(period_ns) + Fraction(period_frac, 1 << 32)

    def slot_of(self, time_ns):
        return math.floor(Fraction(time_ns * self.rate, self.base_ns) + Fraction(1, 2))

    def slot_time(self, slot):
        base, index = divmod(slot, self.rate)
        return base * self.base_ns + index * self.period

    def slot_ns(self, slot):
        """Seconds (low 32 bits) and whole ns of the slot time."""
        whole = math.floor(self.slot_time(slot))
        return (whole // NS_PER_SEC) & 0xFFFFFFFF, whole % NS_PER_SEC

    def slot_index(self, slot):
        return slot % self.rate


# =============================================================================
# Reference model
# =============================================================================

@dataclass
class StreamState:
    enabled: bool = False
    synced: bool = False
    epoch: int = 0
    high: int = 0
    bitmap: set = field(default_factory=set)
    tx_phase: int = 0


@dataclass
class Destination:
    enable: bool = False
    ipv6: bool = False
    rt_en: bool = False
    settled_en: bool = False
    mac: int = 0
    ip4: int = 0
    ip6: int = 0
    peer_port: int = 0
    src_port: int = 0
    rt_stream: int = 0
    settled_stream: int = 0
    rt_seq: int = 0
    key_phase: int = 0
    ctl_synced: bool = False
    ctl_epoch: int = 0
    ctl_seq: int = 0


class Model:
    """Predicts what the block does with the stimulus given to it. Tests feed
    it the same register writes and input packets as the block, and the
    slot closes as the PHC passes them, and compare its predictions with the
    egress capture and the readbacks."""

    def __init__(self, params):
        self.num_streams = params.get("NUM_STREAMS", 16)
        self.window = params.get("WINDOW", 64)
        self.num_records = params.get("NUM_RECORDS", 1024)
        self.num_phasors = params.get("NUM_PHASORS", 12)
        self.reset_core()

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------

    def reset_core(self):
        self.generation = getattr(self, "generation", 0) + 1
        self.clear_en = False
        self.align_en = False
        self.tx_en = False
        self.hold_mode = False
        self.epoch = None
        self.net = {"mac": 0, "ip4": 0, "ip6": 0, "port": 0,
                    "ip4_text": "0.0.0.0", "ip6_text": "::"}
        self.rate = 50
        self.base_ns = NS_PER_SEC
        self.recip = 0
        self.period_ns = 20_000_000
        self.period_frac = 0
        self.deadline_ns = 20_000_000
        self.horizon_ns = 100_000_000
        self.future_ns = 20_000_000
        self.offnom_ns = 1_000_000
        self.slot_span = 0
        self.mtu = 1500
        self.lead_records = 4
        self.streams = [StreamState() for _ in range(self.num_streams)]
        self.stream_sel = 0
        self.dests = [Destination(), Destination()]
        self.keys = {}
        self.key_stage = [0] * 8
        self.counters = [0] * 64
        self.irq_enable = 0
        self.ecc_inject = 0
        self.sweeping = False
        self.reset_alignment()

    def reset_alignment(self):
        self.anchors = {}
        self.settled_anchors = {}
        self.settled_out = {}
        self.draining = set()
        self.drain_walks = {}
        self.stop_alignment()

    def stop_alignment(self):
        """ALIGN_EN falling stops both close trackers and releases every
        slot entry, which the block does by its release sweep. Anchors are
        released only by the events of the holder table, so they outlive a
        restart."""
        self.slots = {}
        self.closed_rt = set()
        self.rt_next = None
        self.st_next = None

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------

    def sweep(self, running):
        """The release sweep after ALIGN_EN falls, as a test sees it in
        STATUS. Its length depends on the ring positions held, so the test
        says when it runs; an enable write meanwhile is refused."""
        self.sweeping = running

    def enabled_streams(self):
        return [i for i, s in enumerate(self.streams) if s.enabled]

    def span(self):
        """Smallest n with n times the whole-ns period at least H + F."""
        if self.period_ns == 0:
            return RING_SLOTS
        return -(-(self.horizon_ns + self.future_ns) // self.period_ns)

    def slot_rules_hold(self):
        span = self.span()
        return (span < RING_SLOTS and span < self.window
                and len(self.enabled_streams()) * (span + 2) <= self.num_records
                and self.horizon_ns >= self.deadline_ns)

    SHAPING = {Reg.SLOT_RATE: ("rate", 0xFF), Reg.SLOT_BASE: ("base_ns", 0x3FFFFFFF),
               Reg.SLOT_RECIP: ("recip", 0xFFFFFFFF), Reg.SLOT_PERIOD: ("period_ns", 0x3FFFFFFF),
               Reg.SLOT_FRAC: ("period_frac", 0xFFFFFFFF), Reg.DEADLINE: ("deadline_ns", 0x3FFFFFFF),
               Reg.HORIZON: ("horizon_ns", 0x3FFFFFFF), Reg.FUTURE: ("future_ns", 0x3FFFFFFF),
               Reg.OFFNOM_TOL: ("offnom_ns", 0x3FFFFFFF)}

    READ_ONLY = (Reg.ID, Reg.BUILD0, Reg.BUILD1, Reg.SLOT_SPAN, Reg.STREAMS_ON,
                 Reg.PPS_CAP_SEC_HI, Reg.PPS_CAP_SEC_LO, Reg.PPS_CAP_NS, Reg.ETS_STATUS,
                 Reg.ETS_INFO, Reg.ETS_SEC_HI, Reg.ETS_SEC_LO, Reg.ETS_NS, Reg.HRX_STATUS,
                 Reg.HRX_DATA, Reg.HRX_SEC_HI, Reg.HRX_SEC_LO, Reg.HRX_NS, Reg.HTX_STATUS,
                 Reg.KEY_STATUS)

    def apb_write(self, addr, data, now_ns=None):
        """Apply a write and return the PSLVERR the block must answer."""
        if addr in self.SHAPING:
            if self.align_en:
                return 1
            name, mask = self.SHAPING[addr]
            setattr(self, name, data & mask)
            return 0
        if addr in self.READ_ONLY or Reg.CNT_BASE <= addr < Reg.CNT_BASE + 0x100:
            return 1
        if addr == Reg.CTRL:
            align = bool(data & 0x2)
            if align and not self.align_en:
                if self.sweeping or not self.slot_rules_hold():
                    return 1
                self.slot_span = self.span()
            if self.align_en and not align:
                self.stop_alignment()
            self.clear_en = bool(data & 0x1)
            self.align_en = align
            self.tx_en = bool(data & 0x4)
            self.hold_mode = bool(data & 0x8)
            return 0
        if addr == Reg.ECC_INJECT:
            self.ecc_inject = data & 0x3
            return 0
        if addr == Reg.EPOCH:
            self.epoch = data
            for dest in self.dests:
                dest.rt_seq = 0
            return 0
        if addr == Reg.MAC_LO:
            self.net["mac"] = (self.net["mac"] & ~0xFFFFFFFF) | data
            return 0
        if addr == Reg.MAC_HI:
            self.net["mac"] = (self.net["mac"] & 0xFFFFFFFF) | ((data & 0xFFFF) << 32)
            return 0
        if addr == Reg.IP4:
            self.net["ip4"] = data
            self.net["ip4_text"] = ".".join(str((data >> s) & 0xFF) for s in (24, 16, 8, 0))
            return 0
        if addr == Reg.UDP_PORT:
            self.net["port"] = data & 0xFFFF
            return 0
        if Reg.IP6_BASE <= addr < Reg.IP6_BASE + 16 and addr % 4 == 0:
            shift = 96 - 32 * ((addr - Reg.IP6_BASE) // 4)
            self.net["ip6"] = (self.net["ip6"] & ~(0xFFFFFFFF << shift)) | (data << shift)
            self.net["ip6_text"] = ip6_text(self.net["ip6"])
            return 0
        if addr == Reg.MTU:
            self.mtu = data & 0x3FFF
            return 0
        if addr == Reg.LEAD_RECORDS:
            self.lead_records = data & 0x7F
            return 0
        if addr == Reg.STREAM_SEL:
            if (data & 0x1FF) >= self.num_streams or data >= self.num_streams:
                return 1
            self.stream_sel = data
            return 0
        if addr == Reg.STREAM_CTRL:
            err = self.stream_ctrl(self.stream_sel, bool(data & 1))
            if not err:
                self.streams[self.stream_sel].tx_phase = (data >> 2) & 1
            return err
        if addr == Reg.IRQ_ENABLE:
            self.irq_enable = data & 0xFF
            return 0
        if Reg.DEST_BASE <= addr < Reg.DEST_BASE + 2 * Reg.DEST_STRIDE:
            return self.dest_write((addr - Reg.DEST_BASE) // Reg.DEST_STRIDE,
                                   (addr - Reg.DEST_BASE) % Reg.DEST_STRIDE, data)
        if addr == Reg.PHC_CMD:
            if (data & 0x6) == 0x6:
                return 1
            return 0
        if addr == Reg.KEY_CMD:
            if data >> 31:
                if (data & 0x3FF) >= self.num_streams + 2:
                    return 1
                key = b"".join(word.to_bytes(4, "big") for word in self.key_stage)
                self.keys[(data & 0x3FF, (data >> 16) & 1)] = key
                self.key_stage = [0] * 8
            return 0
        if Reg.KEY_STAGE <= addr < Reg.KEY_STAGE + 32 and addr % 4 == 0:
            self.key_stage[(addr - Reg.KEY_STAGE) // 4] = data & 0xFFFFFFFF
            return 0
        if addr == Reg.HTX_SEND:
            length = data & 0x3FFF
            return int(length < 14)
        known = (Reg.IRQ_STATUS, Reg.STATUS, Reg.PHC_SEC_HI, Reg.PHC_SEC_LO, Reg.PHC_NS,
                 Reg.PHC_FRAC, Reg.PHC_INC_NS, Reg.PHC_INC_FRAC, Reg.PPS_CTRL, Reg.ETS_POP,
                 Reg.HRX_POP, Reg.HTX_DATA, Reg.TICK_DIV, Reg.ACK_DELAY, Reg.NAK_DELAY,
                 Reg.NAK_BACKOFF, Reg.GIVEUP, Reg.ARRIVAL_ALLOW, Reg.RETX_TIMEOUT,
                 Reg.SEND_WINDOW)
        if addr in known:
            return 0
        return 1

    def stream_ctrl(self, index, enable):
        stream = self.streams[index]
        if enable and not stream.enabled:
            if not self.drained(index):
                return 1
            if self.align_en and \
                    (len(self.enabled_streams()) + 1) * (self.slot_span + 2) > self.num_records:
                return 1
            stream.enabled = True
            stream.synced = False
            stream.bitmap = set()
            self.drain_walks.pop(index, None)
        elif not enable and stream.enabled:
            stream.enabled = False
            if self.stream_holds_records(index):
                self.draining.add(index)
        return 0

    def stream_holds_records(self, index):
        return any(index in slot["records"] for slot in self.slots.values()) or \
            index in self.anchors or index in self.settled_anchors

    def drained(self, index):
        return not self.streams[index].enabled and index not in self.draining

    def drain_walk(self, index):
        """The close that released the last hold of a drained stream, as
        (kind, slot), or None. The block releases a hold when the close's walk
        reaches the stream, and a settled walk starts each segment only once
        the jobs before it are built and sealed, so DRAINED can rise
        microseconds after the close."""
        return self.drain_walks.get(index) if self.drained(index) else None

    def stream_state(self, index):
        """Readback of STREAM_CTRL: ENABLE and DRAINED, once the walks of
        the closes taken have passed the stream."""
        stream = self.streams[index]
        return int(stream.enabled) | (int(self.drained(index)) << 1) | (stream.tx_phase << 2)

    def dest_write(self, index, offset, data):
        dest = self.dests[index]
        if offset == Reg.DEST_CTRL:
            if not data & 1:
                dest.ctl_synced = False
            dest.enable = bool(data & 1)
            dest.ipv6 = bool(data & 2)
            dest.rt_en = bool(data & 4)
            dest.settled_en = bool(data & 8)
            dest.key_phase = (data >> 4) & 1
        elif offset == Reg.DEST_MAC_LO:
            dest.mac = (dest.mac & ~0xFFFFFFFF) | data
        elif offset == Reg.DEST_MAC_HI:
            dest.mac = (dest.mac & 0xFFFFFFFF) | ((data & 0xFFFF) << 32)
        elif offset == Reg.DEST_IP4:
            dest.ip4 = data
        elif Reg.DEST_IP6_BASE <= offset < Reg.DEST_IP6_BASE + 16 and offset % 4 == 0:
            shift = 96 - 32 * ((offset - Reg.DEST_IP6_BASE) // 4)
            dest.ip6 = (dest.ip6 & ~(0xFFFFFFFF << shift)) | (data << shift)
        elif offset == Reg.DEST_PORTS:
            dest.peer_port = data >> 16
            dest.src_port = data & 0xFFFF
        elif offset == Reg.DEST_STREAMS:
            dest.rt_stream = data & 0xFFFF
            dest.settled_stream = data >> 16
        else:
            return 1
        return 0

    # -------------------------------------------------------------------------
    # Receive rules
    # -------------------------------------------------------------------------

    def count(self, name, amount=1):
        self.counters[COUNTER_INDEX[name]] += amount

    CRYPTO_COUNTERS = {"bad_frame": "cr_bad_frame", "clear_refused": "cr_clear_refused",
                       "no_key": "cr_no_key", "auth_fail": "cr_auth_fail"}

    def key_slot(self, header):
        """Slot of the key that opens a received packet, None if none exists."""
        if header.ptype == PTYPE_DATA:
            return header.stream if header.stream < self.num_streams else None
        for index, dest in enumerate(self.dests):
            if header.stream in (dest.rt_stream, dest.settled_stream):
                return self.num_streams + index
        return None

    def open_packet(self, packet):
        """Receive checks of the crypto unit, in their order, on a packet
        that reached the core side good. Returns the failing check or None,
        the header and the opened payload."""
        header = TransportHeader.unpack(packet)
        body = packet[THDR_BYTES:]
        if header.ptype == PTYPE_DATA:
            shape = 1 <= header.count <= MAX_PACKET_RECORDS and \
                header.length == RECORD_BYTES * header.count
        else:
            shape = header.ptype in (PTYPE_ACK, PTYPE_NAK) and header.count <= 4 and \
                header.length == 0
        slot = self.key_slot(header)
        if header.version != 1 or header.flags & FLAG_DIR_OUT or not shape or slot is None or \
                len(body) != header.length + TAG_BYTES:
            return "bad_frame", header, None
        if header.flags & FLAG_CLEAR:
            if not self.clear_en:
                return "clear_refused", header, None
            return None, header, body[:-TAG_BYTES]
        key = self.keys.get((slot, int(bool(header.flags & FLAG_KEY_PHASE))))
        if key is None:
            return "no_key", header, None
        try:
            payload = AESGCM(key).decrypt(nonce(header.stream, 0, header.epoch, header.seq),
                                          body, packet[:THDR_BYTES])
        except InvalidTag:
            return "auth_fail", header, None
        return None, header, payload

    def receive(self, packet, now_ns=None):
        """One transport packet from the port: crypto checks, then the
        receive transport for data or the control replay rule for acks and
        NAKs. Returns the verdict."""
        failed, header, payload = self.open_packet(packet)
        if failed is not None:
            self.count(self.CRYPTO_COUNTERS[failed])
            return failed
        if header.ptype != PTYPE_DATA:
            self.count("cr_control")
            return self.receive_control(header)
        self.count("cr_data")
        records = [Record.unpack(payload[RECORD_BYTES * k:RECORD_BYTES * (k + 1)])
                   for k in range(header.count)]
        return self.receive_data(header, records, now_ns)

    def receive_control(self, header):
        """Replay rule of the transmit transport for a committed ack or NAK."""
        for dest in self.dests:
            if dest.enable and header.stream == dest.settled_stream:
                break
        else:
            return "ignored"
        if not dest.ctl_synced or seq_newer(header.epoch, dest.ctl_epoch):
            dest.ctl_synced = True
            dest.ctl_epoch = header.epoch
            dest.ctl_seq = header.seq
            return "accept"
        if header.epoch == dest.ctl_epoch and seq_newer(header.seq, dest.ctl_seq):
            dest.ctl_seq = header.seq
            return "accept"
        self.count("tt_ctl_replay")
        return "replay"

    def receive_data(self, header, records, now_ns=None):
        """Receiver rules for one opened data packet. Returns the verdict;
        accepted records go to the aligner."""
        state = self.streams[header.stream]
        seq = header.seq
        if not state.enabled:
            self.count("rxt_disabled")
            return "disabled"
        if not state.synced:
            verdict = "sync"
        elif seq_newer(header.epoch, state.epoch):
            verdict = "epoch"
        elif header.epoch != state.epoch:
            self.count("rxt_stale")
            return "stale"
        elif seq_newer(seq, state.high):
            verdict = "above"
        elif ((state.high - seq) & 0xFFFFFFFF) < self.window:
            if seq in state.bitmap:
                self.count("rxt_duplicate")
                return "duplicate"
            verdict = "inside"
        else:
            self.count("rxt_too_old")
            return "too_old"

        if not self.reserve_records(len(records)):
            self.count("rxt_no_records")
            return "no_records"

        if verdict in ("sync", "epoch"):
            state.synced = True
            state.epoch = header.epoch
            state.high = seq
            state.bitmap = {seq}
        elif verdict == "above":
            state.high = seq
            state.bitmap = {s for s in state.bitmap
                            if ((seq - s) & 0xFFFFFFFF) < self.window} | {seq}
        else:
            state.bitmap.add(seq)
        self.count("rxt_accept")
        if records and self.ecc_inject:
            records[0].ecc_mode = self.ecc_inject
            self.ecc_inject = 0
        for record in records:
            self.arrive(header.stream, record, now_ns)
        return "accept"

    def held_records(self):
        """Records with a holder: a slot entry, a real-time anchor or a
        settled anchor. A record held in several ways counts once."""
        held = {id(entry[0]) for slot in self.slots.values()
                for entry in slot["records"].values()}
        held |= {id(record) for record in self.anchors.values()}
        held |= {id(anchor[0]) for anchor in self.settled_anchors.values()}
        return len(held)

    def reserve_records(self, count):
        return self.held_records() + count <= self.num_records

    # -------------------------------------------------------------------------
    # Aligner
    # -------------------------------------------------------------------------

    def slot_map(self):
        return SlotMap(self.rate, self.base_ns)

    def start_alignment(self, now_ns):
        """Both close trackers start at the first slot whose real-time close
        is later than the PHC."""
        mapping = self.slot_map()
        slot = mapping.slot_of(int(now_ns - self.deadline_ns)) - 1
        while mapping.slot_time(slot) + self.deadline_ns <= now_ns:
            slot += 1
        self.rt_next = slot
        self.st_next = slot
        return slot

    def arrive(self, stream, record, now_ns=None):
        """Place one record. now_ns is the PHC when the aligner takes it."""
        if not self.align_en or self.rt_next is None:
            self.count("al_drain_drop")
            return "drain"
        mapping = self.slot_map()
        sec = record.sec if now_ns is None else extend_seconds(record.sec, now_ns)
        time_ns = sec * NS_PER_SEC + record.ns
        slot = mapping.slot_of(time_ns)
        slot_time = mapping.slot_time(slot)
        if record.ns >= NS_PER_SEC or (now_ns is not None and time_ns - now_ns > self.future_ns):
            self.count("al_future")
            return "future"
        if now_ns is not None and now_ns - slot_time >= self.horizon_ns:
            self.count("al_past")
            return "past"
        if slot < self.st_next:
            self.count("al_past")
            return "past"
        if slot >= self.st_next + RING_SLOTS:
            self.count("al_future")
            return "future"
        entry = self.slots.setdefault(slot, {"records": {}})
        if stream in entry["records"]:
            self.count("al_duplicate")
            return "duplicate"
        late = slot in self.closed_rt
        offnom = abs(Fraction(time_ns) - slot_time) > self.offnom_ns
        entry["records"][stream] = (record, offnom, late)
        self.count("al_records")
        if late:
            self.count("al_late")
        if offnom:
            self.count("al_offnom")
        return "late" if late else "placed"

    def next_close(self):
        """The next close the block takes: (kind, slot, close time), the
        earlier close time first and the real-time close first on a tie."""
        if not self.align_en or self.rt_next is None:
            return None
        mapping = self.slot_map()
        rt_time = mapping.slot_time(self.rt_next) + self.deadline_ns
        st_time = mapping.slot_time(self.st_next) + self.horizon_ns
        if rt_time <= st_time:
            return "rt", self.rt_next, rt_time
        return "st", self.st_next, st_time

    def take_close(self):
        kind, slot, time = self.next_close()
        if kind == "rt":
            self.rt_next += 1
        else:
            self.st_next += 1
        return kind, slot, time

    def read_clean(self, record):
        """One read of a record by a job, with its ECC events."""
        mode = getattr(record, "ecc_mode", 0)
        if mode == 1:
            self.count("rs_corrected")
        elif mode == 2:
            self.count("rs_poison")
        return mode != 2

    def substitute(self, anchor, stream, slot_sec, slot_ns, code, phasors):
        return Record(station=anchor.station, status=anchor.status,
                      phasor_count=anchor.phasor_count, code=code, stream=stream,
                      sec=slot_sec, ns=slot_ns, freq=anchor.freq, rocof=anchor.rocof,
                      phasors=phasors)

    def close_rt(self, slot):
        """Real-time close: one record per enabled stream in stream order.
        A missing record is extrapolated or held from the real-time anchor,
        which is read again. A poisoned record is replaced from the copy of
        the anchor that the substitution datapath kept at the anchor's own
        clean read, so the anchor is not read and counts no ECC event."""
        mapping = self.slot_map()
        slot_sec, slot_ns = mapping.slot_ns(slot)
        entry = self.slots.get(slot, {"records": {}})
        out = []
        for stream in self.enabled_streams():
            present = entry["records"].get(stream)
            job_present = present is not None and not present[2]
            clean = job_present and self.read_clean(present[0])
            if clean:
                record, offnom, _ = present
                result = Record(station=record.station, status=record.status,
                                phasor_count=record.phasor_count, code=CODE_NONE,
                                offnom=offnom, stream=stream, sec=record.sec & 0xFFFFFFFF,
                                ns=record.ns, freq=record.freq, rocof=record.rocof,
                                phasors=list(record.phasors))
                self.anchors[stream] = record
            elif stream in self.anchors and (job_present or self.read_clean(self.anchors[stream])):
                anchor = self.anchors[stream]
                code, phasors = sm.extrapolated(anchor, slot_sec, slot_ns, self.hold_mode,
                                                self.num_phasors)
                result = self.substitute(anchor, stream, slot_sec, slot_ns, code, phasors)
                self.count("sb_held" if code == CODE_HELD else "sb_extrap")
            else:
                result = Record(station=0, status=0, phasor_count=0, code=CODE_NODATA,
                                stream=stream, sec=slot_sec, ns=slot_ns, phasors=[(0, 0)] * 12)
                self.count("sb_nodata")
            out.append(result)
        self.closed_rt.add(slot)
        self.count("al_rt_close")
        self.release_draining(("rt", slot))
        return out

    def close_settled(self, slot):
        """Settled close: the slot's settled frame, with its substitutes and
        segments counted whatever the destinations take, then the slot
        releases its records. Returns the frame's records, which are also
        kept in settled_out."""
        records = self.settled_records(slot)
        self.settled_out[slot] = records
        if records:
            self.count("ob_segments", len(self.settled_segments(records)))
        self.slots.pop(slot, None)
        self.closed_rt.discard(slot)
        self.count("al_st_close")
        self.release_draining(("st", slot))
        return records

    def settled_records(self, slot):
        """Records of a settled close in stream order, and the settled
        anchors moved. A missing or poisoned record is interpolated between
        the settled anchor and the next present record within the gap
        limit, else extrapolated or held from the anchor."""
        mapping = self.slot_map()
        slot_sec, slot_ns = mapping.slot_ns(slot)
        entry = self.slots.get(slot, {"records": {}})
        out = []
        for stream in self.enabled_streams():
            present = entry["records"].get(stream)
            if present is not None and self.read_clean(present[0]):
                record, offnom, late = present
                result = Record(station=record.station, status=record.status,
                                phasor_count=record.phasor_count, code=CODE_NONE, late=late,
                                offnom=offnom, stream=stream, sec=record.sec & 0xFFFFFFFF,
                                ns=record.ns, freq=record.freq, rocof=record.rocof,
                                phasors=list(record.phasors))
                self.settled_anchors[stream] = (record, slot)
                out.append(result)
                continue

            anchor, anchor_slot = self.settled_anchors.get(stream, (None, slot))
            later, length = self.later_end(stream, slot, anchor_slot) if anchor else (None, 0)
            anchor_clean = anchor is not None and self.read_clean(anchor)
            later_clean = later is not None and self.read_clean(later)
            if anchor_clean:
                code, phasors = sm.settled(anchor, later if later_clean else None,
                                           slot - anchor_slot, length, slot_sec, slot_ns,
                                           self.hold_mode, self.num_phasors)
                result = self.substitute(anchor, stream, slot_sec, slot_ns, code, phasors)
                if code == CODE_INTERP:
                    result.wrap_ties = sm.wrap_ties(anchor, later, self.num_phasors)
            else:
                result = Record(station=0, status=0, phasor_count=0, code=CODE_NODATA,
                                stream=stream, sec=slot_sec, ns=slot_ns, phasors=[(0, 0)] * 12)
            self.count(SUBST_COUNTERS[result.code])
            out.append(result)
        return out

    def later_end(self, stream, slot, anchor_slot):
        """The stream's next present record after slot and its distance in
        slots from the anchor, or None when it is past the gap limit."""
        later = [s for s in self.slots if s > slot and stream in self.slots[s]["records"]]
        if not later or min(later) - anchor_slot > sm.MAX_GAP:
            return None, 0
        return self.slots[min(later)]["records"][stream][0], min(later) - anchor_slot

    def release_draining(self, close):
        for index in list(self.draining):
            self.anchors.pop(index, None)
            self.settled_anchors.pop(index, None)
            if not self.stream_holds_records(index):
                self.draining.discard(index)
                self.drain_walks[index] = close

    # -------------------------------------------------------------------------
    # Output builder
    # -------------------------------------------------------------------------

    def records_per_segment(self):
        """Records that fit the MTU, at least one and at most the 69 that a
        data packet can carry, whatever the MTU register holds."""
        room = self.mtu - IP_HDR_ALLOWANCE - UDP_BYTES - THDR_BYTES - SEG_HDR_BYTES - TAG_BYTES
        return min(MAX_PACKET_RECORDS, max(1, room // RECORD_BYTES))

    def segments(self, records):
        """Split one frame into (first_stream, records, last) segments."""
        per = self.records_per_segment()
        lead = min(max(self.lead_records, 1), per)
        chunks = [records[:lead]]
        position = lead
        while position < len(records):
            chunks.append(records[position:position + per])
            position += per
        return [(chunk[0].stream if chunk else 0, chunk, i == len(chunks) - 1)
                for i, chunk in enumerate(chunks) if chunk or i == 0]

    def seal_key(self, slot, phase):
        """Flags and key of a packet the block sends: clear in clear-text
        mode, else sealed in the phase given, False if that phase has no key."""
        if self.clear_en:
            return FLAG_DIR_OUT | FLAG_CLEAR, None
        return FLAG_DIR_OUT | (FLAG_KEY_PHASE if phase else 0), self.keys.get((slot, phase), False)

    def predict_rt_frame(self, slot, records):
        """Expected real-time packets per destination: a list of
        (TransportHeader, SegmentHeader, records, ipv6, key) in segment
        order, key None for a clear packet."""
        mapping = self.slot_map()
        slot_sec, slot_ns = mapping.slot_ns(slot)
        result = {}
        if not records:
            return result
        segments = self.segments(records)
        for index, dest in enumerate(self.dests):
            if not (dest.enable and dest.rt_en and self.tx_en and self.epoch is not None):
                continue
            result[index] = []
        # Copies leave segment by segment, the primary before the backup
        for seg_index, (first, chunk, last) in enumerate(segments):
            for index in result:
                dest = self.dests[index]
                flags, key = self.seal_key(self.num_streams + index, dest.key_phase)
                header = TransportHeader(ptype=PTYPE_DATA, stream=dest.rt_stream,
                                         flags=flags, count=len(chunk),
                                         length=SEG_HDR_BYTES + RECORD_BYTES * len(chunk),
                                         epoch=self.epoch, seq=dest.rt_seq)
                # MODEL READING: a copy with no key in its phase still takes its sequence
                dest.rt_seq = (dest.rt_seq + 1) & 0xFFFFFFFF
                if key is False:
                    self.count("cr_tx_no_key")
                    continue
                # MODEL READING: the rate field carries R, as the block interface says
                segment = SegmentHeader(slot_sec=slot_sec, slot_ns=slot_ns, seg_index=seg_index,
                                        first_stream=first, rate=self.rate, last=last,
                                        slot_index=mapping.slot_index(slot))
                result[index].append((header, segment, chunk, dest.ipv6, key))
        self.count("ob_segments", len(segments))
        return result


    def settled_records_per_segment(self):
        """Records of a settled segment: those of the MTU, capped by the
        slot period."""
        return min(self.records_per_segment(), settled_cap(self.period_ns))

    def settled_segments(self, records):
        """Settled frames have no lead segment."""
        per = self.settled_records_per_segment()
        return [(records[k].stream, records[k:k + per], k + per >= len(records))
                for k in range(0, len(records), per)]

    def predict_settled_frame(self, slot, records):
        """Expected settled segments per destination as (TransportHeader,
        SegmentHeader, records, ipv6). Sequences are those of first sends
        and are not predicted. A copy whose key phase holds no key takes its
        sequence, is never stored or sent, and counts CNT_CR_TX_NO_KEY."""
        mapping = self.slot_map()
        slot_sec, slot_ns = mapping.slot_ns(slot)
        result = {}
        if not records or not self.tx_en or self.epoch is None:
            return result
        segments = self.settled_segments(records)
        for index, dest in enumerate(self.dests):
            if not (dest.enable and dest.settled_en):
                continue
            result[index] = []
            for seg_index, (first, chunk, last) in enumerate(segments):
                flags, key = self.seal_key(self.num_streams + index, dest.key_phase)
                if key is False:
                    self.count("cr_tx_no_key")
                    continue
                header = TransportHeader(ptype=PTYPE_DATA, stream=dest.settled_stream,
                                         flags=flags, count=len(chunk),
                                         length=SEG_HDR_BYTES + RECORD_BYTES * len(chunk),
                                         epoch=self.epoch, seq=None)
                segment = SegmentHeader(slot_sec=slot_sec, slot_ns=slot_ns, seg_index=seg_index,
                                        first_stream=first, rate=self.rate, last=last,
                                        slot_index=mapping.slot_index(slot))
                result[index].append((header, segment, chunk, dest.ipv6))
        return result


def bound_term_ns(records, copies):
    """Rounded term c(n) of one settled segment in the aligner's bound."""
    cycles = max(52 * records + 7, 106 + 16 * records) + (copies - 1) * (106 + 16 * records)
    return math.ceil(cycles * BOUND_NS_PER_CYCLE)


def settled_cap(period_ns):
    """Largest settled segment whose bound with two copies and nothing owed
    fits three quarters of the period, one record when none does."""
    room = period_ns // 2 + period_ns // 4 - math.ceil(BOUND_FIXED_CYCLES * BOUND_NS_PER_CYCLE)
    fits = [n for n in range(1, MAX_PACKET_RECORDS + 1) if bound_term_ns(n, 2) <= room]
    return max(fits, default=1)


class ControlTimers:
    """Due cycles of the acks and NAKs that the receive transport queues
    for one input stream, from the cycles at which it accepts data. An
    accept arms the ack timer if it is idle, and a new gap (a sequence more
    than one above the highest) arms the NAK timer if it is idle. A timer
    expires up to one tick after its delay, and an ack expiry leaves the
    ack timer idle. A NAK timer stays armed while sequences are missing,
    so a stream with one gap has one NAK due from it. Given arrival in
    ticks, every accept also arms the arrival watchdog again."""

    def __init__(self, tick, ack_delay, nak_delay, arrival=None):
        self.tick = tick
        self.ack_delay = ack_delay
        self.nak_delay = nak_delay
        self.arrival = arrival
        self.high = None
        self.ack_armed_until = None
        self.nak_armed = False
        self.acks = []
        self.naks = []
        self.arrival_due = None
        self.tails = []

    def accept(self, cycle, seq):
        """One accepted data packet; returns the gap it opened, if any."""
        gap = []
        if self.high is not None and seq_newer(seq, self.high):
            gap = [(self.high + k) & 0xFFFFFFFF for k in range(1, (seq - self.high) & 0xFFFFFFFF)]
            self.high = seq
        elif self.high is None:
            self.high = seq
        if self.ack_armed_until is None or cycle > self.ack_armed_until:
            due = cycle + self.ack_delay * self.tick
            self.ack_armed_until = due + self.tick
            self.acks.append((due, due + self.tick))
        if gap and not self.nak_armed:
            due = cycle + self.nak_delay * self.tick
            self.nak_armed = True
            self.naks.append((due, due + self.tick, gap))
        if self.arrival is not None:
            self.tail_naks(cycle)
            self.arrival_due = cycle + self.arrival * self.tick
        return gap

    def tail_naks(self, cycle):
        """Due cycles of the tail NAKs of the arrival watchdog up to cycle.
        Each accept arms the watchdog again, so it expires only after the
        last accept of a run, once per arm. A due cycle is the accept
        cycle plus the watchdog in ticks, exact to the tick."""
        if self.arrival_due is not None and self.arrival_due <= cycle:
            self.tails.append(self.arrival_due)
            self.arrival_due = None
        return list(self.tails)


def arrival_ticks(period_ns, tick_div, allow):
    """Arrival watchdog in ticks: one slot period plus the allowance. The
    period in ticks is exact here (a Fraction), and the tests allow for the
    rounding of the block."""
    tick_ns = Fraction(tick_div * 1_000, CORE_MHZ)
    return Fraction(period_ns) / tick_ns + allow


class ControlReceiver:
    """Replay rule of a peer for the acks and NAKs it receives: a peer that
    is not synchronized, or a newer epoch, loads the epoch and control
    sequence, an older epoch is rejected, and within the epoch a control
    sequence that is not newer than the last one is a replay."""

    def __init__(self):
        self.synced = False
        self.epoch = 0
        self.seq = 0
        self.replays = []
        self.stale = 0

    def receive(self, header, cycle=None):
        if not self.synced or seq_newer(header.epoch, self.epoch):
            self.synced = True
            self.epoch = header.epoch
            self.seq = header.seq
            return "accept"
        if header.epoch != self.epoch:
            self.stale += 1
            return "stale"
        if seq_newer(header.seq, self.seq):
            self.seq = header.seq
            return "accept"
        self.replays.append((cycle, header.ptype, header.seq, self.seq))
        return "replay"


def ip6_text(value):
    groups = [(value >> (112 - 16 * i)) & 0xFFFF for i in range(8)]
    return ":".join(f"{g:x}" for g in groups)


# =============================================================================
# Transmit abort count
# =============================================================================

# Core cycles from the end of a core reset until the transmit FIFO's handshake
# has crossed back to the core side. At least the reset synchronizer's two
# edges and the core side's hold of 15. At most these, the request flop, four
# MAC cycles for the MAC side's synchronizer and acknowledge (13 core cycles)
# and three for the core side's synchronizer.
ABORT_HANDSHAKE_MIN = 2 + 15
ABORT_HANDSHAKE_MAX = 2 + 15 + 1 + 13 + 3

# Core cycles from the later of the handshake and the abort beat's loading
# until the count takes the report, and the uncertainty of the reset edges as
# the tests know them
ABORT_REPORT_MAX = 12
ABORT_EDGE_SLACK = 2

# The beat shows at the port one MAC cycle after the MAC side loads it
ABORT_LOAD_LEAD = 4


def tx_abort_counts(first_end, shown, second_start):
    """CNT_TX_ABORT values allowed after two core resets, the first ending at
    core cycle first_end and cutting a frame whose abort beat first showed
    at the port in cycle shown, the second starting in cycle second_start. A
    report taken before the second reset is cleared by it, and one still
    waiting is withdrawn and made again after it."""
    earliest = max(first_end + ABORT_HANDSHAKE_MIN, shown - ABORT_LOAD_LEAD)
    latest = max(first_end + ABORT_HANDSHAKE_MAX, shown) + ABORT_REPORT_MAX
    if latest + ABORT_EDGE_SLACK < second_start:
        return {0}
    if earliest - ABORT_EDGE_SLACK >= second_start:
        return {1}
    return {0, 1}


# =============================================================================
# PHC
# =============================================================================

class Phc:
    """PHC seen from the testbench: a value at a known core cycle, advanced
    by its increment every cycle."""

    def __init__(self, inc_ns=2, inc_frac=0x15555555):
        self.base_cycle = 0
        self.base = Fraction(0)
        self.inc = Fraction(inc_ns) + Fraction(inc_frac, 1 << 32)

    def set(self, cycle, sec, ns, frac=0):
        self.base_cycle = cycle
        self.base = Fraction(sec * NS_PER_SEC + ns) + Fraction(frac, 1 << 32)

    def set_inc(self, cycle, inc_ns=None, inc_frac=None):
        """Change the increment: the value at cycle is unchanged and the new
        increment is added from the next cycle on. A field not given keeps
        its value."""
        self.base = self.at(cycle)
        self.base_cycle = cycle
        whole = int(self.inc) if inc_ns is None else inc_ns
        frac = (self.inc - int(self.inc)) * (1 << 32) if inc_frac is None else inc_frac
        self.inc = Fraction(whole) + Fraction(frac, 1 << 32)

    def fields(self, cycle):
        """Seconds, nanoseconds and fraction at cycle, as the registers hold
        them (seconds modulo 2^48)."""
        value = self.at(cycle)
        whole = value.numerator // value.denominator
        frac = int((value - whole) * (1 << 32))
        return (whole // NS_PER_SEC) % (1 << 48), whole % NS_PER_SEC, frac

    def step(self, cycle, delta_ns):
        self.base = self.at(cycle) + delta_ns
        self.base_cycle = cycle

    def at(self, cycle):
        return self.base + (cycle - self.base_cycle) * self.inc

    def cycle_of(self, time_ns):
        """First cycle at which the PHC is at or past time_ns."""
        return self.base_cycle + max(0, math.ceil((Fraction(time_ns) - self.base) / self.inc))
