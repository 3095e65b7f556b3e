"""Cross-talk and veto filter constants and register map."""

CHANNELS = 16
FIFO_DEPTH = 8
CHANNEL_COUNT_BITS = 32

# Time key {TIMESTAMP_EXT, TIMESTAMP, FRACTION} and windows, in 1/64 sample
KEY_BITS = 70
DEADLINE_BITS = 71
WINDOW_BITS = 32
WINDOW_MASK = (1 << WINDOW_BITS) - 1

# Clocks seen at the ports
L_JUDGE = 4
L_FILTER = 6
L_COUNT = 6
WAIT_STATES = 2
REGISTER_CLOCKS = WAIT_STATES + 2

COUNTER_MASK = (1 << 64) - 1

# Global registers
ID = 0x0000
VERSION = 0x0004
CTRL = 0x0008
STATUS = 0x000C
XT_ACTION = 0x0010
VETO_ACTION = 0x0014
XT_WINDOW = 0x0018
VETO_WINDOW = 0x001C
XT_SOURCE_CLASS = 0x0020
XT_TARGET_CLASS = 0x0024
SOURCE_FLAG_REJECT = 0x0028
VETO_FLAG_REJECT = 0x002C
VETO_CHANNELS = 0x0030

ID_VALUE = 0x534C4B46
VERSION_VALUE = 0x00000100

# CTRL and STATUS fields
CTRL_ENABLE = 1 << 0
IRQ_ORDER_ERROR = 1 << 8
IRQ_FRAME_ERROR = 1 << 9
CTRL_BITS = CTRL_ENABLE | IRQ_ORDER_ERROR | IRQ_FRAME_ERROR

IDLE = 1 << 0
ORDER_ERROR = 1 << 8
FRAME_ERROR = 1 << 9
STICKY = ORDER_ERROR | FRAME_ERROR

# Rule actions
OFF = 0
TAG = 1
DROP = 2
ACTION_NAMES = ("off", "tag", "drop")

# Settings: name, offset, field width, reset
SETTINGS = (
    ("XT_ACTION", XT_ACTION, 2, TAG),
    ("VETO_ACTION", VETO_ACTION, 2, TAG),
    ("XT_WINDOW", XT_WINDOW, 32, 960),
    ("VETO_WINDOW", VETO_WINDOW, 32, 38400),
    ("XT_SOURCE_CLASS", XT_SOURCE_CLASS, 4, 0x2),
    ("XT_TARGET_CLASS", XT_TARGET_CLASS, 4, 0x2),
    ("SOURCE_FLAG_REJECT", SOURCE_FLAG_REJECT, 16, 0x02E9),
    ("VETO_FLAG_REJECT", VETO_FLAG_REJECT, 16, 0x0200),
    ("VETO_CHANNELS", VETO_CHANNELS, 16, 0),
)
SETTING_BY_OFFSET = {offset: (name, width) for name, offset, width, _ in SETTINGS}
SETTING_OFFSET = {name: offset for name, offset, *_ in SETTINGS}
ACTIONS = (XT_ACTION, VETO_ACTION)

# Counters, low word at the offset and high word 4 above it
COUNTER_BASE = 0x0080
COUNTERS = ("RECORDS_IN", "RECORDS_OUT", "DROPPED", "CROSSTALK", "VETOED", "ORDER_ERRORS", "FRAME_ERRORS")
COUNTER_OFFSET = {name: COUNTER_BASE + 8 * index for index, name in enumerate(COUNTERS)}
COUNTER_END = COUNTER_BASE + 8 * len(COUNTERS)

# Per-channel words
NEIGHBORS = 0x0100
CHANNEL_CROSSTALK = 0x0200
CHANNEL_VETOED = 0x0280
NEIGHBORS_WIDTH = 16

# Record layout, beat 0 holding bits 127:0
TIMESTAMP_LSB = 0
TIMESTAMP_BITS = 48
FRACTION_LSB = 48
FRACTION_BITS = 6
CHANNEL_LSB = 56
CLASS_LSB = 85
FLAGS_LSB = 88
EXT_LSB = 112
EXT_BITS = 16
BEAT_MASK = (1 << 128) - 1

# Classes
GAMMA = 0
NEUTRON = 1
AMBIGUOUS = 2
INVALID = 3

# Record flags
FLAG_PILEUP = 1 << 0
FLAG_SECOND_TRIGGER = 1 << 1
FLAG_RIDING = 1 << 2
FLAG_BAD_SAMPLE = 1 << 3
FLAG_BASELINE_UNSETTLED = 1 << 4
FLAG_SAT_SHORT = 1 << 5
FLAG_SAT_TAIL = 1 << 6
FLAG_SAT_TOTAL = 1 << 7
FLAG_RATIO_INVALID = 1 << 8
FLAG_CHANNEL_FAULT = 1 << 9
FLAG_AFTER_LOSS = 1 << 10
FLAG_CROSSTALK = 1 << 11
FLAG_VETOED = 1 << 12


