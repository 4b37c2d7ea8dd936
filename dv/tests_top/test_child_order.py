# ============================================================================
# test_child_order.py : child-order groups at the top level
# ============================================================================

import random

import cocotb
import ml_dtypes
import numpy as np
import pyuvm

from sbr_model import arith, regs
from tb.base import ROOT, SEED, SbrTest
from tb.bench import RawEgressCapture, TestFailure, cycle_now, inject_word
from tb.traffic import FP8_NUMPY, Crowd, Job, Parent, int_sum, make_payload

FP32 = arith.DT_FP32
BF16 = arith.DT_BF16
FP16 = arith.DT_FP16
INT32 = arith.DT_INT32
E4M3 = arith.DT_FP8_E4M3
E5M2 = arith.DT_FP8_E5M2
SUM, MIN, MAX = arith.OP_SUM, arith.OP_MIN, arith.OP_MAX
FP_TYPES = (FP32, BF16, FP16, E4M3, E5M2)
NAMES = {FP32: "FP32", BF16: "BF16", FP16: "FP16", INT32: "INT32", E4M3: "E4M3",
         E5M2: "E5M2"}
PARENT_PORT = 0x72
TICK = 256
DEC_QUEUE_DEPTH = 36
REPLAY_ISSUE = 11
# cycles of the abort bound for each chunk with parked entries (its gap and row read)
# and for each parked entry released
DRAIN_CHUNK = 12
DRAIN_ENTRY = 2

# element type, code type and canonical NaN code of each floating-point format
NUMPY_TYPES = {
    FP32: (np.float32, np.uint32, arith.NAN32),
    BF16: (ml_dtypes.bfloat16, np.uint16, arith.NAN_BF16),
    FP16: (np.float16, np.uint16, arith.NAN_FP16),
    E4M3: (FP8_NUMPY[E4M3], np.uint8, arith.NAN_E4M3),
    E5M2: (FP8_NUMPY[E5M2], np.uint8, arith.NAN_E5M2),
}

# payload lengths of the order tests: full, odd row counts and short last beats
LENGTHS = {FP32: 1024, BF16: 1024, FP16: 1000, E4M3: 512, E5M2: 200}


# ----------------------------------------------------------------------------
# Independent expected results
# ----------------------------------------------------------------------------

def ordered_pick(op, stored, incoming):
    """Min or max of two FP32 values with -0 below +0 and NaN from either input."""
    if np.isnan(stored) or np.isnan(incoming):
        return np.float32(np.nan)
    key_stored = (stored, not np.signbit(stored))
    key_incoming = (incoming, not np.signbit(incoming))
    if op == MIN:
        return stored if key_stored <= key_incoming else incoming
    return stored if key_stored >= key_incoming else incoming


def reference(op, dtype, payloads):
    """Result bytes of the payloads reduced in list order, from NumPy and ml-dtypes.

    Inputs widen to FP32 exactly, each sum rounds in FP32, the result narrows with round
    to nearest even, and every NaN leaves as the format's canonical code.
    """
    if dtype == INT32:
        if op == SUM:
            return int_sum(*payloads)
        values = np.stack([np.frombuffer(p, dtype="<i4") for p in payloads])
        picked = values.min(axis=0) if op == MIN else values.max(axis=0)
        return picked.astype("<i4").tobytes()
    element, code, nan = NUMPY_TYPES[dtype]
    values = [np.frombuffer(p, dtype=code).view(element).astype(np.float32) for p in payloads]
    total = values[0].copy()
    with np.errstate(all="ignore"):
        for incoming in values[1:]:
            if op == SUM:
                total = (total + incoming).astype(np.float32)
            else:
                total = np.array([ordered_pick(op, a, b) for a, b in zip(total, incoming)],
                                 dtype=np.float32)
        codes = total.astype(element).view(code).copy()
    codes[np.isnan(total)] = nan
    return codes.tobytes()


def spread_payload(rng, dtype, length):
    """Finite values over a range of exponents, so that the order of the adds shows."""
    count = length // arith.ELEMENT_BYTES[dtype]
    low, high = {FP32: (-20, 20), BF16: (-20, 20), FP16: (-8, 6), E4M3: (-4, 3),
                 E5M2: (-6, 6)}[dtype]
    values = rng.standard_normal(count) * np.exp2(rng.integers(low, high, count))
    element, _code, _nan = NUMPY_TYPES[dtype]
    return values.astype(np.float32).astype(element).tobytes()


def parks_low(order):
    """Parks of an arrival order when every replay runs before the next arrival."""
    arrived, cursor, parks = set(), 0, 0
    for child in order:
        if child != cursor:
            parks += 1
        arrived.add(child)
        while cursor in arrived:
            cursor += 1
    return parks


def parks_high(order):
    """Parks when no replay has moved the cursor yet: only direct folds escape parking."""
    cursor, parks = 0, 0
    for child in order:
        if child == cursor:
            cursor += 1
        else:
            parks += 1
    return parks


def show(payload):
    return " ".join(f"{b:02x}" for b in payload[:32])


# ----------------------------------------------------------------------------
# Base test
# ----------------------------------------------------------------------------

