"""Event processor: ratio, energy bin and class."""

from . import spec

RECIPROCAL = [(2 * (1 << 29) + (2049 + 2 * i)) // (2 * (2049 + 2 * i)) for i in range(1024)]


def ratio(total, tail):
    """Ratio in Q0.16 and whether it is invalid."""
    if total <= 0 or tail < 0:
        return 0, True
    if tail >= total:
        return 0xFFFF, False
    p = total.bit_length() - 1
    if p >= 10:
        index = (total >> (p - 10)) & 0x3FF
    else:
        index = (total << (10 - p)) & 0x3FF
    value = (tail * RECIPROCAL[index]) >> (p + 2)
    return min(65535, value), False


def energy_bin(total, bin_base):
    if total <= 0:
        return 0
    p = total.bit_length() - 1
    if p >= 2:
        j = (total >> (p - 2)) & 3
    else:
        j = (total << (2 - p)) & 3
    return min(max(4 * (p - bin_base) + j, 0), 31)


def classify(ratio_value, flags, low, high, bank_valid):
    if (flags & (spec.FLAG_RATIO_INVALID | spec.SAT_FLAGS)) or not bank_valid:
        return spec.CLASS_INVALID
    if ratio_value >= high:
        return spec.CLASS_NEUTRON
    if ratio_value < low:
        return spec.CLASS_GAMMA
    return spec.CLASS_AMBIGUOUS


def process(channel, short, tail, total, flags, bin_base, table, bank_valid):
    """Record fields from one closed event. table(index) gives (low, high)."""
    ratio_value, invalid = ratio(total, tail)
    if invalid:
        flags |= spec.FLAG_RATIO_INVALID
    bin_value = energy_bin(total, bin_base)
    low, high = table(32 * channel + bin_value) if bank_valid else (0, 0)
    class_code = classify(ratio_value, flags, low, high, bank_valid)
    return {"ratio": ratio_value, "bin": bin_value, "class": class_code, "flags": flags,
            "short": short, "tail": tail, "total": total}
