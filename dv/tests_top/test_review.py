# ============================================================================
# test_review.py : directed cases from the design review table
# ============================================================================

import re

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

from sbr_model import arith, regs
from sbr_model.packet import Header
from tb.base import ROOT, SbrTest
from tb.bench import RawEgressCapture, TestFailure, cycle_now, inject_word
from tb.traffic import ChunkLatency, Job, int_sum, ints, order_matters, ordered_sum, \
    spread_payload

INT32 = arith.DT_INT32
BF16 = arith.DT_BF16
TICK = 256
# decision-queue entries (packets and replays), and cycles from the decision that leaves
# a replay waiting to its own decision
DEC_QUEUE_DEPTH = 36
REPLAY_CREDITS = 4
REPLAY_ISSUE = 11
# cycles of the abort bound for each chunk with parked entries (its gap and row read)
# and for each parked entry released
DRAIN_CHUNK = 12
DRAIN_ENTRY = 2


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------


def kind_of(packet):
    """Packet class from the header flags and tuser, as a receiver sees it."""
    h = packet.header
    if h.notify:
        return "notify" if packet.mcast else "late"
    if h.result:
        return "copy" if h.retransmit else "down"
    return "resend" if h.retransmit else "up"


class ReviewTest(RawEgressCapture, SbrTest):
    timeout_cycles = 40_000

    # --------------------------------------------------------------- streams

    def hold_egress(self, hold):
        self.env.egress.sink.pause = hold

    async def send_paused(self, group, seq, child, payload, after, **fields):
        """Send one packet and hold s_axis once its header and `after` payload beats are in."""
        ingress = self.env.ingress
        await self.drained(0)
        base = ingress.beats
        packet = self.send(group, seq, child, payload, **fields)
        while ingress.beats < base + 1 + after:
            await RisingEdge(self.dut.clk)
        ingress.source.pause = True
        await self.cycles(4)
        held = ingress.beats - base - 1
        if ingress.in_progress is None or held >= packet.declared_beats(self.config.beat_bytes):
            raise TestFailure("packet was not held before its last beat")
        self.report("payload beats in before the pause", held)
        return packet

    def resume_ingress(self):
        self.env.ingress.source.pause = False

    async def model_caught_up(self):
        # The model applies overdue expiries at a flush and dates the release to it,
        # so a header sent right after would fall in its release window.
        self.env.scoreboard.flush()
        await self.cycles(60)

    async def until(self, cycle):
        now = cycle_now()
        if cycle > now:
            await self.cycles(cycle - now)

    def raw_of(self, group, seq=None, kind=None):
        return [p for p in self.raw.packets
                if p.header.group == group and (seq is None or p.header.seq == seq)
                and (kind is None or kind_of(p) == kind)]

    async def wait_raw(self, group, seq, kind, count=1, limit=5000):
        start = cycle_now()
        while len(self.raw_of(group, seq, kind)) < count:
            if cycle_now() - start > limit:
                raise TestFailure(f"no {kind} for g{group} s{seq} within {limit} cycles")
            await self.cycles(8)
        return self.raw_of(group, seq, kind)[count - 1]

    # ------------------------------------------------------------- registers

    async def fill_pool(self, keep):
        """Filler groups own every slot but `keep`; their chunks wait for a second child."""
        cfg = self.config
        per_group = 2 * cfg.max_window
        left = cfg.slots - keep
        group = cfg.groups - 1
        while left:
            take = min(per_group, left)
            await self.create(group, children=2, window_log2=cfg.max_window.bit_length() - 1,
                              quota=per_group, acc_timeout=0)
            for seq in range(take):
                self.send(group, seq, 0, b"\x80\x3f")
            left -= take
            group -= 1
        await self.drained(200)
        await self.expect_free(keep, "after the fillers")

    async def timed_command(self, opcode, group, completions, limit=5000, **fields):
        """Push with the poller stopped; cycles from the write response until
        COMPL_COUNT reaches `completions`."""
        self.csr.polling = False
        await self.cycles(100)
        while await self.csr.pop_completion():
            pass
        command = regs.Command(opcode, group, self.next_tag(), regs.GroupConfig(**fields))
        async with self.csr.lock:
            for index, word in enumerate(command.words()):
                await self.csr.write32(regs.CMD0 + 4 * index, word)
            if await self.csr.write(regs.CMD_PUSH, 1):
                raise TestFailure(f"{regs.CMD_NAMES[opcode]} g{group} refused")
            start = cycle_now()
            self.csr.ap.write(("command", start, command))
            while await self.csr.read32(regs.COMPL_COUNT) < completions:
                if cycle_now() - start > limit:
                    raise TestFailure(f"{regs.CMD_NAMES[opcode]} g{group}: fewer than "
                                      f"{completions} completions after {limit} cycles")
            took = cycle_now() - start
        self.poller = cocotb.start_soon(self.csr.poll_completions())
        return command, took

    def abort_bound(self):
        return 14 * self.config.max_window + 44

    # --------------------------------------------------------------- quiesce

    # counters whose model bounds a test cannot rely on
    unmodelled = ()

    def forgive(self, pattern, why):
        """Drop scoreboard errors of a known model gap; the test checks that case itself."""
        keep = []
        for error in self.env.scoreboard.errors:
            if re.search(pattern, error):
                self.logger.info(f"model gap ({why}): {error}")
            else:
                keep.append(error)
        self.env.scoreboard.errors = keep

    async def check_counters(self):
        problems = await super().check_counters()
        return [p for p in problems if not p.startswith(self.unmodelled)] \
            if self.unmodelled else problems

    async def quiesce(self):
        # Same checks as the shared quiesce without GRP_STATUS, which is not in the
        # register map.
        await self.settle()
        self.csr.polling = False
        await self.cycles(100)
        while await self.csr.pop_completion():
            pass
        self.env.scoreboard.flush()
        self.env.scoreboard.check()
        model = self.model
        problems = []
        left = model.pending_completions()
        if left:
            problems.append(f"{len(left)} completions never seen")
        count = await self.csr.read32(regs.COMPL_COUNT)
        if count:
            problems.append(f"COMPL_COUNT {count} at quiesce")
        free = await self.csr.read32(regs.FREE_SLOTS) & 0x7FF
        if free != model.free_slots():
            problems.append(f"FREE_SLOTS {free}, model {model.free_slots()}")
        problems += await self.check_counters()
        if self.check_events:
            problems += await self.check_events_queue()
        if problems:
            for problem in problems:
                self.logger.error(problem)
            raise TestFailure(f"{len(problems)} quiesce problems, first: {problems[0]}")


# ----------------------------------------------------------------------------
# Second review of the plan
# ----------------------------------------------------------------------------

@pyuvm.test()
class AbortCompletingPausedReuse(ReviewTest):
    """R2-1, DR-15: abort while the completing packet is paused, its slot then reused."""

    async def body(self):
        rng = np.random.default_rng(101)
        first, paused, other, second = (ints(rng, 1024) for _ in range(4))
        await self.fill_pool(keep=1)
        await self.create(1, children=2, quota=2, acc_timeout=0)
        await self.create(2, children=2, quota=2, acc_timeout=0)
        self.send(1, 0, 0, first, dtype=INT32)
        await self.drained(100)
        await self.expect_free(0, "with group 1 in the last slot")

        # completing packet of group 1 stalls mid-stream, egress held
        self.hold_egress(True)
        await self.send_paused(1, 0, 1, paused, after=4, dtype=INT32)
        await self.cycles(300)
        await self.command(regs.CMD_ABORT, 1)
        await self.cycles(100)
        await self.expect_free(1, "after the abort")

        # group 2 takes the only free slot right behind the paused packet
        self.send(2, 0, 0, other, dtype=INT32)
        self.resume_ingress()
        await self.drained(300)
        self.expect_reason(2, 0, 0, regs.NONE)
        await self.expect_free(0, "after group 2 allocated")
        self.hold_egress(False)
        await self.cycles(800)
        early = self.raw_of(1) + self.raw_of(2)
        if early:
            raise TestFailure(f"packets before group 2 completed: "
                              f"{[p.describe() for p in early]}")

        self.send(2, 0, 1, second, dtype=INT32)
        await self.drained(300)
        await self.settle()
        results = self.raw_of(2, 0, "down")
        if len(results) != 1 or results[0].payload != int_sum(other, second):
            raise TestFailure(f"group 2: {len(results)} results, or not the sum of its two "
                              "contributions")
        if self.raw_of(1):
            raise TestFailure("the aborted chunk produced a packet")


