# ============================================================================
# test_review_latency.py : result latency behind the last child's burst
# ============================================================================

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

from sbr_model import arith
from sbr_model.packet import Header
from tb.bench import TestFailure, cycle_now
from tb.traffic import make_payload
from test_review import ChildOrderReview, ReviewTest

LATENCY_TARGET = 48
# replays outstanding at most, and cycles from the decision that leaves a replay waiting
# to its own decision
REPLAY_CREDITS = 4
REPLAY_ISSUE = 11
HEADER_MASK = (1 << 128) - 1


@pyuvm.test()
class LastChildLatency(ReviewTest):
    """R2-6, DR-3: 64 groups of 16 children, the last child's packets back to back."""

    timeout_cycles = 120_000

    async def body(self):
        groups = min(64, self.config.groups)
        children = min(16, self.config.max_children)
        rng = np.random.default_rng(160)
        for group in range(groups):
            await self.create(group, children=children, quota=2)

        # every child but the last, then the last child's burst
        for child in range(children - 1):
            for group in range(groups):
                self.send(group, 0, child, make_payload(rng, arith.DT_BF16, 1024))
        await self.drained(200)
        self.ends = {}
        self.firsts = {}
        watch = cocotb.start_soon(self.watch())
        last = children - 1
        for group in range(groups):
            self.send(group, 0, last, make_payload(rng, arith.DT_BF16, 1024))
        await self.drained(400)
        await self.settle()
        watch.cancel()

        latencies = {}
        for group in range(groups):
            if group not in self.firsts or group not in self.ends:
                raise TestFailure(f"g{group}: no result or no last contribution seen")
            latencies[group] = self.firsts[group] - self.ends[group]
        worst = max(latencies, key=latencies.get)
        self.report("worst latency, cycles", latencies[worst])
        self.report("worst latency group", worst)
        self.report("mean latency, cycles", round(sum(latencies.values()) / groups, 1))
        late = {g: v for g, v in latencies.items() if v > LATENCY_TARGET}
        # The target is set at the default width; at 512 bits the figure is only reported.
        if late and self.config.stream_bits == 1024:
            raise TestFailure(f"{len(late)} results later than {LATENCY_TARGET} cycles, "
                              f"worst {latencies[worst]} (g{worst})")

    async def watch(self):
        """Last beat of each last contribution and first beat of each result, same clock edge."""
        dut = self.dut
        inside = None
        sending = False
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
                if inside is None:
                    inside = Header.from_int(int(dut.s_axis_tdata.value) & HEADER_MASK).group
                if int(dut.s_axis_tlast.value):
                    self.ends[inside] = cycle_now()
                    inside = None
            if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
                if not sending:
                    h = Header.from_int(int(dut.m_axis_tdata.value) & HEADER_MASK)
                    if h.result and not h.retransmit and not h.notify:
                        self.firsts.setdefault(h.group, cycle_now())
                sending = not int(dut.m_axis_tlast.value)


@pyuvm.test()
class ReplayRunLatency(ChildOrderReview):
    """Isolated child-order chunks whose last contribution starts k replays."""

    timeout_cycles = 120_000
    data_seed = 2700

    async def body(self):
        children = self.child_count
        runs = sorted({k for k in (0, 1, 2, 4, 8, children - 1) if k < children})
        for group, run in enumerate(runs):
            await self.create_ordered(group, quota=children)

        # children above the last one park, those below fold in order
        figures = {}
        for group, run in enumerate(runs):
            last = children - 1 - run
            for child in range(last):
                self.contribute(group, 0, child)
            for child in reversed(range(last + 1, children)):
                self.contribute(group, 0, child)
            await self.drained(200)
            self.contribute(group, 0, last)
            await self.drained(200)
            await self.settle()
            self.check_ordered(group, 0)
            timed = [latency for latency, g, _s in self.chunk_latency.latencies if g == group]
            if len(timed) != 1:
                raise TestFailure(f"g{group}: {len(timed)} results timed")
            figures[run] = timed[0]
            self.report(f"latency with {run} replays (cycles)", timed[0])
            self.report(f"bound with {run} replays (cycles)", self.replay_bound(run))
        if len(runs) > 1:
            longest = runs[-1]
            self.report("cycles per replay",
                        round((figures[longest] - figures[0]) / longest, 2))
        # With nothing parked the chunk is a normal one. The bound of a run of k replays
        # is stated, like the target, for the default width.
        if self.config.stream_bits != 1024:
            return
        late = {run: latency for run, latency in figures.items()
                if latency > self.replay_bound(run)}
        if late:
            raise TestFailure(f"latency above the bound for runs of {sorted(late)} replays: "
                              + ", ".join(f"{late[run]} > {self.replay_bound(run)}"
                                          for run in sorted(late)))

    def replay_bound(self, run):
        """L_0 + REPLAY_CREDITS x D_r + k x (D_r + I) of the specification."""
        replay_cycles = 4 * -(-self.config.rows // 4)
        return LATENCY_TARGET + REPLAY_CREDITS * replay_cycles + run * (replay_cycles +
                                                                         REPLAY_ISSUE)
