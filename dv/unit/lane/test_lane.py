# ============================================================================
# test_lane.py : sbr_lane sum, min, max and overwrite per data type
# ============================================================================

import random
import struct
from collections import deque
from pathlib import Path

import cocotb
import ml_dtypes
import numpy as np
import softfloatpy as sf
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

LATENCY = 4
QUIET_NAN = 0x7FC00000
SEED = 0x1A4E
OP_SUM, OP_MIN, OP_MAX = 0, 1, 2
TYPE_FP32, TYPE_BF16, TYPE_FP16, TYPE_INT32 = 0, 1, 2, 3
TYPE_FP8_E4M3, TYPE_FP8_E5M2 = 4, 5
TYPES = 6
MASK32 = 0xFFFFFFFF

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------


def is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def as_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def as_signed(bits):
    return bits - (1 << 32) if bits & 0x80000000 else bits


def float_below(x, y):
    """Numeric order of two non-NaN FP32 patterns, with -0 below +0."""
    fx, fy = as_float(x), as_float(y)
    if fx != fy:
        return fx < fy
    return (x >> 31) > (y >> 31)


def fp32_add(a, b):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    total = sf.f32_add(sf.Float32.from_bytes(a.to_bytes(4, "big")),
                       sf.Float32.from_bytes(b.to_bytes(4, "big")))
    bits = int.from_bytes(total.to_bytes(), "big")
    return QUIET_NAN if is_nan(bits) else bits


def reference_lane(opcode, dtype, overwrite, stored, operand):
    if overwrite:
        return QUIET_NAN if dtype != TYPE_INT32 and is_nan(operand) else operand
    if dtype == TYPE_INT32:
        if opcode == OP_SUM:
            return (stored + operand) & MASK32
        below = as_signed(operand) < as_signed(stored)
    else:
        if opcode == OP_SUM:
            return fp32_add(stored, operand)
        if is_nan(stored) or is_nan(operand):
            return QUIET_NAN
        below = float_below(operand, stored)
    if opcode == OP_MIN:
        return operand if below else stored
    return stored if below else operand


# ----------------------------------------------------------------------------
# Operands
# ----------------------------------------------------------------------------

FLOAT_SPECIALS = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000,
    0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000,
    0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFBFFFFF,
]
INT_SPECIALS = [
    0x00000000, 0x00000001, 0xFFFFFFFF, 0x7FFFFFFF, 0x80000000, 0x80000001,
    0x7FFFFFFE, 0x40000000, 0xC0000000,
]


def widened_fp8(byte_type):
    """Every code of an FP8 format as the lane sees it, widened to FP32 by ml-dtypes."""
    codes = np.arange(1 << 8, dtype=np.uint32).astype(np.uint8)
    wide = codes.view(byte_type).astype(np.float32).view(np.uint32)
    return [QUIET_NAN if is_nan(int(bits)) else int(bits) for bits in wide]


FP8_WIDENED = {
    TYPE_FP8_E4M3: widened_fp8(ml_dtypes.float8_e4m3fn),
    TYPE_FP8_E5M2: widened_fp8(ml_dtypes.float8_e5m2),
}

# Stored words an FP8 chunk can hold: FP8 values, sums of them and the special results
FP8_STORED = [
    0x00000000, 0x80000000, 0x3B000000, 0xBB000000, 0x43E00000, 0xC3E00000, 0x47600000,
    0xC7600000, 0x47E00000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x37800000, 0x3F800000,
]


def pick_value(rng, dtype):
    if dtype in FP8_WIDENED:
        roll = rng.random()
        if roll < 0.6:
            return rng.choice(FP8_WIDENED[dtype])
        if roll < 0.8:
            return rng.choice(FP8_STORED)
        return rng.getrandbits(1) << 31 | rng.randint(110, 145) << 23 | rng.getrandbits(23)
    roll = rng.random()
    specials = INT_SPECIALS if dtype == TYPE_INT32 else FLOAT_SPECIALS
    if roll < 0.25:
        return rng.choice(specials)
    if roll < 0.5 and dtype != TYPE_INT32:
        # nearby magnitudes, both signs
        return rng.getrandbits(1) << 31 | rng.randint(120, 135) << 23 | rng.getrandbits(23)
    if dtype == TYPE_BF16:
        return rng.getrandbits(16) << 16
    return rng.getrandbits(32)


def make_operations(rng, count):
    operations = []
    for _ in range(count):
        dtype = rng.randrange(TYPES)
        opcode = rng.randrange(3)
        overwrite = int(rng.random() < 0.1)
        stored = pick_value(rng, dtype)
        operand = pick_value(rng, dtype)
        if rng.random() < 0.05:
            operand = stored
        operations.append((opcode, dtype, overwrite, stored, operand, rng.getrandbits(1)))
    for dtype in (TYPE_FP32, TYPE_INT32):
        specials = INT_SPECIALS if dtype == TYPE_INT32 else FLOAT_SPECIALS
        for opcode in (OP_SUM, OP_MIN, OP_MAX):
            for stored in specials:
                for operand in specials:
                    operations.append((opcode, dtype, 0, stored, operand, 0))
    return operations


