# ============================================================================
# test_header_lag.py : header decision lag under one-row packet bursts
# ============================================================================

import numpy as np
import pyuvm

from sbr_model import arith, regs
from tb.base import SbrTest
from tb.bench import LagMonitor, TestFailure
from tb.traffic import make_payload

# Stated lag bounds and one-row packet rate; with replays at most one replay or parking
# release goes between two ops ahead of a header
LAG_BOUND = 57
REPLAY_LAG_BOUND = LAG_BOUND + 49
ALONE_CYCLES_PER_PACKET = 4
OP_CYCLES = 1

GROUPS = 16
CHILDREN = 4
WINDOW_LOG2 = 2
ORDERED = range(GROUPS, GROUPS + 8)


class HeaderLag(SbrTest):
    check_events = False

    async def setup(self):
        self.rng = np.random.default_rng(77)
        self.window = 1 << WINDOW_LOG2
        self.row = self.config.beat_bytes
        for group in range(GROUPS):
            await self.create(group, children=CHILDREN, window_log2=WINDOW_LOG2,
                              quota=2 * self.window)
        self.monitor = LagMonitor(self.dut)

    def burst(self, seqs, children):
        for seq in seqs:
            for child in children:
                for group in range(GROUPS):
                    payload = make_payload(self.rng, arith.DT_BF16, self.row)
                    self.send(group, seq, child, payload)
        return len(seqs) * len(children) * GROUPS

    async def measure(self, label, count, cycles_per_packet, bound=LAG_BOUND):
        first = len(self.monitor.beats)
        await self.drained(200)
        last = first + count
        if len(self.monitor.beats) != last:
            raise TestFailure(f"{label}: {len(self.monitor.beats) - first} header beats "
                              f"seen for {count} packets")
        lags = self.monitor.lags(first, last)
        worst = max(lags)
        span = self.monitor.beats[last - 1] - self.monitor.beats[first]
        rate = span / (count - 1)
        self.report(f"{label} worst lag (cycles)", worst)
        self.report(f"{label} mean lag (cycles)", round(sum(lags) / count, 1))
        self.report(f"{label} cycles per packet", round(rate, 3))
        problems = []
        if worst > bound:
            problems.append(f"{label}: header lag {worst} cycles above {bound}")
        if rate > cycles_per_packet:
            problems.append(f"{label}: {rate:.3f} cycles per packet, slower than "
                            f"{cycles_per_packet}")
        return problems

    async def check_drops(self):
        drops = sum([await self.csr.read32(regs.drop_count(r)) for r in range(1, 19)])
        self.report("drops", drops)
        return [f"{drops} drops in a run that should have none"] if drops else []


@pyuvm.test()
class OneRowAlone(HeaderLag):
    """One-row packets back to back with no spawned op: no chunk completes."""

    async def body(self):
        await self.setup()
        count = self.burst(range(self.window), range(CHILDREN - 1))
        problems = await self.measure("alone", count, ALONE_CYCLES_PER_PACKET)
        self.burst(range(self.window), [CHILDREN - 1])
        await self.drained(200)
        await self.settle()
        problems += await self.check_drops()
        if problems:
            raise TestFailure("; ".join(problems))


@pyuvm.test()
class OneRowWithAcks(HeaderLag):
    """A second wave of one-row chunks whose receipt acks, releases and sent ops compete."""

    async def body(self):
        await self.setup()
        self.burst(range(self.window), range(CHILDREN))
        await self.drained(200)
        await self.settle()
        # Every packet of the second wave spawns the receipt ack of its child in
        # the held chunk one window back; the last ack of a chunk spawns its
        # release, and each completed chunk brings one sent op.
        ops_per_packet = 1 + 1 + 2 / CHILDREN
        count = self.burst(range(self.window, 2 * self.window), range(CHILDREN))
        problems = await self.measure("with acks", count,
                                      max(ALONE_CYCLES_PER_PACKET, OP_CYCLES * ops_per_packet))
        await self.settle()
        problems += await self.check_drops()
        if problems:
            raise TestFailure("; ".join(problems))


@pyuvm.test()
class OneRowWithReplays(HeaderLag):
    """The second wave of OneRowWithAcks while child-order chunks replay their parked runs."""

    async def body(self):
        await self.setup()
        for group in ORDERED:
            await self.create(group, children=CHILDREN, window_log2=WINDOW_LOG2, child_order=1,
                              quota=(self.window + 1) * CHILDREN)
        self.burst(range(self.window), range(CHILDREN))
        for seq in range(self.window):
            for child in reversed(range(1, CHILDREN)):
                for group in ORDERED:
                    self.send(group, seq, child, self.ordered_row())
        await self.drained(200)
        await self.settle()

        # child 0 of each ordered chunk folds and starts the replays of children 1 to 3
        count = 0
        for seq in range(self.window, 2 * self.window):
            count += self.burst([seq], [0])
            for group in ORDERED:
                self.send(group, seq - self.window, 0, self.ordered_row())
            count += len(ORDERED)
            count += self.burst([seq], range(1, CHILDREN))
        problems = await self.measure("with replays", count, float("inf"),
                                      bound=REPLAY_LAG_BOUND)
        await self.settle()
        # The monitor pairs header beats with decisions in order, which holds only if a
        # replay's decision is not counted as one.
        decisions, beats = len(self.monitor.decisions), len(self.monitor.beats)
        if decisions != beats:
            problems.append(f"{decisions} decisions counted for {beats} header beats, so the "
                            "lags cannot be paired")
        problems += await self.check_drops()
        if problems:
            raise TestFailure("; ".join(problems))

    def ordered_row(self):
        return make_payload(self.rng, arith.DT_BF16, self.row)
