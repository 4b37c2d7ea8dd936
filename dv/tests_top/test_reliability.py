# ============================================================================
# test_reliability.py : duplicates, copies, timeouts, inner nodes and ECC
# ============================================================================

import pyuvm
from cocotb.triggers import FallingEdge

from sbr_model import arith, regs
from tb.base import SEED, SbrTest
from tb.bench import TestFailure, inject_word
from tb.traffic import Job

P = b"\x80\x3f" * 64
TICK = 256


@pyuvm.test()
class Duplicates(SbrTest):
    """Duplicates in ACCUM, in COMPLETING and in HOLD after receipt."""

    async def body(self):
        await self.create(1, children=3, window_log2=1, quota=4)
        self.send(1, 0, 0, P)
        self.send(1, 0, 0, P)
        self.send(1, 0, 1, P)
        self.send(1, 0, 2, P)
        self.send(1, 0, 2, P)
        await self.drained(300)
        self.send(1, 2, 0, P)
        await self.drained(200)
        self.send(1, 0, 0, P, retransmit=1)
        await self.drained(200)
        await self.settle()
        if len(self.seen(1, 0, "down")) != 1:
            raise TestFailure("chunk 0 did not complete exactly once")
        count = await self.csr.read32(regs.drop_count(regs.DUPLICATE))
        low, high = self.model.counters.bounds(("drop", regs.DUPLICATE))
        self.report("DUPLICATE drops", count)
        if count < 2 or not low <= count <= high:
            raise TestFailure(f"DROP_COUNT[DUPLICATE] {count}, model {low}..{high}")


@pyuvm.test()
class RetransmitCopy(SbrTest):
    """A retransmission after completion gets a unicast copy, and after release nothing."""

    async def body(self):
        await self.create(2, children=4, window_log2=0, quota=2)
        for child in (3, 1, 0, 2):
            self.send(2, 0, child, P)
        await self.drained(300)
        self.send(2, 0, 2, P, retransmit=1, port=0x52)
        await self.drained(300)
        await self.settle()
        copies = self.seen(2, 0, "copy")
        result = self.seen(2, 0, "down")
        if len(copies) != 1 or len(result) != 1:
            raise TestFailure(f"{len(copies)} copies and {len(result)} results")
        copy = copies[0]
        if (copy.mcast, copy.dest, copy.header.child, copy.header.result,
                copy.header.retransmit) != (0, 0x52, 2, 1, 1):
            raise TestFailure(f"copy header {copy.describe()}")
        if copy.payload != result[0].payload:
            raise TestFailure("copy payload differs from the result")
        for child in range(4):
            self.send(2, 1, child, P)
        await self.drained(300)
        self.send(2, 0, 2, P, retransmit=1, port=0x52)
        await self.drained(300)
        await self.settle()
        if len(self.seen(2, 0)) != 2:
            raise TestFailure("a stale retransmission was answered")
        self.expect_reason(2, 0, 2, regs.STALE_CHUNK)


@pyuvm.test()
class Timeouts(SbrTest):
    """ACCUM and HOLD expiry, their marks and the late notifications."""

    async def body(self):
        timeout = 3
        await self.create(3, children=2, window_log2=0, quota=2, acc_timeout=timeout)
        wait = timeout * TICK + self.config.slots + 64 + 400
        self.send(3, 0, 0, P)
        self.send(3, 1, 0, P)
        self.send(3, 1, 1, P)
        await self.drained(wait)
        self.send(3, 0, 1, P, port=0x61)
        self.send(3, 1, 1, P, port=0x62, retransmit=1)
        await self.drained(300)
        await self.settle()
        notices = self.seen(3, kind="notify")
        if [(p.header.seq, p.header.status) for p in notices] != [(0, regs.NT_TIMEOUT)]:
            raise TestFailure(f"notifications {[p.describe() for p in notices]}")
        # expiry within (timeout - 1) x 256 and timeout x 256 + SLOTS + 64 of the header, with
        # 32 cycles of port slack and the notification's own way out
        allocated = [w for w, p, _o in self.env.scoreboard.outcomes
                     if (p.header.group, p.header.seq, p.header.child) == (3, 0, 0)][0]
        left = [w for w, p, _e in self.env.scoreboard.packets_seen
                if p.header.notify and p.header.seq == 0 and p.mcast][0]
        took = left - allocated
        self.report("ACCUM expiry, cycles after the header", took)
        if not (timeout - 1) * TICK <= took <= timeout * TICK + self.config.slots + 64 + 32 + 48:
            raise TestFailure(f"ACCUM timeout of {timeout} ticks expired after {took} cycles")
        late = sorted(self.seen(3, kind="late"), key=lambda p: p.header.seq)
        got = [(p.header.seq, p.header.status, p.dest, p.header.child) for p in late]
        if got != [(0, regs.NT_TIMEOUT, 0x61, 1), (1, regs.NT_EXPIRED, 0x62, 1)]:
            raise TestFailure(f"late notifications {got}")


