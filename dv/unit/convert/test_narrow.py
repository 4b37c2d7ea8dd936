# ============================================================================
# test_narrow.py : sbr_narrow against NumPy, ml-dtypes and exact rounding
# ============================================================================

import math
import random
import warnings
from pathlib import Path

import cocotb
import ml_dtypes
import numpy as np
import softfloatpy as sf
from cocotb.triggers import Timer

SEED = 0x4A2B
TYPE_FP32 = 0
TYPE_BF16 = 1
TYPE_FP16 = 2
TYPE_INT32 = 3
TYPE_E4M3 = 4
TYPE_E5M2 = 5
QUIET_NAN = {TYPE_BF16: 0x7FC0, TYPE_FP16: 0x7E00}

# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def reference_narrow(dtype, values):
    """NumPy casts round to nearest even; NaNs become the canonical pattern."""
    half_type = ml_dtypes.bfloat16 if dtype == TYPE_BF16 else np.float16
    source = np.array(values, dtype=np.uint32).view(np.float32)
    with warnings.catch_warnings():
        warnings.simplefilter("ignore")
        narrow = source.astype(half_type).view(np.uint16)
    return [QUIET_NAN[dtype] if is_nan32(v) else int(n) for v, n in zip(values, narrow)]


def softfloat_narrow(dtype, value):
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    single = sf.Float32.from_bytes(value.to_bytes(4, "big"))
    narrow = sf.f32_to_bf16(single) if dtype == TYPE_BF16 else sf.f32_to_f16(single)
    return int.from_bytes(narrow.to_bytes(), "big")


# ----------------------------------------------------------------------------
# FP8 reference
# ----------------------------------------------------------------------------

# Exponent bits, mantissa bits, bias, largest finite code, canonical NaN
FP8_FORMATS = {
    TYPE_E4M3: (4, 3, 7, 0x7E, 0x7F),
    TYPE_E5M2: (5, 2, 15, 0x7B, 0x7E),
}
FP8_NUMPY = {TYPE_E4M3: ml_dtypes.float8_e4m3fn, TYPE_E5M2: ml_dtypes.float8_e5m2}
E5M2_INFINITY = 0x7C


def fp8_value(dtype, code):
    """Exact value of a finite non-negative code as (integer, power of two)."""
    _, man_bits, bias, _, _ = FP8_FORMATS[dtype]
    exponent = code >> man_bits
    mantissa = code & ((1 << man_bits) - 1)
    if exponent == 0:
        return mantissa, 1 - bias - man_bits
    return mantissa | (1 << man_bits), exponent - bias - man_bits


def fp8_exact(dtype, value):
    """Engine rule, from integer rounding of the FP32 word's exact value."""
    exp_bits, man_bits, bias, top_code, nan_code = FP8_FORMATS[dtype]
    sign = value >> 31
    exponent = (value >> 23) & 0xFF
    fraction = value & 0x7FFFFF
    if exponent == 0xFF:
        if fraction or dtype == TYPE_E4M3:
            return nan_code
        return sign << 7 | E5M2_INFINITY
    # value = significand * 2**power
    if exponent == 0:
        significand, power = fraction, -149
    else:
        significand, power = fraction | (1 << 23), exponent - 150
    if significand == 0:
        return sign << 7

    # Quantum of the FP8 binade the value lies in, subnormal range at the bottom
    binade = significand.bit_length() - 1 + power
    quantum = max(binade, 1 - bias) - man_bits
    shift = quantum - power
    if shift <= 0:
        steps = significand << -shift
    else:
        steps = significand >> shift
        remainder = significand & ((1 << shift) - 1)
        half = 1 << (shift - 1)
        if remainder > half or (remainder == half and steps & 1):
            steps += 1

    # steps * 2**quantum, encoded; a carry into a new binade stays exact
    if steps == 0:
        return sign << 7
    top_value, top_power = fp8_value(dtype, top_code)
    if steps * 2 ** (quantum - top_power) > top_value:
        return nan_code if dtype == TYPE_E4M3 else sign << 7 | E5M2_INFINITY
    if quantum == 1 - bias - man_bits and steps < (1 << man_bits):
        return sign << 7 | steps
    while steps >= (2 << man_bits):
        steps >>= 1
        quantum += 1
    code = (quantum + man_bits + bias) << man_bits | (steps - (1 << man_bits))
    assert code <= top_code and code < (1 << (exp_bits + man_bits))
    return sign << 7 | code


def fp8_is_nan(dtype, code):
    magnitude = code & 0x7F
    return magnitude == 0x7F if dtype == TYPE_E4M3 else magnitude > E5M2_INFINITY


def ml_dtypes_narrow(dtype, values):
    source = np.array(values, dtype=np.uint32).view(np.float32)
    with warnings.catch_warnings():
        warnings.simplefilter("ignore")
        return [int(code) for code in source.astype(FP8_NUMPY[dtype]).view(np.uint8)]


