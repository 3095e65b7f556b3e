"""Constants, register map and record layout taken from the interface specification."""

NUM_CHANNELS = 16
SAMPLE_MAX = 16383
TIME_MASK = (1 << 64) - 1
TS_MASK = (1 << 48) - 1

# Conditioner
BASE_FRAC = 10
NOISE_SHIFT = 8
IN_WINDOW_RUN = 16
SETTLE_MAX = (1 << 18) - 1
EXCURSION_MAX = (1 << 22) - 1
NOISE_MAX = (1 << 24) - 1
RESEED_FACTOR = 16
STUCK_WINDOW = 1 << 16
WARMUP_CLOCKS = 512

# Delay line and gates
PREFIX_MOD = 1 << 23
BAD_MOD = 1 << 9
SUM_MIN = -(1 << 23)
SUM_MAX = (1 << 23) - 1

# Trigger
CROSSING_SEARCH = 16
FRACTION_TABLE_DEPTH = 64

# Pile-up
HYSTERESIS_LAG = 16
PU_QUIET_RUN = 16
MARK_SPAN_MAX = 15

# Clocks from the completing APPLY write to the earliest copy
APPLY_WAIT = 8

# Latency constants
L_DEC = 16
L_LOOK = 32
L_REL = 416

# Queues
OPEN_DEPTH = 8
RECORD_DEPTH = 8

# Classes
CLASS_GAMMA = 0
CLASS_NEUTRON = 1
CLASS_AMBIGUOUS = 2
CLASS_INVALID = 3
CLASS_NAMES = ("GAMMA", "NEUTRON", "AMBIGUOUS", "INVALID")

# Flags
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
FLAG_NAMES = ("PILEUP", "SECOND_TRIGGER", "RIDING", "BAD_SAMPLE", "BASELINE_UNSETTLED",
              "SAT_SHORT", "SAT_TAIL", "SAT_TOTAL", "RATIO_INVALID", "CHANNEL_FAULT",
              "AFTER_LOSS")
PILEUP_FLAGS = FLAG_PILEUP | FLAG_SECOND_TRIGGER | FLAG_RIDING
SAT_FLAGS = FLAG_SAT_SHORT | FLAG_SAT_TAIL | FLAG_SAT_TOTAL


def flag_names(flags):
    return "|".join(name for bit, name in enumerate(FLAG_NAMES) if flags >> bit & 1) or "-"


# Global registers
REG_ID = 0x0000
REG_VERSION = 0x0004
REG_CONTROL = 0x0008
REG_ENABLE = 0x000C
REG_APPLY = 0x0010
REG_COMMAND = 0x0014
REG_STATUS = 0x0018
REG_BIN_BASE = 0x001C
REG_SYNC_VALUE_LO = 0x0020
REG_SYNC_VALUE_HI = 0x0024
REG_SNAP_NOW_LO = 0x0028
REG_SNAP_NOW_HI = 0x002C
REG_FRACTION_TABLE = 0x0100
REG_THRESHOLD = 0x0800
CHANNEL_BASE = 0x1000
CHANNEL_STRIDE = 0x100

ID_VALUE = 0x534C4B50
VERSION_VALUE = 0x00000100 | (NUM_CHANNELS << 16)

COMMAND_SNAPSHOT = 1 << 0
COMMAND_SNAPSHOT_CLEAR = 1 << 1
COMMAND_SWAP = 1 << 2
COMMAND_SYNC_ARM = 1 << 3

STATUS_ACTIVE_BANK = 1 << 0
STATUS_BANK_VALID = 1 << 1
STATUS_SYNC_ARMED = 1 << 2
STATUS_SYNC_MISSED = 1 << 3
STATUS_SYNC_LOADED = 1 << 4
STATUS_IDLE = 1 << 5

BIN_BASE_RESET = 8
BIN_BASE_MAX = 22

# Channel shadow registers: offset -> list of (field, lsb, width, low, high, reset)
CHANNEL_FIELDS = {
    0x00: [("polarity", 0, 1, 0, 1, 0)],
    0x04: [("threshold", 0, 14, 1, 16383, 50),
           ("rise", 16, 4, 1, 15, 2),
           ("cfd_delay", 20, 4, 1, 15, 2),
           ("cfd_fraction", 24, 8, 0, 255, 77)],
    0x08: [("min_width", 0, 4, 1, 15, 2),
           ("holdoff", 16, 10, 16, 1023, 32)],
    0x0C: [("pre", 0, 6, 0, 32, 8),
           ("short", 16, 9, 1, 256, 20)],
    0x10: [("tail", 0, 8, 0, 255, 20),
           ("long", 16, 9, 1, 256, 200)],
    0x14: [("bl_shift", 0, 4, 0, 15, 6),
           ("bl_window", 16, 14, 0, 16383, 32)],
    0x18: [("exc_time", 0, 16, 0, 65535, 1024)],
    0x1C: [("pu_smooth", 0, 4, 1, 8, 2),
           ("pu_k", 8, 8, 0, 255, 0x80)],
    0x20: [("tail_window", 0, 12, 0, 4095, 0)],
}
ACTIVE_OFFSET = 0x40

