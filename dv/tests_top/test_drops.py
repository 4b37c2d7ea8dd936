# ============================================================================
# test_drops.py : header drop reasons, mismatch and framing errors
# ============================================================================

import numpy as np
import pyuvm

from sbr_model import arith, regs
from tb.base import SbrTest
from tb.bench import TestFailure
from tb.traffic import fp8_codes

BF16 = arith.DT_BF16
E4M3 = arith.DT_FP8_E4M3
E5M2 = arith.DT_FP8_E5M2


def ones(count):
    return b"\x80\x3f" * count


def fp8_payload(rng, dtype, length, special=0.0):
    return fp8_codes(rng, dtype, length, special).tobytes()


@pyuvm.test()
class DropReasons(SbrTest):
    """One or more headers for every drop reason, counted by reason and by group."""

    async def body(self):
        groups = self.config.groups
        p = ones(32)
        root = await self.create(1, children=2, epoch=5, window_log2=1, quota=2)
        await self.create(2, children=2, epoch=9, window_log2=1, quota=4, is_root=0,
                          parent_port=0x21)
        expected = {}

        def drop(reason, count=1):
            expected[reason] = expected.get(reason, 0) + count

        # static checks, in the order of the specification
        self.send(1, 0, 0, p, epoch=5, version=2)
        drop(regs.BAD_VERSION)
        self.send(1, 0, 0, p, epoch=5, opcode=3)
        self.send(1, 0, 0, p, epoch=5, opcode=15, version=1)
        drop(regs.BAD_OPCODE, 2)
        self.send(1, 0, 0, p, epoch=5, dtype=6)
        self.send(1, 0, 0, p, epoch=5, dtype=9)
        self.send(1, 0, 0, p, epoch=5, dtype=15)
        # the type is checked before the length
        self.send(1, 0, 0, bytes(513), epoch=5, dtype=7)
        drop(regs.BAD_DTYPE, 4)
        self.send(1, 0, 0, b"", epoch=5, length=0, beats=1)
        self.send(1, 0, 0, ones(513), epoch=5, length=1026)
        self.send(1, 0, 0, b"\0" * 3, epoch=5)
        self.send(1, 0, 0, b"\0" * 6, epoch=5, dtype=arith.DT_FP32)
        drop(regs.BAD_LENGTH, 4)
        self.send(1, 0, 0, b"", epoch=5, length=0, beats=1, dtype=E4M3)
        self.send(1, 0, 0, bytes(513), epoch=5, dtype=E4M3)
        self.send(1, 0, 0, bytes(514), epoch=5, dtype=E5M2)
        self.send(1, 0, 0, bytes(1024), epoch=5, dtype=E5M2)
        drop(regs.BAD_LENGTH, 4)
        self.send(1, 0, 0, p, epoch=5, notify=1)
        self.send(1, 0, 0, p, epoch=5, flag_reserved=1)
        drop(regs.BAD_FLAGS, 2)
        self.send(groups, 0, 0, p, epoch=5)
        self.send(0xFFFF, 0, 0, p, epoch=5)
        drop(regs.GROUP_RANGE, 2)
        self.send(3, 0, 0, p)
        drop(regs.GROUP_FREE)
        self.send(1, 0, 0, p, epoch=4)
        self.send(1, 0, 5, p, epoch=4)
        drop(regs.STALE_EPOCH, 2)
        self.send(1, 0, 2, p, epoch=5)
        self.send(1, 0, 255, p, epoch=5)
        drop(regs.BAD_CHILD, 2)
        self.send(1, 0, 0, p, epoch=5, result=1)
        drop(regs.RESULT_AT_ROOT)
        await self.drained()

        # window map and slot state
        self.send(1, 0, 0, p, epoch=5)
        self.send(1, 0, 0, p, epoch=5)
        drop(regs.DUPLICATE)
        self.send(1, 0, 1, ones(16), epoch=5)
        self.send(1, 0, 1, p, epoch=5, opcode=arith.OP_MAX)
        drop(regs.MISMATCH, 2)
        self.send(1, 1, 0, p, epoch=5)
        # quota 2 reached
        self.send(1, 2, 0, p, epoch=5)
        drop(regs.NO_SLOT)
        # chunk 4 shares copy 0 of position 0 with chunk 0, one lap later
        self.send(1, 4, 1, p, epoch=5)
        drop(regs.NO_SLOT)
        self.send(1, 0, 1, p, epoch=5)
        await self.drained(300)
        # child 1 missed chunk 0 and is answered with a copy
        self.send(1, 0, 1, p, epoch=5, retransmit=1, port=0x31)
        drop(regs.RETRANSMIT_ANSWERED)
        await self.drained(300)
        # both children send chunk 2, which proves receipt of chunk 0
        self.send(1, 1, 1, p, epoch=5)
        await self.drained(300)
        # quota 2 is still used by chunks 0 and 1, but both headers prove receipt of chunk 0
        self.send(1, 2, 0, p, epoch=5)
        self.send(1, 2, 1, p, epoch=5)
        drop(regs.NO_SLOT, 2)
        await self.drained(300)
        self.send(1, 0, 1, p, epoch=5, retransmit=1)
        drop(regs.STALE_CHUNK)
        # chunk 0 - 2W = -4 is an older lap of copy 0 of position 0
        self.send(1, (0 - 4) & 0xFFFFFFFF, 0, p, epoch=5)
        drop(regs.STALE_CHUNK)

        # inner group: a result for a chunk that is not waiting for one
        self.send(2, 0, 0, p, epoch=9, result=1, port=0x21)
        self.send(2, 1, 0, p, epoch=9)
        self.send(2, 1, 0, p, epoch=9, result=1, port=0x21)
        drop(regs.RESULT_UNEXPECTED, 2)
        await self.drained(300)

        # draining refuses new chunks
        modify = await self.push(regs.CMD_MODIFY, 2, epoch=10, children=2, window_log2=1,
                                 is_root=0, parent_port=0x21, acc_timeout=0x4000,
                                 wait_timeout=0x4000)
        await self.cycles(100)
        self.send(2, 2, 0, p, epoch=9)
        drop(regs.DRAINING)
        await self.drained(100)
        await self.command(regs.CMD_ABORT, 2)
        status = await self.wait_completion(modify)
        if status != regs.ST_ABORTED:
            raise TestFailure(f"modify cut by an abort completed with {status}")
        await self.settle()

        for reason, count in expected.items():
            value = await self.csr.read32(regs.drop_count(reason))
            if value != count:
                raise TestFailure(f"DROP_COUNT[{regs.DROP_NAMES[reason]}] = {value}, "
                                  f"expected {count}")
        for reason in set(range(1, regs.DROP_REASONS)) - set(expected):
            if reason == regs.GROUP_ABORTING:
                continue
            value = await self.csr.read32(regs.drop_count(reason))
            if value:
                raise TestFailure(f"DROP_COUNT[{regs.DROP_NAMES[reason]}] = {value}, expected 0")
        self.report("reasons covered", len(expected))


