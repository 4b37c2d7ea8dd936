# ============================================================================
# test_commands.py : create, modify, retire, abort, quota, parking and busy
# ============================================================================

import random

import cocotb
import numpy as np
import pyuvm

from sbr_model import arith, regs
from tb.base import ROOT, SEED, SbrTest
from tb.bench import TestFailure, cycle_now
from tb.traffic import Crowd, Job, make_payload

P = b"\x80\x3f" * 64


async def group_status(test, group):
    await test.csr.write32(regs.COUNTER_GROUP, group)
    value = await test.csr.read32(regs.GRP_STATUS)
    return value & 0x7FF, (value >> 12) & 3, (value >> 16) & 0x7FF


@pyuvm.test()
class ModifyUnderTraffic(SbrTest):
    """A modify flips the epoch of one group while another group keeps running."""

    timeout_cycles = 400_000

    async def body(self):
        children = min(4, self.config.max_children)
        old = await self.create(1, children=children, epoch=7, window_log2=1, quota=8)
        other = await self.create(2, children=children, epoch=3, window_log2=1, quota=4)
        first = self.traffic.add(Job(self.traffic, 1, old, chunks=1 << 30, seed=11,
                                     length=512, respond=(0, 30)))
        steady = self.traffic.add(Job(self.traffic, 2, other, chunks=40, seed=12,
                                      length=1024, respond=(0, 30)))
        first.start()
        steady.start()
        await self.cycles(3000)
        first.pause()
        await self.quiet(1)
        fields = dict(ROOT, epoch=8, children=max(1, children - 1), window_log2=2,
                      mcast_group=0x4001, quota=8)
        modify = await self.push(regs.CMD_MODIFY, 1, **fields)
        await self.cycles(100)
        used, state, _quota = await group_status(self, 1)
        if state not in (1, 2):
            self.defer(f"GRP_STATUS state {state} during the drain")
        # held chunks prove receipt with sends that are refused as DRAINING
        first.resume()
        status = await self.wait_completion(modify, limit=20000)
        if status != regs.ST_OK:
            raise TestFailure(f"modify completed with {status}")
        first.stopped = True
        await self.cycles(100)
        used, state, quota = await group_status(self, 1)
        if (used, state, quota) != (0, 1, 8):
            self.defer(f"after the flip: used {used}, state {state}, quota {quota}")
        new = regs.GroupConfig(**fields)
        self.traffic.jobs.pop(1)
        second = self.traffic.add(Job(self.traffic, 1, new, chunks=12, seed=13, length=256,
                                      first_seq=5000, respond=(0, 30)))
        second.start()
        start = cycle_now()
        while not (second.done.is_set() and steady.done.is_set()):
            if cycle_now() - start > 60000:
                for job in (second, steady):
                    missing = {c: job.chunks - len(r) for c, r in enumerate(job.received)
                               if len(r) < job.chunks}
                    if missing:
                        self.defer(f"g{job.group}: results missing {missing}")
                second.stopped = steady.stopped = True
                break
            await self.cycles(64)
        self.send(1, 0, 0, P, epoch=7)
        await self.drained(200)
        self.expect_reason(1, 0, 0, regs.STALE_EPOCH)


@pyuvm.test()
class QuotaCut(SbrTest):
    """A quota cut below the used count takes no live slot."""

    async def body(self):
        await self.create(3, children=2, window_log2=3, quota=6)
        for seq in range(5):
            self.send(3, seq, 0, P)
        await self.drained(100)
        await self.command(regs.CMD_SET_QUOTA, 3, quota=2)
        await self.cycles(100)
        used, _state, quota = await group_status(self, 3)
        if (used, quota) != (5, 2):
            self.defer(f"after the cut: GRP_STATUS used {used}, quota {quota}")
        self.send(3, 5, 0, P)
        await self.drained(100)
        self.expect_reason(3, 5, 0, regs.NO_SLOT)
        for seq in range(5):
            self.send(3, seq, 1, P)
        await self.drained(400)
        if len(self.seen(3, kind="down")) != 5:
            raise TestFailure("live chunks did not complete after the quota cut")
        # chunks 8 to 12 prove receipt of 0 to 4, one slot frees after the other
        for seq in range(8, 13):
            self.send(3, seq, 0, P)
            self.send(3, seq, 1, P)
            await self.drained(100)
        await self.drained(300)
        used, _state, _quota = await group_status(self, 3)
        self.report("used after receipts", used)


