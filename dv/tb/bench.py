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
# Design handle
# ----------------------------------------------------------------------------

class Design:
    """The simulation top as the tests see sbr_top.

    The testbench top has one bus per stream (s0_axis_*, m1_axis_* and so on) around
    an sbr_top instance. A stream-0 port is also found under its release name, and
    any other name is looked up in the instance, so probes of the design's internals
    work unchanged. A bare sbr_top (the gate-level netlist) is used as it is.
    """

    def __init__(self, top):
        self._top = top
        self._inner = top.u_top if has_signal(top, "s0_axis_tdata") else None

    def __getattr__(self, name):
        top = self._top
        if self._inner is None:
            return getattr(top, name)
        if name.startswith(("s_axis_", "m_axis_")):
            return getattr(top, f"{name[0]}0{name[1:]}")
        if has_signal(top, name):
            return getattr(top, name)
        return getattr(self._inner, name)


def has_signal(handle, name):
    try:
        getattr(handle, name)
    except AttributeError:
        return False
    return True


def design():
    return Design(cocotb.top)


def stream_prefix(top, side, stream, streams):
    """Bus prefix of one stream: s0_axis and so on, or s_axis on a bare sbr_top."""
    if has_signal(top, f"{side}{stream}_axis_tdata"):
        return f"{side}{stream}_axis"
    if streams == 1:
        return f"{side}_axis"
    raise TestFailure(f"the top has no {side}{stream}_axis bus for a {streams}-stream build")


class Together:
    """Sources or sinks of every stream, paused and cleared as one."""

    def __init__(self, items):
        self.items = items

    @property
    def pause(self):
        return any(item.pause for item in self.items)

    @pause.setter
    def pause(self, value):
        for item in self.items:
            item.pause = value

    def clear(self):
        for item in self.items:
            item.clear()

    def count(self):
        return sum(item.count() for item in self.items)


# ----------------------------------------------------------------------------
# Ingress agent
# ----------------------------------------------------------------------------

class IngressStream:
    """One s_axis bus: its source, the packets queued on it and the one in progress."""

    def __init__(self, index, source):
        self.index = index
        self.source = source
        self.queued = []
        self.in_progress = None
        self.accepted = 0
        self.beats = 0
        self.valid_cycles = 0
        self.ready_cycles = 0
        self.samples = [0, 0]


