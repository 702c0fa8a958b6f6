# =============================================================================
# bpdc_tests_settled.py : top-level tests of the settled stream
# =============================================================================

import os

import bpdc_model as bm
import bpdc_peer as bp
import bpdc_settled as bs
from bpdc_model import Reg
from bpdc_tests import LATENCY_LIMIT, Bench, host_frame

ECC_INJECT = 0x0024

# Counters of the transmit transport that the shared table does not name yet
TT_COUNTERS = {"tt_abandon": 50, "tt_ctl_replay": 52, "tt_giveup": 58, "tt_ctl_no_dest": 59,
               "tt_buf_full": 60, "tt_ctl_drop": 61, "rs_poison": 25, "ob_rt_drop": 40,
               "rxt_no_records": 22, "al_past": 29, "tx_retx": 45, "tx_settled": 43,
               "tt_read_cut": 62}


CYCLES_PER_NS = 0.48
STEP_CYCLES = 240
GUARD_CYCLES = 720
ACK_SLACK_CYCLES = 1_500


def cycles(ns):
    return int(ns * CYCLES_PER_NS)


# =============================================================================
# Peers
# =============================================================================

class CenterPeer(bp.ControlCenter):
    settled = None

    def on_packet(self, cycle, header, payload):
        super().on_packet(cycle, header, payload)
        if self.settled is not None:
            self.settled.on_packet(cycle, header, payload)


class LinkedStation(bp.Station):
    """A station behind a lossy link in each direction. NAKs reach it after
    the down link's delay and its resends reach the block after the up
    link's delay, so a resend takes one round trip."""

    def __init__(self, env, stream, bench, up, down, **station_args):
        super().__init__(env, stream, **station_args)
        self.bench = bench
        self.up = up
        self.down = down

    def send_linked(self, packet, delay=None):
        if not self.up.passes():
            return False
        delay = self.up.delay if delay is None else delay
        self.bench.events.at(self.bench.bridge.cycle + delay,
                             lambda: self.bench.deliver_station(self, packet))
        return True

    def on_packet(self, cycle, header, payload):
        self.take_control(cycle, header)
        if header.ptype == bm.PTYPE_ACK:
            self.acks.append((cycle, header))
            return
        if header.ptype != bm.PTYPE_NAK or not self.down.passes():
            return
        self.bench.events.at(cycle + self.down.delay, lambda: self.answer(cycle, header))

    def answer(self, cycle, header):
        self.naks.append((cycle, header))
        if not self.resend_on_nak:
            return
        wanted = header.sequences()
        if header.flags & bm.FLAG_TAIL:
            wanted += [seq for seq in self.sent if bm.seq_newer(seq, header.ack_high)]
        for seq in wanted:
            if seq in self.sent:
                self.resent.append(seq)
                self.send_linked(self.sent[seq])


# =============================================================================
# Bench
# =============================================================================

