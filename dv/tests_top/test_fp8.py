# ============================================================================
# test_fp8.py : FP8 E4M3 and E5M2 inputs at the top level
# ============================================================================

import random

import cocotb
import ml_dtypes
import numpy as np
import pyuvm

from sbr_model import arith, regs
from sbr_model.packet import max_payload
from tb.base import ROOT, SEED, SbrTest
from tb.bench import TestFailure, inject_word
from tb.traffic import FP8_NUMPY, Job, Parent, int_sum, ints, make_payload

E4M3 = arith.DT_FP8_E4M3
E5M2 = arith.DT_FP8_E5M2
BF16 = arith.DT_BF16
INT32 = arith.DT_INT32
FORMATS = (E4M3, E5M2)
OPS = (arith.OP_SUM, arith.OP_MIN, arith.OP_MAX)
NAMES = {E4M3: "E4M3", E5M2: "E5M2", BF16: "BF16", INT32: "INT32"}
PARENT_PORT = 0x70


# ----------------------------------------------------------------------------
# Independent expected results
# ----------------------------------------------------------------------------

# Element types and canonical NaN codes of the floating-point formats checked here
REFERENCE_TYPES = {E4M3: (FP8_NUMPY[E4M3], np.uint8, arith.NAN_E4M3),
                   E5M2: (FP8_NUMPY[E5M2], np.uint8, arith.NAN_E5M2),
                   BF16: (ml_dtypes.bfloat16, np.uint16, arith.NAN_BF16)}


def ordered(op, stored, incoming):
    """Min or max of two FP32 values with -0 below +0 and NaN from either input."""
    if np.isnan(stored) or np.isnan(incoming):
        return np.float32(np.nan)
    key_stored = (stored, not np.signbit(stored))
    key_incoming = (incoming, not np.signbit(incoming))
    if op == arith.OP_MIN:
        return stored if key_stored <= key_incoming else incoming
    return stored if key_stored >= key_incoming else incoming


def reference(op, dtype, payloads):
    """Result bytes of payloads reduced in the given order, from NumPy and ml-dtypes.

    The inputs widen to FP32 exactly, the sums round in FP32, and the result narrows
    with round to nearest even. E4M3 overflow and infinities come back from ml-dtypes
    as NaN and E5M2 overflow as an infinity, and every NaN is sent as the canonical code.
    """
    if dtype == INT32:
        return int_sum(*payloads)
    element, code, nan = REFERENCE_TYPES[dtype]
    values = [np.frombuffer(p, dtype=code).view(element).astype(np.float32)
              for p in payloads]
    total = values[0].copy()
    with np.errstate(all="ignore"):
        for incoming in values[1:]:
            if op == arith.OP_SUM:
                total = (total + incoming).astype(np.float32)
            else:
                total = np.array([ordered(op, a, b) for a, b in zip(total, incoming)],
                                 dtype=np.float32)
        codes = total.astype(element).view(code).copy()
    codes[np.isnan(codes.view(element).astype(np.float32))] = nan
    return codes.tobytes()


def codes(values):
    return bytes(values)


def show(payload):
    return " ".join(f"{b:02x}" for b in payload[:48])


# ----------------------------------------------------------------------------
# Base test
# ----------------------------------------------------------------------------

class Fp8Test(SbrTest):
    """Result checks against contributions in the order the model accepted them."""

    def accepted(self, group, seq, result=0, epoch=None):
        """Payloads accepted for a chunk, in the order of the model's decisions."""
        return [p.payload for _when, p, outcome in self.env.scoreboard.outcomes
                if (p.header.group, p.header.seq, p.header.result) == (group, seq, result)
                and (epoch is None or p.header.epoch == epoch) and outcome.reason == 0]

    def one(self, group, seq, kind, epoch=None):
        found = [p for p in self.seen(group, seq, kind)
                 if epoch is None or p.header.epoch == epoch]
        if len(found) != 1:
            raise TestFailure(f"g{group} s{seq}: {len(found)} {kind} packets, expected one")
        return found[0]

    def expect_payload(self, packet, expect, what):
        got = packet.payload
        if got != expect:
            at = next((i for i, (a, b) in enumerate(zip(got, expect)) if a != b),
                      min(len(got), len(expect)))
            raise TestFailure(f"{what} {packet.describe()}: {len(got)} bytes, from byte {at} "
                              f"{show(got[at:])}, expected {len(expect)} bytes, from byte {at} "
                              f"{show(expect[at:])}")

    def check_reduction(self, group, seq, kind="down", epoch=None):
        """A root result or an upward partial is the reduction of the accepted contributions."""
        packet = self.one(group, seq, kind, epoch)
        h = packet.header
        payloads = self.accepted(group, seq, 0, epoch)
        self.expect_payload(packet, reference(h.opcode, h.dtype, payloads),
                            f"{NAMES.get(h.dtype, h.dtype)} reduction of {len(payloads)}")
        return packet

    def check_passed_down(self, group, seq):
        """The result sent down by an inner node is its parent's result, narrowed again."""
        packet = self.one(group, seq, "down")
        h = packet.header
        results = self.accepted(group, seq, 1)
        if len(results) != 1:
            raise TestFailure(f"g{group} s{seq}: {len(results)} parent results accepted")
        self.expect_payload(packet, reference(h.opcode, h.dtype, results),
                            "parent's result passed down")
        return packet

    async def expect_drops(self, reason, want):
        got = await self.csr.read32(regs.drop_count(reason))
        if got != want:
            raise TestFailure(f"DROP_COUNT[{regs.DROP_NAMES[reason]}] {got}, expected {want}")