@pyuvm.test()
class LargeTimeout(SbrTest):
    """Timeouts above 2^15 ticks must not expire early."""

    async def body(self):
        await self.create(4, children=2, window_log2=0, quota=2, acc_timeout=40000)
        await self.create(5, children=2, window_log2=0, quota=2, acc_timeout=65535)
        self.send(4, 0, 0, P)
        self.send(5, 0, 0, P)
        await self.drained(4 * TICK + 2 * self.config.slots)
        self.send(4, 0, 1, P)
        self.send(5, 0, 1, P)
        await self.drained(300)
        await self.settle()
        if len(self.seen(4, 0, "down")) != 1 or len(self.seen(5, 0, "down")) != 1:
            raise TestFailure("a chunk with a long timeout did not complete")


@pyuvm.test()
class InnerNode(SbrTest):
    """Partial up, re-send from WAIT_PARENT, parent's result down, WAIT_PARENT timeout."""

    async def body(self):
        parent = 0x70
        await self.create(6, children=2, window_log2=0, quota=2, is_root=0,
                          parent_port=parent, up_child=9, resend_interval=0)
        await self.create(7, children=2, window_log2=0, quota=2, is_root=0,
                          parent_port=parent, up_child=3, wait_timeout=3)
        self.send(6, 0, 0, P)
        self.send(6, 0, 1, P)
        self.send(7, 0, 0, P)
        self.send(7, 0, 1, P)
        await self.drained(300)
        self.send(6, 0, 1, P, retransmit=1, port=0x66)
        await self.drained(300)
        down = b"\x00\x40" * 64
        self.send(6, 0, 0, down, result=1, port=parent)
        await self.drained(3 * TICK + self.config.slots + 500)
        self.send(7, 0, 0, down, result=1, port=parent)
        await self.drained(300)
        await self.settle()
        up = self.seen(6, 0, "up")
        resend = self.seen(6, 0, "resend")
        result = self.seen(6, 0, "down")
        if len(up) != 1 or len(resend) != 1 or len(result) != 1:
            raise TestFailure(f"g6: {len(up)} partials, {len(resend)} re-sends, "
                              f"{len(result)} results")
        if (up[0].dest, up[0].header.child, resend[0].header.retransmit) != (parent, 9, 1):
            raise TestFailure(f"g6 partial {up[0].describe()} re-send {resend[0].describe()}")
        if result[0].payload != down:
            raise TestFailure("parent's result changed on its way down")
        notices = self.seen(7, 0, "notify")
        if len(notices) != 1 or notices[0].header.status != regs.NT_TIMEOUT:
            raise TestFailure(f"g7 notifications {[p.describe() for p in notices]}")
        self.expect_reason(7, 0, 0, regs.RESULT_UNEXPECTED)


@pyuvm.test()
class RetireWithParentOutstanding(SbrTest):
    """A retire while the parent's result is outstanding finishes once it arrives."""

    async def body(self):
        parent = 0x71
        await self.create(8, children=2, window_log2=0, quota=2, is_root=0,
                          parent_port=parent)
        self.send(8, 0, 0, P)
        self.send(8, 0, 1, P)
        await self.drained(300)
        retire = await self.push(regs.CMD_RETIRE, 8)
        await self.cycles(300)
        self.send(8, 0, 0, P, result=1, port=parent)
        await self.drained(300)
        self.send(8, 1, 0, P)
        self.send(8, 1, 1, P)
        status = await self.wait_completion(retire, limit=4000)
        if status != regs.ST_OK:
            raise TestFailure(f"retire completed with {status}")
        await self.settle()
        if len(self.seen(8, 0, "down")) != 1:
            raise TestFailure("the parent's result was not sent down during the drain")