@pyuvm.test()
class InnerTimeoutsOwn(ReviewTest):
    """R2-2: ACCUM deadline from allocation only, WAIT_PARENT on its own wait_timeout."""

    async def body(self):
        rng = np.random.default_rng(102)
        parent = 0x70
        acc, wait = 4, 12
        await self.create(3, children=3, quota=2, is_root=0, parent_port=parent, up_child=5,
                          acc_timeout=acc, wait_timeout=wait, resend_interval=0xFFFF)
        data = {(seq, child): ints(rng, 256) for seq in range(2) for child in range(3)}

        # a contribution before the deadline does not renew it
        await self.drained(0)
        start = cycle_now()
        self.send(3, 0, 0, data[0, 0], dtype=INT32)
        await self.until(start + (acc - 1) * TICK - 68)
        self.send(3, 0, 1, data[0, 1], dtype=INT32)
        await self.until(start + acc * TICK + self.config.slots + 64 + 250)
        self.send(3, 0, 2, data[0, 2], dtype=INT32, port=0x35)
        await self.drained(300)
        notices = [(p.header.seq, p.header.status) for p in self.raw_of(3, kind="notify")]
        if notices != [(0, regs.NT_TIMEOUT)]:
            raise TestFailure(f"notifications {notices}, expected one TIMEOUT for chunk 0")
        late = self.raw_of(3, 0, "late")
        if [(p.dest, p.header.child, p.header.status) for p in late] != \
                [(0x35, 2, regs.NT_TIMEOUT)]:
            raise TestFailure(f"late notifications {[p.describe() for p in late]}")
        if self.raw_of(3, 0, "up"):
            raise TestFailure("chunk 0 completed after its ACCUM deadline")

        # the parent answers after acc_timeout but before wait_timeout
        for child in range(3):
            self.send(3, 1, child, data[1, child], dtype=INT32)
        up = await self.wait_raw(3, 1, "up")
        if up.payload != int_sum(*(data[1, c] for c in range(3))):
            raise TestFailure("partial is not the sum of the three children")
        sent = up.note["end"]
        await self.until(sent + acc * TICK + self.config.slots + 64 + 400)
        answer = ints(rng, 256)
        self.send(3, 1, 0, answer, dtype=INT32, result=1, port=parent)
        await self.drained(300)
        down = self.raw_of(3, 1, "down")
        if len(down) != 1 or down[0].payload != answer or down[0].dest != 0x4003:
            raise TestFailure(f"parent's result not sent down once: "
                              f"{[p.describe() for p in down]}")
        if self.raw_of(3, 1, "notify"):
            raise TestFailure("WAIT_PARENT expired on acc_timeout")
        self.expect_reason(3, 1, 0, regs.NONE)

        # HOLD of chunk 1 expires before quiesce
        await self.cycles(acc * TICK + self.config.slots + 300)


@pyuvm.test()
class LateNotificationReasons(ReviewTest):
    """R2-3: retransmissions into aborted or expired chunks get the marked reason."""

    async def body(self):
        rng = np.random.default_rng(103)
        acc = 3
        await self.create(4, children=2, window_log2=1, quota=4, acc_timeout=acc)
        data = {(seq, child): ints(rng, 128) for seq in range(3) for child in range(2)}

        # poison by a double-bit error in the first row, found by the second child
        await self.csr.inject(inject_word(3, 1, 36))
        self.send(4, 0, 0, data[0, 0], dtype=INT32)
        await self.drained(100)
        self.send(4, 0, 1, data[0, 1], dtype=INT32)
        await self.drained(300)

        # ACCUM timeout of chunk 1, HOLD expiry of chunk 2
        self.send(4, 1, 0, data[1, 0], dtype=INT32)
        self.send(4, 2, 0, data[2, 0], dtype=INT32)
        self.send(4, 2, 1, data[2, 1], dtype=INT32)
        await self.drained(acc * TICK + self.config.slots + 64 + 400)
        await self.model_caught_up()

        # workers that missed the outcome retransmit
        asks = [(0, 0, 0x41, regs.NT_POISON), (0, 1, 0x42, regs.NT_POISON),
                (1, 0, 0x43, regs.NT_TIMEOUT), (1, 1, 0x44, regs.NT_TIMEOUT),
                (2, 1, 0x45, regs.NT_EXPIRED), (0, 0, 0x46, regs.NT_POISON)]
        for seq, child, port, _reason in asks:
            self.send(4, seq, child, data[seq, child], dtype=INT32, retransmit=1, port=port)
        await self.drained(300)
        await self.settle()

        notices = sorted((p.header.seq, p.header.status) for p in self.raw_of(4, kind="notify"))
        if notices != [(0, regs.NT_POISON), (1, regs.NT_TIMEOUT)]:
            raise TestFailure(f"multicast notifications {notices}")
        if len(self.raw_of(4, 2, "down")) != 1:
            raise TestFailure("chunk 2 did not complete before its HOLD expiry")
        late = sorted(self.raw_of(4, kind="late"), key=lambda p: p.dest)
        got = [(p.header.seq, p.header.child, p.dest, p.header.status) for p in late]
        want = [(seq, child, port, reason) for seq, child, port, reason in asks]
        if got != want:
            raise TestFailure(f"late notifications {got}, expected {want}")
        for packet in late:
            h = packet.header
            if (packet.length, packet.mcast, h.epoch, h.dtype, h.result, h.retransmit) != \
                    (0, 0, 0, INT32, 0, 0):
                raise TestFailure(f"late notification fields {packet.describe()}")


@pyuvm.test()
class EpochFlipAfterLaps(ReviewTest):
    """R2-4, DR-2: new epochs start at any sequence after the old one used several laps."""

    timeout_cycles = 80_000

    async def run_epoch(self, cfg, first, chunks, seed):
        job = Job(self.traffic, 5, cfg, chunks=chunks, first_seq=first, seed=seed, length=64)
        await self.run_jobs([job], limit=30000)
        job.stopped = True
        return first + chunks

    async def drain(self, cfg, opcode, end, **fields):
        """Run a modify or retire; the held chunks are proven received by refused sends."""
        command = await self.push(opcode, 5, **fields)
        await self.cycles(100)
        for seq in range(end, end + cfg.window):
            for child in range(cfg.children):
                self.send(5, seq, child, b"\x80\x3f" * 32, epoch=cfg.epoch)
        await self.drained(100)
        for seq in range(end, end + cfg.window):
            self.expect_reason(5, seq, 0, regs.DRAINING)
        status = await self.wait_completion(command, limit=5000)
        if status != regs.ST_OK:
            raise TestFailure(f"{regs.CMD_NAMES[opcode]} completed with {status}")

    async def body(self):
        shape = dict(ROOT, children=2, window_log2=2, quota=8, mcast_group=0x4005)
        old = await self.create(5, epoch=1, **shape)
        # five laps of the old epoch
        end = await self.run_epoch(old, 0, 40, seed=51)

        # modify, new epoch from chunk 0
        new = regs.GroupConfig(epoch=2, **shape)
        await self.drain(old, regs.CMD_MODIFY, end, **dict(shape, epoch=2))
        end = await self.run_epoch(new, 0, 8, seed=52)

        # retire and create, again from chunk 0
        await self.drain(new, regs.CMD_RETIRE, end)
        again = await self.create(5, epoch=3, **shape)
        end = await self.run_epoch(again, 0, 8, seed=53)

        # modify, new epoch from an arbitrary sequence
        last = regs.GroupConfig(epoch=4, **shape)
        await self.drain(again, regs.CMD_MODIFY, end, **dict(shape, epoch=4))
        await self.run_epoch(last, 0x7FFFFFFC, 8, seed=54)
        stale = await self.csr.read32(regs.drop_count(regs.STALE_CHUNK))
        if stale:
            raise TestFailure(f"DROP_COUNT[STALE_CHUNK] {stale}, new epochs judged stale")


