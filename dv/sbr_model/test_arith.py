# ============================================================================
# test_arith.py : model arithmetic against NumPy and ml-dtypes
# ============================================================================

import random

import ml_dtypes
import numpy as np
import pytest

from sbr_model import arith

SPECIALS32 = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF,
    0x00800000, 0x80800000, 0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF,
    0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0x7FBFFFFF,
    0x33800000, 0x33800001, 0x3F808000, 0x3F818000, 0x477FF000, 0x477FEFFF,
    0x387FC000, 0x33000000, 0x33000001, 0x4B800000, 0xCB800001,
]


def _random32(rng, count):
    values = list(SPECIALS32)
    while len(values) < count:
        kind = rng.random()
        if kind < 0.6:
            values.append(rng.getrandbits(32))
        elif kind < 0.8:
            # clustered exponents so adds cancel and round
            values.append((rng.getrandbits(1) << 31) | (rng.randrange(100, 150) << 23)
                          | rng.getrandbits(23))
        else:
            values.append((rng.getrandbits(1) << 31) | rng.getrandbits(23))
    return values


def _np32(bits):
    return np.array(bits, dtype=np.uint32).view(np.float32)


# ----------------------------------------------------------------------------
# Widening
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("dtype, npdtype", [(arith.DT_FP16, np.float16),
                                            (arith.DT_BF16, ml_dtypes.bfloat16)])
def test_widen_every_value(dtype, npdtype):
    codes = np.arange(1 << 16, dtype=np.uint16)
    reference = codes.view(npdtype).astype(np.float32).view(np.uint32)
    for code in range(1 << 16):
        got = arith.widen(dtype, code)
        if arith.is_nan16(code, dtype):
            assert got == arith.NAN32, hex(code)
        else:
            assert got == int(reference[code]), (hex(code), hex(got))


# ----------------------------------------------------------------------------
# Narrowing
# ----------------------------------------------------------------------------

@pytest.mark.parametrize("dtype, npdtype, nan", [
    (arith.DT_FP16, np.float16, arith.NAN_FP16),
    (arith.DT_BF16, ml_dtypes.bfloat16, arith.NAN_BF16)])
def test_narrow_random_and_special(dtype, npdtype, nan):
    rng = random.Random(11)
    values = _random32(rng, 40000)
    # every FP16 rounding boundary region: halfway points between FP16 neighbours
    for code in range(0, 0x7C00, 7):
        wide = arith.widen(arith.DT_FP16, code)
        values += [wide + 0x1000, wide + 0x0FFF, wide + 0x1001, wide | 0x80000000]
    with np.errstate(all="ignore"):
        reference = _np32(values).astype(npdtype).view(np.uint16)
    for word, ref in zip(values, reference):
        got = arith.narrow(dtype, word)
        if arith.is_nan32(word):
            assert got == nan
        else:
            assert got == int(ref), (hex(word), hex(got), hex(int(ref)))


def test_fp32_input_nan_is_canonical():
    for word in (0x7F800001, 0xFFC00001, 0x7FFFFFFF, 0xFF800001):
        assert arith.widen(arith.DT_FP32, word) == arith.NAN32
    for word in (0x7F800000, 0xFF800000, 0x80000000, 0x00000001):
        assert arith.widen(arith.DT_FP32, word) == word
    assert arith.widen(arith.DT_INT32, 0x7FC00001) == 0x7FC00001


def test_widen_narrow_round_trip():
    for dtype in (arith.DT_FP16, arith.DT_BF16):
        for code in range(1 << 16):
            if arith.is_nan16(code, dtype):
                continue
            assert arith.narrow(dtype, arith.widen(dtype, code)) == code


# ----------------------------------------------------------------------------
# FP32 add, min, max
# ----------------------------------------------------------------------------

def test_f32_add_against_numpy():
    rng = random.Random(5)
    left = _random32(rng, 60000)
    right = _random32(rng, 60000)
    rng.shuffle(right)
    pairs = [(a, b) for a in SPECIALS32 for b in SPECIALS32] + list(zip(left, right))
    a = _np32([p[0] for p in pairs])
    b = _np32([p[1] for p in pairs])
    with np.errstate(all="ignore"):
        reference = (a + b).view(np.uint32)
    for (x, y), ref in zip(pairs, reference):
        got = arith.f32_add(x, y)
        if arith.is_nan32(int(ref)):
            assert got == arith.NAN32, (hex(x), hex(y))
        else:
            assert got == int(ref), (hex(x), hex(y), hex(got), hex(int(ref)))