@pyuvm.test()
class EccErrors(SbrTest):
    """Injected single and double bit errors on accumulation and result reads."""

    async def body(self):
        await self.csr.write32(regs.INT_ENABLE, regs.INT_ECC_CORRECTED | regs.INT_ECC_UNCORRECTABLE)
        await self.create(9, children=2, window_log2=2, quota=4)
        await self.create(10, children=1, window_log2=2, quota=4)
        # single bit in a data bit, corrected by the accumulation read
        await self.csr.inject(inject_word(3, 5))
        self.send(9, 0, 0, P)
        await self.drained(100)
        self.send(9, 0, 1, P)
        await self.drained(300)
        status = await self.csr.read32(regs.INT_STATUS)
        if not status & regs.INT_ECC_CORRECTED or not int(self.dut.irq.value):
            raise TestFailure(f"INT_STATUS 0x{status:x} irq {self.dut.irq.value} after a "
                              "corrected word")
        await self.csr.write32(regs.INT_STATUS, 0x3F)
        # two bits: the accumulation poisons the chunk
        await self.csr.inject(inject_word(7, 1, 36))
        self.send(9, 1, 0, P)
        await self.drained(100)
        self.send(9, 1, 1, P)
        await self.drained(300)
        # two bits on a one-child chunk: the result read finds them
        await self.csr.inject(inject_word(0, 31, 2))
        self.send(10, 0, 0, P)
        await self.drained(300)
        # single bit in a check bit read by the result builder, then by a copy
        await self.csr.inject(inject_word(60 % self.config.lanes, 38))
        self.send(10, 1, 0, P)
        await self.drained(300)
        self.send(10, 1, 0, P, retransmit=1, port=0x77)
        await self.drained(300)
        # a lane past DP_LANES, or a bit past 38, corrupts nothing
        if self.config.dp_lanes == 32:
            await self.csr.inject(inject_word(40, 4))
        else:
            await self.csr.inject(inject_word(5, 45))
        self.send(10, 2, 0, P)
        await self.drained(300)
        await self.settle()
        status = await self.csr.read32(regs.INT_STATUS)
        if not status & regs.INT_ECC_UNCORRECTABLE:
            raise TestFailure(f"INT_STATUS 0x{status:x} after uncorrectable words")
        poison = [p.header.seq for p in self.seen(kind="notify")
                  if p.header.status == regs.NT_POISON]
        if sorted(poison) != [0, 1]:
            raise TestFailure(f"POISON notifications for chunks {poison}")
        if len(self.seen(9, 0, "down")) != 1 or len(self.seen(10, 1, "down")) != 1:
            raise TestFailure("a chunk with a corrected word did not complete")
        if len(self.seen(10, 2, "down")) != 1:
            raise TestFailure("an injection outside the codewords disturbed a chunk")