@pyuvm.test()
class InnerResendInterval(ReviewTest):
    """R2-5: with the partial and a parent's result lost, re-sends follow resend_interval."""

    async def body(self):
        rng = np.random.default_rng(105)
        parent = 0x72
        interval = 2
        await self.create(6, children=2, quota=2, is_root=0, parent_port=parent, up_child=7,
                          acc_timeout=40, wait_timeout=40, resend_interval=interval)
        data = [ints(rng, 256) for _ in range(2)]
        for child in range(2):
            self.send(6, 0, child, data[child], dtype=INT32)
        partial = await self.wait_raw(6, 0, "up")

        # partial lost, retransmissions inside and past the interval
        mark = partial.note["end"]
        early = (interval - 1) * TICK - 106
        late = interval * TICK + 88
        answered = []
        for round_index in range(2):
            await self.until(mark + early)
            self.send(6, 0, 0, data[0], dtype=INT32, retransmit=1, port=0x60)
            await self.until(mark + late)
            mark = cycle_now()
            self.send(6, 0, 1, data[1], dtype=INT32, retransmit=1, port=0x61)
            resend = await self.wait_raw(6, 0, "resend", count=round_index + 1, limit=1000)
            answered.append(resend)
            # the parent's answer to the first re-send is lost too
        final = ints(rng, 256)
        await self.until(answered[-1].note["end"] + 100)
        self.send(6, 0, 0, final, dtype=INT32, result=1, port=parent)
        await self.drained(300)
        await self.settle()

        resends = self.raw_of(6, 0, "resend")
        if len(resends) != 2:
            raise TestFailure(f"{len(resends)} re-sends, expected 2")
        for packet in resends:
            if (packet.dest, packet.header.child, packet.payload) != \
                    (parent, 7, partial.payload):
                raise TestFailure(f"re-send {packet.describe()} differs from the partial")
        gap = resends[1].note["start"] - resends[0].note["start"]
        if gap < (interval - 1) * TICK:
            raise TestFailure(f"re-sends {gap} cycles apart, interval {interval} ticks")
        down = self.raw_of(6, 0, "down")
        if len(down) != 1 or down[0].payload != final:
            raise TestFailure("the parent's answer to the re-send was not sent down")
        took = down[0].note["start"] - partial.note["end"]
        self.report("partial to result, cycles", took)
        if took >= 40 * TICK:
            raise TestFailure("recovery took a whole wait_timeout")
        if self.raw_of(6, 0, "notify"):
            raise TestFailure("the chunk was aborted")


# ----------------------------------------------------------------------------
# First review findings
# ----------------------------------------------------------------------------

@pyuvm.test()
class CopyBehindLastContribution(ReviewTest):
    """DR-1: a retransmission right behind the last contribution is a duplicate."""

    async def body(self):
        rng = np.random.default_rng(111)
        row = self.config.beat_bytes
        await self.create(1, children=4, window_log2=2, quota=8)
        data = {(seq, child): ints(rng, row) for seq in range(8) for child in range(4)}

        def burst(seqs):
            for seq in seqs:
                for child in range(4):
                    self.send(1, seq, child, data[seq, child], dtype=INT32)
                for child in range(4):
                    self.send(1, seq, child, data[seq, child], dtype=INT32, retransmit=1,
                              port=0x50 + child)

        # every retransmission finds COMPLETING while egress is held
        self.hold_egress(True)
        burst(range(4))
        await self.drained(400)
        duplicates = await self.csr.read32(regs.drop_count(regs.DUPLICATE))
        self.hold_egress(False)
        await self.drained(400)
        if duplicates != 16:
            raise TestFailure(f"DROP_COUNT[DUPLICATE] {duplicates}, expected 16")
        if any(self.raw_of(1, seq, "copy") for seq in range(4)):
            raise TestFailure("a copy answered a retransmission in COMPLETING")

        # Egress free, child 0 right behind the last child. A copy is allowed only if the
        # slot reached HOLD first, and then it must carry the whole sum.
        for seq in range(4, 8):
            for child in range(4):
                self.send(1, seq, child, data[seq, child], dtype=INT32)
            self.send(1, seq, 0, data[seq, 0], dtype=INT32, retransmit=1, port=0x50)
            await self.drained(100)
        await self.drained(300)
        for seq in range(8):
            down = self.raw_of(1, seq, "down")
            want = int_sum(*(data[seq, c] for c in range(4)))
            if len(down) != 1 or down[0].payload != want:
                raise TestFailure(f"chunk {seq}: {len(down)} results or a wrong sum")
            for copy in self.raw_of(1, seq, "copy"):
                if copy.payload != want:
                    raise TestFailure(f"chunk {seq}: copy without every contribution")

        # retransmission after the result left
        self.send(1, 4, 0, data[4, 0], dtype=INT32, retransmit=1, port=0x5A)
        await self.drained(300)
        copies = [p for p in self.raw_of(1, 4, "copy") if p.dest == 0x5A]
        if len(copies) != 1 or copies[0].payload != int_sum(*(data[4, c] for c in range(4))):
            raise TestFailure("retransmission in HOLD not answered by a copy of the result")


@pyuvm.test()
class FirstChunksAnySequence(ReviewTest):
    """DR-2: the first chunks after a create may start at any sequence."""

    async def body(self):
        rng = np.random.default_rng(112)
        starts = {1: 5, 2: 0x7FFFFFFF, 3: 0xFFFFFFFD, 4: 0x12345678, 5: 0xABCDEF01}
        windows = {1: 1, 2: 1, 3: 1, 4: 2, 5: 4}
        for group, log2 in windows.items():
            await self.create(group, children=2, window_log2=log2, quota=2 << log2)
        data = {}
        chunks = 6
        for step in range(chunks):
            for group, start in starts.items():
                seq = (start + step) & 0xFFFFFFFF
                for child in range(2):
                    data[group, seq, child] = ints(rng, 64)
                    self.send(group, seq, child, data[group, seq, child], dtype=INT32)
            if step % 2:
                await self.drained(300)
        await self.drained(300)
        for group, start in starts.items():
            for step in range(chunks):
                seq = (start + step) & 0xFFFFFFFF
                down = self.raw_of(group, seq, "down")
                if len(down) != 1 or down[0].payload != int_sum(data[group, seq, 0],
                                                                data[group, seq, 1]):
                    raise TestFailure(f"g{group} s{seq:#x}: {len(down)} results")


@pyuvm.test()
class EgressPauseBeyondTimeout(ReviewTest):
    """DR-4: a result held by egress longer than the timeout is not expired."""

    async def body(self):
        rng = np.random.default_rng(114)
        parent = 0x73
        acc = 3
        await self.create(1, children=2, quota=2, acc_timeout=acc)
        await self.create(2, children=2, quota=2, is_root=0, parent_port=parent, up_child=4,
                          acc_timeout=acc, wait_timeout=acc)
        data = {(g, c): ints(rng, 512) for g in (1, 2) for c in range(2)}
        self.hold_egress(True)
        for group in (1, 2):
            for child in range(2):
                self.send(group, 0, child, data[group, child], dtype=INT32)
        await self.drained(2 * (acc * TICK + self.config.slots + 64) + 500)
        self.hold_egress(False)
        down = await self.wait_raw(1, 0, "down")
        up = await self.wait_raw(2, 0, "up")

        # HOLD and WAIT_PARENT deadlines start when the packets leave
        await self.until(down.note["end"] + 100)
        self.send(1, 0, 1, data[1, 1], dtype=INT32, retransmit=1, port=0x3A)
        await self.until(up.note["end"] + 300)
        answer = ints(rng, 512)
        self.send(2, 0, 0, answer, dtype=INT32, result=1, port=parent)
        await self.drained(300)
        if down.payload != int_sum(data[1, 0], data[1, 1]):
            raise TestFailure("held result has the wrong sum")
        copies = self.raw_of(1, 0, "copy")
        if len(copies) != 1 or copies[0].payload != down.payload:
            raise TestFailure("retransmission after the held result was not copied")
        result = self.raw_of(2, 0, "down")
        if len(result) != 1 or result[0].payload != answer:
            raise TestFailure("parent's result after the held partial was not sent down")
        for group in (1, 2):
            if self.raw_of(group, kind="notify") or self.raw_of(group, kind="late"):
                raise TestFailure(f"g{group}: a held chunk was aborted")

        # HOLD expiries settle before quiesce
        await self.cycles(acc * TICK + self.config.slots + 300)


