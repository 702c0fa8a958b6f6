#!/usr/bin/env python3
# =============================================================================
# bpdc_subst_cases.py : substitution accuracy case generator
# =============================================================================

import argparse
import math
import pathlib
import random
import sys
from dataclasses import dataclass, field

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "model"))

import bpdc_model as bm  # noqa: E402
import bpdc_subst_model as sm  # noqa: E402

RSRC_RECORD = 0
RSRC_ANCHOR = 1
RSRC_NONE = 2
RSRC_NEXT = 3

KIND_EXACT = 0
KIND_PHASOR = 1
KIND_MAGNITUDE = 2

RECORD_MAX = 1 << 14
STREAM_MAX = 1 << 9

# Slot periods of 10 and 50 reports per second
PERIOD_10 = 100_000_000
PERIOD_50 = 20_000_000

# An interpolated phasor whose residual lies this near half a turn may take
# either wrap, so only its magnitude is held to the target
WRAP_TIE_TURNS = 2.0 ** -20

FIELDS = ("hold settled sec ns slot_index stream present index late offnom anchor_valid "
          "anchor first last frame_records next_valid next_index gap_pos gap_len").split()


# =============================================================================
# Jobs and records
# =============================================================================

@dataclass
class Job:
    hold: int = 0
    settled: int = 0
    sec: int = 0
    ns: int = 0
    slot_index: int = 0
    stream: int = 0
    present: int = 0
    index: int = 0
    late: int = 0
    offnom: int = 0
    anchor_valid: int = 0
    anchor: int = 0
    first: int = 0
    last: int = 0
    frame_records: int = 1
    next_valid: int = 0
    next_index: int = 0
    gap_pos: int = 0
    gap_len: int = 0


@dataclass
class Case:
    name: str
    job: Job
    reads: list = field(default_factory=list)
    expected: list = field(default_factory=list)
    kinds: list = field(default_factory=list)
    clean: int = 0
    code: int = 0
    inputs: tuple = ()


def words(record):
    raw = record.pack()
    return [int.from_bytes(raw[8 * k:8 * k + 8], "big") for k in range(16)]


def head(word, code, late, offnom, stream):
    flags = (code << 5) | (late << 4) | (offnom << 3)
    return (word & ~0xFFFFFF & (2**64 - 1)) | (flags << 16) | stream


def slot_word(job):
    return ((job.sec & 0xFFFFFFFF) << 32) | job.ns


def split_time(total_ns):
    total_ns %= (1 << 32) * bm.NS_PER_SEC
    return total_ns // bm.NS_PER_SEC, total_ns % bm.NS_PER_SEC