class IngressAgent(uvm_component):
    """AXI4-Stream sources for every s_axis bus and a monitor of header and last beats.

    A packet goes to the stream that route() names, stream 0 unless a test sets it.
    """

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.config = ConfigDB().get(self, "", "config")
        self.streams = []
        self.route = lambda packet: 0
        self.accepted = 0
        self.beats = 0
        self.ready_cycles = 0
        self.valid_cycles = 0
        # (cycle, group) and (cycle, stream) of every header beat, in the order taken
        self.headers = []
        self.header_streams = []
        # cycles with tvalid high, and those of them with tready high, while recording
        self.recording = False
        self.samples = [0, 0]
        self.idle = Event()
        self.idle.set()

    def start(self):
        dut = self.dut
        for index in range(self.config.streams):
            prefix = stream_prefix(dut, "s", index, self.config.streams)
            source = AxiStreamSource(AxiStreamBus.from_prefix(dut, prefix), dut.clk,
                                     dut.rst_n, reset_active_level=False)
            source.log.setLevel(logging.WARNING)
            self.streams.append(IngressStream(index, source))
        cocotb.start_soon(self._monitor())

    @property
    def source(self):
        return Together([stream.source for stream in self.streams])

    @property
    def queued(self):
        return [packet for stream in self.streams for packet in stream.queued]

    @property
    def in_progress(self):
        """The packet in progress on the lowest stream that has one, or None."""
        for stream in self.streams:
            if stream.in_progress is not None:
                return stream.in_progress
        return None

    def busy(self):
        return any(stream.queued or stream.in_progress is not None for stream in self.streams)

    def _update_idle(self, waiting):
        if waiting():
            self.idle.clear()
        else:
            self.idle.set()

    def gaps(self, probability, seed):
        """Random tvalid gaps, each beat held back with the given probability."""
        for stream in self.streams:
            source = stream.source
            if probability <= 0:
                source.set_pause_generator(None)
                source.pause = False
                continue
            rng = random.Random(seed + 7919 * stream.index)

            def pattern(rng=rng):
                while True:
                    yield rng.random() < probability
            source.set_pause_generator(pattern())

    def send(self, packet, stream=None):
        index = self.route(packet) if stream is None else stream
        if not 0 <= index < len(self.streams):
            raise TestFailure(f"stream {index} does not exist in a {len(self.streams)}-stream "
                              "build")
        beat_bytes = self.config.beat_bytes
        data = b"".join(packet.beat_list(beat_bytes))
        if packet.beats is None and not packet.tail:
            data = data[:beat_bytes + packet.length]
        frame = AxiStreamFrame(data, tuser=tuser_in(packet.src_port, packet.length))
        target = self.streams[index]
        target.queued.append(packet)
        self.idle.clear()
        target.source.send_nowait(frame)

    def drop_pending(self):
        """Withdraw the packets that the sources have not started yet."""
        for stream in self.streams:
            waiting = stream.source.count()
            if waiting:
                stream.source.clear()
                del stream.queued[len(stream.queued) - waiting:]
        self._update_idle(lambda: self.queued)

    def flush(self):
        """Drop every queued packet, as at a reset."""
        for stream in self.streams:
            stream.source.clear()
            stream.queued.clear()
            stream.in_progress = None
        self.idle.set()

    async def _monitor(self):
        # Sampled at the falling edge, where every signal holds its value for the coming
        # rising edge; a transfer seen here happens at that rising edge. Streams are
        # handled in index order, so a header taken on stream 0 reaches the scoreboard
        # ahead of one taken on stream 1 in the same cycle.
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                for stream in self.streams:
                    stream.in_progress = None
                continue
            for stream in self.streams:
                self._sample(stream)

    def _sample(self, stream):
        bus = stream.source.bus
        valid = bus.tvalid.value
        ready = bus.tready.value
        if not (valid.is_resolvable and int(valid)):
            return
        stream.valid_cycles += 1
        self.valid_cycles += 1
        accepted = ready.is_resolvable and int(ready)
        if self.recording:
            for samples in (self.samples, stream.samples):
                samples[0] += 1
                samples[1] += 1 if accepted else 0
        if not accepted:
            return
        stream.ready_cycles += 1
        stream.beats += 1
        self.ready_cycles += 1
        self.beats += 1
        now = cycle_now() + 1
        if stream.in_progress is None:
            if not stream.queued:
                raise TestFailure(f"s_axis beat accepted on stream {stream.index} with no "
                                  "packet queued")
            packet = stream.queued.pop(0)
            header = Header.from_int(int(bus.tdata.value) & ((1 << 128) - 1))
            if header != packet.header:
                raise TestFailure(f"s_axis header beat on stream {stream.index} differs from "
                                  f"the queued packet: {header} {packet.header}")
            stream.in_progress = (now, packet)
            self.headers.append((now, packet.header.group))
            self.header_streams.append((now, stream.index))
            self.ap.write(("start", now, packet, stream.index))
        if int(bus.tlast.value):
            start, packet = stream.in_progress
            stream.in_progress = None
            stream.accepted += 1
            self.accepted += 1
            self.ap.write(("ingress", start, packet, now, stream.index))
            self._update_idle(self.busy)


# replay bit of decision_t, above park_valid, park_slot (SLOT_W 10) and park_gen (GEN_W 8)
DEC_REPLAY_BIT = 1 + 10 + 8


