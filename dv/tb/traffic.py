# ============================================================================
# traffic.py : closed-loop worker jobs and a parent engine agent
# ============================================================================

import random

import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import Event, Timer
from pyuvm import uvm_subscriber

from sbr_model import arith
from sbr_model.packet import Header, Ingress, max_payload

from .bench import PERIOD_NS, LagMonitor, TestFailure


# ----------------------------------------------------------------------------
# Payloads
# ----------------------------------------------------------------------------

FP8_NUMPY = {arith.DT_FP8_E4M3: ml_dtypes.float8_e4m3fn, arith.DT_FP8_E5M2: ml_dtypes.float8_e5m2}

# NaN, infinity, signed zero, subnormal, smallest normal and near-overflow codes; two of
# the largest finite values overflow when summed
FP8_SPECIALS = {
    arith.DT_FP8_E4M3: [0x7F, 0xFF, 0x00, 0x80, 0x01, 0x81, 0x04, 0x07, 0x87, 0x08, 0x88,
                        0x7E, 0xFE, 0x7D, 0xFD, 0x77, 0x76],
    arith.DT_FP8_E5M2: [0x7C, 0xFC, 0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF, 0x00, 0x80, 0x01,
                        0x81, 0x03, 0x83, 0x04, 0x84, 0x7B, 0xFB, 0x7A, 0xFA, 0x78],
}


def fp8_codes(rng, dtype, count, special=0.0):
    """Random FP8 codes; special is the share taken from FP8_SPECIALS or drawn as any byte."""
    values = rng.standard_normal(count).astype(np.float32) * np.float32(4.0)
    codes = values.astype(FP8_NUMPY[dtype]).view(np.uint8).copy()
    if special:
        picks = np.flatnonzero(rng.random(count) < special)
        table = np.array(FP8_SPECIALS[dtype], dtype=np.uint8)
        listed = table[rng.integers(0, len(table), size=len(picks))]
        anything = rng.integers(0, 256, size=len(picks)).astype(np.uint8)
        codes[picks] = np.where(rng.random(len(picks)) < 0.5, listed, anything)
    return codes


def fp8_bytes(dtype, values):
    """Float values to an FP8 payload, rounded by ml-dtypes."""
    with np.errstate(all="ignore"):
        return np.array(values, dtype=np.float32).astype(FP8_NUMPY[dtype]).tobytes()


def fp8_values(dtype, payload):
    """FP8 payload to float32 values."""
    return np.frombuffer(payload, dtype=np.uint8).view(FP8_NUMPY[dtype]).astype(np.float32)