@pyuvm.test()
class BadCommands(SbrTest):
    """Status codes for bad groups, states and arguments, and SLVERR for bad opcodes."""

    async def body(self):
        cfg = self.config
        await self.command(regs.CMD_CREATE, cfg.groups, expect=regs.ST_BAD_GROUP, children=2)
        await self.command(regs.CMD_MODIFY, 4, expect=regs.ST_BAD_STATE, children=2, epoch=1)
        await self.command(regs.CMD_ABORT, 4, expect=regs.ST_BAD_STATE)
        await self.command(regs.CMD_SET_QUOTA, 4, expect=regs.ST_BAD_STATE, quota=3)
        await self.command(regs.CMD_RETIRE, 4, expect=regs.ST_BAD_STATE)
        await self.command(regs.CMD_CREATE, 4, expect=regs.ST_BAD_ARG, children=0)
        await self.command(regs.CMD_CREATE, 4, expect=regs.ST_BAD_ARG,
                           children=cfg.max_children + 1)
        big = cfg.max_window.bit_length()
        await self.command(regs.CMD_CREATE, 4, expect=regs.ST_BAD_ARG, children=2,
                           window_log2=big)
        await self.create(4, children=2, epoch=6, quota=2)
        await self.command(regs.CMD_CREATE, 4, expect=regs.ST_BAD_STATE, children=2)
        await self.command(regs.CMD_MODIFY, 4, expect=regs.ST_BAD_ARG, children=2, epoch=6)
        # a bad status changes nothing
        self.send(4, 0, 0, P, epoch=6)
        self.send(4, 0, 1, P, epoch=6)
        await self.drained(300)
        if len(self.seen(4, 0, "down")) != 1:
            raise TestFailure("group changed by a refused command")
        for opcode in (0, 6, 15):
            command = regs.Command(opcode, 4, self.next_tag())
            if await self.csr.push(command):
                raise TestFailure(f"CMD_PUSH took opcode {opcode}")
        retire = await self.push(regs.CMD_RETIRE, 4)
        await self.cycles(100)
        # chunk 1 is refused as DRAINING but proves receipt of chunk 0
        self.send(4, 1, 0, P, epoch=6)
        self.send(4, 1, 1, P, epoch=6)
        if await self.wait_completion(retire, limit=3000) != regs.ST_OK:
            raise TestFailure("retire failed")
        await self.command(regs.CMD_RETIRE, 4, expect=regs.ST_BAD_STATE)


