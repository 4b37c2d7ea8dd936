# ============================================================================
# test_buffer.py : aggregation buffer reads, writes and ECC flags
# ============================================================================

import os
import random
import re
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

ROOT = Path(__file__).resolve().parents[3]
SEED = 0xB0F5

DATA_BITS = 32
CHECK_BITS = 7
CODE_BITS = DATA_BITS + CHECK_BITS
POISON_MASK = 0x7F
BANKS = 4
READ_LATENCY = 3
RMW_LOOP = 7
WRITE_BANK = 1
RESULT_BANKS = (2, 3)

# ----------------------------------------------------------------------------
# Reference SECDED, from the package's column table
# ----------------------------------------------------------------------------


def package_columns():
    text = (ROOT / "rtl" / "sbr_pkg.sv").read_text()
    table = re.search(r"SECDED_COLUMN\s*\[WORD_W\]\s*=\s*'\{(.*?)\};", text, re.S)
    columns = [int(code, 2) for code in re.findall(r"7'b([01]{7})", table.group(1))]
    assert len(columns) == DATA_BITS and len(set(columns)) == DATA_BITS
    return columns


COLUMNS = package_columns()


def encode(data, poison=False):
    check = 0
    for bit in range(DATA_BITS):
        if (data >> bit) & 1:
            check ^= COLUMNS[bit]
    return check ^ POISON_MASK if poison else check


def decode(data, check):
    """Returns the corrected data and the single and double error flags."""
    syndrome = encode(data) ^ check
    if syndrome == 0:
        return data, 0, 0
    if syndrome in COLUMNS:
        return data ^ (1 << COLUMNS.index(syndrome)), 1, 0
    if bin(syndrome).count("1") == 1:
        return data, 1, 0
    return data, 0, 1


def flip(code, positions):
    """Flips code bits (0 to 31 data, 32 to 38 check); others select nothing."""
    data, check = code
    for position in set(positions):
        if position < DATA_BITS:
            data ^= 1 << position
        elif position < CODE_BITS:
            check ^= 1 << (position - DATA_BITS)
    return data, check


# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------