class SettledBench(Bench):
    """Bench with the settled stream on, control centers that ack and NAK,
    and an event queue for link delays and the centers' timers."""

    def __init__(self, env, settled=(True, True), rt=(True, True), station_link=None,
                 center_link=None, timers=None, center_args=None, **kwargs):
        super().__init__(env, **kwargs)
        self.events = bs.Events()
        self.settled_expected = {}
        self.settled_on = settled
        self.rt_on = rt
        self.station_link = station_link or {}
        self.center_link = center_link or {}
        self.timer_values = {"TICK_DIV": 48, "ACK_DELAY": 20, "NAK_DELAY": 30,
                             "NAK_BACKOFF": 250, "GIVEUP": 8, "ARRIVAL_ALLOW": 250,
                             "RETX_TIMEOUT": 400, "SEND_WINDOW": 64}
        self.timer_values.update(timers or {})
        self.center_args = center_args or {}
        self.wire_free = 0
        self.last_close_ns = 0
        self.lost_records = []
        self.settled_sealed = 0

    # -------------------------------------------------------------------------
    # Bring-up
    # -------------------------------------------------------------------------

    def timers(self):
        for name, value in self.timer_values.items():
            self.env.write(getattr(Reg, name), value)

    def tick_cycles(self, ticks):
        return ticks * self.timer_values["TICK_DIV"]

    def destinations(self):
        for index in range(2):
            center = CenterPeer(self.env, index, ipv6=self.dest_ipv6[index])
            self.centers.append(center)
            link = self.center_link
            args = dict(window=self.model.window, ack_delay=cycles(2_000),
                        nak_delay=cycles(3_000), nak_backoff=cycles(25_000),
                        giveup=self.timer_values["GIVEUP"], watchdog=cycles(25_000))
            args.update(self.center_args.get(index, {}))
            if not self.clear:
                args.setdefault("key", self.rekey(center, 0))
            bs.SettledCenter(self, center,
                             down=bs.Link(self.env.rng, **link.get("down", {})),
                             up=bs.Link(self.env.rng, **link.get("up", {})), **args)
            self.program_destination(center, self.dest_on[index], rt=self.rt_on[index],
                                     settled=self.settled_on[index])

    def enable_streams(self, count=None, first=0, **station_args):
        count = self.stream_count if count is None else count
        station_args.setdefault("clear", self.clear)
        for index in range(first, first + count):
            self.env.write(Reg.STREAM_SEL, index)
            self.env.write(Reg.STREAM_CTRL, 1)
            station = LinkedStation(self.env, index, self,
                                    bs.Link(self.env.rng, **self.station_link.get("up", {})),
                                    bs.Link(self.env.rng, **self.station_link.get("down", {})),
                                    **station_args)
            station.wire_hook = self.on_wire
            if not station_args["clear"]:
                self.rekey(station, 0)
            self.stations.append(station)

    def bring_up(self, epoch=0x10, writes=(), **station_args):
        """Bring-up to a running block. Each (register, value) of writes is
        written once the streams are enabled, before EPOCH and CTRL."""
        self.network()
        self.set_phc()
        self.slots()
        self.timers()
        self.destinations()
        self.enable_streams(**station_args)
        for register, value in writes:
            self.env.write(register, value)
        self.env.write(Reg.EPOCH, epoch)
        self.control()

    def restart(self, epoch):
        """Bring-up again after a core reset; earlier frames are not compared."""
        env = self.env
        self.model.reset_core()
        self.capture_start = sum(1 for _, _, abort in env.bridge.tx if not abort)
        env.peers.clear()
        self.centers.clear()
        self.stations.clear()
        self.expected = {}
        self.settled_expected = {}
        self.events = bs.Events()
        self.phc = bm.Phc()
        env.wait(max(self.model.num_records, self.model.num_streams) + 500)
        self.bring_up(epoch=epoch)

    # -------------------------------------------------------------------------
    # Time
    # -------------------------------------------------------------------------

    def advance_to(self, cycle):
        """Run to a core cycle through every slot close and every peer event
        on the way, in steps short enough that the peers answer the block's
        packets within a few hundred cycles."""
        bridge = self.bridge
        while True:
            close = self.model.next_close()
            close_cycle = self.phc.cycle_of(close[2]) if close else None
            event_cycle = self.events.next_cycle()
            target = cycle
            for candidate in (close_cycle, event_cycle):
                if candidate is not None:
                    target = min(target, candidate)
            if bridge.cycle < target:
                bridge.wait(min(target - bridge.cycle, STEP_CYCLES))
                continue
            if close_cycle is not None and close_cycle <= target and \
                    (event_cycle is None or close_cycle <= event_cycle):
                self.take_close(close_cycle)
            elif event_cycle is not None and event_cycle <= target:
                self.events.pop()()
            else:
                break

    def take_close(self, close_cycle):
        kind, slot, time = self.model.take_close()
        self.last_close_ns = time
        if kind == "rt":
            records = self.model.close_rt(slot)
            packets = self.model.predict_rt_frame(slot, records)
            self.expected[slot] = {"deadline_cycle": close_cycle, "packets": packets}
        else:
            records = self.model.close_settled(slot)
            self.settled_expected[slot] = {"close_cycle": close_cycle, "records": records,
                                           "packets": self.model.predict_settled_frame(slot,
                                                                                       records)}

    def settle(self, slot, extra_ns=60_000):
        """Run until slot's settled frame has had time to reach the centers."""
        self.advance_ns(self.mapping().slot_time(slot) + self.horizon_ns + extra_ns)

    # -------------------------------------------------------------------------
    # Stimulus
    # -------------------------------------------------------------------------

    def deliver_station(self, station, packet, rank=1):
        """A station packet takes the next free turn on the wire and reaches
        the port in it, so the model takes it in the cycle the block does.
        One that would reach the receive transport within the guard of a
        slot close waits until just after it, so the model and the block
        place it on the same side. A lower rank goes first among the packets
        that waited for the same close."""
        now = self.bridge.cycle
        start = max(now, self.wire_free)
        arrival = start + len(packet) * 0.4 + 40
        close = self.model.next_close()
        if close is not None:
            close_cycle = self.phc.cycle_of(close[2])
            if close_cycle - arrival < GUARD_CYCLES:
                self.events.at(close_cycle + 120,
                               lambda: self.deliver_station(station, packet, rank), rank)
                return
        self.wire_free = arrival
        if start > now:
            self.events.at(start, lambda: station.transmit(packet), rank)
        else:
            station.transmit(packet)

    def send_slot_linked(self, slot, streams=None, lead_ns=1_000):
        """Every listed station sends its record of slot over its up link.
        First sends take the wire ahead of every resend still waiting for
        its turn. Records whose first send is lost are kept for the recovery
        figure."""
        streams = range(len(self.stations)) if streams is None else streams
        self.advance_ns(self.mapping().slot_time(slot) + lead_ns)
        for index in streams:
            station = self.stations[index]
            packet = station.packet([self.slot_record(station, slot)])
            if station.up.passes():
                self.deliver_station(station, packet, rank=0)
            else:
                self.lost_records.append((station.stream, slot))

    def ecc_inject(self, mode, word):
        self.env.write(ECC_INJECT, mode | (word << 16), expect_err=0)

    # -------------------------------------------------------------------------
    # Comparison
    # -------------------------------------------------------------------------

    def counter_at(self, name):
        value, _ = self.env.read(Reg.CNT_BASE + 4 * TT_COUNTERS[name])
        return value

    def received_frames(self, index):
        return self.centers[index].settled.frames(self.slot_from_header)

    def await_settled_end(self, slot, limit_ns):
        """Run until the last segment of slot's settled frame has reached a
        center, at most to limit_ns. That segment carries the walk's last
        job, so the settled walk of slot has then ended."""
        while not any(segment.last for index in range(len(self.centers))
                      for _, segment, _ in self.received_frames(index).get(slot, {}).values()):
            if self.now_ns() >= limit_ns:
                return False
            self.advance_ns(min(self.now_ns() + 500, limit_ns))
        return True

    def settled_done(self, margin_ns=50_000):
        """Settled slots whose frames have had time to reach both centers."""
        delay = max(center.settled.down.delay for center in self.centers)
        limit = self.bridge.cycle - delay - cycles(margin_ns)
        return {slot for slot, expect in self.settled_expected.items()
                if expect["close_cycle"] <= limit}

    def compare_settled(self, dests=(0, 1), skip_slots=(), slots=None):
        """Every settled frame that the model closed, as the center received
        it, against the model. Slots closed too recently for their frames to
        arrive are left out. Returns the frames per destination."""
        env = self.env
        result = {}
        done = self.settled_done()
        for index in dests:
            center = self.centers[index]
            frames = self.received_frames(index)
            result[index] = frames
            for slot, expect in sorted(self.settled_expected.items()):
                if slot in skip_slots or slot not in done or \
                        (slots is not None and slot not in slots):
                    continue
                want = expect["packets"].get(index, [])
                got = frames.get(slot, {})
                env.expect_eq(sorted(got), [w[1].seg_index for w in want],
                              f"dest {index} settled slot {slot} segments received")
                for eh, es, records, _ in want:
                    seen = got.get(es.seg_index)
                    if seen is None:
                        continue
                    opened, segment, got_records = seen
                    where = f"dest {index} settled slot {slot} segment {es.seg_index}"
                    for name in ("ptype", "stream", "count", "length"):
                        env.expect_eq(getattr(opened, name), getattr(eh, name), f"{where} {name}")
                    env.expect_eq(opened.flags & ~bm.FLAG_KEY_PHASE, eh.flags, f"{where} flags")
                    env.expect_eq(opened.stream, center.settled_stream, f"{where} stream number")
                    for name in ("slot_sec", "slot_ns", "seg_index", "first_stream", "last",
                                 "slot_index", "rate"):
                        env.expect_eq(getattr(segment, name), getattr(es, name), f"{where} {name}")
                    if not env.expect_eq(len(got_records), len(records), f"{where} records"):
                        continue
                    for got_record, want_record in zip(got_records, records):
                        self.compare_record(f"{where} stream {want_record.stream}",
                                            got_record, want_record)
        return result

    def check_sender(self, index, giveup_bound=None, skipped=0):
        """Sender rules seen at the wire: each resend is the first send byte
        for byte, first sends of an epoch are consecutive from 0 but for
        skipped sequences taken by copies that were never stored, and
        nothing is sent once an ack that names it has reached the port."""
        env = self.env
        peer = self.centers[index].settled
        first = {}
        counts = {}
        changed = []
        for cycle, key, payload in peer.sends:
            counts[key] = counts.get(key, 0) + 1
            if key in first:
                if payload != first[key]:
                    changed.append(key)
            else:
                first[key] = payload
        env.expect_eq(changed, [], f"dest {index} resends that differ from the first send")
        by_epoch = {}
        for epoch, seq in first:
            by_epoch.setdefault(epoch, []).append(seq)
        for epoch, seqs in by_epoch.items():
            if skipped:
                gaps = sorted(set(range(max(seqs) + 1)) - set(seqs))
                env.expect_eq(len(gaps), skipped,
                              f"dest {index} epoch {epoch:#x} sequences never sent ({gaps[:8]})")
            else:
                env.expect_eq(sorted(seqs), list(range(len(seqs))),
                              f"dest {index} epoch {epoch:#x} first sends consecutive from 0")
        freed_at = {}
        for cycle, header, _ in peer.delivered:
            if header.ptype != bm.PTYPE_ACK:
                continue
            for seq in set(header.sequences()) | {header.ack_high}:
                freed_at.setdefault((header.ack_epoch, seq), cycle)
        after = [(key, cycle - freed_at[key]) for cycle, key, _ in peer.sends
                 if key in freed_at and cycle > freed_at[key] + ACK_SLACK_CYCLES]
        env.expect_eq(after[:4], [], f"dest {index} settled sends after their ack reached the port")
        if giveup_bound is not None:
            over = [key for key, count in counts.items() if count > 1 + giveup_bound]
            env.expect_eq(over, [], f"dest {index} entries sent more than 1 + GIVEUP times")
        return counts

    def check_tx_counts(self):
        """DEST_TX_COUNT, CNT_TX_SETTLED and CNT_TX_RETX against the frames
        that reached each center, when no reset has cut any."""
        env = self.env
        first_sends = resends = 0
        for center in self.centers:
            rt = sum(1 for _, header, _ in center.packets
                     if header.stream == center.rt_stream and header.ptype == bm.PTYPE_DATA)
            sends = center.settled.sends
            unique = len({key for _, key, _ in sends})
            first_sends += unique
            resends += len(sends) - unique
            value, _ = env.read(Reg.dest(center.index, Reg.DEST_TX_COUNT))
            env.expect_eq(value, rt + len(sends), f"DEST_TX_COUNT of dest {center.index}")
        env.expect_eq(self.counter_at("tx_settled"), first_sends, "counter CNT_TX_SETTLED")
        env.expect_eq(self.counter_at("tx_retx"), resends, "counter CNT_TX_RETX")

    def check_settled_wire(self):
        """IP and UDP fields and checksums of every settled packet, as
        tshark decodes them from the capture."""
        env = self.env
        bad = []
        checked = 0
        for decoded, _ in self.decoded():
            payload = bytes.fromhex(decoded["udp.payload"].replace(":", ""))
            if len(payload) < bm.THDR_BYTES:
                continue
            header = bm.TransportHeader.unpack(payload)
            for center in self.centers:
                if header.stream != center.settled_stream or header.ptype != bm.PTYPE_DATA:
                    continue
                if decoded["eth.dst"].lower() != bm.mac_text(center.mac):
                    bad.append(("destination MAC", header.seq))
                    continue
                checked += 1
                if decoded["udp.checksum.status"] != "1":
                    bad.append(("UDP checksum", header.seq))
                if not center.ipv6 and decoded["ip.checksum.status"] != "1":
                    bad.append(("IPv4 checksum", header.seq))
                if int(decoded["udp.dstport"] or -1) != center.port:
                    bad.append(("UDP port", header.seq))
        env.expect_eq(bad[:4], [], f"settled packets on the wire ({checked} decoded)")
        return checked

    def compare(self, latency=None, skip_slots=(), exact_seq=True):
        """Real-time frames against the model, leaving out slots whose
        deadline was too recent for their frame to have left the port."""
        recent = {slot for slot, expect in self.expected.items()
                  if expect["deadline_cycle"] > self.bridge.cycle - cycles(12_000)}
        super().compare(latency=latency, skip_slots=set(skip_slots) | recent, exact_seq=exact_seq)

    def quiet_point(self, margin_ns=3_000, settle_ns=10_000):
        """Wait until the last close was settle_ns ago and the next one is
        margin_ns away, both limited to fractions of the gap between them,
        so a change of CTRL lands on the same side of every close in the
        block and the model, after the last close's frames are built."""
        while True:
            now = self.now_ns()
            close = self.model.next_close()
            if close is None:
                return
            gap = close[2] - self.last_close_ns
            wait = min(settle_ns, gap / 2)
            if now - self.last_close_ns < wait:
                self.advance_ns(self.last_close_ns + wait)
            elif close[2] - now < min(margin_ns, gap / 4):
                self.advance_ns(close[2] + 1_000)
            else:
                return

    def lead_latency(self, slots):
        latency = []
        self.compare(latency=latency)
        values = {}
        for dest, slot, value in latency:
            if slot in slots:
                values.setdefault(dest, []).append(value)
                self.env.check(0 <= value <= LATENCY_LIMIT,
                               f"dest {dest} slot {slot} lead latency {value} cycles")
        return values


