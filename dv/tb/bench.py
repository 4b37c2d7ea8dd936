# ============================================================================
# bench.py : top-level testbench environment for sbr_top
# ============================================================================

import copy
import heapq
import itertools
import logging
import os
import random

import cocotb
from cocotb.triggers import Event, FallingEdge, Lock, Timer
from cocotb.utils import get_sim_time, get_time_from_sim_steps
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame,
                           AxiStreamSink, AxiStreamSource)
from pyuvm import ConfigDB, uvm_analysis_port, uvm_component, uvm_env, uvm_subscriber

from sbr_model import Config, Engine, arith, regs
from sbr_model.engine import Ambiguous, Fork, ModelError
from sbr_model.packet import Egress, Header, split_tuser_out, tuser_in

PERIOD_NS = 10


def cycle_now():
    return int(get_sim_time("ns")) // PERIOD_NS


def steps_to_cycle(steps):
    return int(get_time_from_sim_steps(steps, "ns")) // PERIOD_NS


def build_config():
    defines = {}
    for item in os.environ.get("SBR_DEFINES", "").split():
        name, _, value = item.partition("=")
        defines[name] = int(value)
    return Config.from_defines(defines)


class TestFailure(AssertionError):
    pass


# ----------------------------------------------------------------------------
# Ingress agent
# ----------------------------------------------------------------------------

