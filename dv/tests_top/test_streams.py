# ============================================================================
# test_streams.py : two ingress and two egress streams
# ============================================================================

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge

import test_commands
import test_header_lag
import test_review_latency
import test_traffic
from sbr_model import arith, regs
from sbr_model.packet import max_payload
from tb.base import SbrTest
from tb.bench import RawEgressCapture, TestFailure, cycle_now
from tb.traffic import Job, int_sum, ints, make_payload, ordered_sum, spread_payload
from test_fp8 import reference
from test_traffic import ACCEPT_TARGET, LATENCY_TARGET

# Two-stream bounds of the specification (latency, header lag and abort bounds)
LAG_BOUND = 89
REPLAY_LAG_BOUND = LAG_BOUND + 81
ABORT_EXTRA = 52

FP8_TYPES = (arith.DT_FP8_E4M3, arith.DT_FP8_E5M2)
ALL_TYPES = (arith.DT_FP32, arith.DT_BF16, arith.DT_FP16, arith.DT_INT32) + FP8_TYPES
NAMES = {arith.DT_FP32: "FP32", arith.DT_BF16: "BF16", arith.DT_FP16: "FP16",
         arith.DT_INT32: "INT32", arith.DT_FP8_E4M3: "E4M3", arith.DT_FP8_E5M2: "E5M2"}


def by_child(packet):
    """Children of one chunk on both streams, half on each."""
    return packet.header.child % 2


def by_group(packet):
    """Every contribution of a group on one stream, the groups split evenly."""
    return packet.header.group % 2


def by_child_and_group(packet):
    """Children of one chunk on both streams, and one child's groups alternating."""
    return (packet.header.child + packet.header.group) % 2


def reference_sum(dtype, payloads):
    """Sum of the payloads in the given order, from NumPy and ml-dtypes."""
    if dtype == arith.DT_INT32:
        return int_sum(*payloads)
    if dtype in (arith.DT_FP32, arith.DT_FP16):
        return ordered_sum(dtype, payloads)
    return reference(arith.OP_SUM, dtype, payloads)


# ----------------------------------------------------------------------------
# Two-stream base
# ----------------------------------------------------------------------------

class TwoStreams:
    """Routes the packets of a test over both streams and reports each stream.

    Mixed in ahead of a test class, so the test runs as at one stream with its
    packets split by route().
    """

    route = staticmethod(by_child)

    async def body(self):
        self.start_streams()
        await super().body()
        self.report_streams()

    def start_streams(self):
        if self.config.streams < 2:
            raise TestFailure(f"{type(self).__name__} needs a two-stream build, this one has "
                              f"{self.config.streams}")
        self.env.ingress.route = self.route
        self.env.egress.use(self.config.streams)
        for stream in self.env.ingress.streams:
            stream.samples = [0, 0]

    def stream_acceptance(self):
        figures = []
        for stream in self.env.ingress.streams:
            offered, taken = stream.samples
            figure = taken / max(offered, 1)
            self.report(f"stream {stream.index} ingress acceptance", round(figure, 4))
            self.report(f"stream {stream.index} cycles with tvalid high", offered)
            figures.append(figure)
        return figures

    def report_streams(self):
        for stream in self.env.ingress.streams:
            self.report(f"stream {stream.index} packets in", stream.accepted)
        for index, count in enumerate(self.env.egress.stream_packets):
            self.report(f"stream {index} packets out", count)

    def acceptance_problems(self, target):
        figures = self.stream_acceptance()
        # The targets are set at the default width; at 512 bits the figures are reported.
        if self.config.stream_bits != 1024:
            return []
        return [f"stream {index} acceptance {figure:.4f} below {target:.4f}"
                for index, figure in enumerate(figures) if figure < target]