@pyuvm.test()
class GroupAborting(SbrTest):
    """Headers of a group during its abort are dropped as GROUP_ABORTING or GROUP_FREE."""

    async def body(self):
        p = ones(32)
        await self.create(4, children=2, window_log2=3, quota=8)
        for seq in range(6):
            self.send(4, seq, 0, p)
        await self.drained()
        command = await self.push(regs.CMD_ABORT, 4)
        await self.cycles(70)
        for seq in range(6):
            self.send(4, seq, 1, b"\x80\x3f")
        await self.drained(0)
        status = await self.wait_completion(command)
        if status != regs.ST_OK:
            raise TestFailure(f"abort completed with {status}")
        aborting = await self.csr.read32(regs.drop_count(regs.GROUP_ABORTING))
        free = await self.csr.read32(regs.drop_count(regs.GROUP_FREE))
        self.report("GROUP_ABORTING drops", aborting)
        if aborting + free != 6 or aborting == 0:
            raise TestFailure(f"GROUP_ABORTING {aborting}, GROUP_FREE {free} for 6 headers "
                              "sent during the abort walk")


@pyuvm.test()
class Framing(SbrTest):
    """tlast late and early on accepted packets, and on dropped ones."""

    async def body(self):
        beat = self.config.beat_bytes
        await self.create(5, children=2, window_log2=3, quota=8)
        full = ones(512)
        rows = 1024 // beat
        # tlast two beats late on the completing contribution
        self.send(5, 0, 0, full)
        self.send(5, 0, 1, full, beats=rows + 2)
        # tlast three beats early on the first contribution
        self.send(5, 1, 0, full, beats=rows - 3)
        await self.drained(100)
        # the chunk is aborted, so the other child gets a late notification
        self.send(5, 1, 1, full)
        # tlast on the header beat
        self.send(5, 2, 0, full, beats=0)
        # a dropped packet with bad framing is not checked
        self.send(6, 0, 0, full, beats=rows + 3)
        self.send(6, 0, 0, full, beats=1)
        # the stream is still framed correctly afterwards
        self.send(5, 3, 0, full)
        self.send(5, 3, 1, full)
        await self.drained(300)
        await self.settle()
        notices = [p for p in self.seen(5, kind="notify") if p.header.status == regs.NT_FRAMING]
        if sorted(p.header.seq for p in notices) != [0, 1, 2]:
            raise TestFailure(f"FRAMING notifications for chunks "
                              f"{sorted(p.header.seq for p in notices)}")
        if len(self.seen(5, 3, "down")) != 1:
            raise TestFailure("chunk after the framing errors did not complete")
        count = await self.csr.read32(regs.FRAMING_ERRORS)
        if count != 3:
            raise TestFailure(f"FRAMING_ERRORS {count}, expected 3")
        # a late contribution to an aborted chunk gets the marked reason
        self.send(5, 2, 1, full, port=0x44)
        await self.drained(200)
        await self.settle()
        late = self.seen(5, 2, "late")
        if len(late) != 1 or late[0].header.status != regs.NT_FRAMING or late[0].dest != 0x44 \
                or late[0].header.child != 1:
            raise TestFailure(f"late notification for chunk 2: {[p.describe() for p in late]}")


