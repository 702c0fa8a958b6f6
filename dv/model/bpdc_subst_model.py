# =============================================================================
# bpdc_subst_model.py : float64 model of extrapolation and interpolation
# =============================================================================

import numpy as np

# =============================================================================
# Constants
# =============================================================================

NS_PER_SEC = 1_000_000_000
FULL_SCALE = 1 << 31
DT_LIMIT_NS = 1 << 30
TOLERANCE_LSB = FULL_SCALE >> 20
MIN_GAP = 2
MAX_GAP = 9
MAX_PHASORS = 12

# An interpolated phasor whose residual lies this near half a turn may take
# either wrap, so only its magnitude is held to the target
WRAP_TIE_TURNS = 2.0 ** -20

# One turn is 1e15 when a frequency in µHz multiplies a time in ns
TURN = 10 ** 15

CODE_NONE = 0
CODE_HELD = 1
CODE_EXTRAP = 2
CODE_INTERP = 3
CODE_NODATA = 4


# =============================================================================
# Arithmetic
# =============================================================================

def time_ns(sec, ns):
    return (sec & 0xFFFFFFFF) * NS_PER_SEC + ns


def delta_ns(later_sec, later_ns, earlier_sec, earlier_ns):
    """later - earlier from two time words. The seconds are the low 32 bits
    of PTP seconds, so their difference is taken modulo 2^32 and read as
    signed."""
    seconds = (later_sec - earlier_sec) & 0xFFFFFFFF
    if seconds >= 1 << 31:
        seconds -= 1 << 32
    return seconds * NS_PER_SEC + later_ns - earlier_ns


def wrap_turns(turns):
    """Into [-1/2, 1/2) of a turn, which is [-pi, pi) in radians."""
    return turns - np.floor(turns + 0.5)


def to_fixed(values):
    """Round to nearest and saturate to signed 32 bits."""
    return np.clip(np.rint(values), -FULL_SCALE, FULL_SCALE - 1).astype(np.int64)


def as_array(phasors, count):
    array = np.zeros((count, 2), dtype=np.float64)
    for index, (re, im) in enumerate(list(phasors)[:count]):
        array[index] = (re, im)
    return array


def pack_phasors(array, count):
    """count phasors from the array, zero up to MAX_PHASORS."""
    fixed = to_fixed(array)
    result = [(int(fixed[k, 0]), int(fixed[k, 1])) for k in range(count)]
    return result + [(0, 0)] * (MAX_PHASORS - count)


def rotation_turns(freq, dt_ns):
    """Fraction of a turn of 2*pi * freq * 1e-6 * dt * 1e-9, reduced in
    integers first so that large products lose nothing."""
    return float((freq * dt_ns) % TURN) / TURN


def extrapolate(phasors, freq, dt_ns, count=MAX_PHASORS):
    """Each phasor rotated by 2*pi * freq * dt, freq in µHz and dt in ns."""
    points = as_array(phasors, count)
    angle = 2.0 * np.pi * rotation_turns(freq, dt_ns)
    cos, sin = np.cos(angle), np.sin(angle)
    rotated = np.stack([points[:, 0] * cos - points[:, 1] * sin,
                        points[:, 0] * sin + points[:, 1] * cos], axis=1)
    return pack_phasors(rotated, count)


def interpolate_exact(earlier, later, freq_earlier, freq_later, span_ns, pos, length,
                      count=MAX_PHASORS):
    """Float results of interpolation at pos of length slots from the
    earlier anchor. The rotation predicted by the mean frequency picks the
    number of whole turns between the anchors."""
    points_a = as_array(earlier, count)
    points_b = as_array(later, count)
    magnitude_a = np.hypot(points_a[:, 0], points_a[:, 1])
    magnitude_b = np.hypot(points_b[:, 0], points_b[:, 1])
    angle_a = np.arctan2(points_a[:, 1], points_a[:, 0]) / (2.0 * np.pi)
    angle_b = np.arctan2(points_b[:, 1], points_b[:, 0]) / (2.0 * np.pi)

    # Predicted rotation R in turns is numerator / denominator
    numerator = (freq_earlier + freq_later) * span_ns
    denominator = 2 * TURN
    predicted = float(numerator % denominator) / denominator
    residual = wrap_turns(angle_b - angle_a - predicted)

    # w * Delta modulo one turn: the whole turns of R are scaled exactly
    scaled = float((pos * numerator) % (length * denominator)) / (length * denominator)
    weight = pos / length
    angle = 2.0 * np.pi * (angle_a + scaled + weight * residual)
    magnitude = magnitude_a + weight * (magnitude_b - magnitude_a)
    return np.stack([magnitude * np.cos(angle), magnitude * np.sin(angle)], axis=1), residual