class OrderTest(SbrTest):

    async def create_ordered(self, group, **fields):
        return await self.create(group, child_order=1, **fields)

    def send_order(self, group, seq, order, payloads, dtype, **fields):
        for child in order:
            self.send(group, seq, child, payloads[child], dtype=dtype, **fields)

    def one(self, group, seq, kind):
        found = self.seen(group, seq, kind)
        if len(found) != 1:
            raise TestFailure(f"g{group} s{seq}: {len(found)} {kind} packets, expected one")
        return found[0]

    def expect_payload(self, packet, expect, what):
        if packet.payload != expect:
            got = packet.payload
            at = next((i for i, (a, b) in enumerate(zip(got, expect)) if a != b),
                      min(len(got), len(expect)))
            raise TestFailure(f"{what} {packet.describe()}: from byte {at} {show(got[at:])}, "
                              f"expected {show(expect[at:])}")

    async def expect_register(self, name, address, want):
        got = await self.csr.read32(address)
        if got != want:
            raise TestFailure(f"{name} {got}, expected {want}")

    async def expect_between(self, name, address, low, high):
        got = await self.csr.read32(address)
        if not low <= got <= high:
            raise TestFailure(f"{name} {got}, expected {low} to {high}")

    async def expect_drops(self, reason, want):
        await self.expect_register(f"DROP_COUNT[{regs.DROP_NAMES[reason]}]",
                                   regs.drop_count(reason), want)

    async def status(self, group):
        await self.csr.write32(regs.COUNTER_GROUP, group)
        return await self.csr.read32(regs.GRP_STATUS)

    async def expect_order_bit(self, group, want, when):
        value = await self.status(group)
        if bool(value & regs.GRP_STATUS_CHILD_ORDER) != bool(want):
            raise TestFailure(f"g{group} GRP_STATUS 0x{value:08x} {when}: child-order bit "
                              f"should be {int(want)}")

    async def timed_abort(self, group, wait=100):
        """Cycles from the CMD_PUSH write response to the completion in COMPL_COUNT."""
        self.csr.polling = False
        await self.cycles(wait)
        while await self.csr.pop_completion():
            pass
        command = regs.Command(regs.CMD_ABORT, group, self.next_tag())
        async with self.csr.lock:
            for index, word in enumerate(command.words()):
                await self.csr.write32(regs.CMD0 + 4 * index, word)
            if await self.csr.write(regs.CMD_PUSH, 1):
                raise TestFailure(f"abort of g{group} refused")
            start = cycle_now()
            self.csr.ap.write(("command", start, command))
            while not await self.csr.read32(regs.COMPL_COUNT):
                if cycle_now() - start > 20000:
                    raise TestFailure(f"abort of g{group} did not complete")
            took = cycle_now() - start
        self.poller = cocotb.start_soon(self.csr.poll_completions())
        if await self.wait_completion(command) != regs.ST_OK:
            raise TestFailure(f"abort of g{group} failed")
        return took

    async def free_all(self, groups):
        """Abort every group still live, then every slot must be back in the pool."""
        for group in groups:
            if (await self.status(group) >> 12) & 3:
                await self.command(regs.CMD_ABORT, group, limit=40000)
        await self.cycles(200)
        await self.expect_free(self.config.slots, "once every group is freed")


# ----------------------------------------------------------------------------
# Floating-point sums in many arrival orders
# ----------------------------------------------------------------------------

class FpOrders(OrderTest):
    """Each FP type summed in child order, reverse order and random orders, same bits."""

    is_root = 1
    timeout_cycles = 600_000

    async def body(self):
        children = min(8, self.config.max_children)
        shuffle = random.Random(71 + SEED)
        rng = np.random.default_rng(72 + SEED)
        if not self.is_root:
            self.traffic.parents[PARENT_PORT] = Parent(self.traffic, PARENT_PORT, delay=80,
                                                       seed=73 + SEED)
        orders = [list(range(children)), list(reversed(range(children)))]
        while len(orders) < 6:
            order = list(range(children))
            shuffle.shuffle(order)
            orders.append(order)
        # A child that arrives while the replay ahead of it is still on its way finds
        # the cursor behind it and is parked too.
        low = sum(parks_low(order) for order in orders) * len(FP_TYPES)
        high = sum(parks_high(order) for order in orders) * len(FP_TYPES)

        kind = "down" if self.is_root else "up"
        sums = {}
        for index, dtype in enumerate(FP_TYPES):
            group = 1 + index
            await self.create_ordered(group, children=children, window_log2=3,
                                      quota=len(orders) * children, is_root=self.is_root,
                                      parent_port=PARENT_PORT, up_child=3 + index)
            await self.expect_order_bit(group, 1, "after CREATE")
            payloads = [spread_payload(rng, dtype, LENGTHS[dtype]) for _ in range(children)]
            sums[group] = reference(SUM, dtype, payloads)
            for seq, order in enumerate(orders):
                self.send_order(group, seq, order, payloads, dtype)
            # parking slots of the replays leave the model's windows before the next type
            await self.drained(300 + 128 * children)
        await self.settle(limit=60000)

        for index, dtype in enumerate(FP_TYPES):
            group = 1 + index
            for seq, order in enumerate(orders):
                packet = self.one(group, seq, kind)
                self.expect_payload(packet, sums[group],
                                    f"{NAMES[dtype]} in order {order[:8]}")
        parks = await self.csr.read32(regs.PARKS)
        await self.expect_between("PARKS", regs.PARKS, low, high)
        await self.expect_register("REPLAYS", regs.REPLAYS, parks)
        self.report("parks", parks)