# ----------------------------------------------------------------------------
# Harness
# ----------------------------------------------------------------------------


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.in_valid.value = 0
    dut.opcode.value = 0
    dut.dtype.value = 0
    dut.overwrite.value = 0
    dut.stored.value = 0
    dut.operand.value = 0
    dut.poison_in.value = 0
    dut.rst_n.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_operations(dut, operations, rng, fill):
    expected = deque()
    checked = 0
    edge = 0
    index = 0
    while index < len(operations) or expected:
        await FallingEdge(dut.clk)
        if index < len(operations) and rng.random() < fill:
            opcode, dtype, overwrite, stored, operand, poison = operations[index]
            index += 1
            dut.in_valid.value = 1
            dut.opcode.value = opcode
            dut.dtype.value = dtype
            dut.overwrite.value = overwrite
            dut.stored.value = stored
            dut.operand.value = operand
            dut.poison_in.value = poison
            want = reference_lane(opcode, dtype, overwrite, stored, operand)
            expected.append((edge + LATENCY - 1, operations[index - 1], want, poison))
        else:
            dut.in_valid.value = 0
            dut.poison_in.value = rng.getrandbits(1)
            dut.stored.value = rng.getrandbits(32)
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.out_valid.value == 1:
            assert expected, f"edge {edge}: result with nothing in flight"
            due, operation, want, poison = expected.popleft()
            got = dut.result.value.to_unsigned()
            assert due == edge, f"{operation}: result at edge {edge}, due {due}"
            assert got == want, f"{operation}: got {got:08x}, expected {want:08x}"
            assert int(dut.poison_out.value) == poison, f"{operation}: poison"
            checked += 1
        else:
            assert not expected or expected[0][0] != edge, "result missing"
            assert dut.poison_out.value == 0, "poison without a result"
        edge += 1
    await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    return checked


@cocotb.test()
async def mixed_operations(dut):
    await start(dut)
    rng = random.Random(SEED)
    operations = make_operations(rng, 30000)
    checked = await run_operations(dut, operations, rng, fill=0.85)
    assert checked == len(operations)
    dut._log.info("lane operations checked: %d", checked)


@cocotb.test()
async def back_to_back_types(dut):
    """Every cycle switches type and operation, so no path can lag another."""
    await start(dut)
    rng = random.Random(SEED + 1)
    operations = []
    for index in range(6000):
        dtype = index % TYPES
        opcode = (index // TYPES) % 3
        operations.append((opcode, dtype, int(index % 7 == 0), pick_value(rng, dtype),
                           pick_value(rng, dtype), index % 2))
    checked = await run_operations(dut, operations, rng, fill=1.0)
    assert checked == len(operations)
    dut._log.info("back-to-back operations checked: %d", checked)


@cocotb.test()
async def every_fp8_operand(dut):
    """Every widened code of both FP8 formats against each stored word, for every operation."""
    await start(dut)
    rng = random.Random(SEED + 3)
    operations = []
    for dtype, operands in FP8_WIDENED.items():
        for opcode in (OP_SUM, OP_MIN, OP_MAX):
            for stored in FP8_STORED:
                for operand in operands:
                    operations.append((opcode, dtype, 0, stored, operand, 0))
        for operand in operands:
            operations.append((rng.randrange(3), dtype, 1, rng.choice(FP8_STORED), operand, 0))
    checked = await run_operations(dut, operations, rng, fill=0.9)
    assert checked == len(operations)
    dut._log.info("FP8 operations checked: %d", checked)


@cocotb.test()
async def reset_midstream(dut):
    await start(dut)
    rng = random.Random(SEED + 2)
    for _ in range(3):
        await FallingEdge(dut.clk)
        dut.in_valid.value = 1
        dut.poison_in.value = 1
    dut.rst_n.value = 0
    dut.in_valid.value = 0
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(LATENCY + 2):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert dut.out_valid.value == 0 and dut.poison_out.value == 0
    operations = make_operations(rng, 100)[:100]
    checked = await run_operations(dut, operations, rng, fill=1.0)
    assert checked == len(operations)


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


def test_lane():
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "unit" / "lane"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[
            root / "rtl" / "sbr_pkg.sv",
            root / "rtl" / "sbr_fp32_add.sv",
            root / "rtl" / "sbr_lane.sv",
        ],
        hdl_toplevel="sbr_lane",
        build_dir=build,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_lane",
        hdl_toplevel="sbr_lane",
        build_dir=build,
        test_dir=here,
        results_xml=str(build / "results.xml"),
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+11"],
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 4 and failed == 0
