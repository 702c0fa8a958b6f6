#!/usr/bin/env python3
# =============================================================================
# gen_gcm_cases.py : cipher unit cases from the cryptography package
# =============================================================================

import argparse
import pathlib
import random
import struct
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))

import bpdc_model as bm  # noqa: E402

NUM_STREAMS = 16
DEST_STREAMS = ((0x8000, 0x8001), (0x8002, 0x8003))
SEED = 20260
GROUPS = 6
BURST_GROUPS = 2

# Expected receive outcomes, as the testbench numbers them
DATA, CONTROL, BAD_FRAME, CLEAR_REFUSED, NO_KEY, AUTH_FAIL, DROPPED = range(7)
OUTCOME_COUNTER = {DATA: "cr_data", CONTROL: "cr_control", BAD_FRAME: "cr_bad_frame",
                   CLEAR_REFUSED: "cr_clear_refused", NO_KEY: "cr_no_key",
                   AUTH_FAIL: "cr_auth_fail"}
COUNTED = ("cr_data", "cr_control", "cr_clear_refused", "cr_auth_fail", "cr_no_key",
           "cr_bad_frame", "cr_tx_no_key")


def words(data):
    data = data + bytes(-len(data) % 8)
    return [f"{w:016x}" for w in struct.unpack(f">{len(data) // 8}Q", data)]


def record_count(rng):
    """Mostly short packets, with both ends of the range present."""
    draw = rng.random()
    if draw < 0.08:
        return rng.choice((1, 69))
    if draw < 0.55:
        return rng.randint(1, 4)
    if draw < 0.8:
        return rng.randint(5, 20)
    return rng.randint(21, 69)