def test_f32_add_signed_zero_and_infinity():
    assert arith.f32_add(0x00000000, 0x80000000) == 0x00000000
    assert arith.f32_add(0x80000000, 0x00000000) == 0x00000000
    assert arith.f32_add(0x80000000, 0x80000000) == 0x80000000
    assert arith.f32_add(0x3F800000, 0xBF800000) == 0x00000000
    assert arith.f32_add(0x7F800000, 0xFF800000) == arith.NAN32
    assert arith.f32_add(0x7F800000, 0x7F7FFFFF) == 0x7F800000
    assert arith.f32_add(0x7F7FFFFF, 0x7F7FFFFF) == 0x7F800000
    assert arith.f32_add(0xFFC00001, 0x3F800000) == arith.NAN32
    assert arith.f32_add(0x7F800001, 0x7F800000) == arith.NAN32
    assert arith.f32_add(0x00000001, 0x00000001) == 0x00000002


def test_f32_min_max():
    rng = random.Random(9)
    values = _random32(rng, 3000)
    for a, b in zip(values, reversed(values)):
        lo, hi = arith.f32_min(a, b), arith.f32_max(a, b)
        if arith.is_nan32(a) or arith.is_nan32(b):
            assert lo == hi == arith.NAN32
            continue
        fa, fb = float(_np32([a])[0]), float(_np32([b])[0])
        assert float(_np32([lo])[0]) == min(fa, fb)
        assert float(_np32([hi])[0]) == max(fa, fb)
        assert {lo, hi} == {a, b}
    assert arith.f32_min(0x00000000, 0x80000000) == 0x80000000
    assert arith.f32_max(0x80000000, 0x00000000) == 0x00000000
    assert arith.f32_min(0xFF800000, 0x7F800000) == 0xFF800000


# ----------------------------------------------------------------------------
# INT32
# ----------------------------------------------------------------------------

def test_int32_wrap_and_order():
    assert arith.i32_add(0x7FFFFFFF, 1) == 0x80000000
    assert arith.i32_add(0x80000000, 0xFFFFFFFF) == 0x7FFFFFFF
    assert arith.i32_min(0x80000000, 0x7FFFFFFF) == 0x80000000
    assert arith.i32_max(0xFFFFFFFF, 0x00000000) == 0x00000000
    rng = random.Random(3)
    for _ in range(5000):
        a, b = rng.getrandbits(32), rng.getrandbits(32)
        ref = (np.array([a], dtype=np.uint32).view(np.int32)
               + np.array([b], dtype=np.uint32).view(np.int32)).view(np.uint32)
        assert arith.i32_add(a, b) == int(ref[0])
        sa, sb = int(np.array([a], dtype=np.uint32).view(np.int32)[0]), \
            int(np.array([b], dtype=np.uint32).view(np.int32)[0])
        assert arith.i32_min(a, b) == (a if sa <= sb else b)
        assert arith.i32_max(a, b) == (a if sa >= sb else b)


# ----------------------------------------------------------------------------
# Reduction in arrival order
# ----------------------------------------------------------------------------

def test_reduce_bf16_arrival_order_matters():
    big = arith.pack(arith.DT_BF16, [0x4B80])   # 2^24
    one = arith.pack(arith.DT_BF16, [0x3F80])   # 1.0
    minus = arith.pack(arith.DT_BF16, [0xCB80])
    forward = arith.reduce_payloads(arith.OP_SUM, arith.DT_BF16, [big, one, minus])
    other = arith.reduce_payloads(arith.OP_SUM, arith.DT_BF16, [big, minus, one])
    assert forward == [0x00000000]
    assert other == [0x3F800000]
    assert arith.result_payload(arith.DT_BF16, other) == one


def test_reduce_fp32_sequence_matches_numpy_loop():
    rng = random.Random(21)
    payloads = [arith.pack(arith.DT_FP32, _random32(rng, 64)[-64:]) for _ in range(16)]
    words = arith.reduce_payloads(arith.OP_SUM, arith.DT_FP32, payloads)
    acc = np.frombuffer(payloads[0], dtype="<u4").view(np.float32).copy()
    with np.errstate(all="ignore"):
        for p in payloads[1:]:
            acc = (acc + np.frombuffer(p, dtype="<u4").view(np.float32)).astype(np.float32)
    for got, ref in zip(words, acc.view(np.uint32)):
        if arith.is_nan32(int(ref)):
            assert got == arith.NAN32
        else:
            assert got == int(ref)