class Buffer:
    """Drives the buffer on its bank schedule and checks every returned read
    against a model of the stored code words."""

    def __init__(self, dut):
        self.dut = dut
        self.streams = int(os.environ["BUFFER_STREAMS"])
        self.slots = int(os.environ["BUFFER_SLOTS"])
        self.row_lanes = int(os.environ["BUFFER_STREAM_BITS"]) // 16
        self.lanes = self.row_lanes * self.streams
        self.rows = 8192 // int(os.environ["BUFFER_STREAM_BITS"]) // self.streams
        self.words = {}
        self.cycle = 0
        self.rmw_ops = deque()
        self.read_ops = {"res": deque(), "rep": deque()}
        self.writes = {}
        self.expected = {}
        self.checked = {"rmw": 0, "res": 0, "rep": 0}
        self.flags_seen = {"sbe": 0, "ded": 0}
        self.high_flags = {"rmw": 0, "res": 0, "rep": 0}
        assert len(dut.rmw_rd_sbe) == self.lanes

    # Reset and clock
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        self.idle()
        dut.rst_n.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.phase.value) == 1

    def idle(self):
        dut = self.dut
        for port in ("rmw", "res", "rep"):
            getattr(dut, f"{port}_rd_valid").value = 0
            getattr(dut, f"{port}_rd_slot").value = 0
            getattr(dut, f"{port}_rd_row").value = 0
            getattr(dut, f"{port}_rd_low_only").value = 0
        dut.rmw_wr_valid.value = 0
        dut.rmw_wr_slot.value = 0
        dut.rmw_wr_row.value = 0
        dut.rmw_wr_data.value = 0
        dut.rmw_wr_poison.value = 0
        dut.inject_arm.value = 0
        dut.inject_two_bits.value = 0
        dut.inject_bit_a.value = 0
        dut.inject_bit_b.value = 0
        dut.inject_lane.value = 0

    # Requests
    def rmw(self, slot, row, data=None, poison=0, inject=None):
        """RMW read of a datapath row; with data, its write RMW_LOOP cycles later."""
        self.rmw_ops.append((slot, row, data, poison, inject))

    def read(self, port, slot, row, low_only=False):
        assert not low_only or self.streams > 1
        self.read_ops[port].append((slot, row, low_only))

    def expect(self, port, slot, row, low_only):
        """Return cycle, and the data and flags of the read of (slot, row), which
        are None for a word never written."""
        due = self.cycle + READ_LATENCY
        assert (port, due) not in self.expected
        if (slot, row) not in self.words:
            return due, None
        data = []
        sbe = 0
        ded = 0
        for lane, code in enumerate(self.words[(slot, row)]):
            word, single, double = decode(*code)
            data.append(word)
            if low_only and lane >= self.row_lanes:
                continue
            sbe |= single << lane
            ded |= double << lane
        return due, (slot, row, low_only, data, sbe, ded)

    # One cycle: check what returns, then drive the next requests
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.check_returns()
        self.idle()
        phase = int(dut.phase.value)

        # RMW read at bank phase, in order
        if self.rmw_ops and self.rmw_ops[0][1] % BANKS == phase:
            slot, row, data, poison, inject = self.rmw_ops.popleft()
            dut.rmw_rd_valid.value = 1
            dut.rmw_rd_slot.value = slot
            dut.rmw_rd_row.value = row
            due, want = self.expect("rmw", slot, row, False)
            self.expected[("rmw", due)] = want
            if data is not None:
                self.writes[self.cycle + RMW_LOOP] = (slot, row, data, poison, inject)

        # RMW write, which lands on bank phase + 1
        write = self.writes.pop(self.cycle, None)
        if write is not None:
            slot, row, data, poison, inject = write
            assert row % BANKS == (phase + WRITE_BANK) % BANKS
            dut.rmw_wr_valid.value = 1
            dut.rmw_wr_slot.value = slot
            dut.rmw_wr_row.value = row
            dut.rmw_wr_data.value = sum(word << (lane * DATA_BITS) for lane, word in enumerate(data))
            dut.rmw_wr_poison.value = poison
            codes = [(word, encode(word, (poison >> lane) & 1)) for lane, word in enumerate(data)]
            if inject is not None:
                lane, positions = inject
                dut.inject_arm.value = 1
                dut.inject_lane.value = lane
                dut.inject_bit_a.value = positions[0]
                dut.inject_bit_b.value = positions[-1]
                dut.inject_two_bits.value = int(len(positions) > 1)
                if lane < self.lanes:
                    codes[lane] = flip(codes[lane], positions)
            self.words[(slot, row)] = codes

        # Builder and replay reads share banks phase + 2 and phase + 3
        free = [(phase + offset) % BANKS for offset in RESULT_BANKS]
        for port in ("res", "rep"):
            queue = self.read_ops[port]
            if queue and queue[0][1] % BANKS in free:
                slot, row, low_only = queue.popleft()
                free.remove(row % BANKS)
                getattr(dut, f"{port}_rd_valid").value = 1
                getattr(dut, f"{port}_rd_slot").value = slot
                getattr(dut, f"{port}_rd_row").value = row
                getattr(dut, f"{port}_rd_low_only").value = int(low_only)
                due, want = self.expect(port, slot, row, low_only)
                self.expected[(port, due)] = want

        # Injection is taken by the write it rides on
        await Timer(1, unit="ps")
        armed = write is not None and write[4] is not None
        assert int(dut.inject_used.value) == int(armed), f"cycle {self.cycle}: inject_used"
        self.cycle += 1

    def check_returns(self):
        dut = self.dut
        for port in ("rmw", "res", "rep"):
            sbe = getattr(dut, f"{port}_rd_sbe").value.to_unsigned()
            ded = getattr(dut, f"{port}_rd_ded").value.to_unsigned()
            key = (port, self.cycle)
            if key not in self.expected:
                assert sbe == 0 and ded == 0, f"{port} flags with no read at cycle {self.cycle}"
                continue
            want = self.expected.pop(key)
            if want is None:
                continue
            slot, row, low_only, data, want_sbe, want_ded = want
            where = f"{port} slot {slot} row {row}{' low only' if low_only else ''}"
            assert sbe == want_sbe, f"{where}: sbe {sbe:x}, expected {want_sbe:x}"
            assert ded == want_ded, f"{where}: ded {ded:x}, expected {want_ded:x}"
            word = getattr(dut, f"{port}_rd_data").value.to_unsigned()
            for lane in range(self.lanes):
                if low_only and lane >= self.row_lanes:
                    continue
                got = (word >> (lane * DATA_BITS)) & 0xFFFFFFFF
                assert got == data[lane], f"{where} lane {lane}: {got:08x}, expected {data[lane]:08x}"
            self.checked[port] += 1
            self.flags_seen["sbe"] += bin(sbe).count("1")
            self.flags_seen["ded"] += bin(ded).count("1")
            self.high_flags[port] += bin((sbe | ded) >> self.row_lanes).count("1")

    async def drain(self):
        while (
            self.rmw_ops
            or self.writes
            or self.read_ops["res"]
            or self.read_ops["rep"]
            or self.expected
        ):
            await self.step()
        for _ in range(4):
            await self.step()

    def random_row(self, rng):
        return [rng.getrandbits(DATA_BITS) for _ in range(self.lanes)]