class Maker:
    def __init__(self, seed, num_phasors=12):
        self.rng = random.Random(seed)
        self.num_phasors = num_phasors
        self.cases = []

    # -------------------------------------------------------------------------
    # Random values
    # -------------------------------------------------------------------------

    def component(self):
        return self.rng.randint(-2**31, 2**31 - 1)

    def phasor(self):
        """Half from the whole square, half at a magnitude spread evenly in
        log between 2^16 and full scale."""
        if self.rng.random() < 0.5:
            return (self.component(), self.component())
        magnitude = 2.0 ** self.rng.uniform(16, 31)
        angle = self.rng.uniform(-math.pi, math.pi)
        return fixed_phasor(magnitude * math.cos(angle), magnitude * math.sin(angle))

    def phasors(self, count=12):
        return [self.phasor() for _ in range(count)]

    def frequency(self):
        if self.rng.random() < 0.2:
            return self.rng.randint(-2**31, 2**31 - 1)
        return self.rng.randint(-5_000_000, 5_000_000)

    def record(self, sec, ns, phasors=None, count=None, freq=None):
        phasors = phasors if phasors is not None else self.phasors()
        count = len(phasors) if count is None else count
        return bm.Record(station=self.rng.randrange(1 << 16), status=self.rng.randrange(1 << 16),
                         phasor_count=count, sec=sec, ns=ns,
                         freq=self.frequency() if freq is None else freq,
                         rocof=self.rng.randint(-2**31, 2**31 - 1), phasors=phasors)

    def stored(self, record):
        """Words of a record as the store holds them. Flags, stream and
        word 15 are filled with noise to show that they are rewritten."""
        data = words(record)
        data[0] |= (self.rng.randrange(256) << 16) | self.rng.randrange(1 << 16)
        data[15] = self.rng.randrange(1 << 64)
        return data

    def job(self, settled=0, present=0, anchor_valid=1, hold=0, sec=None, ns=None, **fields):
        sec = self.rng.randrange(1 << 32) if sec is None else sec
        ns = self.rng.randrange(bm.NS_PER_SEC) if ns is None else ns
        job = Job(hold=hold, settled=settled, sec=sec, ns=ns,
                  slot_index=self.rng.randrange(1 << 16), stream=self.rng.randrange(STREAM_MAX),
                  present=present, index=self.rng.randrange(RECORD_MAX),
                  late=0, offnom=0, anchor_valid=anchor_valid,
                  anchor=self.rng.randrange(RECORD_MAX), first=self.rng.randrange(2),
                  last=self.rng.randrange(2), frame_records=self.rng.randint(1, STREAM_MAX))
        for name, value in fields.items():
            setattr(job, name, value)
        return job

    # -------------------------------------------------------------------------
    # Expected output
    # -------------------------------------------------------------------------

    def output(self, case, code, source=None, phasors=None):
        """Sixteen output words of one code from the source record's words."""
        job = case.job
        kinds = [KIND_EXACT] * 16
        if code == sm.CODE_NONE:
            out = list(source)
            out[0] = head(source[0], code, job.late, job.offnom, job.stream)
        elif code == sm.CODE_NODATA:
            out = [0] * 16
            out[0] = head(0, code, 0, 0, job.stream)
            out[1] = slot_word(job)
        else:
            out = [0] * 16
            out[0] = head(source[0], code, 0, 0, job.stream)
            out[1] = slot_word(job)
            out[2] = source[2]
            count = min((source[0] >> 24) & 0xFF, self.num_phasors, 12)
            for k in range(count):
                if code == sm.CODE_HELD:
                    out[3 + k] = source[3 + k]
                    continue
                re, im = phasors[k]
                out[3 + k] = ((re & 0xFFFFFFFF) << 32) | (im & 0xFFFFFFFF)
                kinds[3 + k] = KIND_PHASOR
        case.expected = out
        case.kinds = kinds
        case.code = code

    # -------------------------------------------------------------------------
    # Cases
    # -------------------------------------------------------------------------

    def add(self, case):
        if case.reads:
            case.reads[-1] = case.reads[-1][:3] + (1,)
        self.cases.append(case)
        return case

    def realtime(self, name, dt_ns=None, freq=None, phasors=None, count=None, hold=0,
                 record_poison=None, anchor_poison=0, anchor_valid=1, sec=None, ns=None,
                 anchor_time=None, trailing=False):
        """A real-time job. record_poison None makes the record missing;
        0 or 1 makes it present, read clean or poisoned."""
        present = int(record_poison is not None)
        job = self.job(present=present, anchor_valid=anchor_valid, hold=hold, sec=sec, ns=ns)
        case = Case(name, job)
        if dt_ns is None:
            dt_ns = self.rng.randrange(sm.DT_LIMIT_NS)
        if anchor_time is None:
            anchor_time = split_time(sm.time_ns(job.sec, job.ns) - dt_ns)
        anchor = self.record(*anchor_time, phasors=phasors, count=count, freq=freq)
        anchor_words = self.stored(anchor)

        if present:
            measured = self.record(job.sec, job.ns)
            measured_words = self.stored(measured)
            job.late = self.rng.randrange(2)
            job.offnom = self.rng.randrange(2)
            case.reads.append((RSRC_RECORD, measured_words, record_poison, 0))
            if not record_poison:
                case.clean = 1
                if trailing:
                    case.reads.append((RSRC_ANCHOR, anchor_words, 0, 0))
                self.output(case, sm.CODE_NONE, measured_words)
                return self.add(case)
        if not anchor_valid:
            if not present:
                case.reads.append((RSRC_NONE, [0] * 16, 0, 0))
            self.output(case, sm.CODE_NODATA)
            return self.add(case)

        case.reads.append((RSRC_ANCHOR, anchor_words, anchor_poison, 0))
        if anchor_poison:
            self.output(case, sm.CODE_NODATA)
            return self.add(case)
        code, result = sm.extrapolated(anchor, job.sec, job.ns, hold, self.num_phasors)
        case.inputs = (anchor, None, job)
        self.output(case, code, anchor_words, result)
        return self.add(case)

    def settled(self, name, length=None, pos=None, rotation_turns=None, freq=None,
                later_freq=None, phasors=None, later_phasors=None, count=None, hold=0,
                record_poison=None, anchor_poison=0, later_poison=0, next_valid=1,
                anchor_valid=1, period_ns=PERIOD_50, offsets=(0, 0), late=0,
                mixed=False, later_count=None, trailing=False):
        """A settled job in a gap of length slots, pos slots after the
        settled anchor. The later end is rotated from the anchor by the
        predicted rotation plus rotation_turns, unless its phasors are given.
        Its magnitudes are within half of the anchor's, or independent of
        them when mixed. trailing has the store read both ends after a clean
        record."""
        length = self.rng.randint(sm.MIN_GAP, sm.MAX_GAP) if length is None else length
        pos = self.rng.randint(1, length - 1) if pos is None else pos
        present = int(record_poison is not None)
        job = self.job(settled=1, present=present, hold=hold, next_valid=next_valid,
                       anchor_valid=anchor_valid,
                       next_index=self.rng.randrange(RECORD_MAX), gap_pos=pos,
                       gap_len=length)
        slot_time = sm.time_ns(job.sec, job.ns)
        anchor_time = slot_time - pos * period_ns + offsets[0]
        later_time = slot_time + (length - pos) * period_ns + offsets[1]
        span = later_time - anchor_time
        freq_a = self.frequency() if freq is None else freq
        freq_b = int32(freq_a + self.rng.randint(-100_000, 100_000)) if later_freq is None \
            else later_freq
        points_a = phasors if phasors is not None else self.phasors()
        if later_phasors is not None:
            points_b = later_phasors
        else:
            points_b = []
            predicted = (freq_a + freq_b) * span / (2 * sm.TURN)
            for re, im in points_a:
                extra = self.rng.uniform(-0.5, 0.5) if rotation_turns is None \
                    else rotation_turns
                turn = 2 * math.pi * ((predicted + extra) % 1.0)
                scale = self.rng.uniform(0.5, 1.5)
                if mixed:
                    scale = 2.0 ** self.rng.uniform(16, 31) / max(abs(complex(re, im)), 1)
                z = complex(re, im) * scale * complex(math.cos(turn), math.sin(turn))
                points_b.append(fixed_phasor(z.real, z.imag))
        anchor = self.record(*split_time(anchor_time), phasors=points_a, count=count, freq=freq_a)
        later = self.record(*split_time(later_time), phasors=points_b, count=later_count,
                            freq=freq_b)
        anchor_words = self.stored(anchor)
        later_words = self.stored(later)
        case = Case(name, job)

        if present:
            measured = self.record(job.sec, job.ns)
            measured_words = self.stored(measured)
            job.late = late
            job.offnom = self.rng.randrange(2)
            case.reads.append((RSRC_RECORD, measured_words, record_poison, 0))
            if not record_poison:
                case.clean = 1
                if trailing:
                    case.reads.append((RSRC_ANCHOR, anchor_words, 0, 0))
                    case.reads.append((RSRC_NEXT, later_words, 0, 0))
                self.output(case, sm.CODE_NONE, measured_words)
                return self.add(case)
        if anchor_valid:
            case.reads.append((RSRC_ANCHOR, anchor_words, anchor_poison, 0))
        elif not present:
            case.reads.append((RSRC_NONE, [0] * 16, 0, 0))
        if next_valid:
            case.reads.append((RSRC_NEXT, later_words, later_poison, 0))
        if anchor_poison or not anchor_valid:
            self.output(case, sm.CODE_NODATA)
            return self.add(case)
        case.inputs = (anchor, later, job)
        code, result = sm.settled(anchor, None if later_poison or not next_valid else later,
                                  pos, length, job.sec, job.ns, hold, self.num_phasors)
        self.output(case, code, anchor_words, result)
        if code == sm.CODE_INTERP:
            margin = sm.wrap_margin(points_a, points_b, freq_a, freq_b, span, len(points_a))
            for k, near in enumerate(margin):
                axes = 0 in points_a[k] and 0 in points_b[k]
                if near < WRAP_TIE_TURNS and not axes and case.kinds[3 + k] == KIND_PHASOR:
                    case.kinds[3 + k] = KIND_MAGNITUDE
        return self.add(case)