class Generator:
    def __init__(self, seed):
        self.rng = random.Random(seed)
        self.keys = {}
        self.lines = []
        self.packet_id = 0
        self.counts = dict.fromkeys(COUNTED, 0)

    def emit(self, *fields):
        self.lines.append(" ".join(str(f) for f in fields))

    def next_id(self):
        self.packet_id += 1
        return self.packet_id

    def new_key(self):
        return bytes(self.rng.randrange(256) for _ in range(32))

    # -------------------------------------------------------------------------
    # Keys
    # -------------------------------------------------------------------------

    def commit(self, slot, phase, background_delay=None):
        key = self.new_key()
        self.keys[(slot, phase)] = key
        if background_delay is None:
            self.emit("key", slot, phase, key.hex())
        else:
            self.emit("bgkey", slot, phase, background_delay, key.hex())

    def slots(self):
        return list(range(NUM_STREAMS + 2))

    # -------------------------------------------------------------------------
    # Receive
    # -------------------------------------------------------------------------

    def receive(self, usable, clear_en):
        """One packet from the parser, with its expected outcome."""
        rng = self.rng
        control = rng.random() < 0.2
        if control:
            dest = rng.randrange(2)
            slot = NUM_STREAMS + dest
            stream = DEST_STREAMS[dest][rng.randrange(2)]
            count = rng.randint(0, 4)
            header = bm.TransportHeader(ptype=rng.choice((bm.PTYPE_ACK, bm.PTYPE_NAK)),
                                        stream=stream, count=count, length=0,
                                        ranges=[(rng.randrange(256), rng.randrange(256))
                                                for _ in range(4)])
            payload = b""
        else:
            slot = stream = rng.randrange(NUM_STREAMS)
            count = record_count(rng)
            header = bm.TransportHeader(ptype=bm.PTYPE_DATA, stream=stream, count=count,
                                        length=128 * count)
            payload = bytes(rng.randrange(256) for _ in range(128 * count))
        header.epoch = rng.getrandbits(32)
        header.seq = rng.getrandbits(32)
        header.ack_epoch = rng.getrandbits(32) if control else 0
        header.ack_high = rng.getrandbits(32) if control else 0

        # Pick the case, then build the packet for it
        case = rng.choices(("good", "clear", "tamper_header", "tamper_body", "tamper_tag",
                            "no_key", "bad_length", "bad_version", "dir_out", "bad_good"),
                           weights=(50, 6, 4, 4, 4, 5, 3, 2, 2, 2))[0]
        if case == "tamper_body" and not payload:
            case = "tamper_tag"
        phases = [p for p in (0, 1) if (slot, p) in usable]
        if case == "no_key":
            phases = [p for p in (0, 1) if (slot, p) not in usable]
            if not phases:
                case = "good"
                phases = [0, 1]
        elif not phases:
            case = "no_key"
            phases = [0, 1]
        phase = rng.choice(phases)

        header.flags = bm.FLAG_KEY_PHASE * phase
        if case == "clear":
            header.flags = bm.FLAG_CLEAR | (bm.FLAG_KEY_PHASE * phase if rng.random() < 0.5 else 0)
        if case == "dir_out":
            header.flags |= bm.FLAG_DIR_OUT
        if case == "bad_version":
            header.version = 2
        key = usable.get((slot, phase), bytes(32)) if case != "clear" else None
        packet = bytearray(bm.seal(header, payload, key=key, direction=0))
        if case == "tamper_header":
            where = rng.choice((9, 12, 15, 17, 22, 25, 31))
            packet[where] ^= 1 << rng.randrange(8)
        elif case == "tamper_body":
            packet[32 + rng.randrange(len(payload))] ^= 1 << rng.randrange(8)
        elif case == "tamper_tag":
            packet[-1 - rng.randrange(16)] ^= 1 << rng.randrange(8)
        elif case == "bad_length":
            packet = packet[:-8] if rng.random() < 0.5 else packet + bytes(8)

        outcome = {"good": CONTROL if control else DATA, "tamper_header": AUTH_FAIL,
                   "tamper_body": AUTH_FAIL, "tamper_tag": AUTH_FAIL, "no_key": NO_KEY,
                   "bad_length": BAD_FRAME, "bad_version": BAD_FRAME, "dir_out": BAD_FRAME,
                   "bad_good": DROPPED}.get(case)
        if case == "clear":
            outcome = (CONTROL if control else DATA) if clear_en else CLEAR_REFUSED
        if case == "bad_good":
            outcome = DROPPED
        if outcome in OUTCOME_COUNTER:
            self.counts[OUTCOME_COUNTER[outcome]] += 1

        # The model's receive checks must reach the same outcome
        if case != "bad_good":
            model = self.model(usable, clear_en)
            failed, _, opened = model.open_packet(bytes(packet))
            reached = {None: CONTROL if control else DATA}.get(failed, failed)
            named = {"bad_frame": BAD_FRAME, "clear_refused": CLEAR_REFUSED, "no_key": NO_KEY,
                     "auth_fail": AUTH_FAIL}
            reached = named.get(reached, reached)
            if reached != outcome or (outcome == DATA and opened != payload):
                raise RuntimeError(f"case {case}: model reaches {failed}, expected {outcome}")

        accept = int(rng.random() < 0.85)
        gaps = int(rng.random() < 0.3)
        packet_id = self.next_id()
        self.emit("rx", packet_id, int(case != "bad_good"), accept, outcome, gaps,
                  len(packet) // 8, *words(bytes(packet)))
        if outcome == DATA:
            self.emit("plain", packet_id, len(payload) // 8, *words(payload))

    # -------------------------------------------------------------------------
    # Transmit
    # -------------------------------------------------------------------------

    def transmit(self, usable):
        """One data packet to seal: a segment of records to a destination,
        or of any length in whole blocks to a station's slot."""
        rng = self.rng
        slot = rng.choice(self.slots())
        if slot >= NUM_STREAMS:
            stream = DEST_STREAMS[slot - NUM_STREAMS][rng.randrange(2)]
            count = record_count(rng)
            length = 16 + 128 * count
        else:
            stream = slot
            count = 0
            length = 16 * rng.randint(1, 64)
        clear = rng.random() < 0.08
        phases = [p for p in (0, 1) if (slot, p) in usable]
        no_key = not clear and (not phases or rng.random() < 0.06)
        if no_key:
            phases = [p for p in (0, 1) if (slot, p) not in usable] or [0, 1]
        phase = rng.choice(phases) if phases else rng.randrange(2)
        if no_key and (slot, phase) in usable:
            no_key = False
        header = bm.TransportHeader(ptype=bm.PTYPE_DATA, stream=stream,
                                    flags=bm.FLAG_DIR_OUT | (bm.FLAG_CLEAR if clear else
                                                             bm.FLAG_KEY_PHASE * phase),
                                    count=count, length=length, epoch=rng.getrandbits(32),
                                    seq=rng.getrandbits(32))
        payload = bytes(rng.randrange(256) for _ in range(length))
        nonce = bm.nonce(stream, 1, header.epoch, header.seq)
        if clear or no_key:
            sealed = bm.seal(header, payload)
        else:
            sealed = bm.seal(header, payload, key=usable[(slot, phase)], direction=1)
        if no_key:
            self.counts["cr_tx_no_key"] += 1
        packet_id = self.next_id()
        plain = header.pack() + payload
        self.emit("tx", packet_id, slot, phase, int(clear), nonce.hex(), len(plain) // 8,
                  *words(plain))
        self.emit("txout", packet_id, int(no_key), len(sealed) // 8, *words(sealed))

    def control_tag(self, usable):
        """An ack or NAK to a station, whose tag alone is sealed."""
        rng = self.rng
        slot = rng.randrange(NUM_STREAMS)
        clear = rng.random() < 0.08
        phases = [p for p in (0, 1) if (slot, p) in usable]
        no_key = not clear and (not phases or rng.random() < 0.06)
        if no_key:
            phases = [p for p in (0, 1) if (slot, p) not in usable] or [0, 1]
        phase = rng.choice(phases) if phases else rng.randrange(2)
        if no_key and (slot, phase) in usable:
            no_key = False
        header = bm.TransportHeader(ptype=rng.choice((bm.PTYPE_ACK, bm.PTYPE_NAK)), stream=slot,
                                    flags=bm.FLAG_DIR_OUT | (bm.FLAG_CLEAR if clear else
                                                             bm.FLAG_KEY_PHASE * phase),
                                    count=rng.randint(0, 4), epoch=rng.getrandbits(32),
                                    seq=rng.getrandbits(32), ack_epoch=rng.getrandbits(32),
                                    ack_high=rng.getrandbits(32),
                                    ranges=[(rng.randrange(256), rng.randrange(256))
                                            for _ in range(4)])
        nonce = bm.nonce(slot, 1, header.epoch, header.seq)
        if clear or no_key:
            tag = bytes(16)
        else:
            tag = bm.seal(header, b"", key=usable[(slot, phase)], direction=1)[-16:]
        if no_key:
            self.counts["cr_tx_no_key"] += 1
        packet_id = self.next_id()
        self.emit("ctl", packet_id, slot, phase, int(clear), nonce.hex(), header.pack().hex())
        self.emit("ctltag", packet_id, int(no_key), tag.hex())

    # -------------------------------------------------------------------------
    # Groups
    # -------------------------------------------------------------------------

    def group(self, index, clear_en, rx_count, tx_count, ctl_count, burst=False):
        """Commits first, then traffic in both directions with background
        commits to phases that no packet of the group uses. A burst group
        is driven with no idle cycle on either input."""
        rng = self.rng
        self.emit("group", index, int(clear_en), int(burst))
        if index == 0:
            for slot in self.slots():
                if slot % 5 != 4:
                    self.commit(slot, 0)
        else:
            for slot in rng.sample(self.slots(), 4):
                self.commit(slot, rng.randrange(2))
        usable = dict(self.keys)

        # Background commits go to phases this group never touches
        untouched = [(slot, phase) for slot in self.slots() for phase in (0, 1)
                     if (slot, phase) not in usable]
        background = rng.sample(untouched, min(3, len(untouched)))
        quiet = set(background)
        for slot, phase in background:
            self.commit(slot, phase, background_delay=rng.randint(20, 2000))

        for _ in range(rx_count):
            self._avoiding(self.receive, usable, quiet, clear_en)
        for _ in range(tx_count):
            self._avoiding(self.transmit, usable, quiet)
        for _ in range(ctl_count):
            self._avoiding(self.control_tag, usable, quiet)
        self.emit("end", index, *(self.counts[name] for name in COUNTED))

    def _avoiding(self, method, usable, quiet, *args):
        """Draw again until the packet does not use a background phase."""
        for _ in range(50):
            mark = len(self.lines)
            state = self.rng.getstate()
            counts = dict(self.counts)
            packet_id = self.packet_id
            method(usable, *args)
            used = self.last_slot_phase(mark)
            if used not in quiet:
                return
            del self.lines[mark:]
            self.counts = counts
            self.packet_id = packet_id
            self.rng.setstate(state)
            self.rng.random()
        raise RuntimeError("no packet avoids the background commits")

    def last_slot_phase(self, mark):
        fields = self.lines[mark].split()
        if fields[0] in ("tx", "ctl"):
            return int(fields[2]), int(fields[3])
        first = int(fields[7], 16)
        stream = (first >> 32) & 0xFFFF
        phase = (first >> 25) & 1
        if stream >= NUM_STREAMS:
            for dest, streams in enumerate(DEST_STREAMS):
                if stream in streams:
                    return NUM_STREAMS + dest, phase
        return stream, phase

    # -------------------------------------------------------------------------
    # Commits under line-rate traffic
    # -------------------------------------------------------------------------

    def rekey_group(self, index, rx_per_step=4, tx_per_step=4, ctl_per_step=3):
        """Phase 0 of every slot first, then each slot's phase 1 and then its
        phase 0 again, one commit per step, with minimum-size sealed packets
        driven in both directions without an idle cycle while it runs. A
        step's packets use neither its own commit's phase nor the next one's,
        so every outcome is known. The first packet of each direction in a
        step uses the phase written by the step before. The commit starts up
        to 15 cycles into its step, so its write meets lookups at varying
        points of the traffic."""
        rng = self.rng
        self.emit("group", index, 0, 1)
        for slot in self.slots():
            self.commit(slot, 0)
        targets = []
        for phase in (1, 0):
            order = self.slots()
            rng.shuffle(order)
            targets += [(slot, phase) for slot in order]

        for step, target in enumerate(targets):
            key = self.new_key()
            self.emit("step", target[0], target[1], rng.randint(0, 15), key.hex())
            following = targets[step + 1] if step + 1 < len(targets) else None
            usable = {used: k for used, k in self.keys.items() if used not in (target, following)}
            previous = targets[step - 1] if step > 0 else None
            for count, method in ((rx_per_step, self.rekey_receive),
                                  (tx_per_step, self.rekey_transmit),
                                  (ctl_per_step, self.rekey_control)):
                for number in range(count):
                    method(usable, previous if number == 0 else None)
            self.keys[target] = key
        self.emit("end", index, *(self.counts[name] for name in COUNTED))

    def pick(self, usable, first, stations_only=False):
        """A usable slot and phase, the one just written if there is one."""
        choices = sorted(used for used in usable if not stations_only or used[0] < NUM_STREAMS)
        if first is not None and first in usable and (not stations_only or first[0] < NUM_STREAMS):
            return first
        return self.rng.choice(choices)

    def rekey_receive(self, usable, first):
        """A one-record data packet from a station or an ack or NAK from a
        control center, sealed and good."""
        rng = self.rng
        slot, phase = self.pick(usable, first)
        if slot >= NUM_STREAMS:
            header = bm.TransportHeader(ptype=rng.choice((bm.PTYPE_ACK, bm.PTYPE_NAK)),
                                        stream=DEST_STREAMS[slot - NUM_STREAMS][rng.randrange(2)],
                                        count=rng.randint(0, 4), length=0,
                                        ack_epoch=rng.getrandbits(32),
                                        ack_high=rng.getrandbits(32),
                                        ranges=[(rng.randrange(256), rng.randrange(256))
                                                for _ in range(4)])
            payload = b""
            outcome = CONTROL
        else:
            header = bm.TransportHeader(ptype=bm.PTYPE_DATA, stream=slot, count=1, length=128)
            payload = bytes(rng.randrange(256) for _ in range(128))
            outcome = DATA
        header.flags = bm.FLAG_KEY_PHASE * phase
        header.epoch = rng.getrandbits(32)
        header.seq = rng.getrandbits(32)
        packet = bm.seal(header, payload, key=usable[(slot, phase)], direction=0)
        failed, _, opened = self.model(usable, False).open_packet(packet)
        if failed is not None or opened != payload:
            raise RuntimeError(f"rekey packet on slot {slot} phase {phase}: model reaches {failed}")
        self.counts[OUTCOME_COUNTER[outcome]] += 1
        packet_id = self.next_id()
        self.emit("rx", packet_id, 1, int(rng.random() < 0.85), outcome, 0, len(packet) // 8,
                  *words(packet))
        if outcome == DATA:
            self.emit("plain", packet_id, len(payload) // 8, *words(payload))

    def rekey_transmit(self, usable, first):
        """A sealed data packet of one block."""
        rng = self.rng
        slot, phase = self.pick(usable, first)
        stream = slot if slot < NUM_STREAMS else DEST_STREAMS[slot - NUM_STREAMS][rng.randrange(2)]
        header = bm.TransportHeader(ptype=bm.PTYPE_DATA, stream=stream,
                                    flags=bm.FLAG_DIR_OUT | bm.FLAG_KEY_PHASE * phase,
                                    length=16, epoch=rng.getrandbits(32), seq=rng.getrandbits(32))
        payload = bytes(rng.randrange(256) for _ in range(16))
        sealed = bm.seal(header, payload, key=usable[(slot, phase)], direction=1)
        packet_id = self.next_id()
        plain = header.pack() + payload
        self.emit("tx", packet_id, slot, phase, 0,
                  bm.nonce(stream, 1, header.epoch, header.seq).hex(), len(plain) // 8,
                  *words(plain))
        self.emit("txout", packet_id, 0, len(sealed) // 8, *words(sealed))

    def rekey_control(self, usable, first):
        """An ack or NAK to a station, whose tag alone is sealed."""
        rng = self.rng
        slot, phase = self.pick(usable, first, stations_only=True)
        header = bm.TransportHeader(ptype=rng.choice((bm.PTYPE_ACK, bm.PTYPE_NAK)), stream=slot,
                                    flags=bm.FLAG_DIR_OUT | bm.FLAG_KEY_PHASE * phase,
                                    count=rng.randint(0, 4), epoch=rng.getrandbits(32),
                                    seq=rng.getrandbits(32), ack_epoch=rng.getrandbits(32),
                                    ack_high=rng.getrandbits(32),
                                    ranges=[(rng.randrange(256), rng.randrange(256))
                                            for _ in range(4)])
        tag = bm.seal(header, b"", key=usable[(slot, phase)], direction=1)[-16:]
        packet_id = self.next_id()
        self.emit("ctl", packet_id, slot, phase, 0,
                  bm.nonce(slot, 1, header.epoch, header.seq).hex(), header.pack().hex())
        self.emit("ctltag", packet_id, 0, tag.hex())

    def model(self, usable, clear_en):
        model = bm.Model({"NUM_STREAMS": NUM_STREAMS})
        model.keys = dict(usable)
        model.clear_en = clear_en
        for dest, (rt_stream, settled_stream) in enumerate(DEST_STREAMS):
            model.dests[dest].rt_stream = rt_stream
            model.dests[dest].settled_stream = settled_stream
        return model


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--out", default=None)
    parser.add_argument("--rekey", action="store_true",
                        help="commits of every slot under line-rate traffic")
    args = parser.parse_args()
    if args.out is None:
        args.out = str(HERE / "cases" / ("gcm_rekey.txt" if args.rekey else "gcm_unit.txt"))

    generator = Generator(args.seed)
    if args.rekey:
        generator.rekey_group(0)
    else:
        generator.group(0, True, rx_count=16, tx_count=8, ctl_count=6)
        for index in range(1, GROUPS):
            generator.group(index, False, rx_count=20, tx_count=10, ctl_count=8)
        for index in range(GROUPS, GROUPS + BURST_GROUPS):
            generator.group(index, False, rx_count=24, tx_count=14, ctl_count=10, burst=True)
    command = "dv/tests/gen_gcm_cases.py" + (" --rekey" if args.rekey else "")
    header = [f"# Generated by {command} --seed {args.seed}; do not edit",
              f"# {NUM_STREAMS} streams, destination streams "
              + " ".join(f"{a:#06x}/{b:#06x}" for a, b in DEST_STREAMS),
              "# counters at each end: " + " ".join(COUNTED)]
    pathlib.Path(args.out).write_text("\n".join(header + generator.lines) + "\n")


if __name__ == "__main__":
    main()