def slots_under_test(bench, rng, count):
    picks = {0, bench.slots - 1}
    while len(picks) < count:
        picks.add(rng.randrange(bench.slots))
    return sorted(picks)


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


@cocotb.test()
async def rows_on_every_port(dut):
    """Every datapath row of several slots written and read back on every port."""
    bench = Buffer(dut)
    await bench.start()
    rng = random.Random(SEED)
    slots = slots_under_test(bench, rng, 6)
    for slot in slots:
        for row in range(bench.rows):
            bench.rmw(slot, row, bench.random_row(rng))
    await bench.drain()
    for slot in slots:
        for row in range(bench.rows):
            bench.rmw(slot, row)
            bench.read("res", slot, row)
            bench.read("rep", slot, bench.rows - 1 - row)
    await bench.drain()
    total = len(slots) * bench.rows
    assert bench.checked == {"rmw": total, "res": total, "rep": total}, bench.checked
    assert bench.flags_seen == {"sbe": 0, "ded": 0}
    dut._log.info("rows checked on each port: %d (%d lanes)", total, bench.lanes)


@cocotb.test()
async def back_to_back_traffic(dut):
    """Random RMW, builder and replay traffic with rows rewritten four cycles apart."""
    bench = Buffer(dut)
    await bench.start()
    rng = random.Random(SEED + 1)
    slots = slots_under_test(bench, rng, 3)
    for slot in slots:
        for row in range(bench.rows):
            bench.rmw(slot, row, bench.random_row(rng))
    for _ in range(400):
        slot = rng.choice(slots)
        row = rng.randrange(bench.rows)
        bench.rmw(slot, row, bench.random_row(rng) if rng.random() < 0.7 else None)
        low_only = bench.streams > 1 and rng.random() < 0.3
        bench.read(rng.choice(("res", "rep")), slot, rng.randrange(bench.rows), low_only)
    # One row rewritten by packets in consecutive four-cycle slots
    for _ in range(6):
        bench.rmw(slots[0], 0, bench.random_row(rng))
    await bench.drain()
    assert bench.checked["rmw"] >= 400 and bench.checked["res"] + bench.checked["rep"] >= 300
    dut._log.info("reads checked: %s", bench.checked)


@cocotb.test()
async def injected_errors(dut):
    """Single and double errors through the injection input, on every port."""
    bench = Buffer(dut)
    await bench.start()
    rng = random.Random(SEED + 2)
    lanes = sorted({0, bench.row_lanes - 1, bench.row_lanes, bench.lanes - 1})
    lanes = [lane for lane in lanes if lane < bench.lanes]
    cases = [
        [0],
        [31],
        [32],
        [38],
        [5, 5],
        [3, 17],
        [0, 38],
        [33, 36],
        [39],
        [63, 63],
    ]
    placed = []
    row = 0
    slot = bench.slots // 2
    for lane in lanes:
        for positions in cases:
            bench.rmw(slot, row, bench.random_row(rng), inject=(lane, positions))
            placed.append((slot, row))
            row = (row + 1) % bench.rows
            slot += row == 0
    # An injection aimed past the last lane hits nothing
    bench.rmw(slot, row, bench.random_row(rng), inject=(63, [1, 2]) if bench.lanes < 64 else None)
    placed.append((slot, row))
    await bench.drain()
    for index, (slot, row) in enumerate(placed):
        bench.rmw(slot, row)
        bench.read(("res", "rep")[index % 2], slot, row)
        bench.read(("rep", "res")[index % 2], slot, row)
    await bench.drain()
    assert bench.checked["rmw"] == len(placed)
    singles = sum(1 for case in cases if len(set(case)) == 1 and case[0] < CODE_BITS)
    doubles = sum(1 for case in cases if len(set(case)) == 2)
    assert bench.flags_seen == {"sbe": 3 * singles * len(lanes), "ded": 3 * doubles * len(lanes)}
    dut._log.info("injections checked: %d lanes x %d cases", len(lanes), len(cases))