@pyuvm.test()
class FpOrdersRoot(FpOrders):
    is_root = 1


@pyuvm.test()
class FpOrdersInner(FpOrders):
    is_root = 0


# ----------------------------------------------------------------------------
# INT32, min and max accumulate on arrival
# ----------------------------------------------------------------------------

@pyuvm.test()
class IntMinMax(OrderTest):
    """INT32 sums and every min and max of a child-order group, as in a normal group."""

    CASES = [(SUM, INT32), (MIN, INT32), (MAX, INT32), (MIN, BF16), (MAX, FP32),
             (MIN, FP16), (MAX, E4M3), (MIN, E5M2)]

    async def body(self):
        children = min(4, self.config.max_children)
        rng = np.random.default_rng(81 + SEED)
        await self.create_ordered(1, children=children, window_log2=3, quota=8)
        await self.create(2, children=children, window_log2=3, quota=8)
        order = list(reversed(range(children)))
        expected = {}
        for seq, (op, dtype) in enumerate(self.CASES):
            length = 256 if dtype in (E4M3, E5M2) else 512
            payloads = [make_payload(rng, dtype, length, special=0.1) for _ in range(children)]
            expected[seq] = reference(op, dtype, payloads)
            for group in (1, 2):
                self.send_order(group, seq, order, payloads, dtype, opcode=op)
        await self.drained(300)
        await self.settle()
        for seq, (op, dtype) in enumerate(self.CASES):
            ordered = self.one(1, seq, "down")
            normal = self.one(2, seq, "down")
            self.expect_payload(ordered, expected[seq], f"{NAMES[dtype]} op {op}")
            self.expect_payload(normal, ordered.payload, "normal group against child order")
        await self.expect_register("PARKS", regs.PARKS, 0)
        await self.expect_register("REPLAYS", regs.REPLAYS, 0)


# ----------------------------------------------------------------------------
# Duplicates, mismatches and a late retransmission
# ----------------------------------------------------------------------------

@pyuvm.test()
class Duplicates(OrderTest):
    """Duplicates of folded and parked children, a mismatch, and a copy after completion."""

    async def body(self):
        rng = np.random.default_rng(91 + SEED)
        await self.create_ordered(1, children=4, window_log2=1, quota=8)
        payloads = [spread_payload(rng, BF16, 512) for _ in range(4)]

        def send(child, **fields):
            self.send(1, 0, child, payloads[child], **fields)

        send(2)
        send(0)
        await self.drained(100)
        send(2, retransmit=1)
        send(0, retransmit=1)
        self.send(1, 0, 3, payloads[3][:256])
        self.send(1, 0, 3, payloads[3], dtype=FP16)
        await self.drained(100)
        send(3)
        send(1)
        await self.drained(300)
        await self.settle()
        result = self.one(1, 0, "down")
        self.expect_payload(result, reference(SUM, BF16, payloads), "after duplicates")

        # the chunk is held: a retransmission gets a copy of the same bits
        send(1, retransmit=1, port=0x61)
        send(2, retransmit=1, port=0x62)
        await self.drained(300)
        await self.settle()
        for port in (0x61, 0x62):
            copies = [p for p in self.seen(1, 0, "copy") if p.dest == port]
            if len(copies) != 1:
                raise TestFailure(f"{len(copies)} copies to port 0x{port:x}")
            self.expect_payload(copies[0], result.payload, "copy")
        self.expect_reason(1, 0, 2, regs.DUPLICATE, index=1)
        self.expect_reason(1, 0, 0, regs.DUPLICATE, index=1)
        self.expect_reason(1, 0, 3, regs.MISMATCH, index=0)
        self.expect_reason(1, 0, 3, regs.MISMATCH, index=1)
        await self.expect_drops(regs.DUPLICATE, 2)
        await self.expect_drops(regs.MISMATCH, 2)
        await self.expect_drops(regs.RETRANSMIT_ANSWERED, 2)
        await self.expect_register("PARKS", regs.PARKS, 2)
        await self.expect_register("REPLAYS", regs.REPLAYS, 2)


# ----------------------------------------------------------------------------
# No slot for a park
# ----------------------------------------------------------------------------