def ml_dtypes_agrees(dtype, exact, library):
    """ml-dtypes keeps the sign of a NaN, so NaN is compared with NaN."""
    if fp8_is_nan(dtype, exact):
        return fp8_is_nan(dtype, library)
    return exact == library


def fp32_bits(number):
    """FP32 word of a number that FP32 holds exactly."""
    word = np.array([number], dtype=np.float32)
    assert float(word[0]) == number
    return int(word.view(np.uint32)[0])


def fp8_float(dtype, code):
    value, power = fp8_value(dtype, code)
    return math.ldexp(value, power)


def fp8_boundaries(dtype):
    """Every code, every midpoint between neighbours and one FP32 step either side."""
    _, man_bits, bias, top_code, _ = FP8_FORMATS[dtype]
    numbers = [math.ldexp(1, -bias - man_bits), math.ldexp(1, -bias - man_bits - 1)]
    for code in range(top_code + 1):
        lower = fp8_float(dtype, code)
        # above the top code, the step the format would take next
        upper = fp8_float(dtype, code + 1) if code < top_code else 2 * lower - fp8_float(dtype, code - 1)
        numbers += [lower, (lower + upper) / 2]
    words = []
    for number in numbers:
        word = fp32_bits(number)
        words += [word, word + 1] + ([word - 1] if word else [])
    words += [0x00000001, 0x007FFFFF, 0x00800000]
    words = sorted(set(words))
    return words + [word | 0x80000000 for word in words]


# ----------------------------------------------------------------------------
# Operands
# ----------------------------------------------------------------------------

SPECIALS = [
    0x00000000, 0x00000001, 0x007FFFFF, 0x00800000, 0x33000000, 0x33000001,
    0x337FFFFF, 0x33800000, 0x33C00000, 0x34000000, 0x387FC000, 0x387FE000,
    0x387FF000, 0x38800000, 0x3F800000, 0x3F801000, 0x3F808000, 0x3F818000,
    0x3F800FFF, 0x477FE000, 0x477FEFFF, 0x477FF000, 0x477FFFFF, 0x47800000,
    0x7F7F7FFF, 0x7F7F8000, 0x7F7FFFFF, 0x7F800000, 0x7F800001, 0x7FC00000,
    0x7FFFFFFF, 0x7F80FFFF,
]
SPECIALS += [v | 0x80000000 for v in SPECIALS]


def operands(rng, dtype):
    values = list(SPECIALS)
    values += [rng.getrandbits(32) for _ in range(30000)]
    # exponents around the target range, with ties in the dropped bits
    low, high = (0, 255) if dtype == TYPE_BF16 else (95, 145)
    drop = 16 if dtype == TYPE_BF16 else 13
    for _ in range(30000):
        exp = rng.randint(low, high)
        frac = rng.getrandbits(23)
        if rng.random() < 0.3:
            frac = (frac >> drop << drop) | (1 << (drop - 1))
        values.append(rng.getrandbits(1) << 31 | exp << 23 | frac)
    # FP16 subnormal range and its ties at every shift
    if dtype == TYPE_FP16:
        for exp in range(98, 114):
            for _ in range(500):
                frac = rng.getrandbits(23)
                shift = 13 + (113 - exp)
                if rng.random() < 0.5 and shift <= 23:
                    frac = (frac >> shift << shift) | (1 << (shift - 1))
                values.append(rng.getrandbits(1) << 31 | exp << 23 | frac)
    return values


def fp8_operands(rng, dtype):
    values = fp8_boundaries(dtype) + SPECIALS
    values += [0x7F800000, 0xFF800000, 0x7F800001, 0xFF800001, 0x7FBFFFFF, 0xFFC00000]
    values += [rng.getrandbits(32) for _ in range(20000)]
    # exponents from below the subnormal range to above the top, ties in the dropped bits
    _, man_bits, bias, _, _ = FP8_FORMATS[dtype]
    low, high = 127 - bias - man_bits - 3, 127 + (1 << 5) - bias
    for _ in range(30000):
        exp = rng.randint(low, high)
        frac = rng.getrandbits(23)
        if rng.random() < 0.3:
            drop = rng.randint(1, 23)
            frac = (frac >> drop << drop) | (1 << (drop - 1))
        values.append(rng.getrandbits(1) << 31 | exp << 23 | frac)
    return values


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------


async def narrow(dut, dtype, value):
    dut.dtype.value = dtype
    dut.value_in.value = value
    await Timer(1, unit="ns")
    return dut.value_out.value.to_unsigned()


async def check_type(dut, dtype, name):
    rng = random.Random(SEED + dtype)
    values = operands(rng, dtype)
    expected = reference_narrow(dtype, values)
    for value, want in zip(values, expected):
        if not is_nan32(value):
            assert softfloat_narrow(dtype, value) == want, f"references differ at {value:08x}"
        got = await narrow(dut, dtype, value)
        assert got == want, f"{name} {value:08x}: got {got:08x}, expected {want:04x}"
    dut._log.info("%s values checked: %d", name, len(values))


@cocotb.test()
async def to_bf16(dut):
    await check_type(dut, TYPE_BF16, "BF16")