@pyuvm.test()
class RandomLoss(SbrTest):
    """Closed-loop INT32 sums with lost, duplicated and retransmitted packets."""

    timeout_cycles = 400_000

    async def body(self):
        children = min(4, self.config.max_children)
        groups = min(8, self.config.groups)
        jobs = []
        for group in range(groups):
            cfg = await self.create(group, children=children, window_log2=1,
                                    quota=self.config.slots // groups, acc_timeout=0x4000)
            jobs.append(Job(self.traffic, group, cfg, chunks=10, dtype=arith.DT_INT32,
                            length=256, seed=40 + group + 1000 * SEED, loss=0.05,
                            duplicate=0.05,
                            result_loss=0.05, retransmit_after=3000, respond=(0, 60)))
        self.env.ingress.gaps(0.1, seed=8 + SEED)
        self.env.egress.backpressure(0.2, seed=9 + SEED)
        await self.run_jobs(jobs, limit=300_000)
        for job in jobs:
            job.stopped = True
            job.check_sums()
        self.report("copies", len(self.traffic.copies))


@pyuvm.test()
class NotifyOverflow(SbrTest):
    """Forty expiries while egress is held: 32 notifications wait, the rest are dropped."""

    check_events = False

    async def body(self):
        window_log2 = self.config.max_window.bit_length() - 1
        chunks = 20
        for group in (11, 12):
            await self.create(group, children=2, window_log2=window_log2, quota=chunks,
                              acc_timeout=2)
        self.env.egress.sink.pause = True
        for group in (11, 12):
            for seq in range(chunks):
                self.send(group, seq, 0, P)
        await self.drained(2 * TICK + self.config.slots + 400)
        dropped = await self.csr.read32(regs.NOTIFY_DROPS)
        status = await self.csr.read32(regs.INT_STATUS)
        # the one notification already offered on the held m_axis is no longer queued
        if dropped not in (2 * chunks - 32, 2 * chunks - 33):
            raise TestFailure(f"NOTIFY_DROPS {dropped} with egress held, expected "
                              f"{2 * chunks - 33} or {2 * chunks - 32}")
        if not status & regs.INT_EVENT_OVERFLOW:
            raise TestFailure(f"INT_STATUS 0x{status:x}: no EVENT_OVERFLOW after 48 records")
        records = await self.csr.events()
        codes = sorted({code for code, _g, _s, _slot, _d in records})
        if len(records) != 32 or not set(codes) <= {regs.EV_TIMEOUT, regs.EV_NOTIFY_DROPPED}:
            raise TestFailure(f"{len(records)} event records with codes {codes}")

        # With the queue still full and the records read, four more expiries of
        # group 11 and a late notification of group 12 are dropped and recorded
        extra = 4
        late_port = 5
        for seq in range(chunks, chunks + extra):
            self.send(11, seq, 0, P)
        self.send(12, chunks - 1, 1, P, port=late_port)
        await self.drained(2 * TICK + self.config.slots + 400)
        total = await self.csr.read32(regs.NOTIFY_DROPS)
        if total != dropped + extra + 1:
            raise TestFailure(f"NOTIFY_DROPS {total} after {extra + 1} more notifications "
                              f"with the queue full, expected {dropped + extra + 1}")
        records = await self.csr.events()
        found = sorted((group, seq, slot, destination)
                       for code, group, seq, slot, destination in records
                       if code == regs.EV_NOTIFY_DROPPED)
        expected = sorted([(11, seq, 0, regs.event_destination(1, 0x4000 + 11))
                           for seq in range(chunks, chunks + extra)] +
                          [(12, chunks - 1, 0, regs.event_destination(0, late_port))])
        if found != expected:
            raise TestFailure(f"NOTIFY_DROPPED records (group, seq, slot, EVENT2) {found}, "
                              f"expected {expected}")

        self.env.egress.sink.pause = False
        await self.drained(1000)
        self.report("notifications dropped", total)
        notices = self.seen(kind="notify") + self.seen(kind="late")
        if len(notices) + total != 2 * chunks + extra + 1:
            raise TestFailure(f"{len(notices)} notifications left and {total} dropped for "
                              f"{2 * chunks + extra + 1} requests")
        for group, errors in ((11, chunks + extra), (12, chunks)):
            values = await self.csr.group_counters(group)
            if values["errors"] != errors:
                raise TestFailure(f"g{group} GRP_ERRORS {values['errors']}, expected {errors}")


@pyuvm.test()
class RetransmitWhileResultHeld(SbrTest):
    """A retransmission while the result waits in held egress is a duplicate, not a copy."""

    async def body(self):
        await self.create(13, children=2, window_log2=0, quota=2)
        self.env.egress.sink.pause = True
        self.send(13, 0, 0, P)
        self.send(13, 0, 1, P)
        await self.drained(300)
        # the result is complete and offered on m_axis, but not taken
        self.send(13, 0, 1, P, retransmit=1, port=0x5A)
        await self.drained(300)
        self.env.egress.sink.pause = False
        await self.drained(300)
        await self.settle()
        self.expect_reason(13, 0, 1, regs.DUPLICATE)
        copies = self.seen(13, 0, "copy")
        if copies:
            raise TestFailure(f"retransmission decided in COMPLETING got a copy: "
                              f"{copies[0].describe()}")
        count = await self.csr.read32(regs.drop_count(regs.DUPLICATE))
        if count != 1:
            raise TestFailure(f"DROP_COUNT[DUPLICATE] {count}, expected 1")


@pyuvm.test()
class SentOpFindsItsSlot(SbrTest):
    """Two results wait in held egress; the one that leaves goes to HOLD, the other does not."""

    async def body(self):
        dut = self.dut
        groups = (14, 15)
        for group in groups:
            await self.create(group, children=2, window_log2=0, quota=2)
        self.env.egress.sink.pause = True
        for group in groups:
            self.send(group, 0, 0, P)
            self.send(group, 0, 1, P)
        await self.drained(300)
        # let exactly one packet leave
        self.env.egress.sink.pause = False
        while True:
            await FallingEdge(dut.clk)
            if (int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value)
                    and int(dut.m_axis_tlast.value)):
                self.env.egress.sink.pause = True
                break
        await self.cycles(100)
        self.env.scoreboard.flush()
        left = [p.header.group for p in self.seen(kind="down")]
        if len(left) != 1:
            raise TestFailure(f"{len(left)} results left, expected one")
        gone = left[0]
        held = groups[1] if gone == groups[0] else groups[0]
        # child 1 of each group asks again: a copy only for the chunk whose result left
        self.send(gone, 0, 1, P, retransmit=1, port=0x61)
        self.send(held, 0, 1, P, retransmit=1, port=0x62)
        await self.drained(100)
        self.env.egress.sink.pause = False
        await self.drained(300)
        await self.settle()
        self.expect_reason(gone, 0, 1, regs.RETRANSMIT_ANSWERED)
        self.expect_reason(held, 0, 1, regs.DUPLICATE)
        if len(self.seen(gone, 0, "copy")) != 1 or self.seen(held, 0, "copy"):
            raise TestFailure(f"copies: g{gone} {len(self.seen(gone, 0, 'copy'))}, "
                              f"g{held} {len(self.seen(held, 0, 'copy'))}")