@pyuvm.test()
class NoSlot(OrderTest):
    """Parks refused by the quota and by an empty pool, and an opening park with one slot left."""

    timeout_cycles = 600_000

    async def body(self):
        slots = self.config.slots
        one = b"\x00\x00\x80\x3f"
        payloads = [np.float32(c + 1).tobytes() * 16 for c in range(4)]

        # fill all but one slot with parked contributions of chunks that lack child 0
        width = self.config.max_children
        await self.create_ordered(2, children=width, window_log2=3, quota=slots)
        full, rest = divmod(slots - 1, width)
        for seq in range(full):
            for child in reversed(range(1, width)):
                self.send(2, seq, child, one, dtype=FP32)
        if rest == 1:
            self.send(2, full, 0, one, dtype=FP32)
        elif rest:
            for child in reversed(range(width - rest + 1, width)):
                self.send(2, full, child, one, dtype=FP32)
        await self.drained(300)
        await self.expect_free(1, "with the pool filled")

        await self.create_ordered(3, children=4, window_log2=1, quota=8)
        self.send(3, 0, 3, payloads[3], dtype=FP32)
        await self.drained(100)
        self.send(3, 0, 0, payloads[0], dtype=FP32)
        await self.drained(100)
        await self.expect_free(0, "after child 0 took the last slot")
        self.send(3, 0, 2, payloads[2], dtype=FP32)
        await self.drained(100)
        self.expect_reason(3, 0, 3, regs.NO_SLOT)
        self.expect_reason(3, 0, 0, 0)
        self.expect_reason(3, 0, 2, regs.NO_SLOT)
        await self.expect_drops(regs.NO_SLOT, 2)

        await self.command(regs.CMD_ABORT, 2, limit=40000)
        await self.cycles(self.config.slots + 300)
        for child in (3, 2, 1):
            self.send(3, 0, child, payloads[child], dtype=FP32, retransmit=1)
        await self.drained(300)
        await self.settle()
        self.expect_payload(self.one(3, 0, "down"), reference(SUM, FP32, payloads),
                            "after the pool emptied and refilled")

        # quota: the opening park takes two slots, the next one the third, then none
        await self.create_ordered(4, children=4, window_log2=1, quota=3)
        for child in (3, 2, 1):
            self.send(4, 0, child, payloads[child], dtype=FP32)
        await self.drained(100)
        self.expect_reason(4, 0, 1, regs.NO_SLOT)
        used = await self.status(4) & 0x7FF
        if used != 3:
            raise TestFailure(f"g4 used {used} with the quota full, expected 3")
        self.send(4, 0, 0, payloads[0], dtype=FP32)
        await self.drained(300)
        self.send(4, 0, 1, payloads[1], dtype=FP32, retransmit=1)
        await self.drained(300)
        await self.settle()
        self.expect_payload(self.one(4, 0, "down"), reference(SUM, FP32, payloads),
                            "after a park refused by the quota")
        await self.expect_drops(regs.NO_SLOT, 3)
        await self.free_all([2, 3, 4])


# ----------------------------------------------------------------------------
# Releases of chunks with parked slots and queued replays
# ----------------------------------------------------------------------------

@pyuvm.test()
class AbortWithParks(OrderTest):
    """Aborts of chunks holding parked slots and of chunks whose replays are still queued."""

    timeout_cycles = 600_000

    async def body(self):
        children = min(16, self.config.max_children)
        rng = np.random.default_rng(101 + SEED)
        payloads = [spread_payload(rng, BF16, 1024) for _ in range(children)]
        chunks = {1: 4, 2: 8}
        for group, count in chunks.items():
            await self.create_ordered(group, children=children,
                                      window_log2=count.bit_length() - 2,
                                      quota=count * children)
        for seq in range(8):
            for group, count in chunks.items():
                if seq < count:
                    self.send_order(group, seq, reversed(range(1, children)), payloads, BF16)
        await self.drained(300)
        used = await self.status(1) & 0x7FF
        if used != 4 * children:
            raise TestFailure(f"g1 used {used} with four chunks parked, expected "
                              f"{4 * children}")
        walk = 14 * self.config.max_window + 44
        bound = walk + DRAIN_ENTRY * 4 * (children - 1) + DRAIN_CHUNK * 4
        took = await self.timed_abort(1)
        self.report("abort with parks, cycles", took)
        self.report("abort with parks, bound", bound)
        if took > bound:
            raise TestFailure(f"abort with parked slots took {took} cycles, bound {bound}")

        # child 0 of every chunk starts a run of replays, and the abort meets them
        for seq in range(8):
            self.send(2, seq, 0, payloads[0])
        await self.drained(70)
        bound = (walk + DRAIN_ENTRY * 8 * (children - 1) + DRAIN_CHUNK * 8
                 + DEC_QUEUE_DEPTH * (self.config.rows + 1) + REPLAY_ISSUE)
        took = await self.timed_abort(2, wait=0)
        self.report("replays run of 8 x (n - 1)", await self.csr.read32(regs.REPLAYS))
        self.report("abort with replays, cycles", took)
        self.report("abort with replays, bound", bound)
        if took > bound:
            raise TestFailure(f"abort with replays in flight took {took} cycles, bound {bound}")
        await self.settle()
        await self.free_all([1, 2])


@pyuvm.test()
class ExpiryWithParks(OrderTest):
    """Chunks with parked slots expire while another group's replays run."""

    timeout_cycles = 600_000

    async def body(self):
        children = min(16, self.config.max_children)
        rng = np.random.default_rng(111 + SEED)
        payloads = [spread_payload(rng, BF16, 512) for _ in range(children)]
        timeout = 3
        await self.create_ordered(1, children=children, window_log2=1, quota=2 * children,
                                  acc_timeout=timeout)
        await self.create_ordered(2, children=children, window_log2=3, quota=8 * children)
        for seq in range(2):
            self.send_order(1, seq, reversed(range(1, children)), payloads, BF16)
        for seq in range(8):
            self.send_order(2, seq, reversed(range(1, children)), payloads, BF16)
        await self.drained(0)
        allocated = cycle_now()

        # replays of group 2 run across the window in which group 1 expires
        await self.cycles(max(0, (timeout - 1) * TICK - 200))
        for seq in range(8):
            self.send(2, seq, 0, payloads[0])
        wait = timeout * TICK + self.config.slots + 400
        await self.cycles(max(0, allocated + wait - cycle_now()))
        await self.settle()
        notices = [p for p in self.seen(1, kind="notify") if p.header.status == regs.NT_TIMEOUT]
        if sorted(p.header.seq for p in notices) != [0, 1]:
            raise TestFailure(f"g1 TIMEOUT notifications for chunks "
                              f"{[p.header.seq for p in notices]}")
        used = await self.status(1) & 0x7FF
        if used:
            raise TestFailure(f"g1 used {used} after its chunks expired")
        for seq in range(8):
            self.expect_payload(self.one(2, seq, "down"), reference(SUM, BF16, payloads),
                                "replays beside an expiry")
        await self.free_all([1, 2])