def int32(value):
    return max(-2**31, min(2**31 - 1, int(round(value))))


def fixed_phasor(re, im):
    return int32(re), int32(im)


# =============================================================================
# Case sets
# =============================================================================

def edges(maker):
    rng = maker.rng
    full = 2**31 - 1
    corners = [(full, full), (-2**31, -2**31), (full, -2**31), (-2**31, full)]
    at_pi = [(-2**31, 0), (-full, 0), (-2**31, 1), (-2**31, -1), (-full, 1), (-full, -1),
             (-1_000_000, 1), (-1_000_000, -1), (full, 0), (0, full), (0, -2**31), (1, 0)]

    # Extrapolation
    maker.realtime("rt_zero_df", freq=0)
    maker.realtime("rt_zero_dt", dt_ns=0)
    maker.realtime("rt_negative_df", freq=-rng.randint(1, 5_000_000))
    maker.realtime("rt_most_negative_df", freq=-2**31)
    maker.realtime("rt_most_positive_df", freq=2**31 - 1)
    maker.realtime("rt_full_scale_corners", phasors=corners * 3)
    maker.realtime("rt_full_scale_quarter_turn", phasors=corners * 3, freq=2_500_000,
                   dt_ns=PERIOD_10)
    maker.realtime("rt_full_scale_eighth_turn", phasors=[(full, 0), (0, full), (-2**31, 0),
                                                        (0, -2**31)] * 3,
                   freq=1_250_000, dt_ns=PERIOD_10)
    maker.realtime("rt_angles_at_pi", phasors=at_pi, freq=10)
    maker.realtime("rt_angles_across_pi", phasors=at_pi, freq=-10)
    maker.realtime("rt_dt_ten_slots_at_10", dt_ns=10 * PERIOD_10)
    maker.realtime("rt_dt_ten_slots_at_10_slow", dt_ns=10 * PERIOD_10, freq=-4_999_999)
    maker.realtime("rt_dt_limit_less_one", dt_ns=sm.DT_LIMIT_NS - 1)
    maker.realtime("rt_dt_limit", dt_ns=sm.DT_LIMIT_NS)
    maker.realtime("rt_dt_eleven_slots_at_10", dt_ns=11 * PERIOD_10)
    maker.realtime("rt_dt_negative", dt_ns=-1)
    maker.realtime("rt_dt_one_slot_back", dt_ns=-PERIOD_50)
    maker.realtime("rt_dt_across_second", dt_ns=3 * PERIOD_50, sec=1000, ns=20_000_000)
    maker.realtime("rt_dt_across_seconds_wrap", dt_ns=3 * PERIOD_50, sec=0, ns=10_000_000)
    maker.realtime("rt_hold_mode", hold=1)
    maker.realtime("rt_hold_mode_past_limit", hold=1, dt_ns=sm.DT_LIMIT_NS + 5)
    maker.realtime("rt_hold_mode_phasor_count_4", hold=1, count=4)
    maker.realtime("rt_dt_two_seconds_inside", dt_ns=1_000_000_015, sec=77, ns=5)
    maker.realtime("rt_dt_three_seconds", dt_ns=3 * bm.NS_PER_SEC - 999_999_990, sec=77, ns=5)
    maker.realtime("rt_no_anchor", anchor_valid=0)
    maker.realtime("rt_anchor_poisoned", anchor_poison=1)
    maker.realtime("rt_present", record_poison=0)
    maker.realtime("rt_present_anchor_follows", record_poison=0, trailing=True)
    maker.realtime("rt_present_poisoned", record_poison=1)
    maker.realtime("rt_present_poisoned_hold", record_poison=1, hold=1)
    maker.realtime("rt_present_and_anchor_poisoned", record_poison=1, anchor_poison=1)
    maker.realtime("rt_present_poisoned_no_anchor", record_poison=1, anchor_valid=0)
    for count in (0, 1, 4, 11, 13, 255):
        maker.realtime(f"rt_phasor_count_{count}", count=count)
    maker.realtime("rt_hold_mode_phasor_count_255", hold=1, count=255)
    maker.realtime("rt_zero_phasors", phasors=[(0, 0)] * 12)
    maker.realtime("rt_small_phasors", phasors=[(k, -k) for k in range(-6, 6)])

    # Interpolation
    maker.settled("st_gap_one", length=2, pos=1)
    for pos in range(1, 9):
        maker.settled(f"st_gap_eight_pos_{pos}", length=9, pos=pos)
    for pos in (1, 4, 8):
        maker.settled(f"st_gap_eight_at_10_pos_{pos}", length=9, pos=pos, period_ns=PERIOD_10,
                      freq=4_900_000, later_freq=5_000_000)
    maker.settled("st_turns_apart", length=9, pos=5, period_ns=PERIOD_10, freq=-4_000_000,
                  later_freq=-4_100_000)
    maker.settled("st_turns_apart_full_df", length=9, pos=3, period_ns=PERIOD_10,
                  freq=2**31 - 1, later_freq=2**31 - 1)
    maker.settled("st_turns_apart_most_negative_df", length=9, pos=7, period_ns=PERIOD_10,
                  freq=-2**31, later_freq=-2**31)
    maker.settled("st_zero_df", freq=0, later_freq=0)
    maker.settled("st_opposite_df", freq=3_000_000, later_freq=-3_000_000)
    maker.settled("st_opposite_full_df", freq=2**31 - 1, later_freq=-2**31, length=9, pos=4,
                  period_ns=PERIOD_10)
    maker.settled("st_residual_half_turn", length=2, pos=1, freq=0, later_freq=0,
                  phasors=[(1 << 30, 0)] * 12, later_phasors=[(-(1 << 30), 0)] * 12)
    maker.settled("st_residual_half_turn_back", length=4, pos=3, freq=0, later_freq=0,
                  phasors=[(0, 1 << 30)] * 12, later_phasors=[(0, -(1 << 30))] * 12)
    maker.settled("st_later_fewer_phasors", later_count=4)
    for power in (17, 19, 22):
        for sign in (1, -1):
            offset = 2.0 ** -power
            tie = [fixed_phasor(-(2**30) * math.cos(2 * math.pi * offset),
                                sign * (2**30) * math.sin(2 * math.pi * offset))] * 12
            name = f"st_residual_{'below' if sign > 0 else 'above'}_half_turn_by_2e-{power}"
            maker.settled(name, length=3, pos=1, freq=0, later_freq=0,
                          phasors=[(1 << 30, 0)] * 12, later_phasors=tie)
    maker.settled("st_span_negative", length=2, pos=1, period_ns=PERIOD_50,
                  offsets=(30_000_000, -30_000_000))
    maker.settled("st_span_negative_anchor_fresh", length=2, pos=1, period_ns=PERIOD_50,
                  offsets=(10_000_000, -40_000_000))
    maker.settled("st_full_scale", phasors=corners * 3, length=4, pos=2)
    maker.settled("st_angles_at_pi", phasors=at_pi, later_phasors=at_pi, freq=0, later_freq=0)
    maker.settled("st_angles_across_pi", freq=0, later_freq=0, length=3, pos=1,
                  phasors=[(-2**31 + 5, 1_000_000 + k) for k in range(12)],
                  later_phasors=[(-2**31 + 5, -1_000_000 - k) for k in range(12)])
    maker.settled("st_offnom_anchors", offsets=(-900_000, 700_000))
    maker.settled("st_small_earlier", length=5, pos=2,
                  phasors=[(1 << 12, -(1 << 12))] * 12)
    maker.settled("st_small_earlier_large_later", length=2, pos=1, freq=0, later_freq=0,
                  phasors=[(1 << 12, -(1 << 12))] * 12,
                  later_phasors=[(1 << 30, 1 << 29)] * 12)
    maker.settled("st_large_earlier_small_later", length=2, pos=1, freq=0, later_freq=0,
                  phasors=[(1 << 30, 1 << 29)] * 12,
                  later_phasors=[(1 << 12, -(1 << 12))] * 12)
    maker.settled("st_one_lsb_earlier", length=2, pos=1, freq=0, later_freq=0,
                  phasors=[(1, 0)] * 6 + [(1, 1)] * 6, later_phasors=[(full, 0)] * 12)
    maker.settled("st_zero_earlier", length=3, pos=1, freq=0, later_freq=0,
                  phasors=[(0, 0)] * 12, later_phasors=[(0, 1 << 30)] * 12)
    maker.settled("st_zero_later", length=3, pos=1, freq=0, later_freq=0,
                  phasors=[(0, 1 << 30)] * 12, later_phasors=[(0, 0)] * 12)
    maker.settled("st_zero_both", freq=0, later_freq=0, phasors=[(0, 0)] * 12,
                  later_phasors=[(0, 0)] * 12)
    maker.settled("st_span_past_limit", length=9, pos=1, period_ns=PERIOD_10,
                  offsets=(-200_000_000, 0))
    maker.settled("st_gap_len_ten", length=10, pos=3)
    maker.settled("st_gap_pos_zero", length=5, pos=0)
    maker.settled("st_no_anchor_with_later", anchor_valid=0)
    maker.settled("st_present_poisoned_no_anchor_with_later", anchor_valid=0, record_poison=1)
    maker.settled("st_hold_mode_interpolates", hold=1)
    maker.settled("st_hold_mode_no_later", hold=1, next_valid=0)
    maker.settled("st_no_later", next_valid=0)
    maker.settled("st_no_later_past_limit", next_valid=0, length=9, pos=8, period_ns=PERIOD_10,
                  offsets=(-sm.DT_LIMIT_NS, 0))
    maker.settled("st_later_poisoned", later_poison=1)
    maker.settled("st_anchor_poisoned", anchor_poison=1)
    maker.settled("st_present", record_poison=0)
    maker.settled("st_present_late", record_poison=0, late=1)
    maker.settled("st_present_ends_follow", record_poison=0, trailing=True)
    maker.settled("st_present_poisoned", record_poison=1)
    maker.settled("st_present_poisoned_later_poisoned", record_poison=1, later_poison=1)
    for count in (1, 4, 13):
        maker.settled(f"st_phasor_count_{count}", count=count)