class LagMonitor:
    """Pairs every header beat taken on s_axis with the next header decision.

    Every header must pass the static checks, so that each one is issued as an op
    and decided, in arrival order: by cycle, and stream 0 first within a cycle.
    Decisions of child-order replays are skipped. At two streams the stream field
    of each decision (its most significant bit) must name the stream of its beat.
    """

    def __init__(self, dut, streams=None):
        self.dut = dut
        top = cocotb.top
        self.streams = build_config().streams if streams is None else streams
        self.buses = [AxiStreamBus.from_prefix(top, stream_prefix(top, "s", index,
                                                                   self.streams))
                      for index in range(self.streams)]
        self.beats = []
        self.beat_streams = []
        self.decisions = []
        self.decision_streams = []
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        inside = [False] * self.streams
        stream_bit = len(dut.dec) - 1
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                continue
            # a beat seen here is taken at the next edge; a decision seen here
            # was registered at the edge before
            for index, bus in enumerate(self.buses):
                if int(bus.tvalid.value) and int(bus.tready.value):
                    if not inside[index]:
                        self.beats.append(cycle_now() + 1)
                        self.beat_streams.append(index)
                    inside[index] = not int(bus.tlast.value)
            if int(dut.dec_valid.value):
                decision = int(dut.dec.value)
                if not decision >> DEC_REPLAY_BIT & 1:
                    self.decisions.append(cycle_now())
                    self.decision_streams.append(decision >> stream_bit & 1)

    def lags(self, first, last):
        if len(self.decisions) < last:
            raise TestFailure(f"{last - len(self.decisions)} header beats never decided")
        if self.streams > 1:
            for k in range(first, last):
                if self.decision_streams[k] != self.beat_streams[k]:
                    raise TestFailure(f"header {k} taken on stream {self.beat_streams[k]} at "
                                      f"cycle {self.beats[k]} was decided as one of stream "
                                      f"{self.decision_streams[k]}, out of arrival order")
        return [self.decisions[k] - self.beats[k] for k in range(first, last)]


# ----------------------------------------------------------------------------
# Egress agent
# ----------------------------------------------------------------------------

class EgressAgent(uvm_component):
    """AXI4-Stream sinks for every m_axis bus with random backpressure.

    Each stream is checked against its own AXI4-Stream rules, and every packet goes
    to the scoreboard with the stream that carried it. A test uses stream 0 alone
    unless it calls use(): the other streams stay held, so every packet must leave
    on stream 0, and a test written for one stream sees one stream at any build.
    """

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)
        self.dut = cocotb.top
        self.config = ConfigDB().get(self, "", "config")
        self.sinks = []
        self.packets = 0
        self.stream_packets = [0] * self.config.streams
        self.protocol_errors = []

    def start(self):
        dut = self.dut
        for index in range(self.config.streams):
            prefix = stream_prefix(dut, "m", index, self.config.streams)
            sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, prefix), dut.clk,
                                 dut.rst_n, reset_active_level=False)
            sink.log.setLevel(logging.WARNING)
            self.sinks.append(sink)
            cocotb.start_soon(self._collect(index, sink))
            cocotb.start_soon(self._protocol_watch(index, sink.bus))
        self.use(1)

    def use(self, count):
        """Take packets on the first count streams and hold the others."""
        self.active = self.sinks[:count]
        for sink in self.sinks[count:]:
            sink.set_pause_generator(None)
            sink.pause = True
        for sink in self.active:
            sink.pause = False

    @property
    def sink(self):
        return Together(self.active)

    def backpressure(self, probability, seed, stream=None):
        """tready low on each beat with the given probability, on one stream or on all used."""
        for index, sink in enumerate(self.active):
            if stream is not None and index != stream:
                continue
            if probability <= 0:
                sink.set_pause_generator(None)
                sink.pause = False
                continue
            rng = random.Random(seed + 7919 * index)

            def pattern(rng=rng):
                while True:
                    yield rng.random() < probability
            sink.set_pause_generator(pattern())

    async def _protocol_watch(self, index, bus):
        """tvalid held inside a packet and every signal stable while stalled."""
        dut = self.dut
        label = "m_axis" if index == 0 else f"m{index}_axis"
        in_packet = False
        stalled = None
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                in_packet = False
                stalled = None
                continue
            valid = bus.tvalid.value
            if not valid.is_resolvable:
                self.protocol_errors.append((cycle_now() + 1, f"{label}_tvalid not 0 or 1"))
                continue
            if not int(valid):
                if in_packet:
                    self.protocol_errors.append((cycle_now() + 1,
                                                 f"{label}: tvalid low inside a packet"))
                if stalled is not None:
                    self.protocol_errors.append((cycle_now() + 1,
                                                 f"{label}: tvalid dropped while stalled"))
                stalled = None
                continue
            ready = int(bus.tready.value)
            if stalled is not None or not ready:
                now = (int(bus.tdata.value), int(bus.tkeep.value),
                       int(bus.tlast.value), int(bus.tuser.value))
                if stalled is not None and now != stalled:
                    self.protocol_errors.append((cycle_now() + 1,
                                                 f"{label} changed while stalled"))
                stalled = None if ready else now
            if not ready:
                continue
            in_packet = not int(bus.tlast.value)

    async def _collect(self, index, sink):
        beat_bytes = self.config.beat_bytes
        while True:
            frame = await sink.recv(compact=False)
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
            packet.note["stream"] = index
            self.packets += 1
            self.stream_packets[index] += 1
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