@cocotb.test()
async def poisoned_lanes(dut):
    """A poisoned lane reads as uncorrectable on every port; its neighbours stay clean."""
    bench = Buffer(dut)
    await bench.start()
    rng = random.Random(SEED + 3)
    rows = []
    for row in range(bench.rows):
        poison = rng.getrandbits(bench.lanes) & rng.getrandbits(bench.lanes)
        bench.rmw(1, row, bench.random_row(rng), poison=poison)
        rows.append(bin(poison).count("1"))
    await bench.drain()
    for row in range(bench.rows):
        bench.rmw(1, row)
        bench.read("res", 1, row)
        bench.read("rep", 1, row)
    await bench.drain()
    assert bench.flags_seen == {"sbe": 0, "ded": 3 * sum(rows)}
    dut._log.info("poisoned lanes checked: %d", sum(rows))


@cocotb.test()
async def low_only_reads(dut):
    """A low-only read reports no error on the high row, whole reads still do."""
    bench = Buffer(dut)
    await bench.start()
    assert bench.streams > 1
    rng = random.Random(SEED + 4)
    high = bench.row_lanes
    placed = []
    for row in range(bench.rows):
        lane_low = rng.randrange(high)
        lane_high = rng.randrange(high, bench.lanes)
        positions = [rng.randrange(CODE_BITS)] if row % 2 else rng.sample(range(CODE_BITS), 2)
        bench.rmw(2, row, bench.random_row(rng), poison=1 << lane_low, inject=(lane_high, positions))
        placed.append(row)
    await bench.drain()
    for row in placed:
        bench.rmw(2, row)
        bench.read("res", 2, row, low_only=True)
        bench.read("rep", 2, row, low_only=True)
    await bench.drain()
    # Whole RMW reads flag the injected high lane of every row, the low-only
    # reads none. Every read flags its poisoned low lane.
    assert bench.checked == {"rmw": bench.rows, "res": bench.rows, "rep": bench.rows}
    assert bench.high_flags == {"rmw": bench.rows, "res": 0, "rep": 0}, bench.high_flags
    doubles_high = sum(1 for row in placed if row % 2 == 0)
    assert bench.flags_seen["ded"] == 3 * bench.rows + doubles_high
    dut._log.info("low-only reads checked: %d rows on two ports", bench.rows)


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------

WHOLE_TESTS = ["rows_on_every_port", "back_to_back_traffic", "injected_errors", "poisoned_lanes"]


def run_buffer(name, streams, stream_bits, slots, tests, macros=False):
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    build = ROOT / "build" / "unit" / name
    sources = [
        ROOT / "rtl" / "sbr_pkg.sv",
        ROOT / "rtl" / "sbr_ram_1p.sv",
        ROOT / "rtl" / "sbr_secded_enc.sv",
        ROOT / "rtl" / "sbr_secded_dec.sv",
        ROOT / "rtl" / "sbr_agg_buffer.sv",
        here / "sbr_agg_buffer_tb.sv",
    ]
    defines = {"SBR_STREAMS": streams, "SBR_STREAM_BITS": stream_bits, "SBR_SLOTS": slots}
    build_args = ["--assert"]
    if macros:
        sources[2:2] = [ROOT / "rtl" / "sbr_macro_1p.sv", ROOT / "syn" / "macros_sim.sv"]
        defines["SBR_ASAP7_MACROS"] = 1
        build_args += ["-Wno-MULTIDRIVEN", "-Wno-WIDTHEXPAND"]
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=sources,
        hdl_toplevel="sbr_agg_buffer_tb",
        build_dir=build,
        defines=defines,
        build_args=build_args,
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_buffer",
        hdl_toplevel="sbr_agg_buffer_tb",
        build_dir=build,
        test_dir=here,
        testcase=tests,
        extra_env={
            "BUFFER_STREAMS": str(streams),
            "BUFFER_STREAM_BITS": str(stream_bits),
            "BUFFER_SLOTS": str(slots),
        },
        results_xml=str(build / "results.xml"),
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == len(tests) and failed == 0


def test_buffer_one_stream():
    run_buffer("buffer_one_stream", 1, 512, 1024, WHOLE_TESTS)


def test_buffer_two_streams():
    run_buffer("buffer_two_streams", 2, 512, 64, WHOLE_TESTS + ["low_only_reads"])


def test_buffer_two_streams_macros():
    """Banks on the macro models, two macros deep, so the depth select is read."""
    run_buffer("buffer_two_streams_macros", 2, 512, 256, WHOLE_TESTS + ["low_only_reads"], True)
