"""Analyzer constants and register map."""

UNITS_PER_SAMPLE = 64
TIME_BITS = 70
STORED_TIME_BITS = 37
BREAK_GAP = 1 << 22
HISTORY_DEPTH = 2048
ROSSI_WINDOW = 32
ROSSI_BINS = 512
ROSSI_SHIFT_MAX = 6
MULT_BINS = 256
BIN_WIDTH = 32
BIN_MAX = (1 << BIN_WIDTH) - 1
COUNTER_MASK = (1 << 64) - 1

# Clocks seen at the ports
L_WARM = 4
L_COUNT = 3
REGISTER_CLOCKS = 4
HISTOGRAM_CLOCKS = 6
CLEAR_CLOCKS = 256

# Record fields in the first beat
AFTER_LOSS = 1 << 10

# Registers
ID = 0x0000
VERSION = 0x0004
CTRL = 0x0008
COMMAND = 0x000C
STATUS = 0x0010
CHANNEL_MASK = 0x0014
CLASS_MASK = 0x0018
FLAG_REJECT_MASK = 0x001C
PREDELAY = 0x0020
GATE = 0x0024
LONG_DELAY = 0x0028
ROSSI_SHIFT = 0x002C
PRESET_LO = 0x0030
PRESET_HI = 0x0034
COUNTER_BASE = 0x0040
HIST_RA = 0x1000
HIST_A = 0x1400
HIST_ROSSI = 0x1800
HIST_END = 0x2000

ID_VALUE = 0x534C4B41
VERSION_VALUE = 0x00000100

CTRL_ENABLE = 1 << 0
CTRL_IRQ_DONE = 1 << 8
CTRL_IRQ_LOST = 1 << 9
CTRL_IRQ_SATURATED = 1 << 10
CTRL_BITS = CTRL_ENABLE | CTRL_IRQ_DONE | CTRL_IRQ_LOST | CTRL_IRQ_SATURATED

START = 1 << 0
STOP = 1 << 1
CLEAR = 1 << 2

ENABLED = 1 << 0
WARM = 1 << 1
RUNNING = 1 << 2
DRAINING = 1 << 3
CLEARING = 1 << 4
DONE = 1 << 8
LOST = 1 << 9
SATURATED = 1 << 10
STICKY = DONE | LOST | SATURATED

# Configuration registers: name, offset, field width, lowest and highest stored value, reset
CONFIG = (
    ("channel_mask", CHANNEL_MASK, 16, 0, 0xFFFF, 0xFFFF),
    ("class_mask", CLASS_MASK, 4, 0, 0xF, 0x2),
    ("flag_reject_mask", FLAG_REJECT_MASK, 16, 0, 0xFFFF, 0),
    ("predelay", PREDELAY, 12, 1, 4095, 16),
    ("gate", GATE, 12, 1, 4095, 1024),
    ("long_delay", LONG_DELAY, 15, 0, 32767, 16384),
    ("rossi_shift", ROSSI_SHIFT, 3, 0, ROSSI_SHIFT_MAX, 6),
    ("preset_lo", PRESET_LO, 32, 0, 0xFFFFFFFF, 0),
    ("preset_hi", PRESET_HI, 16, 0, 0xFFFF, 0),
)
CONFIG_BY_OFFSET = {offset: (name, width, low, high) for name, offset, width, low, high, _ in CONFIG}
CONFIG_OFFSET = {name: offset for name, offset, *_ in CONFIG}

COUNTERS = ("RECORDS", "SELECTED", "STORED", "TRIGGERS", "HISTORY_DROPS", "ORDER_ERRORS",
            "FRAME_ERRORS", "UPSTREAM_LOSS", "ROSSI_PAIRS", "ROSSI_TRUNCATED", "RUN_CLOCKS",
            "SUM_RA", "SUM_A")
COUNTER_OFFSET = {name: COUNTER_BASE + 8 * index for index, name in enumerate(COUNTERS)}
COUNTER_END = COUNTER_BASE + 8 * len(COUNTERS)

# Counters that follow the record stream and those that follow the engines
INPUT_COUNTERS = ("RECORDS", "SELECTED", "STORED", "TRIGGERS", "HISTORY_DROPS", "ORDER_ERRORS",
                  "FRAME_ERRORS", "UPSTREAM_LOSS")
ENGINE_COUNTERS = ("ROSSI_PAIRS", "ROSSI_TRUNCATED", "SUM_RA", "SUM_A")

HISTOGRAMS = (("RA", HIST_RA, MULT_BINS), ("A", HIST_A, MULT_BINS), ("ROSSI", HIST_ROSSI, ROSSI_BINS))


def default_config():
    return {name: reset for name, _offset, _width, _low, _high, reset in CONFIG}


def clamp_field(name, value):
    _offset, width, low, high = CONFIG_BY_OFFSET[CONFIG_OFFSET[name]]
    value &= (1 << width) - 1
    return min(max(value, low), high)


def byte_mask(strobe):
    return sum(0xFF << (8 * index) for index in range(4) if strobe >> index & 1)


def merge(old, data, strobe):
    mask = byte_mask(strobe)
    return (old & ~mask | data & mask) & 0xFFFFFFFF


def histogram_of(address):
    """(name, bin) for an address inside a histogram window, else None."""
    for name, base, bins in HISTOGRAMS:
        if base <= address < base + 4 * bins:
            return name, (address - base) >> 2
    return None


def is_histogram_window(address):
    return HIST_RA <= address < HIST_END


def access_clocks(address):
    """Clocks an access occupies, setup included."""
    if address & 3 == 0 and is_histogram_window(address):
        return HISTOGRAM_CLOCKS
    return REGISTER_CLOCKS


def lookback(config):
    gates = UNITS_PER_SAMPLE * (config["long_delay"] + config["predelay"] + config["gate"])
    return max(gates, ROSSI_BINS << config["rossi_shift"])


def preset(config):
    return config["preset_hi"] << 32 | config["preset_lo"]


# Record layout of the first beat
def event_time(beat):
    stamp = (beat & ((1 << 48) - 1)) | ((beat >> 112) & 0xFFFF) << 48
    return stamp * UNITS_PER_SAMPLE + (beat >> 48 & 0x3F)


def record_fields(beat):
    return {
        "time": event_time(beat),
        "channel": beat >> 56 & 0xF,
        "class": beat >> 85 & 0x3,
        "flags": beat >> 88 & 0xFFFF,
    }