# ----------------------------------------------------------------------------
# FP8 widening
# ----------------------------------------------------------------------------

FP8 = [(arith.DT_FP8_E4M3, ml_dtypes.float8_e4m3fn, arith.NAN_E4M3),
       (arith.DT_FP8_E5M2, ml_dtypes.float8_e5m2, arith.NAN_E5M2)]
FP8_IDS = ["e4m3", "e5m2"]


def _fp8_reference(npdtype, words):
    with np.errstate(all="ignore"):
        return [int(c) for c in _np32(words).astype(npdtype).view(np.uint8)]


def _fp8_is_nan(npdtype, code):
    return bool(np.isnan(np.array([code], dtype=np.uint8).view(npdtype).astype(np.float32)[0]))


@pytest.mark.parametrize("dtype, npdtype, nan", FP8, ids=FP8_IDS)
def test_fp8_widen_all_codes(dtype, npdtype, nan):
    codes = np.arange(256, dtype=np.uint8)
    reference = codes.view(npdtype).astype(np.float32).view(np.uint32)
    nans = 0
    for code in range(256):
        got = arith.fp8_widen(dtype, code)
        if _fp8_is_nan(npdtype, code):
            nans += 1
            assert got == arith.NAN32, hex(code)
        else:
            assert got == int(reference[code]), (hex(code), hex(got))
    assert nans == (2 if dtype == arith.DT_FP8_E4M3 else 6)
    # the checked path gives the same words
    assert arith.widen_all(dtype, list(range(256))) == [arith.fp8_widen(dtype, c)
                                                        for c in range(256)]


def test_fp8_widen_named_values():
    e4m3, e5m2 = arith.DT_FP8_E4M3, arith.DT_FP8_E5M2
    assert arith.widen(e4m3, 0x7E) == 0x43E00000      # 448
    assert arith.widen(e4m3, 0xFE) == 0xC3E00000
    assert arith.widen(e4m3, 0x01) == 0x3B000000      # 2^-9, normalized
    assert arith.widen(e4m3, 0x07) == 0x3C600000      # 7 * 2^-9
    assert arith.widen(e4m3, 0x08) == 0x3C800000      # 2^-6
    assert arith.widen(e4m3, 0x80) == 0x80000000
    assert arith.widen(e4m3, 0xFF) == arith.NAN32
    assert arith.widen(e5m2, 0x7B) == 0x47600000      # 57344
    assert arith.widen(e5m2, 0x7C) == 0x7F800000
    assert arith.widen(e5m2, 0xFC) == 0xFF800000
    assert arith.widen(e5m2, 0x01) == 0x37800000      # 2^-16
    assert arith.widen(e5m2, 0xFD) == arith.NAN32
    assert arith.widen(e5m2, 0x7F) == arith.NAN32


# ----------------------------------------------------------------------------
# FP8 narrowing
# ----------------------------------------------------------------------------

def _fp8_boundary_words(dtype, npdtype):
    """Every FP8 value, every midpoint between neighbours, and one FP32 step either side."""
    codes = np.arange(256, dtype=np.uint8)
    values = codes.view(npdtype).astype(np.float64)
    finite = sorted({abs(v) for v in values if np.isfinite(v)})
    largest = finite[-1]
    step = finite[-1] - finite[-2]
    points = finite + [largest + step / 2, largest + step, 2 * largest]
    points += [(a + b) / 2 for a, b in zip(finite, finite[1:])]
    # below the smallest subnormal: a quarter, the tie with zero, three quarters
    smallest = finite[1]
    points += [smallest / 4, smallest / 2, 3 * smallest / 4, 3 * smallest / 2]
    words = []
    for point in points:
        word = int(np.array([point], dtype=np.float32).view(np.uint32)[0])
        assert float(np.array([word], dtype=np.uint32).view(np.float32)[0]) == point
        for near in (word - 1, word, word + 1):
            if 0 <= near < 0x7F800000:
                words += [near, near | 0x80000000]
    return words


def _check_fp8_narrow(dtype, npdtype, nan, words):
    """Model narrowing of each word against ml-dtypes, every NaN as the canonical code."""
    reference = _fp8_reference(npdtype, words)
    for word, ref in zip(words, reference):
        got = arith.fp8_narrow(dtype, word)
        if _fp8_is_nan(npdtype, ref):
            assert got == nan, (hex(word), hex(got))
        else:
            assert got == ref, (hex(word), hex(got), hex(ref))


