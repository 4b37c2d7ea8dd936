# ============================================================================
# test_corners.py : command states, egress classes and slot-state corners
# ============================================================================

import pyuvm

from sbr_model import regs
from tb.base import ROOT, SbrTest
from tb.bench import TestFailure

P = b"\x80\x3f" * 64
OPCODES = (regs.CMD_CREATE, regs.CMD_MODIFY, regs.CMD_RETIRE, regs.CMD_ABORT,
           regs.CMD_SET_QUOTA)
STATES = {0: "FREE", 1: "ACTIVE", 2: "DRAINING", 3: "ABORTING"}
HELD = dict(ROOT, children=2, window_log2=2, quota=8, acc_timeout=0)


async def group_state(test, group):
    await test.csr.write32(regs.COUNTER_GROUP, group)
    return (await test.csr.read32(regs.GRP_STATUS) >> 12) & 3


def fields_for(opcode, epoch):
    """Arguments that pass every check, so the group state alone decides the status."""
    if opcode in (regs.CMD_CREATE, regs.CMD_MODIFY):
        return dict(HELD, epoch=epoch)
    if opcode == regs.CMD_SET_QUOTA:
        return dict(quota=6)
    return {}


@pyuvm.test()
class CommandsInEveryState(SbrTest):
    """Every command pushed while its group is FREE, ACTIVE, DRAINING and ABORTING."""

    timeout_cycles = 200_000

    async def expect_state(self, group, state):
        got = await group_state(self, group)
        if got != state:
            raise TestFailure(f"g{group} is {STATES[got]}, the test needs {STATES[state]}")

    async def hold_slots(self, group, chunks):
        """Chunks with one child of two in, kept open by a disabled timeout."""
        for seq in range(chunks):
            self.send(group, seq, 0, P, epoch=1)
        await self.drained(100)

    async def body(self):
        # FREE: every command but create is refused, the create runs last
        for opcode in OPCODES[1:] + OPCODES[:1]:
            await self.expect_state(1, 0)
            await self.command(opcode, 1, expect=None, **fields_for(opcode, 1))

        # ACTIVE: create refused, quota set, modify flips at once, abort and retire free
        for opcode in (regs.CMD_CREATE, regs.CMD_SET_QUOTA, regs.CMD_MODIFY, regs.CMD_ABORT):
            await self.expect_state(1, 1)
            await self.command(opcode, 1, expect=None, **fields_for(opcode, 2))
        await self.create(2, **dict(HELD, epoch=1))
        await self.command(regs.CMD_RETIRE, 2)

        # DRAINING: a retire held by open chunks parks every command behind it
        await self.create(3, **dict(HELD, epoch=1))
        await self.hold_slots(3, 3)
        retire = await self.push(regs.CMD_RETIRE, 3)
        await self.cycles(100)
        parked = []
        for opcode in (regs.CMD_CREATE, regs.CMD_MODIFY, regs.CMD_RETIRE, regs.CMD_SET_QUOTA,
                       regs.CMD_ABORT):
            await self.expect_state(3, 2)
            parked.append(await self.push(opcode, 3, **fields_for(opcode, 2)))
        for command in [retire] + parked:
            await self.wait_completion(command, limit=5000)

        # ABORTING: each command is pushed right behind an abort of a group with open chunks
        for group, opcode in zip(range(4, 9), OPCODES):
            await self.create(group, **dict(HELD, epoch=1))
            await self.hold_slots(group, 4)
            abort = await self.push(regs.CMD_ABORT, group)
            behind = await self.push(opcode, group, **fields_for(opcode, 2))
            await self.wait_completion(abort, limit=5000)
            await self.wait_completion(behind, limit=5000)
        self.report("commands pushed", self.tag)


@pyuvm.test()
class EgressClassesMeet(SbrTest):
    """Results, copies and notifications all wait on a held m_axis, then leave by weight."""

    async def body(self):
        # a weight of 0 counts as 1
        await self.csr.write32(regs.WRR_WEIGHTS, 0x00000100)
        roots = range(1, 7)
        late = 7
        for group in roots:
            await self.create(group, children=2, window_log2=2, quota=8)
        await self.create(late, children=2, window_log2=3, quota=16, acc_timeout=1)

        # results already sent, so retransmissions find their slots in HOLD
        for group in roots:
            for child in range(2):
                self.send(group, 0, child, P)
        await self.drained(300)
        await self.settle()

        # Results first, so the builder fills its buffers with them before any copy
        self.env.egress.sink.pause = True
        for group in roots:
            for seq in (1, 2):
                for child in range(2):
                    self.send(group, seq, child, P)
        await self.drained(300)
        for group in roots:
            for child in range(2):
                self.send(group, 0, child, P, retransmit=1, port=0x20 + child)
        for seq in range(12):
            self.send(late, seq, 0, P)
        await self.drained(4 * regs.TICK_CYCLES)

        # A slow m_axis lets the builder keep a result and a copy ready at each packet start
        self.env.egress.sink.pause = False
        self.env.egress.backpressure(0.7, seed=21)
        await self.settle()
        self.env.egress.backpressure(0, seed=0)

        copies = len(self.seen(kind="copy"))
        notes = len(self.seen(late, kind="notify"))
        self.report("copies", copies)
        self.report("notifications", notes)
        if copies != 2 * len(roots) or notes != 12:
            raise TestFailure(f"{copies} copies and {notes} TIMEOUT notifications after the "
                              f"hold, expected {2 * len(roots)} and 12")