# =============================================================================
# Helpers
# =============================================================================

def recovery_parameters():
    """50 reports per second with a 20 ms deadline, 100 ms horizon and a
    25 ms round trip, scaled by a base length of 1 ms."""
    return dict(rate=50, deadline_ns=20_000, horizon_ns=100_000, future_ns=20_000)


def run_recovery(env, slots, streams=16, min_lost=0):
    """2 % random loss plus bursts of eight consecutive losses on the
    station links in both directions, round trip a quarter of the horizon.
    The run goes on past slots until min_lost first sends are lost, up to
    twice as many slots.

    A burst drops eight consecutive packets on one direction of the shared
    station path, and one starts with probability 1/400 per packet, so
    bursts add about 2 % to the random loss."""
    half_trip = cycles(12_500)
    link = {"loss": 0.02, "burst_rate": 1 / 400, "burst": 8, "delay": half_trip}
    up = bs.Link(env.rng, **link)
    down = bs.Link(env.rng, **link)
    bench = SettledBench(env, streams=streams, **recovery_parameters(),
                         center_link={"up": {"delay": half_trip}, "down": {"delay": half_trip}})
    bench.bring_up()
    for station in bench.stations:
        station.up = up
        station.down = down
    first = bench.first_slot() + 1
    sent = 0
    while sent < slots or (len(bench.lost_records) < min_lost and sent < 2 * slots):
        bench.send_slot_linked(first + sent)
        sent += 1
    slots = sent
    bench.settle(first + slots - 1)

    # A record lost before its stream's first accepted packet is never
    # NAKed, because the receiver marks nothing missing below the packet it
    # synchronizes on. Such records are counted apart.
    frames = bench.received_frames(0)
    done = bench.settled_done()
    first_arrival = {}
    for station in bench.stations:
        lost = {slot for s, slot in bench.lost_records if s == station.stream}
        first_arrival[station.stream] = min(slot for slot in range(first, first + slots)
                                            if slot not in lost) if len(lost) < slots else None
    counted = recovered = unsynced = unseen = 0
    codes = {}
    for stream, slot in bench.lost_records:
        if slot not in done:
            continue
        if first_arrival[stream] is None or slot < first_arrival[stream]:
            unsynced += 1
            continue
        found = None
        for _, _, records in frames.get(slot, {}).values():
            for record in records:
                if record.stream == stream:
                    found = record
        if found is None:
            unseen += 1
            continue
        counted += 1
        codes[found.code] = codes.get(found.code, 0) + 1
        if found.code == bm.CODE_NONE:
            recovered += 1
    ratio = recovered / counted if counted else 0.0
    text = (f"recovery: {recovered} of {counted} lost records unflagged in the settled stream "
            f"({100 * ratio:.2f} %), codes {dict(sorted(codes.items()))}, "
            f"{unsynced} more lost before their stream's first packet arrived, "
            f"{up.dropped} of {up.offered} station packets lost, "
            f"{down.dropped} of {down.offered} acks and NAKs lost")
    env.notes.append(text)
    env.check(counted > 0, "lost records were measured")
    env.expect_eq(unseen, 0, "lost records whose settled frame never reached the center")
    env.check(ratio >= 0.995, f"at least 99.5 % of lost records unflagged ({100 * ratio:.2f} %)")
    bench.compare()
    bench.compare_settled(dests=(0, 1))
    for index in range(2):
        bench.check_sender(index)
    bench.check_settled_wire()
    bench.recovery_counted = counted
    return bench