# ----------------------------------------------------------------------------
# Operations and formats
# ----------------------------------------------------------------------------

class OpsFormats(Fp8Test):
    """Every operation in both formats with closed-loop children, full and short payloads."""

    is_root = 1

    async def body(self):
        lanes = self.config.lanes
        children = min(4, self.config.max_children)
        combos = [(op, dtype) for op in OPS for dtype in FORMATS]
        # full payloads, and short ones of odd and even row counts
        lengths = [512, 3 * lanes - 5, 512, 2 * lanes, 512, 1]
        chunks = 4
        if not self.is_root:
            self.traffic.parents[PARENT_PORT] = Parent(self.traffic, PARENT_PORT, delay=80,
                                                       seed=30 + SEED)
        jobs = []
        for index, (op, dtype) in enumerate(combos):
            cfg = await self.create(index, children=children, window_log2=1, quota=4,
                                    is_root=self.is_root, parent_port=PARENT_PORT,
                                    up_child=(index * 5) % 64)
            jobs.append(Job(self.traffic, index, cfg, chunks=chunks, dtype=dtype, opcode=op,
                            length=lengths[index], seed=200 + index + 1000 * SEED,
                            special=0.05, respond=(0, 40)))
        self.env.ingress.gaps(0.2, seed=15 + SEED)
        self.env.egress.backpressure(0.3, seed=16 + SEED)
        await self.run_jobs(jobs, limit=60000)
        await self.settle()
        for group in range(len(combos)):
            for seq in range(chunks):
                if self.is_root:
                    self.check_reduction(group, seq)
                else:
                    self.check_reduction(group, seq, "up")
                    self.check_passed_down(group, seq)
        self.report("results", len(self.seen(kind="down")))


@pyuvm.test()
class OpsFormatsRoot(OpsFormats):
    is_root = 1


@pyuvm.test()
class OpsFormatsInner(OpsFormats):
    is_root = 0


# ----------------------------------------------------------------------------
# Lengths and type codes
# ----------------------------------------------------------------------------

@pyuvm.test()
class Lengths(Fp8Test):
    """Payload lengths from 1 to 512 at the row and beat edges, 513, and codes 6 and 15."""

    async def body(self):
        lanes = self.config.lanes
        beat = self.config.beat_bytes
        lengths = [1, lanes - 1, lanes, lanes + 1, beat, beat + 1, 511, 512]
        rng = np.random.default_rng(41 + SEED)
        groups = {E4M3: 1, E5M2: 2}
        for group in groups.values():
            await self.create(group, children=2, window_log2=3, quota=8)
        for seq, length in enumerate(lengths):
            for dtype, group in groups.items():
                for child in (1, 0):
                    self.send(group, seq, child, make_payload(rng, dtype, length, 0.05),
                              dtype=dtype)
        await self.drained(300)

        # too long, and the two codes on each side of the FP8 ones
        for dtype, group in groups.items():
            self.send(group, 8, 0, make_payload(rng, dtype, 513), dtype=dtype)
        self.send(1, 8, 1, make_payload(rng, E4M3, 64), dtype=6)
        self.send(1, 8, 1, make_payload(rng, E4M3, 64), dtype=15)
        await self.drained(300)
        await self.settle()

        for dtype, group in groups.items():
            for seq, length in enumerate(lengths):
                packet = self.check_reduction(group, seq)
                if packet.length != length:
                    raise TestFailure(f"g{group} s{seq}: result length {packet.length}, "
                                      f"sent {length}")
            self.expect_reason(group, 8, 0, regs.BAD_LENGTH)
        self.expect_reason(1, 8, 1, regs.BAD_DTYPE, index=0)
        self.expect_reason(1, 8, 1, regs.BAD_DTYPE, index=1)
        await self.expect_drops(regs.BAD_LENGTH, 2)
        await self.expect_drops(regs.BAD_DTYPE, 2)
        if self.seen(1, 8) or self.seen(2, 8):
            raise TestFailure("a dropped packet produced a result")


# ----------------------------------------------------------------------------
# Special values
# ----------------------------------------------------------------------------

