# ============================================================================
# test_traffic.py : many groups at full rate, latency and reconfiguration load
# ============================================================================

import os

import numpy as np
import pyuvm

from sbr_model import arith, regs
from tb.base import SbrTest
from tb.bench import LagMonitor, TestFailure, cycle_now
from tb.traffic import ChunkLatency, Job, OrderedJob, make_payload, order_matters

ACCEPT_TARGET = 0.97
LATENCY_TARGET = 48
CHURN_TARGET = 0.98
CHUNKS = int(os.environ.get("SBR_TRAFFIC_CHUNKS", "9"))

# In reverse child order 15 of 16 contributions are parked and replayed, so the datapath
# spends 31 x 8 cycles on the 16 x 9 stream beats of a chunk.
REVERSE_BOUND = (16 * 9) / (31 * 8)


class Traffic(SbrTest):
    check_events = False

    async def start_groups(self, groups, children, window_log2, quota, chunks, seed,
                           first=0, dtype=arith.DT_BF16, length=1024):
        jobs = []
        for group in range(first, first + groups):
            cfg = await self.create(group, children=children, window_log2=window_log2,
                                    quota=quota)
            jobs.append(Job(self.traffic, group, cfg, chunks=chunks, seed=seed + group,
                            dtype=dtype, length=length))
        return jobs

    def check_latency(self, label):
        latencies = [l for l, _g, _s in self.env.scoreboard.latencies]
        if not latencies:
            raise TestFailure("no latency measured")
        worst = max(latencies)
        self.report(f"{label} worst latency (cycles)", worst)
        self.report(f"{label} mean latency (cycles)", round(sum(latencies) / len(latencies), 1))
        return worst