@pyuvm.test()
class RetireWithParks(OrderTest):
    """Retires with parked slots and with replays queued finish once the chunks are done."""

    timeout_cycles = 600_000

    async def body(self):
        children = min(16, self.config.max_children)
        rng = np.random.default_rng(121 + SEED)
        payloads = [spread_payload(rng, FP16, 1024) for _ in range(children)]
        for group in (1, 2):
            await self.create_ordered(group, children=children, window_log2=1,
                                      quota=2 * children)
        # group 1: retire with parks, a park while draining, then the fold
        self.send_order(1, 0, reversed(range(2, children)), payloads, FP16)
        # group 2: both chunks parked, then child 0 of each and the retire behind them
        for seq in range(2):
            self.send_order(2, seq, reversed(range(1, children)), payloads, FP16)
        await self.drained(100)
        retire_parked = await self.push(regs.CMD_RETIRE, 1)
        await self.cycles(200)
        self.send(1, 0, 1, payloads[1], dtype=FP16)
        self.send(1, 1, 0, payloads[0], dtype=FP16)
        await self.drained(100)
        self.send(1, 0, 0, payloads[0], dtype=FP16)
        for seq in range(2):
            self.send(2, seq, 0, payloads[0], dtype=FP16)
        await self.drained(70)
        retire_replaying = await self.push(regs.CMD_RETIRE, 2)
        await self.settle()
        self.expect_reason(1, 0, 1, 0)
        self.expect_reason(1, 1, 0, regs.DRAINING)
        expect = reference(SUM, FP16, payloads)
        self.expect_payload(self.one(1, 0, "down"), expect, "result during the drain")
        for seq in range(2):
            self.expect_payload(self.one(2, seq, "down"), expect, "replays behind a retire")

        # receipts through the next lap end the held chunks, refused as DRAINING
        await self.cycles(200)
        for group, chunks in ((1, 1), (2, 2)):
            for seq in range(chunks):
                for child in range(children):
                    self.send(group, seq + 2, child, payloads[child], dtype=FP16)
        for retire in (retire_parked, retire_replaying):
            status = await self.wait_completion(retire, limit=40000)
            if status != regs.ST_OK:
                raise TestFailure(f"retire g{retire.group} completed with {status}")
        await self.settle()
        await self.free_all([1, 2])


# ----------------------------------------------------------------------------
# Errors in parked rows
# ----------------------------------------------------------------------------

@pyuvm.test()
class ParkedRowErrors(OrderTest):
    """A corrected and an uncorrectable word in parked rows, the second with replays queued."""

    async def body(self):
        children = min(8, self.config.max_children)
        rng = np.random.default_rng(131 + SEED)
        payloads = [spread_payload(rng, BF16, 1024) for _ in range(children)]
        await self.create_ordered(1, children=children, window_log2=2, quota=4 * children)
        lanes = self.config.lanes

        # corrected: one data bit of a parked row, counted when its replay reads it
        await self.csr.inject(inject_word(5 % lanes, 9))
        self.send(1, 0, 1, payloads[1])
        await self.drained(100)
        self.send_order(1, 0, reversed(range(2, children)), payloads, BF16)
        await self.drained(100)
        await self.expect_register("ECC_CORRECTED", regs.ECC_CORRECTED, 0)
        self.send(1, 0, 0, payloads[0])
        await self.drained(300)
        await self.settle()
        self.expect_payload(self.one(1, 0, "down"), reference(SUM, BF16, payloads),
                            "after a corrected parked word")
        await self.expect_register("ECC_CORRECTED", regs.ECC_CORRECTED, 1)

        # uncorrectable: the replay of the middle child poisons the chunk, and the parked
        # children above it are drained
        middle = children // 2
        parked = [c for c in reversed(range(1, children)) if c != middle]
        self.send_order(1, 1, parked, payloads, BF16)
        await self.drained(100)
        await self.csr.inject(inject_word(7 % lanes, 3, 30))
        self.send(1, 1, middle, payloads[middle])
        await self.drained(100)
        self.send(1, 1, 0, payloads[0])
        await self.drained(300)
        await self.settle()
        notices = [p for p in self.seen(1, 1, "notify") if p.header.status == regs.NT_POISON]
        if len(notices) != 1 or self.seen(1, 1, "down"):
            raise TestFailure("an uncorrectable parked word did not abort its chunk with one "
                              "POISON notification")
        if not await self.csr.read32(regs.ECC_UNCORRECTABLE):
            raise TestFailure("ECC_UNCORRECTABLE not counted for a parked word")

        # a later chunk in the same group is sound
        self.send_order(1, 2, reversed(range(children)), payloads, BF16)
        await self.drained(300)
        await self.settle()
        self.expect_payload(self.one(1, 2, "down"), reference(SUM, BF16, payloads),
                            "after a poisoned chunk")
        await self.free_all([1])


