# ============================================================================
# test_ingress.py : two ingress streams and the arrival order
# ============================================================================

import random
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, Timer

STREAMS = 2
HDR_VERSION = 1
GROUPS = 1024
MAX_PAYLOAD = 1024
MAX_FP8_PAYLOAD = 512
LEN_W = 11

# Data type codes of the header
FP32, BF16, FP16, INT32, E4M3, E5M2 = range(6)
FP8_TYPES = (E4M3, E5M2)

# Packet shapes
NORMAL, SHORT, LONG, BAD = "normal", "short", "long", "bad"

# A whole packet is shown within this many cycles of the beat that ends it
WHOLE_BOUND = 4

# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------


def header_word(version, opcode, dtype, group, epoch, seq, child):
    word = version | (opcode << 4) | (dtype << 8)
    word |= (group & 0xFFFF) << 16
    word |= (epoch & 0xFFFF) << 32
    word |= (seq & 0xFFFFFFFF) << 48
    word |= (child & 0xFF) << 80
    return word


class Packet:
    """One packet on one stream, with what the ports must show for it."""

    def __init__(self, rng, stream, serial, width, shape, dtype=None, length=None):
        self.stream = stream
        self.shape = shape
        self.width = width
        self.dtype = rng.choice((FP32, BF16, FP16, INT32, E4M3, E5M2)) if dtype is None else dtype
        self.length = self.pick_length(rng) if length is None else length
        self.group = rng.randrange(GROUPS)
        self.seq = serial
        self.child = rng.randrange(64)
        version = HDR_VERSION
        if shape == BAD:
            if rng.random() < 0.5:
                version = 2
            else:
                self.group = GROUPS + rng.randrange(1000)
        beat_bytes = width // 8
        lanes = width // 16
        self.declared = (self.length - 1) // beat_bytes + 1
        if self.dtype in FP8_TYPES:
            self.last_row = (self.length - 1) // lanes
            self.entries = self.declared
        else:
            self.last_row = (self.length - 1) // beat_bytes
            self.entries = (self.declared + 1) // 2

        header = header_word(version, 0, self.dtype, self.group, 0, self.seq, self.child)
        header |= rng.getrandbits(width - 128) << 128
        self.payload = [rng.getrandbits(width) for _ in range(self.declared)]
        if shape == SHORT:
            sent = self.payload[:rng.randrange(self.declared)]
        elif shape == LONG:
            sent = self.payload + [rng.getrandbits(width) for _ in range(rng.randint(1, 3))]
        else:
            sent = self.payload
        self.delivered = min(len(sent), self.declared)
        self.beats = [header] + sent
        self.user = (rng.randrange(256) << LEN_W) | self.length

        # The beat after which every entry is queued: the declared last beat,
        # or the beat with tlast when the packet ends early
        self.end_beat = min(len(self.beats) - 1, self.declared)
        self.end_cycle = None
        self.issued = False

    def pick_length(self, rng):
        if self.dtype in FP8_TYPES:
            return rng.randint(1, MAX_FP8_PAYLOAD)
        step = 4 if self.dtype in (FP32, INT32) else 2
        return step * rng.randint(1, MAX_PAYLOAD // step)

    @property
    def passes(self):
        return self.shape != BAD

    def expected_entries(self):
        """Entries at the row port: low and high beat (None where unused), pad and error."""
        fp8 = self.dtype in FP8_TYPES
        entries = []
        for index in range(self.entries):
            low = index if fp8 else 2 * index
            high = None if fp8 or 2 * index + 1 >= self.declared else 2 * index + 1
            pad = low >= self.delivered
            low_data = None if pad else self.payload[low]
            high_data = None if pad or high is None or high >= self.delivered else \
                self.payload[high]
            entries.append((low_data, high_data, pad))
        return entries

    def opens(self, beat):
        """Whether payload beat number beat opens a new entry at two streams."""
        if beat >= self.declared:
            return False
        return self.dtype in FP8_TYPES or beat % 2 == 0


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class Bench:
    """Drives both streams once per cycle at the falling edge and checks every port."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.width = len(dut.s_axis_tdata) // STREAMS
        self.row_width = len(dut.row_data) // STREAMS
        self.max_entries = (MAX_PAYLOAD // (self.width // 8) + 1) // 2
        self.credits = 3 * self.max_entries
        self.serial = 0
        self.cycle = 0
        self.errors = []
        self.offer = [deque() for _ in range(STREAMS)]
        self.beat_index = [0] * STREAMS
        self.valid_rate = [1.0] * STREAMS
        self.presenting = [False] * STREAMS
        self.row_policy = ["random"] * STREAMS
        self.row_rate = 0.7
        self.hdr_rate = 0.8
        self.at_port = [deque() for _ in range(STREAMS)]
        self.entry_queue = [deque() for _ in range(STREAMS)]
        self.taking = [False] * STREAMS
        self.charged = [0] * STREAMS
        self.waiting_issue = deque()
        self.accepted = 0
        self.taken = 0
        self.retire = [0] * STREAMS
        self.idle_offer = [0] * STREAMS
        self.counts = {"issued": 0, "entries": 0, "whole_starts": 0, "pad": 0}

    def fail(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def add(self, stream, shape, **kwargs):
        self.serial += 1
        packet = Packet(self.rng, stream, self.serial, self.width, shape, **kwargs)
        self.offer[stream].append(packet)
        return packet

    def add_random(self, stream, count):
        for _ in range(count):
            roll = self.rng.random()
            shape = NORMAL if roll < 0.78 else SHORT if roll < 0.88 else \
                LONG if roll < 0.94 else BAD
            self.add(stream, shape)

    async def reset(self):
        dut = self.dut
        # A falling reset edge before the first clock edge clears every flop
        # from its random initial value
        dut.clk.value = Immediate(0)
        dut.rst_n.value = Immediate(1)
        await Timer(1, unit="ns")
        dut.rst_n.value = Immediate(0)
        dut.init_done.value = 0
        dut.enable.value = (1 << STREAMS) - 1
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tuser.value = 0
        dut.row_ready.value = 0
        dut.packet_retire.value = 0
        dut.hdr_ready.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(4):
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axis_tready.value) != 0:
                self.fail("tready before init_done")
        await FallingEdge(dut.clk)
        dut.init_done.value = 1

    # ------------------------------------------------------------------------
    # One cycle
    # ------------------------------------------------------------------------

    def drive(self):
        dut = self.dut
        tvalid = tdata = tlast = tuser = 0
        for stream in range(STREAMS):
            # A beat once offered stays until it is taken
            if self.offer[stream] and (self.presenting[stream] or
                                       self.rng.random() < self.valid_rate[stream]):
                packet = self.offer[stream][0]
                index = self.beat_index[stream]
                tvalid |= 1 << stream
                tdata |= packet.beats[index] << (stream * self.width)
                if index == len(packet.beats) - 1:
                    tlast |= 1 << stream
                tuser |= packet.user << (stream * (8 + LEN_W))
        dut.s_axis_tvalid.value = tvalid
        dut.s_axis_tdata.value = tdata
        dut.s_axis_tlast.value = tlast
        dut.s_axis_tuser.value = tuser

        # The row port outputs come from flops, so they are read before the
        # inputs of this cycle are driven
        ready = 0
        for stream in range(STREAMS):
            policy = self.row_policy[stream]
            if policy == "random":
                want = self.rng.random() < self.row_rate
            elif policy == "whole":
                start = self.bit("row_valid", stream) and self.bit("row_whole", stream)
                want = self.taking[stream] or (start and self.rng.random() < 0.6)
            else:
                want = False
            ready |= int(want) << stream
        dut.row_ready.value = ready
        dut.hdr_ready.value = int(self.rng.random() < self.hdr_rate)
        dut.packet_retire.value = sum(bit << stream for stream, bit in enumerate(self.retire))

    def field(self, name, stream, width):
        return (int(getattr(self.dut, name).value) >> (stream * width)) & ((1 << width) - 1)

    def bit(self, name, stream):
        return self.field(name, stream, 1)

    def sample(self):
        dut = self.dut

        # Barrier counts: every header checked or issued before this cycle
        if int(dut.hdr_accepted_count.value) != self.accepted:
            self.fail(f"accepted count {int(dut.hdr_accepted_count.value)}, "
                      f"expected {self.accepted}")
        if int(dut.hdr_taken_count.value) != self.taken:
            self.fail(f"taken count {int(dut.hdr_taken_count.value)}, expected {self.taken}")

        # Header port in arrival order
        hdr_valid = int(dut.hdr_valid.value)
        if hdr_valid != int(bool(self.waiting_issue)):
            self.fail(f"hdr_valid {hdr_valid} with {len(self.waiting_issue)} headers waiting")
        issued = None
        if hdr_valid and int(dut.hdr_ready.value) and self.waiting_issue:
            issued = self.waiting_issue[0]
            got = (int(dut.hdr_stream.value), int(dut.hdr_group.value), int(dut.hdr_seq.value),
                   int(dut.hdr_child.value), int(dut.hdr_length.value),
                   int(dut.hdr_last_row.value))
            want = (issued.stream, issued.group, issued.seq, issued.child, issued.length,
                    issued.last_row)
            if got != want:
                self.fail(f"issued header {got}, expected {want}")

        # Row ports
        retire = [0] * STREAMS
        for stream in range(STREAMS):
            retire[stream] = self.check_rows(stream)

        # Stream ports
        beats = []
        for stream in range(STREAMS):
            valid = self.bit("s_axis_tvalid", stream)
            ready = self.bit("s_axis_tready", stream)
            beats.append(bool(valid and ready))
            self.presenting[stream] = bool(valid and not ready)
            if valid and not ready:
                self.idle_offer[stream] += 1
            else:
                self.idle_offer[stream] = 0

        # Effects of this cycle's transfers, seen from the next cycle on
        if issued is not None:
            self.waiting_issue.popleft()
            issued.issued = True
            self.taken += 1
            self.counts["issued"] += 1
        for stream in range(STREAMS):
            if beats[stream]:
                self.take_beat(stream)
        self.retire = retire

    def take_beat(self, stream):
        packet = self.offer[stream][0]
        index = self.beat_index[stream]
        if index == 0 and packet.passes:
            self.waiting_issue.append(packet)
            self.accepted += 1
            self.at_port[stream].append(packet)
            self.entry_queue[stream].extend(
                (packet, number, entry) for number, entry in enumerate(packet.expected_entries()))
        if index > 0 and packet.passes and packet.opens(index - 1):
            self.charged[stream] += 1
            if self.charged[stream] > self.credits:
                self.fail(f"stream {stream} took {self.charged[stream]} entries "
                          f"against {self.credits} credits")
        if index == packet.end_beat:
            packet.end_cycle = self.cycle
        if index == len(packet.beats) - 1:
            self.offer[stream].popleft()
            self.beat_index[stream] = 0
        else:
            self.beat_index[stream] = index + 1

    def check_rows(self, stream):
        valid = self.bit("row_valid", stream)
        whole = self.bit("row_whole", stream)
        head = self.at_port[stream][0] if self.at_port[stream] else None

        # Whole only once every beat of the head packet is in, and soon after
        ended = head is not None and head.end_cycle is not None
        if whole and not ended:
            self.fail(f"stream {stream} row_whole before the packet's last beat")
        if ended and not whole and self.cycle - head.end_cycle > WHOLE_BOUND:
            self.fail(f"stream {stream} row_whole still low {self.cycle - head.end_cycle} "
                      "cycles after the packet's last beat")
        if self.taking[stream] and not valid:
            self.fail(f"stream {stream} gap inside a whole packet")
        if not valid:
            return 0
        if head is None or not self.entry_queue[stream]:
            self.fail(f"stream {stream} row_valid with no packet queued")
            return 0
        if not head.issued:
            self.fail(f"stream {stream} rows shown before their header was issued")
        if self.bit("row_high", stream):
            self.fail(f"stream {stream} row_high at two streams")
        if not self.bit("row_ready", stream):
            return 0

        packet, number, (low, high, pad) = self.entry_queue[stream].popleft()
        last = number == packet.entries - 1
        data = self.field("row_data", stream, self.row_width)
        half = (1 << self.width) - 1
        got = (self.bit("row_last", stream), self.bit("row_pad", stream),
               self.bit("row_frame_err", stream))
        want = (int(last), int(pad), int(last and packet.shape != NORMAL))
        if got != want:
            self.fail(f"stream {stream} seq {packet.seq} entry {number}: last, pad, error {got}, "
                      f"expected {want}")
        if low is not None and (data & half) != low:
            self.fail(f"stream {stream} seq {packet.seq} entry {number}: low half differs")
        if high is not None and (data >> self.width) != high:
            self.fail(f"stream {stream} seq {packet.seq} entry {number}: high half differs")
        if last and not self.bit("row_entry_last", stream):
            self.fail(f"stream {stream} last row without row_entry_last")
        self.counts["entries"] += 1
        self.counts["pad"] += int(pad)
        if not pad:
            self.charged[stream] -= 1

        if self.row_policy[stream] == "whole" and number == 0:
            if not whole:
                self.fail(f"stream {stream} whole-packet take without row_whole")
            self.counts["whole_starts"] += 1
        if self.row_policy[stream] == "whole":
            self.taking[stream] = whole and not last
        if last:
            self.at_port[stream].popleft()
            return 1
        return 0

    async def reset_mid_packet(self):
        """Reset in mid-traffic. Everything queued is lost, and each sender
        starts its packet in progress again from the header beat."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        dut.init_done.value = 0
        dut.s_axis_tvalid.value = 0
        dut.row_ready.value = 0
        dut.hdr_ready.value = 0
        dut.packet_retire.value = 0
        for _ in range(3):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.s_axis_tready.value) != 0:
                self.fail("tready while the logic behind it is in reset or not initialized")
            await FallingEdge(dut.clk)
        dut.init_done.value = 1
        for stream in range(STREAMS):
            self.at_port[stream].clear()
            self.entry_queue[stream].clear()
            self.beat_index[stream] = 0
            self.presenting[stream] = False
            self.taking[stream] = False
            self.charged[stream] = 0
            self.retire[stream] = 0
            for packet in self.offer[stream]:
                packet.end_cycle = None
                packet.issued = False
        self.waiting_issue.clear()
        self.accepted = 0
        self.taken = 0

    async def step(self):
        await FallingEdge(self.dut.clk)
        self.drive()
        await ReadOnly()
        self.sample()
        self.cycle += 1

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=4000):
        for _ in range(limit):
            if not any(self.offer) and not any(self.entry_queue) and not self.waiting_issue:
                return
            await self.step()
        self.fail("traffic did not drain")

    def assert_clean(self, what):
        assert not self.errors, f"{what}:\n" + "\n".join(self.errors)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def random_traffic(dut):
    """Random shapes and types on both streams, rows taken at random."""
    bench = Bench(dut, 0x1A61)
    await bench.reset()
    for stream in range(STREAMS):
        bench.add_random(stream, 150)
        bench.valid_rate[stream] = 0.8
    await bench.drain(40000)
    bench.assert_clean("random traffic")
    assert bench.counts["issued"] > 200 and bench.counts["pad"] > 0