class FullRateRun(Traffic):
    """64 groups of 16 children, closed loop; chunks 8 on reuse released copies."""

    timeout_cycles = 250_000
    dtype = arith.DT_BF16
    length = 1024

    async def body(self):
        cfg = self.config
        groups = min(64, cfg.groups)
        children = min(16, cfg.max_children)
        quota = cfg.slots // groups
        jobs = await self.start_groups(groups, children, 2, quota, CHUNKS, seed=500,
                                       dtype=self.dtype, length=self.length)
        for job in jobs:
            self.traffic.add(job)
        for job in jobs:
            job.start()
        # measure once the window is open everywhere, up to the last chunks
        await self.cycles(2000)
        ingress = self.env.ingress
        ingress.recording = True
        first_packet, first_cycle = ingress.accepted, cycle_now()
        total = groups * children * CHUNKS
        while ingress.accepted < total * 0.85:
            await self.cycles(500)
        ingress.recording = False
        packets, span = ingress.accepted - first_packet, cycle_now() - first_cycle
        offered, taken = ingress.samples
        acceptance = taken / max(offered, 1)
        self.report("ingress acceptance", round(acceptance, 4))
        self.report("cycles measured", span)
        self.report("cycles with tvalid high", offered)
        element_rate = self.element_rate(packets, span)
        for job in jobs:
            while not job.done.is_set():
                await self.cycles(200)
        await self.settle()
        worst = self.check_latency("full rate")
        drops = sum([await self.csr.read32(regs.drop_count(r)) for r in range(1, 19)])
        self.report("drops", drops)
        results = len(self.seen(kind="down"))
        self.report("results matched with the model", results)
        problems = self.rate_problems(acceptance, element_rate)
        if results != groups * CHUNKS:
            problems.append(f"{results} results for {groups * CHUNKS} chunks")
        # The latency target is set at the default width; at 512 bits it is only reported.
        if self.config.stream_bits == 1024 and worst > LATENCY_TARGET:
            problems.append(f"latency {worst} cycles above {LATENCY_TARGET}")
        if drops:
            problems.append(f"{drops} drops in a run that should have none")
        if problems:
            raise TestFailure("; ".join(problems))

    def element_rate(self, packets, span):
        """Elements taken per cycle, as a share of the 1 KiB BF16 packet rate."""
        beat_bytes = self.config.beat_bytes
        elements = self.length // arith.ELEMENT_BYTES[self.dtype]
        bf16_packet_beats = 1 + -(-1024 // beat_bytes)
        rate = packets * elements / max(span, 1)
        share = rate * bf16_packet_beats / 512
        self.report("packets measured", packets)
        self.report("elements per cycle", round(rate, 3))
        self.report("share of the BF16 element rate", round(share, 4))
        return share

    def rate_problems(self, acceptance, element_rate):
        if acceptance < ACCEPT_TARGET:
            return [f"ingress acceptance {acceptance:.4f} below {ACCEPT_TARGET}"]
        return []


@pyuvm.test()
class FullRate(FullRateRun):
    """1 KiB BF16 contributions: ingress acceptance and latency."""


@pyuvm.test()
class FullRateFp8(FullRateRun):
    """512-byte E4M3 contributions: element rate and latency."""

    timeout_cycles = 400_000
    dtype = arith.DT_FP8_E4M3
    length = 512

    def rate_problems(self, acceptance, element_rate):
        # An FP8 beat holds two datapath rows, so ingress is held back by design and
        # the target is the element rate. It is set at the default width only.
        if self.config.stream_bits == 1024 and element_rate < ACCEPT_TARGET:
            return [f"element rate {element_rate:.4f} of the BF16 rate, below "
                    f"{ACCEPT_TARGET}"]
        return []


@pyuvm.test()
class IsolatedLatency(Traffic):
    """One chunk alone: last contribution to first result beat."""

    async def body(self):
        children = min(16, self.config.max_children)
        jobs = await self.start_groups(1, children, 0, 2, 3, seed=700, first=5)
        await self.run_jobs(jobs, limit=20000)
        await self.settle()
        worst = self.check_latency("isolated")
        # The target is set at the default width; at 512 bits the figure is only reported.
        if self.config.stream_bits == 1024 and worst > LATENCY_TARGET:
            raise TestFailure(f"isolated latency {worst} cycles above {LATENCY_TARGET}")


@pyuvm.test()
class LastChildrenBurst(Traffic):
    """DR-3 with receipts: the last children of 64 groups back to back in every round.

    From the second round on, each last child's header completes its chunk and is the
    last receipt of the chunk one window back, so it brings an ack, a release and, later,
    the sent op of its own chunk.
    """

    timeout_cycles = 300_000
    rounds = 4

    async def body(self):
        cfg = self.config
        groups = min(64, cfg.groups)
        children = min(16, cfg.max_children)
        last = children - 1
        rng = np.random.default_rng(820)
        for group in range(groups):
            await self.create(group, children=children, window_log2=0, quota=2)
        monitor = LagMonitor(self.dut)
        lags = []
        for seq in range(self.rounds):
            for child in range(last):
                for group in range(groups):
                    self.send(group, seq, child, make_payload(rng, arith.DT_BF16, 1024))
            await self.drained(200)
            first = len(monitor.beats)
            for group in range(groups):
                self.send(group, seq, last, make_payload(rng, arith.DT_BF16, 1024))
            await self.drained(400)
            await self.settle()
            lags += monitor.lags(first, first + groups)
        self.report("burst worst header lag (cycles)", max(lags))
        self.report("burst mean header lag (cycles)", round(sum(lags) / len(lags), 1))
        worst = self.check_latency("last-children burst")
        problems = []
        results = len(self.seen(kind="down"))
        if results != groups * self.rounds:
            problems.append(f"{results} results for {groups * self.rounds} chunks")
        late = [(latency, group, seq) for latency, group, seq in self.env.scoreboard.latencies
                if latency > LATENCY_TARGET]
        self.report("chunks later than the target", len(late))
        # The target is set at the default width; at 512 bits the figure is only reported.
        if late and self.config.stream_bits == 1024:
            problems.append(f"{len(late)} chunks later than {LATENCY_TARGET} cycles, worst "
                            f"{worst} (g{max(late)[1]} s{max(late)[2]})")
        if problems:
            raise TestFailure("; ".join(problems))


@pyuvm.test()
class ReconfigChurn(Traffic):
    """100 commands on other groups cost the running groups no packet and at most 2%."""

    timeout_cycles = 200_000

    async def body(self):
        cfg = self.config
        running = min(32, cfg.groups // 2)
        children = min(16, cfg.max_children)
        quota = cfg.slots // (2 * running)
        jobs = await self.start_groups(running, children, 3, quota, 1 << 20, seed=900)
        for job in jobs:
            self.traffic.add(job)
        for job in jobs:
            job.start()
        await self.cycles(3000)
        window = 12000
        base = self.rate(window)
        baseline = await base
        self.report("baseline contributions per cycle", round(baseline, 5))

        start = cycle_now()
        first_taken = len(self.env.ingress.headers)
        others = list(range(running + 8, running + 28))
        await self.churn(others)
        span = cycle_now() - start
        during = sum(1 for when, group in self.env.ingress.headers[first_taken:]
                     if group < running and when >= start) / span
        self.report("churn contributions per cycle", round(during, 5))
        self.report("churn cycles", span)
        for job in jobs:
            job.stopped = True
        self.env.ingress.drop_pending()
        await self.settle()
        lost = 0
        for group in range(running):
            values = await self.csr.group_counters(group)
            lost += values["drops"]
        self.report("drops in running groups", lost)
        ratio = during / baseline
        self.report("throughput ratio", round(ratio, 4))
        problems = []
        if lost:
            problems.append(f"{lost} packets of untouched groups dropped")
        if ratio < CHURN_TARGET:
            problems.append(f"throughput ratio {ratio:.4f} below {CHURN_TARGET}")
        if problems:
            raise TestFailure("; ".join(problems))

    async def rate(self, cycles):
        first = len(self.env.ingress.headers)
        start = cycle_now()
        await self.cycles(cycles)
        taken = sum(1 for when, group in self.env.ingress.headers[first:] if when >= start)
        return taken / cycles

    async def churn(self, groups):
        """Five rounds of twenty commands, each round waited for."""
        count = 0
        held = groups[:5]
        rounds = [
            ("create", regs.CMD_CREATE, dict(children=2, window_log2=1, quota=2,
                                             acc_timeout=0)),
            ("quota", regs.CMD_SET_QUOTA, dict(quota=3)),
            ("modify", regs.CMD_MODIFY, dict(children=2, window_log2=2, epoch=1,
                                             acc_timeout=0)),
            ("modify", regs.CMD_MODIFY, dict(children=3, window_log2=1, epoch=2,
                                             acc_timeout=0)),
        ]
        for name, opcode, fields in rounds:
            commands = [await self.push(opcode, group, **dict(fields,
                                                               mcast_group=0x5000 + group))
                        for group in groups]
            count += len(commands)
            self.logger.info(f"churn: {len(commands)} {name} commands pushed, cycle {cycle_now()}")
            for command in commands:
                status = await self.wait_completion(command, limit=20000)
                if status != regs.ST_OK:
                    raise TestFailure(f"{name} g{command.group} completed with {status}")
        # some groups hold a slot, so their aborts have work to do
        for group in held:
            self.send(group, 0, 0, b"\x80\x3f" * 32, epoch=2)
        # the running groups keep the source busy, so wait a fixed time
        await self.cycles(3000)
        # held groups end by abort, the rest retire
        last = []
        for group in groups:
            if group in held:
                last.append(await self.push(regs.CMD_ABORT, group))
            else:
                last.append(await self.push(regs.CMD_RETIRE, group))
        count += len(last)
        self.logger.info(f"churn: final commands pushed, cycle {cycle_now()}")
        for command in last:
            status = await self.wait_completion(command, limit=20000)
            if status != regs.ST_OK:
                raise TestFailure(f"final command g{command.group} completed with {status}")
        self.report("commands", count)


# ----------------------------------------------------------------------------
# Child-order groups
# ----------------------------------------------------------------------------

class ChildOrderRun(Traffic):
    """Child-order groups at full rate, each chunk's contributions sent in one order."""

    timeout_cycles = 400_000
    order = "child"
    chunks = CHUNKS

    def build_phase(self):
        super().build_phase()
        self.chunk_latency = ChunkLatency("chunk_latency", self)

    def connect_phase(self):
        super().connect_phase()
        self.env.ingress.ap.connect(self.chunk_latency.analysis_export)
        self.env.egress.ap.connect(self.chunk_latency.analysis_export)

    def shape(self):
        """Groups, children, window log2 and quota of the run."""
        cfg = self.config
        children = min(16, cfg.max_children)
        if self.order == "child":
            groups = min(64, cfg.groups)
            return groups, children, 2, cfg.slots // groups
        # At window 1 a chunk holds its own slot and up to children - 1 parking slots,
        # and the chunk before it stays in HOLD until the last child's receipt.
        quota = children + 1
        return min(64, cfg.groups, cfg.slots // quota), children, 0, quota

    async def body(self):
        groups, children, window_log2, quota = self.shape()
        self.report("groups", groups)
        self.report("window", 1 << window_log2)
        self.report("quota", quota)
        jobs = []
        for group in range(groups):
            cfg = await self.create(group, children=children, window_log2=window_log2,
                                    quota=quota, child_order=1)
            jobs.append(self.traffic.add(OrderedJob(self.traffic, group, cfg, self.chunks,
                                                    order=self.order, seed=800 + group,
                                                    length=1024)))
        for job in jobs:
            job.start()

        # measure once the window is open everywhere, up to the last chunks
        await self.cycles(2000)
        ingress = self.env.ingress
        ingress.recording = True
        first_packet, first_cycle = ingress.accepted, cycle_now()
        total = groups * children * self.chunks
        while ingress.accepted < total * 0.85:
            await self.cycles(500)
        ingress.recording = False
        offered, taken = ingress.samples
        acceptance = taken / max(offered, 1)
        self.report("ingress acceptance", round(acceptance, 4))
        self.report("cycles measured", cycle_now() - first_cycle)
        self.report("cycles with tvalid high", offered)
        packets = ingress.accepted - first_packet
        self.report("packets measured", packets)
        # Cycles with tvalid low count here, so this is the rate the datapath kept up with
        # even where the closed loop left the source idle.
        self.report("contribution beats per cycle in the window",
                    round(packets * (1 + self.config.rows) / (cycle_now() - first_cycle), 4))
        # parked contributions whose replay had not been accepted when the window closed
        owed = await self.csr.read32(regs.PARKS) - await self.csr.read32(regs.REPLAYS)
        self.report("replays owed at the end of the window", owed)
        for job in jobs:
            while not job.done.is_set():
                await self.cycles(200)
        await self.settle()
        self.whole_run_rate(total)

        problems = self.rate_problems(acceptance)
        worst = self.latency_figures()
        if self.order == "child" and self.config.stream_bits == 1024 and \
                worst > LATENCY_TARGET:
            problems.append(f"latency {worst} cycles above {LATENCY_TARGET}")
        drops = sum([await self.csr.read32(regs.drop_count(r)) for r in range(1, 19)])
        self.report("drops", drops)
        if drops:
            problems.append(f"{drops} drops in a run that should have none")
        results = len(self.seen(kind="down"))
        self.report("results matched with the model", results)
        if results != groups * self.chunks:
            problems.append(f"{results} results for {groups * self.chunks} chunks")
        for job in jobs:
            problems += job.order_problems()
        sample = jobs[0]
        depends = order_matters(sample.dtype, [sample.payload(0, c) for c in range(children)])
        self.report("elements of chunk 0 whose sum depends on the order", depends)
        if not depends:
            problems.append("the payloads give the same sum in any order")
        problems += await self.park_problems(groups * self.chunks * (children - 1))
        if problems:
            raise TestFailure("; ".join(problems))

    def whole_run_rate(self, packets):
        """Contribution beats per cycle from the first header to the last result beat."""
        first = self.env.ingress.headers[0][0]
        last = max(packet.note["end"] for packet in self.seen(kind="down"))
        beats = packets * (1 + self.config.rows)
        self.report("whole run, contribution beats per cycle", round(beats / (last - first), 4))

    def latency_figures(self):
        latencies = [latency for latency, _g, _s in self.chunk_latency.latencies]
        if not latencies:
            raise TestFailure("no latency measured")
        label = f"{self.order} order"
        worst = max(latencies)
        self.report(f"{label} worst latency (cycles)", worst)
        self.report(f"{label} mean latency (cycles)", round(sum(latencies) / len(latencies), 1))
        self.report(f"{label} chunks timed", len(latencies))
        return worst

    def rate_problems(self, acceptance):
        # The targets are set at the default width; at 512 bits the figures are reported.
        if self.order == "child" and self.config.stream_bits == 1024 and \
                acceptance < ACCEPT_TARGET:
            return [f"ingress acceptance {acceptance:.4f} below {ACCEPT_TARGET}"]
        return []

    async def park_problems(self, most):
        """PARKS and REPLAYS against the contributions that arrived ahead of their turn."""
        parks = await self.csr.read32(regs.PARKS)
        replays = await self.csr.read32(regs.REPLAYS)
        self.report("parks", parks)
        self.report("replays", replays)
        problems = []
        if replays != parks:
            problems.append(f"REPLAYS {replays}, PARKS {parks}: every park is replayed once")
        want = {"child": 0, "reverse": most}.get(self.order)
        if want is not None and parks != want:
            problems.append(f"PARKS {parks}, expected {want}")
        return problems


@pyuvm.test()
class ChildOrderRate(ChildOrderRun):
    """Child-order groups sent in child order: the normal-mode rate and latency targets."""


@pyuvm.test()
class ReverseOrderRate(ChildOrderRun):
    """Reverse child order: acceptance against the datapath bound, latency reported."""

    order = "reverse"
    chunks = 6

    def rate_problems(self, acceptance):
        # every contribution but the first of a chunk costs its rows twice
        _groups, children, _log2, _quota = self.shape()
        rows = self.config.rows
        bound = children * (rows + 1) / ((2 * children - 1) * rows)
        self.report("datapath bound", round(bound, 4))
        self.report("share of the datapath bound", round(acceptance / bound, 4))
        target = ACCEPT_TARGET * REVERSE_BOUND
        if self.config.stream_bits == 1024 and acceptance < target:
            return [f"ingress acceptance {acceptance:.4f} below {target:.4f} "
                    f"({ACCEPT_TARGET} of the datapath bound {REVERSE_BOUND:.4f})"]
        return []


@pyuvm.test()
class RandomOrderRate(ChildOrderRun):
    """Random child order: acceptance and latency reported."""

    order = "random"
    chunks = 6
