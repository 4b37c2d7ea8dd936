# ============================================================================
# test_builder.py : result builder and two egress streams against a model
# ============================================================================

import os
import random
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from sbr_model import arith  # noqa: E402
from sbr_model.packet import Header  # noqa: E402

SLOTS = 64
STREAM_BITS = int(os.environ.get("SBR_BENCH_STREAM_BITS", "1024"))
STREAMS = 2
BEAT_BYTES = STREAM_BITS // 8
LANES = STREAM_BITS // 16
ROWS = 8192 // STREAM_BITS
DP_LANES = LANES * STREAMS
DP_ROWS = ROWS // STREAMS
PACKET_BUFFERS = 5
READ_LATENCY = 3
MASK32 = 0xFFFFFFFF

# Packet kinds and notification reasons of the interface specification
KIND_UP_PARTIAL, KIND_DOWN_RESULT, KIND_COPY, KIND_NOTIFY = 0, 2, 3, 4
REASON_TIMEOUT, REASON_POISON, REASON_FRAMING = 1, 2, 3
DTYPES = (arith.DT_FP32, arith.DT_BF16, arith.DT_FP16, arith.DT_INT32,
          arith.DT_FP8_E4M3, arith.DT_FP8_E5M2)

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------


def row_lane(dtype, element):
    """Buffer row and lane of a chunk element (lane mapping of the payload)."""
    per_row = LANES // 2 if arith.ELEMENT_BYTES[dtype] == 4 else LANES
    return element // per_row, element % per_row