def randoms(maker, count):
    """Real-time and settled jobs in turn, one in ten in hold mode. Every
    fourth settled job has later ends of unrelated magnitude."""
    for k in range(count):
        hold = int(maker.rng.random() < 0.1)
        if k % 2 == 0:
            maker.realtime(f"rt_random_{k // 2}", hold=hold)
        elif k % 8 == 7:
            maker.settled(f"st_random_mixed_{k // 2}", mixed=True, hold=hold)
        else:
            maker.settled(f"st_random_{k // 2}", hold=hold)


# =============================================================================
# Cross-check
# =============================================================================

def direct(case):
    """The formulas evaluated as written, in radians and complex float64,
    as a check on the model's integer turn reduction."""
    anchor, later, job = case.inputs
    count = min(anchor.phasor_count, 12)
    points_a = np.array([complex(*p) for p in anchor.phasors[:count]])
    if case.code == sm.CODE_EXTRAP:
        dt = sm.delta_ns(job.sec, job.ns, anchor.sec, anchor.ns)
        theta = 2 * np.pi * anchor.freq * 1e-6 * dt * 1e-9
        return points_a * np.exp(1j * theta)
    points_b = np.array([complex(*p) for p in later.phasors[:count]])
    span = sm.delta_ns(later.sec, later.ns, anchor.sec, anchor.ns)
    rotation = 2 * np.pi * ((anchor.freq + later.freq) / 2) * 1e-6 * span * 1e-9
    difference = np.angle(points_b) - np.angle(points_a) - rotation
    delta = rotation + (np.mod(difference + np.pi, 2 * np.pi) - np.pi)
    weight = job.gap_pos / job.gap_len
    magnitude = np.abs(points_a) + weight * (np.abs(points_b) - np.abs(points_a))
    return magnitude * np.exp(1j * (np.angle(points_a) + weight * delta))