class StreamTest(TwoStreams, SbrTest):
    async def body(self):
        self.start_streams()
        await self.run()
        self.report_streams()

    async def run(self):
        raise NotImplementedError

    async def hold_inside(self, stream, limit=2000):
        """Pause a stream's source once a packet is in progress on it."""
        start = cycle_now()
        while stream.in_progress is None:
            if cycle_now() - start > limit:
                raise TestFailure(f"no packet in progress on stream {stream.index}")
            await self.cycles(1)
        stream.source.pause = True

    async def both_idle(self, limit=50000):
        """Wait until neither stream has a packet queued or in progress."""
        start = cycle_now()
        while self.env.ingress.busy():
            if cycle_now() - start > limit:
                raise TestFailure(f"s_axis still busy after {limit} cycles")
            await self.cycles(4)


# ----------------------------------------------------------------------------
# Rates
# ----------------------------------------------------------------------------

@pyuvm.test()
class FullRate(TwoStreams, test_traffic.FullRateRun):
    """1 KiB BF16 from 16 children of 64 groups, each chunk's children on both streams."""

    def rate_problems(self, acceptance, element_rate):
        return self.acceptance_problems(ACCEPT_TARGET)


@pyuvm.test()
class Fp8Rate(TwoStreams, test_traffic.FullRateRun):
    """512-byte E4M3 against the two-stream BF16 element rate."""

    timeout_cycles = 400_000
    dtype = arith.DT_FP8_E4M3
    length = 512

    def element_rate(self, packets, span):
        # The base figure is a share of one stream's BF16 rate; both streams carry twice that.
        share = super().element_rate(packets, span) / self.config.streams
        self.report("share of the two-stream BF16 element rate", round(share, 4))
        return share

    def rate_problems(self, acceptance, element_rate):
        self.stream_acceptance()
        if self.config.stream_bits == 1024 and element_rate < ACCEPT_TARGET:
            return [f"element rate {element_rate:.4f} of the two-stream BF16 rate, below "
                    f"{ACCEPT_TARGET}"]
        return []


@pyuvm.test()
class ReverseOrderRate(TwoStreams, test_traffic.ChildOrderRun):
    """Reverse child order on both streams against the datapath bound.

    Each group sends on one stream, so every chunk arrives in exact reverse order
    and 15 of its 16 contributions are parked.
    """

    order = "reverse"
    chunks = 6
    route = staticmethod(by_group)

    def rate_problems(self, acceptance):
        _groups, children, _log2, _quota = self.shape()
        rows = self.config.rows
        bound = children * (rows + 1) / ((2 * children - 1) * rows)
        self.report("datapath bound", round(bound, 4))
        for index, figure in enumerate(self.stream_acceptance()):
            self.report(f"stream {index} share of the datapath bound", round(figure / bound, 4))
        return self.acceptance_problems(ACCEPT_TARGET * test_traffic.REVERSE_BOUND)


@pyuvm.test()
class Churn(TwoStreams, test_traffic.ReconfigChurn):
    """100 commands on other groups while the running groups send on both streams."""


# ----------------------------------------------------------------------------
# Latency and bounds
# ----------------------------------------------------------------------------

@pyuvm.test()
class BurstLatency(TwoStreams, test_traffic.LastChildrenBurst):
    """The last children of all groups back to back, alternating over both streams."""

    route = staticmethod(by_child_and_group)


class TwoStreamLag(TwoStreams):
    """Header-lag cases held to the two-stream bounds in place of the one-stream ones."""

    async def measure(self, label, count, cycles_per_packet, bound=test_header_lag.LAG_BOUND):
        bound = {test_header_lag.LAG_BOUND: LAG_BOUND,
                 test_header_lag.REPLAY_LAG_BOUND: REPLAY_LAG_BOUND}[bound]
        return await super().measure(label, count, cycles_per_packet, bound)


@pyuvm.test()
class LagTwoStreams(TwoStreamLag, test_header_lag.OneRowWithAcks):
    """One-row packets with their acks, releases and sent ops on both streams."""


@pyuvm.test()
class LagAloneTwoStreams(TwoStreamLag, test_header_lag.OneRowAlone):
    """One-row packets back to back on both streams with no spawned op."""


