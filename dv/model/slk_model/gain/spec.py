"""Gain engine constants and register map."""

CHANNELS = 16
CODE_BITS = 16
FRACTION_BITS = 8
CODE_RESET = 0x8000
CODE_MASK = (1 << CODE_BITS) - 1
ACCUMULATOR_MAX = (1 << (CODE_BITS + FRACTION_BITS)) - 1
COUNTER_MASK = (1 << 64) - 1
BATCHES_MASK = (1 << 32) - 1
RUN_MAX = 255
TICKS_MASK = 0xFFFF

# Clocks seen at the ports
L_COUNT = 6
L_UPDATE = 12
TICK_PERIOD = 1 << 16
WAIT_STATES = 2
REGISTER_CLOCKS = WAIT_STATES + 2
BATCH_GAP_MIN = 32

# Figures of the discriminator that settings are sized by
L_REL = 416
RECORD_DEPTH = 8

# Global registers
ID = 0x0000
VERSION = 0x0004
CTRL = 0x0008
STATUS = 0x000C
TRACK = 0x0010
POLARITY = 0x0014
CLASS_MASK = 0x0018
FLAG_REJECT_MASK = 0x001C
BATCH_LOG2 = 0x0020
DEADBAND = 0x0024
LOOP_GAIN = 0x0028
LOOP_SHIFT = 0x002C
MAX_STEP = 0x0030
SETTLE = 0x0034
RUN_LIMIT = 0x0038
TIMEOUT = 0x003C

ID_VALUE = 0x534C4B47
VERSION_VALUE = 0x00000100

# CTRL and STATUS fields
CTRL_ENABLE = 1 << 0
IRQ_LIMIT = 1 << 8
IRQ_LOST = 1 << 9
IRQ_TIMEOUT = 1 << 10
IRQ_FRAME_ERROR = 1 << 11
CTRL_BITS = CTRL_ENABLE | IRQ_LIMIT | IRQ_LOST | IRQ_TIMEOUT | IRQ_FRAME_ERROR

ENABLED = 1 << 0
LIMIT = 1 << 8
LOST = 1 << 9
TIMEOUT_BIT = 1 << 10
FRAME_ERROR = 1 << 11
STICKY = LIMIT | LOST | TIMEOUT_BIT | FRAME_ERROR

TRACK_BITS = (1 << CHANNELS) - 1

# Global settings: name, offset, field width, lowest and highest stored value, reset
GLOBALS = (
    ("POLARITY", POLARITY, 1, 0, 1, 0),
    ("CLASS_MASK", CLASS_MASK, 4, 0, 0xF, 0x7),
    ("FLAG_REJECT_MASK", FLAG_REJECT_MASK, 16, 0, 0xFFFF, 0x02F9),
    ("BATCH_LOG2", BATCH_LOG2, 4, 4, 15, 10),
    ("DEADBAND", DEADBAND, 16, 0, 0xFFFF, 0),
    ("LOOP_GAIN", LOOP_GAIN, 8, 0, 0xFF, 64),
    ("LOOP_SHIFT", LOOP_SHIFT, 4, 0, 15, 8),
    ("MAX_STEP", MAX_STEP, 24, 0, 0xFFFFFF, 0x800),
    ("SETTLE", SETTLE, 32, 0, 0xFFFFFFFF, 4096),
    ("RUN_LIMIT", RUN_LIMIT, 8, 0, 0xFF, 16),
    ("TIMEOUT", TIMEOUT, 16, 0, 0xFFFF, 0),
)
GLOBAL_BY_OFFSET = {offset: (name, width, low, high) for name, offset, width, low, high, _ in GLOBALS}
GLOBAL_OFFSET = {name: offset for name, offset, *_ in GLOBALS}

# Counters, low word at the offset and high word 4 above it
COUNTER_BASE = 0x0080
COUNTERS = ("RECORDS", "SELECTED", "SETTLE_SKIPS", "OUT_OF_WINDOW", "WINDOWED", "BATCHES", "UPDATES",
            "LOST_PEAKS", "TIMEOUTS", "FRAME_ERRORS")
COUNTER_OFFSET = {name: COUNTER_BASE + 8 * index for index, name in enumerate(COUNTERS)}
COUNTER_INDEX = {name: index for index, name in enumerate(COUNTERS)}
COUNTER_END = COUNTER_BASE + 8 * len(COUNTERS)