@pyuvm.test()
class ParkingAndBusy(SbrTest):
    """Commands behind a drain park, a full parking buffer answers BUSY, an abort cuts all."""

    async def body(self):
        cfg = self.config
        for group in (5, 6):
            await self.create(group, children=2, window_log2=1, quota=2, acc_timeout=0)
            self.send(group, 0, 0, P)
        await self.drained(100)
        modify = await self.push(regs.CMD_MODIFY, 5, **dict(ROOT, epoch=1, children=2,
                                                             acc_timeout=0))
        parked = [await self.push(regs.CMD_SET_QUOTA, 5, quota=1) for _ in range(8)]
        busy = await self.push(regs.CMD_SET_QUOTA, 5, quota=1)
        status = await self.wait_completion(busy, limit=2000)
        if status != regs.ST_BUSY:
            raise TestFailure(f"ninth parked command completed with {status}")
        # other groups are not held up
        await self.command(regs.CMD_SET_QUOTA, 6, quota=3)
        await self.create(7, children=2)
        retire = await self.push(regs.CMD_RETIRE, 6)
        behind = await self.push(regs.CMD_SET_QUOTA, 6, quota=1)
        status = await self.wait_completion(behind, limit=2000)
        if status != regs.ST_BUSY:
            raise TestFailure(f"command behind a drain with parking full: {status}")
        start = cycle_now()
        await self.command(regs.CMD_ABORT, 5)
        self.report("abort with parked commands, cycles", cycle_now() - start)
        for command in [modify] + parked:
            status = await self.wait_completion(command, limit=100)
            if status != regs.ST_ABORTED:
                raise TestFailure(f"command cut by the abort completed with {status}")
        # the retire of group 6 ends once its held chunk completes and is received
        self.send(6, 0, 1, P)
        await self.drained(300)
        self.send(6, 2, 0, P)
        self.send(6, 2, 1, P)
        status = await self.wait_completion(retire, limit=3000)
        if status != regs.ST_OK:
            raise TestFailure(f"retire completed with {status}")
        if cfg.groups >= 64:
            await self.contexts()

    async def contexts(self):
        """Sixteen running drains fill every context, so the queue head waits."""
        groups = list(range(32, 48))
        for group in groups:
            await self.create(group, children=2, window_log2=0, quota=1, acc_timeout=0)
            self.send(group, 0, 0, P)
        await self.drained(100)
        drains = [await self.push(regs.CMD_RETIRE, group) for group in groups]
        await self.cycles(200)
        waiting = await self.push(regs.CMD_CREATE, 60, **dict(ROOT, children=2))
        await self.cycles(500)
        if any(regs.split_completion(w)[0] == 60 for w in self.csr.popped):
            raise TestFailure("a command started with every context busy")
        # fill the queue behind the waiting head, one free group per command so none parks
        free = await self.csr.read32(regs.CMD_FREE)
        pushed = []
        for index in range(free):
            pushed.append(await self.push(regs.CMD_SET_QUOTA, 64 + index, quota=1))
        refused = regs.Command(regs.CMD_SET_QUOTA, 63, self.next_tag())
        if await self.csr.push(refused):
            raise TestFailure("CMD_PUSH taken with the command queue full")
        status = await self.csr.read32(regs.INT_STATUS)
        if not status & regs.INT_CMD_OVERFLOW:
            raise TestFailure(f"INT_STATUS 0x{status:x} after a refused push")
        # one drain ends: its chunk completes and both children prove receipt
        self.send(32, 0, 1, P)
        await self.drained(300)
        self.send(32, 1, 0, P)
        self.send(32, 1, 1, P)
        if await self.wait_completion(drains[0], limit=3000) != regs.ST_OK:
            raise TestFailure("retire of group 32 failed")
        if await self.wait_completion(waiting, limit=3000) != regs.ST_OK:
            raise TestFailure("the waiting create did not run after a context freed")
        for command in pushed:
            await self.wait_completion(command, limit=3000)
        for group in groups[1:]:
            await self.command(regs.CMD_ABORT, group)
        for command in drains[1:]:
            await self.wait_completion(command, limit=2000)