def stop_acking_run(env, mtu, slots=40):
    """The backup's control center stops acking and NAKing while the
    primary keeps its rate. Retransmit timeouts and the give-up count are
    set out of reach, so every abandon is the abandon rule's."""
    bench = SettledBench(env, timers={"RETX_TIMEOUT": 0xFFFFFF, "GIVEUP": 255})
    bench.bring_up()
    env.write(Reg.MTU, mtu)
    backup = bench.centers[1].settled
    backup.acking = False
    backup.naking = False
    sender = bs.TxSender(entries=env.params.get("TX_ENTRIES", 128),
                         ring_bytes=env.params.get("RETX_BYTES", 65536),
                         window=bench.timer_values["SEND_WINDOW"], giveup=255)
    sender.renew_epoch(0x10)
    first = bench.first_slot() + 1
    for slot in range(first, first + slots):
        bench.send_slot(slot)
    bench.settle(first + slots - 1)

    # Stop the closes, so every settled frame the model closed is stored
    # before the abandon count is read
    bench.quiet_point()
    bench.control(align=False)
    bench.advance_to(env.bridge.cycle + cycles(50_000))
    for slot, expect in sorted(bench.settled_expected.items()):
        for _, _, records, _ in expect["packets"].get(1, []):
            sender.append(bs.frame_words(len(records)))
    latency = bench.lead_latency(range(first, first + slots))
    for dest, values in sorted(latency.items()):
        env.notes.append(f"dest {dest} lead latency {min(values)} to {max(values)} core cycles "
                         f"with the backup not acking (MTU {mtu})")
    bench.compare_settled(dests=(0,))
    bench.check_sender(0)
    env.expect_eq(bench.counter_at("tt_abandon"), sender.abandoned,
                  f"counter CNT_TT_ABANDON after {sender.head} backup entries")
    env.expect_eq(bench.counter_at("tt_buf_full"), 0, "counter CNT_TT_BUF_FULL")
    env.expect_eq(bench.counter_at("ob_rt_drop"), 0, "counter CNT_OB_RT_DROP")
    env.expect_eq(bench.counter_at("tt_giveup"), 0, "counter CNT_TT_GIVEUP")
    first_sends = {key for _, key, _ in backup.sends}
    env.check(len(first_sends) <= sender.head,
              f"backup first sends {len(first_sends)} within the {sender.head} entries made")
    env.notes.append(f"MTU {mtu}: {sender.head} backup entries, {sender.abandoned} abandoned "
                     f"for room, {len(first_sends)} sent")
    return bench


# =============================================================================
# Tests
# =============================================================================

def test_settled_frames(env):
    """Settled frames of eight slots to both destinations: records present,
    missing, late and never sent, against the model, with acks freeing
    every entry and no resend."""
    bench = SettledBench(env, **recovery_parameters())
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    missing = {first + 1: {3}, first + 2: {3, 5}, first + 4: set(range(4)), first + 5: {15}}
    late_slot = first + 3
    for slot in range(first, first + 8):
        present = [s for s in range(len(bench.stations)) if s not in missing.get(slot, set())]
        if slot == late_slot:
            present.remove(7)
        bench.send_slot(slot, present)
        if slot == late_slot + 1:
            bench.advance_ns(mapping.slot_time(late_slot) + bench.deadline_ns + 3_000)
            station = bench.stations[7]
            bench.send_record(station, bench.slot_record(station, late_slot))
    bench.settle(first + 7)
    bench.compare()
    frames = bench.compare_settled()
    late = [r for _, _, records in frames[0].get(late_slot, {}).values() for r in records
            if r.stream == 7]
    env.check(late and late[0].code == bm.CODE_NONE and late[0].late,
              "late record sent as measured with the late bit")
    for index in range(2):
        counts = bench.check_sender(index)
        resent = sum(count - 1 for count in counts.values())
        env.expect_eq(resent, 0, f"dest {index} resends with every ack delivered")
    bench.quiet_point()
    bench.check_counters(["al_st_close", "al_late", "sb_nodata"])
    for name in ("tt_abandon", "tt_giveup", "tt_buf_full", "tt_ctl_replay", "tt_ctl_drop"):
        env.expect_eq(bench.counter_at(name), 0, f"counter {name}")
    bench.check_tx_counts()
    bench.check_settled_wire()


def test_recovery(env):
    """Recovery target over at least 200 lost records (the CI length): 32
    streams for 160 slots, and on until 215 first sends are lost. One miss
    in 200 is the most the 99.5 % target allows, so a smaller sample fails
    on a single late recovery."""
    bench = run_recovery(env, int(os.environ.get("BPDC_RECOVERY_SLOTS", "160")),
                         streams=env.model.num_streams, min_lost=215)
    env.check(bench.recovery_counted >= 200,
              f"{bench.recovery_counted} lost records measured, at least 200")


def test_recovery_long(env):
    """Recovery target over at least 2,000 lost records: 32 streams for
    1,550 slots, with about 4 % of first sends lost, and on until 2,100
    first sends are lost, so that at least 2,000 lost records are measured
    once those lost before their stream's first packet are set apart."""
    bench = run_recovery(env, int(os.environ.get("BPDC_RECOVERY_SLOTS", "1550")),
                         streams=env.model.num_streams, min_lost=2_100)
    env.check(bench.recovery_counted >= 2_000,
              f"{bench.recovery_counted} lost records measured, at least 2,000")


def test_outage_512(env):
    """Every one of 512 streams loses 50 slots to a link outage, then its
    records come back measured in the settled stream. The stations resend
    the lost packets on NAK in the port time that first sends leave free,
    and every stream is checked from the 30th slot after the outage. The
    last frame of 512 records is read once it has left the port. The NAK
    timers are set in the port's own time (1 ms, give-up after one NAK),
    since slot times here are scaled and the wire is not.

    The build takes the default ring. A frame of 512 records (2,256 ring
    words) is written faster than the port sends it, and a 64 KiB ring
    holds 1,484 ring words beside the reserve, so the abandon rule drops its
    oldest entries, sent or not (transmit transport chapter, sections
    Abandon rule and Buffer sizing). No abandon or skip is expected at the
    default size."""
    streams = env.model.num_streams
    outage = 50
    after = 40
    bench = SettledBench(env, streams=streams, rate=10, base_ns=2_000_000, deadline_ns=40_000,
                         horizon_ns=200_000, future_ns=40_000, offnom_ns=10_000,
                         rt=(False, False), settled=(True, False), dests=(True, False),
                         timers={"ACK_DELAY": 1_000, "NAK_DELAY": 10_000, "NAK_BACKOFF": 20_000,
                                 "GIVEUP": 1, "ARRIVAL_ALLOW": 2_100, "RETX_TIMEOUT": 3_000})
    bench.bring_up()
    first = bench.first_slot() + 1
    for slot in range(first, first + 3):
        bench.send_slot_linked(slot)
    for station in bench.stations:
        station.up.hold = True
    for slot in range(first + 3, first + 3 + outage):
        bench.send_slot_linked(slot)
    for station in bench.stations:
        station.up.hold = False
    back = first + 3 + outage
    for slot in range(back, back + after):
        bench.send_slot_linked(slot)
    # The last frame of 512 records takes about 57 us on the wire alone
    frame_ns = streams * bm.RECORD_BYTES * 8 // 10
    bench.settle(back + after - 1, extra_ns=60_000 + frame_ns)
    frames = bench.received_frames(0)
    settled_slots = range(back + 30, back + after)
    measured = 0
    for slot in settled_slots:
        records = [r for _, _, rs in frames.get(slot, {}).values() for r in rs]
        env.expect_eq(len(records), streams, f"slot {slot} settled records")
        measured += sum(1 for r in records if r.code == bm.CODE_NONE)
    env.expect_eq(measured, streams * len(settled_slots),
                  "every stream measured again from the 30th slot after the outage")
    late = {}
    for slot in range(back, back + after):
        records = [r for _, _, rs in frames.get(slot, {}).values() for r in rs]
        late[slot - back] = sum(1 for r in records if r.code == bm.CODE_NONE)
    resent = sum(len(s.resent) for s in bench.stations)
    first_full = min((k for k, v in late.items() if v == streams), default=None)
    env.notes.append(f"{streams} streams, {outage}-slot outage, {resent} records resent, "
                     f"all streams measured from slot {first_full} after the outage, "
                     f"{bench.counter_at('tt_abandon')} settled entries abandoned")
    bench.compare_settled(dests=(0,), slots=range(first, first + 3))
    env.expect_eq(bench.counter_at("tt_abandon"), 0, "counter CNT_TT_ABANDON")
    env.expect_eq(bench.counter_at("tt_buf_full"), 0, "counter CNT_TT_BUF_FULL")
    env.expect_eq(bench.counter_at("rxt_no_records"), 0, "counter CNT_RXT_NO_RECORDS")
    env.expect_eq(bench.counter("rx_fifo_drop"), 0, "counter CNT_RX_FIFO_DROP")
    bench.check_sender(0)