CH_BASELINE_STATUS = 0x80
CH_NOISE_STATUS = 0x84
CH_STUCK = 0x88
CH_CHANNEL_STATUS = 0x8C
COUNTER_OFFSETS = {
    "TRIGGERS": 0xA0, "REJECTED": 0xA4, "LOST": 0xA8, "DROPPED": 0xAC,
    "GAMMA": 0xB0, "NEUTRON": 0xB4, "AMBIGUOUS": 0xB8, "INVALID": 0xBC,
    "PILEUP_FLAGGED": 0xC0, "OVER_RANGE": 0xC4, "MISSING": 0xC8,
    "LIVE_LO": 0xCC, "LIVE_HI": 0xD0, "DEAD_LO": 0xD4, "DEAD_HI": 0xD8,
}
COUNTER_NAMES = ("TRIGGERS", "REJECTED", "LOST", "DROPPED", "GAMMA", "NEUTRON", "AMBIGUOUS",
                 "INVALID", "PILEUP_FLAGGED", "OVER_RANGE", "MISSING", "LIVE", "DEAD")
CHANNEL_STATUS_EXCURSION = 1 << 0
CHANNEL_STATUS_WARMUP = 1 << 1
CHANNEL_STATUS_SETTLED = 1 << 2
CHANNEL_STATUS_IDLE = 1 << 3


def default_config():
    """Reset values of one channel's configuration."""
    config = {}
    for fields in CHANNEL_FIELDS.values():
        for name, _lsb, _width, _low, _high, reset in fields:
            config[name] = reset
    return config


def pack_channel_register(offset, config):
    word = 0
    for name, lsb, _width, _low, _high, _reset in CHANNEL_FIELDS[offset]:
        word |= config[name] << lsb
    return word


def unpack_channel_register(offset, word, config):
    """Store a full register word into config, clamping every field."""
    for name, lsb, width, low, high, _reset in CHANNEL_FIELDS[offset]:
        value = (word >> lsb) & ((1 << width) - 1)
        config[name] = min(max(value, low), high)


def channel_address(channel, offset):
    return CHANNEL_BASE + CHANNEL_STRIDE * channel + offset


def config_words(config):
    """Register words (offset, value) that load a whole configuration."""
    return [(offset, pack_channel_register(offset, config)) for offset in sorted(CHANNEL_FIELDS)]


# Record layout
def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack_record(record):
    """Two 128-bit beats of a record dict."""
    ts = record["ts"] & TIME_MASK
    beat0 = ts & TS_MASK
    beat0 |= (record["frac"] & 0x3F) << 48
    beat0 |= (record["channel"] & 0xF) << 56
    beat0 |= (record["ratio"] & 0xFFFF) << 64
    beat0 |= (record["bin"] & 0x1F) << 80
    beat0 |= (record["class"] & 3) << 85
    beat0 |= (record["bank"] & 1) << 87
    beat0 |= (record["flags"] & 0xFFFF) << 88
    beat0 |= (ts >> 48) << 112
    beat1 = record["short"] & 0xFFFFFFFF
    beat1 |= (record["tail"] & 0xFFFFFFFF) << 32
    beat1 |= (record["total"] & 0xFFFFFFFF) << 64
    return beat0, beat1


def unpack_record(beat0, beat1):
    return {
        "ts": (beat0 & TS_MASK) | ((beat0 >> 112) & 0xFFFF) << 48,
        "frac": (beat0 >> 48) & 0x3F,
        "channel": (beat0 >> 56) & 0xF,
        "ratio": (beat0 >> 64) & 0xFFFF,
        "bin": (beat0 >> 80) & 0x1F,
        "class": (beat0 >> 85) & 3,
        "bank": (beat0 >> 87) & 1,
        "flags": (beat0 >> 88) & 0xFFFF,
        "short": to_signed(beat1, 32),
        "tail": to_signed(beat1 >> 32, 32),
        "total": to_signed(beat1 >> 64, 32),
        "unused0": ((beat0 >> 54) & 0x3) | ((beat0 >> 60) & 0xF) << 2 | ((beat0 >> 104) & 0xFF) << 6,
        "unused1": beat1 >> 96,
    }


RECORD_FIELDS = ("ts", "frac", "channel", "ratio", "bin", "class", "bank", "flags",
                 "short", "tail", "total")


def record_key(record):
    return (record["ts"], record["frac"], record["channel"])