@cocotb.test()
async def to_fp16(dut):
    await check_type(dut, TYPE_FP16, "FP16")


async def check_fp8(dut, dtype, name):
    rng = random.Random(SEED + dtype)
    values = fp8_operands(rng, dtype)
    library = ml_dtypes_narrow(dtype, values)
    counts = {"nan": 0, "overflow": 0, "subnormal": 0}
    for value, other in zip(values, library):
        want = fp8_exact(dtype, value)
        assert ml_dtypes_agrees(dtype, want, other), (
            f"references differ at {value:08x}: exact {want:02x}, ml-dtypes {other:02x}"
        )
        got = await narrow(dut, dtype, value)
        assert got == want, f"{name} {value:08x}: got {got:08x}, expected {want:02x}"
        finite = (value & 0x7F800000) != 0x7F800000
        magnitude = want & 0x7F
        counts["nan"] += fp8_is_nan(dtype, want)
        counts["overflow"] += finite and (fp8_is_nan(dtype, want) or magnitude == E5M2_INFINITY
                                          and dtype == TYPE_E5M2)
        counts["subnormal"] += magnitude != 0 and magnitude >> FP8_FORMATS[dtype][1] == 0
    dut._log.info("%s values checked: %d, %s", name, len(values), counts)
    assert all(count > 50 for count in counts.values()), counts


@cocotb.test()
async def to_e4m3(dut):
    await check_fp8(dut, TYPE_E4M3, "E4M3")


@cocotb.test()
async def to_e5m2(dut):
    await check_fp8(dut, TYPE_E5M2, "E5M2")


@cocotb.test()
async def pass_through(dut):
    rng = random.Random(SEED + 7)
    values = SPECIALS + [rng.getrandbits(32) for _ in range(10000)]
    for dtype in (TYPE_FP32, TYPE_INT32):
        for value in values:
            got = await narrow(dut, dtype, value)
            assert got == value, f"type {dtype} {value:08x}: got {got:08x}"
    dut._log.info("pass-through values checked: %d", 2 * len(values))


# ----------------------------------------------------------------------------
# FP8 reference checks
# ----------------------------------------------------------------------------


def test_fp8_round_trip():
    """Every finite code widens to FP32 and narrows back to itself."""
    for dtype, (_, _, _, top_code, _) in FP8_FORMATS.items():
        for code in list(range(top_code + 1)) + [c | 0x80 for c in range(top_code + 1)]:
            word = fp32_bits(math.copysign(fp8_float(dtype, code & 0x7F), -1 if code & 0x80 else 1))
            assert fp8_exact(dtype, word) == code, f"type {dtype} code {code:02x}"
            assert ml_dtypes_narrow(dtype, [word]) == [code], f"type {dtype} code {code:02x}"


def test_fp8_overflow_rule():
    """ml-dtypes saturates neither format: E4M3 overflow and infinity give NaN,
    E5M2 overflow gives infinity. It keeps the sign of a NaN, which the engine
    does not."""
    cases = {
        TYPE_E4M3: [(448.0, 0x7E), (464.0, 0x7E), (464.00003, 0x7F), (480.0, 0x7F),
                    (-464.00003, 0x7F), (math.inf, 0x7F), (-math.inf, 0x7F), (1e30, 0x7F)],
        TYPE_E5M2: [(57344.0, 0x7B), (61439.996, 0x7B), (61440.0, 0x7C), (-61440.0, 0xFC),
                    (math.inf, 0x7C), (-math.inf, 0xFC), (-1e30, 0xFC)],
    }
    for dtype, pairs in cases.items():
        words = [int(np.array([number], dtype=np.float32).view(np.uint32)[0]) for number, _ in pairs]
        library = ml_dtypes_narrow(dtype, words)
        for (number, want), word, other in zip(pairs, words, library):
            assert fp8_exact(dtype, word) == want, f"type {dtype} {number}"
            assert ml_dtypes_agrees(dtype, want, other), f"type {dtype} {number}: {other:02x}"
    negative = ml_dtypes_narrow(TYPE_E4M3, [0xC3E80001])[0]
    assert negative == 0xFF, "ml-dtypes E4M3 negative overflow is expected to keep its sign"


# ----------------------------------------------------------------------------
# Runner
# ----------------------------------------------------------------------------


def test_narrow():
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    here = Path(__file__).resolve().parent
    root = here.parents[2]
    build = root / "build" / "unit" / "narrow"
    sim = cocotb_runner.get_runner("verilator")
    sim.build(
        sources=[root / "rtl" / "sbr_pkg.sv", root / "rtl" / "sbr_narrow.sv"],
        hdl_toplevel="sbr_narrow",
        build_dir=build,
        build_args=["--assert"],
        timescale=("1ns", "1ps"),
    )
    results = sim.test(
        test_module="test_narrow",
        hdl_toplevel="sbr_narrow",
        build_dir=build,
        test_dir=here,
        results_xml=str(build / "results.xml"),
    )
    total, failed = cocotb_runner.get_results(results)
    assert total == 5 and failed == 0