def interpolate(earlier, later, freq_earlier, freq_later, span_ns, pos, length,
                count=MAX_PHASORS):
    values, _ = interpolate_exact(earlier, later, freq_earlier, freq_later, span_ns, pos,
                                  length, count)
    return pack_phasors(values, count)


def wrap_margin(earlier, later, freq_earlier, freq_later, span_ns, count=MAX_PHASORS):
    """Distance in turns of each phasor's residual from the wrap point. A
    pair close to it is ill-conditioned, because one LSB decides the turn."""
    _, residual = interpolate_exact(earlier, later, freq_earlier, freq_later, span_ns, 1, 2,
                                    count)
    return 0.5 - np.abs(residual)


# =============================================================================
# Substitution rules
# =============================================================================

def phasor_count(anchor, num_phasors):
    return min(anchor.phasor_count, num_phasors, MAX_PHASORS)


def within_limit(value_ns):
    return 0 <= value_ns < DT_LIMIT_NS


def extrapolated(anchor, slot_sec, slot_ns, hold_mode, num_phasors=MAX_PHASORS):
    """Code and phasors of a substitute made from one clean anchor. Held
    phasors are the anchor's, up to its phasor count."""
    count = phasor_count(anchor, num_phasors)
    dt = delta_ns(slot_sec, slot_ns, anchor.sec, anchor.ns)
    if hold_mode or not within_limit(dt):
        kept = [tuple(p) for p in list(anchor.phasors)[:count]]
        return CODE_HELD, kept + [(0, 0)] * (MAX_PHASORS - len(kept))
    return CODE_EXTRAP, extrapolate(anchor.phasors, anchor.freq, dt, count)


def interpolated(earlier, later, pos, length, num_phasors=MAX_PHASORS):
    count = phasor_count(earlier, num_phasors)
    span = delta_ns(later.sec, later.ns, earlier.sec, earlier.ns)
    return CODE_INTERP, interpolate(earlier.phasors, later.phasors, earlier.freq, later.freq,
                                    span, pos, length, count)


def settled(earlier, later, pos, length, slot_sec, slot_ns, hold_mode,
            num_phasors=MAX_PHASORS):
    """Code and phasors of a settled substitute. earlier is the clean
    settled anchor or None, later the clean later end or None. Hold mode
    does not stop interpolation."""
    if earlier is None:
        return CODE_NODATA, [(0, 0)] * MAX_PHASORS
    if later is not None and MIN_GAP <= length <= MAX_GAP and 1 <= pos < length and \
            within_limit(delta_ns(later.sec, later.ns, earlier.sec, earlier.ns)):
        return interpolated(earlier, later, pos, length, num_phasors)
    return extrapolated(earlier, slot_sec, slot_ns, hold_mode, num_phasors)


def wrap_ties(earlier, later, num_phasors=MAX_PHASORS):
    """Phasors of an interpolated substitute whose wrap is a tie. Ends on
    the axes are exact and never tie."""
    count = phasor_count(earlier, num_phasors)
    span = delta_ns(later.sec, later.ns, earlier.sec, earlier.ns)
    margin = wrap_margin(earlier.phasors, later.phasors, earlier.freq, later.freq, span, count)
    points_a = list(earlier.phasors)[:count]
    points_b = list(later.phasors)[:count] + [(0, 0)] * count
    return [k for k in range(count) if margin[k] < WRAP_TIE_TURNS and
            not (0 in points_a[k] and 0 in points_b[k])]


def magnitude_error(observed, expected):
    """Difference of the magnitudes of two phasors in LSB."""
    return abs(np.hypot(*observed) - np.hypot(*expected))


def phasor_error(observed, expected):
    """Largest component difference in LSB."""
    worst = 0
    for (re_o, im_o), (re_e, im_e) in zip(observed, expected):
        worst = max(worst, abs(re_o - re_e), abs(im_o - im_e))
    return worst