def test_ecc_poison(env):
    """A double-bit error injected into a late record that waits for its
    settled close: poisoned, replaced by a flagged substitute, counted, and
    its stream drains once disabled."""
    bench = SettledBench(env, **recovery_parameters())
    bench.bring_up()
    env.write(Reg.IRQ_ENABLE, 1 << bm.IRQ_BITS["poison"])
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    target = first + 2
    for slot in range(first, first + 6):
        present = [s for s in range(len(bench.stations)) if not (slot == target and s == 5)]
        bench.send_slot(slot, present)
        if slot == target + 1:
            # Every record of this slot is written before the injection
            bench.advance_ns(mapping.slot_time(target + 1) + 8_000)
            bench.ecc_inject(2, 5)
            station = bench.stations[5]
            bench.send_record(station, bench.slot_record(station, target))
    bench.settle(first + 5)
    bench.compare()
    frames = bench.compare_settled()
    record = [r for _, _, rs in frames[0].get(target, {}).values() for r in rs if r.stream == 5]
    env.check(record and record[0].code != bm.CODE_NONE,
              "poisoned record replaced by a flagged substitute")
    env.expect_eq(bench.counter_at("rs_poison"), 1, "counter CNT_RS_POISON")
    status, _ = env.read(Reg.IRQ_STATUS)
    env.check(status & (1 << bm.IRQ_BITS["poison"]), "IRQ_POISON set")
    env.expect_eq(env.read(ECC_INJECT)[0] & 0x3, 0, "ECC_INJECT MODE reads 0 once used")

    env.write(Reg.STREAM_SEL, 5)
    env.write(Reg.STREAM_CTRL, 0)
    bench.settle(first + 6 + bench.model.span())
    env.expect_eq(env.read(Reg.STREAM_CTRL)[0], 0x2, "stream 5 drained after the poisoned record")


def test_nak_replay(env):
    """A NAK from a control center resends its entry once; the same NAK
    replayed is rejected by the control replay rule and resends nothing."""
    bench = SettledBench(env, **recovery_parameters(), timers={"RETX_TIMEOUT": 0xFFFFFF})
    bench.bring_up()
    peer = bench.centers[0].settled
    peer.acking = False
    peer.naking = False
    first = bench.first_slot() + 1
    for slot in range(first, first + 2):
        bench.send_slot(slot)
    bench.settle(first)
    if not env.check(peer.sends, "settled packets sent to the primary"):
        return
    target = min(key for _, key, _ in peer.sends)
    packet = peer.send_control(bm.PTYPE_NAK, False, [(0, 1), (0, 0), (0, 0), (0, 0)],
                               ack_epoch=target[0], ack_high=target[1])
    bench.advance_to(env.bridge.cycle + cycles(10_000))
    resends = [c for c, key, _ in peer.sends if key == target]
    env.expect_eq(len(resends), 2, "entry sent again once on the NAK")
    replays = bench.counter_at("tt_ctl_replay")
    bench.bridge.rx(peer.frame(packet))
    bench.advance_to(env.bridge.cycle + cycles(10_000))
    env.expect_eq(len([c for c, key, _ in peer.sends if key == target]), 2,
                  "replayed NAK resends nothing")
    env.expect_eq(bench.counter_at("tt_ctl_replay"), replays + 1, "counter CNT_TT_CTL_REPLAY")
    peer.acking = True
    peer.receiver.ack_due = env.bridge.cycle
    peer.schedule()
    bench.settle(first + 1)
    bench.check_sender(0)
    bench.compare_settled()


def test_lost_acks(env):
    """Half the primary's acks and NAKs are lost on the way to the block.
    Entries are resent by timeout, the center acks the duplicates, and
    every entry is freed without an abandon."""
    bench = SettledBench(env, **recovery_parameters(),
                         center_link={"up": {"loss": 0.5, "delay": cycles(5_000)}},
                         timers={"RETX_TIMEOUT": 200, "GIVEUP": 30})
    bench.bring_up()
    first = bench.first_slot() + 1
    for slot in range(first, first + 20):
        bench.send_slot(slot)
    bench.settle(first + 19)
    bench.quiet_point()
    bench.control(align=False)
    bench.advance_to(env.bridge.cycle + cycles(2_000_000))
    bench.compare()
    bench.compare_settled()
    counts = bench.check_sender(0)
    resent = sum(count - 1 for count in counts.values())
    env.check(resent > 0, f"primary resent {resent} packets after lost acks")
    peer = bench.centers[0].settled
    acked = set()
    for _, header, _ in peer.delivered:
        if header.ptype == bm.PTYPE_ACK:
            acked |= {(header.ack_epoch, seq) for seq in set(header.sequences()) | {header.ack_high}}
    unacked = sorted(set(peer.first) - acked)
    env.expect_eq(unacked[:4], [], "every primary entry acknowledged at the port in the end")
    for name in ("tt_abandon", "tt_giveup"):
        env.expect_eq(bench.counter_at(name), 0, f"counter {name}")
    bench.check_sender(1)
    bench.check_tx_counts()


def test_dest_stops_acking(env):
    """Backup silent at MTU 1500: its ring fills and is kept free by the
    abandon rule, while the primary's settled stream and both real-time
    leads are unaffected."""
    stop_acking_run(env, 1500)


def test_ring_full(env):
    """Backup silent at MTU 9000: one large segment per slot, so the ring
    bounds the entries kept."""
    stop_acking_run(env, 9000)


def test_table_full(env):
    """Backup silent at MTU 240: one record per segment, so the descriptor
    table bounds the entries kept."""
    stop_acking_run(env, 240, slots=24)