def beat_halves(payload, beat_bytes):
    """Payload bytes as (low half, high half) of each payload beat, the last padded with zeros.

    For FP8 the low half of beat k is row 2k and the high half row 2k + 1.
    """
    half = beat_bytes // 2
    padded = payload.ljust(-(-len(payload) // beat_bytes) * beat_bytes, b"\0")
    return [(padded[i:i + half], padded[i + half:i + beat_bytes])
            for i in range(0, len(padded), beat_bytes)]


def join_halves(halves, length):
    """Inverse of beat_halves: the first length payload bytes."""
    return b"".join(low + high for low, high in halves)[:length]


def make_payload(rng, dtype, length, special=0.0):
    """Random payload of one contribution; special is the share of NaN, inf and zero values."""
    count = length // arith.ELEMENT_BYTES[dtype]
    if arith.is_fp8(dtype):
        return fp8_codes(rng, dtype, count, special).tobytes()
    if dtype == arith.DT_INT32:
        values = rng.integers(-(1 << 31), 1 << 31, size=count, dtype=np.int64).astype(np.int32)
        return values.tobytes()
    values = rng.standard_normal(count).astype(np.float32) * np.float32(4.0)
    if special:
        picks = rng.random(count) < special
        table = np.array([np.nan, np.inf, -np.inf, 0.0, -0.0, 6.0e4, -6.0e4, 1.0e-7],
                         dtype=np.float32)
        values[picks] = table[rng.integers(0, len(table), size=int(picks.sum()))]
    if dtype == arith.DT_FP32:
        return values.tobytes()
    if dtype == arith.DT_BF16:
        return values.astype(ml_dtypes.bfloat16).tobytes()
    with np.errstate(all="ignore"):
        return values.astype(np.float16).tobytes()


def ints(rng, length):
    """Random INT32 payload of length bytes."""
    values = rng.integers(-(1 << 31), 1 << 31, size=length // 4, dtype=np.int64)
    return values.astype("<i4").tobytes()


def int_sum(*payloads):
    """INT32 sum of whole contributions, independent of the model."""
    total = np.zeros(len(payloads[0]) // 4, dtype=np.int64)
    for payload in payloads:
        total += np.frombuffer(payload, dtype="<i4")
    return (total & 0xFFFFFFFF).astype("<u4").tobytes()


# ----------------------------------------------------------------------------
# Workers and parent
# ----------------------------------------------------------------------------

class Job:
    """The workers of one group: child c sends chunk S + W only after it has the result of S."""

    def __init__(self, traffic, group, cfg, chunks, dtype=arith.DT_BF16, opcode=arith.OP_SUM,
                 length=None, first_seq=0, seed=1, loss=0.0, duplicate=0.0, result_loss=0.0,
                 retransmit_after=0, respond=(0, 0), special=0.0, port_base=None):
        self.traffic = traffic
        self.group = group
        self.cfg = cfg
        self.chunks = chunks
        self.dtype = dtype
        self.opcode = opcode
        # the longest payload of the type unless given
        self.length = max_payload(dtype) if length is None else length
        self.first_seq = first_seq
        self.rng = random.Random(seed)
        self.data_rng = np.random.default_rng(seed)
        self.loss = loss
        self.duplicate = duplicate
        self.result_loss = result_loss
        self.retransmit_after = retransmit_after
        self.respond = respond
        self.special = special
        self.port_base = (group * 7) & 0xFF if port_base is None else port_base
        self.window = cfg.window
        self.children = cfg.children
        self.payloads = {}
        # per child: set of chunks whose result it holds
        self.received = [set() for _ in range(self.children)]
        self.results = {}
        self.sent = 0
        self.done = Event()
        self.last_contribution = {}
        self.latencies = []
        self.stopped = False
        self.paused = None
        if chunks == 0:
            self.done.set()

    def port(self, child):
        return (self.port_base + child) & 0xFF

    def payload(self, seq, child):
        key = (seq, child)
        if key not in self.payloads:
            self.payloads[key] = make_payload(self.data_rng, self.dtype, self.length,
                                              self.special)
        return self.payloads[key]

    def contribution(self, seq, child, retransmit=0):
        header = Header(opcode=self.opcode, dtype=self.dtype, group=self.group,
                        epoch=self.cfg.epoch, seq=seq & 0xFFFFFFFF, child=child,
                        retransmit=retransmit)
        return Ingress(header, self.port(child), self.length, self.payload(seq, child))

    def start(self):
        """Open the window: every child sends its first W chunks."""
        order = [(seq, child) for seq in range(self.first_seq,
                                               self.first_seq + min(self.window, self.chunks))
                 for child in range(self.children)]
        self.rng.shuffle(order)
        order.sort(key=lambda item: item[0])
        for seq, child in order:
            self._send(seq, child)

    def pause(self):
        """Hold every send until resume()."""
        self.paused = []

    def resume(self):
        held, self.paused = self.paused or [], None
        for seq, child, retransmit in held:
            self._send(seq, child, retransmit)

    def _send(self, seq, child, retransmit=0):
        if self.stopped:
            return
        if self.paused is not None:
            self.paused.append((seq, child, retransmit))
            return
        lost = self.loss and not retransmit and self.rng.random() < self.loss
        if not lost:
            self.traffic.send(self.contribution(seq, child, retransmit))
            self.sent += 1
            if self.duplicate and self.rng.random() < self.duplicate:
                self.traffic.send(self.contribution(seq, child, retransmit))
        if self.retransmit_after:
            cocotb.start_soon(self._retransmit_timer(seq, child))

    async def _retransmit_timer(self, seq, child):
        while not self.stopped:
            await Timer(self.retransmit_after * PERIOD_NS, unit="ns")
            if seq in self.received[child] or self.stopped:
                return
            self.traffic.send(self.contribution(seq, child, retransmit=1))
            self.sent += 1

    def on_result(self, packet, children):
        """A result or copy for this group arrived for the given children."""
        seq = packet.header.seq
        if packet.header.notify:
            return
        self.results.setdefault(seq, packet.payload)
        for child in children:
            if seq in self.received[child]:
                continue
            if self.result_loss and self.rng.random() < self.result_loss and \
                    packet.kind != "copy":
                continue
            self.received[child].add(seq)
            following = seq + self.window
            if following < self.first_seq + self.chunks:
                delay = self.rng.randint(*self.respond)
                if delay:
                    cocotb.start_soon(self._later(delay, following, child))
                else:
                    self._send(following, child)
        if all(len(r) >= self.chunks for r in self.received):
            self.done.set()

    async def _later(self, delay, seq, child):
        await Timer(delay * PERIOD_NS, unit="ns")
        self._send(seq, child)

    def check_sums(self):
        """INT32 sum results against the sum of one contribution per child, in any order."""
        if self.dtype != arith.DT_INT32 or self.opcode != arith.OP_SUM:
            return
        for seq, payload in self.results.items():
            total = np.zeros(self.length // 4, dtype=np.int64)
            for child in range(self.children):
                total += np.frombuffer(self.payload(seq, child), dtype="<i4")
            expect = (total & 0xFFFFFFFF).astype(np.uint32).tobytes()
            if payload != expect:
                raise TestFailure(f"g{self.group} s{seq}: result is not one contribution "
                                  "from each child")


class Parent:
    """Parent engine of inner groups: answers each upward partial with a result."""

    def __init__(self, traffic, port, delay=64, seed=3):
        self.traffic = traffic
        self.port = port
        self.delay = delay
        self.rng = np.random.default_rng(seed)
        self.answered = {}
        self.partials = []
        self.hold = False

    def sibling(self, packet):
        key = (packet.header.group, packet.header.seq)
        if key not in self.answered:
            other = make_payload(self.rng, packet.header.dtype, packet.length)
            words = arith.reduce_payloads(packet.header.opcode, packet.header.dtype,
                                          [packet.payload, other])
            self.answered[key] = arith.result_payload(packet.header.dtype, words)
        return self.answered[key]

    def on_partial(self, packet):
        self.partials.append(packet)
        if self.hold:
            return
        cocotb.start_soon(self._answer(packet))

    async def _answer(self, packet):
        await Timer(self.delay * PERIOD_NS, unit="ns")
        h = packet.header
        # the parent's own child numbering; the receiving engine does not check it
        header = Header(opcode=h.opcode, dtype=h.dtype, result=1, group=h.group,
                        epoch=h.epoch, seq=h.seq, child=200)
        self.traffic.send(Ingress(header, self.port, packet.length, self.sibling(packet)))


# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

class Traffic(uvm_subscriber):
    """Routes egress packets to the jobs and the parent, and sends their packets."""

    def build_phase(self):
        self.jobs = {}
        self.parents = {}
        self.ingress = None
        self.notices = []
        self.copies = []

    def add(self, job):
        self.jobs[job.group] = job
        return job

    def send(self, packet):
        self.ingress.send(packet)

    def write(self, item):
        if item[0] != "egress":
            return
        packet = item[2]
        h = packet.header
        job = self.jobs.get(h.group)
        if h.notify:
            self.notices.append(packet)
            return
        if not packet.mcast and not h.result:
            parent = self.parents.get(packet.dest)
            if parent is not None:
                parent.on_partial(packet)
            return
        if job is None:
            return
        packet.kind = "copy" if (not packet.mcast) else "down"
        if packet.mcast:
            job.on_result(packet, range(job.children))
        else:
            self.copies.append(packet)
            job.on_result(packet, [h.child])


# ----------------------------------------------------------------------------
# Crowd of one-row packets
# ----------------------------------------------------------------------------

class Crowd:
    """One-row packets of one-child groups, sent round robin over the groups.

    Every packet completes its chunk and proves receipt of the chunk one window back,
    which it releases, so a packet brings its header, an ack, a release and a sent op.
    Four ops per four-cycle packet fill every issue slot, so case headers queued among
    these packets wait for issue and then leave it right behind spawned ops or each
    other.

    Each group must behave as a correct worker and send chunk S + W only after the
    result of S has left, or its header can meet the release of the chunk that held
    its copy in either order. Its next chunk at a position comes W x groups packets later. At four cycles
    a packet these must cover the header decision lag (57 cycles), the result latency
    target (48 cycles) and the release window of the model (24 cycles), so a crowd
    needs W x groups of at least 32.
    """

    def __init__(self, test, groups, window_log2=2, seed=0):
        self.test = test
        self.groups = list(groups)
        self.window_log2 = window_log2
        self.rng = np.random.default_rng(seed)
        self.sent = 0

    async def create(self):
        if len(self.groups) << self.window_log2 < 32:
            raise TestFailure(f"crowd of {len(self.groups)} groups at window "
                              f"{1 << self.window_log2} runs ahead of its results")
        for group in self.groups:
            await self.test.create(group, children=1, window_log2=self.window_log2,
                                   quota=2 << self.window_log2)
        self.lag = LagMonitor(self.test.dut)

    def report_waits(self):
        """Header lags since the crowd was created; above 8 cycles a header waited."""
        lags = self.lag.lags(0, len(self.lag.beats))
        self.test.report("worst header lag (cycles)", max(lags))
        self.test.report("headers that waited for issue", sum(1 for lag in lags if lag > 8))
        self.check_worker()

    def check_worker(self):
        """Every crowd header must follow the result of the chunk one window back."""
        scoreboard = self.test.env.scoreboard
        scoreboard.flush()
        crowd = set(self.groups)
        window = 1 << self.window_log2
        results = {}
        for when, packet, _entry in scoreboard.packets_seen:
            h = packet.header
            if h.group in crowd and h.result and not (h.notify or h.retransmit):
                results.setdefault((h.group, h.seq), when)
        margins = []
        for when, packet, _outcome in scoreboard.outcomes:
            h = packet.header
            if h.group not in crowd or h.seq < window:
                continue
            left = results.get((h.group, h.seq - window))
            margins.append(when - left if left is not None else None)
        early = [m for m in margins if m is None or m <= 0]
        if early:
            self.test.defer(f"{len(early)} crowd headers sent before the result one window "
                            "back had left")
        if margins and not early:
            self.test.report("least cycles from a crowd result to the next chunk at its "
                             "position", min(margins))

    def send(self, count):
        row = self.test.config.beat_bytes
        for _ in range(count):
            group = self.groups[self.sent % len(self.groups)]
            seq = self.sent // len(self.groups)
            self.test.send(group, seq, 0, make_payload(self.rng, arith.DT_BF16, row))
            self.sent += 1


# ----------------------------------------------------------------------------
# Child order
# ----------------------------------------------------------------------------

ORDER_NUMPY = {arith.DT_FP32: (np.float32, np.uint32, 0x7FC00000),
               arith.DT_BF16: (ml_dtypes.bfloat16, np.uint16, 0x7FC0),
               arith.DT_FP16: (np.float16, np.uint16, 0x7E00)}


def spread_payload(rng, dtype, length):
    """Small values with an occasional large one of either sign.

    Two large values of opposite sign cancel, and the small values added before them are
    rounded away, so the sum of a chunk depends on the order of its contributions.
    """
    count = length // arith.ELEMENT_BYTES[dtype]
    large = 2.0 ** (10 if dtype == arith.DT_FP16 else 18)
    values = rng.standard_normal(count) * np.exp2(rng.integers(-4, 3, size=count))
    picks = rng.random(count) < 0.125
    values[picks] = large * rng.choice([-1.0, 1.0], size=int(picks.sum()))
    element, _code, _nan = ORDER_NUMPY[dtype]
    with np.errstate(all="ignore"):
        return values.astype(np.float32).astype(element).tobytes()


def ordered_sum(dtype, payloads):
    """Result bytes of an FP sum in the order given, from NumPy and ml-dtypes.

    The inputs widen to FP32 exactly, every add rounds in FP32, and the result narrows
    with round to nearest even, every NaN sent as the canonical code.
    """
    element, code, nan = ORDER_NUMPY[dtype]
    values = [np.frombuffer(p, dtype=code).view(element).astype(np.float32) for p in payloads]
    total = values[0].copy()
    with np.errstate(all="ignore"):
        for incoming in values[1:]:
            total = (total + incoming).astype(np.float32)
        codes = total.astype(element).view(code).copy()
    codes[np.isnan(codes.view(element).astype(np.float32))] = nan
    return codes.tobytes()


def order_matters(dtype, payloads):
    """Elements whose sum in reverse order differs from the sum in child order."""
    size = arith.ELEMENT_BYTES[dtype]
    forward = ordered_sum(dtype, payloads)
    backward = ordered_sum(dtype, payloads[::-1])
    return sum(1 for i in range(0, len(forward), size)
               if forward[i:i + size] != backward[i:i + size])


def send_order(children, order, rng):
    """Child indices in the order that their contributions to one chunk are sent."""
    indices = list(range(children))
    if order == "reverse":
        indices.reverse()
    elif order == "random":
        rng.shuffle(indices)
    elif order != "child":
        raise ValueError(f"unknown order {order}")
    return indices


class OrderedJob(Job):
    """Workers of a child-order group that send each chunk's contributions in one order.

    Every child receives a downward result at once, so the children's next contributions
    are queued together and reach s_axis in the order chosen here.
    """

    def __init__(self, traffic, group, cfg, chunks, order="child", **kwargs):
        super().__init__(traffic, group, cfg, chunks, **kwargs)
        self.order = order

    def payload(self, seq, child):
        key = (seq, child)
        if key not in self.payloads:
            self.payloads[key] = spread_payload(self.data_rng, self.dtype, self.length)
        return self.payloads[key]

    def start(self):
        for seq in range(self.first_seq, self.first_seq + min(self.window, self.chunks)):
            for child in send_order(self.children, self.order, self.rng):
                self._send(seq, child)

    def on_result(self, packet, children):
        if packet.mcast and not packet.header.notify:
            children = send_order(self.children, self.order, self.rng)
        super().on_result(packet, children)

    def order_problems(self):
        """Results that are not the child-order sum of one contribution per child."""
        problems = []
        for seq, payload in sorted(self.results.items()):
            want = ordered_sum(self.dtype, [self.payload(seq, c) for c in range(self.children)])
            if payload != want:
                problems.append(f"g{self.group} s{seq}: result is not the child-order sum")
        return problems


class ChunkLatency(uvm_subscriber):
    """Last beat of the last contribution of a chunk to the first beat of its new result.

    Both ends are taken as the scoreboard takes them, so the figures compare with those
    of the full-rate tests.
    """

    def build_phase(self):
        self.ends = {}
        self.latencies = []

    def write(self, item):
        if item[0] == "ingress":
            h = item[2].header
            if not h.result and not h.notify:
                self.ends[(h.group, h.seq)] = item[3]
        elif item[0] == "egress":
            packet = item[2]
            h = packet.header
            if h.notify or h.retransmit:
                return
            end = self.ends.pop((h.group, h.seq), None)
            if end is not None:
                self.latencies.append((packet.note["start"] - end, h.group, h.seq))