def cross_check(cases):
    """Largest difference in LSB between the model and the direct formulas,
    before rounding and saturation are applied to both."""
    worst = 0
    for case in cases:
        if case.code not in (sm.CODE_EXTRAP, sm.CODE_INTERP):
            continue
        for k, value in enumerate(direct(case)):
            if case.kinds[3 + k] != KIND_PHASOR:
                continue
            word = case.expected[3 + k]
            re = ((word >> 32) ^ 0x80000000) - 0x80000000
            im = ((word & 0xFFFFFFFF) ^ 0x80000000) - 0x80000000
            fixed = sm.to_fixed(np.array([value.real, value.imag]))
            worst = max(worst, abs(int(fixed[0]) - re), abs(int(fixed[1]) - im))
    return worst


# =============================================================================
# Output
# =============================================================================

def write(path, cases, command):
    with open(path, "w") as out:
        out.write(f"# {path.name} : jobs for the substitution accuracy testbench\n")
        out.write(f"# Generated by {command}. Do not edit.\n")
        out.write("# job NAME " + " ".join(f.upper() for f in FIELDS) + "\n")
        out.write("# rd SRC WORD POISON LAST DATA\n")
        out.write("# out WORD KIND DATA (kind 0 exact, 1 phasor within the tolerance)\n")
        out.write("# end CODE CLEAN\n")
        for case in cases:
            values = " ".join(str(getattr(case.job, name)) for name in FIELDS)
            out.write(f"job {case.name} {values}\n")
            for src, data, poison, last in case.reads:
                for index, word in enumerate(data):
                    final = index == 15
                    out.write(f"rd {src} {index} {int(final and bool(poison))} "
                              f"{int(final and bool(last))} {word:016x}\n")
            for index, (word, kind) in enumerate(zip(case.expected, case.kinds)):
                out.write(f"out {index} {kind} {word:016x}\n")
            out.write(f"end {case.code} {case.clean}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=400)
    parser.add_argument("--phasors", type=int, default=12)
    parser.add_argument("--output", default=str(HERE / "cases" / "subst_accuracy.txt"))
    args = parser.parse_args()

    maker = Maker(args.seed, args.phasors)
    edges(maker)
    randoms(maker, args.random)
    path = pathlib.Path(args.output)
    command = f"dv/tests/bpdc_subst_cases.py --seed {args.seed} --random {args.random}" + \
        (f" --phasors {args.phasors}" if args.phasors != 12 else "")
    worst = cross_check(maker.cases)
    if worst > 2:
        sys.exit(f"model and direct formulas differ by {worst} LSB")
    write(path, maker.cases, command)
    codes = {}
    for case in maker.cases:
        codes[case.code] = codes.get(case.code, 0) + 1
    print(f"{len(maker.cases)} jobs to {path} (codes {dict(sorted(codes.items()))}), "
          f"model within {worst} LSB of the direct formulas")


if __name__ == "__main__":
    main()