@pyuvm.test()
class HeldResultsLeaveAtFullRate(SbrTest):
    """Results built behind a held m_axis leave one beat per cycle once tready stays high."""

    async def body(self):
        groups = range(6)
        payload = P * 8
        for group in groups:
            await self.create(group, children=2, window_log2=0, quota=2)
        self.env.egress.sink.pause = True
        for group in groups:
            self.send(group, 0, 0, payload)
            self.send(group, 0, 1, payload)
        await self.drained(300)
        self.env.egress.sink.pause = False
        await self.drained(600)
        await self.settle()
        results = sorted(self.seen(kind="down"), key=lambda packet: packet.note["start"])
        if len(results) != len(groups):
            raise TestFailure(f"{len(results)} results left, expected {len(groups)}")
        beat_bytes = self.config.beat_bytes
        beats = 0
        for index, packet in enumerate(results):
            want = 1 + -(-packet.length // beat_bytes)
            taken = packet.note["end"] - packet.note["start"] + 1
            if taken != want:
                raise TestFailure(f"result {index} took {taken} cycles for {want} beats")
            if index and packet.note["start"] != results[index - 1].note["end"] + 1:
                raise TestFailure(f"gap of {packet.note['start'] - results[index - 1].note['end'] - 1}"
                                  f" cycles before result {index}")
            beats += want
        span = results[-1].note["end"] - results[0].note["start"] + 1
        self.report("beats per cycle after the hold", f"{beats}/{span}")


@pyuvm.test()
class WeightsSeenOnEgress(SbrTest):
    """With results and copies both waiting, m_axis sends one result per two copies."""

    async def body(self):
        copy_groups = range(0, 6)
        result_groups = range(8, 14)
        await self.csr.write32(regs.WRR_WEIGHTS, 0x00010201)
        for group in (*copy_groups, *result_groups):
            await self.create(group, children=2, window_log2=0, quota=2)
        for group in copy_groups:
            self.send(group, 0, 0, P)
            self.send(group, 0, 1, P)
        await self.drained(300)
        await self.settle()
        self.env.egress.sink.pause = True
        for group in copy_groups:
            for child in (0, 1):
                self.send(group, 0, child, P, retransmit=1, port=0x40 + 2 * group + child)
        for group in result_groups:
            self.send(group, 0, 0, P)
            self.send(group, 0, 1, P)
        await self.drained(300)
        self.env.egress.sink.pause = False
        await self.drained(600)
        await self.settle()
        copies = self.seen(kind="copy")
        results = [p for p in self.seen(kind="down") if p.header.group in result_groups]
        if len(copies) != 2 * len(copy_groups) or len(results) != len(result_groups):
            raise TestFailure(f"{len(copies)} copies and {len(results)} results left")
        order = sorted([(p.note["start"], "c") for p in copies] +
                       [(p.note["start"], "r") for p in results])
        classes = "".join(kind for _start, kind in order)
        self.report("class order", classes)
        # The first three reads were decided while m_axis was held and the
        # backlog was still forming. From then on both classes wait until
        # one runs out, so two results stand exactly two copies apart.
        tail = classes[3:]
        spots = [index for index, kind in enumerate(tail) if kind == "r"]
        checked = 0
        for first, second in zip(spots, spots[1:]):
            if "c" not in tail[second:]:
                break
            if second - first - 1 != 2:
                raise TestFailure(f"{second - first - 1} copies between two results in "
                                  f"{classes}, weights give 2")
            checked += 1
        if checked < 2:
            raise TestFailure(f"class order {classes} leaves too few rounds to check")


@pyuvm.test()
class UncorrectableBurst(SbrTest):
    """Rows left poisoned by cut packets, read by the next child while counters are read."""

    async def body(self):
        group = 5
        fp32 = arith.DT_FP32
        ones = b"\x00\x00\x80\x3f" * 256
        await self.create(group, children=3, window_log2=1, quota=4)
        await self.csr.write32(regs.COUNTER_GROUP, group)
        readings = []
        # tlast of child 1 on its second, third and fourth beat
        for seq, beats in enumerate((1, 2, 3)):
            self.send(group, seq, 0, ones, dtype=fp32)
            self.send(group, seq, 1, ones, dtype=fp32, beats=beats)
            self.send(group, seq, 2, ones, dtype=fp32)
            for _ in range(40):
                readings.append((await self.csr.read32(regs.ECC_UNCORRECTABLE),
                                 await self.csr.read32(regs.GRP_ERRORS)))
            await self.drained(300)
        await self.settle()

        # counts against the model
        uncorrectable = await self.csr.read32(regs.ECC_UNCORRECTABLE)
        errors = (await self.csr.group_counters(group))["errors"]
        low, high = self.model.counters.bounds("ecc_uncorrectable")
        self.report("ECC_UNCORRECTABLE", f"{uncorrectable}, model {low}..{high}")
        if not low <= uncorrectable <= high:
            raise TestFailure(f"ECC_UNCORRECTABLE {uncorrectable}, model {low}..{high}")
        low, high = self.model.counters.bounds(("group", group, "errors"))
        self.report("GRP_ERRORS", f"{errors}, model {low}..{high}")
        if not low <= errors <= high:
            raise TestFailure(f"g{group} GRP_ERRORS {errors}, model {low}..{high}")

        # A poisoned row reads as uncorrectable in every lane, and every record of the
        # group counts once in GRP_ERRORS.
        if not uncorrectable:
            raise TestFailure("no poisoned row was read, so the burst never happened")
        if uncorrectable % self.config.lanes:
            raise TestFailure(f"ECC_UNCORRECTABLE {uncorrectable} is not a whole number of "
                              f"{self.config.lanes}-word rows")
        if await self.csr.read32(regs.NOTIFY_DROPS):
            raise TestFailure("notifications dropped, so POISON aborts cannot be counted")
        framing = await self.csr.read32(regs.FRAMING_ERRORS)
        corrected = await self.csr.read32(regs.ECC_CORRECTED)
        poison = [p for p in self.seen(group, kind="notify") if p.header.status == regs.NT_POISON]
        if errors != uncorrectable + corrected + framing + len(poison):
            raise TestFailure(f"g{group} GRP_ERRORS {errors} for {uncorrectable} uncorrectable "
                              f"and {corrected} corrected words, {framing} framing errors and "
                              f"{len(poison)} POISON aborts")

        # reads during the burst see each count before or after an update
        for index, (words, total) in enumerate(readings):
            earlier = readings[index - 1] if index else (0, 0)
            if words < earlier[0] or total < earlier[1] or words > uncorrectable \
                    or total > errors:
                raise TestFailure(f"read {index} gave ECC_UNCORRECTABLE {words} and GRP_ERRORS "
                                  f"{total} after {earlier}, final {uncorrectable} and {errors}")