class RawEgressCapture:
    """Test mix-in: `self.raw` holds every packet seen on m_axis."""

    def build_phase(self):
        super().build_phase()
        self.raw = RawEgress("raw", self)

    def connect_phase(self):
        super().connect_phase()
        self.env.egress.ap.connect(self.raw.analysis_export)


class ArrivalOrder:
    """Monitor items in the order the model takes them.

    Items sort by cycle. A packet is given at its header cycle once its last beat is
    in, and headers of one cycle go stream 0 first, so a stream-1 header sorts behind
    everything else of its cycle. A packet still arriving holds back every item that
    its header would precede.
    """

    def __init__(self):
        self.heap = []
        self.order = itertools.count()
        # header cycle of the packet in progress on each stream
        self.started = {}

    def start(self, when, stream):
        self.started[stream] = when

    def push(self, item):
        stream = item[4] if item[0] == "ingress" and len(item) > 4 else 0
        if item[0] == "ingress":
            self.started.pop(stream, None)
        heapq.heappush(self.heap, (item[1], stream, next(self.order), item))

    @property
    def in_progress(self):
        return min(self.started.values()) if self.started else None

    def horizon(self, now):
        if self.started:
            return min((when, stream) for stream, when in self.started.items())
        return (now, MAX_STREAMS)

    def ready(self, now):
        """Pop the items that nothing still arriving can precede."""
        horizon = self.horizon(now)
        while self.heap and self.heap[0][:2] <= horizon:
            yield heapq.heappop(self.heap)[-1]


MODEL_ERRORS = (Ambiguous, ModelError, TestFailure, arith.ConversionError)
# above every stream index, so a horizon of (cycle, MAX_STREAMS) takes the whole cycle
MAX_STREAMS = 2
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
        self.arrivals = ArrivalOrder()
        self.errors = []
        self.listeners = []
        self.outcomes = []
        self.matched = 0
        self.packets_seen = []
        # cycle of the last beat of the contribution that completed a chunk
        self.completed_at = {}
        self.latencies = []

    def write(self, item):
        if item[0] == "start":
            self.arrivals.start(item[1], item[3] if len(item) > 3 else 0)
            return
        self.arrivals.push(item)
        self.flush()

    @property
    def model(self):
        return self.branches[0]

    @property
    def in_progress(self):
        """Header cycle of the earliest packet still arriving, or None."""
        return self.arrivals.in_progress

    @in_progress.setter
    def in_progress(self, value):
        if value is not None:
            raise ValueError("only None clears the packets in progress")
        self.arrivals.started = {}

    def flush(self, now=None):
        now = now if now is not None else cycle_now()
        for item in self.arrivals.ready(now):
            self._apply(item)
        horizon = self.arrivals.horizon(now)[0]
        if not self.arrivals.heap and horizon > self.model.now:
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
            return model.ingress(when, item[2], item[3], stream=item[4] if len(item) > 4 else 0)
        if kind == "egress":
            packet = item[2]
            for problem in packet.note.get("problems", []):
                raise TestFailure(f"{packet.describe()}: {problem}")
            return model.egress(when, packet, stream=packet.note.get("stream", 0))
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
