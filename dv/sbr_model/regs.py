# ============================================================================
# regs.py : register map, command words and codes
# ============================================================================

from dataclasses import dataclass

# ----------------------------------------------------------------------------
# Register addresses
# ----------------------------------------------------------------------------

ID = 0x000
CFG0 = 0x004
CFG1 = 0x008
CTRL = 0x010
STATUS = 0x014
WRR_WEIGHTS = 0x018
TICK_DIV = 0x01C
INT_STATUS = 0x020
INT_ENABLE = 0x024
FREE_SLOTS = 0x028
CMD0 = 0x040
CMD1 = 0x044
CMD2 = 0x048
CMD3 = 0x04C
CMD4 = 0x050
CMD_PUSH = 0x054
CMD_FREE = 0x058
COMPL = 0x060
COMPL_COUNT = 0x064
EVENT0 = 0x070
EVENT1 = 0x074
EVENT_POP = 0x078
EVENT2 = 0x07C
ERR_INJECT = 0x080
COUNTER_GROUP = 0x090
GRP_PACKETS = 0x094
GRP_DROPS = 0x098
GRP_RETRANSMITS = 0x09C
GRP_ERRORS = 0x0A0
GRP_STATUS = 0x0A4
# DROP_COUNT[r] at 0x100 + 4r
DROP_COUNT_BASE = 0x100
ECC_CORRECTED = 0x180
ECC_UNCORRECTABLE = 0x184
FRAMING_ERRORS = 0x188
COPY_DROPS = 0x18C
NOTIFY_DROPS = 0x190
PACKETS_IN = 0x194
PACKETS_OUT = 0x198
PARKS = 0x19C
REPLAYS = 0x1A0
PACKETS_IN1 = 0x1A4
PACKETS_OUT1 = 0x1A8

# Packet counters by stream
PACKETS_IN_OF = (PACKETS_IN, PACKETS_IN1)
PACKETS_OUT_OF = (PACKETS_OUT, PACKETS_OUT1)

def drop_count(reason):
    return DROP_COUNT_BASE + 4 * reason


ID_VALUE = 0x53425231
WRR_RESET = 0x00010204
TICK_CYCLES = 256

EVENT2_MCAST = 1 << 16


def event_destination(mcast, dest):
    """EVENT2 of a NOTIFY_DROPPED record."""
    return (EVENT2_MCAST if mcast else 0) | (dest & 0xFFFF)


GRP_STATUS_CHILD_ORDER = 1 << 14

STATUS_INIT_DONE = 1 << 0
STATUS_CMD_FULL = 1 << 1
STATUS_COMPL_NONEMPTY = 1 << 2
STATUS_EVENT_NONEMPTY = 1 << 3
STATUS_STREAMS_SHIFT = 4
STATUS_STREAMS_MASK = 0x3 << STATUS_STREAMS_SHIFT

# CTRL holds one ingress enable per stream, bit s for stream s
CTRL_INGRESS_ENABLE = (1 << 0, 1 << 1)


def ctrl_reset(streams):
    """CTRL after reset: every stream's ingress enabled."""
    return (1 << streams) - 1


def status_streams(streams):
    """The STATUS field that reports the stream count, which holds STREAMS - 1."""
    return (streams - 1) << STATUS_STREAMS_SHIFT


def cfg0(config):
    return (config.groups << 16) | config.slots


def cfg1(config):
    return (config.stream_bits << 16) | (config.max_window << 8) | config.max_children

INT_COMPLETION = 1 << 0
INT_EVENT = 1 << 1
INT_CMD_OVERFLOW = 1 << 2
INT_EVENT_OVERFLOW = 1 << 3
INT_ECC_CORRECTED = 1 << 4
INT_ECC_UNCORRECTABLE = 1 << 5

# ----------------------------------------------------------------------------
# Drop reasons
# ----------------------------------------------------------------------------

NONE = 0
BAD_VERSION = 1
BAD_OPCODE = 2
BAD_DTYPE = 3
BAD_LENGTH = 4
BAD_FLAGS = 5
GROUP_RANGE = 6
GROUP_FREE = 7
BAD_CHILD = 8
STALE_EPOCH = 9
NO_SLOT = 10
DRAINING = 11
GROUP_ABORTING = 12
DUPLICATE = 13
STALE_CHUNK = 14
RESULT_AT_ROOT = 15
RESULT_UNEXPECTED = 16
MISMATCH = 17
RETRANSMIT_ANSWERED = 18
DROP_REASONS = 19