@pyuvm.test()
class RegisterReads(SbrTest):
    """Build values, staging and enable registers, and a counter group past GROUPS."""

    async def body(self):
        config = self.config
        checks = {
            regs.CFG1: (config.stream_bits << 16) | (config.max_window << 8) | config.max_children,
            regs.CMD_FREE: 16,
            regs.COMPL_COUNT: 0,
            regs.EVENT0: 0,
            regs.ERR_INJECT: 0,
        }
        for address, expected in checks.items():
            value = await self.csr.read32(address)
            if value != expected:
                raise TestFailure(f"0x{address:03x} reads 0x{value:08x}, expected 0x{expected:08x}")

        # staging and enables keep what was written
        written = {regs.CMD0 + 4 * index: 0x5A000000 | (0x1111 * (index + 1))
                   for index in range(5)}
        written[regs.INT_ENABLE] = regs.INT_ECC_CORRECTED | regs.INT_EVENT
        for address, value in written.items():
            await self.csr.write32(address, value)
        for address, value in written.items():
            back = await self.csr.read32(address)
            if back != value:
                raise TestFailure(f"0x{address:03x} reads back 0x{back:08x} after 0x{value:08x}")
        await self.csr.write32(regs.INT_ENABLE, 0)

        # a group past GROUPS shows zeros
        await self.create(2, children=2, window_log2=1, quota=2)
        await self.csr.write32(regs.COUNTER_GROUP, config.groups)
        for address in (regs.GRP_PACKETS, regs.GRP_DROPS, regs.GRP_RETRANSMITS, regs.GRP_ERRORS,
                        regs.GRP_STATUS):
            value = await self.csr.read32(address)
            if value:
                raise TestFailure(f"0x{address:03x} of group {config.groups} reads 0x{value:08x}")


@pyuvm.test()
class ReceiptsBeforeSent(SbrTest):
    """Every child proves receipt while the result is held, so its "sent" op releases the slot."""

    async def body(self):
        await self.create(1, children=2, window_log2=0, quota=2)
        self.env.egress.sink.pause = True
        for seq in (0, 1):
            for child in range(2):
                self.send(1, seq, child, P)
        await self.drained(300)
        free = await self.csr.read32(regs.FREE_SLOTS) & 0x7FF
        self.env.egress.sink.pause = False
        await self.settle()
        after = await self.csr.read32(regs.FREE_SLOTS) & 0x7FF
        self.report("free slots held, after", (free, after))
        if len(self.seen(1, kind="down")) != 2:
            raise TestFailure("held results did not leave")
        if after != free + 1:
            raise TestFailure(f"FREE_SLOTS {after} after the held results left, expected "
                              f"{free + 1} with chunk 0 released by its sent op")


@pyuvm.test()
class AbortWhileWaitParent(SbrTest):
    """An abort walk releases an inner chunk whose partial waits for the parent's result."""

    async def body(self):
        parent = 0x72
        await self.create(2, children=2, window_log2=1, quota=4, is_root=0, parent_port=parent,
                          up_child=3)
        for child in range(2):
            self.send(2, 0, child, P)
        await self.drained(300)
        await self.settle()
        if len(self.seen(2, 0, "up")) != 1:
            raise TestFailure("the partial did not go up")
        await self.command(regs.CMD_ABORT, 2)
        state = await group_state(self, 2)
        if state != 0:
            raise TestFailure(f"g2 is {STATES[state]} after the abort")
        if await self.csr.read32(regs.FREE_SLOTS) & 0x7FF != self.config.slots:
            raise TestFailure("the waiting slot was not released by the abort")
        self.send(2, 0, 0, P, result=1, port=parent)
        await self.drained(200)
        self.expect_reason(2, 0, 0, regs.GROUP_FREE)