# (operation, type, first, second, result) with the results worked out by hand
SPECIAL_PAIRS = [
    # E4M3 sums: NaN of each sign, overflow of each sign to 0x7F, signed zeros,
    # subnormal sums, the 464 tie that stays 448, 480 past it, and a rounded 257
    (arith.OP_SUM, E4M3,
     [0x7F, 0xFF, 0x7E, 0xFE, 0x80, 0x80, 0x01, 0x07, 0x7E, 0x7E, 0x78, 0x01, 0x09],
     [0x38, 0x38, 0x7E, 0xFE, 0x80, 0x00, 0x01, 0x01, 0x58, 0x60, 0x38, 0x81, 0x81],
     [0x7F, 0x7F, 0x7F, 0x7F, 0x80, 0x00, 0x02, 0x08, 0x7E, 0x7F, 0x78, 0x00, 0x08]),
    # E5M2 sums: infinities, NaNs, overflow of each sign to an infinity, the 61440 tie
    # that overflows, 59392 that stays, signed zeros and a subnormal sum
    (arith.OP_SUM, E5M2,
     [0x7C, 0xFC, 0x7C, 0xFD, 0x7B, 0xFB, 0x7B, 0x7B, 0x80, 0x01, 0x7F, 0x00, 0xFB],
     [0x3C, 0x3C, 0xFC, 0x3C, 0x7B, 0xFB, 0x6C, 0x68, 0x80, 0x03, 0xFC, 0x80, 0xEC],
     [0x7C, 0xFC, 0x7E, 0x7E, 0x7C, 0xFC, 0x7C, 0x7B, 0x80, 0x04, 0x7E, 0x00, 0xFC]),
    # min and max order -0 below +0 and give the canonical NaN for a NaN of either sign
    (arith.OP_MIN, E4M3,
     [0x00, 0x80, 0x7F, 0xFE, 0x01, 0x81, 0xFF],
     [0x80, 0x00, 0x38, 0x38, 0x81, 0x01, 0xFE],
     [0x80, 0x80, 0x7F, 0xFE, 0x81, 0x81, 0x7F]),
    (arith.OP_MAX, E4M3,
     [0x00, 0x80, 0x7F, 0xFE, 0x01, 0x81, 0xFF],
     [0x80, 0x00, 0x38, 0x38, 0x81, 0x01, 0xFE],
     [0x00, 0x00, 0x7F, 0x38, 0x01, 0x01, 0x7F]),
    (arith.OP_MIN, E5M2,
     [0x7C, 0xFC, 0x80, 0x7D, 0x01, 0xFB, 0xFF],
     [0x3C, 0x3C, 0x00, 0x3C, 0x81, 0x7B, 0xFC],
     [0x3C, 0xFC, 0x80, 0x7E, 0x81, 0xFB, 0x7E]),
    (arith.OP_MAX, E5M2,
     [0x7C, 0xFC, 0x80, 0x7D, 0x01, 0xFB, 0xFF],
     [0x3C, 0x3C, 0x00, 0x3C, 0x81, 0x7B, 0xFC],
     [0x7C, 0x3C, 0x00, 0x7E, 0x01, 0x7B, 0x7E]),
]

# Three children whose running sum leaves the FP8 range and comes back, which FP32
# accumulation keeps exact
SPECIAL_TRIPLES = [
    (E4M3, [0x7E, 0xFE, 0x01, 0x7E], [0x7E, 0xFE, 0x80, 0x7E], [0xFE, 0x7E, 0x81, 0x7E],
     [0x7E, 0xFE, 0x00, 0x7F]),
    (E5M2, [0x7B, 0xFB, 0x7C, 0x7B], [0x7B, 0xFB, 0xFC, 0x7B], [0xFB, 0x7B, 0x3C, 0x7B],
     [0x7B, 0xFB, 0x7E, 0x7C]),
]


def round_trip(dtype):
    """Every code of a format, which one child sends back unchanged but for the NaNs."""
    nan = REFERENCE_TYPES[dtype][2]
    return codes(range(256)), codes(nan if arith.is_nan8(c, dtype) else c for c in range(256))


@pyuvm.test()
class SpecialValues(Fp8Test):
    """NaN, infinity, signed zero, subnormal and overflowing inputs and sums, by hand."""

    async def body(self):
        await self.create(1, children=2, window_log2=3, quota=8)
        await self.create(2, children=3, window_log2=1, quota=2)
        await self.create(3, children=1, window_log2=1, quota=2)
        expected = {}

        for seq, (op, dtype, first, second, result) in enumerate(SPECIAL_PAIRS):
            expect = codes(result)
            independent = reference(op, dtype, [codes(first), codes(second)])
            if independent != expect:
                raise TestFailure(f"chunk {seq}: NumPy and ml-dtypes give {show(independent)}, "
                                  f"the table {show(expect)}")
            self.send(1, seq, 0, codes(first), dtype=dtype, opcode=op)
            self.send(1, seq, 1, codes(second), dtype=dtype, opcode=op)
            expected[1, seq] = expect
        for seq, (dtype, *inputs, result) in enumerate(SPECIAL_TRIPLES):
            for child, payload in enumerate(inputs):
                self.send(2, seq, child, codes(payload), dtype=dtype)
            expected[2, seq] = codes(result)
        for seq, dtype in enumerate(FORMATS):
            sent, back = round_trip(dtype)
            self.send(3, seq, 0, sent, dtype=dtype, opcode=arith.OP_MAX)
            expected[3, seq] = back
        await self.drained(400)
        await self.settle()

        for (group, seq), expect in expected.items():
            packet = self.one(group, seq, "down")
            self.expect_payload(packet, expect, f"special values g{group} s{seq}")
            self.check_reduction(group, seq)


# ----------------------------------------------------------------------------
# Negative overflow at a root and at an inner node
# ----------------------------------------------------------------------------

