# ============================================================================
# test_regs.py : identification, plain registers and interrupt sources
# ============================================================================

import pyuvm

from sbr_model import regs
from tb.base import SbrTest
from tb.bench import TestFailure


def ones(count):
    return b"\x80\x3f" * count


@pyuvm.test()
class RegisterAccess(SbrTest):
    """Identification, build values, read-write registers and a free group's status."""

    async def body(self):
        config = self.config
        checks = {
            regs.ID: 0x53425231,
            regs.CFG0: regs.cfg0(config),
            regs.TICK_DIV: 256,
            regs.FREE_SLOTS: config.slots,
        }
        for address, expected in checks.items():
            value = await self.csr.read32(address)
            if value != expected:
                raise TestFailure(f"0x{address:03x} reads 0x{value:08x}, expected 0x{expected:08x}")
        for address, value, mask in ((regs.WRR_WEIGHTS, 0x00030507, 0x00FFFFFF),
                                     (regs.COUNTER_GROUP, 3, 0xFFFF)):
            await self.csr.write32(address, value)
            back = await self.csr.read32(address)
            if back != value & mask:
                raise TestFailure(f"0x{address:03x} reads back 0x{back:08x} after 0x{value:08x}")
        await self.csr.write32(regs.WRR_WEIGHTS, 0x00010204)
        status = await self.csr.read32(regs.GRP_STATUS)
        if status != 0:
            raise TestFailure(f"GRP_STATUS of free group 3 reads 0x{status:08x}")
        await self.create(3, children=2, window_log2=2, quota=5)
        status = await self.csr.read32(regs.GRP_STATUS)
        if status != (5 << 16) | (1 << 12):
            raise TestFailure(f"GRP_STATUS of created group 3 reads 0x{status:08x}")


@pyuvm.test()
class InterruptSources(SbrTest):
    """COMPLETION and EVENT set their status bits, irq follows the enables, W1C clears."""

    async def irq(self):
        await self.cycles(3)
        return int(self.dut.irq.value)

    async def body(self):
        enabled = regs.INT_COMPLETION | regs.INT_EVENT
        await self.csr.write32(regs.INT_STATUS, 0x3F)
        await self.csr.write32(regs.INT_ENABLE, enabled)
        if await self.csr.read32(regs.INT_STATUS) != 0 or await self.irq():
            raise TestFailure("interrupt status not clear after W1C")

        # a completion
        await self.create(5, children=2, window_log2=3, quota=8)
        status = await self.csr.read32(regs.INT_STATUS)
        if status != regs.INT_COMPLETION or not await self.irq():
            raise TestFailure(f"INT_STATUS 0x{status:x} after a completion")
        await self.csr.write32(regs.INT_STATUS, regs.INT_COMPLETION)
        if await self.csr.read32(regs.INT_STATUS) != 0 or await self.irq():
            raise TestFailure("COMPLETION not cleared by W1C")

        # an event record, from a framing error
        rows = 1024 // self.config.beat_bytes
        self.send(5, 0, 0, ones(512))
        self.send(5, 0, 1, ones(512), beats=rows + 2)
        await self.drained(200)
        await self.settle()
        status = await self.csr.read32(regs.INT_STATUS)
        if not status & regs.INT_EVENT or not await self.irq():
            raise TestFailure(f"INT_STATUS 0x{status:x} after a FRAMING event")

        # irq follows the enables while the status bit stays
        await self.csr.write32(regs.INT_ENABLE, regs.INT_COMPLETION)
        if await self.irq():
            raise TestFailure("irq high with EVENT disabled")
        if not await self.csr.read32(regs.INT_STATUS) & regs.INT_EVENT:
            raise TestFailure("EVENT lost when its enable was cleared")
        await self.csr.write32(regs.INT_ENABLE, enabled)
        if not await self.irq():
            raise TestFailure("irq low with EVENT enabled and set")
        await self.csr.write32(regs.INT_STATUS, 0x3F)
        if await self.csr.read32(regs.INT_STATUS) != 0 or await self.irq():
            raise TestFailure("interrupt status not clear after the final W1C")


@pyuvm.test()
class StreamRegisters(SbrTest):
    """STATUS stream count, one CTRL enable per stream and the packet counters of each stream."""

    async def body(self):
        config = self.config
        streams = config.streams
        enables = regs.ctrl_reset(streams)

        # build values
        status = await self.csr.read32(regs.STATUS)
        if status & regs.STATUS_STREAMS_MASK != regs.status_streams(streams):
            raise TestFailure(f"STATUS 0x{status:08x} at {streams} streams")
        if not status & regs.STATUS_INIT_DONE:
            raise TestFailure(f"STATUS 0x{status:08x} without init_done")
        value = await self.csr.read32(regs.CFG1)
        if value != regs.cfg1(config):
            raise TestFailure(f"CFG1 reads 0x{value:08x}, expected 0x{regs.cfg1(config):08x}")

        # one writable enable per stream
        value = await self.csr.read32(regs.CTRL)
        if value != enables:
            raise TestFailure(f"CTRL reads 0x{value:08x} after reset, expected 0x{enables:x}")
        for written in (0, regs.CTRL_INGRESS_ENABLE[1], regs.CTRL_INGRESS_ENABLE[0], 0xFFFFFFFF):
            await self.csr.write32(regs.CTRL, written)
            value = await self.csr.read32(regs.CTRL)
            if value != written & enables:
                raise TestFailure(f"CTRL reads 0x{value:08x} after 0x{written:08x}")
        await self.csr.write32(regs.CTRL, enables)

        # packets of one chunk on stream 0
        await self.create(6, children=3, window_log2=1, quota=2)
        for child in range(3):
            self.send(6, 0, child, ones(256))
        await self.drained(200)
        await self.settle()
        counts = {name: await self.csr.read32(address) for name, address in (
            ("in", regs.PACKETS_IN), ("out", regs.PACKETS_OUT),
            ("in1", regs.PACKETS_IN1), ("out1", regs.PACKETS_OUT1))}
        low, high = self.model.counters.bounds("packets_out")
        if counts["in"] != 3 or counts["in1"] != 0:
            raise TestFailure(f"packet counters {counts} after three packets on stream 0")
        if not low <= counts["out"] + counts["out1"] <= high:
            raise TestFailure(f"packet counters {counts}, model sent {low}..{high}")
        if streams == 1 and counts["out1"] != 0:
            raise TestFailure(f"PACKETS_OUT1 reads {counts['out1']} at one stream")