@pyuvm.test()
class LagReplaysTwoStreams(TwoStreamLag, test_header_lag.OneRowWithReplays):
    """The one-row packets with acks on both streams while child-order chunks replay."""


@pyuvm.test()
class ReplayLatency(TwoStreams, test_review_latency.ReplayRunLatency):
    """Isolated child-order chunks with k replays after the last contribution.

    Each group sends on one stream, so the runs alternate between the streams.
    """

    route = staticmethod(by_group)

    def replay_bound(self, run):
        """L_0 + REPLAY_CREDITS x D_r + k x (D_r + I), with D_r counted in double rows."""
        double_rows = -(-self.config.rows // 2)
        replay_cycles = 4 * -(-double_rows // 4)
        return (LATENCY_TARGET + test_review_latency.REPLAY_CREDITS * replay_cycles
                + run * (replay_cycles + test_review_latency.REPLAY_ISSUE))


@pyuvm.test()
class AbortTwoStreams(TwoStreams, test_commands.AbortBound):
    """An abort of a busy group under traffic on both streams, against the two-stream bound."""

    bound_extra = ABORT_EXTRA


# ----------------------------------------------------------------------------
# Same-cycle arrivals
# ----------------------------------------------------------------------------

@pyuvm.test()
class SameCycle(StreamTest):
    """Two contributions of one chunk taken in one cycle, stream 0 decided first.

    A third child opens each chunk, so the sum depends on which of the two is
    added first. The child on stream 0 has the higher index, so neither child order
    nor stream 1 first gives the expected sum.
    """

    async def run(self):
        rng = np.random.default_rng(2201)
        group = 6
        await self.create(group, children=3, window_log2=4, quota=16)
        self.chunks = []
        seq = 0
        problems = []
        for dtype in ALL_TYPES:
            for length in self.lengths(dtype):
                payloads = self.payloads(rng, dtype, length)
                problems += await self.chunk(group, seq, dtype, payloads)
                seq += 1
        await self.settle()
        for seq, dtype, payloads in self.chunks:
            found = self.seen(group, seq, "down")
            if len(found) != 1:
                problems.append(f"{NAMES[dtype]} s{seq}: {len(found)} results")
                continue
            want = reference_sum(dtype, payloads)
            if found[0].payload != want:
                problems.append(f"{NAMES[dtype]} s{seq}: result is not the sum with the "
                                "stream-0 contribution first")
        self.report("chunks with two headers in one cycle", len(self.chunks))
        if problems:
            raise TestFailure("; ".join(problems[:6]))

    def lengths(self, dtype):
        # the longest payload, and three beats, which leaves the last double row half used
        longest = max_payload(dtype)
        return (longest, min(longest, 3 * self.config.beat_bytes))

    def payloads(self, rng, dtype, length):
        """Opening, stream-0 and stream-1 payloads whose sum depends on the order.

        Three E4M3 values always sum exactly in FP32, so only E4M3 shows no order.
        """
        for _ in range(20):
            if dtype in (arith.DT_FP32, arith.DT_BF16, arith.DT_FP16):
                parts = [spread_payload(rng, dtype, length) for _ in range(3)]
            else:
                parts = [make_payload(rng, dtype, length) for _ in range(3)]
            if dtype == arith.DT_FP8_E5M2:
                # a large pair that cancels beside a small value
                parts[0] = bytes([0x78]) * 8 + parts[0][8:]
                parts[1] = bytes([0xF8]) * 8 + parts[1][8:]
                parts[2] = bytes([0x04]) * 8 + parts[2][8:]
            swapped = reference_sum(dtype, [parts[0], parts[2], parts[1]])
            if dtype in (arith.DT_INT32, arith.DT_FP8_E4M3) or \
                    reference_sum(dtype, parts) != swapped:
                return parts
        raise TestFailure(f"{NAMES[dtype]}: no payloads whose sum depends on the order")

    async def chunk(self, group, seq, dtype, payloads):
        opening, first, second = payloads
        self.send(group, seq, 2, opening, dtype=dtype, stream=0)
        await self.both_idle()
        await self.cycles(40)
        taken = len(self.env.ingress.header_streams)
        self.send(group, seq, 1, first, dtype=dtype, stream=0)
        self.send(group, seq, 0, second, dtype=dtype, stream=1)
        await self.both_idle()
        await self.cycles(40)
        self.chunks.append((seq, dtype, payloads))
        pair = self.env.ingress.header_streams[taken:taken + 2]
        if len(pair) != 2 or pair[0][0] != pair[1][0]:
            return [f"{NAMES[dtype]} s{seq}: headers taken at {pair}, not in one cycle"]
        return []


# ----------------------------------------------------------------------------
# Held and paused streams
# ----------------------------------------------------------------------------

@pyuvm.test()
class HeldEgress(StreamTest):
    """Each egress stream in turn held for thousands of cycles while the other sends.

    A hold starts between packets of the held stream. From two cycles after its
    tready falls, no packet may be presented on it, and every group must get
    results on the other stream.
    """

    timeout_cycles = 200_000
    hold_cycles = 5000

    async def run(self):
        cfg = self.config
        groups = min(16, cfg.groups)
        children = min(4, cfg.max_children)
        quota = min(4, cfg.slots // groups)
        jobs = []
        for group in range(groups):
            config = await self.create(group, children=children, window_log2=1, quota=quota)
            jobs.append(self.traffic.add(Job(self.traffic, group, config, chunks=1 << 20,
                                             seed=300 + group, length=1024)))
        for job in jobs:
            job.start()
        await self.cycles(1500)
        problems = []
        for held in (1, 0):
            problems += await self.hold(held, jobs)
            await self.cycles(1000)
        for job in jobs:
            job.stopped = True
        self.env.ingress.drop_pending()
        await self.settle()
        if problems:
            raise TestFailure("; ".join(problems))

    async def hold(self, held, jobs):
        other = 1 - held
        sink = self.env.egress.sinks[held]
        bus = sink.bus
        waited = 0
        while int(bus.tvalid.value):
            waited += 1
            if waited > 2000:
                raise TestFailure(f"stream {held} never idle between packets")
            await FallingEdge(self.dut.clk)
        sink.pause = True
        start = cycle_now()
        presented = []

        async def watch():
            while True:
                await FallingEdge(self.dut.clk)
                if int(bus.tvalid.value) and cycle_now() > start + 2:
                    presented.append(cycle_now())

        task = cocotb.start_soon(watch())
        results = {job.group: len(job.results) for job in jobs}
        sent = self.env.egress.stream_packets[other]
        await self.cycles(self.hold_cycles // 2)
        halfway = {job.group: len(job.results) for job in jobs}
        await self.cycles(self.hold_cycles - self.hold_cycles // 2)
        task.cancel()
        sink.pause = False
        carried = self.env.egress.stream_packets[other] - sent
        self.report(f"stream {held} held, results on stream {other}",
                    sum(len(job.results) - results[job.group] for job in jobs))
        self.report(f"stream {held} held, packets on stream {other}", carried)
        problems = []
        if presented:
            problems.append(f"{len(presented)} cycles with a packet presented on held stream "
                            f"{held}, first at cycle {presented[0]}")
        idle = [job.group for job in jobs if len(job.results) == halfway[job.group]]
        if idle:
            problems.append(f"groups {idle} got no result in the second half of the hold of "
                            f"stream {held}")
        return problems


@pyuvm.test()
class PausedStaleSlot(RawEgressCapture, StreamTest):
    """DR-30: a paused packet of an aborted group holds nothing on the other stream.

    Every slot but one holds an open chunk of a filler group. A packet of group A
    takes the last slot on stream 0 and pauses mid-packet. A is aborted, so the
    slot comes back and group B takes it with contributions on stream 1, followed
    by the completions of filler chunks. Stream 1 must take them all at full rate
    and B's result must leave within the pause. A retransmission after the pause
    then reads the slot back as a copy of B's result.
    """

    timeout_cycles = 600_000
    pause_cycles = 5000
    stale = 0
    fresh = 1

    async def run(self):
        cfg = self.config
        rng = np.random.default_rng(3001)
        length = 1024
        raw = self.raw
        await self.create(self.stale, children=2, window_log2=0, quota=1)
        await self.create(self.fresh, children=2, window_log2=0, quota=1)
        fillers = await self.fill(rng, length, cfg.slots - 1)
        await self.expect_free(1, "with one slot left by the filler chunks")

        # Group A takes the last slot and pauses after two payload beats
        zero = self.env.ingress.streams[0]
        one = self.env.ingress.streams[1]
        base = zero.beats
        self.send(self.stale, 0, 0, make_payload(rng, arith.DT_BF16, length), stream=0)
        while zero.beats < base + 3:
            await self.cycles(1)
        zero.source.pause = True
        paused_at = cycle_now()
        await self.cycles(8)
        if zero.in_progress is None:
            raise TestFailure("group A's packet ended before the pause")
        await self.expect_free(0, "with group A's packet paused")

        # Abort A; the slot comes back through quarantine
        await self.command(regs.CMD_ABORT, self.stale)
        start = cycle_now()
        while await self.csr.read32(regs.FREE_SLOTS) & 0x7FF != 1:
            if cycle_now() - start > 2000:
                raise TestFailure("the slot of aborted group A never came back")
            await self.cycles(16)
        self.report("slot back after the pause started (cycles)", cycle_now() - paused_at)

        # Group B and filler completions on stream 1
        completions = fillers[:32]
        one.samples = [0, 0]
        self.env.ingress.recording = True
        burst_at = cycle_now()
        for child in range(2):
            self.send(self.fresh, 0, child, make_payload(rng, arith.DT_BF16, length), stream=1)
        for group, seq in completions:
            self.send(group, seq, 1, make_payload(rng, arith.DT_BF16, length), stream=1)
        while one.queued or one.in_progress is not None:
            if cycle_now() - paused_at > self.pause_cycles:
                break
            await self.cycles(4)
        self.env.ingress.recording = False
        taken_at = cycle_now()
        offered, taken = one.samples
        acceptance = taken / max(offered, 1)
        self.report("stream 1 acceptance while stream 0 is paused", round(acceptance, 4))
        self.report("stream 1 burst cycles", taken_at - burst_at)
        problems = []
        if one.queued or one.in_progress is not None:
            problems.append("stream 1 still holds packets at the end of the pause")
        if cfg.stream_bits == 1024 and acceptance < ACCEPT_TARGET:
            problems.append(f"stream 1 acceptance {acceptance:.4f} while stream 0 is paused, "
                            f"below {ACCEPT_TARGET}")
        while cycle_now() - paused_at < self.pause_cycles:
            await self.cycles(16)
        first = [packet for packet in raw.packets if packet.header.group == self.fresh
                 and packet.mcast and not packet.header.notify]
        if not first:
            problems.append("group B's result did not leave during the pause")
        else:
            self.report("group B's result after the pause started (cycles)",
                        first[0].note["end"] - paused_at)

        # Resume A, then read B's slot back
        zero.source.pause = False
        await self.both_idle()
        await self.cycles(200)
        self.send(self.fresh, 0, 0, make_payload(rng, arith.DT_BF16, length), stream=1,
                  retransmit=1)
        await self.settle()
        copies = [packet for packet in raw.packets if packet.header.group == self.fresh
                  and not packet.mcast and not packet.header.notify]
        if len(copies) != 1:
            problems.append(f"{len(copies)} copies of group B's result, expected 1")
        elif first and copies[0].payload != first[0].payload:
            problems.append("the copy of group B's result differs from the result")
        if problems:
            raise TestFailure("; ".join(problems))

    async def filler_chunks(self, count, children):
        """Creates filler groups above the fresh group, a window of chunks each."""
        window_log2 = min(4, self.config.max_window.bit_length() - 1)
        window = 1 << window_log2
        chunks = []
        group = self.fresh + 1
        while len(chunks) < count:
            if group >= self.config.groups:
                raise TestFailure(f"{self.config.groups} groups cannot hold {count} chunks")
            await self.create(group, children=children, window_log2=window_log2, quota=window)
            chunks += [(group, seq) for seq in range(min(window, count - len(chunks)))]
            group += 1
        return chunks

    async def fill(self, rng, length, count):
        """Open chunks of filler groups, one contribution each, on both streams."""
        chunks = await self.filler_chunks(count, children=2)
        for index, (group, seq) in enumerate(chunks):
            self.send(group, seq, 0, make_payload(rng, arith.DT_BF16, length),
                      stream=index % 2)
        await self.both_idle(limit=40 * count + 5000)
        await self.cycles(200)
        return chunks


@pyuvm.test()
class GenerationWrapPause(PausedStaleSlot):
    """A paused packet is discarded after its slot's generation wraps back.

    Every slot but one holds a chunk in HOLD. A packet of group 0 takes the last
    slot on stream 0 and pauses mid-packet, and group 0 is aborted. Group 5 then
    allocates and releases that slot until its generation has changed 256 times
    since the paused packet was decided. The paused packet ends only after the
    last allocation, and group 5's result must still be the sum of its own two
    contributions.
    """

    fresh = 5
    reused_chunks = 127
    length = 256

    async def run(self):
        cfg = self.config
        rng = np.random.default_rng(3017)
        raw = self.raw
        zero = self.env.ingress.streams[0]
        one = self.env.ingress.streams[1]
        await self.create(self.stale, children=2, window_log2=0, quota=2)
        await self.create(self.fresh, children=2, window_log2=0, quota=1)
        await self.hold_slots(rng, cfg.slots - 1)
        await self.expect_free(1, "with one slot left by the held chunks")

        # Group 0 takes the last slot and pauses after two payload beats
        paused = np.full(256, 1.0e30, dtype=np.float32).tobytes()
        packet = self.send(self.stale, 0, 0, paused, dtype=arith.DT_FP32, stream=0)
        total_beats = len(packet.beat_list(cfg.beat_bytes))
        base = zero.beats
        while zero.beats < base + 3:
            await self.cycles(1)
        zero.source.pause = True
        await self.cycles(8)
        taken = zero.beats - base
        if zero.in_progress is None or taken >= total_beats:
            raise TestFailure("group 0's packet ended before the pause")
        await self.expect_free(0, "with group 0's packet paused")

        # Abort group 0 to release the slot under the paused packet
        await self.command(regs.CMD_ABORT, self.stale)
        await self.free_slots_reach(1, "the slot of aborted group 0 never came back")
        await self.cycles(100)

        # The abort's release, 127 chunks that take and release the slot and the last
        # allocation change its generation 256 times, back to its value at the pause.
        for seq in range(self.reused_chunks):
            for child in range(2):
                self.send(self.fresh, seq, child, self.contribution(rng), dtype=arith.DT_FP32,
                          stream=1)
            await self.result_of(self.fresh, seq)
            await self.cycles(64)
            for child in range(2):
                self.send(self.fresh, seq + 1, child, self.contribution(rng),
                          dtype=arith.DT_FP32, stream=1)
            await self.stream_idle(one)
            await self.free_slots_reach(1, f"group 5's slot of chunk {seq} was never released")
            await self.cycles(100)

        # Last allocation
        last = self.reused_chunks
        first = self.contribution(rng)
        self.send(self.fresh, last, 0, first, dtype=arith.DT_FP32, stream=1)
        await self.stream_idle(one)
        await self.free_slots_reach(0, f"chunk {last} of group 5 took no slot")
        self.report("allocations of the slot by group 5", last + 1)
        if zero.in_progress is None or zero.beats - base != taken:
            raise TestFailure("group 0's packet moved on stream 0 during the pause")

        # Resume group 0's packet, then complete group 5's chunk
        zero.source.pause = False
        await self.stream_idle(zero)
        problems = []
        if zero.beats - base != total_beats:
            problems.append(f"group 0's packet took {zero.beats - base} beats, expected "
                            f"{total_beats}")
        self.report("beats of the paused packet sent after the wrap", zero.beats - base - taken)
        await self.cycles(200)
        second = self.contribution(rng)
        self.send(self.fresh, last, 1, second, dtype=arith.DT_FP32, stream=1)
        await self.result_of(self.fresh, last)
        await self.cycles(200)
        found = [packet for packet in raw.packets if packet.header.group == self.fresh
                 and packet.header.seq == last and packet.mcast and not packet.header.notify]
        want = reference_sum(arith.DT_FP32, [first, second])
        if len(found) != 1:
            problems.append(f"{len(found)} results of group 5 chunk {last}, expected 1")
        elif found[0].payload != want:
            seen = np.frombuffer(found[0].payload, dtype=np.float32)
            wrong = np.flatnonzero(seen.view(np.uint32) !=
                                   np.frombuffer(want, dtype=np.float32).view(np.uint32))
            problems.append(f"group 5 chunk {last}: {len(wrong)} of {len(seen)} elements "
                            "differ from the sum of its two contributions, element "
                            f"{wrong[0]} reads {seen[wrong[0]]:g}")
        if problems:
            raise TestFailure("; ".join(problems))

    def contribution(self, rng):
        return make_payload(rng, arith.DT_FP32, self.length)

    async def hold_slots(self, rng, count):
        """Chunks of one-child groups, each completed at once and left in HOLD."""
        chunks = await self.filler_chunks(count, children=1)
        for group, seq in chunks:
            self.send(group, seq, 0, ints(rng, 8), dtype=arith.DT_INT32, stream=1)
        await self.both_idle(limit=40 * count + 5000)
        for group, seq in chunks:
            await self.result_of(group, seq)
        await self.cycles(200)

    async def result_of(self, group, seq, limit=5000):
        start = cycle_now()
        while not any(packet.header.group == group and packet.header.seq == seq
                      and packet.mcast and not packet.header.notify
                      for packet in self.raw.packets):
            if cycle_now() - start > limit:
                raise TestFailure(f"no result of g{group} s{seq} after {limit} cycles")
            await self.cycles(8)

    async def stream_idle(self, stream, limit=20000):
        start = cycle_now()
        while stream.queued or stream.in_progress is not None:
            if cycle_now() - start > limit:
                raise TestFailure(f"stream {stream.index} still busy after {limit} cycles")
            await self.cycles(4)

    async def free_slots_reach(self, count, failure, limit=2000):
        start = cycle_now()
        while await self.csr.read32(regs.FREE_SLOTS) & 0x7FF != count:
            if cycle_now() - start > limit:
                raise TestFailure(failure)
            await self.cycles(16)


@pyuvm.test()
class IngressEnablePerStream(StreamTest):
    """Each stream's CTRL.ingress_enable bit closes that stream alone between packets.

    The bit is cleared while a packet is in progress on its stream, so that packet
    is taken to its end, the next one is held, and the other stream keeps taking
    packets.
    """

    async def run(self):
        cfg = self.config
        rng = np.random.default_rng(5150)
        length = 1024
        both = (1 << cfg.streams) - 1
        problems = []
        for closed in range(cfg.streams):
            group = 2 + closed
            await self.create(group, children=4, window_log2=1, quota=4)
            other = 1 - closed
            held = self.env.ingress.streams[closed]
            open_stream = self.env.ingress.streams[other]
            before = held.accepted
            for child in (0, 1):
                self.send(group, 0, child, make_payload(rng, arith.DT_BF16, length),
                          stream=closed)
            # hold the packet mid-way so the write surely lands inside it
            await self.hold_inside(held)
            await self.csr.write32(regs.CTRL, both & ~(1 << closed))
            if held.in_progress is None:
                raise TestFailure(f"stream {closed}: the packet ended before CTRL was written")
            held.source.pause = False
            taken_other = open_stream.accepted
            for child in (2, 3):
                self.send(group, 0, child, make_payload(rng, arith.DT_BF16, length),
                          stream=other)
            await self.cycles(300)
            taken = held.accepted - before
            if taken != 1 or held.in_progress is not None:
                problems.append(f"stream {closed}: {taken} packets taken with its bit cleared "
                                "mid-packet, expected 1")
            if int(held.source.bus.tready.value):
                problems.append(f"stream {closed}: tready high with its bit cleared")
            if open_stream.accepted - taken_other != 2:
                problems.append(f"stream {other} took {open_stream.accepted - taken_other} "
                                f"packets while stream {closed} was closed, expected 2")
            await self.csr.write32(regs.CTRL, both)
            await self.both_idle()
            await self.settle()
            if len(self.seen(group, 0, "down")) != 1:
                problems.append(f"stream {closed}: the held packet did not complete its chunk "
                                "after the stream reopened")
        if problems:
            raise TestFailure("; ".join(problems))


@pyuvm.test()
class ResetMidPacket(StreamTest):
    """A reset while a packet is in progress on each ingress stream."""

    timeout_cycles = 300_000

    async def run(self):
        cfg = self.config
        children = min(4, cfg.max_children)
        jobs = []
        for group in range(4):
            config = await self.create(group, children=children, window_log2=1, quota=4)
            jobs.append(self.traffic.add(Job(self.traffic, group, config, chunks=1 << 20,
                                             seed=40 + group, length=1024)))
        for job in jobs:
            job.start()
        await self.cycles(1500)

        # hold each stream inside a packet
        for stream in self.env.ingress.streams:
            await self.hold_inside(stream)
        await self.cycles(4)
        cut = [stream.index for stream in self.env.ingress.streams
               if stream.in_progress is None]
        if cut:
            raise TestFailure(f"streams {cut} finished their packet before the reset")
        for job in jobs:
            job.stopped = True

        watch = cocotb.start_soon(self.watch_reset())
        self.csr.polling = False
        self.env.ingress.flush()
        self.traffic.jobs.clear()
        await self.reset(6)
        self.env.egress.sink.clear()
        self.env.scoreboard.in_progress = None
        for stream in self.env.ingress.streams:
            stream.source.pause = False
        await self.wait_init()
        counters = self.stream_counters("in") + self.stream_counters("out")
        for address, value in tuple((address, 0) for address in counters) + (
                (regs.FREE_SLOTS, cfg.slots), (regs.COMPL_COUNT, 0)):
            got = await self.csr.read32(address)
            if got != value:
                raise TestFailure(f"register 0x{address:03x} = 0x{got:x} after reset, "
                                  f"expected 0x{value:x}")
        self.poller = cocotb.start_soon(self.csr.poll_completions())
        jobs = []
        for group in range(4):
            config = await self.create(group, children=children, window_log2=1, quota=4)
            jobs.append(Job(self.traffic, group, config, chunks=6, seed=50 + group,
                            length=512))
        await self.run_jobs(jobs, limit=40000)
        watch.cancel()
        if self.violations:
            raise TestFailure(f"outputs active in reset: {self.violations[:4]}")

    async def watch_reset(self):
        """Handshake outputs of both streams and the control port low until reset ends."""
        dut = self.dut
        outputs = [(f"s{stream.index}_axis_tready", stream.source.bus.tready)
                   for stream in self.env.ingress.streams]
        outputs += [(f"m{index}_axis_tvalid", sink.bus.tvalid)
                    for index, sink in enumerate(self.env.egress.sinks)]
        outputs += [(name, getattr(dut, name)) for name in (
            "s_axil_awready", "s_axil_wready", "s_axil_arready", "s_axil_bvalid",
            "s_axil_rvalid", "irq")]
        self.violations = []
        high = 99
        while True:
            await FallingEdge(dut.clk)
            # the block leaves reset on the second rising edge after rst_n rises
            high = 0 if not int(dut.rst_n.value) else high + 1
            if high >= 3:
                continue
            for name, handle in outputs:
                value = handle.value
                if not value.is_resolvable or int(value):
                    self.violations.append((cycle_now(), name, str(value)))
