"""Double-precision model of the event processor on the same triggers and gates."""

import math

from . import spec


def exact_bin(total, bin_base):
    if total <= 0:
        return 0
    p = math.floor(math.log2(total))
    j = min(3, int(4 * (total / 2 ** p - 1)))
    return min(max(4 * (p - bin_base) + j, 0), 31)


def classify(event, bin_base, table, bank_valid):
    """Class and ratio of an event with the unrounded baseline and exact division."""
    total = event["total_float"]
    tail = event["tail_float"]
    short = event["short_float"]
    saturated = any(not spec.SUM_MIN <= value <= spec.SUM_MAX for value in (total, tail, short))
    if total <= 0 or tail < 0:
        return spec.CLASS_INVALID, None
    ratio = min(1.0, tail / total)
    if saturated or not bank_valid:
        return spec.CLASS_INVALID, ratio
    low, high = table(32 * event["channel"] + exact_bin(total, bin_base))
    scaled = ratio * 65536.0
    if scaled >= high:
        return spec.CLASS_NEUTRON, ratio
    if scaled < low:
        return spec.CLASS_GAMMA, ratio
    return spec.CLASS_AMBIGUOUS, ratio


def crossing_time(trigger):
    """Unquantized CFD time of a trigger in samples."""
    return trigger["reference"] + trigger["a"] / (trigger["a"] + trigger["b"])