@pyuvm.test()
class PoolEmpty(SbrTest):
    """With quotas above SLOTS the pool runs dry, and a contribution finds no slot."""

    async def body(self):
        slots = self.config.slots
        window_log2 = self.config.max_window.bit_length() - 1
        per_group = 2 * self.config.max_window
        groups = -(-slots // per_group)
        p = ones(32)
        for group in range(groups + 1):
            await self.create(group, children=2, window_log2=window_log2, quota=per_group)
        sent = 0
        for group in range(groups):
            for seq in range(per_group):
                if sent < slots:
                    self.send(group, seq, 0, p)
                    sent += 1
        await self.drained(200)
        free = await self.csr.read32(regs.FREE_SLOTS)
        if free != 0:
            raise TestFailure(f"FREE_SLOTS {free} with every slot owned")
        extra = groups
        self.send(extra, 0, 0, p)
        await self.drained(100)
        self.expect_reason(extra, 0, 0, regs.NO_SLOT)
        if await self.csr.read32(regs.drop_count(regs.NO_SLOT)) != 1:
            raise TestFailure("no NO_SLOT drop with the pool empty")
        # an abort returns a group's slots to the pool
        await self.command(regs.CMD_ABORT, 0)
        await self.cycles(200)
        self.send(extra, 0, 0, p)
        self.send(extra, 0, 1, p)
        await self.drained(300)
        if len(self.seen(extra, 0, "down")) != 1:
            raise TestFailure("a slot freed by the abort was not allocated")


@pyuvm.test()
class Fp8Lengths(SbrTest):
    """Odd FP8 lengths up to 512 bytes in both formats, between BF16 packets of another group."""

    async def body(self):
        lanes = self.config.lanes
        beat = self.config.beat_bytes
        # one and two rows per beat, a partial last beat, and the longest FP8 payload
        lengths = [1, lanes - 1, lanes + 1, beat - 1, beat + 1, beat + lanes + 1, 511, 512]
        groups = {7: E4M3, 8: E5M2}
        rng = np.random.default_rng(8101)
        for group in groups:
            await self.create(group, children=2, window_log2=3, quota=8)
        await self.create(9, children=2, window_log2=3, quota=8)

        for seq, length in enumerate(lengths):
            for child in (0, 1):
                for group, dtype in groups.items():
                    special = 0.5 if (seq + child) % 3 == 0 else 0.0
                    payload = fp8_payload(rng, dtype, length, special)
                    self.send(group, seq, child, payload, dtype=dtype)
                # a 16-bit packet after the FP8 ones finds the stream in step
                self.send(9, seq, child, ones(16 + 16 * seq))
        await self.drained(300)
        await self.settle()

        for group, dtype in groups.items():
            for seq, length in enumerate(lengths):
                for child in (0, 1):
                    self.expect_reason(group, seq, child, regs.NONE)
                results = self.seen(group, seq, "down")
                if len(results) != 1:
                    raise TestFailure(f"g{group} ({length} bytes): {len(results)} results")
                if results[0].length != length or results[0].header.dtype != dtype:
                    raise TestFailure(f"g{group} s{seq}: result {results[0].describe()}, "
                                      f"expected {length} bytes of type {dtype}")
        if len(self.seen(9, kind="down")) != len(lengths):
            raise TestFailure("BF16 chunks between the FP8 packets did not all complete")
        self.report("FP8 lengths accepted", len(lengths))


@pyuvm.test()
class Fp8Mismatch(SbrTest):
    """An FP8 chunk refuses the other FP8 format, a 16-bit type and another length."""

    async def body(self):
        rng = np.random.default_rng(8102)
        await self.create(10, children=2, window_log2=1, quota=2)
        # chunk 0 is E4M3
        self.send(10, 0, 0, fp8_payload(rng, E4M3, 64), dtype=E4M3)
        self.send(10, 0, 1, fp8_payload(rng, E5M2, 64), dtype=E5M2)
        self.send(10, 0, 1, ones(32), dtype=BF16)
        self.send(10, 0, 1, fp8_payload(rng, E4M3, 65), dtype=E4M3)
        self.send(10, 0, 1, fp8_payload(rng, E4M3, 64), dtype=E4M3)
        # chunk 1 is E5M2, and a BF16 chunk of the same bytes refuses FP8
        self.send(10, 1, 1, fp8_payload(rng, E5M2, 96), dtype=E5M2)
        self.send(10, 1, 0, fp8_payload(rng, E4M3, 96), dtype=E4M3)
        self.send(10, 1, 0, fp8_payload(rng, E5M2, 96), dtype=E5M2)
        await self.drained(300)
        await self.create(11, children=2, window_log2=1, quota=2)
        self.send(11, 0, 0, ones(48), dtype=BF16)
        self.send(11, 0, 1, fp8_payload(rng, E5M2, 96), dtype=E5M2)
        self.send(11, 0, 1, ones(48), dtype=BF16)
        await self.drained(300)
        await self.settle()

        expected = [(10, 0, 1, 0), (10, 0, 1, 1), (10, 0, 1, 2), (10, 1, 0, 0), (11, 0, 1, 0)]
        for group, seq, child, index in expected:
            self.expect_reason(group, seq, child, regs.MISMATCH, index)
        count = await self.csr.read32(regs.drop_count(regs.MISMATCH))
        if count != len(expected):
            raise TestFailure(f"DROP_COUNT[MISMATCH] = {count}, expected {len(expected)}")
        for group, seq in ((10, 0), (10, 1), (11, 0)):
            if len(self.seen(group, seq, "down")) != 1:
                raise TestFailure(f"g{group} s{seq} did not complete after its mismatches")


@pyuvm.test()
class RetransmitDrops(SbrTest):
    """Retransmissions dropped by the static checks and by later ones, each counted once."""

    async def body(self):
        p = ones(32)
        await self.create(0, children=2, epoch=3, window_log2=1, quota=2)

        async def step(name, child, reason, payload, epoch=3, **fields):
            self.send(0, 0, child, payload, epoch=epoch, **fields)
            await self.drained(100)
            self.expect_reason(0, 0, child, reason)
            values = await self.csr.group_counters(0)
            for counter in ("packets", "drops", "retransmits"):
                low, high = self.model.counters.bounds(("group", 0, counter))
                if low != high:
                    raise TestFailure(f"model leaves g0 GRP_{counter.upper()} open "
                                      f"({low}..{high}) after {name}")
                if values[counter] != low:
                    self.defer(f"after {name}: g0 GRP_{counter.upper()} = {values[counter]}, "
                               f"model {low}")

        # checks 2 to 5
        await step("opcode 7", 0, regs.BAD_OPCODE, p, opcode=7, retransmit=1)
        await step("dtype 9", 0, regs.BAD_DTYPE, p, dtype=9, retransmit=1)
        await step("length 0", 0, regs.BAD_LENGTH, b"", length=0, beats=1, retransmit=1)
        await step("bit 15", 0, regs.BAD_FLAGS, p, flag_reserved=1, retransmit=1)
        await step("N set", 0, regs.BAD_FLAGS, p, notify=1, retransmit=1)

        # version 2 counts in no group
        await step("version 2", 0, regs.BAD_VERSION, p, version=2, retransmit=1)

        # later checks and the slot state
        await step("epoch 2", 0, regs.STALE_EPOCH, p, epoch=2, retransmit=1)
        await step("first contribution", 0, regs.NONE, p)
        await step("second copy of child 0", 0, regs.DUPLICATE, p, retransmit=1)
        await step("retransmitted last child", 1, regs.NONE, p, retransmit=1)
        await self.drained(300)
        if len(self.seen(0, 0, "down")) != 1:
            raise TestFailure("chunk 0 did not complete")
        await step("retransmission in HOLD", 1, regs.RETRANSMIT_ANSWERED, p, retransmit=1,
                   port=0x31)
        await step("retransmitted mismatch", 1, regs.MISMATCH, ones(16), retransmit=1)