@pyuvm.test()
class AbortBound(SbrTest):
    """An abort of a busy group completes within 14 x MAX_WINDOW + 44 cycles under traffic."""

    timeout_cycles = 300_000
    bound_extra = 44

    async def body(self):
        cfg = self.config
        window_log2 = cfg.max_window.bit_length() - 1
        children = min(4, cfg.max_children)
        await self.create(8, children=children, window_log2=window_log2,
                          quota=2 * cfg.max_window)
        runner = await self.create(9, children=children, window_log2=1, quota=4)
        job = self.traffic.add(Job(self.traffic, 9, runner, chunks=1 << 30, seed=21,
                                   length=1024))
        # chunks in ACCUM, COMPLETING and HOLD
        for seq in range(2 * cfg.max_window):
            for child in range(children - (seq % 2)):
                self.send(8, seq, child, P)
        await self.drained(300)
        job.start()
        await self.cycles(500)
        bound = 14 * cfg.max_window + self.bound_extra
        worst = 0
        for attempt in range(2):
            self.csr.polling = False
            await self.cycles(100)
            while await self.csr.pop_completion():
                pass
            command = regs.Command(regs.CMD_ABORT, 8, self.next_tag())
            async with self.csr.lock:
                for index, word in enumerate(command.words()):
                    await self.csr.write32(regs.CMD0 + 4 * index, word)
                if await self.csr.write(regs.CMD_PUSH, 1):
                    raise TestFailure("abort refused")
                start = cycle_now()
                self.csr.ap.write(("command", start, command))
                while not await self.csr.read32(regs.COMPL_COUNT):
                    if cycle_now() - start > 4 * bound:
                        raise TestFailure("abort did not complete")
                took = cycle_now() - start
            worst = max(worst, took)
            self.poller = cocotb.start_soon(self.csr.poll_completions())
            if await self.wait_completion(command) != regs.ST_OK:
                raise TestFailure("abort failed")
            await self.create(8, children=children, window_log2=window_log2,
                              quota=2 * cfg.max_window)
            for seq in range(cfg.max_window):
                self.send(8, seq + 100, 0, P)
            await self.cycles(400)
        self.report("abort cycles", worst)
        self.report("abort bound", bound)
        job.stopped = True
        self.env.ingress.drop_pending()
        await self.command(regs.CMD_ABORT, 8)
        if worst > bound:
            raise TestFailure(f"abort took {worst} cycles, bound {bound}")


