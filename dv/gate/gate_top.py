# ============================================================================
# gate_top.py : gate-level reset and main-path tests of sbr_top
# ============================================================================

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from sbr_model import arith, regs
from tb.bench import PERIOD_NS, TestFailure
from tb.traffic import Job, OrderedJob, order_matters
from test_fp8 import Fp8Test, reference

CONTROL_OUTPUTS = ("s_axis_tready", "m_axis_tvalid", "m_axis_tlast", "s_axil_awready",
                   "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid", "irq")
HANDSHAKE_OUTPUTS = ("s_axis_tready", "m_axis_tvalid", "s_axil_awready", "s_axil_wready",
                     "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid")
DATA_INPUTS = ("s_axis_tdata", "s_axis_tkeep", "s_axis_tlast", "s_axis_tuser",
               "s_axil_awaddr", "s_axil_awprot", "s_axil_wdata", "s_axil_wstrb",
               "s_axil_araddr", "s_axil_arprot")
IDLE_INPUTS = ("s_axis_tvalid", "m_axis_tready", "s_axil_awvalid", "s_axil_wvalid",
               "s_axil_bready", "s_axil_arvalid", "s_axil_rready")

RESET_CYCLES = 8
WATCH_CYCLES = 400

BF16 = arith.DT_BF16
E4M3 = arith.DT_FP8_E4M3
E5M2 = arith.DT_FP8_E5M2


def control_problems(dut, in_reset):
    """Control outputs that are unknown now, or handshakes asserted in reset."""
    problems = []
    for name in CONTROL_OUTPUTS:
        value = getattr(dut, name).value
        if not value.is_resolvable:
            problems.append(f"{name} = {value} at {get_sim_time('ns')} ns")
        elif in_reset and name in HANDSHAKE_OUTPUTS and int(value):
            problems.append(f"{name} asserted in reset")
    return problems


# The netlist starts with every flop at X
@cocotb.test()
async def reset_from_x(dut):
    """Every control output is known from the first cycle of reset on, and no handshake
    output is asserted while rst_n is low."""
    dut.rst_n.value = 0
    for name in IDLE_INPUTS + DATA_INPUTS:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
    problems = []

    async def watch(cycles, in_reset):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            problems.extend(control_problems(dut, in_reset))

    # one edge lets the asynchronous reset settle through the reset synchronizer
    await RisingEdge(dut.clk)
    await watch(RESET_CYCLES, in_reset=True)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await watch(WATCH_CYCLES, in_reset=False)
    if problems:
        raise TestFailure(f"{len(problems)} unknown or active control outputs, "
                          f"first {problems[:4]}")


@pyuvm.test()
class GateMainPath(Fp8Test):
    """Root groups of four children with two chunks each: BF16 sum, min and max, E4M3 and
    E5M2 sums carrying special values, and a child-order BF16 sum sent in reverse order."""

    timeout_cycles = 60_000

    # Every control output is watched from the end of the test's own reset
    # to the end of the drain, not only where a driver or monitor samples it
    async def reset(self, cycles=8):
        await super().reset(cycles)
        self.unknown = []
        self.control_watch = cocotb.start_soon(self.watch_control())

    async def watch_control(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.unknown.extend(control_problems(self.dut, in_reset=False))

    async def quiesce(self):
        await super().quiesce()
        self.control_watch.cancel()
        if self.unknown:
            raise TestFailure(f"{len(self.unknown)} unknown control outputs, "
                              f"first {self.unknown[:4]}")

    async def body(self):
        width = len(self.dut.s_axis_tdata)
        if width != self.config.stream_bits:
            raise TestFailure(f"s_axis_tdata has {width} bits, the testbench assumes "
                              f"{self.config.stream_bits} (SBR_DEFINES)")
        children = min(4, self.config.max_children)
        lanes = self.config.lanes

        # Type, operation, payload bytes and share of special values of each group. The
        # E4M3 chunks end on a short low row and the E5M2 ones are 512 bytes long.
        plan = ((BF16, arith.OP_SUM, 256, 0.0),
                (BF16, arith.OP_MIN, 256, 0.0),
                (BF16, arith.OP_MAX, 256, 0.0),
                (E4M3, arith.OP_SUM, 3 * lanes - 5, 0.1),
                (E5M2, arith.OP_SUM, 512, 0.1))
        jobs = []
        for group, (dtype, opcode, length, special) in enumerate(plan):
            cfg = await self.create(group, children=children, window_log2=1, quota=4)
            jobs.append(Job(self.traffic, group, cfg, chunks=2, dtype=dtype, opcode=opcode,
                            length=length, seed=11 + group, special=special))

        # Child-order BF16 sum in reverse order, so that children 3 to 1 of every chunk
        # are parked and replayed after child 0. The quota allows (W + 1) x n slots.
        group = len(plan)
        cfg = await self.create(group, children=children, window_log2=1,
                                quota=3 * children, child_order=1)
        ordered = OrderedJob(self.traffic, group, cfg, chunks=2, order="reverse",
                             dtype=BF16, length=256, seed=11 + group)
        jobs.append(ordered)
        for seq in range(ordered.chunks):
            payloads = [ordered.payload(seq, child) for child in range(children)]
            if not order_matters(BF16, payloads):
                raise TestFailure(f"g{group} s{seq}: the payloads sum alike in any order")

        await self.run_jobs(jobs, limit=30_000)
        await self.drained(extra=8)

        # every result against the model and against NumPy and ml-dtypes
        results = len(self.seen(kind="down"))
        self.report("results", results)
        if results != 2 * len(jobs):
            raise TestFailure(f"{results} downward results, expected {2 * len(jobs)}")
        for job in jobs:
            for seq in range(job.chunks):
                if job is ordered:
                    self.check_child_order(job.group, seq, children)
                else:
                    self.check_reduction(job.group, seq)

        # every contribution but child 0 of an ordered chunk parks once and replays once
        parks = ordered.chunks * (children - 1)
        for name, address in (("PARKS", regs.PARKS), ("REPLAYS", regs.REPLAYS)):
            value = await self.csr.read32(address)
            self.report(name.lower(), value)
            if value != parks:
                raise TestFailure(f"{name} {value}, expected {parks}")

    def check_child_order(self, group, seq, children):
        """An ordered result is one accepted contribution per child summed in child order."""
        packet = self.one(group, seq, "down")
        accepted = sorted((p.header.child, p.payload)
                          for _when, p, outcome in self.env.scoreboard.outcomes
                          if (p.header.group, p.header.seq, p.header.result) == (group, seq, 0)
                          and outcome.reason == 0)
        if [child for child, _payload in accepted] != list(range(children)):
            raise TestFailure(f"g{group} s{seq}: accepted children "
                              f"{[child for child, _payload in accepted]}")
        payloads = [payload for _child, payload in accepted]
        self.expect_payload(packet, reference(arith.OP_SUM, BF16, payloads),
                            f"child-order BF16 sum of {children}")
