# ============================================================================
# packet.py : header, sideband and packet records
# ============================================================================

from dataclasses import dataclass, field, replace

from . import arith

HDR_VERSION = 1
HDR_BYTES = 16
MAX_PAYLOAD = 1024
MAX_FP8_PAYLOAD = 512

# ----------------------------------------------------------------------------
# Header layout (bit offset, width)
# ----------------------------------------------------------------------------

FIELDS = {
    "version":    (0, 4),
    "opcode":     (4, 4),
    "dtype":      (8, 4),
    "result":     (12, 1),
    "retransmit": (13, 1),
    "notify":     (14, 1),
    "flag_reserved": (15, 1),
    "group":      (16, 16),
    "epoch":      (32, 16),
    "seq":        (48, 32),
    "child":      (80, 8),
    "status":     (88, 8),
    "reserved":   (96, 32),
}


@dataclass(frozen=True)
class Header:
    version: int = HDR_VERSION
    opcode: int = 0
    dtype: int = 0
    result: int = 0
    retransmit: int = 0
    notify: int = 0
    flag_reserved: int = 0
    group: int = 0
    epoch: int = 0
    seq: int = 0
    child: int = 0
    status: int = 0
    reserved: int = 0

    def to_int(self):
        value = 0
        for name, (offset, width) in FIELDS.items():
            value |= (getattr(self, name) & ((1 << width) - 1)) << offset
        return value

    def to_bytes(self):
        return self.to_int().to_bytes(HDR_BYTES, "little")

    @classmethod
    def from_int(cls, value):
        args = {name: (value >> offset) & ((1 << width) - 1)
                for name, (offset, width) in FIELDS.items()}
        return cls(**args)

    @classmethod
    def from_bytes(cls, data):
        return cls.from_int(int.from_bytes(bytes(data[:HDR_BYTES]), "little"))

    def but(self, **changes):
        return replace(self, **changes)


# ----------------------------------------------------------------------------
# Payload size in beats and rows
# ----------------------------------------------------------------------------

def max_payload(dtype):
    """Longest payload of a data type; anything longer is BAD_LENGTH."""
    return MAX_FP8_PAYLOAD if arith.is_fp8(dtype) else MAX_PAYLOAD


def payload_beats(length, beat_bytes):
    return -(-length // beat_bytes)


def payload_rows(dtype, length, beat_bytes):
    """Datapath rows of a payload; an FP8 beat carries two rows of beat_bytes / 2 elements."""
    if arith.is_fp8(dtype):
        return -(-length // (beat_bytes // 2))
    return payload_beats(length, beat_bytes)


def beat_rows(dtype, beat):
    """Rows fed by payload beat k: 2k (low half) and 2k + 1 (high half) for FP8."""
    if arith.is_fp8(dtype):
        return (2 * beat, 2 * beat + 1)
    return (beat,)


def split_rows(dtype, payload, beat_bytes):
    """Payload bytes cut into the byte strings of its rows, the last one short."""
    size = beat_bytes // 2 if arith.is_fp8(dtype) else beat_bytes
    return [payload[i:i + size] for i in range(0, len(payload), size)]


# ----------------------------------------------------------------------------
# Sideband
# ----------------------------------------------------------------------------

def tuser_in(src_port, length):
    return ((src_port & 0xFF) << 11) | (length & 0x7FF)


def split_tuser_in(value):
    return (value >> 11) & 0xFF, value & 0x7FF


def tuser_out(mcast, dest, length):
    return ((mcast & 1) << 27) | ((dest & 0xFFFF) << 11) | (length & 0x7FF)


def split_tuser_out(value):
    return (value >> 27) & 1, (value >> 11) & 0xFFFF, value & 0x7FF


# ----------------------------------------------------------------------------
# Packets
# ----------------------------------------------------------------------------

@dataclass
class Ingress:
    """One packet offered on s_axis."""
    header: Header
    src_port: int
    length: int
    payload: bytes = b""
    # Payload beats actually sent before tlast; None means exactly the declared count
    beats: int = None
    # Header beat bytes above the header, ignored by the engine
    filler: bytes = b""
    # Bytes past the length in the last beat, sent with tkeep high
    tail: bytes = b""

    def declared_beats(self, beat_bytes):
        return -(-self.length // beat_bytes)

    def sent_beats(self, beat_bytes):
        return self.declared_beats(beat_bytes) if self.beats is None else self.beats

    def declared_rows(self, beat_bytes):
        return payload_rows(self.header.dtype, self.length, beat_bytes)

    def beat_list(self, beat_bytes):
        """Beats as byte strings, header beat first."""
        head = (self.header.to_bytes() + self.filler).ljust(beat_bytes, b"\0")[:beat_bytes]
        beats = [head]
        count = self.sent_beats(beat_bytes)
        body = (self.payload + self.tail).ljust(count * beat_bytes, b"\0")
        for k in range(count):
            beats.append(body[k * beat_bytes:(k + 1) * beat_bytes])
        return beats


@dataclass
class Egress:
    """One packet expected or seen on m_axis."""
    header: Header
    mcast: int
    dest: int
    length: int
    payload: bytes = b""
    kind: str = ""
    note: dict = field(default_factory=dict)

    def key(self):
        h = self.header
        return (h.group, h.seq)

    def same(self, other):
        return (self.header == other.header and self.mcast == other.mcast
                and self.dest == other.dest and self.length == other.length
                and self.payload == other.payload)

    def describe(self):
        h = self.header
        return (f"{self.kind or 'pkt'} g{h.group} e{h.epoch} s{h.seq} c{h.child} "
                f"R{h.result}T{h.retransmit}N{h.notify} st{h.status} op{h.opcode} "
                f"dt{h.dtype} {'mcast' if self.mcast else 'port'} {self.dest} len {self.length}")


def egress_from_beats(beats, tuser, beat_bytes):
    """Decode a received packet (list of beat byte strings) into an Egress record."""
    header = Header.from_bytes(beats[0])
    mcast, dest, length = split_tuser_out(tuser)
    payload = b"".join(bytes(b) for b in beats[1:])[:length]
    return Egress(header, mcast, dest, length, payload)