def test_abandon_giveup(env):
    """The primary's center stays silent for four slots, then alignment
    stops. Every entry is resent GIVEUP times by timeout, oldest first, and
    then given up and never sent again."""
    giveup = 2
    bench = SettledBench(env, **recovery_parameters(), timers={"RETX_TIMEOUT": 100,
                                                              "GIVEUP": giveup})
    bench.bring_up()
    peer = bench.centers[0].settled
    peer.acking = False
    peer.naking = False
    first = bench.first_slot() + 1
    for slot in range(first, first + 4):
        bench.send_slot(slot)
    bench.settle(first + 3)
    bench.quiet_point()
    bench.control(align=False)
    entries = len({key for _, key, _ in peer.sends})
    delay = bench.tick_cycles(100)
    bench.advance_to(env.bridge.cycle + entries * delay * (2 ** (giveup + 1)) + cycles(50_000))
    counts = bench.check_sender(0, giveup_bound=giveup)
    env.expect_eq(sorted(set(counts.values())), [1 + giveup],
                  f"each of {entries} entries sent 1 + GIVEUP times")
    order = []
    for _, key, _ in peer.sends:
        if counts[key] and key not in order:
            order.append(key)
    env.expect_eq(order, sorted(order), "entries given up oldest first")
    env.expect_eq(bench.counter_at("tt_giveup"), entries, "counter CNT_TT_GIVEUP")
    env.expect_eq(bench.counter_at("tt_abandon"), 0, "counter CNT_TT_ABANDON")
    bench.check_sender(1)


def test_epoch_renewal(env):
    """One settled packet of the old epoch stays unacknowledged across an
    epoch write. It is resent unchanged with the old epoch, no new-epoch
    settled packet leaves until its ack, and then the held frames follow
    from sequence 0."""
    bench = SettledBench(env, **recovery_parameters(), timers={"RETX_TIMEOUT": 300,
                                                              "GIVEUP": 60})
    bench.bring_up(epoch=0x10)
    peer = bench.centers[0].settled
    first = bench.first_slot() + 1
    peer.withhold_slots = {first}
    for slot in range(first, first + 2):
        bench.send_slot(slot)
    bench.settle(first + 1)
    if not env.check(peer.withheld, "old-epoch packet withheld from the acks"):
        return
    held = min(peer.withheld)

    env.write(Reg.EPOCH, 0x11)
    renewed = env.bridge.cycle_of_last_access
    for slot in range(first + 2, first + 5):
        bench.send_slot(slot)
    bench.settle(first + 4)
    peer.withheld.clear()
    release = env.bridge.cycle
    peer.receiver.ack_due = release
    peer.schedule()
    bench.advance_to(env.bridge.cycle + cycles(20_000))
    acks = [c for c, h, _ in peer.delivered
            if h.ptype == bm.PTYPE_ACK and c >= release and h.ack_epoch == held[0]
            and held[1] in set(h.sequences()) | {h.ack_high}]
    released = acks[0] if acks else env.bridge.cycle
    bench.settle(first + 5, extra_ns=60_000)

    new_epoch = [(c, key) for c, key, _ in peer.sends if key[0] == 0x11]
    early = [key for c, key in new_epoch if c < released]
    env.expect_eq(early, [], "no new-epoch settled packet before the old entry's ack")
    env.check(new_epoch, "new-epoch settled packets after the ack")
    env.expect_eq(min((key[1] for _, key in new_epoch), default=None), 0,
                  "new epoch starts at sequence 0")
    old_resends = [c for c, key, _ in peer.sends if key == held and c > renewed]
    env.check(old_resends, "old-epoch packet resent after the epoch write")
    rt_stream = bench.centers[0].rt_stream
    rt = [h.epoch for cycle, h, _ in bench.centers[0].packets
          if h.stream == rt_stream and cycle > renewed]
    env.check(rt and set(rt) == {0x11}, "real-time stream takes the new epoch at once")
    bench.check_sender(0)
    bench.compare_settled(dests=(0,))


def reset_in_settled_traffic(env):
    bench = SettledBench(env, **recovery_parameters())
    bench.bring_up()
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    for slot in range(first, first + 6):
        bench.send_slot(slot)
    bench.advance_ns(mapping.slot_time(first + 1) + bench.horizon_ns + 1_500)
    return bench, first


def test_reset_core_settled(env):
    """Core reset while settled packets are on the wire and unacknowledged,
    with an APB read set up in the first cycle after it; then the settled
    stream starts again under a new epoch."""
    bench, first = reset_in_settled_traffic(env)
    env.bridge.reset("core", 40)
    env.wait(40)
    value, err = env.read(Reg.ID)
    env.expect_eq((value, err), (bm.BLOCK_ID, 0), "read in the first cycle after the core reset")
    env.expect_eq(env.read(Reg.CTRL), (0, 0), "CTRL cleared by the core reset")
    env.expect_eq(bench.counter_at("tt_abandon"), 0, "counters cleared by the core reset")
    bench.restart(epoch=0x20)
    first = bench.first_slot() + 1
    for slot in range(first, first + 6):
        bench.send_slot(slot)
    bench.settle(first + 5)
    bench.compare()
    bench.compare_settled()
    for index in range(2):
        bench.check_sender(index)
    new = {key[0] for _, key, _ in bench.centers[0].settled.sends}
    env.expect_eq(new, {0x20}, "settled packets after the reset carry the new epoch only")


def test_reset_mac_settled(env):
    """MAC reset while settled packets are on the wire, with a control
    packet queued for the first MAC cycle after it and an APB read right
    after. Settled frames cut by the reset are resent by the sender rules."""
    bench, first = reset_in_settled_traffic(env)
    env.bridge.reset("mac", 30)
    env.wait(4)
    bench.bridge.rx(host_frame(bench, 64, index=98))
    value, err = env.read(Reg.ID)
    env.expect_eq((value, err), (bm.BLOCK_ID, 0), "read right after the MAC reset")
    bench.settle(first + 5, extra_ns=200_000)
    for index in range(2):
        frames = bench.received_frames(index)
        done = bench.settled_done()
        complete = [slot for slot, expect in bench.settled_expected.items()
                    if slot in done and
                    len(frames.get(slot, {})) == len(expect["packets"].get(index, []))]
        env.expect_eq(sorted(complete), sorted(done),
                      f"dest {index} every settled frame complete after the MAC reset")
        bench.check_sender(index)
    bench.compare_settled()


def test_close_coincide(env):
    """Real-time and settled closes fall together every slot at 25, 50, 100
    and 200 reports per second. The lead of each destination starts within
    480 core cycles of its deadline.

    Time is scaled by 500 here (base length 2 ms, deadline 40 us, horizon
    200 us), because at a 1 ms base the 5 us slot of 200 per second is
    shorter than the settled walk's pause threshold and no settled segment
    would be issued."""
    bench = SettledBench(env, streams=8, rate=50, base_ns=2_000_000, deadline_ns=40_000,
                         horizon_ns=200_000, future_ns=40_000, offnom_ns=4_000)
    bench.bring_up()
    for rate in (25, 50, 100, 200):
        if bench.model.align_en:
            bench.quiet_point()
            bench.control(align=False)
            bench.advance_to(env.bridge.cycle + 2_000)
        bench.expected = {}
        bench.settled_expected = {}
        bench.capture_start = sum(1 for _, _, abort in env.bridge.tx if not abort)
        bench.slots(rate=rate)
        bench.control()
        first = bench.first_slot() + 1
        slots = range(first + 5, first + 10)
        for slot in range(first, first + 10):
            bench.send_slot(slot)
        bench.settle(first + 9)
        latency = bench.lead_latency(slots)
        for dest, values in sorted(latency.items()):
            env.notes.append(f"{rate} per second: dest {dest} lead latency "
                             f"{min(values)} to {max(values)} core cycles")
        env.expect_eq(sorted(latency), [0, 1], f"{rate} per second: latency of both leads")
        bench.compare_settled()