# ----------------------------------------------------------------------------
# A park cut short
# ----------------------------------------------------------------------------

@pyuvm.test()
class ParkCutShort(RawEgressCapture, OrderTest):
    """A parked opening contribution with tlast early or late aborts its chunk for FRAMING."""

    def notices(self, group, mcast):
        """Status, destination and child of every notification of the group on m_axis."""
        return [(p.header.status, p.dest, p.header.child) for p in self.raw.packets
                if p.header.group == group and p.header.notify and p.mcast == mcast]

    async def expect_model(self, name, address, key):
        value = await self.csr.read32(address)
        low, high = self.model.counters.bounds(key)
        if (low, high) != (value, value):
            self.defer(f"{name} {value}, model {low}..{high}")

    async def body(self):
        rng = np.random.default_rng(171 + SEED)
        declared = -(-1024 // self.config.beat_bytes)
        await self.csr.write32(regs.INT_ENABLE, regs.INT_ECC_UNCORRECTABLE)
        # tlast on the third beat, and three beats after beat P
        for group, beats in ((1, 2), (2, declared + 3)):
            cfg = await self.create_ordered(group, children=2, window_log2=0, quota=8)
            payloads = [spread_payload(rng, BF16, 1024) for _ in range(2)]
            port = 0x50 + group
            where = f"g{group}, tlast after {beats} payload beats"

            # child 1 parks and is cut short
            self.send(group, 0, 1, payloads[1], beats=beats)
            await self.drained(2000)
            if self.notices(group, 1) != [(regs.NT_FRAMING, cfg.mcast_group, 0)]:
                self.defer(f"{where}: notifications {self.notices(group, 1)} 2,000 cycles "
                           "after the cut park, expected one FRAMING to mcast_group")
            used = await self.status(group) & 0x7FF
            if used != self.model.group_status(group) & 0x7FF:
                self.defer(f"{where}: GRP_STATUS used {used} after the cut park, model "
                           f"{self.model.group_status(group) & 0x7FF}")
            await self.expect_model(f"{where}: FRAMING_ERRORS", regs.FRAMING_ERRORS, "framing")

            # child 0 finds the chunk aborted
            self.send(group, 0, 0, payloads[0], port=port)
            await self.drained(300)
            self.expect_reason(group, 0, 0, regs.STALE_CHUNK)
            await self.expect_model(f"{where}: DROP_COUNT[STALE_CHUNK]",
                                    regs.drop_count(regs.STALE_CHUNK), ("drop", regs.STALE_CHUNK))
            if self.notices(group, 0) != [(regs.NT_FRAMING, port, 0)]:
                self.defer(f"{where}: late notifications {self.notices(group, 0)}, expected "
                           "one FRAMING to child 0")
            if self.notices(group, 1) != [(regs.NT_FRAMING, cfg.mcast_group, 0)]:
                self.defer(f"{where}: notifications {self.notices(group, 1)} after child 0, "
                           "expected only the FRAMING one")
            await self.expect_model(f"{where}: ECC_UNCORRECTABLE", regs.ECC_UNCORRECTABLE,
                                    "ecc_uncorrectable")

        await self.expect_model("PARKS", regs.PARKS, "parks")
        await self.expect_model("REPLAYS", regs.REPLAYS, "replays")
        for group in (1, 2):
            errors = (await self.csr.group_counters(group))["errors"]
            low, high = self.model.counters.bounds(("group", group, "errors"))
            if (low, high) != (errors, errors):
                self.defer(f"g{group} GRP_ERRORS {errors}, model {low}..{high}")
        status = await self.csr.read32(regs.INT_STATUS)
        if status & regs.INT_ECC_UNCORRECTABLE or int(self.dut.irq.value):
            self.defer(f"INT_STATUS 0x{status:x} irq {self.dut.irq.value} with no "
                       "uncorrectable word read")


# ----------------------------------------------------------------------------
# One-row packets: a replay right behind its park
# ----------------------------------------------------------------------------

@pyuvm.test()
class ParkThenReplay(OrderTest):
    """One-row packets where the fold that starts a replay follows its park at once."""

    async def body(self):
        children = min(4, self.config.max_children)
        rng = np.random.default_rng(141 + SEED)
        row_bytes = {FP32: self.config.beat_bytes, BF16: self.config.beat_bytes,
                     E4M3: self.config.lanes}
        await self.create_ordered(1, children=2, window_log2=2, quota=16)
        await self.create_ordered(2, children=children, window_log2=2, quota=8 * children)
        expected = {}
        # Waves of one window each keep the replays that may still hold parking slots
        # few enough for the small pool.
        for seq in range(16):
            dtype = (FP32, BF16, E4M3)[seq % 3]
            length = row_bytes[dtype] if seq % 2 else row_bytes[dtype] // 2
            pair = [spread_payload(rng, dtype, length) for _ in range(2)]
            wide = [spread_payload(rng, dtype, length) for _ in range(children)]
            self.send_order(1, seq, [1, 0], pair, dtype)
            self.send_order(2, seq, reversed(range(children)), wide, dtype)
            expected[1, seq] = reference(SUM, dtype, pair)
            expected[2, seq] = reference(SUM, dtype, wide)
            if seq % 4 == 3:
                await self.drained(600)
        await self.settle()
        for (group, seq), expect in expected.items():
            self.expect_payload(self.one(group, seq, "down"), expect, "one-row replay")
        await self.free_all([1, 2])


# ----------------------------------------------------------------------------
# Mode changes under traffic
# ----------------------------------------------------------------------------

@pyuvm.test()
class ModifyMode(OrderTest):
    """Modifies between normal and child-order mode while other groups run."""

    timeout_cycles = 800_000

    @staticmethod
    def quota(children, child_order):
        """Room for a window in any order, and for the parking slots that the model
        counts as possibly held until their replays' windows have passed."""
        return 16 * children if child_order else 4 * children

    async def change(self, job, group, epoch, child_order, children):
        job.pause()
        await self.quiet(group)
        fields = dict(ROOT, epoch=epoch, children=children, window_log2=1,
                      quota=self.quota(children, child_order),
                      mcast_group=0x4000 + group, child_order=child_order)
        modify = await self.push(regs.CMD_MODIFY, group, **fields)
        await self.cycles(100)
        await self.expect_order_bit(group, not child_order, "before the flip")
        job.resume()
        status = await self.wait_completion(modify, limit=40000)
        if status != regs.ST_OK:
            raise TestFailure(f"modify completed with {status}")
        job.stopped = True
        await self.cycles(100)
        await self.expect_order_bit(group, child_order, "after the flip")
        return regs.GroupConfig(**fields)

    async def body(self):
        children = min(4, self.config.max_children)
        quota = 4 * children
        target = await self.create(1, children=children, epoch=1, window_log2=1, quota=quota)
        ordered = await self.create_ordered(2, children=children, window_log2=1,
                                            quota=self.quota(children, 1))
        normal = await self.create(3, children=children, window_log2=1, quota=quota)
        await self.expect_order_bit(1, 0, "after a normal CREATE")
        jobs = [self.traffic.add(Job(self.traffic, 1, target, chunks=1 << 30, seed=151 + SEED,
                                     length=512, respond=(0, 30))),
                self.traffic.add(Job(self.traffic, 2, ordered, chunks=60, seed=152 + SEED,
                                     length=1024, respond=(0, 30))),
                self.traffic.add(Job(self.traffic, 3, normal, chunks=60, seed=153 + SEED,
                                     dtype=FP16, length=1024, respond=(0, 30)))]
        for job in jobs:
            job.start()
        await self.cycles(2000)

        # normal to child order
        cfg = await self.change(jobs[0], 1, 2, 1, children)
        self.traffic.jobs.pop(1)
        second = self.traffic.add(Job(self.traffic, 1, cfg, chunks=1 << 30, seed=154 + SEED,
                                      length=1024, first_seq=1000, respond=(0, 30)))
        second.start()
        await self.cycles(3000)

        # and back
        cfg = await self.change(second, 1, 3, 0, children)
        self.traffic.jobs.pop(1)
        third = self.traffic.add(Job(self.traffic, 1, cfg, chunks=12, seed=155 + SEED,
                                     length=256, first_seq=2000, respond=(0, 30)))
        third.start()
        start = cycle_now()
        while not all(job.done.is_set() for job in (third, jobs[1], jobs[2])):
            if cycle_now() - start > 100000:
                raise TestFailure("results missing after the mode changes")
            await self.cycles(64)
        await self.settle()
        if not self.seen(1, kind="down"):
            raise TestFailure("g1 sent no result")


# ----------------------------------------------------------------------------
# Widest group in reverse order
# ----------------------------------------------------------------------------

@pyuvm.test()
class ReverseWidest(OrderTest):
    """The widest group in reverse child order, BF16 and FP8, with the park counts."""

    timeout_cycles = 800_000

    async def body(self):
        children = self.config.max_children
        rng = np.random.default_rng(161 + SEED)
        await self.create_ordered(1, children=children, window_log2=1,
                                  quota=2 * children + 2)
        order = list(reversed(range(children)))
        expected = {}
        for seq, dtype in enumerate((BF16, BF16, E4M3, E5M2)):
            payloads = [spread_payload(rng, dtype, 512 if dtype in (E4M3, E5M2) else 1024)
                        for _ in range(children)]
            self.send_order(1, seq, order, payloads, dtype)
            expected[seq] = reference(SUM, dtype, payloads)
            if seq == 1:
                # chunks 2 and 3 reuse the window positions once 0 and 1 are held
                await self.drained(300)
                await self.settle(limit=60000)
                await self.cycles(400 + 128 * children)
        await self.drained(300)
        await self.settle(limit=60000)
        for seq, expect in expected.items():
            self.expect_payload(self.one(1, seq, "down"), expect, f"reverse order s{seq}")
        await self.expect_register("PARKS", regs.PARKS, 4 * (children - 1))
        await self.expect_register("REPLAYS", regs.REPLAYS, 4 * (children - 1))
        await self.free_all([1])


# ----------------------------------------------------------------------------
# Ops meeting in consecutive issue slots
# ----------------------------------------------------------------------------

class CrowdedOrderTest(OrderTest):
    """Child-order cases beside a crowd of one-row packets that keeps op issue busy.

    The ports cannot place an op in an exact issue slot, so each case is repeated with
    its headers shifted by a few crowd packets.
    """

    async def start_crowd(self):
        groups = range(self.config.groups - 8, self.config.groups)
        self.crowd = Crowd(self, groups, seed=500 + SEED)
        await self.crowd.create()
        self.rng = np.random.default_rng(510 + SEED)

    def rows(self, count):
        return [spread_payload(self.rng, BF16, self.config.beat_bytes) for _ in range(count)]


@pyuvm.test()
class HeaderBehindReplay(CrowdedOrderTest):
    """C6: the last child's header right behind the replay of its chunk's parked child."""

    async def body(self):
        await self.start_crowd()
        group = 1
        chunks = 4
        # room for child 2 to park too, so that its decision never waits on a release
        await self.create_ordered(group, children=3, window_log2=2, quota=3 * chunks)
        payloads = {seq: self.rows(3) for seq in range(chunks)}
        for seq in range(chunks):
            self.send(group, seq, 1, payloads[seq][1], dtype=BF16)
        self.crowd.send(8)
        # child 0 folds and starts the replay of child 1; child 2 follows after zero to
        # three crowd packets and folds or parks, whichever side of the replay it lands
        for seq in range(chunks):
            self.send(group, seq, 0, payloads[seq][0], dtype=BF16)
            self.crowd.send(seq)
            self.send(group, seq, 2, payloads[seq][2], dtype=BF16)
            self.crowd.send(2)
        self.crowd.send(4)
        await self.drained(300)
        await self.settle()
        for seq in range(chunks):
            self.expect_payload(self.one(group, seq, "down"),
                                reference(SUM, BF16, payloads[seq]), "child-order result")
        self.crowd.report_waits()


@pyuvm.test()
class OpeningParksBackToBack(CrowdedOrderTest):
    """C8: two first contributions that open their chunks by parking, back to back."""

    async def body(self):
        await self.start_crowd()
        groups = (1, 2, 3, 4)
        payloads = {}
        for group in groups:
            await self.create_ordered(group, children=3, window_log2=1, quota=4)
            for seq in (0, 1):
                payloads[group, seq] = self.rows(3)
        self.crowd.send(8)
        for index, group in enumerate(groups):
            self.send(group, 0, 1, payloads[group, 0][1], dtype=BF16)
            self.crowd.send(index % 2)
            self.send(group, 1, 1, payloads[group, 1][1], dtype=BF16)
            self.crowd.send(2)
        self.crowd.send(4)
        await self.drained(100)
        for group in groups:
            for seq in (0, 1):
                self.expect_reason(group, seq, 1, 0)
            used = await self.status(group) & 0x7FF
            if used != 4:
                raise TestFailure(f"g{group}: used {used} after two opening parks, expected 4")

        # child 2 waits for the replays, because at the quota it could park only after
        # a parking release
        for group in groups:
            for seq in (0, 1):
                self.send(group, seq, 0, payloads[group, seq][0], dtype=BF16)
        await self.drained(800)
        for group in groups:
            for seq in (0, 1):
                self.send(group, seq, 2, payloads[group, seq][2], dtype=BF16)
        await self.drained(300)
        await self.settle()
        for group in groups:
            for seq in (0, 1):
                self.expect_payload(self.one(group, seq, "down"),
                                    reference(SUM, BF16, payloads[group, seq]),
                                    "child-order result")
        self.crowd.report_waits()


@pyuvm.test()
class AbortParksUnderCrowd(CrowdedOrderTest):
    """C9: abort of a group with parked entries while other groups' headers wait."""

    async def body(self):
        await self.start_crowd()
        group = 1
        children = min(4, self.config.max_children)
        await self.create_ordered(group, children=children, window_log2=1, quota=8)
        # children 2 and 1 of chunks 0 and 1 park: two entries in each chunk
        for seq in (0, 1):
            for child in (2, 1):
                self.send(group, seq, child, self.rows(1)[0], dtype=BF16)
        await self.drained(100)
        used = await self.status(group) & 0x7FF
        if used != 6:
            raise TestFailure(f"g{group}: used {used} with four parked entries, expected 6")

        walk = 14 * self.config.max_window + 44
        bound = walk + DRAIN_ENTRY * 4 + DRAIN_CHUNK * 2
        # enough crowd packets to keep a header waiting well past the bound
        self.crowd.send(40 + bound // 2)
        await self.cycles(60)
        took = await self.timed_abort(group, wait=0)
        busy = not self.env.ingress.idle.is_set()
        self.report("abort with parks under the crowd, cycles", took)
        self.report("abort with parks under the crowd, bound", bound)
        await self.drained(300)
        await self.settle()
        for crowd_group in self.crowd.groups:
            values = await self.csr.group_counters(crowd_group)
            if values["drops"]:
                self.defer(f"crowd g{crowd_group} dropped {values['drops']} headers")
        self.crowd.report_waits()
        if not busy:
            raise TestFailure("crowd traffic ended before the abort completed")
        if took > bound:
            raise TestFailure(f"abort with parked entries took {took} cycles, bound {bound}")