@pyuvm.test()
class CopyStormIsolation(ReviewTest):
    """DR-5: one group's retransmission storm leaves room for another group's copy."""

    # The model cannot tell a storm request merged with an older one from a dropped one,
    # so the copy accounting is checked here.
    unmodelled = ("COPY_DROPS",)
    check_events = False

    async def body(self):
        rng = np.random.default_rng(115)
        storm, victim = 7, 3
        await self.create(storm, children=4, window_log2=4, quota=16)
        await self.create(victim, children=1, quota=2)
        data = {(seq, c): ints(rng, 256) for seq in range(16) for c in range(4)}
        alone = ints(rng, 256)
        for seq in range(16):
            for child in range(4):
                self.send(storm, seq, child, data[seq, child], dtype=INT32)
        self.send(victim, 0, 0, alone, dtype=INT32)
        await self.drained(600)

        # slow egress keeps the copy queue busy
        self.env.egress.backpressure(0.8, seed=15)
        requests = []
        for _rep in range(2):
            for seq in range(16):
                for child in range(4):
                    self.send(storm, seq, child, data[seq, child], dtype=INT32,
                              retransmit=1, port=0x20 + child)
                    requests.append((storm, seq, 0x20 + child))
                    if len(requests) == 24:
                        self.send(victim, 0, 0, alone, dtype=INT32, retransmit=1, port=0x33)
                        requests.append((victim, 0, 0x33))
        await self.drained(200)
        self.env.egress.backpressure(0.0, seed=15)
        await self.drained(2000)

        copies = [p for p in self.raw.packets if kind_of(p) == "copy"]
        mine = [p for p in copies if p.header.group == victim]
        if len(mine) != 1 or mine[0].payload != alone or mine[0].dest != 0x33:
            raise TestFailure(f"victim group got {len(mine)} copies during the storm")
        for packet in copies:
            h = packet.header
            if packet.header.group == storm and (
                    packet.payload != int_sum(*(data[h.seq, c] for c in range(4)))
                    or packet.dest != 0x20 + h.child):
                raise TestFailure(f"wrong storm copy {packet.describe()}")

        # copies leave in request order; a merged request shares its older entry
        index = -1
        for packet in copies:
            key = (packet.header.group, packet.header.seq, packet.dest)
            later = [i for i in range(index + 1, len(requests)) if requests[i] == key]
            if not later:
                raise TestFailure(f"{packet.describe()} left out of request order")
            index = later[0]

        drops = await self.csr.read32(regs.COPY_DROPS)
        self.report("storm copies dropped", drops)
        self.report("storm copies sent", len(copies) - 1)
        if drops == 0:
            raise TestFailure("the storm never filled its share of the copy queue")
        if len(copies) + drops > len(requests):
            raise TestFailure(f"{len(copies)} copies and {drops} drops for "
                              f"{len(requests)} requests")
        records = await self.csr.events()
        if any((code, group) != (regs.EV_COPY_DROPPED, storm) for code, group, _s, _l, _d in records):
            raise TestFailure(f"event records other than COPY_DROPPED of the storm: {records}")
        if len(records) != min(drops, 32):
            raise TestFailure(f"{len(records)} COPY_DROPPED records for {drops} drops")
        status = await self.csr.read32(regs.INT_STATUS)
        if bool(status & regs.INT_EVENT_OVERFLOW) != (drops > 32):
            raise TestFailure(f"INT_STATUS 0x{status:x} with {drops} records offered")


@pyuvm.test()
class PoisonThroughForwarding(ReviewTest):
    """DR-6: a double-bit error on a read poisons the sums forwarded behind it."""

    check_events = False

    async def body(self):
        rng = np.random.default_rng(116)
        row = self.config.beat_bytes
        await self.create(1, children=4, window_log2=2, quota=8)
        # one-row packets, rows 2 cycles apart, then three-row packets, 4 cycles apart
        for seq, rows in ((0, 1), (1, 3)):
            await self.csr.inject(inject_word(2 + seq, 4, 33))
            self.send(1, seq, 0, ints(rng, rows * row), dtype=INT32)
            await self.drained(100)
            for child in (1, 2, 3):
                self.send(1, seq, child, ints(rng, rows * row), dtype=INT32)
            await self.drained(400)
        data = [ints(rng, 3 * row) for _ in range(4)]
        for child in range(4):
            self.send(1, 2, child, data[child], dtype=INT32)
        await self.drained(400)

        for seq in (0, 1):
            found = self.raw_of(1, seq)
            if [p for p in found if kind_of(p) in ("down", "copy", "up")]:
                raise TestFailure(f"chunk {seq}: a result left despite the poison")
            notices = [p.header.status for p in found if kind_of(p) == "notify"]
            if notices != [regs.NT_POISON]:
                raise TestFailure(f"chunk {seq}: notifications {notices}, expected one POISON")
            for late in [p for p in found if kind_of(p) == "late"]:
                if late.header.status != regs.NT_POISON:
                    raise TestFailure(f"late notification {late.describe()}")
        down = self.raw_of(1, 2, "down")
        if len(down) != 1 or down[0].payload != int_sum(*data):
            raise TestFailure("the chunk after the poisoned ones is wrong")
        uncorrectable = await self.csr.read32(regs.ECC_UNCORRECTABLE)
        self.report("uncorrectable words", uncorrectable)
        if uncorrectable < 2:
            raise TestFailure(f"ECC_UNCORRECTABLE {uncorrectable}, expected at least 2")

    async def quiesce(self):
        # The model aborts at the header that reads the bad word, so it cannot judge the
        # headers right behind it. The engine may accept them before the poison op lands.
        self.forgive(r"g1 (e0 )?s[01]\b", "poison op after the following headers")
        await self.drained(300)
        self.csr.polling = False
        await self.cycles(100)
        free = await self.csr.read32(regs.FREE_SLOTS) & 0x7FF
        if free != self.config.slots - 1:
            raise TestFailure(f"FREE_SLOTS {free}, expected {self.config.slots - 1}")


@pyuvm.test()
class FramingLongLateAndEarly(ReviewTest):
    """DR-7: tlast 60 beats late, and early, on the completing contribution."""

    async def body(self):
        rng = np.random.default_rng(117)
        rows = 1024 // self.config.beat_bytes
        await self.create(5, children=2, window_log2=2, quota=8)
        data = {(seq, c): ints(rng, 1024) for seq in range(3) for c in range(2)}
        # the discarded beats start with a valid header of chunk 3
        fake = Header(dtype=INT32, group=5, seq=3, child=0).to_bytes()
        fake = fake.ljust(self.config.beat_bytes, b"\0")
        self.send(5, 0, 0, data[0, 0], dtype=INT32)
        self.send(5, 0, 1, data[0, 1], dtype=INT32, beats=rows + 60, tail=fake)
        self.send(5, 1, 0, data[1, 0], dtype=INT32)
        self.send(5, 1, 1, data[1, 1], dtype=INT32, beats=3)
        self.send(5, 2, 0, data[2, 0], dtype=INT32)
        self.send(5, 2, 1, data[2, 1], dtype=INT32)
        await self.drained(400)
        await self.settle()
        for seq in (0, 1):
            if self.raw_of(5, seq, "down"):
                raise TestFailure(f"chunk {seq}: result left before its framing was checked")
            notices = [p.header.status for p in self.raw_of(5, seq, "notify")]
            if notices != [regs.NT_FRAMING]:
                raise TestFailure(f"chunk {seq}: notifications {notices}")
        down = self.raw_of(5, 2, "down")
        if len(down) != 1 or down[0].payload != int_sum(data[2, 0], data[2, 1]):
            raise TestFailure("stream misaligned after the framing errors")
        packets_in = await self.csr.read32(regs.PACKETS_IN)
        if packets_in != self.env.ingress.accepted:
            raise TestFailure(f"PACKETS_IN {packets_in} for {self.env.ingress.accepted} "
                              "packets, a discarded beat was taken as a header")
        count = await self.csr.read32(regs.FRAMING_ERRORS)
        if count != 2:
            raise TestFailure(f"FRAMING_ERRORS {count}, expected 2")