def test_watchdog_loss(env):
    """At 10 reports per second the next packet comes only at the horizon,
    so a lost packet is found by the arrival watchdog alone. The watchdog
    runs one period (1,000 ticks) plus an allowance of 50 ticks, and its
    tail NAK brings the record back in time for the settled stream."""
    half_trip = cycles(5_000)
    bench = SettledBench(env, rate=10, deadline_ns=20_000, horizon_ns=100_000, future_ns=20_000,
                         timers={"ARRIVAL_ALLOW": 50, "NAK_DELAY": 30},
                         station_link={"up": {"delay": half_trip}, "down": {"delay": half_trip}})
    bench.bring_up()
    first = bench.first_slot() + 1
    target = first + 2
    lost = {2, 9}
    for slot in range(first, first + 5):
        if slot == target:
            for index in lost:
                bench.stations[index].up.hold = True
        bench.send_slot_linked(slot)
        for index in lost:
            bench.stations[index].up.hold = False
    bench.settle(first + 4)
    for index in lost:
        station = bench.stations[index]
        tails = [h for _, h in station.naks if h.flags & bm.FLAG_TAIL]
        env.check(tails, f"stream {index} tail NAK from the arrival watchdog")
    frames = bench.compare_settled()
    for index in lost:
        record = [r for _, _, rs in frames[0].get(target, {}).values() for r in rs
                  if r.stream == index]
        env.check(record and record[0].code == bm.CODE_NONE,
                  f"stream {index} lost record measured in the settled stream")
    bench.compare()


def test_window_horizon(env):
    """Build window 16 at 240 reports per second: a horizon whose span
    reaches the window is refused at the aligner enable, and at the largest
    accepted span a resend that arrives just before the horizon is still
    inside the window. A 2 ms base keeps the slot above the settled walk's
    pause threshold."""
    bench = SettledBench(env, rate=240, base_ns=2_000_000, deadline_ns=20_000,
                         horizon_ns=120_000, future_ns=10_000, offnom_ns=2_000,
                         station_link={"up": {"delay": cycles(45_000)},
                                       "down": {"delay": cycles(45_000)}},
                         timers={"NAK_DELAY": 20, "ARRIVAL_ALLOW": 120})
    bench.network()
    bench.set_phc()
    bench.slots()
    bench.timers()
    bench.destinations()
    bench.enable_streams()
    env.write(Reg.EPOCH, 0x10)
    span = bench.model.span()
    env.check(span >= bench.model.window, f"span {span} reaches the window {bench.model.window}")
    bench.control(expect_err=1)
    bench.horizon_ns = 110_000
    bench.slots()
    env.check(bench.model.span() < bench.model.window, f"span {bench.model.span()} below the window")
    bench.control()
    first = bench.first_slot() + 1
    target = first + 2
    for slot in range(first, first + 16):
        if slot == target:
            bench.stations[4].up.hold = True
        bench.send_slot_linked(slot)
        bench.stations[4].up.hold = False
    bench.settle(first + 15)
    env.check(4 in [s for s, _ in bench.lost_records], "stream 4 lost its record")
    frames = bench.compare_settled()
    record = [r for _, _, rs in frames[0].get(target, {}).values() for r in rs if r.stream == 4]
    env.check(record and record[0].code == bm.CODE_NONE,
              "resend near the horizon accepted inside the window")
    env.expect_eq(bench.counter("rxt_too_old"), 0, "counter CNT_RXT_TOO_OLD")


def test_ack_epoch(env):
    """Model counterexample M5. After an epoch renewal the new epoch reuses
    sequence 0. An ack of the old epoch that names sequence 0 must not free
    the new epoch's entry 0, which is still resent by timeout."""
    bench = SettledBench(env, **recovery_parameters(), timers={"RETX_TIMEOUT": 300,
                                                              "GIVEUP": 60})
    bench.bring_up(epoch=0x10)
    peer = bench.centers[0].settled
    first = bench.first_slot() + 1
    for slot in range(first, first + 2):
        bench.send_slot(slot)
    bench.settle(first + 1)
    peer.withheld.add((0x11, 0))
    env.write(Reg.EPOCH, 0x11)
    for slot in range(first + 2, first + 4):
        bench.send_slot(slot)
    bench.settle(first + 3)
    if not env.check((0x11, 0) in peer.first, "new-epoch sequence 0 sent"):
        return
    peer.send_control(bm.PTYPE_ACK, False, [(0, 0)] * 4, ack_epoch=0x10, ack_high=0)
    bench.advance_to(env.bridge.cycle + cycles(5_000))
    forged = peer.delivered[-1][0]
    bench.advance_to(env.bridge.cycle + 4 * bench.tick_cycles(300) + cycles(20_000))
    resent = [c for c, key, _ in peer.sends if key == (0x11, 0) and c > forged + ACK_SLACK_CYCLES]
    env.check(resent, "new-epoch entry 0 resent after an old-epoch ack naming sequence 0")
    peer.withheld.clear()
    peer.receiver.ack_due = env.bridge.cycle
    peer.schedule()
    bench.settle(first + 4)
    bench.check_sender(0)
    bench.compare_settled(dests=(0,))
    env.expect_eq(bench.counter_at("tt_abandon") + bench.counter_at("tt_giveup"), 0,
                  "no entry abandoned or given up")


def test_settled_no_key(env):
    """The backup's key phase is switched to a phase that holds no key for
    the settled closes of two slots. Those copies take their sequences but
    are never stored or sent, and count CNT_CR_TX_NO_KEY. The backup's
    center NAKs the gap until its give-up count, the block resends nothing
    for it, and the primary and the later backup frames are unaffected."""
    bench = SettledBench(env, **recovery_parameters(), rt=(True, False))
    bench.bring_up()
    backup = bench.centers[1]
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    keyless = (first + 2, first + 3)
    for slot in range(first, first + 12):
        bench.send_slot(slot)

        # The settled close of this slot was taken just now, so each switch
        # lands between two settled closes
        closed = mapping.slot_of(int(bench.now_ns() - bench.horizon_ns))
        if closed == keyless[0] - 1:
            bench.quiet_point()
            bench.set_dest_phase(backup, 1)
        elif closed == keyless[-1]:
            bench.quiet_point()
            bench.set_dest_phase(backup, 0)
    bench.settle(first + 11, extra_ns=400_000)

    cancelled = bench.model.counters[bm.COUNTER_INDEX["cr_tx_no_key"]]
    env.check(cancelled > 0, f"model: {cancelled} backup settled copies with no key")
    for slot in keyless:
        expect = bench.settled_expected.get(slot, {}).get("packets", {})
        env.expect_eq(expect.get(1), [], f"model: no backup settled segment of slot {slot}")
    bench.compare()
    bench.compare_settled()
    bench.check_sender(0)
    bench.check_sender(1, skipped=cancelled)
    bench.check_counters(["cr_tx_no_key"])

    peer = backup.settled
    naks = [header for _, header, _ in peer.delivered
            if header.ptype == bm.PTYPE_NAK and not header.flags & bm.FLAG_TAIL]
    env.expect_eq(len(naks), bench.timer_values["GIVEUP"],
                  "backup center NAKs the gap up to its give-up count")
    env.expect_eq(peer.receiver.missing(), [], "backup center gave up on the gap")
    resent = sum(1 for center in bench.centers for _, key, _ in center.settled.sends) - \
        sum(len({key for _, key, _ in center.settled.sends}) for center in bench.centers)
    env.expect_eq(resent, 0, "settled resends after the NAKs of sequences never stored")
    for name in ("tt_abandon", "tt_giveup", "tt_buf_full"):
        env.expect_eq(bench.counter_at(name), 0, f"counter {name}")
    bench.check_tx_counts()


