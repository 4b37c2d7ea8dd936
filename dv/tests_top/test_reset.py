# ============================================================================
# test_reset.py : reset under traffic and the first cycle after reset
# ============================================================================

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge

from sbr_model import arith, regs
from tb.base import SbrTest
from tb.bench import TestFailure, cycle_now
from tb.traffic import Job

P = b"\x80\x3f" * 64
OUTPUTS = ("s_axis_tready", "m_axis_tvalid", "s_axil_awready", "s_axil_wready",
           "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid", "irq")


class ResetTest(SbrTest):
    """Watches that no port accepts or offers a transfer while the block is in reset."""

    async def watch_reset(self):
        dut = self.dut
        high = 99
        self.violations = []
        self.left_reset_at = None
        while True:
            await FallingEdge(dut.clk)
            # falling edges since rst_n rose; the block leaves reset on the second rising
            # edge after that, which precedes the third of these falling edges
            high = 0 if not int(dut.rst_n.value) else high + 1
            if high == 3:
                self.left_reset_at = cycle_now()
            if high < 3:
                for name in OUTPUTS:
                    value = getattr(dut, name).value
                    if not value.is_resolvable or int(value):
                        self.violations.append((cycle_now(), name, str(value)))

    def check_violations(self):
        if self.violations:
            raise TestFailure(f"outputs active in reset: {self.violations[:4]}")

    async def hard_reset(self, cycles=6):
        """Reset in mid-traffic: the model and the agents restart with the block."""
        self.env.ingress.flush()
        self.traffic.jobs.clear()
        await self.reset(cycles)
        self.env.egress.sink.clear()
        self.env.scoreboard.in_progress = None


@pyuvm.test()
class ResetMidTraffic(ResetTest):
    timeout_cycles = 400_000

    async def body(self):
        cocotb.start_soon(self.watch_reset())
        children = min(4, self.config.max_children)
        jobs = []
        for group in range(4):
            cfg = await self.create(group, children=children, window_log2=1, quota=4)
            jobs.append(Job(self.traffic, group, cfg, chunks=1 << 20, seed=group,
                            length=1024))
        for job in jobs:
            self.traffic.add(job)
            job.start()
        self.env.egress.backpressure(0.5, seed=3)
        await self.cycles(1500)
        for job in jobs:
            job.stopped = True
        # reset lands with packets in flight on both streams
        self.csr.polling = False
        await self.hard_reset()
        self.env.egress.backpressure(0.0, seed=3)
        await self.wait_init()
        took = self.init_done_at - self.left_reset_at
        self.report("init cycles", took)
        if took > self.config.init_cycles + 100:
            raise TestFailure(f"init_done {took} cycles after reset, "
                              f"sweep is {self.config.init_cycles}")
        for address, value in ((regs.PACKETS_IN, 0), (regs.PACKETS_OUT, 0),
                               (regs.FREE_SLOTS, self.config.slots), (regs.COMPL_COUNT, 0),
                               (regs.CTRL, regs.ctrl_reset(self.config.streams)),
                               (regs.WRR_WEIGHTS, regs.WRR_RESET)):
            got = await self.csr.read32(address)
            if got != value:
                raise TestFailure(f"register 0x{address:03x} = 0x{got:x} after reset, "
                                  f"expected 0x{value:x}")
        self.poller = cocotb.start_soon(self.csr.poll_completions())
        jobs = []
        for group in range(4):
            cfg = await self.create(group, children=children, window_log2=1, quota=4)
            jobs.append(Job(self.traffic, group, cfg, chunks=6, seed=10 + group, length=512))
        await self.run_jobs(jobs, limit=40000)
        self.check_violations()