def neighbors_address(channel):
    return NEIGHBORS + 4 * channel


def crosstalk_address(channel):
    return CHANNEL_CROSSTALK + 4 * channel


def vetoed_address(channel):
    return CHANNEL_VETOED + 4 * channel


def channel_word(address):
    """(base, channel) of a per-channel word, else None."""
    for base in (NEIGHBORS, CHANNEL_CROSSTALK, CHANNEL_VETOED):
        if base <= address < base + 4 * CHANNELS and not address & 3:
            return base, (address - base) >> 2
    return None


def counter_of(address):
    """(name, high word) for a counter address, else None."""
    if COUNTER_BASE <= address < COUNTER_END and not address & 3:
        return COUNTERS[(address - COUNTER_BASE) >> 3], bool(address & 4)
    return None


def is_mapped(address):
    if address & 3:
        return False
    if address <= VETO_CHANNELS or counter_of(address):
        return True
    return channel_word(address) is not None


def is_setting(address):
    if address in SETTING_BY_OFFSET:
        return True
    found = channel_word(address)
    return found is not None and found[0] == NEIGHBORS


def is_read_only(address):
    if address in (ID, VERSION) or counter_of(address):
        return True
    found = channel_word(address)
    return found is not None and found[0] != NEIGHBORS


def access_clocks(address):
    """Clocks from setup to pready inclusive, the same at every address."""
    return REGISTER_CLOCKS


def register_name(address):
    names = {ID: "ID", VERSION: "VERSION", CTRL: "CTRL", STATUS: "STATUS"}
    names.update({offset: name for name, offset, *_ in SETTINGS})
    if not is_mapped(address):
        return "unmapped"
    if address in names:
        return names[address]
    found = counter_of(address)
    if found:
        return f"{found[0]}_{'HI' if found[1] else 'LO'}"
    base, channel = channel_word(address)
    word = {NEIGHBORS: "NEIGHBORS", CHANNEL_CROSSTALK: "CROSSTALK", CHANNEL_VETOED: "VETOED"}[base]
    return f"{word}[{channel}]"


def byte_mask(strobe):
    return sum(0xFF << (8 * index) for index in range(4) if strobe >> index & 1)


def merge(old, data, strobe):
    mask = byte_mask(strobe)
    return (old & ~mask | data & mask) & 0xFFFFFFFF


def default_settings():
    return {name: reset for name, _offset, _width, reset in SETTINGS}


# Records
def key_of(first):
    """Time key T of a record from its first beat."""
    ext = first >> EXT_LSB & ((1 << EXT_BITS) - 1)
    stamp = first >> TIMESTAMP_LSB & ((1 << TIMESTAMP_BITS) - 1)
    fraction = first >> FRACTION_LSB & ((1 << FRACTION_BITS) - 1)
    return ext << (TIMESTAMP_BITS + FRACTION_BITS) | stamp << FRACTION_BITS | fraction


def fields_of(first):
    return {
        "key": key_of(first),
        "channel": first >> CHANNEL_LSB & 0xF,
        "class": first >> CLASS_LSB & 0x3,
        "flags": first >> FLAGS_LSB & 0xFFFF,
    }


FIELD_BITS = ((1 << TIMESTAMP_BITS) - 1 << TIMESTAMP_LSB | (1 << FRACTION_BITS) - 1 << FRACTION_LSB
              | 0xF << CHANNEL_LSB | 0x3 << CLASS_LSB | 0xFFFF << FLAGS_LSB | (1 << EXT_BITS) - 1 << EXT_LSB)


def make_first(key, channel, klass, flags=0, fill=0):
    """Beat 0 of a record with key T, the bits the filter ignores taken from fill."""
    if not 0 <= key < 1 << KEY_BITS:
        raise ValueError(f"time key {key} does not fit {KEY_BITS} bits")
    fraction = key & ((1 << FRACTION_BITS) - 1)
    stamp = key >> FRACTION_BITS & ((1 << TIMESTAMP_BITS) - 1)
    ext = key >> (TIMESTAMP_BITS + FRACTION_BITS)
    first = (stamp << TIMESTAMP_LSB | fraction << FRACTION_LSB | (channel & 0xF) << CHANNEL_LSB
             | (klass & 0x3) << CLASS_LSB | (flags & 0xFFFF) << FLAGS_LSB | ext << EXT_LSB)
    return first | fill & ~FIELD_BITS & BEAT_MASK


def tag(first, crosstalk, vetoed):
    """Beat 0 with the filter's flags set by a logical OR."""
    bits = (FLAG_CROSSTALK if crosstalk else 0) | (FLAG_VETOED if vetoed else 0)
    return first | bits << FLAGS_LSB