def records_of(segment):
    body = segment[bm.SEG_HDR_BYTES:]
    return [bm.Record.unpack(body[bm.RECORD_BYTES * k:bm.RECORD_BYTES * (k + 1)])
            for k in range(len(body) // bm.RECORD_BYTES)]


def frame_streams(env, where, got, want, dropped):
    """Records of one frame against the model by stream, where the block
    may have left out the streams in dropped. Returns the streams seen."""
    streams = [record.stream for record in got]
    wanted = [record.stream for record in want]
    env.check(streams in (wanted, [s for s in wanted if s not in dropped]),
              f"{where} streams {streams}, expected {wanted} or without {sorted(dropped)}")
    by_stream = {record.stream: record for record in want}
    return streams, by_stream


def test_stream_drain_settled(env):
    """Stream 4 is disabled just after a real-time close that extrapolates
    from its anchor and a settled close that interpolates towards the same
    record, while that record still waits for its own settled close. The
    two frames of that instant may or may not carry stream 4, and no later
    frame does. Its new packets are refused, an enable is refused until it
    has drained, and once enabled again it starts from a cleared transport
    state (an older epoch and a lower sequence are accepted) and with no
    anchor (its first missing record gives no data)."""
    bench = SettledBench(env, **recovery_parameters())
    bench.bring_up()
    station = bench.stations[4]
    station.epoch = 9
    first = bench.first_slot() + 1
    mapping = bench.mapping()
    behind = int(bench.horizon_ns // mapping.period)
    absent = {first + 3} | set(range(first + 5, first + 12))
    others = [s for s in range(len(bench.stations)) if s != 4]
    disable_rt = first + 7
    disable_st = disable_rt - behind + 1
    for slot in range(first, disable_rt + 1):
        bench.send_slot(slot, others if slot in absent else None)

    # Both closes fall on one cycle; the disable follows the start of their walks
    close = mapping.slot_time(disable_rt) + bench.deadline_ns
    env.check(close == mapping.slot_time(disable_st) + bench.horizon_ns,
              "real-time and settled closes coincide")
    env.write(Reg.STREAM_SEL, 4)
    bench.advance_to(bench.phc.cycle_of(close) + 300)
    env.write(Reg.STREAM_CTRL, 0)
    env.expect_eq(env.read(Reg.STREAM_CTRL)[0], bench.model.stream_state(4),
                  "stream 4 disabled and draining")
    env.write(Reg.STREAM_CTRL, 1, expect_err=1)
    env.expect_eq(env.read(Reg.STREAM_CTRL)[0], bench.model.stream_state(4),
                  "refused enable changed nothing")
    env.expect_eq(env.read(Reg.STREAMS_ON)[0], len(others), "STREAMS_ON while draining")

    # Stream 4 keeps sending while it drains. Its last hold goes in the
    # settled walk of its last record, which can end well after the close,
    # so the read that the model expects drained waits for that walk.
    drained_at = None
    slot = disable_rt + 1
    while drained_at is None and slot < disable_rt + 3 * behind:
        bench.send_slot(slot)
        walk = bench.model.drain_walk(4)
        if walk is not None:
            env.expect_eq(walk, ("st", first + 4), "model: stream 4 drains in a settled walk")
            env.check(bench.await_settled_end(walk[1], bench.model.next_close()[2]),
                      f"settled walk of slot {walk[1]} ended before the next close")
        env.write(Reg.STREAM_SEL, 4)
        state = env.read(Reg.STREAM_CTRL)[0]
        env.expect_eq(state, bench.model.stream_state(4), f"stream 4 state at slot {slot}")
        if state & 0x2:
            drained_at = slot
        else:
            env.write(Reg.STREAM_CTRL, 1, expect_err=1)
        slot += 1
    if not env.check(drained_at is not None, "stream 4 drained"):
        return
    env.check(drained_at > first + 4 + behind - 1,
              f"stream 4 drained at slot {drained_at}, after the settled close of its last record")

    # Enable again with an older epoch and a lower sequence, and skip one slot
    bench.quiet_point()
    env.write(Reg.STREAM_SEL, 4)
    env.write(Reg.STREAM_CTRL, 1)
    enabled_slot = bench.model.rt_next
    station.epoch = 2
    station.next_seq = 5
    restart = bench.model.rt_next + 1
    bench.send_slot(restart, others)
    for slot in range(restart + 1, restart + 4):
        bench.send_slot(slot)
    bench.settle(restart + 3)

    # The two frames of the disable, by stream
    for kind, slot in (("real-time", disable_rt), ("settled", disable_st)):
        for index in range(2):
            if kind == "real-time":
                want = [r for packet in bench.expected[slot]["packets"].get(index, [])
                        for r in packet[2]]
                got = [r for cycle, decoded, header, payload, plain in bench.observed()[index]
                       if bench.slot_from_header(bm.SegmentHeader.unpack(plain[bm.THDR_BYTES:]))
                       == slot
                       for r in records_of(plain[bm.THDR_BYTES:])]
            else:
                want = bench.settled_expected[slot]["records"]
                got = [r for _, (_, _, records) in
                       sorted(bench.received_frames(index).get(slot, {}).items())
                       for r in records]
            where = f"dest {index} {kind} slot {slot}"
            streams, by_stream = frame_streams(env, where, got, want, {4})
            for record in got:
                if record.stream in by_stream:
                    bench.compare_record(f"{where} stream {record.stream}", record,
                                         by_stream[record.stream])
            env.notes.append(f"{where}: stream 4 {'sent' if 4 in streams else 'left out'}")

    bench.compare(skip_slots=(disable_rt,))
    bench.compare_settled(skip_slots=(disable_st,))
    for slot in range(disable_rt + 1, restart):
        records = [r for _, _, rs, *_ in bench.expected[slot]["packets"].get(0, []) for r in rs]
        env.check(all(r.stream != 4 for r in records) or slot >= enabled_slot,
                  f"model: slot {slot} without stream 4")
    codes = {slot: [r.code for _, _, rs, *_ in bench.expected[slot]["packets"].get(0, [])
                    for r in rs if r.stream == 4] for slot in range(restart, restart + 2)}
    env.expect_eq(codes, {restart: [bm.CODE_NODATA], restart + 1: [bm.CODE_NONE]},
                  "model: stream 4 has no anchor after the drain, then a record")
    env.check([h for _, h in station.acks if h.ack_epoch == 2],
              "stream 4 acknowledged under its older epoch after the enable")
    bench.quiet_point()
    bench.check_counters(["rxt_disabled", "al_drain_drop", "rxt_accept", "rxt_stale",
                          "sb_nodata", "sb_interp", "sb_extrap", "al_rt_close", "al_st_close"])
    for index in range(2):
        bench.check_sender(index)