DROP_NAMES = {
    0: "NONE", 1: "BAD_VERSION", 2: "BAD_OPCODE", 3: "BAD_DTYPE", 4: "BAD_LENGTH",
    5: "BAD_FLAGS", 6: "GROUP_RANGE", 7: "GROUP_FREE", 8: "BAD_CHILD", 9: "STALE_EPOCH",
    10: "NO_SLOT", 11: "DRAINING", 12: "GROUP_ABORTING", 13: "DUPLICATE",
    14: "STALE_CHUNK", 15: "RESULT_AT_ROOT", 16: "RESULT_UNEXPECTED", 17: "MISMATCH",
    18: "RETRANSMIT_ANSWERED",
}

# ----------------------------------------------------------------------------
# Notification reasons and event codes
# ----------------------------------------------------------------------------

NT_TIMEOUT = 1
NT_POISON = 2
NT_FRAMING = 3
NT_EXPIRED = 4
NT_ECC_COPY = 5
NT_STALE = 6

EV_ECC_CORRECTED = 1
EV_ECC_UNCORRECTABLE = 2
EV_FRAMING = 3
EV_TIMEOUT = 4
EV_EXPIRED = 5
EV_POISON_ABORT = 6
EV_COPY_DROPPED = 7
EV_NOTIFY_DROPPED = 8

# ----------------------------------------------------------------------------
# Commands
# ----------------------------------------------------------------------------

CMD_CREATE = 1
CMD_MODIFY = 2
CMD_RETIRE = 3
CMD_ABORT = 4
CMD_SET_QUOTA = 5

ST_OK = 0
ST_ABORTED = 1
ST_BUSY = 2
ST_BAD_GROUP = 3
ST_BAD_STATE = 4
ST_BAD_ARG = 5

CMD_NAMES = {1: "CREATE", 2: "MODIFY", 3: "RETIRE", 4: "ABORT", 5: "SET_QUOTA"}
STATUS_NAMES = {0: "OK", 1: "ABORTED", 2: "BUSY", 3: "BAD_GROUP", 4: "BAD_STATE",
                5: "BAD_ARG"}


@dataclass(frozen=True)
class GroupConfig:
    epoch: int = 0
    children: int = 1
    window_log2: int = 0
    is_root: int = 1
    parent_port: int = 0
    up_child: int = 0
    mcast_group: int = 0
    acc_timeout: int = 0xFFFF
    wait_timeout: int = 0xFFFF
    resend_interval: int = 0
    quota: int = 0
    child_order: int = 0

    @property
    def window(self):
        return 1 << self.window_log2

    @property
    def mask(self):
        return (1 << self.children) - 1


@dataclass(frozen=True)
class Command:
    opcode: int
    group: int
    tag: int = 0
    config: GroupConfig = GroupConfig()

    def words(self):
        c = self.config
        return [
            (self.opcode & 0xF) | ((self.tag & 0xFF) << 8) | ((self.group & 0xFFFF) << 16),
            (c.epoch & 0xFFFF) | ((c.children & 0x7F) << 16) | ((c.window_log2 & 0x7) << 24)
            | ((c.is_root & 1) << 27) | ((c.child_order & 1) << 28),
            (c.parent_port & 0xFF) | ((c.up_child & 0x3F) << 8) | ((c.mcast_group & 0xFFFF) << 16),
            (c.acc_timeout & 0xFFFF) | ((c.wait_timeout & 0xFFFF) << 16),
            (c.resend_interval & 0xFFFF) | ((c.quota & 0x7FF) << 16),
        ]

    @classmethod
    def from_words(cls, words):
        w0, w1, w2, w3, w4 = words
        config = GroupConfig(
            epoch=w1 & 0xFFFF, children=(w1 >> 16) & 0x7F, window_log2=(w1 >> 24) & 0x7,
            is_root=(w1 >> 27) & 1, child_order=(w1 >> 28) & 1, parent_port=w2 & 0xFF, up_child=(w2 >> 8) & 0x3F,
            mcast_group=(w2 >> 16) & 0xFFFF, acc_timeout=w3 & 0xFFFF,
            wait_timeout=(w3 >> 16) & 0xFFFF, resend_interval=w4 & 0xFFFF,
            quota=(w4 >> 16) & 0x7FF)
        return cls(w0 & 0xF, (w0 >> 16) & 0xFFFF, (w0 >> 8) & 0xFF, config)


def completion_word(group, tag, opcode, status):
    return (group & 0xFFFF) | ((tag & 0xFF) << 16) | ((opcode & 0xF) << 24) | ((status & 0xF) << 28)


def split_completion(word):
    return word & 0xFFFF, (word >> 16) & 0xFF, (word >> 24) & 0xF, (word >> 28) & 0xF
