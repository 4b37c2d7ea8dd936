# ============================================================================
# config.py : build configuration and timing allowances
# ============================================================================

import re
from dataclasses import dataclass

DEFINES = ("SBR_SLOTS", "SBR_GROUPS", "SBR_MAX_CHILDREN", "SBR_STREAM_BITS", "SBR_MAX_WINDOW", "SBR_STREAMS")


@dataclass(frozen=True)
class Config:
    slots: int = 1024
    groups: int = 1024
    max_children: int = 64
    stream_bits: int = 1024
    max_window: int = 16
    streams: int = 1

    @property
    def beat_bytes(self):
        return self.stream_bits // 8

    @property
    def lanes(self):
        return self.stream_bits // 16

    @property
    def dp_lanes(self):
        """Lanes of one datapath row: a double row at two streams."""
        return self.lanes * self.streams

    @property
    def rows(self):
        return 8192 // self.stream_bits

    @property
    def init_cycles(self):
        return max(self.groups * self.max_window, self.slots) + 16

    def defines(self):
        return {
            "SBR_SLOTS": self.slots,
            "SBR_GROUPS": self.groups,
            "SBR_MAX_CHILDREN": self.max_children,
            "SBR_STREAM_BITS": self.stream_bits,
            "SBR_MAX_WINDOW": self.max_window,
            "SBR_STREAMS": self.streams,
        }

    @classmethod
    def from_defines(cls, defines):
        base = cls()
        return cls(
            slots=int(defines.get("SBR_SLOTS", base.slots)),
            groups=int(defines.get("SBR_GROUPS", base.groups)),
            max_children=int(defines.get("SBR_MAX_CHILDREN", base.max_children)),
            stream_bits=int(defines.get("SBR_STREAM_BITS", base.stream_bits)),
            max_window=int(defines.get("SBR_MAX_WINDOW", base.max_window)),
            streams=int(defines.get("SBR_STREAMS", base.streams)),
        )

    @classmethod
    def from_package(cls, path):
        """Defaults of the configuration defines in the package source."""
        text = open(path).read()
        found = {}
        for name in DEFINES:
            match = re.search(r"`define\s+%s\s+(\d+)" % name, text)
            if match:
                found[name] = int(match.group(1))
        return cls.from_defines(found)


@dataclass(frozen=True)
class Timing:
    """Cycle allowances inside which the model will not guess an ordering.

    An event that falls inside one of these windows and whose outcome depends on the
    ordering raises Ambiguous, so a test has to keep its stimulus outside them.
    """
    tick: int = 256
    # header accepted this close after the last beat of a new result on the same slot
    sent_window: int = 40
    # A header accepted this long before that last beat can still be decided after the
    # "sent" op, because header decisions queue behind spawned ops in bursts.
    decision_lag: int = 256
    # header accepted this close after the header or packet end that released its copy
    release_window: int = 24
    # command push to the state change it makes
    command_window: int = 64
    # header accepted this close after the end of a packet whose accumulation read an
    # uncorrectable word, which can be decided before that packet's poison op
    poison_window: int = 256
    # The same for a packet whose framing was cut. Its abort follows the packet's rows
    # through the datapath, so the window covers a header lag, the rows and the abort op.
    framing_window: int = 96
    # release to the slot being back in the free list
    quarantine_window: int = 64
    # the model sees an event a few cycles before the op that sets a deadline
    expiry_extra: int = 32
    # copy or notification request to its entry leaving the bounded queue
    queue_window: int = 48
    # each replay of a chain after the fold's decision, to its parking release; it covers
    # the chunk's own replay and those of about ten other chunks with replays waiting
    replay_window: int = 128