SPECIAL_FP8_WORDS = [0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFFFFFFF,
                     0x7F7FFFFF, 0xFF7FFFFF, 0x00000000, 0x80000000, 0x00000001, 0x80000001,
                     0x007FFFFF, 0x00800000, 0x3F800000, 0xBF800000]


@pytest.mark.parametrize("dtype, npdtype, nan", FP8, ids=FP8_IDS)
def test_fp8_narrow_boundaries(dtype, npdtype, nan):
    words = _fp8_boundary_words(dtype, npdtype) + SPECIAL_FP8_WORDS
    # every finite magnitude and midpoint, with six words around each
    assert len(words) > 6 * 250
    _check_fp8_narrow(dtype, npdtype, nan, words)
    # the checked path agrees and raises nothing
    assert arith.fp8_narrow_all(dtype, words) == [arith.fp8_narrow(dtype, w) for w in words]


@pytest.mark.parametrize("dtype, npdtype, nan", FP8, ids=FP8_IDS)
def test_fp8_narrow_random(dtype, npdtype, nan):
    rng = random.Random(31 + dtype)
    words = _random32(rng, 20000)
    for _ in range(40000):
        # exponents around the FP8 range, subnormals included
        words.append((rng.getrandbits(1) << 31) | (rng.randrange(100, 145) << 23)
                     | rng.getrandbits(23))
    _check_fp8_narrow(dtype, npdtype, nan, words)
    arith.fp8_narrow_all(dtype, words)


