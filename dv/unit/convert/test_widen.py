# ============================================================================
# test_widen.py : sbr_widen against NumPy, SoftFloat and ml-dtypes
# ============================================================================

import math
import random
import struct
from pathlib import Path

import cocotb
import ml_dtypes
import numpy as np
import softfloatpy as sf
from cocotb.triggers import Timer

SEED = 0x3D16
TYPE_FP32 = 0
TYPE_BF16 = 1
TYPE_FP16 = 2
TYPE_INT32 = 3
TYPE_FP8_E4M3 = 4
TYPE_FP8_E5M2 = 5
QUIET_NAN = 0x7FC00000

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------


def as_float(bits):
    return struct.unpack("<f", struct.pack("<I", bits))[0]


def canonical(bits):
    is_nan = (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0
    return QUIET_NAN if is_nan else bits


def widen_all(dtype):
    """FP32 bits of every 16-bit pattern of the type."""
    patterns = np.arange(1 << 16, dtype=np.uint32).astype(np.uint16)
    half_type = ml_dtypes.bfloat16 if dtype == TYPE_BF16 else np.float16
    wide = patterns.view(half_type).astype(np.float32).view(np.uint32)
    return [canonical(int(bits)) for bits in wide]


def widen_all_fp8(dtype):
    """FP32 bits of every 8-bit pattern of the type."""
    patterns = np.arange(1 << 8, dtype=np.uint32).astype(np.uint8)
    byte_type = ml_dtypes.float8_e4m3fn if dtype == TYPE_FP8_E4M3 else ml_dtypes.float8_e5m2
    wide = patterns.view(byte_type).astype(np.float32).view(np.uint32)
    return [canonical(int(bits)) for bits in wide]


def softfloat_widen(dtype, pattern):
    raw = pattern.to_bytes(2, "big")
    if dtype == TYPE_BF16:
        wide = sf.bf16_to_f32(sf.BFloat16.from_bytes(raw))
    else:
        wide = sf.f16_to_f32(sf.Float16.from_bytes(raw))
    return canonical(int.from_bytes(wide.to_bytes(), "big"))


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


async def widen(dut, dtype, value):
    dut.dtype.value = dtype
    dut.value_in.value = value
    await Timer(1, unit="ns")
    return dut.value_out.value.to_unsigned()


async def check_every_pattern(dut, dtype, name):
    rng = random.Random(SEED + dtype)
    expected = widen_all(dtype)
    for pattern in range(1 << 16):
        want = expected[pattern]
        assert softfloat_widen(dtype, pattern) == want, f"references differ at {pattern:04x}"
        # Upper input half must not matter for 16-bit types
        value = rng.getrandbits(16) << 16 | pattern
        got = await widen(dut, dtype, value)
        assert got == want, f"{name} {pattern:04x}: got {got:08x}, expected {want:08x}"
    dut._log.info("%s patterns checked: %d", name, 1 << 16)


@cocotb.test()
async def every_fp16(dut):
    await check_every_pattern(dut, TYPE_FP16, "FP16")


@cocotb.test()
async def every_bf16(dut):
    await check_every_pattern(dut, TYPE_BF16, "BF16")


# Field widths and bias of each format, its NaN and infinity codes and its largest finite value
FP8_FORMATS = {
    TYPE_FP8_E4M3: (4, 3, 7, {0x7F, 0xFF}, set(), 448.0),
    TYPE_FP8_E5M2: (5, 2, 15, {0x7D, 0x7E, 0x7F, 0xFD, 0xFE, 0xFF}, {0x7C, 0xFC}, 57344.0),
}


def decode_fp8(dtype, code):
    """FP32 bits of one FP8 code from its fields, as a second reference."""
    exp_bits, frac_bits, bias, nan_codes, infinity_codes, _ = FP8_FORMATS[dtype]
    sign = -1.0 if code & 0x80 else 1.0
    exponent = (code >> frac_bits) & ((1 << exp_bits) - 1)
    fraction = code & ((1 << frac_bits) - 1)
    if code in nan_codes:
        return QUIET_NAN
    if code in infinity_codes:
        value = sign * math.inf
    elif exponent == 0:
        value = sign * math.ldexp(fraction, 1 - bias - frac_bits)
    else:
        value = sign * math.ldexp((1 << frac_bits) + fraction, exponent - bias - frac_bits)
    return struct.unpack("<I", struct.pack("<f", value))[0]


async def check_every_fp8_code(dut, dtype, name):
    rng = random.Random(SEED + dtype)
    expected = widen_all_fp8(dtype)
    largest = FP8_FORMATS[dtype][5]
    finite = [as_float(bits) for bits in expected if (bits & 0x7F800000) != 0x7F800000]
    assert max(finite) == largest and min(finite) == -largest, f"{name} range"
    for code in range(1 << 8):
        want = expected[code]
        assert decode_fp8(dtype, code) == want, f"references differ at {code:02x}"
        # Upper input bits must not matter for FP8 types
        for upper in (0, 0xFFFFFF, rng.getrandbits(24)):
            got = await widen(dut, dtype, upper << 8 | code)
            assert got == want, \
                f"{name} {code:02x} under {upper:06x}: got {got:08x}, expected {want:08x}"
    dut._log.info("%s codes checked: %d", name, 1 << 8)


@cocotb.test()
async def every_fp8_e4m3(dut):
    await check_every_fp8_code(dut, TYPE_FP8_E4M3, "E4M3")


@cocotb.test()
async def every_fp8_e5m2(dut):
    await check_every_fp8_code(dut, TYPE_FP8_E5M2, "E5M2")


@cocotb.test()
async def pass_through(dut):
    rng = random.Random(SEED + 7)
    values = [0x7F800001, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 0x00000001]
    values += [rng.getrandbits(32) for _ in range(10000)]
    for dtype in (TYPE_FP32, TYPE_INT32):
        for value in values:
            got = await widen(dut, dtype, value)
            assert got == value, f"type {dtype} {value:08x}: got {got:08x}"
    dut._log.info("pass-through values checked: %d", 2 * len(values))


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


def test_widen():
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "unit" / "widen"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[root / "rtl" / "sbr_pkg.sv", root / "rtl" / "sbr_widen.sv"],
        hdl_toplevel="sbr_widen",
        build_dir=build,
        build_args=["--assert"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_widen",
        hdl_toplevel="sbr_widen",
        build_dir=build,
        test_dir=here,
        results_xml=str(build / "results.xml"),
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 5 and failed == 0
