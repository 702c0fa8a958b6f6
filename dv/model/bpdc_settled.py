# =============================================================================
# bpdc_settled.py : settled stream sender rules and peers
# =============================================================================

import heapq
from dataclasses import dataclass

import bpdc_model as bm

SEQ_MASK = 0xFFFFFFFF


def seq_distance(a, b):
    return (a - b) & SEQ_MASK


# =============================================================================
# Sender rules of the settled stream
# =============================================================================

MAX_FRAME_WORDS = 1127
ABANDON_ROOM_WORDS = 2 * MAX_FRAME_WORDS


def frame_words(records, ipv6=False):
    """Ring words of one settled segment, stored as its Ethernet frame."""
    frame = 14 + (40 if ipv6 else 20) + bm.UDP_BYTES + bm.THDR_BYTES + bm.SEG_HDR_BYTES + \
        bm.RECORD_BYTES * records + bm.TAG_BYTES
    return -(-frame // 8)


@dataclass
class TxEntry:
    number: int
    epoch: int
    seq: int
    words: int
    live: bool = True
    sent: bool = False
    resend: bool = False
    sends: int = 0


class TxSender:
    """Retransmit buffer of one destination under the sender rules: entries
    numbered in allocation order, the tail, drop, send and head pointers,
    the abandon rule after every commit and the epoch gate. Timer expiries
    are events of their own, since their cycle is not predicted."""

    def __init__(self, entries=128, ring_bytes=65536, window=64, giveup=8):
        self.entries = entries
        self.ring_words = ring_bytes // 8
        self.window = min(window, entries)
        self.giveup = giveup
        self.table = {}
        self.tail = self.drop = self.send = self.head = 0
        self.epoch = None
        self.old_epoch = None
        self.epoch_start = {}
        self.next_seq = 0
        self.tries = 0
        self.abandoned = 0
        self.given_up = 0
        self.acked = 0
        self.skipped = 0

    # Allocation and the abandon rule

    def renew_epoch(self, epoch):
        """A second write while old-epoch entries remain abandons them."""
        self.abandon_epoch(self.old_epoch)
        self.old_epoch = self.epoch
        self.epoch = epoch
        self.epoch_start[epoch] = self.head
        self.next_seq = 0

    def abandon_epoch(self, epoch):
        if epoch is None:
            return
        for entry in self.table.values():
            if entry.epoch == epoch and entry.live:
                entry.live = False
                entry.resend = False
                self.abandoned += 1

    def used_words(self):
        return sum(self.table[n].words for n in range(self.drop, self.head) if n in self.table)

    def append(self, words):
        """A settled grant and its commit. Returns the entry number, or None
        when the grant is skipped for lack of room."""
        seq = self.next_seq
        self.next_seq = (self.next_seq + 1) & SEQ_MASK
        if self.head - self.tail >= self.entries or \
                self.ring_words - self.used_words() < MAX_FRAME_WORDS:
            self.skipped += 1
            return None
        number = self.head
        self.table[number] = TxEntry(number, self.epoch, seq, words)
        self.head += 1
        while self.head - self.drop >= self.entries or \
                self.ring_words - self.used_words() < ABANDON_ROOM_WORDS:
            entry = self.table.get(self.drop)
            if entry is not None and entry.live:
                entry.live = False
                entry.resend = False
                self.abandoned += 1
            self.drop += 1
        self.advance_tail()
        return number

    def advance_tail(self):
        moved = False
        while self.tail < self.head and not self.table[self.tail].live:
            if self.table[self.tail].sent:
                moved = True
            del self.table[self.tail]
            self.tail += 1
        self.drop = max(self.drop, self.tail)
        self.send = max(self.send, self.tail)
        if moved:
            self.tries = 0

    # Offers

    def gate(self):
        """Entries still in the table are live or not yet reclaimed."""
        return any(entry.epoch != self.epoch for entry in self.table.values())

    def first_send_offer(self):
        while self.send < self.head and not self.table[self.send].live:
            self.send += 1
        if self.send >= self.head or self.send - self.tail >= self.window:
            return None
        if self.table[self.send].epoch == self.epoch and self.gate():
            return None
        return self.send

    def resend_offer(self):
        for number in range(self.tail, self.head):
            entry = self.table.get(number)
            if entry is not None and entry.live and entry.resend:
                return number
        return None

    def take(self, number):
        entry = self.table[number]
        assert entry.live, f"entry {number} taken after it was freed"
        entry.sent = True
        entry.resend = False
        entry.sends += 1
        if number == self.send:
            self.send += 1

    # Acks, NAKs and timeouts

    def entry_of(self, epoch, seq):
        start = self.epoch_start.get(epoch)
        if start is None or epoch not in (self.epoch, self.old_epoch):
            return None
        number = start + seq
        if self.tail <= number < self.send and number in self.table \
                and self.table[number].epoch == epoch:
            return number
        return None

    def named(self, header):
        sequences = set(header.sequences())
        if header.ptype == bm.PTYPE_ACK:
            sequences.add(header.ack_high)
        numbers = {self.entry_of(header.ack_epoch, seq) for seq in sequences}
        if header.ptype == bm.PTYPE_NAK and header.flags & bm.FLAG_TAIL:
            start = self.epoch_start.get(header.ack_epoch)
            if start is not None:
                for number in range(self.tail, self.send):
                    entry = self.table.get(number)
                    if entry is not None and entry.epoch == header.ack_epoch and \
                            bm.seq_newer(entry.seq, header.ack_high):
                        numbers.add(number)
        numbers.discard(None)
        return sorted(numbers)

    def ack(self, header):
        freed = []
        for number in self.named(header):
            entry = self.table[number]
            if entry.sent and entry.live:
                entry.live = False
                entry.resend = False
                self.acked += 1
                freed.append(number)
        self.advance_tail()
        return freed

    def nak(self, header):
        marked = []
        for number in self.named(header):
            entry = self.table[number]
            if entry.sent and entry.live:
                entry.resend = True
                marked.append(number)
        return marked

    def expire(self):
        """One TMR_RETX expiry: resend or give up the oldest live sent entry."""
        oldest = next((n for n in range(self.tail, self.head)
                       if n in self.table and self.table[n].live and self.table[n].sent), None)
        if oldest is None:
            return None, None
        entry = self.table[oldest]
        if self.tries < self.giveup:
            entry.resend = True
            self.tries += 1
            return "resend", oldest
        entry.live = False
        entry.resend = False
        self.given_up += 1
        self.tries = 0
        self.advance_tail()
        return "giveup", oldest


# =============================================================================
# Lossy links and the event queue of the bench
# =============================================================================

class Events:
    """Callbacks due at core cycles, run in order of their cycle, then of
    their rank, then as they were queued."""

    def __init__(self):
        self.heap = []
        self.order = 0

    def at(self, cycle, action, rank=1):
        self.order += 1
        heapq.heappush(self.heap, (int(cycle), rank, self.order, action))

    def next_cycle(self):
        return self.heap[0][0] if self.heap else None

    def pop(self):
        return heapq.heappop(self.heap)[3]


class Link:
    """One direction of a lossy path: independent losses with probability
    loss, plus bursts that drop burst consecutive packets and start with
    probability burst_rate. Packets that pass arrive after delay cycles."""

    def __init__(self, rng, loss=0.0, burst_rate=0.0, burst=8, delay=0):
        self.rng = rng
        self.loss = loss
        self.burst_rate = burst_rate
        self.burst = burst
        self.delay = delay
        self.burst_left = 0
        self.offered = 0
        self.dropped = 0
        self.hold = False

    def passes(self):
        self.offered += 1
        if self.hold:
            self.dropped += 1
            return False
        if self.burst_left:
            self.burst_left -= 1
            self.dropped += 1
            return False
        if self.burst_rate and self.rng.random() < self.burst_rate:
            self.burst_left = self.burst - 1
            self.dropped += 1
            return False
        if self.rng.random() < self.loss:
            self.dropped += 1
            return False
        return True


# =============================================================================
# Control center of the settled stream
# =============================================================================

class SettledReceiver:
    """Receiver rules of the transport protocol for one settled stream, with
    the ack-delay and NAK timers and the arrival watchdog. Timers are in
    core cycles and run on the bench's event queue."""

    def __init__(self, window=64, ack_delay=2_000, nak_delay=2_000, nak_backoff=16_000,
                 giveup=8, watchdog=None):
        self.window = window
        self.ack_delay = ack_delay
        self.nak_delay = nak_delay
        self.nak_backoff = nak_backoff
        self.giveup = giveup
        self.watchdog = watchdog
        self.synced = False
        self.epoch = 0
        self.high = 0
        self.received = set()
        self.floor = 0
        self.nak_count = 0
        self.nak_wait = nak_delay
        self.ack_due = None
        self.nak_due = None
        self.watchdog_due = None
        self.delivered = set()

    def missing(self):
        result = []
        for offset in range(1, self.window):
            seq = (self.high - offset) & SEQ_MASK
            if seq not in self.received and bm.seq_newer(seq, self.floor):
                result.append(seq)
        return result

    def receive(self, epoch, seq, now):
        """Verdict of one data packet: accept, duplicate, too_old or stale."""
        if not self.synced or bm.seq_newer(epoch, self.epoch):
            self.synced = True
            self.epoch = epoch
            self.high = seq
            self.floor = seq
            self.received = {seq}
            self.nak_count = 0
            self.nak_due = None
            verdict = "accept"
        elif epoch != self.epoch:
            return "stale"
        elif bm.seq_newer(seq, self.high):
            gap = seq_distance(seq, self.high) > 1
            self.high = seq
            self.received = {s for s in self.received
                             if seq_distance(seq, s) < self.window} | {seq}
            if gap:
                self.nak_wait = self.nak_delay
                self.nak_count = 0
                if self.nak_due is None:
                    self.nak_due = now + self.nak_delay
            verdict = "accept"
        elif seq_distance(self.high, seq) < self.window:
            if seq in self.received:
                if self.ack_due is None:
                    self.ack_due = now + self.ack_delay
                return "duplicate"
            self.received.add(seq)
            self.nak_count = 0
            verdict = "accept"
        else:
            if self.ack_due is None:
                self.ack_due = now + self.ack_delay
            return "too_old"
        self.delivered.add((epoch, seq))
        if self.ack_due is None:
            self.ack_due = now + self.ack_delay
        if self.watchdog is not None:
            self.watchdog_due = now + self.watchdog
        return verdict

    def ranges(self, present):
        """Up to four runs of sequences below high, nearest first, as
        (offset, length) from high."""
        runs = []
        offset = 0 if present else 1
        while offset < min(self.window, 256) and len(runs) < 4:
            seq = (self.high - offset) & SEQ_MASK
            inside = (seq in self.received) if present else \
                (seq not in self.received and bm.seq_newer(seq, self.floor))
            if not inside:
                offset += 1
                continue
            start = offset
            while offset < min(self.window, 256) and offset - start < 255:
                seq = (self.high - offset) & SEQ_MASK
                inside = (seq in self.received) if present else \
                    (seq not in self.received and bm.seq_newer(seq, self.floor))
                if not inside:
                    break
                offset += 1
            runs.append((start, offset - start))
        return runs + [(0, 0)] * (4 - len(runs))

    def expire(self, now):
        """Control packets due at now, as (kind, tail, ranges) tuples."""
        due = []
        if self.ack_due is not None and now >= self.ack_due:
            self.ack_due = None
            if self.synced:
                due.append((bm.PTYPE_ACK, False, self.ranges(True)))
        if self.nak_due is not None and now >= self.nak_due:
            if not self.missing():
                self.nak_due = None
                self.nak_count = 0
            elif self.nak_count >= self.giveup:
                self.floor = self.high
                self.nak_due = None
                self.nak_count = 0
            else:
                self.nak_count += 1
                self.nak_wait = min(2 * self.nak_wait, self.nak_backoff)
                self.nak_due = now + self.nak_wait
                due.append((bm.PTYPE_NAK, False, self.ranges(False)))
        if self.watchdog_due is not None and now >= self.watchdog_due:
            self.watchdog_due = None
            due.append((bm.PTYPE_NAK, True, self.ranges(False)))
        return due

    def next_due(self):
        times = [t for t in (self.ack_due, self.nak_due, self.watchdog_due) if t is not None]
        return min(times) if times else None


class SettledCenter:
    """A control center on the settled stream of one destination. It opens
    every packet the block sends it, keeps each first arrival, and acks and
    NAKs by the receiver rules over a lossy link in each direction.

    Every send on the wire is logged before the link, so the sender rules
    can be checked against what the block did and not what arrived."""

    def __init__(self, bench, center, key=None, down=None, up=None, **receiver_args):
        import bpdc_peer as bp
        self.bp = bp
        self.bench = bench
        self.center = center
        self.key = key
        self.down = down or Link(bench.env.rng)
        self.up = up or Link(bench.env.rng)
        self.receiver = SettledReceiver(**receiver_args)
        self.ctl_epoch = 1
        self.ctl_seq = 0
        self.acking = True
        self.naking = True
        self.withheld = set()
        self.withhold_slots = set()
        self.sends = []
        self.first = {}
        self.segments = {}
        self.delivered = []
        self.unopened = 0
        self.scheduled = None
        center.settled = self

    # -------------------------------------------------------------------------
    # Block to center
    # -------------------------------------------------------------------------

    def on_packet(self, cycle, header, payload):
        if header.stream != self.center.settled_stream or header.ptype != bm.PTYPE_DATA:
            return
        key = (header.epoch, header.seq)
        self.sends.append((cycle, key, payload))
        self.first.setdefault(key, (cycle, payload))
        if self.down.passes():
            self.bench.events.at(cycle + self.down.delay,
                                 lambda: self.arrive(header, payload))

    def arrive(self, header, payload):
        now = self.bench.bridge.cycle
        opened, body = bm.unseal(payload, key=self.key, direction=1)
        if body is None:
            self.unopened += 1
            return
        verdict = self.receiver.receive(opened.epoch, opened.seq, now)
        if verdict == "accept":
            segment = bm.SegmentHeader.unpack(body)
            if segment.seg_index == 0 and \
                    self.bench.slot_from_header(segment) in self.withhold_slots:
                self.withheld.add((opened.epoch, opened.seq))
            records = body[bm.SEG_HDR_BYTES:]
            self.segments[(opened.epoch, opened.seq)] = (now, opened, segment, records, payload)
        self.schedule()

    # -------------------------------------------------------------------------
    # Center to block
    # -------------------------------------------------------------------------

    def schedule(self):
        due = self.receiver.next_due()
        if due is None or (self.scheduled is not None and self.scheduled <= due):
            return
        self.scheduled = due
        self.bench.events.at(due, self.tick)

    def tick(self):
        self.scheduled = None
        now = self.bench.bridge.cycle
        for kind, tail, ranges in self.receiver.expire(now):
            if kind == bm.PTYPE_ACK and not self.acking:
                continue
            if kind == bm.PTYPE_NAK and not self.naking:
                continue
            if kind == bm.PTYPE_ACK and self.withheld:
                ranges = self.without_withheld(ranges)
            self.send_control(kind, tail, ranges)
        self.schedule()

    def without_withheld(self, ranges):
        """Ack ranges with the withheld sequences cut out."""
        high = self.receiver.high
        kept = []
        for offset, length in ranges:
            run = []
            for k in range(length):
                seq = (high - offset - k) & SEQ_MASK
                if (self.receiver.epoch, seq) in self.withheld:
                    if run:
                        kept.append((run[0], len(run)))
                    run = []
                else:
                    run.append(offset + k)
            if run:
                kept.append((run[0], len(run)))
        kept = [r for r in kept if r[1]][:4]
        return kept + [(0, 0)] * (4 - len(kept))

    def control_header(self, kind, tail, ranges, ack_epoch=None, ack_high=None):
        count = sum(1 for _, length in ranges if length)
        flags = (bm.FLAG_CLEAR if self.key is None else 0) | (bm.FLAG_TAIL if tail else 0)
        header = bm.TransportHeader(ptype=kind, stream=self.center.settled_stream, flags=flags,
                                    count=count, length=0, epoch=self.ctl_epoch, seq=self.ctl_seq,
                                    ack_epoch=self.receiver.epoch if ack_epoch is None else ack_epoch,
                                    ack_high=self.receiver.high if ack_high is None else ack_high,
                                    ranges=list(ranges))
        self.ctl_seq = (self.ctl_seq + 1) & SEQ_MASK
        return header

    def send_control(self, kind, tail, ranges, **fields):
        header = self.control_header(kind, tail, ranges, **fields)
        if kind == bm.PTYPE_ACK and (header.ack_epoch, header.ack_high) in self.withheld:
            return None
        packet = bm.seal(header, b"", key=self.key, direction=0)
        if self.up.passes():
            self.bench.events.at(self.bench.bridge.cycle + self.up.delay,
                                 lambda: self.deliver(header, packet))
        return packet

    def deliver(self, header, packet):
        self.bench.bridge.rx(self.frame(packet))
        self.delivered.append((self.bench.bridge.cycle, header, packet))

    def frame(self, udp_payload):
        bp = self.bp
        block = self.bench.model.net
        ether = bp.Ether(src=bm.mac_text(self.center.mac), dst=bm.mac_text(block["mac"]))
        if self.center.ipv6:
            ip = bp.IPv6(src=f"fd00:9::{self.center.index + 1:x}", dst=block["ip6_text"], hlim=64)
        else:
            ip = bp.IP(src=f"10.9.0.{self.center.index + 1}", dst=block["ip4_text"], ttl=64,
                       flags="DF")
        udp = bp.UDP(sport=self.center.port, dport=block["port"])
        return bytes(ether / ip / udp / bp.Raw(udp_payload))

    # -------------------------------------------------------------------------
    # Frames received
    # -------------------------------------------------------------------------

    def frames(self, slot_of):
        """Segments received per slot: {slot: {seg_index: (segment, records)}}."""
        result = {}
        for _, opened, segment, body, _ in self.segments.values():
            slot = slot_of(segment)
            records = [bm.Record.unpack(body[128 * k:128 * (k + 1)])
                       for k in range(len(body) // 128)]
            result.setdefault(slot, {})[segment.seg_index] = (opened, segment, records)
        return result