def _word(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def test_fp8_narrow_overflow_ties_and_subnormals():
    e4m3, e5m2 = arith.DT_FP8_E4M3, arith.DT_FP8_E5M2
    # E4M3: 464 ties to 448, anything above is NaN whatever its sign, infinities too
    assert arith.narrow(e4m3, _word(464.0)) == 0x7E
    assert arith.narrow(e4m3, _word(-464.0)) == 0xFE
    assert arith.narrow(e4m3, _word(464.0) + 1) == 0x7F
    assert arith.narrow(e4m3, _word(-464.0) + 1) == 0x7F
    assert arith.narrow(e4m3, _word(-896.0)) == 0x7F
    assert arith.narrow(e4m3, 0x7F800000) == 0x7F
    assert arith.narrow(e4m3, 0xFF800000) == 0x7F
    assert arith.narrow(e4m3, 0xFFC00000) == 0x7F
    # E5M2: 61440 ties up to infinity, just below stays at 57344
    assert arith.narrow(e5m2, _word(61440.0)) == 0x7C
    assert arith.narrow(e5m2, _word(-61440.0)) == 0xFC
    assert arith.narrow(e5m2, _word(61440.0) - 1) == 0x7B
    assert arith.narrow(e5m2, 0xFF7FFFFF) == 0xFC
    assert arith.narrow(e5m2, 0xFF800000) == 0xFC
    assert arith.narrow(e5m2, 0xFFC00000) == 0x7E
    assert arith.narrow(e5m2, 0x7F800001) == 0x7E
    # subnormal ties to even, and underflow keeps the sign
    tiny = 2.0 ** -9
    assert arith.narrow(e4m3, _word(tiny / 2)) == 0x00
    assert arith.narrow(e4m3, _word(-tiny / 2)) == 0x80
    assert arith.narrow(e4m3, _word(tiny / 2) + 1) == 0x01
    assert arith.narrow(e4m3, _word(3 * tiny / 2)) == 0x02
    assert arith.narrow(e4m3, _word(15 * tiny / 2)) == 0x08   # rounds up into the normals
    assert arith.narrow(e5m2, _word(2.0 ** -17)) == 0x00
    assert arith.narrow(e5m2, _word(3 * 2.0 ** -17)) == 0x02
    # a carry out of the fraction: 1.9375 ties to 2.0 in E4M3 and 1.875 to 2.0 in E5M2
    assert arith.narrow(e4m3, _word(1.9375)) == 0x40
    assert arith.narrow(e5m2, _word(1.875)) == 0x40


@pytest.mark.parametrize("dtype, npdtype, nan", FP8, ids=FP8_IDS)
def test_fp8_widen_narrow_round_trip(dtype, npdtype, nan):
    for code in range(256):
        back = arith.narrow(dtype, arith.widen(dtype, code))
        if _fp8_is_nan(npdtype, code):
            assert back == nan
        else:
            assert back == code, hex(code)


def test_fp8_checks_can_fail():
    e4m3, e5m2 = arith.DT_FP8_E4M3, arith.DT_FP8_E5M2
    with pytest.raises(arith.ConversionError):
        arith._check_narrow(e4m3, [_word(1.0)], [0x39])
    with pytest.raises(arith.ConversionError):
        arith._check_narrow(e4m3, [_word(-1000.0)], [0xFF])
    with pytest.raises(arith.ConversionError):
        arith._check_widen(e5m2, [0x3C], [0x3F800001])
    # references that break the overflow rule
    with pytest.raises(arith.ConversionError):
        arith.expected_narrow(e5m2, _word(1.0), 0x7E)
    with pytest.raises(arith.ConversionError):
        arith.expected_narrow(e4m3, _word(464.0), 0x7F)
    with pytest.raises(arith.ConversionError):
        arith.expected_narrow(e5m2, _word(61440.0), 0x7B)
    with pytest.raises(arith.ConversionError):
        arith.expected_narrow(e5m2, _word(-61440.0), 0x7C)
    # the rule itself: any NaN from ml-dtypes is the canonical NaN
    assert arith.expected_narrow(e4m3, 0xFF800000, 0xFF) == 0x7F
    assert arith.expected_narrow(e5m2, 0xFFC00000, 0xFE) == 0x7E


# ----------------------------------------------------------------------------
# FP8 payloads and reduction
# ----------------------------------------------------------------------------

def test_fp8_pack_unpack():
    for dtype in (arith.DT_FP8_E4M3, arith.DT_FP8_E5M2):
        assert arith.ELEMENT_BYTES[dtype] == 1
        payload = bytes(range(256)) + bytes([7, 9, 11])
        elements = arith.unpack(dtype, payload)
        assert elements == list(payload)
        assert arith.pack(dtype, elements) == payload


def test_fp8_sum_overflow_and_specials():
    e4m3, e5m2 = arith.DT_FP8_E4M3, arith.DT_FP8_E5M2
    # 448 + 448, -448 - 448, NaN, 448 - 448, subnormal sum, -0 + -0
    first = bytes([0x7E, 0xFE, 0xFF, 0x7E, 0x01, 0x80])
    second = bytes([0x7E, 0xFE, 0x38, 0xFE, 0x01, 0x80])
    words = arith.reduce_payloads(arith.OP_SUM, e4m3, [first, second])
    assert arith.result_payload(e4m3, words) == bytes([0x7F, 0x7F, 0x7F, 0x00, 0x02, 0x80])
    # 57344 + 57344, -inf + 1, inf - inf, -57344 - 57344
    first = bytes([0x7B, 0xFC, 0x7C, 0xFB])
    second = bytes([0x7B, 0x3C, 0xFC, 0xFB])
    words = arith.reduce_payloads(arith.OP_SUM, e5m2, [first, second])
    assert arith.result_payload(e5m2, words) == bytes([0x7C, 0xFC, 0x7E, 0xFC])
    # min and max order -0 below +0 and return NaN for a NaN input
    first = bytes([0x80, 0x00, 0x7F, 0x38])
    second = bytes([0x00, 0x80, 0x38, 0xB8])
    low = arith.reduce_payloads(arith.OP_MIN, e4m3, [first, second])
    high = arith.reduce_payloads(arith.OP_MAX, e4m3, [first, second])
    assert arith.result_payload(e4m3, low) == bytes([0x80, 0x80, 0x7F, 0xB8])
    assert arith.result_payload(e4m3, high) == bytes([0x00, 0x00, 0x7F, 0x38])


@pytest.mark.parametrize("dtype, npdtype, nan", FP8, ids=FP8_IDS)
def test_fp8_sum_matches_numpy_loop(dtype, npdtype, nan):
    rng = np.random.default_rng(41 + dtype)
    payloads = [(rng.standard_normal(512) * 64).astype(np.float32).astype(npdtype).tobytes()
                for _ in range(16)]
    words = arith.reduce_payloads(arith.OP_SUM, dtype, payloads)
    acc = np.frombuffer(payloads[0], dtype=npdtype).astype(np.float32)
    for payload in payloads[1:]:
        acc = (acc + np.frombuffer(payload, dtype=npdtype).astype(np.float32)).astype(np.float32)
    assert words == [int(w) for w in acc.view(np.uint32)]
    with np.errstate(all="ignore"):
        reference = acc.astype(npdtype).view(np.uint8)
    got = arith.result_payload(dtype, words)
    for code, ref in zip(got, reference):
        assert code == (nan if _fp8_is_nan(npdtype, int(ref)) else int(ref))
