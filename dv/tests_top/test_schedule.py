# ============================================================================
# test_schedule.py : buffer bank schedule, forwarding and builder reads
# ============================================================================

import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

from sbr_model import arith, regs
from tb.base import SEED, SbrTest
from tb.bench import RawEgress, TestFailure, cycle_now, inject_word
from tb.traffic import int_sum, ints, make_payload

INT32 = arith.DT_INT32
BF16 = arith.DT_BF16

# Tests of this module started in this simulation, in order
STARTED = []


class ScheduleTest(SbrTest):
    def build_phase(self):
        super().build_phase()
        STARTED.append(type(self).__name__)
        self.raw = RawEgress("raw", self)

    def connect_phase(self):
        super().connect_phase()
        self.env.egress.ap.connect(self.raw.analysis_export)

    # ---------------------------------------------------------------- helpers

    def raw_of(self, group, seq):
        return [p for p in self.raw.packets if (p.header.group, p.header.seq) == (group, seq)]

    def results_of(self, group, seq):
        return [p for p in self.raw_of(group, seq) if not p.header.notify]

    def notices_of(self, group, seq, mcast):
        return [p.header.status for p in self.raw_of(group, seq)
                if p.header.notify and p.mcast == mcast]

    async def create_all(self, groups, **fields):
        """Push one create per group, then wait for every completion."""
        commands = []
        for group in groups:
            values = dict(is_root=1, wait_timeout=0x4000, mcast_group=0x4000 + group)
            values.update(fields)
            commands.append(await self.push(regs.CMD_CREATE, group, **values))
        for command in commands:
            status = await self.wait_completion(command)
            if status != regs.ST_OK:
                raise TestFailure(f"create g{command.group}: status "
                                  f"{regs.STATUS_NAMES.get(status, status)}")
        await self.cycles(8)

    async def hold_pool(self, keep):
        """Filler groups own every slot but `keep`, each chunk waiting for its second child."""
        cfg = self.config
        per_group = 2 * cfg.max_window
        groups = -(-(cfg.slots - keep) // per_group)
        numbers = list(range(cfg.groups - 1, cfg.groups - 1 - groups, -1))
        await self.create_all(numbers, children=2, window_log2=cfg.max_window.bit_length() - 1,
                              quota=per_group, acc_timeout=0)
        left = cfg.slots - keep
        for group in numbers:
            for seq in range(min(per_group, left)):
                self.send(group, seq, 0, b"\x80\x3f")
            left -= min(per_group, left)
        await self.drained(200)
        await self.expect_free(keep, "after the fillers")

    async def check_counter(self, name, address, key):
        value = await self.csr.read32(address)
        low, high = self.model.counters.bounds(key)
        self.report(name, value)
        if not low <= value <= high:
            raise TestFailure(f"{name} {value}, model {low}..{high}")
        return value


# ----------------------------------------------------------------------------
# Forwarded reads over stale rows
# ----------------------------------------------------------------------------

class ForwardedReads(ScheduleTest):
    """Back-to-back children on one slot ignore what their own reads return."""

    lead_group = 1
    group = 2
    child_count = 4
    # chunk, rows, dtype, arrangement: "run" sends its children back to back, a "pair"
    # alternates two chunks so that each op is eight cycles behind the last on its rows
    plan = [(0, 1, INT32, "run"), (1, 1, BF16, "run"), (2, 1, INT32, "run"),
            (3, 1, INT32, "pair"), (4, 1, BF16, "pair"),
            (5, 2, INT32, "run"), (6, 2, BF16, "pair"), (7, 2, INT32, "pair")]
    lead_chunks = 4

    @property
    def slots_needed(self):
        return len(self.plan) + self.lead_chunks

    async def create_groups(self):
        await self.create(self.lead_group, children=2, window_log2=2, quota=self.lead_chunks,
                          acc_timeout=0)
        await self.create(self.group, children=self.child_count, window_log2=3,
                          quota=len(self.plan))

    async def burst(self, rng):
        beat = self.config.beat_bytes
        self.payloads = {}
        for seq, rows, dtype, _arrangement in self.plan:
            for child in range(self.child_count):
                self.payloads[seq, child] = make_payload(rng, dtype, rows * beat)

        # one-row packets ahead of the chunks keep the payload path backlogged
        for seq in range(self.lead_chunks):
            self.send(self.lead_group, seq, 0, ints(rng, beat), dtype=INT32)
        order = []
        index = 0
        while index < len(self.plan):
            seq, _rows, _dtype, arrangement = self.plan[index]
            if arrangement == "run":
                order += [(seq, child) for child in range(self.child_count)]
                index += 1
            else:
                other = self.plan[index + 1][0]
                order += [(s, child) for child in range(self.child_count) for s in (seq, other)]
                index += 2
        dtypes = {seq: dtype for seq, _rows, dtype, _arrangement in self.plan}
        for seq, child in order:
            self.send(self.group, seq, child, self.payloads[seq, child], dtype=dtypes[seq])
        await self.drained(400)
        await self.settle()

    async def check_burst(self):
        for seq, _rows, dtype, _arrangement in self.plan:
            results = self.results_of(self.group, seq)
            notices = self.notices_of(self.group, seq, 1) + self.notices_of(self.group, seq, 0)
            if notices:
                raise TestFailure(f"chunk {seq}: notifications {notices}")
            if len(results) != 1:
                raise TestFailure(f"chunk {seq}: {len(results)} results")
            if dtype == INT32:
                expect = int_sum(*[self.payloads[seq, c] for c in range(self.child_count)])
                if results[0].payload != expect:
                    raise TestFailure(f"chunk {seq}: result is not the sum of its children")
        await self.check_counter("ECC_CORRECTED", regs.ECC_CORRECTED, "ecc_corrected")
        await self.check_counter("ECC_UNCORRECTABLE", regs.ECC_UNCORRECTABLE,
                                 "ecc_uncorrectable")
        values = await self.csr.group_counters(self.group)
        if values["errors"]:
            raise TestFailure(f"g{self.group} GRP_ERRORS {values['errors']}")
        status = await self.csr.read32(regs.INT_STATUS)
        if status & (regs.INT_ECC_CORRECTED | regs.INT_ECC_UNCORRECTABLE):
            raise TestFailure(f"INT_STATUS 0x{status:x} after chunks with no ECC error")


@pyuvm.test()
class ForwardedReadAfterReset(ForwardedReads):
    """DR-16: the first chunks after reset meet the buffer's random initial contents."""

    async def body(self):
        # Reset keeps the buffer, so only the first case of a simulation finds every row as
        # the simulator initialized it.
        if STARTED[0] != type(self).__name__:
            raise TestFailure(f"this case must run first, after {STARTED[0]}, to find the "
                              "buffer's initial contents")
        rng = np.random.default_rng(161 + 1000 * SEED)
        await self.create_groups()
        await self.burst(rng)
        await self.check_burst()


@pyuvm.test()
class ForwardedReadOverPoison(ForwardedReads):
    """DR-16: the same chunks on slots whose previous chunks left poisoned rows."""

    poison_group = 3

    async def body(self):
        rng = np.random.default_rng(162 + 1000 * SEED)
        cfg = self.config
        keep = self.slots_needed
        beat = cfg.beat_bytes
        await self.hold_pool(keep)

        # Every slot left in the pool takes a chunk whose second child ends at its header
        # beat, so both rows are padded with poison and the chunk is aborted.
        await self.create(self.poison_group, children=2,
                          window_log2=cfg.max_window.bit_length() - 1, quota=keep,
                          acc_timeout=0)
        for seq in range(keep):
            self.send(self.poison_group, seq, 0, ints(rng, 2 * beat), dtype=INT32)
        await self.drained(100)
        await self.expect_free(0, "with the poisoned chunks open")
        for seq in range(keep):
            self.send(self.poison_group, seq, 1, bytes(2 * beat), dtype=INT32, beats=0)
        await self.drained(200)
        await self.settle()
        await self.expect_free(keep, "after the poisoned chunks were aborted")
        for seq in range(keep):
            if self.notices_of(self.poison_group, seq, 1) != [regs.NT_FRAMING]:
                raise TestFailure(f"poisoned chunk {seq}: notifications "
                                  f"{self.notices_of(self.poison_group, seq, 1)}")

        await self.create_groups()
        await self.burst(rng)
        await self.expect_free(0, "after the chunks took the poisoned slots")
        await self.check_burst()


# ----------------------------------------------------------------------------
# Poison carried by the forward and read at the macro
# ----------------------------------------------------------------------------

class PoisonBehind(ScheduleTest):
    """A poisoned accumulation followed on its row by the op that completes the chunk."""

    group = 4
    lead_group = 5
    # cycles from the poisoned op to the completing op on the row
    spacing = 4
    lane = 5
    bits = (3, 17)

    async def body(self):
        rng = np.random.default_rng(163 + self.spacing + 1000 * SEED)
        beat = self.config.beat_bytes
        lane = self.lane % self.config.lanes
        await self.csr.write32(regs.INT_ENABLE, regs.INT_ECC_UNCORRECTABLE)
        await self.create(self.group, children=3, window_log2=1, quota=2)
        await self.create(self.lead_group, children=2, window_log2=3, quota=8,
                          acc_timeout=0)
        data = [ints(rng, beat) for _ in range(3)]

        # child 0 writes the row with two bits flipped in one word
        await self.csr.inject(inject_word(lane, *self.bits))
        self.send(self.group, 0, 0, data[0], dtype=INT32)
        await self.drained(100)

        # Child 1 reads the bad word and poisons its sum. Lead packets backlog the payload
        # path, so child 2 follows child 1 by exactly `spacing` cycles on the row.
        for seq in range(4):
            self.send(self.lead_group, seq, 0, ints(rng, beat), dtype=INT32)
        self.send(self.group, 0, 1, data[1], dtype=INT32)
        for seq in range(4, 4 + self.spacing // 4 - 1):
            self.send(self.lead_group, seq, 0, ints(rng, beat), dtype=INT32)
        self.send(self.group, 0, 2, data[2], dtype=INT32)
        await self.drained(300)

        # the next chunk of the group completes normally
        fresh = [ints(rng, beat) for _ in range(3)]
        for child in range(3):
            self.send(self.group, 1, child, fresh[child], dtype=INT32)
        await self.drained(300)
        await self.settle()

        if self.results_of(self.group, 0):
            raise TestFailure("a result of the poisoned chunk left")
        notices = self.notices_of(self.group, 0, 1)
        if notices != [regs.NT_POISON]:
            raise TestFailure(f"poisoned chunk: notifications {notices}, expected one POISON")
        late = self.notices_of(self.group, 0, 0)
        values = await self.csr.group_counters(self.group)
        self.report("accepted headers", values["packets"])
        if late or values["packets"] != 6:
            raise TestFailure(f"the completing child was not accepted (late notifications "
                              f"{late}, GRP_PACKETS {values['packets']}), so its op never "
                              "followed the poisoned one")
        results = self.results_of(self.group, 1)
        if len(results) != 1 or results[0].payload != int_sum(*fresh):
            raise TestFailure("the chunk after the poisoned one is wrong")
        await self.check_counter("ECC_CORRECTED", regs.ECC_CORRECTED, "ecc_corrected")
        uncorrectable = await self.check_counter("ECC_UNCORRECTABLE", regs.ECC_UNCORRECTABLE,
                                                 "ecc_uncorrectable")
        await self.check_words(uncorrectable, values["errors"])
        status = await self.csr.read32(regs.INT_STATUS)
        if not status & regs.INT_ECC_UNCORRECTABLE or not int(self.dut.irq.value):
            raise TestFailure(f"INT_STATUS 0x{status:x} irq {self.dut.irq.value} after an "
                              "uncorrectable word")

    async def check_words(self, uncorrectable, errors):
        raise NotImplementedError


@pyuvm.test()
class PoisonForwardedToLast(PoisonBehind):
    """DR-6, DR-16: the completing op takes the poisoned sum from the adder output."""

    spacing = 4

    async def check_words(self, uncorrectable, errors):
        # The forwarded op ignores its own read of the bad word, so only child 1 counts it.
        if uncorrectable != 1:
            raise TestFailure(f"ECC_UNCORRECTABLE {uncorrectable}, expected 1")
        if errors != 2:
            raise TestFailure(f"GRP_ERRORS {errors}, expected one ECC and one poison abort")


@pyuvm.test()
class PoisonReadAtMacro(PoisonBehind):
    """The completing op eight cycles behind reads the poison code at the macro."""

    spacing = 8
    lane = 63
    bits = (0, 35)

    async def check_words(self, uncorrectable, errors):
        if not 1 <= uncorrectable <= 2:
            raise TestFailure(f"ECC_UNCORRECTABLE {uncorrectable}, expected 1 or 2")


# ----------------------------------------------------------------------------
# Builder read after the completing write
# ----------------------------------------------------------------------------

@pyuvm.test()
class BuilderAfterLastWrite(ScheduleTest):
    """The result read of a completing one-row packet, started in each of the four phases."""

    # group: name, children, children sent early, children that end the chunk back to back
    arrangements = {6: ("alone", 2, [0], [1]), 7: ("behind another", 3, [0], [1, 2])}

    async def body(self):
        rng = np.random.default_rng(164 + 1000 * SEED)
        beat = self.config.beat_bytes
        dut = self.dut
        for group, (_name, children, _early, _last) in self.arrangements.items():
            await self.create(group, children=children, window_log2=3, quota=8)
        phases = {group: [] for group in self.arrangements}
        for offset in range(4):
            for group, (name, children, early, last) in self.arrangements.items():
                seq = offset
                data = [ints(rng, beat) for _ in range(children)]
                for child in early:
                    self.send(group, seq, child, data[child], dtype=INT32)
                await self.drained(100)
                while cycle_now() % 4 != offset:
                    await RisingEdge(dut.clk)
                if int(dut.m_axis_tvalid.value) or not int(dut.m_axis_tready.value):
                    raise TestFailure("m_axis not idle and ready before the completing packet")
                for child in last:
                    self.send(group, seq, child, data[child], dtype=INT32)
                await self.drained(0)
                phases[group].append(self.env.ingress.headers[-1][0] % 4)
                await self.wait_result(group, seq)
                results = self.results_of(group, seq)
                if len(results) != 1 or results[0].payload != int_sum(*data):
                    raise TestFailure(f"{name}, phase {phases[group][-1]}: the result does not "
                                      "hold every child's contribution")
        await self.settle()

        latencies = {(g, s): latency for latency, g, s in self.env.scoreboard.latencies}
        for group, seen in phases.items():
            name = self.arrangements[group][0]
            if sorted(seen) != [0, 1, 2, 3]:
                raise TestFailure(f"{name}: completing headers in phases {seen}, not all four")
            for seq, phase in enumerate(seen):
                if (group, seq) not in latencies:
                    raise TestFailure(f"{name}, phase {phase}: no latency measured")
                self.report(f"{name}, phase {phase}, latency (cycles)", latencies[group, seq])

    async def wait_result(self, group, seq, limit=2000):
        start = cycle_now()
        while not self.results_of(group, seq):
            if cycle_now() - start > limit:
                raise TestFailure(f"g{group} s{seq}: no result within {limit} cycles")
            await self.cycles(8)
        # egress idle again before the next chunk
        await self.cycles(32)
