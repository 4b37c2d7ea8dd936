# ============================================================================
# base.py : base test with reset, commands and quiesce checks
# ============================================================================

import os

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from pyuvm import ConfigDB, uvm_test

from sbr_model import Timing, arith, regs
from sbr_model.engine import event_queue_problems
from sbr_model.packet import Header, Ingress

from .bench import PERIOD_NS, SbrEnv, TestFailure, build_config, cycle_now, design
from .traffic import Traffic

ROOT = dict(is_root=1, acc_timeout=0x4000, wait_timeout=0x4000)

# Added to the seeds of the random tests; CI runs with 0
SEED = int(os.environ.get("SBR_SEED", "0"))


class SbrTest(uvm_test):
    """Clock, reset and initialization, then body(), then the quiesce checks."""

    timeout_cycles = 300_000
    check_events = True

    def build_phase(self):
        self.config = build_config()
        ConfigDB().set(None, "*", "config", self.config)
        ConfigDB().set(None, "*", "timing", Timing())
        self.env = SbrEnv("env", self)
        self.traffic = Traffic("traffic", self)
        self.tag = 0
        self.figures = {}
        self.deferred = []

    def connect_phase(self):
        self.env.egress.ap.connect(self.traffic.analysis_export)
        self.traffic.ingress = self.env.ingress

    @property
    def model(self):
        return self.env.scoreboard.model

    @property
    def csr(self):
        return self.env.registers

    def defer(self, problem):
        """A failure that lets the test run on; the test fails at its end."""
        self.deferred.append(problem)
        self.logger.error(problem)

    def report(self, name, value):
        self.figures[name] = value
        self.logger.info(f"FIGURE {name} = {value}")

    # ----------------------------------------------------------------- phases

    async def run_phase(self):
        self.raise_objection()
        dut = design()
        self.dut = dut
        # Clock and reset are written at once, before the simulator's first evaluation,
        # because a clock that starts from a random 1 gives a rising edge that samples
        # random state. Reset then falls before the first real clock edge, so every
        # flop with an asynchronous reset leaves its random initial state.
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        # The reset synchronizer starts released, so its output falls with rst_n. From
        # a random 0 it would not fall, and the flops it resets would keep their random
        # state up to the first clock edge, which a simulator without level-sensitive
        # reset samples although the hardware holds them in reset.
        # A netlist has no such hierarchy, and its X start falls with rst_n anyway.
        sync = getattr(dut, "u_reset_sync", None)
        if sync is not None:
            sync.chain.value = Immediate((1 << len(sync.chain)) - 1)
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(PERIOD_NS, unit="ns")
        Clock(dut.clk, PERIOD_NS, unit="ns").start()
        self.env.ingress.start()
        self.env.egress.start()
        self.env.registers.start()
        self.watchdog_task = cocotb.start_soon(self._watchdog())
        try:
            await self.reset()
            await self.wait_init()
            self.poller = cocotb.start_soon(self.csr.poll_completions())
            await self.body()
            await self.quiesce()
            self.env.scoreboard.check()
            errors = self.env.egress.protocol_errors
            if errors:
                raise TestFailure(f"{len(errors)} m_axis protocol errors, first {errors[0]}")
            errors = self.csr.protocol_errors
            if errors:
                raise TestFailure(f"{len(errors)} AXI4-Lite protocol errors, first {errors[0]}")
            if self.deferred:
                raise TestFailure(f"{len(self.deferred)} failures, first: {self.deferred[0]}")
        finally:
            self.csr.polling = False
            self.watchdog_task.cancel()
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    async def _watchdog(self):
        await ClockCycles(self.dut.clk, self.timeout_cycles)
        raise TestFailure(f"watchdog: test still running after {self.timeout_cycles} cycles")

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    # ------------------------------------------------------------------ reset

    async def reset(self, cycles=8):
        dut = self.dut
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        self.env.scoreboard.write(("reset", cycle_now()))
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 4)

    async def wait_init(self):
        limit = self.config.init_cycles + 200
        start = cycle_now()
        while not (await self.csr.read32(regs.STATUS)) & regs.STATUS_INIT_DONE:
            if cycle_now() - start > limit:
                raise TestFailure(f"init_done not set {limit} cycles after reset")
            await self.cycles(64)
        self.init_done_at = cycle_now()

    # --------------------------------------------------------------- commands

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFF
        return self.tag

    async def push(self, opcode, group, **fields):
        command = regs.Command(opcode, group, self.next_tag(), regs.GroupConfig(**fields))
        taken = await self.csr.push(command)
        if not taken:
            raise TestFailure(f"CMD_PUSH refused for {regs.CMD_NAMES[opcode]} g{group}")
        return command

    async def wait_completion(self, command, limit=20000):
        """Wait until the poller has popped the completion of this command; returns status."""
        start = cycle_now()
        while True:
            for word in self.csr.popped:
                group, tag, opcode, status = regs.split_completion(word)
                if (group, tag, opcode) == (command.group & 0xFFFF, command.tag,
                                            command.opcode):
                    self.csr.popped.remove(word)
                    return status
            if cycle_now() - start > limit:
                raise TestFailure(f"no completion for {regs.CMD_NAMES[command.opcode]} "
                                  f"g{command.group} tag {command.tag} in {limit} cycles")
            await self.cycles(16)

    async def command(self, opcode, group, expect=regs.ST_OK, limit=20000, **fields):
        command = await self.push(opcode, group, **fields)
        status = await self.wait_completion(command, limit)
        if expect is not None and status != expect:
            raise TestFailure(f"{regs.CMD_NAMES[opcode]} g{group}: status "
                              f"{regs.STATUS_NAMES.get(status, status)}, expected "
                              f"{regs.STATUS_NAMES[expect]}")
        return status

    async def create(self, group, **fields):
        for key, value in ROOT.items():
            fields.setdefault(key, value)
        fields.setdefault("mcast_group", 0x4000 + group)
        config = regs.GroupConfig(**fields)
        await self.command(regs.CMD_CREATE, group, **fields)
        await self.cycles(8)
        return config

    # ---------------------------------------------------------------- traffic

    def send(self, group, seq, child, payload, dtype=None, opcode=0, epoch=0, port=None,
             length=None, beats=None, tail=b"", stream=None, **flags):
        dtype = arith.DT_BF16 if dtype is None else dtype
        header = Header(opcode=opcode, dtype=dtype, group=group, epoch=epoch, seq=seq,
                        child=child, **flags)
        packet = Ingress(header, child if port is None else port,
                         len(payload) if length is None else length, payload, beats=beats,
                         tail=tail)
        self.env.ingress.send(packet, stream)
        return packet

    async def drained(self, extra=100, limit=50000):
        """Wait until every queued packet has been accepted, then some cycles more."""
        start = cycle_now()
        while not self.env.ingress.idle.is_set() or self.env.ingress.in_progress is not None:
            if cycle_now() - start > limit:
                raise TestFailure(f"s_axis still busy after {limit} cycles")
            await self.cycles(8)
        await self.cycles(extra)
        self.env.scoreboard.flush()

    async def quiet(self, group, extra=20, limit=50000):
        """Wait until no packet of the group is queued or in progress on s_axis."""
        ingress = self.env.ingress
        start = cycle_now()
        while (any(p.header.group == group for p in ingress.queued)
               or any(stream.in_progress is not None
                      and stream.in_progress[1].header.group == group
                      for stream in ingress.streams)):
            if cycle_now() - start > limit:
                raise TestFailure(f"g{group} still has packets on s_axis after {limit} cycles")
            await self.cycles(4)
        await self.cycles(extra)

    def seen(self, group=None, seq=None, kind=None):
        """Packets seen on m_axis, optionally of one chunk."""
        out = []
        for _when, packet, entry in self.env.scoreboard.packets_seen:
            h = packet.header
            if group is not None and h.group != group:
                continue
            if seq is not None and h.seq != seq:
                continue
            if kind is not None and entry.packet.kind != kind:
                continue
            out.append(packet)
        return out

    def outcome(self, group, seq, child, index=-1):
        found = [o for _w, p, o in self.env.scoreboard.outcomes
                 if (p.header.group, p.header.seq, p.header.child) == (group, seq, child)]
        if not found:
            raise TestFailure(f"no decision for g{group} s{seq} c{child}")
        return found[index]

    def expect_reason(self, group, seq, child, reason, index=-1):
        outcome = self.outcome(group, seq, child, index)
        if outcome.reason != reason:
            raise TestFailure(f"g{group} s{seq} c{child}: model decided "
                              f"{regs.DROP_NAMES[outcome.reason]}, test expects "
                              f"{regs.DROP_NAMES[reason]}")

    async def expect_free(self, count, when):
        """FREE_SLOTS must read `count`; `when` names the moment in the failure."""
        free = await self.csr.read32(regs.FREE_SLOTS) & 0x7FF
        if free != count:
            raise TestFailure(f"FREE_SLOTS {free} {when}, expected {count}")

    async def run_jobs(self, jobs, limit):
        for job in jobs:
            self.traffic.add(job)
        for job in jobs:
            job.start()
        start = cycle_now()
        for job in jobs:
            while not job.done.is_set():
                if cycle_now() - start > limit:
                    missing = {c: job.chunks - len(r) for c, r in enumerate(job.received)
                               if len(r) < job.chunks}
                    raise TestFailure(f"g{job.group}: results missing after {limit} cycles "
                                      f"{missing}")
                await self.cycles(32)

    async def settle(self, limit=20000):
        """Wait until ingress is idle and every required packet has left."""
        start = cycle_now()
        await self.cycles(64)
        while True:
            self.env.scoreboard.flush()
            if (self.env.ingress.idle.is_set() and self.env.ingress.in_progress is None
                    and not self.env.scoreboard.outstanding()):
                break
            if cycle_now() - start > limit:
                missing = [e.packet.describe() for e in self.env.scoreboard.outstanding()[:5]]
                raise TestFailure(f"packets never left: {missing}")
            await self.cycles(32)
        await self.cycles(200)
        self.env.scoreboard.flush()
        self.env.scoreboard.prune()

    # ---------------------------------------------------------------- quiesce

    async def quiesce(self):
        problems = []
        try:
            await self.settle()
        except TestFailure as error:
            problems.append(str(error))
            self.logger.error(problems[-1])
        self.csr.polling = False
        await self.cycles(100)
        while await self.csr.pop_completion():
            pass
        self.env.scoreboard.flush()
        self.env.scoreboard.check()
        model = self.model

        # completions
        left = [p for p in model.pending_completions()]
        if left:
            problems.append(f"{len(left)} completions never seen, first "
                            f"g{left[0].command.group} {regs.CMD_NAMES[left[0].command.opcode]}")
        count = await self.csr.read32(regs.COMPL_COUNT)
        if count:
            problems.append(f"COMPL_COUNT {count} at quiesce")

        # slot ownership
        free = await self.csr.read32(regs.FREE_SLOTS) & 0x7FF
        used_total = 0
        for group in model.groups:
            if group.state == "FREE" and group.used == 0 and not group.created:
                continue
            await self.csr.write32(regs.COUNTER_GROUP, group.number)
            status = await self.csr.read32(regs.GRP_STATUS)
            used_total += status & 0x7FF
            if status != model.group_status(group.number):
                problems.append(f"g{group.number} GRP_STATUS 0x{status:08x}, model "
                                f"0x{model.group_status(group.number):08x}")
        if free != model.free_slots():
            problems.append(f"FREE_SLOTS {free}, model {model.free_slots()}")
        if free + used_total != self.config.slots:
            problems.append(f"FREE_SLOTS {free} + used {used_total} != SLOTS")

        problems += await self.check_counters()
        if self.check_events:
            problems += await self.check_events_queue()
        if problems:
            for problem in problems:
                self.logger.error(problem)
            raise TestFailure(f"{len(problems)} quiesce problems, first: {problems[0]}")

    async def check_counters(self):
        model = self.model
        problems = []

        def compare(name, value, key):
            low, high = model.counters.bounds(key)
            if not low <= value <= high:
                problems.append(f"{name} = {value}, model {low}..{high}")

        for reason in range(1, regs.DROP_REASONS):
            compare(f"DROP_COUNT[{regs.DROP_NAMES[reason]}]",
                    await self.csr.read32(regs.drop_count(reason)), ("drop", reason))
        for name, address, key in (("ECC_CORRECTED", regs.ECC_CORRECTED, "ecc_corrected"),
                                   ("ECC_UNCORRECTABLE", regs.ECC_UNCORRECTABLE,
                                    "ecc_uncorrectable"),
                                   ("FRAMING_ERRORS", regs.FRAMING_ERRORS, "framing"),
                                   ("COPY_DROPS", regs.COPY_DROPS, "copy_drops"),
                                   ("NOTIFY_DROPS", regs.NOTIFY_DROPS, "notify_drops")):
            compare(name, await self.csr.read32(address), key)
        # PACKETS_IN and PACKETS_OUT count stream 0, and the counters of stream 1 follow
        if self.config.streams == 1:
            compare("PACKETS_IN", await self.csr.read32(regs.PACKETS_IN), "packets_in")
            compare("PACKETS_OUT", await self.csr.read32(regs.PACKETS_OUT), "packets_out")
        else:
            for direction in ("in", "out"):
                for stream, address in enumerate(self.stream_counters(direction)):
                    compare(f"PACKETS_{direction.upper()} of stream {stream}",
                            await self.csr.read32(address), (f"packets_{direction}", stream))
        if model.child_order_seen:
            compare("PARKS", await self.csr.read32(regs.PARKS), "parks")
            compare("REPLAYS", await self.csr.read32(regs.REPLAYS), "replays")
        groups = sorted({key[1] for key in model.counters.high
                         if isinstance(key, tuple) and key[0] == "group"})
        for group in groups:
            values = await self.csr.group_counters(group)
            for name in ("packets", "drops", "retransmits", "errors"):
                compare(f"g{group} GRP_{name.upper()}", values[name], ("group", group, name))
        return problems

    def stream_counters(self, direction):
        """Addresses of the packet counters of every stream, in or out."""
        if self.config.streams == 1:
            return (getattr(regs, f"PACKETS_{direction.upper()}"),)
        addresses = getattr(regs, f"PACKETS_{direction.upper()}_OF", None)
        if addresses is None or len(addresses) < self.config.streams:
            raise TestFailure(f"the register map has no PACKETS_{direction.upper()} counter "
                              f"for each of {self.config.streams} streams")
        return addresses[:self.config.streams]

    async def check_events_queue(self):
        records = await self.csr.events()
        stray = [record for record in records
                 if record[0] != regs.EV_NOTIFY_DROPPED and record[4] != 0]
        if stray:
            return [f"EVENT2 not 0 in records {stray}"]
        seen = [(code, group, seq) for code, group, seq, _slot, _dest in records]
        log = self.model.event_log
        certain = sum(1 for entry in log if entry.certain)
        self.logger.info(f"event records read {len(seen)}, model {certain} certain and "
                         f"{len(log) - certain} possible")
        return event_queue_problems(log, seen)