@pyuvm.test()
class AbortCancelsDrainAndParked(ReviewTest):
    """DR-8: an abort during a modify drain with parked commands keeps its bound."""

    async def body(self):
        await self.create(5, children=2, quota=2, acc_timeout=0)
        self.send(5, 0, 0, b"\x80\x3f" * 32)
        self.send(5, 0, 1, b"\x80\x3f" * 32)
        await self.drained(300)

        # quiet drain that only an abort can end, with two commands parked behind it
        modify = await self.push(regs.CMD_MODIFY, 5, **dict(ROOT, epoch=1, children=2,
                                                             acc_timeout=0))
        parked = [await self.push(regs.CMD_SET_QUOTA, 5, quota=1) for _ in range(2)]
        await self.cycles(300)
        abort, took = await self.timed_command(regs.CMD_ABORT, 5, completions=4)
        self.report("abort over a drain, cycles", took)
        for command in [modify] + parked:
            status = await self.wait_completion(command, limit=2000)
            if status != regs.ST_ABORTED:
                raise TestFailure(f"{regs.CMD_NAMES[command.opcode]} ended {status}")
        if await self.wait_completion(abort) != regs.ST_OK:
            raise TestFailure("abort failed")
        if took > self.abort_bound():
            raise TestFailure(f"abort took {took} cycles, bound {self.abort_bound()}")

        # commands pushed after the abort run after it, in push order
        await self.create(5, children=2, quota=2, acc_timeout=0, epoch=2)
        self.send(5, 0, 0, b"\x80\x3f" * 32, epoch=2)
        self.send(5, 0, 1, b"\x80\x3f" * 32, epoch=2)
        await self.drained(300)
        modify = await self.push(regs.CMD_MODIFY, 5, **dict(ROOT, epoch=3, children=2))
        quota = await self.push(regs.CMD_SET_QUOTA, 5, quota=1)
        abort = await self.push(regs.CMD_ABORT, 5)
        create = await self.push(regs.CMD_CREATE, 5, **dict(ROOT, epoch=9, children=2,
                                                             quota=2, mcast_group=0x4005))
        order = await self.completion_order([modify, quota, abort, create])
        want = [(regs.CMD_MODIFY, regs.ST_ABORTED), (regs.CMD_SET_QUOTA, regs.ST_ABORTED),
                (regs.CMD_ABORT, regs.ST_OK), (regs.CMD_CREATE, regs.ST_OK)]
        if order != want:
            raise TestFailure(f"completions {order}, expected {want}")
        await self.cycles(50)
        self.send(5, 0, 0, b"\x80\x3f" * 32, epoch=9)
        self.send(5, 0, 1, b"\x80\x3f" * 32, epoch=9)
        await self.drained(300)
        results = [p for p in self.raw_of(5, 0, "down") if p.header.epoch == 9]
        if len(results) != 1:
            raise TestFailure("the group created behind the abort does not run")

    async def completion_order(self, commands, limit=3000):
        """(opcode, status) of the given commands in the order COMPL returned them."""
        keys = {(c.group, c.tag, c.opcode) for c in commands}
        start = cycle_now()
        while True:
            words = [w for w in self.csr.popped if regs.split_completion(w)[:3] in keys]
            if len(words) == len(commands):
                break
            if cycle_now() - start > limit:
                raise TestFailure(f"{len(words)} of {len(commands)} completions seen")
            await self.cycles(16)
        for word in words:
            self.csr.popped.remove(word)
        return [regs.split_completion(w)[2:] for w in words]