def stream_rows(dtype, length):
    if arith.is_fp8(dtype):
        return -(-length // LANES)
    return -(-length // BEAT_BYTES)


def tuser_of(mcast, dest, length):
    return (mcast << 27) | (dest << 11) | length


def split_beats(payload, length):
    """Payload bytes to (tdata, tkeep) beats, bytes past the length zero."""
    beats = []
    for start in range(0, length, BEAT_BYTES):
        chunk = payload[start:min(start + BEAT_BYTES, length)]
        data = int.from_bytes(chunk, "little")
        keep = (1 << len(chunk)) - 1
        beats.append((data, keep))
    return beats


@dataclass
class Result:
    slot: int
    kind: int
    group: int
    epoch: int
    seq: int
    dtype: int
    length: int
    mcast: int
    dest: int
    child: int
    words: list = field(default_factory=list)

    def header(self):
        return Header(opcode=0, dtype=self.dtype,
                      result=int(self.kind in (KIND_DOWN_RESULT, KIND_COPY)),
                      retransmit=int(self.kind == KIND_COPY), group=self.group,
                      epoch=self.epoch, seq=self.seq, child=self.child).to_int()

    def beats(self):
        payload = arith.result_payload(self.dtype, self.words)
        full = (1 << BEAT_BYTES) - 1
        return [(self.header(), full)] + split_beats(payload, self.length)

    def tuser(self):
        return tuser_of(self.mcast, self.dest, self.length)


@dataclass
class Notice:
    group: int
    epoch: int
    seq: int
    child: int
    status: int
    mcast: int
    dest: int

    def beats(self):
        hdr = Header(notify=1, group=self.group, epoch=self.epoch, seq=self.seq,
                     child=self.child, status=self.status).to_int()
        return [(hdr, (1 << BEAT_BYTES) - 1)]

    def tuser(self):
        return tuser_of(self.mcast, self.dest, 0)


def random_word(rng, dtype):
    if dtype == arith.DT_INT32:
        return rng.getrandbits(32)
    pick = rng.random()
    if pick < 0.05:
        return rng.choice((0x7F800000, 0xFF800000, 0x7FC00000, 0x80000000, 0x00000001))
    if pick < 0.5:
        # values near the formats' ranges, so rounding and overflow both occur
        sign = rng.getrandbits(1) << 31
        exponent = rng.randint(100, 154) << 23
        return sign | exponent | rng.getrandbits(23)
    return rng.getrandbits(32)


def random_length(rng, dtype):
    size = arith.ELEMENT_BYTES[dtype]
    limit = 512 if arith.is_fp8(dtype) else 1024
    pick = rng.random()
    if pick < 0.2:
        return limit
    if pick < 0.35:
        return size
    if pick < 0.5:
        # one stream row, an odd row count at two streams
        return rng.choice((LANES, BEAT_BYTES, 3 * BEAT_BYTES, 5 * LANES))
    return size * rng.randint(1, limit // size)


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.slots = {}              # slot -> rows of DP_LANES words
        self.reads = []              # requests by cycle, oldest first
        self.free_slots = list(range(SLOTS))
        self.rng.shuffle(self.free_slots)
        self.pending = []            # results waiting for their pend cycle
        self.expected = {}           # (group, seq, notify) -> Result or Notice
        self.in_flight = {}          # slot -> Result, from pend to sent op
        self.sent_owed = {}          # slot -> cycle of its last beat
        self.notices = []            # notifications waiting for notify_ready
        self.copies = []             # copies of sent results waiting for copy_ready
        self.copy_prob = 0.0
        self.copies_done = 0
        self.results_sent = {}
        self.beats = [[] for _ in range(STREAMS)]
        self.done = []               # (stream, item, cycle of the last beat)
        self.errors = []
        self.ready_prob = [1.0] * STREAMS
        self.hold = [False] * STREAMS
        self.sent_prob = 1.0
        self.credits = 0
        self.notices_taken = 0
        self.events = [0] * STREAMS
        self.most_buffers = 0
        self.both_busy = 0
        self.low_only_reads = 0
        self.next_seq = 1

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.weights.value = 0x010101
        for name in ("pend_valid", "pend_slot", "pend_kind", "pend_group", "pend_epoch",
                     "pend_seq", "pend_opcode", "pend_dtype", "pend_length", "pend_mcast",
                     "pend_dest", "pend_child", "notify_valid", "notify_group",
                     "notify_epoch", "notify_seq", "notify_child", "notify_status",
                     "notify_mcast", "notify_dest", "copy_valid", "copy_slot", "copy_group",
                     "copy_epoch", "copy_seq", "copy_dtype", "copy_length", "copy_dest",
                     "copy_child", "sent_ready", "rd_data", "rd_sbe",
                     "rd_ded", "m_axis_tready"):
            getattr(dut, name).value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())

    # Requests -------------------------------------------------------------

    def add_result(self, dtype=None, length=None):
        rng = self.rng
        dtype = rng.choice(DTYPES) if dtype is None else dtype
        length = random_length(rng, dtype) if length is None else length
        count = length // arith.ELEMENT_BYTES[dtype]
        kind = rng.choice((KIND_UP_PARTIAL, KIND_DOWN_RESULT))
        result = Result(slot=-1, kind=kind, group=rng.randrange(16), epoch=rng.getrandbits(16),
                        seq=self.next_seq, dtype=dtype, length=length,
                        mcast=int(kind == KIND_DOWN_RESULT), dest=rng.getrandbits(8),
                        child=rng.randrange(64) if kind == KIND_UP_PARTIAL else 0,
                        words=[random_word(rng, dtype) for _ in range(count)])
        self.next_seq += 1
        self.pending.append(result)
        self.expected[(result.group, result.seq, 0)] = result

    def add_notice(self):
        rng = self.rng
        notice = Notice(group=rng.randrange(16), epoch=rng.getrandbits(16), seq=self.next_seq,
                        child=0, status=rng.choice((REASON_TIMEOUT, REASON_POISON,
                                                    REASON_FRAMING)),
                        mcast=1, dest=rng.getrandbits(16))
        self.next_seq += 1
        self.notices.append(notice)
        self.expected[(notice.group, notice.seq, 1)] = notice

    def store(self, result):
        """Slot words in the buffer's double rows; unused lanes keep old contents."""
        rows = self.slots.setdefault(
            result.slot, [[self.rng.getrandbits(32) for _ in range(DP_LANES)]
                          for _ in range(DP_ROWS)])
        for element, word in enumerate(result.words):
            row, lane = row_lane(result.dtype, element)
            rows[row // STREAMS][(row % STREAMS) * LANES + lane] = word

    # Cycle ----------------------------------------------------------------

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.drive()
            await Timer(1, unit="ns")
            self.observe()

    def drive(self):
        dut = self.dut
        rng = self.rng

        # buffer read port with its latency
        self.reads.append((int(dut.rd_valid.value), int(dut.rd_slot.value),
                           int(dut.rd_row.value), int(dut.rd_low_only.value)))
        data, sbe, ded = 0, 0, 0
        if len(self.reads) > READ_LATENCY:
            valid, slot, row, low_only = self.reads.pop(0)
            if valid:
                result = self.in_flight.get(slot)
                rows = stream_rows(result.dtype, result.length) if result else 0
                want = int(rows % 2 == 1 and row == (rows - 1) // STREAMS)
                if result is None or low_only != want:
                    self.errors.append(f"cycle {self.cycle}: read of slot {slot} row {row} "
                                       f"with low-only {low_only}")
                words = self.slots[slot][row]
                data = sum(word << (32 * lane) for lane, word in enumerate(words))
                if low_only:
                    # flags on the unused high row must be ignored
                    self.low_only_reads += 1
                    high = ((1 << LANES) - 1) << LANES
                    sbe = rng.getrandbits(DP_LANES) & high
                    ded = rng.getrandbits(DP_LANES) & high & ~sbe
        dut.rd_data.value = data
        dut.rd_sbe.value = sbe
        dut.rd_ded.value = ded

        # one completed result per cycle at most
        dut.pend_valid.value = 0
        if self.pending and self.free_slots and rng.random() < 0.5:
            result = self.pending.pop(0)
            result.slot = self.free_slots.pop(0)
            self.store(result)
            self.in_flight[result.slot] = result
            dut.pend_valid.value = 1
            dut.pend_slot.value = result.slot
            dut.pend_kind.value = result.kind
            dut.pend_group.value = result.group
            dut.pend_epoch.value = result.epoch
            dut.pend_seq.value = result.seq
            dut.pend_opcode.value = 0
            dut.pend_dtype.value = result.dtype
            dut.pend_length.value = result.length
            dut.pend_mcast.value = result.mcast
            dut.pend_dest.value = result.dest
            dut.pend_child.value = result.child

        dut.copy_valid.value = int(bool(self.copies))
        if self.copies:
            copy = self.copies[0]
            dut.copy_slot.value = copy.slot
            dut.copy_group.value = copy.group
            dut.copy_epoch.value = copy.epoch
            dut.copy_seq.value = copy.seq
            dut.copy_dtype.value = copy.dtype
            dut.copy_length.value = copy.length
            dut.copy_dest.value = copy.dest
            dut.copy_child.value = copy.child

        dut.notify_valid.value = int(bool(self.notices))
        if self.notices:
            notice = self.notices[0]
            dut.notify_group.value = notice.group
            dut.notify_epoch.value = notice.epoch
            dut.notify_seq.value = notice.seq
            dut.notify_child.value = notice.child
            dut.notify_status.value = notice.status
            dut.notify_mcast.value = notice.mcast
            dut.notify_dest.value = notice.dest

        ready = 0
        for stream in range(STREAMS):
            if not self.hold[stream] and rng.random() < self.ready_prob[stream]:
                ready |= 1 << stream
        dut.m_axis_tready.value = ready
        dut.sent_ready.value = int(rng.random() < self.sent_prob)

    def observe(self):
        dut = self.dut
        if int(dut.poison_valid.value) or int(dut.bld_notify_valid.value) or \
                int(dut.bld_evt_valid.value):
            self.errors.append(f"cycle {self.cycle}: builder error output raised")
        if self.copies and int(dut.copy_ready.value):
            copy = self.copies.pop(0)
            self.in_flight[copy.slot] = copy
            self.expected[(copy.group, copy.seq, 0)] = copy
        if self.notices and int(dut.notify_ready.value):
            self.notices.pop(0)
            self.notices_taken += 1
        self.credits += int(dut.notify_credit.value)
        self.most_buffers = max(self.most_buffers, int(dut.buffers_in_use.value))

        valid = int(dut.m_axis_tvalid.value)
        ready = int(dut.m_axis_tready.value)
        last = int(dut.m_axis_tlast.value)
        data = int(dut.m_axis_tdata.value)
        keep = int(dut.m_axis_tkeep.value)
        user = int(dut.m_axis_tuser.value)
        evt_valid = int(dut.evt_valid.value)
        evt_stream = int(dut.evt_stream.value)
        taken = 0
        for stream in range(STREAMS):
            if (evt_valid >> stream) & 1:
                self.events[stream] += 1
                if (evt_stream >> stream) & 1 != stream:
                    self.errors.append(f"cycle {self.cycle}: egress event of stream "
                                       f"{stream} names another stream")
            if not ((valid >> stream) & 1 and (ready >> stream) & 1):
                continue
            taken += 1
            beat = ((data >> (STREAM_BITS * stream)) & ((1 << STREAM_BITS) - 1),
                    (keep >> (BEAT_BYTES * stream)) & ((1 << BEAT_BYTES) - 1),
                    (user >> (28 * stream)) & ((1 << 28) - 1))
            self.beats[stream].append(beat)
            if (last >> stream) & 1:
                self.finish(stream, self.beats[stream])
                self.beats[stream] = []
        if taken == STREAMS:
            self.both_busy += 1

        if int(dut.sent_valid.value) and int(dut.sent_ready.value):
            slot = int(dut.sent_slot.value)
            if slot not in self.sent_owed:
                self.errors.append(f"cycle {self.cycle}: sent op for slot {slot} before "
                                   "its last beat, or twice")
            else:
                del self.sent_owed[slot]
                result = self.results_sent.pop(slot)
                if self.rng.random() < self.copy_prob:
                    # a unicast copy of the held result to one child's port
                    self.copies.append(replace(result, kind=KIND_COPY, mcast=0,
                                               dest=self.rng.getrandbits(8),
                                               child=self.rng.randrange(64)))
                else:
                    self.free_slots.append(slot)

    def finish(self, stream, beats):
        hdr = Header.from_int(beats[0][0] & ((1 << 128) - 1))
        key = (hdr.group, hdr.seq, hdr.notify)
        item = self.expected.pop(key, None)
        if item is None:
            self.errors.append(f"cycle {self.cycle}: stream {stream} sent an unknown or "
                               f"repeated packet {key}")
            return
        want = item.beats()
        got = [(data, keep) for data, keep, _ in beats]
        if got != want:
            for index, (a, b) in enumerate(zip(got, want)):
                if a != b:
                    self.errors.append(f"packet {key} beat {index}: data or keep differ")
                    break
            if len(got) != len(want):
                self.errors.append(f"packet {key}: {len(got)} beats, expected {len(want)}")
        if any(user != item.tuser() for _, _, user in beats):
            self.errors.append(f"packet {key}: tuser differs")
        if isinstance(item, Result) and item.kind == KIND_COPY:
            self.in_flight.pop(item.slot)
            self.free_slots.append(item.slot)
            self.copies_done += 1
        elif isinstance(item, Result):
            self.in_flight.pop(item.slot)
            self.sent_owed[item.slot] = self.cycle
            self.results_sent[item.slot] = item
        self.done.append((stream, item, self.cycle))

    async def drain(self, limit):
        for _ in range(limit):
            if not (self.pending or self.notices or self.copies or self.in_flight or
                    self.sent_owed):
                break
            await FallingEdge(self.dut.clk)
        await self.settle()

    async def settle(self):
        for _ in range(20):
            await FallingEdge(self.dut.clk)

    def check(self, what):
        assert not self.errors, f"{what}: " + "; ".join(self.errors[:5])
        assert not (self.pending or self.notices or self.copies), \
            f"{what}: requests left unsent"
        assert not self.in_flight, f"{what}: results never sent: {sorted(self.in_flight)}"
        assert not self.sent_owed, f"{what}: sent ops missing for {sorted(self.sent_owed)}"
        assert not self.expected, f"{what}: {len(self.expected)} packets never seen"
        assert self.credits == self.notices_taken, \
            f"{what}: {self.credits} notification credits for {self.notices_taken} notices"
        per_stream = [sum(1 for s, _, _ in self.done if s == stream) for stream in range(STREAMS)]
        assert self.events == per_stream, \
            f"{what}: egress events {self.events} for packets {per_stream}"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def test_mixed_traffic(dut):
    """Results of every type and length with copies and notifications, both streams stalling."""
    bench = Bench(dut, 0xB1D0)
    await bench.start()
    bench.ready_prob = [0.7, 0.6]
    bench.sent_prob = 0.5
    bench.copy_prob = 0.3
    for index in range(240):
        bench.add_result()
        if index % 6 == 0:
            bench.add_notice()
    await bench.drain(40000)
    bench.check("mixed traffic")
    streams = {stream for stream, _, _ in bench.done}
    assert streams == {0, 1}, f"packets left on streams {streams} only"
    assert bench.low_only_reads > 0, "no odd packet read its last double row alone"
    assert bench.both_busy > 0, "the two streams never carried beats in one cycle"
    assert bench.copies_done > 20, f"only {bench.copies_done} copies sent"


@cocotb.test()
async def test_full_rate(dut):
    """1 KiB BF16 results with both streams ready: both carry packets side by side."""
    bench = Bench(dut, 0xB1D1)
    await bench.start()
    for _ in range(64):
        bench.add_result(dtype=arith.DT_BF16, length=1024)
    await bench.drain(20000)
    bench.check("full rate")
    per_stream = [sum(1 for s, _, _ in bench.done if s == stream) for stream in range(STREAMS)]
    assert min(per_stream) >= 16, f"packets per stream {per_stream}"
    beats = 1 + 1024 // BEAT_BYTES
    assert bench.both_busy > 64 * beats // 4, \
        f"both streams busy in only {bench.both_busy} cycles"


async def held_stream(dut, held, seed):
    """One stream held for a long time: the other keeps sending every later packet."""
    other = 1 - held
    bench = Bench(dut, seed)
    await bench.start()
    hold_cycles = 3000
    bench.hold = [stream == held for stream in range(STREAMS)]
    for index in range(80):
        bench.add_result()
        if index % 8 == 0:
            bench.add_notice()
    start = bench.cycle
    while bench.cycle - start < hold_cycles:
        await FallingEdge(dut.clk)
    during = [(stream, item) for stream, item, cycle in bench.done]
    stuck = len(bench.expected)
    assert all(stream == other for stream, _ in during), "a packet left on the held stream"
    # At most the packet bound to the held stream before it was held waits for it
    assert stuck <= 1, f"{stuck} packets still waiting while stream {other} was free"
    assert len(during) >= 80, f"only {len(during)} packets left stream {other} during the hold"
    bench.hold = [False] * STREAMS
    await bench.drain(5000)
    bench.check(f"stream {held} held")
    return bench


@cocotb.test()
async def test_held_stream(dut):
    """Stream 1 held from the start: no packet is bound to it while stream 0 is free."""
    bench = await held_stream(dut, 1, 0xB1D2)
    assert all(stream == 0 for stream, _, _ in bench.done), "a packet was bound to the held stream"


@cocotb.test()
async def test_held_first_stream(dut):
    """Stream 0 held while idle: no packet is bound to it ahead of the open stream."""
    await held_stream(dut, 0, 0xB1D5)


@cocotb.test()
async def test_buffer_pool(dut):
    """Both streams held: five packet buffers fill, then everything leaves once."""
    bench = Bench(dut, 0xB1D3)
    await bench.start()
    bench.hold = [True, True]
    for _ in range(12):
        bench.add_result(dtype=arith.DT_FP16)
    for _ in range(400):
        await FallingEdge(dut.clk)
    assert bench.most_buffers == PACKET_BUFFERS, \
        f"at most {bench.most_buffers} packet buffers in use"
    assert not bench.done, "a packet left a held stream"
    bench.hold = [False, False]
    bench.ready_prob = [0.5, 0.5]
    await bench.drain(10000)
    bench.check("buffer pool")


@cocotb.test()
async def test_fp8_rows(dut):
    """FP8 results of every row count, one beat per double row."""
    bench = Bench(dut, 0xB1D4)
    await bench.start()
    bench.ready_prob = [0.8, 0.8]
    for dtype in (arith.DT_FP8_E4M3, arith.DT_FP8_E5M2):
        for rows in range(1, 512 // LANES + 1):
            for extra in (0, 1, LANES - 1):
                length = min(512, (rows - 1) * LANES + 1 + extra)
                bench.add_result(dtype=dtype, length=length)
    await bench.drain(20000)
    bench.check("fp8 rows")


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


def test_builder():
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    rtl = root / "rtl"
    for stream_bits in (1024, 512):
        build = root / "build" / "unit" / f"builder_{stream_bits}"
        sim = cocotb_runner.get_runner("verilator")
        sim.build(
            sources=[rtl / f"{name}.sv" for name in (
                "sbr_pkg", "sbr_ram_1r1w", "sbr_fifo", "sbr_narrow", "sbr_result_pick",
                "sbr_packet_buffer", "sbr_result_pool", "sbr_result_errors", "sbr_result_pack",
                "sbr_result_start", "sbr_result_builder", "sbr_egress_stream",
                "sbr_egress_sched")] + [here / "sbr_builder_tb.sv"],
            hdl_toplevel="sbr_builder_tb",
            build_dir=build,
            defines={"SBR_SLOTS": SLOTS, "SBR_STREAM_BITS": stream_bits,
                     "SBR_STREAMS": STREAMS},
            build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
            timescale=("1ns", "1ps"),
        )
        results = sim.test(
            test_module="test_builder",
            hdl_toplevel="sbr_builder_tb",
            build_dir=build,
            test_dir=here,
            results_xml=str(build / "results.xml"),
            extra_env={"SBR_BENCH_STREAM_BITS": str(stream_bits)},
            plusargs=["+verilator+rand+reset+2", "+verilator+seed+37"],
        )
        total, failed = cocotb_runner.get_results(results)
        assert total == 6 and failed == 0, f"{stream_bits} bits: {failed} of {total} failed"