@pyuvm.test()
class ShortResets(ResetTest):
    """Resets of 1 to 4 cycles while a 4-child group accumulates 1 KiB FP32 rows."""

    timeout_cycles = 400_000

    async def body(self):
        cocotb.start_soon(self.watch_reset())
        ingress = self.env.ingress
        for width in (1, 2, 3, 4):
            cfg = await self.create(0, children=4, window_log2=1, quota=4)

            # Polling stops before the reset, because a reset loses an AXI4-Lite transfer
            # in progress.
            self.csr.polling = False
            await self.poller

            # accumulate chunk 0
            job = Job(self.traffic, 0, cfg, chunks=1 << 20, dtype=arith.DT_FP32, seed=width)
            self.traffic.add(job)
            before = ingress.accepted
            job.start()

            # two contributions are in, so rows of the second are being summed
            while ingress.accepted - before < 2:
                await self.cycles(1)
            await self.cycles(2 * width)
            job.stopped = True

            # reset() holds rst_n low over one rising edge more than it is given
            await self.hard_reset(width - 1)
            await self.wait_init()
            self.poller = cocotb.start_soon(self.csr.poll_completions())

            # traffic after the reset
            cfg = await self.create(1, children=4, window_log2=1, quota=4)
            job = Job(self.traffic, 1, cfg, chunks=4, dtype=arith.DT_FP32, seed=10 + width)
            await self.run_jobs([job], limit=20000)
            self.report(f"chunks after the {width}-cycle reset", len(job.results))
        self.check_violations()


@pyuvm.test()
class FirstCycleAccess(ResetTest):
    """AXI4-Lite and s_axis transfers offered from the first cycle after reset."""

    async def body(self):
        cocotb.start_soon(self.watch_reset())
        dut = self.dut
        self.csr.polling = False
        await self.cycles(100)
        self.env.ingress.flush()
        dut.rst_n.value = 0
        await self.cycles(5)
        self.env.scoreboard.write(("reset", cycle_now()))
        # a packet is offered on s_axis during reset and the whole sweep
        self.send(3, 0, 0, P)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        read = cocotb.start_soon(self.csr.read(regs.ID))
        write = cocotb.start_soon(self.csr.write(regs.WRR_WEIGHTS, 0x00030102))
        value, resp = await read
        done = cycle_now()
        if (value, resp) != (regs.ID_VALUE, 0):
            raise TestFailure(f"first read after reset returned 0x{value:x} resp {resp}")
        if await write != 0:
            raise TestFailure("first write after reset refused")
        self.report("first read done, cycles after leaving reset", done - self.left_reset_at)
        if done - self.left_reset_at > 12:
            raise TestFailure("first AXI4-Lite read took too long after reset")
        if await self.csr.read32(regs.WRR_WEIGHTS) != 0x00030102:
            raise TestFailure("first write after reset was lost")
        if await self.csr.write(regs.CMD_PUSH, 1) == 0 and \
                not (await self.csr.read32(regs.STATUS)) & regs.STATUS_INIT_DONE:
            raise TestFailure("CMD_PUSH taken during the initialization sweep")
        await self.wait_init()
        await self.drained(200)
        self.expect_reason(3, 0, 0, regs.GROUP_FREE)
        self.poller = cocotb.start_soon(self.csr.poll_completions())
        await self.create(3, children=1)
        self.send(3, 0, 0, P)
        await self.drained(300)
        self.check_violations()


@pyuvm.test()
class IngressEnable(SbrTest):
    """CTRL.ingress_enable at 0 lets the packet in progress finish and holds the next one."""

    async def body(self):
        await self.create(2, children=2, window_log2=3, quota=8)
        full = b"\x80\x3f" * 512
        before = self.env.ingress.accepted
        self.send(2, 0, 0, full)
        self.send(2, 0, 1, full)
        while self.env.ingress.in_progress is None:
            await self.cycles(1)
        await self.csr.write32(regs.CTRL, 0)
        await self.cycles(300)
        taken = self.env.ingress.accepted - before
        if taken != 1 or self.env.ingress.in_progress is not None:
            self.defer(f"{taken} packets accepted with ingress disabled mid-packet, expected 1")
        if int(self.dut.s_axis_tready.value):
            self.defer("s_axis_tready high with ingress disabled")
        await self.csr.write32(regs.CTRL, 1)
        await self.drained(300)
        if len(self.seen(2, 0, "down")) != 1:
            self.defer("the held packet did not complete its chunk after ingress reopened")