@cocotb.test()
async def whole_packets(dut):
    """Rows taken only from whole packets, in one run of cycles each."""
    bench = Bench(dut, 0x3E11)
    await bench.reset()
    bench.row_policy = ["whole"] * STREAMS
    bench.hdr_rate = 1.0
    for stream in range(STREAMS):
        bench.add_random(stream, 120)
    await bench.drain(40000)
    bench.assert_clean("whole packets")
    assert bench.counts["whole_starts"] > 200


@cocotb.test()
async def same_cycle_headers(dut):
    """Header beats taken in one cycle on both streams issue stream 0 first."""
    bench = Bench(dut, 0x5A3E)
    await bench.reset()
    bench.hdr_rate = 0.3
    for _ in range(60):
        for stream in range(STREAMS):
            dtype = bench.rng.choice((BF16, E4M3))
            bench.add(stream, NORMAL, dtype=dtype, length=bench.rng.choice((2, 64, 256)))
    await bench.drain(20000)
    bench.assert_clean("same-cycle headers")
    assert bench.counts["issued"] == 120


@cocotb.test()
async def credits_fill(dut):
    """A held row port stops each stream at exactly its entry credits."""
    bench = Bench(dut, 0xC4ED)
    await bench.reset()
    bench.row_policy = ["held"] * STREAMS
    bench.hdr_rate = 1.0
    for stream in range(STREAMS):
        for _ in range(6):
            bench.add(stream, NORMAL, dtype=bench.rng.choice((FP32, BF16, INT32)),
                      length=MAX_PAYLOAD)
        bench.add(stream, NORMAL, dtype=E4M3, length=MAX_FP8_PAYLOAD)
    await bench.run(200)
    for stream in range(STREAMS):
        if bench.idle_offer[stream] < 50:
            bench.fail(f"stream {stream} still taking beats with its rows held")
        if bench.charged[stream] != bench.credits:
            bench.fail(f"stream {stream} holds {bench.charged[stream]} entries, "
                       f"expected {bench.credits}")
    bench.row_policy = ["whole"] * STREAMS
    await bench.drain(20000)
    bench.assert_clean("credits")


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with a packet in progress on each stream, then traffic again."""
    bench = Bench(dut, 0x7E5E)
    await bench.reset()
    for stream in range(STREAMS):
        bench.add_random(stream, 40)
    resets = 0
    for _ in range(3000):
        await bench.step()
        if all(index > 1 for index in bench.beat_index) and any(bench.entry_queue):
            await bench.reset_mid_packet()
            resets += 1
            if resets == 3:
                break
    await bench.drain(20000)
    bench.assert_clean("reset in traffic")
    assert resets == 3


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


@pytest.mark.parametrize("stream_bits", [512, 1024])
def test_ingress(stream_bits):
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "unit" / f"ingress_{stream_bits}"
    rtl = root / "rtl"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[rtl / f"{name}.sv" for name in (
            "sbr_pkg", "sbr_ram_1r1w", "sbr_fifo", "sbr_ingress_rows", "sbr_ingress",
            "sbr_arrival_order")] + [here / "sbr_ingress_tb.sv"],
        hdl_toplevel="sbr_ingress_tb",
        build_dir=build,
        defines={"SBR_STREAMS": STREAMS, "SBR_STREAM_BITS": stream_bits},
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_ingress",
        hdl_toplevel="sbr_ingress_tb",
        build_dir=build,
        test_dir=here,
        results_xml=str(build / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+11"],
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 5 and failed == 0, f"{failed} of {total} tests failed"