# Pairs summed below the E4M3 range (-896, -496, -466), one on the tie at -464 that
# rounds to -448, and one in range
OVERFLOW_FIRST = [0xFE, 0xF8, 0xFE, 0xFE, 0xB8]
OVERFLOW_SECOND = [0xFE, 0xF7, 0xD9, 0xD8, 0xB8]
OVERFLOW_SUM = [0x7F, 0x7F, 0x7F, 0xFE, 0xC0]


@pyuvm.test()
class NegativeOverflow(Fp8Test):
    """A sum below the E4M3 range sends 0x7F down from a root and from an inner node."""

    async def body(self):
        length = 3 * self.config.lanes
        repeat = -(-length // len(OVERFLOW_FIRST))
        first = codes(OVERFLOW_FIRST * repeat)[:length]
        second = codes(OVERFLOW_SECOND * repeat)[:length]
        expect = codes(OVERFLOW_SUM * repeat)[:length]
        if reference(arith.OP_SUM, E4M3, [first, second]) != expect:
            raise TestFailure("NumPy and ml-dtypes disagree with the overflow table")
        await self.create(1, children=2, window_log2=0, quota=2)
        await self.create(2, children=2, window_log2=0, quota=2, is_root=0,
                          parent_port=PARENT_PORT, up_child=9)
        for group in (1, 2):
            self.send(group, 0, 0, first, dtype=E4M3)
            self.send(group, 0, 1, second, dtype=E4M3)
        await self.drained(300)

        # The parent's sum also overflowed, and its result carries the NaN with either
        # sign, as a root of another make might send it
        parent_nan = [0x7F, 0xFF, 0xFF, 0xFE, 0xC0]
        down = codes(parent_nan * repeat)[:length]
        self.send(2, 0, 0, down, dtype=E4M3, result=1, port=PARENT_PORT)
        await self.drained(300)
        await self.settle()

        root = self.one(1, 0, "down")
        self.expect_payload(root, expect, "root result")
        self.check_reduction(1, 0)
        partial = self.one(2, 0, "up")
        self.expect_payload(partial, expect, "inner partial")
        self.check_reduction(2, 0, "up")
        inner = self.check_passed_down(2, 0)
        self.expect_payload(inner, codes([0x7F, 0x7F, 0x7F, 0xFE, 0xC0] * repeat)[:length],
                            "inner result")
        overflowed = [index for index, code in enumerate(expect) if code == 0x7F]
        if any(root.payload[i] != 0x7F or inner.payload[i] != 0x7F for i in overflowed):
            raise TestFailure("root and inner node send different bytes for negative overflow")


# ----------------------------------------------------------------------------
# Two children to one slot in consecutive beats
# ----------------------------------------------------------------------------

@pyuvm.test()
class SameSlotBackToBack(Fp8Test):
    """FP8 contributions to one slot back to back on s_axis, one to eight rows and more."""

    async def body(self):
        lanes = self.config.lanes
        beat = self.config.beat_bytes
        children = min(self.config.max_children, 16)
        cfg = await self.create(2, children=children, window_log2=2, quota=8)
        rng = np.random.default_rng(57 + SEED)
        # one row, two rows (one beat), three rows, full, one byte
        lengths = [lanes, beat, 3 * lanes - 1, 512, 1, beat + 1]
        chunks = 12
        for seq in range(chunks):
            dtype = FORMATS[seq % 2]
            length = lengths[seq % len(lengths)]
            op = OPS[seq % 3]
            for child in rng.permutation(children):
                self.send(2, seq, int(child), make_payload(rng, dtype, length, 0.05),
                          dtype=dtype, opcode=op)
            if seq % cfg.window == cfg.window - 1:
                await self.drained(300)
        await self.drained(300)
        await self.settle()
        for seq in range(chunks):
            self.check_reduction(2, seq)
        self.report("results", len(self.seen(2, kind="down")))


# ----------------------------------------------------------------------------
# FP8 among other types
# ----------------------------------------------------------------------------

@pyuvm.test()
class MixedTraffic(Fp8Test):
    """FP8 groups running beside BF16, FP32 and INT32 groups with gaps and backpressure."""

    timeout_cycles = 400_000

    async def body(self):
        children = min(4, self.config.max_children)
        lanes = self.config.lanes
        plan = [(E4M3, arith.OP_SUM, 512), (BF16, arith.OP_SUM, 1024),
                (E5M2, arith.OP_MAX, 3 * lanes + 7), (INT32, arith.OP_SUM, 1024),
                (E5M2, arith.OP_SUM, 512), (arith.DT_FP32, arith.OP_MIN, 256),
                (E4M3, arith.OP_MIN, 37), (BF16, arith.OP_MAX, 96)]
        chunks = 8
        jobs = []
        for group, (dtype, op, length) in enumerate(plan):
            cfg = await self.create(group, children=children, window_log2=1, quota=4)
            jobs.append(Job(self.traffic, group, cfg, chunks=chunks, dtype=dtype, opcode=op,
                            length=length, seed=300 + group + 1000 * SEED, special=0.02,
                            respond=(0, 30)))
        self.env.ingress.gaps(0.1, seed=17 + SEED)
        self.env.egress.backpressure(0.2, seed=18 + SEED)
        await self.run_jobs(jobs, limit=200_000)
        await self.settle()
        for group, (dtype, _op, _length) in enumerate(plan):
            if dtype in REFERENCE_TYPES or dtype == INT32:
                for seq in range(chunks):
                    self.check_reduction(group, seq)
        self.report("results", len(self.seen(kind="down")))


# ----------------------------------------------------------------------------
# Type mismatch
# ----------------------------------------------------------------------------

@pyuvm.test()
class Mismatch(Fp8Test):
    """Contributions of the other FP8 format or of BF16 are dropped from an FP8 chunk."""

    async def body(self):
        rng = np.random.default_rng(71 + SEED)
        length = 256
        await self.create(4, children=3, window_log2=2, quota=4)
        # chunk 0 opens as E4M3, chunk 1 as E5M2, chunk 2 as BF16 of the same length
        first = {0: E4M3, 1: E5M2, 2: BF16}
        others = {0: (E5M2, BF16), 1: (E4M3, BF16), 2: (E4M3, E5M2)}
        for seq, dtype in first.items():
            self.send(4, seq, 0, make_payload(rng, dtype, length), dtype=dtype)
            for other in others[seq]:
                self.send(4, seq, 1, make_payload(rng, other, length), dtype=other)
            self.send(4, seq, 2, make_payload(rng, others[seq][0], length),
                      dtype=others[seq][0])
        await self.drained(300)
        for seq, dtype in first.items():
            for child in (1, 2):
                self.send(4, seq, child, make_payload(rng, dtype, length), dtype=dtype)
        await self.drained(300)
        await self.settle()

        for seq in first:
            for index in (0, 1):
                self.expect_reason(4, seq, 1, regs.MISMATCH, index=index)
            self.expect_reason(4, seq, 2, regs.MISMATCH, index=0)
            self.check_reduction(4, seq)
            if len(self.accepted(4, seq)) != 3:
                raise TestFailure(f"chunk {seq}: {len(self.accepted(4, seq))} contributions "
                                  "accepted, expected one per child")
        await self.expect_drops(regs.MISMATCH, 3 * len(first))


# ----------------------------------------------------------------------------
# Early tlast
# ----------------------------------------------------------------------------

@pyuvm.test()
class EarlyLast(Fp8Test):
    """Early tlast on FP8 packets of even and odd row counts, then other groups and types."""

    async def body(self):
        lanes = self.config.lanes
        beat = self.config.beat_bytes
        rng = np.random.default_rng(83 + SEED)
        await self.create(5, children=2, window_log2=3, quota=8)
        followers = {6: (BF16, 1024), 7: (INT32, 1024), 8: (E4M3, 5 * lanes - 3),
                     9: (E5M2, beat)}
        for group in followers:
            await self.create(group, children=2, window_log2=3, quota=8)

        # (type, length, payload beats sent, the contribution that ends early)
        early = [(E5M2, 512, 2, 0), (E5M2, 320, 1, 0), (E4M3, 3 * lanes, 1, 0),
                 (E5M2, 512, 1, 1), (E4M3, 5 * lanes, 2, 1), (E5M2, 512, 0, 0)]
        for seq, (dtype, length, beats, child) in enumerate(early):
            if child:
                self.send(5, seq, 0, make_payload(rng, dtype, length), dtype=dtype)
            self.send(5, seq, child, make_payload(rng, dtype, length), dtype=dtype,
                      beats=beats)
            for group, (other, size) in followers.items():
                for follower in (1, 0):
                    payload = ints(rng, size) if other == INT32 else \
                        make_payload(rng, other, size, 0.02)
                    self.send(group, seq, follower, payload, dtype=other)
        last = len(early)
        for child in (0, 1):
            self.send(5, last, child, make_payload(rng, E5M2, 512), dtype=E5M2)
        await self.drained(400)
        await self.settle()

        notices = sorted(p.header.seq for p in self.seen(5, kind="notify")
                         if p.header.status == regs.NT_FRAMING)
        if notices != list(range(len(early))):
            raise TestFailure(f"FRAMING notifications for chunks {notices}")
        results = [p.header.seq for p in self.seen(5, kind="down")]
        if results != [last]:
            raise TestFailure(f"results for chunks {results}, expected only {last}")
        self.check_reduction(5, last)
        for group in followers:
            for seq in range(len(early)):
                self.check_reduction(group, seq)
        count = await self.csr.read32(regs.FRAMING_ERRORS)
        if count != len(early):
            raise TestFailure(f"FRAMING_ERRORS {count}, expected {len(early)}")
        packets_in = await self.csr.read32(regs.PACKETS_IN)
        if packets_in != self.env.ingress.accepted:
            raise TestFailure(f"PACKETS_IN {packets_in} for {self.env.ingress.accepted} packets")


# ----------------------------------------------------------------------------
# Double-bit error
# ----------------------------------------------------------------------------

@pyuvm.test()
class DoubleBitError(Fp8Test):
    """Injected errors in FP8 chunks: corrected, poisoning an accumulation and a result read."""

    async def body(self):
        rng = np.random.default_rng(97 + SEED)
        lanes = self.config.lanes
        await self.create(9, children=2, window_log2=2, quota=4)
        await self.create(10, children=1, window_log2=2, quota=4)

        # single bit, corrected by the accumulation read
        await self.csr.inject(inject_word(3, 5))
        self.send(9, 0, 0, make_payload(rng, E4M3, 512), dtype=E4M3)
        await self.drained(100)
        self.send(9, 0, 1, make_payload(rng, E4M3, 512), dtype=E4M3)
        await self.drained(300)

        # two bits in the last lane, found by the accumulation read
        await self.csr.inject(inject_word(lanes - 1, 1, 36))
        self.send(9, 1, 0, make_payload(rng, E4M3, 512), dtype=E4M3)
        await self.drained(100)
        self.send(9, 1, 1, make_payload(rng, E4M3, 512), dtype=E4M3)
        await self.drained(300)

        # two bits on a one-child E5M2 chunk of odd rows, found by the result read
        await self.csr.inject(inject_word(0, 31, 2))
        self.send(10, 0, 0, make_payload(rng, E5M2, 3 * lanes), dtype=E5M2)
        await self.drained(300)

        # the group carries on
        self.send(10, 1, 0, make_payload(rng, E5M2, 3 * lanes), dtype=E5M2)
        self.send(9, 2, 0, make_payload(rng, E4M3, 200), dtype=E4M3)
        self.send(9, 2, 1, make_payload(rng, E4M3, 200), dtype=E4M3)
        await self.drained(300)
        await self.settle()

        poison = sorted((p.header.group, p.header.seq) for p in self.seen(kind="notify")
                        if p.header.status == regs.NT_POISON)
        if poison != [(9, 1), (10, 0)]:
            raise TestFailure(f"POISON notifications for chunks {poison}")
        if self.seen(9, 1, "down") or self.seen(10, 0, "down"):
            raise TestFailure("a poisoned chunk sent a result")
        for group, seq in ((9, 0), (9, 2), (10, 1)):
            self.check_reduction(group, seq)
        corrected = await self.csr.read32(regs.ECC_CORRECTED)
        uncorrectable = await self.csr.read32(regs.ECC_UNCORRECTABLE)
        self.report("ECC corrected, uncorrectable", f"{corrected}, {uncorrectable}")
        if corrected < 1 or uncorrectable < 2:
            raise TestFailure(f"ECC_CORRECTED {corrected}, ECC_UNCORRECTABLE {uncorrectable}")


# ----------------------------------------------------------------------------
# Copies and re-sends
# ----------------------------------------------------------------------------

@pyuvm.test()
class RetransmitCopy(Fp8Test):
    """Copies of FP8 results at a root and an inner node, and a re-send of a partial."""

    async def body(self):
        rng = np.random.default_rng(101 + SEED)
        lanes = self.config.lanes
        roots = {2: (E4M3, 512), 3: (E5M2, 3 * lanes + 5)}
        for group in roots:
            await self.create(group, children=4, window_log2=0, quota=2)
        await self.create(4, children=2, window_log2=0, quota=2, is_root=0,
                          parent_port=PARENT_PORT, up_child=9, resend_interval=0)

        for group, (dtype, length) in roots.items():
            for child in (3, 1, 0, 2):
                self.send(group, 0, child, make_payload(rng, dtype, length, 0.2), dtype=dtype)
        for child in (0, 1):
            self.send(4, 0, child, make_payload(rng, E4M3, 256, 0.2), dtype=E4M3)
        await self.drained(300)

        # copies at the roots, a re-send from WAIT_PARENT at the inner node
        for group, (dtype, length) in roots.items():
            self.send(group, 0, 2, make_payload(rng, dtype, length), dtype=dtype,
                      retransmit=1, port=0x50 + group)
        self.send(4, 0, 1, make_payload(rng, E4M3, 256), dtype=E4M3, retransmit=1, port=0x66)
        await self.drained(300)

        # the parent's result comes down, and a child that missed it asks again
        down = make_payload(rng, E4M3, 256, 0.3)
        self.send(4, 0, 0, down, dtype=E4M3, result=1, port=PARENT_PORT)
        await self.drained(300)
        self.send(4, 0, 0, make_payload(rng, E4M3, 256), dtype=E4M3, retransmit=1, port=0x67)
        await self.drained(300)
        await self.settle()

        for group, (dtype, length) in roots.items():
            result = self.check_reduction(group, 0)
            copy = self.one(group, 0, "copy")
            if (copy.mcast, copy.dest, copy.header.child, copy.header.result,
                    copy.header.retransmit, copy.header.dtype) != (0, 0x50 + group, 2, 1, 1,
                                                                   dtype):
                raise TestFailure(f"copy header {copy.describe()}")
            self.expect_payload(copy, result.payload, "copy")
        partial = self.check_reduction(4, 0, "up")
        resend = self.one(4, 0, "resend")
        if (resend.dest, resend.header.child, resend.header.retransmit) != (PARENT_PORT, 9, 1):
            raise TestFailure(f"re-send header {resend.describe()}")
        self.expect_payload(resend, partial.payload, "re-send")
        result = self.check_passed_down(4, 0)
        copy = self.one(4, 0, "copy")
        if (copy.dest, copy.header.child) != (0x67, 0):
            raise TestFailure(f"inner copy header {copy.describe()}")
        self.expect_payload(copy, result.payload, "inner copy")

        # once the next chunk proves receipt, a retransmission is stale
        for group, (dtype, length) in roots.items():
            for child in range(4):
                self.send(group, 1, child, make_payload(rng, dtype, length), dtype=dtype)
        await self.drained(300)
        for group, (dtype, length) in roots.items():
            self.send(group, 0, 2, make_payload(rng, dtype, length), dtype=dtype,
                      retransmit=1, port=0x50 + group)
        await self.drained(300)
        await self.settle()
        for group in roots:
            self.expect_reason(group, 0, 2, regs.STALE_CHUNK)
            if len(self.seen(group, 0, "copy")) != 1:
                raise TestFailure(f"g{group}: a stale retransmission was answered")
            self.check_reduction(group, 1)


# ----------------------------------------------------------------------------
# Type change across a modify
# ----------------------------------------------------------------------------

@pyuvm.test()
class ModifyType(Fp8Test):
    """A group sums BF16, then E4M3 after a modify, then E5M2 after another."""

    async def body(self):
        rng = np.random.default_rng(113 + SEED)
        group = 1
        stages = [(BF16, 1024, 1), (E4M3, 512, 2), (E5M2, 3 * self.config.lanes + 1, 3)]
        fields = dict(children=2, window_log2=0, quota=2, mcast_group=0x4000 + group)
        await self.create(group, epoch=stages[0][2], **fields)
        seq = 0
        for index, (dtype, length, epoch) in enumerate(stages):
            # two chunks; the second proves receipt of the first and stays held
            first = seq
            for _ in range(2):
                for child in (0, 1):
                    self.send(group, seq, child, make_payload(rng, dtype, length, 0.05),
                              dtype=dtype, epoch=epoch)
                seq += 1
                await self.drained(200)
            for done in range(first, seq):
                self.check_reduction(group, done, epoch=epoch)
            if index + 1 == len(stages):
                break

            next_type, next_length, next_epoch = stages[index + 1]
            modify = await self.push(regs.CMD_MODIFY, group,
                                     **dict(ROOT, epoch=next_epoch, **fields))
            await self.cycles(100)
            # refused as DRAINING, these prove receipt of the held chunk
            for child in (0, 1):
                self.send(group, seq, child, make_payload(rng, dtype, length), dtype=dtype,
                          epoch=epoch)
            await self.drained(100)
            self.expect_reason(group, seq, 0, regs.DRAINING)
            status = await self.wait_completion(modify)
            if status != regs.ST_OK:
                raise TestFailure(f"modify to epoch {next_epoch} completed with {status}")
            await self.cycles(100)
            # the old epoch is stale whatever its type
            self.send(group, seq, 0, make_payload(rng, next_type, next_length),
                      dtype=next_type, epoch=epoch)
            await self.drained(100)
            self.expect_reason(group, seq, 0, regs.STALE_EPOCH, index=-1)
            seq += 1
        await self.settle()
        self.report("chunks", seq)


# ----------------------------------------------------------------------------
# Random framing across types
# ----------------------------------------------------------------------------

# Types of the groups, FP8 beside every other type
FRAMING_TYPES = (E4M3, E5M2, E4M3, E5M2, E4M3, E5M2, BF16, arith.DT_FP16, arith.DT_FP32,
                 INT32)


@pyuvm.test()
class RandomFraming(Fp8Test):
    """Early tlast and header-only packets of every type in random rounds of many groups."""

    timeout_cycles = 2_000_000
    rounds = 200
    early_share = 0.25
    empty_share = 0.03

    def pick_length(self, rng, dtype):
        """Random legal length, often on a row or beat edge."""
        size = arith.ELEMENT_BYTES[dtype]
        longest = max_payload(dtype)
        lanes = self.config.lanes
        beat = self.config.beat_bytes
        if rng.random() < 0.3:
            edges = [size, lanes - size, lanes, lanes + size, beat - size, beat, beat + size,
                     3 * lanes, longest - size, longest]
            length = rng.choice(edges)
        else:
            length = size * rng.randint(1, longest // size)
        return min(max(length - length % size, size), longest)

    def early_beats(self, rng, length):
        """Payload beats sent before an early tlast, none for a header-only packet."""
        declared = -(-length // self.config.beat_bytes)
        if declared == 1 or rng.random() < 0.3:
            return 0
        return rng.randrange(1, declared)

    def expected(self, op, dtype, payloads):
        """Independent result where one is at hand; the scoreboard checks the rest."""
        if dtype == INT32:
            if op == arith.OP_SUM:
                return int_sum(*payloads)
            values = [np.frombuffer(p, dtype="<i4") for p in payloads]
            pick = np.minimum if op == arith.OP_MIN else np.maximum
            return pick.reduce(values).astype("<i4").tobytes()
        if dtype in REFERENCE_TYPES:
            return reference(op, dtype, payloads)
        return None

    async def body(self):
        seed = cocotb.RANDOM_SEED + SEED
        self.report("seed", seed)
        rng = random.Random(seed)
        data = np.random.default_rng(seed)
        top = min(4, self.config.max_children)
        groups = {}
        for group, dtype in enumerate(FRAMING_TYPES):
            children = rng.randint(1, top)
            op = rng.choice(OPS)
            await self.create(group, children=children, window_log2=0, quota=4)
            groups[group] = (dtype, op, children)

        framed = set()
        complete = set()
        late = []
        empty = []
        tally = dict.fromkeys(("FP8 odd length", "FP8 odd rows", "FP8 early, odd rows",
                               "FP8 early, even rows", "FP8 header only",
                               "other early", "other header only"), 0)
        for seq in range(self.rounds):
            self.env.ingress.gaps(rng.choice([0.0, 0.05, 0.2, 0.5]), seed=rng.getrandbits(32))
            self.env.egress.backpressure(rng.choice([0.0, 0.1, 0.3, 0.7]),
                                         seed=rng.getrandbits(32))
            streams = []
            deferred = []
            for group, (dtype, op, children) in groups.items():
                length = self.pick_length(rng, dtype)
                order = list(range(children))
                rng.shuffle(order)
                cut = rng.randrange(children) if rng.random() < self.early_share else None
                stream = []
                for place, child in enumerate(order):
                    payload = make_payload(data, dtype, length, 0.03)
                    item = dict(group=group, seq=seq, child=child, payload=payload,
                                dtype=dtype, opcode=op)
                    if cut is None or place < cut:
                        stream.append(item)
                    elif place == cut:
                        item["beats"] = self.early_beats(rng, length)
                        stream.append(item)
                        self.count_early(tally, dtype, length, item["beats"])
                    else:
                        # after the framing abort, so sent once the release has settled
                        deferred.append(item)
                if rng.random() < self.empty_share:
                    stream.insert(rng.randrange(len(stream) + 1),
                                  dict(group=group, seq=seq, child=order[0], payload=b"",
                                       dtype=dtype, opcode=op, length=0))
                    empty.append((group, seq, order[0]))
                (framed if cut is not None else complete).add((group, seq))
                if arith.is_fp8(dtype):
                    tally["FP8 odd length"] += length % 2
                    tally["FP8 odd rows"] += -(-length // self.config.lanes) % 2
                streams.append(stream)

            # interleave the groups, each in its own order
            while streams:
                stream = rng.choice(streams)
                self.send(**stream.pop(0))
                if not stream:
                    streams.remove(stream)
            await self.settle()
            for item in deferred:
                self.send(**item)
                late.append((item["group"], seq, item["child"]))
            if deferred:
                await self.settle()

        # leave every slot free
        self.env.egress.backpressure(0, seed=0)
        for group in groups:
            await self.command(regs.CMD_ABORT, group)
        await self.settle()
        await self.expect_free(self.config.slots, "after the aborts")
        self.check_framing(groups, framed, complete, late, empty)

        count = await self.csr.read32(regs.FRAMING_ERRORS)
        if count != len(framed):
            raise TestFailure(f"FRAMING_ERRORS {count}, expected {len(framed)}")
        notices = {(p.header.group, p.header.seq) for p in self.seen(kind="notify")
                   if p.header.status == regs.NT_FRAMING}
        drops = await self.csr.read32(regs.NOTIFY_DROPS)
        if not notices <= framed or (drops == 0 and notices != framed):
            raise TestFailure(f"FRAMING notifications for {len(notices)} chunks, "
                              f"{len(framed)} chunks framed, NOTIFY_DROPS {drops}")
        await self.expect_drops(regs.BAD_LENGTH, len(empty))
        self.report("chunks complete, framed", f"{len(complete)}, {len(framed)}")
        self.report("late contributions, header-only length 0", f"{len(late)}, {len(empty)}")
        self.report("stimulus", tally)
        missed = [name for name, count in tally.items() if not count]
        if missed or not late or not empty:
            raise TestFailure(f"stimulus never had {missed or 'late or length 0 packets'}")

    def count_early(self, tally, dtype, length, beats):
        if not arith.is_fp8(dtype):
            tally["other header only" if beats == 0 else "other early"] += 1
        elif beats == 0:
            tally["FP8 header only"] += 1
        elif -(-length // self.config.lanes) % 2:
            tally["FP8 early, odd rows"] += 1
        else:
            tally["FP8 early, even rows"] += 1

    def check_framing(self, groups, framed, complete, late, empty):
        for group, seq in sorted(framed):
            if self.seen(group, seq, "down"):
                raise TestFailure(f"g{group} s{seq}: a framed chunk sent a result")
        checked = 0
        for group, seq in sorted(complete):
            dtype, op, children = groups[group]
            packet = self.one(group, seq, "down")
            payloads = self.accepted(group, seq)
            if len(payloads) != children:
                raise TestFailure(f"g{group} s{seq}: {len(payloads)} contributions accepted, "
                                  f"{children} children")
            expect = self.expected(op, dtype, payloads)
            if expect is not None:
                self.expect_payload(packet, expect, f"{NAMES.get(dtype, dtype)} reduction")
                checked += 1
        for group, seq, child in late:
            self.expect_reason(group, seq, child, regs.STALE_CHUNK)
        for group, seq, child in empty:
            reasons = [o.reason for _w, p, o in self.env.scoreboard.outcomes
                       if (p.header.group, p.header.seq, p.header.child, p.length)
                       == (group, seq, child, 0)]
            if reasons != [regs.BAD_LENGTH]:
                raise TestFailure(f"g{group} s{seq} c{child}: header-only packet of length 0 "
                                  f"decided {reasons}")
        self.report("results checked against NumPy and ml-dtypes", checked)