# Channel blocks
CHANNEL_BASE = 0x0400
CHANNEL_STRIDE = 0x40
CHANNEL_END = CHANNEL_BASE + CHANNELS * CHANNEL_STRIDE
PEAK = 0x00
HALF_WIDTH = 0x04
CODE_MIN = 0x08
CODE_MAX = 0x0C
CODE = 0x10
LAST = 0x14
COUNT = 0x18
STATE = 0x1C
BATCHES = 0x20
CHANNEL_WORDS = ("PEAK", "HALF_WIDTH", "CODE_MIN", "CODE_MAX", "CODE", "LAST", "COUNT", "STATE", "BATCHES")
CHANNEL_MAPPED_END = 0x24

# Channel settings: name, offset, field width, reset
CHANNEL_SETTINGS = (
    ("PEAK", PEAK, 32, 0),
    ("HALF_WIDTH", HALF_WIDTH, 32, 0),
    ("CODE_MIN", CODE_MIN, 16, 0),
    ("CODE_MAX", CODE_MAX, 16, 0xFFFF),
)
CHANNEL_SETTING_BY_OFFSET = {offset: (name, width) for name, offset, width, _ in CHANNEL_SETTINGS}

# STATE fields
STATE_TRACKING = 1 << 0
STATE_SETTLING = 1 << 1
STATE_LOCKED = 1 << 2
STATE_AT_LIMIT = 1 << 3
STATE_NO_PEAK = 1 << 4
STATE_GUARD = 1 << 5
STATE_RUN_SIGN = 1 << 6
STATE_RUN_SHIFT = 8
STATE_TICKS_SHIFT = 16

# Record fields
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


def channel_address(channel, offset):
    return CHANNEL_BASE + CHANNEL_STRIDE * channel + offset


def channel_of(address):
    """(channel, offset) of an address inside the channel blocks, else None."""
    if CHANNEL_BASE <= address < CHANNEL_END:
        return (address - CHANNEL_BASE) // CHANNEL_STRIDE, (address - CHANNEL_BASE) % CHANNEL_STRIDE
    return None


def is_mapped(address):
    if address & 3:
        return False
    if address <= TIMEOUT or COUNTER_BASE <= address < COUNTER_END:
        return True
    found = channel_of(address)
    return found is not None and found[1] < CHANNEL_MAPPED_END


def access_clocks(address):
    """Clocks from setup to pready inclusive; every address has the same two wait states."""
    return REGISTER_CLOCKS


def counter_of(address):
    """(name, high word) for a counter address, else None."""
    if COUNTER_BASE <= address < COUNTER_END:
        return COUNTERS[(address - COUNTER_BASE) >> 3], bool(address & 4)
    return None


def register_name(address):
    names = {ID: "ID", VERSION: "VERSION", CTRL: "CTRL", STATUS: "STATUS", TRACK: "TRACK"}
    names.update({offset: name for name, offset, *_ in GLOBALS})
    if not is_mapped(address):
        return "unmapped"
    if address in names:
        return names[address]
    found = counter_of(address)
    if found:
        return f"{found[0]}_{'HI' if found[1] else 'LO'}"
    channel, offset = channel_of(address)
    return f"{CHANNEL_WORDS[offset >> 2]}[{channel}]"


def byte_mask(strobe):
    return sum(0xFF << (8 * index) for index in range(4) if strobe >> index & 1)


def merge(old, data, strobe):
    mask = byte_mask(strobe)
    return (old & ~mask | data & mask) & 0xFFFFFFFF


def clamp_global(name, value):
    _name, width, low, high = GLOBAL_BY_OFFSET[GLOBAL_OFFSET[name]]
    value &= (1 << width) - 1
    return min(max(value, low), high)


def default_globals():
    return {name: reset for name, _offset, _width, _low, _high, reset in GLOBALS}


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value & 0x80000000 else value


# Record layout: beat 0 holds bits 127:0, beat 1 bits 255:128
def record_fields(first, second):
    return {
        "channel": first >> 56 & 0xF,
        "class": first >> 85 & 0x3,
        "flags": first >> 88 & 0xFFFF,
        "energy": signed32(second >> 64),
    }


def make_record(channel, energy, klass=0, flags=0, stamp=0):
    """Two beats of a record with the fields the engine reads, the time stamp low bits filled."""
    first = (stamp & ((1 << 48) - 1)) | (channel & 0xF) << 56 | (klass & 0x3) << 85 | (flags & 0xFFFF) << 88
    second = (energy & 0xFFFFFFFF) << 64
    return first, second