@pyuvm.test()
class AbortWalkRaces(ReviewTest):
    """DR-9: an abort walk among HOLD expiries and first contributions, then reuse."""

    check_events = False

    async def body(self):
        acc = 4
        window = self.config.max_window
        log2 = window.bit_length() - 1
        await self.create(4, children=2, window_log2=log2, quota=2 * window, acc_timeout=acc)
        one = b"\x80\x3f" * (self.config.beat_bytes // 2)
        await self.drained(0)
        start = cycle_now()
        for seq in range(window):
            self.send(4, seq, 0, one)
            self.send(4, seq, 1, one)
        await self.drained(0)

        # expiries of the HOLD slots fall inside the walk
        await self.until(start + (acc - 1) * TICK + 80)
        abort = await self.push(regs.CMD_ABORT, 4)
        pushed = cycle_now()
        for offset in (80, 200, 320):
            await self.until(pushed + offset)
            for seq in range(window, 3 * window):
                self.send(4, seq, seq % 2, one)
        if await self.wait_completion(abort, limit=4000) != regs.ST_OK:
            raise TestFailure("abort failed")
        await self.drained(100)
        refused = sum([await self.csr.read32(regs.drop_count(reason))
                       for reason in (regs.GROUP_ABORTING, regs.GROUP_FREE)])
        if refused != 3 * 2 * window:
            raise TestFailure(f"{refused} of {3 * 2 * window} headers sent during the abort "
                              "refused as GROUP_ABORTING or GROUP_FREE")
        await self.expect_free(self.config.slots, "after the abort")

        # the group reused at every position, past the old deadlines
        await self.create(4, children=2, window_log2=log2, quota=2 * window, epoch=2)
        for seq in range(2 * window):
            self.send(4, seq, 0, one, epoch=2)
            self.send(4, seq, 1, one, epoch=2)
            if seq == window - 1:
                await self.drained(300)
        await self.until(start + (acc + 2) * TICK + self.config.slots + 200)
        await self.drained(300)
        for seq in range(2 * window):
            if len([p for p in self.raw_of(4, seq, "down") if p.header.epoch == 2]) != 1:
                raise TestFailure(f"chunk {seq} of the new job did not complete once")
        await self.expect_free(self.config.slots - window, "with the new job's last window held")


@pyuvm.test()
class CompletionsHeldAbortReuse(ReviewTest):
    """DR-10: every slot holds a pending result, an abort frees some, one is reused."""

    async def body(self):
        rng = np.random.default_rng(120)
        groups = self.config.slots // 8
        await self.create(groups, children=1, quota=1)
        for group in range(groups):
            await self.create(group, children=1, window_log2=3, quota=8)
        data = {}
        self.hold_egress(True)
        for seq in range(8):
            for group in range(groups):
                data[group, seq] = ints(rng, 64)
                self.send(group, seq, 0, data[group, seq], dtype=INT32)
        await self.drained(300)
        await self.expect_free(0, "with every result pending")
        await self.command(regs.CMD_ABORT, 3)
        await self.cycles(100)
        await self.expect_free(8, "after the abort")
        extra = ints(rng, 64)
        self.send(groups, 0, 0, extra, dtype=INT32)
        await self.drained(200)
        self.hold_egress(False)
        await self.drained(groups * 8 * 4 + 400)
        await self.settle()
        for group in range(groups):
            for seq in range(8):
                found = self.raw_of(group, seq, "down")
                if group == 3:
                    if len(found) > 1:
                        raise TestFailure(f"aborted chunk {seq} sent {len(found)} times")
                    continue
                if len(found) != 1 or found[0].payload != data[group, seq]:
                    raise TestFailure(f"g{group} s{seq}: {len(found)} results")
        leaked = len(self.raw_of(3, kind="down"))
        self.report("aborted results already read", leaked)
        if leaked > 3:
            raise TestFailure(f"{leaked} results of the aborted group left, three packet "
                              "buffers at most")
        found = self.raw_of(groups, 0, "down")
        if len(found) != 1 or found[0].payload != extra:
            raise TestFailure("result of the reused slot missing")


@pyuvm.test()
class IdleGroupCommandsAtOnce(ReviewTest):
    """DR-11: modify and retire of a group whose slots all timed out complete at once."""

    LIMIT = 2000

    async def expire_all(self, epoch):
        self.send(6, 0, 0, b"\x80\x3f" * 32, epoch=epoch)
        self.send(6, 0, 1, b"\x80\x3f" * 32, epoch=epoch)
        self.send(6, 1, 0, b"\x80\x3f" * 32, epoch=epoch)
        await self.drained(2 * TICK + 2 * self.config.slots + 400)
        await self.expect_free(self.config.slots, "after every slot timed out")

    async def body(self):
        shape = dict(ROOT, children=2, window_log2=1, acc_timeout=2, mcast_group=0x4006)
        await self.create(6, epoch=1, quota=4, **shape)
        await self.expire_all(1)
        command, took = await self.timed_command(regs.CMD_MODIFY, 6, 1, limit=self.LIMIT,
                                                 epoch=2, **shape)
        if await self.wait_completion(command) != regs.ST_OK:
            raise TestFailure("modify failed")
        self.report("modify of an idle group, cycles", took)
        await self.cycles(50)

        await self.expire_all(2)
        command, took = await self.timed_command(regs.CMD_RETIRE, 6, 1, limit=self.LIMIT)
        if await self.wait_completion(command) != regs.ST_OK:
            raise TestFailure("retire failed")
        self.report("retire of an idle group, cycles", took)
        if len(self.raw_of(6, 0, "down")) != 2:
            raise TestFailure("chunk 0 of each epoch should have completed")


@pyuvm.test()
class AbortsDoNotBlockIngress(ReviewTest):
    """DR-13: over 100 aborts while other groups run at full rate."""

    timeout_cycles = 150_000

    async def body(self):
        running = range(4)
        churn = list(range(4, self.config.groups))
        jobs = []
        for group in running:
            cfg = await self.create(group, children=2, window_log2=2, quota=8)
            jobs.append(self.traffic.add(Job(self.traffic, group, cfg, chunks=1 << 20,
                                             seed=130 + group, length=1024)))
        for job in jobs:
            job.start()
        await self.cycles(2000)
        base = await self.acceptance(5000)
        self.report("baseline acceptance", round(base, 4))

        aborts = 0
        self.stall = [0, 0]
        watch = cocotb.start_soon(self.watch_stalls())
        self.env.ingress.recording = True
        self.env.ingress.samples = [0, 0]
        while aborts < 100:
            creates = [await self.push(regs.CMD_CREATE, group,
                                       **dict(ROOT, children=2, quota=1, epoch=aborts,
                                              mcast_group=0x5000 + group))
                       for group in churn]
            for command in creates:
                if await self.wait_completion(command, limit=20000) != regs.ST_OK:
                    raise TestFailure("create failed")
            sent = [self.send(group, 0, 0, b"\x80\x3f" * 32, epoch=aborts) for group in churn]
            while any(p in self.env.ingress.queued for p in sent) or \
                    (self.env.ingress.in_progress and self.env.ingress.in_progress[1] in sent):
                await self.cycles(16)
            await self.cycles(100)
            commands = [await self.push(regs.CMD_ABORT, group) for group in churn]
            for command in commands:
                if await self.wait_completion(command, limit=20000) != regs.ST_OK:
                    raise TestFailure("abort failed")
            aborts += len(commands)
        self.env.ingress.recording = False
        watch.cancel()
        offered, taken = self.env.ingress.samples
        during = taken / max(offered, 1)
        self.report("aborts", aborts)
        self.report("longest s_axis stall during aborts, cycles", self.stall[1])
        self.report("acceptance during aborts", round(during, 4))
        for job in jobs:
            job.stopped = True
        await self.settle()
        drops = 0
        for group in running:
            drops += (await self.csr.group_counters(group))["drops"]
        if drops:
            raise TestFailure(f"{drops} packets of running groups dropped")
        if during < 0.98 * base:
            raise TestFailure(f"acceptance {during:.4f} during the aborts, {base:.4f} before")

    async def watch_stalls(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if int(dut.s_axis_tvalid.value) and not int(dut.s_axis_tready.value):
                self.stall[0] += 1
                self.stall[1] = max(self.stall)
            else:
                self.stall[0] = 0

    async def acceptance(self, cycles):
        ingress = self.env.ingress
        ingress.samples = [0, 0]
        ingress.recording = True
        await self.cycles(cycles)
        ingress.recording = False
        offered, taken = ingress.samples
        return taken / max(offered, 1)


@pyuvm.test()
class AbortBoundUnderHeaders(ReviewTest):
    """DR-14: the abort bound holds while a header wants every issue slot."""

    async def body(self):
        window = self.config.max_window
        one = b"\x80\x3f" * (self.config.beat_bytes // 2)
        await self.create(8, children=4, window_log2=window.bit_length() - 1,
                          quota=2 * window)
        await self.create(9, children=2, quota=2, acc_timeout=0)
        for seq in range(2 * window):
            for child in range(4 - seq % 2):
                self.send(8, seq, child, one)
        self.send(9, 0, 0, one)
        await self.drained(300)

        # one-row duplicates back to back, one header every issue slot
        for _ in range(600):
            self.send(9, 0, 0, one)
        await self.cycles(100)
        _command, took = await self.timed_command(regs.CMD_ABORT, 8, completions=1)
        busy = not self.env.ingress.idle.is_set()
        self.report("abort under one-row headers, cycles", took)
        self.report("abort bound", self.abort_bound())
        await self.drained(100)
        if not busy:
            raise TestFailure("header traffic ended before the abort completed")
        if took > self.abort_bound():
            raise TestFailure(f"abort took {took} cycles, bound {self.abort_bound()}")


@pyuvm.test()
class PausedPacketSlotReused(ReviewTest):
    """DR-15: a packet paused mid-stream while its slot expires and is reused."""

    async def body(self):
        rng = np.random.default_rng(125)
        acc = 3
        first, paused, third, other, second = (ints(rng, 1024) for _ in range(5))
        await self.fill_pool(keep=1)
        await self.create(1, children=3, quota=2, acc_timeout=acc)
        await self.create(2, children=2, quota=2, acc_timeout=0)
        self.send(1, 0, 0, first, dtype=INT32)
        await self.drained(0)
        start = cycle_now()
        await self.send_paused(1, 0, 1, paused, after=4, dtype=INT32)

        # the slot times out and is released while rows 4 onwards wait
        notice = await self.wait_raw(1, 0, "notify", limit=acc * TICK + 1000)
        if notice.header.status != regs.NT_TIMEOUT:
            raise TestFailure(f"notification {notice.describe()}")
        await self.until(start + 5000)
        await self.expect_free(1, "after the expiry")
        self.send(2, 0, 0, other, dtype=INT32)
        self.resume_ingress()
        await self.drained(200)
        await self.expect_free(0, "after group 2 allocated")
        self.send(2, 0, 1, second, dtype=INT32)
        self.send(1, 0, 2, third, dtype=INT32, port=0x3C)
        await self.drained(300)
        await self.settle()
        results = self.raw_of(2, 0, "down")
        if len(results) != 1 or results[0].payload != int_sum(other, second):
            raise TestFailure("the reused slot's chunk holds rows of the paused packet")
        late = self.raw_of(1, 0, "late")
        if [(p.dest, p.header.status) for p in late] != [(0x3C, regs.NT_TIMEOUT)]:
            raise TestFailure(f"late notifications {[p.describe() for p in late]}")
        if self.raw_of(1, 0, "down"):
            raise TestFailure("the expired chunk produced a result")


# ----------------------------------------------------------------------------
# Review of child-order mode
# ----------------------------------------------------------------------------

class ChildOrderReview(ReviewTest):
    """Child-order groups whose BF16 sums depend on the order of the contributions."""

    timeout_cycles = 150_000
    data_seed = 2200

    def build_phase(self):
        super().build_phase()
        self.chunk_latency = ChunkLatency("chunk_latency", self)
        self.rng = np.random.default_rng(self.data_seed)
        self.data = {}

    def connect_phase(self):
        super().connect_phase()
        self.env.ingress.ap.connect(self.chunk_latency.analysis_export)
        self.env.egress.ap.connect(self.chunk_latency.analysis_export)

    @property
    def child_count(self):
        return min(16, self.config.max_children)

    def contribute(self, group, seq, child, length=1024, **fields):
        key = (group, seq, child)
        if key not in self.data:
            self.data[key] = spread_payload(self.rng, BF16, length)
        return self.send(group, seq, child, self.data[key], **fields)

    async def create_ordered(self, group, **fields):
        fields.setdefault("children", self.child_count)
        return await self.create(group, child_order=1, **fields)

    def check_ordered(self, group, seq, children=None):
        """One downward result, the child-order sum of the chunk's contributions."""
        children = self.child_count if children is None else children
        payloads = [self.data[group, seq, child] for child in range(children)]
        down = self.raw_of(group, seq, "down")
        if len(down) != 1:
            raise TestFailure(f"g{group} s{seq}: {len(down)} results, expected 1")
        if down[0].payload != ordered_sum(BF16, payloads):
            raise TestFailure(f"g{group} s{seq}: result is not the child-order sum")
        return order_matters(BF16, payloads)

    def check_aborted(self, group, seqs, reason):
        """No result and one notification with the reason for each chunk."""
        for seq in seqs:
            if self.raw_of(group, seq, "down") or self.raw_of(group, seq, "up"):
                raise TestFailure(f"g{group} s{seq}: an aborted chunk sent a result")
            notices = [p.header.status for p in self.raw_of(group, seq, "notify")]
            if notices != [reason]:
                raise TestFailure(f"g{group} s{seq}: notifications {notices}, expected "
                                  f"[{reason}]")

    async def park_counts(self, parks, replays=None):
        """PARKS and, when given, REPLAYS against the counts the stimulus makes."""
        seen_parks = await self.csr.read32(regs.PARKS)
        seen_replays = await self.csr.read32(regs.REPLAYS)
        self.report("parks", seen_parks)
        self.report("replays", seen_replays)
        if seen_parks != parks:
            raise TestFailure(f"PARKS {seen_parks}, expected {parks}")
        if replays is not None and seen_replays != replays:
            raise TestFailure(f"REPLAYS {seen_replays}, expected {replays}")

    async def park_chunks(self, group, seqs, children, missing=()):
        """Every child but 0 and the missing ones of each chunk, highest child first.

        The first arrival of every chunk is sent before the rest, so the chunks are
        allocated close together.
        """
        order = [c for c in reversed(range(1, children)) if c not in missing]
        for child in order:
            for seq in seqs:
                self.contribute(group, seq, child)
        return len(order) * len(seqs)

    def parked_abort_bound(self, parked, chunks, replay, others=0):
        """Abort bound with P parked entries in C chunks, a replay of the group in flight
        or not, and the parked entries of other groups released ahead of its own."""
        bound = (self.abort_bound() + DRAIN_ENTRY * (parked + others)
                 + DRAIN_CHUNK * chunks)
        if replay:
            bound += DEC_QUEUE_DEPTH * (self.config.rows + 1) + REPLAY_ISSUE
        return bound

    def report_latency(self, label):
        latencies = [latency for latency, _g, _s in self.chunk_latency.latencies]
        if latencies:
            self.report(f"{label} worst latency (cycles)", max(latencies))
            self.report(f"{label} mean latency (cycles)",
                        round(sum(latencies) / len(latencies), 1))


@pyuvm.test()
class ReverseFoldBurst(ChildOrderReview):
    """DR-22: reverse child order over 64 groups, child 0 of every group back to back."""

    async def body(self):
        cfg = self.config
        children = self.child_count
        groups = min(64, cfg.groups, cfg.slots // children)
        for group in range(groups):
            await self.create_ordered(group, quota=children)
        for group in range(groups):
            for child in reversed(range(1, children)):
                self.contribute(group, 0, child)
        await self.drained(300)
        await self.expect_free(cfg.slots - groups * children,
                               "with every contribution but child 0's parked")

        # each fold starts a run of children - 1 replays
        for group in range(groups):
            self.contribute(group, 0, 0)
        await self.drained(400)
        await self.settle()
        depends = sum([self.check_ordered(group, 0) for group in range(groups)])
        self.report("groups", groups)
        self.report("result elements whose sum depends on the order", depends)
        if not depends:
            raise TestFailure("the payloads give the same sums in any order")
        self.report_latency("child 0 burst")
        drops = sum([await self.csr.read32(regs.drop_count(r)) for r in range(1, 19)])
        if drops:
            raise TestFailure(f"{drops} drops, every contribution had a slot")
        await self.park_counts(groups * (children - 1), groups * (children - 1))
        await self.expect_free(cfg.slots - groups, "with every chunk in HOLD")


@pyuvm.test()
class ReplaySlippedTakes(ChildOrderReview):
    """DR-23: replays behind paused packets and behind a held egress, ECC counts checked."""

    data_seed = 2300

    async def body(self):
        cfg = self.config
        children = self.child_count
        groups = min(6, cfg.groups - 1, (cfg.slots - 2 * cfg.max_window) // (3 * children))
        filler = groups
        for group in range(groups):
            await self.create_ordered(group, window_log2=1, quota=2 + children)
        # one child, so every filler packet completes a chunk and queues a result
        await self.create(filler, children=1, window_log2=cfg.max_window.bit_length() - 1,
                          quota=2 * cfg.max_window)
        rng = np.random.default_rng(self.data_seed)
        injected = 0
        filler_seq = 0

        for seq, held in ((0, False), (1, True)):
            # one parked row of every group with a single-bit error, so the replays
            # report their corrected words close together
            for group in range(groups):
                for child in reversed(range(1, children)):
                    if child == 1 + group % (children - 1):
                        await self.drained(100)
                        await self.csr.inject(inject_word(int(rng.integers(cfg.lanes)),
                                                          int(rng.integers(32))))
                        self.contribute(group, seq, child)
                        await self.drained(100)
                        injected += 1
                    else:
                        self.contribute(group, seq, child)
            await self.drained(200)

            # child 0 folds between filler packets that pause mid-stream
            if held:
                self.hold_egress(True)
            self.env.ingress.gaps(0.3, seed=23 + seq)
            for group in range(groups):
                self.contribute(group, seq, 0)
                for _ in range(2):
                    self.send(filler, filler_seq, 0, spread_payload(rng, BF16, 1024))
                    filler_seq += 1
            await self.drained(400)
            self.env.ingress.gaps(0.0, seed=0)
            if held:
                await self.cycles(2000)
                self.hold_egress(False)
            await self.settle()
            # the model holds a group's quota for each replay's release until this passes
            await self.cycles(children * self.model.timing.replay_window)

        depends = sum([self.check_ordered(group, seq) for group in range(groups)
                       for seq in (0, 1)])
        self.report("result elements whose sum depends on the order", depends)
        corrected = await self.csr.read32(regs.ECC_CORRECTED)
        self.report("parked rows with a single-bit error", injected)
        self.report("ECC_CORRECTED", corrected)
        if corrected != injected:
            raise TestFailure(f"ECC_CORRECTED {corrected}, {injected} parked words were "
                              "corrupted and each is used once")
        parks = 2 * groups * (children - 1)
        await self.park_counts(parks, parks)


@pyuvm.test()
class FoldProvesReceipt(ChildOrderReview):
    """DR-24: chunk S + W arrives out of order while S is in HOLD, behind sent ops."""

    data_seed = 2400

    async def body(self):
        cfg = self.config
        children = self.child_count
        targets = min(8, cfg.groups // 2, cfg.slots // (4 * children))
        backlog = list(range(targets, targets + 4))
        room = cfg.slots - targets * (1 + children) - 4
        window = cfg.max_window
        held = min(window, room // len(backlog))
        for group in range(targets):
            await self.create_ordered(group, quota=1 + children)
        for group in backlog:
            await self.create(group, children=1, window_log2=window.bit_length() - 1,
                              quota=held)

        # chunk S of every target in child order, its result sent
        for group in range(targets):
            for child in range(children):
                self.contribute(group, 0, child)
        await self.drained(400)
        await self.settle()
        if any(len(self.raw_of(group, 0, "down")) != 1 for group in range(targets)):
            raise TestFailure("chunk S of a target group did not complete")

        # one-row results held in egress, and S + W parked from child 1 up
        self.hold_egress(True)
        one = b"\x80\x3f" * (cfg.beat_bytes // 2)
        for group in backlog:
            for seq in range(held):
                self.send(group, seq, 0, one)
        for group in range(targets):
            for child in reversed(range(1, children)):
                self.contribute(group, 1, child)
        await self.drained(300)
        await self.expect_free(cfg.slots - targets * (1 + children) - len(backlog) * held,
                               "with S held and S + W parked")

        # child 0 proves receipt of S and folds while the sent ops are issued
        self.hold_egress(False)
        for group in range(targets):
            self.contribute(group, 1, 0)
        await self.drained(400)
        await self.settle()
        depends = sum([self.check_ordered(group, seq) for group in range(targets)
                       for seq in (0, 1)])
        self.report("result elements whose sum depends on the order", depends)
        for group in backlog:
            for seq in range(held):
                if len(self.raw_of(group, seq, "down")) != 1:
                    raise TestFailure(f"backlog g{group} s{seq}: no single result")
        await self.expect_free(cfg.slots - targets - len(backlog) * held,
                               "with S released and S + W in HOLD")
        await self.park_counts(targets * (children - 1), targets * (children - 1))


@pyuvm.test()
class ParkedEntriesReleased(ChildOrderReview):
    """DR-25: aborts, expiries and poison of chunks with many parked entries together."""

    data_seed = 2500
    timeout_cycles = 200_000

    async def body(self):
        cfg = self.config
        children = self.child_count
        chunks = min(8, cfg.max_window, cfg.slots // (3 * children + 4))
        log2 = chunks.bit_length() - 1
        seqs = list(range(chunks))
        aborted, expired, poisoned = 1, 2, 3
        # the expired group's headers all come before its earliest expiry
        span = chunks * (children - 1) * (cfg.rows + 1)
        acc = -(-span // TICK) + 2
        for group, timeout in ((aborted, 0), (expired, acc), (poisoned, 0)):
            await self.create_ordered(group, window_log2=log2, quota=chunks * children,
                                      acc_timeout=timeout)
        rng = np.random.default_rng(self.data_seed)

        # poisoned: child 0 folds a row with a double-bit error, child 1 is held back
        for seq in seqs:
            await self.drained(100)
            await self.csr.inject(inject_word(int(rng.integers(cfg.lanes)), 5, 21))
            self.contribute(poisoned, seq, 0)
        await self.drained(100)
        parks = await self.park_chunks(poisoned, seqs, children, missing=(1,))
        parks_aborted = await self.park_chunks(aborted, seqs, children)
        await self.drained(200)
        start = cycle_now()
        parks += parks_aborted + await self.park_chunks(expired, seqs, children)
        await self.drained(100)
        await self.expect_free(cfg.slots - 3 * chunks * children + chunks,
                               "with the chunks parked")

        # poison, abort and expiries close together
        await self.until(start + (acc - 1) * TICK)
        for seq in seqs:
            self.contribute(poisoned, seq, 1)
        _command, took = await self.timed_command(regs.CMD_ABORT, aborted, completions=1)
        self.report("abort of a group with parked entries, cycles", took)
        self.report("parked entries of the aborted group", parks_aborted)
        self.report("chunks of the aborted group", chunks)
        # the poisoned and expired chunks' entries may be released ahead of its own
        others = parks - parks_aborted
        bound = self.parked_abort_bound(parks_aborted, chunks, replay=False, others=others)
        self.report("abort bound with the parked entries, cycles", bound)
        if took > bound:
            self.defer(f"abort took {took} cycles, bound {bound}")
        await self.until(start + span + acc * TICK + cfg.slots + 64 + 400)
        await self.settle()

        self.check_aborted(expired, seqs, regs.NT_TIMEOUT)
        self.check_aborted(poisoned, seqs, regs.NT_POISON)
        if self.raw_of(aborted):
            raise TestFailure("the aborted group sent a packet")
        await self.expect_free(cfg.slots, "with every chunk released")
        await self.park_counts(parks)


@pyuvm.test()
class ReplaysCutShort(ChildOrderReview):
    """DR-26: poison, expiry and abort with replays queued and in progress."""

    # the poisons and expiries make more records than the event queue holds
    check_events = False
    # REPLAYS is checked phase by phase in the body, because the model leaves the replay
    # count of the expiry phase open
    unmodelled = ("REPLAYS",)
    data_seed = 2600
    timeout_cycles = 250_000

    async def phase_replays(self, label, possible, modelled=True):
        """Replays of one phase against the parked entries that had their turn, and
        against the model's bounds where the model gives them."""
        replays = await self.csr.read32(regs.REPLAYS)
        low, high = self.model.counters.bounds("replays")
        done, (low_before, high_before) = replays - self.replays, self.bounds
        self.replays, self.bounds = replays, (low, high)
        self.report(f"replays in the {label} phase", done)
        self.report(f"replays possible in the {label} phase", possible)
        if done > possible:
            self.defer(f"{label}: {done} replays, more than the {possible} parked entries "
                       "that had their turn")
        if modelled:
            self.report(f"model's replays in the {label} phase",
                        f"{low - low_before}..{high - high_before}")
            if not low - low_before <= done <= high - high_before:
                self.defer(f"{label}: {done} replays, model {low - low_before}.."
                           f"{high - high_before}")
        return done

    async def open_spaced(self, group, seqs, children, log2):
        """Parks of every child but 0 and the last, the chunks opened one fold run apart.

        A fold of child 0 takes the datapath for its own rows and those of its replays,
        and s_axis waits meanwhile. The chunks are opened that far apart, so each child 0
        can be sent the same few cycles ahead of its own chunk's earliest expiry.
        """
        cfg = self.config
        rows = cfg.rows + 1
        gap = children * rows
        span = len(seqs) * gap + len(seqs) * (children - 3) * rows
        self.acc = -(-span // TICK) + 2
        self.lead = 2 * rows
        await self.create_ordered(group, window_log2=log2, quota=len(seqs) * children,
                                  acc_timeout=self.acc)
        await self.drained(0)
        opened = {}
        for seq in seqs:
            opened[seq] = cycle_now()
            self.contribute(group, seq, children - 2)
            await self.until(opened[seq] + gap)
        for child in reversed(range(1, children - 2)):
            for seq in seqs:
                self.contribute(group, seq, child)
        await self.drained(0)
        return opened

    async def body(self):
        cfg = self.config
        children = self.child_count
        chunks = min(16, cfg.max_window, cfg.slots // children)
        log2 = chunks.bit_length() - 1
        seqs = list(range(chunks))
        rng = np.random.default_rng(self.data_seed)
        parks = 0
        self.replays = await self.csr.read32(regs.REPLAYS)
        self.bounds = self.model.counters.bounds("replays")

        # poison: the first replay of every chunk reads a parked double-bit error
        group = 1
        await self.create_ordered(group, window_log2=log2, quota=chunks * children,
                                  acc_timeout=0)
        parks += await self.park_chunks(group, seqs, children, missing=(1,))
        for seq in seqs:
            await self.drained(100)
            await self.csr.inject(inject_word(int(rng.integers(cfg.lanes)), 2, 30))
            self.contribute(group, seq, 1)
            parks += 1
        await self.drained(100)
        for seq in seqs:
            self.contribute(group, seq, 0)
        await self.drained(400)
        await self.settle()
        self.check_aborted(group, seqs, regs.NT_POISON)
        await self.expect_free(cfg.slots, "after the poisoned chunks")
        await self.phase_replays("poison", chunks * (children - 1))

        # expiry: the last child never comes, the replays run into the deadlines
        group = 2
        opened = await self.open_spaced(group, seqs, children, log2)
        for seq in seqs:
            await self.until(opened[seq] + (self.acc - 1) * TICK - self.lead)
            self.contribute(group, seq, 0)
        await self.until(opened[seqs[-1]] + self.acc * TICK + cfg.slots + 64 + 400)
        await self.settle()
        self.check_aborted(group, seqs, regs.NT_TIMEOUT)
        await self.expect_free(cfg.slots, "after the expired chunks")
        before = await self.phase_replays("expiry", chunks * (children - 2), modelled=False)
        # Where a chunk's replays all fit in the replay credits (the small build), none is
        # left waiting when its chunk expires, so the share is only reported there
        # (README known issues)
        cut_short_possible = children - 2 > REPLAY_CREDITS
        if cut_short_possible and not 0 < before < chunks * (children - 2):
            self.defer(f"expiry: {before} of {chunks * (children - 2)} replays ran before "
                       "the expiries, so none was cut short or none ran")
        parks += chunks * (children - 2)

        # abort: pushed once every child 0 is in
        group = 3
        released = await self.csr.read32(regs.PARKS) - await self.csr.read32(regs.REPLAYS)
        await self.create_ordered(group, window_log2=log2, quota=chunks * children,
                                  acc_timeout=0)
        parks += await self.park_chunks(group, seqs, children, missing=(children - 1,))
        await self.drained(100)
        for seq in seqs:
            self.contribute(group, seq, 0)
        await self.drained(0)
        # no entry parks from here on, so this is the most that the abort can find
        parked = (await self.csr.read32(regs.PARKS) - await self.csr.read32(regs.REPLAYS)
                  - released)
        _command, took = await self.timed_command(regs.CMD_ABORT, group, completions=1)
        bound = self.parked_abort_bound(parked, chunks, replay=True)
        self.report("abort during replays, cycles", took)
        self.report("abort bound with the parked entries and a replay, cycles", bound)
        if took > bound:
            self.defer(f"abort during replays took {took} cycles, bound {bound}")
        await self.drained(200)
        await self.settle()
        if self.raw_of(group):
            raise TestFailure("the aborted group sent a packet")
        await self.expect_free(cfg.slots, "after the abort")
        await self.phase_replays("abort", chunks * (children - 2))
        await self.park_counts(parks)

    async def quiesce(self):
        # The model cannot say how many replays of a chunk run before its expiry, so it
        # leaves the fold that starts them undecided. The outcome does not depend on it,
        # because the last child never comes, and the test checks that outcome itself.
        self.forgive(r"g2 s\d+: replays may still run when the chunk's deadline passes",
                     "replays against the deadline")
        await super().quiesce()