@pyuvm.test()
class ReconfigUnderTraffic(SbrTest):
    """Random modify, retire and abort of running groups while the others keep running."""

    timeout_cycles = 400_000

    async def body(self):
        rng = random.Random(77 + SEED)
        cfg = self.config
        groups = list(range(min(8, cfg.groups)))
        children = min(4, cfg.max_children)
        quota = max(4, cfg.slots // (2 * len(groups)))
        configs = {}
        jobs = {}
        epochs = {}

        def start(group, config, first_seq):
            self.traffic.jobs.pop(group, None)
            # workers run until stopped, because a job that ends leaves its last window
            # in HOLD until the timeout and a drain would wait for it
            job = self.traffic.add(Job(self.traffic, group, config, chunks=1 << 30,
                                       seed=rng.randrange(1 << 16), length=256,
                                       first_seq=first_seq, respond=(0, 40)))
            jobs[group] = job
            job.start()

        for group in groups:
            epochs[group] = rng.randrange(1 << 16)
            configs[group] = await self.create(group, children=children, window_log2=1,
                                               quota=quota, epoch=epochs[group])
            start(group, configs[group], rng.randrange(1 << 32))
        self.env.egress.backpressure(0.2, seed=31 + SEED)
        actions = ["modify"] * 5 + ["retire"] * 3 + ["abort"] * 2
        rng.shuffle(actions)
        for action in actions:
            await self.cycles(rng.randrange(500, 2000))
            group = rng.choice(groups)
            job = jobs[group]
            job.pause()
            await self.quiet(group)
            epochs[group] = (epochs[group] + 1) & 0xFFFF
            fields = dict(ROOT, epoch=epochs[group], children=rng.randint(1, children),
                          window_log2=rng.randint(0, 1), mcast_group=0x4000 + group,
                          quota=quota)
            if action == "modify":
                command = await self.push(regs.CMD_MODIFY, group, **fields)
            elif action == "retire":
                command = await self.push(regs.CMD_RETIRE, group)
            else:
                command = await self.push(regs.CMD_ABORT, group)
            await self.cycles(100)
            # held chunks prove receipt with sends refused as DRAINING
            job.resume()
            try:
                status = await self.wait_completion(command, limit=30000)
            except TestFailure:
                await self.csr.write32(regs.COUNTER_GROUP, group)
                hw = await self.csr.read32(regs.GRP_STATUS)
                slots = [(s.seq, s.state, bin(s.bitmap)) for s in self.model.owned
                         if s.group == group]
                raise TestFailure(f"{action} of g{group} never completed: GRP_STATUS 0x{hw:x}, "
                                  f"model 0x{self.model.group_status(group):x} slots {slots}")
            job.stopped = True
            if status != regs.ST_OK:
                raise TestFailure(f"{action} of g{group} completed with {status}")
            self.logger.info(f"{action} of g{group} done at cycle {cycle_now()}")
            await self.cycles(100)
            if action == "modify":
                configs[group] = regs.GroupConfig(**fields)
            else:
                configs[group] = await self.create(group, **fields)
            start(group, configs[group], rng.randrange(1 << 32))
        start_wait = cycle_now()
        for group, job in jobs.items():
            while min(len(r) for r in job.received) < 6:
                if cycle_now() - start_wait > 60000:
                    raise TestFailure(f"g{group}: last job made no progress")
                await self.cycles(64)
        for job in jobs.values():
            job.stopped = True
        self.env.ingress.drop_pending()


class CommandBehindHeaderBurst(SbrTest):
    """Headers accepted before CMD_PUSH do not see the command, even behind a burst of ops."""

    opcode = regs.CMD_MODIFY
    fields = dict(ROOT, epoch=4, children=2, window_log2=1, quota=4)

    async def body(self):
        cfg = self.config
        children = min(4, cfg.max_children)
        short = b"\x80\x3f" * (cfg.beat_bytes // 2)
        burst_groups = list(range(min(15, cfg.groups - 1)))
        target = burst_groups[-1] + 1
        for group in burst_groups:
            await self.create(group, children=children, window_log2=0, quota=2)
        await self.create(target, children=2, window_log2=1, quota=4, epoch=3)
        for group in burst_groups:
            self.send(group, 0, 0, short)
        await self.drained(100)
        # stage the command so that only the CMD_PUSH write is left
        command = regs.Command(self.opcode, target, self.next_tag(),
                               regs.GroupConfig(**dict(self.fields,
                                                       mcast_group=0x4000 + target)))
        for index, word in enumerate(command.words()):
            await self.csr.write32(regs.CMD0 + 4 * index, word)
        # every chunk-1 header also proves receipt of chunk 0, so ops pile up behind them
        for child in range(children):
            for group in burst_groups:
                self.send(group, 1, child, short)
        self.send(target, 0, 0, short, epoch=3)
        self.send(target, 0, 1, short, epoch=3)
        await self.drained(0)
        if await self.csr.write(regs.CMD_PUSH, 1):
            raise TestFailure("command refused")
        self.csr.ap.write(("command", cycle_now(), command))
        await self.cycles(400)
        if len(self.seen(target, 0, "down")) != 1:
            self.defer("chunk accepted before CMD_PUSH did not complete: its headers saw the "
                       f"{regs.CMD_NAMES[self.opcode]}")
        # receipts end a drain
        self.send(target, 2, 0, short, epoch=3)
        self.send(target, 2, 1, short, epoch=3)
        if await self.wait_completion(command, limit=5000) != regs.ST_OK:
            raise TestFailure(f"{regs.CMD_NAMES[self.opcode]} failed")


@pyuvm.test()
class ModifyBehindHeaderBurst(CommandBehindHeaderBurst):
    opcode = regs.CMD_MODIFY


@pyuvm.test()
class RetireBehindHeaderBurst(CommandBehindHeaderBurst):
    opcode = regs.CMD_RETIRE


@pyuvm.test()
class QuotaCutBehindHeaderBurst(CommandBehindHeaderBurst):
    opcode = regs.CMD_SET_QUOTA
    fields = dict(quota=0)


# ----------------------------------------------------------------------------
# Ops meeting in consecutive issue slots
# ----------------------------------------------------------------------------

class MeetingTest(SbrTest):
    """Case groups beside a crowd of one-row packets that keeps op issue busy.

    The ports cannot place an op in an exact issue slot. The crowd makes the case
    headers wait for issue, so they leave it right behind spawned ops, command ops and
    each other, and each case is repeated with the ops shifted by a few cycles.
    """

    async def start_crowd(self):
        groups = range(self.config.groups - 8, self.config.groups)
        self.crowd = Crowd(self, groups, seed=300 + SEED)
        await self.crowd.create()
        self.rng = np.random.default_rng(400 + SEED)

    def row(self):
        return make_payload(self.rng, arith.DT_BF16, self.config.beat_bytes)

    async def push_beside(self, command, group, lead, limit=20000):
        """Push once the next header of the group is taken and `lead` cycles more."""
        first = len(self.env.ingress.headers)
        async with self.csr.lock:
            for index, word in enumerate(command.words()):
                await self.csr.write32(regs.CMD0 + 4 * index, word)
            start = cycle_now()
            while not any(g == group for _when, g in self.env.ingress.headers[first:]):
                if cycle_now() - start > limit:
                    raise TestFailure(f"no header of g{group} taken in {limit} cycles")
                await self.cycles(1)
            await self.cycles(lead)
            if await self.csr.write(regs.CMD_PUSH, 1):
                raise TestFailure(f"{regs.CMD_NAMES[command.opcode]} g{group} refused")
            self.csr.ap.write(("command", cycle_now(), command))
        return command

    async def expect_used(self, group, want, when):
        used, _state, _quota = await group_status(self, group)
        model = self.model.groups[group].used
        if used != want or model != want:
            self.defer(f"g{group} {when}: GRP_STATUS used {used}, model {model}, "
                       f"expected {want}")

    def expect_results(self, group, count):
        results = len(self.seen(group, kind="down"))
        if results != count:
            self.defer(f"g{group}: {results} results, expected {count}")


@pyuvm.test()
class HeaderBehindCreate(MeetingTest):
    """C1: old-epoch headers right behind the create of their FREE group take no slot."""

    async def body(self):
        await self.start_crowd()
        group = 1
        epoch = 20
        await self.create(group, children=2, epoch=epoch, quota=4)
        await self.command(regs.CMD_ABORT, group)
        for attempt, lead in enumerate(range(0, 12, 2)):
            fresh = epoch + 1
            # old-epoch headers between crowd packets, so that one of them is likely
            # issued in the slot after the CREATE op
            self.crowd.send(8)
            for _ in range(6):
                self.send(group, 0, 0, self.row(), epoch=epoch)
                self.crowd.send(1)
            fields = dict(ROOT, children=2, epoch=fresh, quota=4, mcast_group=0x4000 + group)
            command = regs.Command(regs.CMD_CREATE, group, self.next_tag(),
                                   regs.GroupConfig(**fields))
            await self.push_beside(command, group, lead)
            if await self.wait_completion(command) != regs.ST_OK:
                raise TestFailure(f"create of g{group} epoch {fresh} failed")
            await self.drained(100)
            await self.expect_used(group, 0, f"after the create with lead {lead}")

            # the new epoch opens chunk 0 and completes it with no old contribution
            self.send(group, 0, 0, self.row(), epoch=fresh)
            self.crowd.send(1)
            self.send(group, 0, 1, self.row(), epoch=fresh)
            await self.drained(300)
            self.expect_results(group, attempt + 1)
            await self.command(regs.CMD_ABORT, group)
            epoch = fresh
        self.crowd.report_waits()


@pyuvm.test()
class AllocationsBackToBack(MeetingTest):
    """C3: first contributions of two chunks back to back, and an abort right behind one."""

    async def body(self):
        await self.start_crowd()
        group = 2
        await self.create(group, children=2, window_log2=2, quota=8)
        self.crowd.send(8)
        for seq in range(0, 4, 2):
            self.send(group, seq, 0, self.row())
            self.send(group, seq + 1, 0, self.row())
            self.crowd.send(2)
        self.crowd.send(4)
        await self.drained(100)
        await self.expect_used(group, 4, "after four first contributions")
        for seq in range(4):
            self.send(group, seq, 1, self.row())
        self.crowd.send(4)
        await self.drained(300)
        self.expect_results(group, 4)

        # an abort pushed around the first contribution of chunk 1
        group = 3
        for epoch, lead in enumerate(range(0, 10, 2)):
            await self.create(group, children=2, window_log2=2, quota=8, epoch=epoch)
            self.send(group, 0, 0, self.row(), epoch=epoch)
            await self.drained(50)
            self.crowd.send(8)
            self.send(group, 1, 1, self.row(), epoch=epoch)
            self.crowd.send(4)
            command = regs.Command(regs.CMD_ABORT, group, self.next_tag())
            await self.push_beside(command, group, lead)
            if await self.wait_completion(command) != regs.ST_OK:
                raise TestFailure(f"abort of g{group} with lead {lead} failed")
            await self.drained(100)
            await self.expect_used(group, 0, f"after the abort with lead {lead}")
        self.crowd.report_waits()


@pyuvm.test()
class RetransmitBackToBack(MeetingTest):
    """C4: a first contribution and its retransmission one and two issue slots apart."""

    async def body(self):
        await self.start_crowd()
        group = 4
        await self.create(group, children=2, window_log2=2, quota=4)
        self.crowd.send(8)
        for seq in range(4):
            payload = self.row()
            self.send(group, seq, 0, payload)
            self.crowd.send(seq % 2)
            self.send(group, seq, 0, payload, retransmit=seq // 2)
            self.crowd.send(2)
        self.crowd.send(4)
        await self.drained(100)
        for seq in range(4):
            self.expect_reason(group, seq, 0, 0, index=0)
            self.expect_reason(group, seq, 0, regs.DUPLICATE, index=1)
        await self.expect_used(group, 4, "after the retransmissions")
        for seq in range(4):
            self.send(group, seq, 1, self.row())
        await self.drained(300)
        self.expect_results(group, 4)
        self.crowd.report_waits()


@pyuvm.test()
class CreateBehindClearWalk(MeetingTest):
    """C5: a create parked behind an abort starts right after its clear walk and free."""

    async def body(self):
        group = 5
        self.rng = np.random.default_rng(410 + SEED)
        await self.create(group, children=2, window_log2=1, quota=4, epoch=30)
        # chunk 1 released by the receipts of chunk 3, chunk 3 held, chunk 0 open
        for seq in (1, 3):
            self.send(group, seq, 0, self.row(), epoch=30)
            self.send(group, seq, 1, self.row(), epoch=30)
            await self.drained(300)
        self.send(group, 0, 0, self.row(), epoch=30)
        await self.drained(100)
        await self.expect_used(group, 2, "before the abort")

        # with no traffic the walk, the free and the create take consecutive slots
        abort = await self.push(regs.CMD_ABORT, group)
        fields = dict(ROOT, children=2, window_log2=1, quota=4, epoch=31,
                      mcast_group=0x4000 + group)
        create = await self.push(regs.CMD_CREATE, group, **fields)
        for command in (abort, create):
            if await self.wait_completion(command) != regs.ST_OK:
                raise TestFailure(f"{regs.CMD_NAMES[command.opcode]} of g{group} failed")
        await self.cycles(100)
        await self.expect_used(group, 0, "after the create")
        for seq in (0, 1):
            self.send(group, seq, 0, self.row(), epoch=31)
        await self.drained(100)
        for seq in (0, 1):
            self.expect_reason(group, seq, 0, 0)
        for seq in (0, 1):
            self.send(group, seq, 1, self.row(), epoch=31)
        await self.drained(300)
        self.expect_results(group, 4)


@pyuvm.test()
class HeaderBehindModify(MeetingTest):
    """C2: first contributions in the old epoch around a modify of an idle group.

    A header taken after the CMD_PUSH write may be decided on either side of the MODIFY
    op, so the scoreboard keeps both orders until the ports show which one ran: a chunk
    opened before the op completes and drains, and one refused after it leaves no slot.
    """

    async def body(self):
        self.env.scoreboard.forking = True
        await self.start_crowd()
        group = 6
        epoch = 40
        await self.create(group, children=2, window_log2=1, quota=4, epoch=epoch)
        for lead in range(0, 12, 2):
            fresh = epoch + 1
            # chunk 0 opens before the push, and chunk 1 is taken a few cycles after it
            self.crowd.send(8)
            self.send(group, 0, 0, self.row(), epoch=epoch)
            self.crowd.send(3)
            self.send(group, 1, 0, self.row(), epoch=epoch)
            self.crowd.send(4)
            fields = dict(ROOT, children=2, window_log2=1, quota=4, epoch=fresh,
                          mcast_group=0x4000 + group)
            command = regs.Command(regs.CMD_MODIFY, group, self.next_tag(),
                                   regs.GroupConfig(**fields))
            await self.push_beside(command, group, lead)
            await self.drained(100)

            # chunks opened before the op complete, and chunks 2 and 3 prove their
            # receipt, so the drain ends in either order
            for seq in (0, 1):
                self.send(group, seq, 1, self.row(), epoch=epoch)
            await self.drained(200)
            for seq in (2, 3):
                for child in (0, 1):
                    self.send(group, seq, child, self.row(), epoch=epoch)
            if await self.wait_completion(command, limit=5000) != regs.ST_OK:
                raise TestFailure(f"modify of g{group} with lead {lead} failed")
            await self.settle()
            await self.expect_used(group, 0, f"after the modify with lead {lead}")
            epoch = fresh
        self.report("orders kept open by the scoreboard", self.env.scoreboard.forks)
        self.crowd.report_waits()


@pyuvm.test()
class ExpiryBehindCompletion(MeetingTest):
    """C7: the completing contribution of a chunk swept across its expiry.

    The scoreboard keeps the result and the TIMEOUT abort as orders of the two ops
    until the ports show one of them. The chunk must end in exactly one of the two.
    """

    timeout_cycles = 400_000

    async def body(self):
        self.env.scoreboard.forking = True
        await self.start_crowd()
        group = 7
        completed = timed_out = 0
        for epoch, delay in enumerate(range(250, 700, 25)):
            await self.create(group, children=2, window_log2=0, quota=2, acc_timeout=2,
                              epoch=epoch)
            self.send(group, 0, 0, self.row(), epoch=epoch)
            await self.drained(0)
            start = cycle_now()
            # crowd packets keep the completing header waiting for issue near the expiry
            self.crowd.send(max(0, delay // 8 - 8))
            await self.cycles(max(0, start + delay - 40 - cycle_now()))
            self.crowd.send(8)
            self.send(group, 0, 1, self.row(), epoch=epoch)
            self.crowd.send(4)
            await self.drained(150)
            results = len([p for p in self.seen(group, 0, "down") if p.header.epoch == epoch])
            notices = [p for p in self.seen(group, 0, "notify")
                       if p.header.epoch == epoch and p.header.status == regs.NT_TIMEOUT]
            if results + len(notices) != 1:
                self.defer(f"delay {delay}: {results} results and {len(notices)} TIMEOUT "
                           "notifications for one chunk")
            completed += results
            timed_out += len(notices)
            # the abort frees the held slot before its HOLD deadline
            await self.command(regs.CMD_ABORT, group)
            await self.settle()
        self.report("chunks completed", completed)
        self.report("chunks timed out", timed_out)
        self.report("orders kept open by the scoreboard", self.env.scoreboard.forks)
        self.crowd.report_waits()


@pyuvm.test()
class ExpiriesBesideCrowd(MeetingTest):
    """Expiries of open chunks taken while crowd decisions write deadlines back to back."""

    async def body(self):
        await self.start_crowd()
        group = 4
        rounds = 8
        await self.create(group, children=2, window_log2=2, quota=4, acc_timeout=1)
        # an ACCUM deadline of one tick expires within TICK + SLOTS + 64 cycles, and the
        # crowd keeps the pipeline full for that long at four cycles a packet
        expiry = 256 + self.config.slots + 64
        for round_ in range(rounds):
            for seq in range(4 * round_, 4 * round_ + 4):
                self.send(group, seq, 0, self.row())
                self.crowd.send(2)
            self.crowd.send(expiry // 4 + 8)
            await self.drained(100)
        await self.settle()
        timed_out = sorted(p.header.seq for p in self.seen(group, kind="notify")
                           if p.header.status == regs.NT_TIMEOUT)
        if timed_out != list(range(4 * rounds)):
            raise TestFailure(f"TIMEOUT notifications of chunks {timed_out}, expected "
                              f"0 to {4 * rounds - 1}")
        self.report("chunks timed out", len(timed_out))
        self.crowd.report_waits()