class IngressAgent(uvm_component):
    """AXI4-Stream source for s_axis and a monitor of header and last beats."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.config = ConfigDB().get(self, "", "config")
        self.queued = []
        self.in_progress = None
        self.accepted = 0
        self.beats = 0
        self.ready_cycles = 0
        self.valid_cycles = 0
        self.headers = []
        # cycles with tvalid high, and those of them with tready high, while recording
        self.recording = False
        self.samples = [0, 0]
        self.idle = Event()
        self.idle.set()

    def start(self):
        dut = self.dut
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk,
                                      dut.rst_n, reset_active_level=False)
        self.source.log.setLevel(logging.WARNING)
        cocotb.start_soon(self._monitor())

    def gaps(self, probability, seed):
        """Random tvalid gaps, each beat held back with the given probability."""
        rng = random.Random(seed)
        if probability <= 0:
            self.source.set_pause_generator(None)
            self.source.pause = False
            return

        def pattern():
            while True:
                yield rng.random() < probability
        self.source.set_pause_generator(pattern())

    def send(self, packet):
        beat_bytes = self.config.beat_bytes
        data = b"".join(packet.beat_list(beat_bytes))
        if packet.beats is None and not packet.tail:
            data = data[:beat_bytes + packet.length]
        frame = AxiStreamFrame(data, tuser=tuser_in(packet.src_port, packet.length))
        self.queued.append(packet)
        self.idle.clear()
        self.source.send_nowait(frame)

    def drop_pending(self):
        """Withdraw the packets that the source has not started yet."""
        waiting = self.source.count()
        if waiting:
            self.source.clear()
            del self.queued[len(self.queued) - waiting:]
        if not self.queued:
            self.idle.set()

    def flush(self):
        """Drop every queued packet, as at a reset."""
        self.source.clear()
        self.queued.clear()
        self.in_progress = None
        self.idle.set()

    async def _monitor(self):
        # Sampled at the falling edge, where every signal holds its value for the coming
        # rising edge; a transfer seen here happens at that rising edge.
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self.in_progress = None
                continue
            valid = dut.s_axis_tvalid.value
            ready = dut.s_axis_tready.value
            if not (valid.is_resolvable and int(valid)):
                continue
            self.valid_cycles += 1
            accepted = ready.is_resolvable and int(ready)
            if self.recording:
                self.samples[0] += 1
                self.samples[1] += 1 if accepted else 0
            if not accepted:
                continue
            self.ready_cycles += 1
            self.beats += 1
            now = cycle_now() + 1
            if self.in_progress is None:
                if not self.queued:
                    raise TestFailure("s_axis beat accepted with no packet queued")
                packet = self.queued.pop(0)
                header = Header.from_int(int(dut.s_axis_tdata.value) & ((1 << 128) - 1))
                if header != packet.header:
                    raise TestFailure(f"s_axis header beat differs from the queued packet: "
                                      f"{header} {packet.header}")
                self.in_progress = (now, packet)
                self.headers.append((now, packet.header.group))
                self.ap.write(("start", now, packet))
            if int(dut.s_axis_tlast.value):
                start, packet = self.in_progress
                self.in_progress = None
                self.accepted += 1
                self.ap.write(("ingress", start, packet, now))
                if not self.queued:
                    self.idle.set()


# replay bit of decision_t, above park_valid, park_slot (SLOT_W 10) and park_gen (GEN_W 8)
DEC_REPLAY_BIT = 1 + 10 + 8


class LagMonitor:
    """Pairs every header beat taken on s_axis with the next header decision.

    Every header must pass the static checks, so that each one is issued as an op
    and decided, in arrival order. Decisions of child-order replays are skipped.
    """

    def __init__(self, dut):
        self.dut = dut
        self.beats = []
        self.decisions = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        inside = False
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            # a beat seen here is taken at the next edge; a decision seen here
            # was registered at the edge before
            if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
                if not inside:
                    self.beats.append(cycle_now() + 1)
                inside = not int(dut.s_axis_tlast.value)
            if int(dut.dec_valid.value) and not int(dut.dec.value) >> DEC_REPLAY_BIT & 1:
                self.decisions.append(cycle_now())

    def lags(self, first, last):
        if len(self.decisions) < last:
            raise TestFailure(f"{last - len(self.decisions)} header beats never decided")
        return [self.decisions[k] - self.beats[k] for k in range(first, last)]


# ----------------------------------------------------------------------------
# Egress agent
# ----------------------------------------------------------------------------

class EgressAgent(uvm_component):
    """AXI4-Stream sink for m_axis with random backpressure."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.config = ConfigDB().get(self, "", "config")
        self.packets = 0
        self.protocol_errors = []

    def start(self):
        dut = self.dut
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.clk,
                                  dut.rst_n, reset_active_level=False)
        self.sink.log.setLevel(logging.WARNING)
        cocotb.start_soon(self._collect())
        cocotb.start_soon(self._protocol_watch())

    def backpressure(self, probability, seed):
        rng = random.Random(seed)
        if probability <= 0:
            self.sink.set_pause_generator(None)
            self.sink.pause = False
            return

        def pattern():
            while True:
                yield rng.random() < probability
        self.sink.set_pause_generator(pattern())

    async def _protocol_watch(self):
        """tvalid held inside a packet and every signal stable while stalled."""
        dut = self.dut
        in_packet = False
        stalled = None
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                in_packet = False
                stalled = None
                continue
            valid = dut.m_axis_tvalid.value
            if not valid.is_resolvable:
                self.protocol_errors.append((cycle_now() + 1, "m_axis_tvalid not 0 or 1"))
                continue
            if not int(valid):
                if in_packet:
                    self.protocol_errors.append((cycle_now() + 1, "tvalid low inside a packet"))
                if stalled is not None:
                    self.protocol_errors.append((cycle_now() + 1, "tvalid dropped while stalled"))
                stalled = None
                continue
            ready = int(dut.m_axis_tready.value)
            if stalled is not None or not ready:
                now = (int(dut.m_axis_tdata.value), int(dut.m_axis_tkeep.value),
                       int(dut.m_axis_tlast.value), int(dut.m_axis_tuser.value))
                if stalled is not None and now != stalled:
                    self.protocol_errors.append((cycle_now() + 1, "m_axis changed while stalled"))
                stalled = None if ready else now
            if not ready:
                continue
            in_packet = not int(dut.m_axis_tlast.value)

    async def _collect(self):
        beat_bytes = self.config.beat_bytes
        while True:
            frame = await self.sink.recv(compact=False)
            data = bytes(frame.tdata)
            tusers = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser]
            keeps = frame.tkeep
            beats = -(-len(data) // beat_bytes)
            header = Header.from_bytes(data[:16])
            mcast, dest, length = split_tuser_out(tusers[0])
            packet = Egress(header, mcast, dest, length, data[beat_bytes:beat_bytes + length])
            problems = []
            if any(t != tusers[0] for t in tusers):
                problems.append("tuser changes inside the packet")
            if any(data[16:beat_bytes]):
                problems.append("header beat not zero above bit 127")
            if not all(keeps[:beat_bytes]):
                problems.append("header beat tkeep not all ones")
            want_beats = 1 + -(-length // beat_bytes)
            if beats != want_beats:
                problems.append(f"{beats} beats for length {length}")
            elif len(data) != beat_bytes + length and any(keeps[beat_bytes + length:]):
                problems.append("payload tkeep wider than the length")
            if len(keeps) >= beat_bytes + length and not all(keeps[beat_bytes:beat_bytes + length]):
                problems.append("payload tkeep missing valid bytes")
            if any(byte for byte, keep in zip(data, keeps) if not keep):
                problems.append("bytes with tkeep low are not zero")
            packet.note["problems"] = problems
            packet.note["end"] = steps_to_cycle(frame.sim_time_end) if frame.sim_time_end \
                else cycle_now()
            packet.note["start"] = steps_to_cycle(frame.sim_time_start or 0)
            self.packets += 1
            self.ap.write(("egress", packet.note["end"], packet))


# ----------------------------------------------------------------------------
# Register agent
# ----------------------------------------------------------------------------

def inject_word(lane, bit_a, bit_b=None):
    """ERR_INJECT value that flips bit_a, and bit_b if given, in one lane of the next row."""
    value = 1 | ((bit_a & 0x3F) << 2) | ((lane & 0x3F) << 14)
    if bit_b is not None:
        value |= 2 | ((bit_b & 0x3F) << 8)
    return value


class RegisterAgent(uvm_component):
    """AXI4-Lite master with the register, command and completion helpers."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.config = ConfigDB().get(self, "", "config")
        self.lock = Lock()
        self.polling = False
        self.popped = []

    def start(self):
        dut = self.dut
        self.protocol_errors = []
        cocotb.start_soon(self._check())
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                    reset_active_level=False)
        for channel in (self.master.read_if, self.master.write_if):
            channel.log.setLevel(logging.WARNING)

    async def _check(self):
        """Every R and B response answers exactly one accepted request."""
        dut = self.dut
        counts = dict(ar=0, r=0, aw=0, w=0, b=0)
        pairs = dict(ar=("arvalid", "arready"), r=("rvalid", "rready"),
                     aw=("awvalid", "awready"), w=("wvalid", "wready"), b=("bvalid", "bready"))
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                counts = dict.fromkeys(counts, 0)
                continue
            for name, (valid, ready) in pairs.items():
                v = getattr(dut, "s_axil_" + valid).value
                r = getattr(dut, "s_axil_" + ready).value
                if v.is_resolvable and r.is_resolvable and int(v) and int(r):
                    counts[name] += 1
            if counts["r"] > counts["ar"]:
                self.protocol_errors.append((cycle_now() + 1, "R response without a read"))
                counts["r"] = counts["ar"]
            if counts["b"] > min(counts["aw"], counts["w"]):
                self.protocol_errors.append((cycle_now() + 1, "B response without a write"))
                counts["b"] = min(counts["aw"], counts["w"])

    async def read(self, address):
        response = await self.master.read(address, 4)
        return int.from_bytes(response.data, "little"), int(response.resp)

    async def read32(self, address):
        value, resp = await self.read(address)
        if resp != 0:
            raise TestFailure(f"read of 0x{address:03x} answered {resp}")
        return value

    async def write(self, address, value):
        response = await self.master.write(address, int(value).to_bytes(4, "little"))
        return int(response.resp)

    async def write32(self, address, value):
        resp = await self.write(address, value)
        if resp != 0:
            raise TestFailure(f"write of 0x{address:03x} answered {resp}")

    async def push(self, command):
        """Stage and push one command; returns True when the engine took it."""
        async with self.lock:
            for index, word in enumerate(command.words()):
                await self.write32(regs.CMD0 + 4 * index, word)
            resp = await self.write(regs.CMD_PUSH, 1)
            if resp == 0:
                self.ap.write(("command", cycle_now(), command))
            return resp == 0

    async def pop_completion(self):
        async with self.lock:
            word = await self.read32(regs.COMPL)
            if word:
                self.popped.append(word)
                self.ap.write(("completion", cycle_now(), word))
            return word

    async def poll_completions(self, interval=64):
        self.polling = True
        while self.polling:
            while await self.pop_completion():
                pass
            await Timer(interval * PERIOD_NS, unit="ns")

    async def inject(self, value):
        """Arm ERR_INJECT; the model corrupts the next row written after this write."""
        async with self.lock:
            await self.write32(regs.ERR_INJECT, value)
            self.ap.write(("inject", cycle_now(), value))

    async def counter(self, address):
        return await self.read32(address)

    async def group_counters(self, group):
        async with self.lock:
            await self.write32(regs.COUNTER_GROUP, group)
            return {name: await self.read32(address) for name, address in (
                ("packets", regs.GRP_PACKETS), ("drops", regs.GRP_DROPS),
                ("retransmits", regs.GRP_RETRANSMITS), ("errors", regs.GRP_ERRORS))}

    async def events(self):
        records = []
        async with self.lock:
            while True:
                first = await self.read32(regs.EVENT0)
                if first == 0:
                    break
                seq = await self.read32(regs.EVENT1)
                destination = await self.read32(regs.EVENT2)
                await self.write32(regs.EVENT_POP, 1)
                records.append((first & 0xFF, (first >> 18) & 0x3FF, seq, (first >> 8) & 0x3FF,
                                destination))
        return records


# ----------------------------------------------------------------------------
# Scoreboard
# ----------------------------------------------------------------------------

class RawEgress(uvm_subscriber):
    """Every packet seen on m_axis, whether or not the model expected it."""

    def build_phase(self):
        self.packets = []

    def write(self, item):
        if item[0] == "egress":
            self.packets.append(item[2])


MODEL_ERRORS = (Ambiguous, ModelError, TestFailure, arith.ConversionError)
# engines kept side by side at most while forking
MAX_BRANCHES = 8


class Scoreboard(uvm_subscriber):
    """Feeds the model in cycle order and compares every egress packet with it.

    With forking set, a header at a Fork of the model runs on one engine copy for each
    order, and a copy is dropped once it fails to explain the ports.
    """

    def build_phase(self):
        self.config = ConfigDB().get(self, "", "config")
        timing = ConfigDB().get(self, "", "timing")
        self.branches = [Engine(self.config, timing)]
        self.forking = False
        self.forks = 0
        self.heap = []
        self.order = itertools.count()
        self.in_progress = None
        self.errors = []
        self.listeners = []
        self.outcomes = []
        self.matched = 0
        self.packets_seen = []
        # cycle of the last beat of the contribution that completed a chunk
        self.completed_at = {}
        self.latencies = []

    def write(self, item):
        kind, when = item[0], item[1]
        if kind == "start":
            self.in_progress = when
            return
        if kind == "ingress":
            self.in_progress = None
        heapq.heappush(self.heap, (when, next(self.order), item))
        self.flush()

    @property
    def model(self):
        return self.branches[0]

    def flush(self, now=None):
        horizon = self.in_progress if self.in_progress is not None else (
            now if now is not None else cycle_now())
        while self.heap and self.heap[0][0] <= horizon:
            _, _, item = heapq.heappop(self.heap)
            self._apply(item)
        if not self.heap and horizon > self.model.now:
            # expiries due by now, so quiet ones show in the counts
            survivors, failures = [], []
            for model in self.branches:
                try:
                    model.advance(horizon)
                    survivors.append(model)
                except (Ambiguous, ModelError) as error:
                    failures.append(error)
            if survivors:
                self.branches = survivors
            else:
                self.errors.append(f"cycle {horizon}: {type(failures[0]).__name__}: "
                                   f"{failures[0]}")

    def outstanding(self):
        """Required packets not yet seen, in the branch that waits for the fewest."""
        return min((model.outstanding() for model in self.branches), key=len)

    def prune(self):
        """Keep the branches that wait for no packet, if there are any."""
        done = [model for model in self.branches if not model.outstanding()]
        if done:
            self.branches = done

    def _apply(self, item):
        survivors, failures, results = [], [], []
        for model in self.branches:
            saved = copy.deepcopy(model) if self.forking and item[0] == "ingress" else None
            # each entry is an engine and its copy from before this item
            work = [(model, saved)]
            while work:
                engine, before = work.pop(0)
                try:
                    results.append(self._step(engine, item))
                    survivors.append(engine)
                except Fork as fork:
                    if before is None or len(survivors) + len(work) >= MAX_BRANCHES:
                        failures.append(fork)
                        continue
                    self.forks += 1
                    for option in fork.options:
                        clone = copy.deepcopy(before)
                        clone.choices[fork.key] = option
                        work.append((clone, copy.deepcopy(clone)))
                except MODEL_ERRORS as error:
                    failures.append(error)
        if survivors and len(survivors) <= MAX_BRANCHES:
            self.branches = survivors
            self._record(item, results[0])
            return
        error = failures[0] if failures else TestFailure(f"{len(survivors)} model branches")
        self.errors.append(f"cycle {item[1]}: {type(error).__name__}: {error}")
        self.logger.error(self.errors[-1])
        if item[0] == "egress":
            self._history(item[2].header.group, item[2].header.seq)

    def _step(self, model, item):
        kind, when = item[0], item[1]
        if kind == "ingress":
            return model.ingress(when, item[2], item[3])
        if kind == "egress":
            packet = item[2]
            for problem in packet.note.get("problems", []):
                raise TestFailure(f"{packet.describe()}: {problem}")
            return model.egress(when, packet)
        if kind == "command":
            model.push_command(when, item[2])
        elif kind == "completion":
            model.completion(when, item[2])
        elif kind == "reset":
            model.reset(when)
        elif kind == "inject":
            model.arm_inject(item[2])
        return None

    def _record(self, item, result):
        kind, when = item[0], item[1]
        if kind == "ingress":
            self.outcomes.append((when, item[2], result))
            if result.completed:
                h = item[2].header
                self.completed_at[(h.group, h.seq, h.result)] = item[3]
        elif kind == "egress":
            packet, entry = item[2], result
            self.matched += 1
            self.packets_seen.append((when, packet, entry))
            if entry.new_result:
                h = packet.header
                key = (h.group, h.seq, 1 if entry.packet.kind == "down" and
                       not entry.slot.cfg.is_root else 0)
                end = self.completed_at.pop(key, None)
                if end is not None:
                    self.latencies.append((packet.note.get("start", when) - end, h.group, h.seq))

    def _history(self, group, seq):
        """Log what the model decided for one chunk, to explain a mismatch."""
        for when, packet, outcome in self.outcomes:
            h = packet.header
            if (h.group, h.seq) == (group, seq):
                self.logger.error(f"  cycle {when} c{h.child} R{h.result}T{h.retransmit} port "
                                  f"{packet.src_port}: {regs.DROP_NAMES[outcome.reason]} "
                                  f"{sorted(outcome.alternatives)}")
        for when, packet, entry in self.packets_seen:
            h = packet.header
            if (h.group, h.seq) == (group, seq):
                self.logger.error(f"  cycle {packet.note.get('start')}..{when} sent "
                                  f"{packet.describe()}")

    def check(self):
        if self.errors:
            raise TestFailure(f"{len(self.errors)} scoreboard errors, first: {self.errors[0]}")


# ----------------------------------------------------------------------------
# Environment
# ----------------------------------------------------------------------------

class SbrEnv(uvm_env):
    def build_phase(self):
        self.ingress = IngressAgent("ingress", self)
        self.egress = EgressAgent("egress", self)
        self.registers = RegisterAgent("registers", self)
        self.scoreboard = Scoreboard("scoreboard", self)

    def connect_phase(self):
        self.ingress.ap.connect(self.scoreboard.analysis_export)
        self.egress.ap.connect(self.scoreboard.analysis_export)
        self.registers.ap.connect(self.scoreboard.analysis_export)
