# ============================================================================
# arith.py : lane arithmetic of the reference model
# ============================================================================

from dataclasses import dataclass

import ml_dtypes
import numpy as np
import softfloatpy as sf

# ----------------------------------------------------------------------------
# Codes
# ----------------------------------------------------------------------------

OP_SUM = 0
OP_MIN = 1
OP_MAX = 2

DT_FP32 = 0
DT_BF16 = 1
DT_FP16 = 2
DT_INT32 = 3
DT_FP8_E4M3 = 4
DT_FP8_E5M2 = 5

ELEMENT_BYTES = {DT_FP32: 4, DT_BF16: 2, DT_FP16: 2, DT_INT32: 4,
                 DT_FP8_E4M3: 1, DT_FP8_E5M2: 1}
FP8_TYPES = (DT_FP8_E4M3, DT_FP8_E5M2)

NAN32 = 0x7FC00000
NAN_BF16 = 0x7FC0
NAN_FP16 = 0x7E00
NAN_E4M3 = 0x7F
NAN_E5M2 = 0x7E
INF_E5M2 = 0x7C
MASK32 = 0xFFFFFFFF

sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
_ADD = sf.f32_add
_FROM = sf.Float32.from_bytes


# ----------------------------------------------------------------------------
# Bit helpers
# ----------------------------------------------------------------------------

def _f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def _bits32(value):
    return int.from_bytes(value.to_bytes(), "big")


def is_nan32(bits):
    return (bits & 0x7F800000) == 0x7F800000 and (bits & 0x007FFFFF) != 0


def is_nan16(bits, dtype):
    if dtype == DT_BF16:
        return (bits & 0x7F80) == 0x7F80 and (bits & 0x007F) != 0
    return (bits & 0x7C00) == 0x7C00 and (bits & 0x03FF) != 0


def _order_key32(bits):
    # Total order on non-NaN FP32 with -0 below +0
    if bits & 0x80000000:
        return -(bits & 0x7FFFFFFF) - 1
    return bits


def _signed32(bits):
    bits &= MASK32
    return bits - (1 << 32) if bits & 0x80000000 else bits


# ----------------------------------------------------------------------------
# FP32 lane operations
# ----------------------------------------------------------------------------

def f32_add(a, b):
    # a NaN input always gives a NaN sum, which is made canonical here
    result = int.from_bytes(_ADD(_FROM(a.to_bytes(4, "big")), _FROM(b.to_bytes(4, "big")))
                            .to_bytes(), "big")
    if (result & 0x7F800000) == 0x7F800000 and result & 0x007FFFFF:
        return NAN32
    return result


def f32_min(a, b):
    if is_nan32(a) or is_nan32(b):
        return NAN32
    return a if _order_key32(a) <= _order_key32(b) else b


def f32_max(a, b):
    if is_nan32(a) or is_nan32(b):
        return NAN32
    return a if _order_key32(a) >= _order_key32(b) else b


# ----------------------------------------------------------------------------
# INT32 lane operations
# ----------------------------------------------------------------------------

def i32_add(a, b):
    return (a + b) & MASK32


def i32_min(a, b):
    return a if _signed32(a) <= _signed32(b) else b


def i32_max(a, b):
    return a if _signed32(a) >= _signed32(b) else b


def combine(opcode, dtype, stored, incoming):
    """Combine one stored FP32/INT32 word with one widened input word."""
    if dtype == DT_INT32:
        table = {OP_SUM: i32_add, OP_MIN: i32_min, OP_MAX: i32_max}
    else:
        table = {OP_SUM: f32_add, OP_MIN: f32_min, OP_MAX: f32_max}
    return table[opcode](stored, incoming)


# ----------------------------------------------------------------------------
# Widening and narrowing
# ----------------------------------------------------------------------------

_WIDE = {}


def widen_table(dtype):
    """Every 16-bit code widened once through softfloat."""
    if dtype not in _WIDE:
        _WIDE[dtype] = [widen(dtype, code) for code in range(1 << 16)]
    return _WIDE[dtype]


def widen_all(dtype, elements):
    if dtype in FP8_FORMATS:
        return fp8_widen_all(dtype, elements)
    if dtype in (DT_BF16, DT_FP16):
        table = widen_table(dtype)
        return [table[e] for e in elements]
    return [widen(dtype, e) for e in elements]


def widen(dtype, bits):
    """Input element to the 32-bit slot word; every FP NaN becomes the canonical one."""
    if dtype in FP8_FORMATS:
        return fp8_widen_all(dtype, [bits])[0]
    if dtype == DT_BF16:
        word = _bits32(sf.bf16_to_f32(sf.BFloat16.from_bytes(bits.to_bytes(2, "big"))))
    elif dtype == DT_FP16:
        word = _bits32(sf.f16_to_f32(sf.Float16.from_bytes(bits.to_bytes(2, "big"))))
    elif dtype == DT_FP32:
        word = bits & MASK32
    else:
        return bits & MASK32
    return NAN32 if is_nan32(word) else word


def narrow(dtype, word):
    """32-bit slot word to the output element."""
    if dtype in FP8_FORMATS:
        return fp8_narrow_all(dtype, [word])[0]
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    if dtype == DT_BF16:
        if is_nan32(word):
            return NAN_BF16
        return int.from_bytes(sf.f32_to_bf16(_f32(word)).to_bytes(), "big")
    if dtype == DT_FP16:
        if is_nan32(word):
            return NAN_FP16
        return int.from_bytes(sf.f32_to_f16(_f32(word)).to_bytes(), "big")
    return word & MASK32


# ----------------------------------------------------------------------------
# FP8 formats
# ----------------------------------------------------------------------------

class ConversionError(AssertionError):
    """The model's own FP8 conversion disagrees with ml-dtypes."""


@dataclass(frozen=True)
class Fp8Format:
    name: str
    exponent_bits: int
    mantissa_bits: int
    bias: int
    # largest finite value as exponent field and fraction
    max_field: int
    max_fraction: int
    nan: int
    infinity: bool
    npdtype: type
    # magnitudes that round past the largest finite value: above, or from, this FP32 word
    overflow_word: int
    overflow_tie: bool


E4M3 = Fp8Format("E4M3", 4, 3, 7, 15, 6, NAN_E4M3, False, ml_dtypes.float8_e4m3fn,
                 0x43E80000, False)    # 464.0, whose tie rounds down to 448
E5M2 = Fp8Format("E5M2", 5, 2, 15, 30, 3, NAN_E5M2, True, ml_dtypes.float8_e5m2,
                 0x47700000, True)     # 61440.0, whose tie rounds up past 57344
FP8_FORMATS = {DT_FP8_E4M3: E4M3, DT_FP8_E5M2: E5M2}


def is_fp8(dtype):
    return dtype in FP8_FORMATS


def is_nan8(code, dtype):
    fmt = FP8_FORMATS[dtype]
    field = (code >> fmt.mantissa_bits) & ((1 << fmt.exponent_bits) - 1)
    fraction = code & ((1 << fmt.mantissa_bits) - 1)
    if fmt.infinity:
        return field == (1 << fmt.exponent_bits) - 1 and fraction != 0
    return (code & 0x7F) == 0x7F


def is_inf8(code, dtype):
    return FP8_FORMATS[dtype].infinity and (code & 0x7F) == INF_E5M2


# ----------------------------------------------------------------------------
# FP8 conversion
# ----------------------------------------------------------------------------

def _fp32_parts(word):
    """Finite FP32 word as (sign, integer, exponent), value = integer * 2**exponent."""
    sign = word >> 31 & 1
    field = (word >> 23) & 0xFF
    fraction = word & 0x7FFFFF
    if field == 0:
        return sign, fraction, -149
    return sign, fraction | 0x800000, field - 150


def _fp32_word(sign, integer, exponent):
    """Nonzero value that is an FP32 normal, exactly."""
    shift = 24 - integer.bit_length()
    integer <<= shift
    exponent -= shift
    field = exponent + 150
    if not 1 <= field <= 254:
        raise ValueError("value is not an FP32 normal")
    return sign << 31 | field << 23 | (integer & 0x7FFFFF)


def fp8_widen(dtype, code):
    """FP8 code to FP32 exactly, with the canonical NaN; the model's own code."""
    fmt = FP8_FORMATS[dtype]
    mantissa = fmt.mantissa_bits
    sign = code >> 7 & 1
    field = (code >> mantissa) & ((1 << fmt.exponent_bits) - 1)
    fraction = code & ((1 << mantissa) - 1)
    if is_nan8(code, dtype):
        return NAN32
    if is_inf8(code, dtype):
        return sign << 31 | 0x7F800000
    if field == 0 and fraction == 0:
        return sign << 31

    # subnormals take the exponent of the smallest normal
    if field == 0:
        return _fp32_word(sign, fraction, 1 - fmt.bias - mantissa)
    return _fp32_word(sign, fraction | 1 << mantissa, field - fmt.bias - mantissa)


def fp8_narrow(dtype, word):
    """FP32 word to FP8 with round to nearest even and the engine's overflow rule."""
    fmt = FP8_FORMATS[dtype]
    mantissa = fmt.mantissa_bits
    word &= MASK32
    sign = word >> 31
    magnitude = word & 0x7FFFFFFF
    if is_nan32(word):
        return fmt.nan
    if magnitude == 0x7F800000:
        return (sign << 7 | INF_E5M2) if fmt.infinity else fmt.nan
    if magnitude == 0:
        return sign << 7

    # round at the weight of the last kept bit, which is fixed below the normal range
    _sign, integer, exponent = _fp32_parts(word)
    top = exponent + integer.bit_length() - 1
    unit = max(top, 1 - fmt.bias) - mantissa
    shift = unit - exponent
    if shift <= 0:
        kept = integer << -shift
    else:
        kept = integer >> shift
        rest = integer - (kept << shift)
        half = 1 << (shift - 1)
        if rest > half or (rest == half and kept & 1):
            kept += 1
    if kept == 0:
        return sign << 7

    # a carry out of the fraction moves to the next binade
    if kept >> (mantissa + 1):
        kept >>= 1
        unit += 1
    if kept >> mantissa:
        field = unit + mantissa + fmt.bias
        fraction = kept - (1 << mantissa)
    else:
        field = 0
        fraction = kept

    # no saturation
    if field > fmt.max_field or (field == fmt.max_field and fraction > fmt.max_fraction):
        return (sign << 7 | INF_E5M2) if fmt.infinity else fmt.nan
    return sign << 7 | field << mantissa | fraction


# ----------------------------------------------------------------------------
# FP8 conversion checks
# ----------------------------------------------------------------------------

def _overflows(fmt, word):
    magnitude = word & 0x7FFFFFFF
    if fmt.overflow_tie:
        return magnitude >= fmt.overflow_word
    return magnitude > fmt.overflow_word


def expected_narrow(dtype, word, reference):
    """Engine result of narrowing word, given ml-dtypes' code for it.

    ml-dtypes keeps the sign of a NaN and gives E4M3 overflow and infinities as NaN, so
    every NaN it returns stands for the canonical one. The overflow rule is applied here
    on its own as well, so a reference that breaks it raises.
    """
    fmt = FP8_FORMATS[dtype]
    word &= MASK32
    magnitude = word & 0x7FFFFFFF
    reference_nan = is_nan8(reference, dtype)
    if is_nan32(word):
        expect_nan = True
    elif magnitude == 0x7F800000:
        expect_nan = not fmt.infinity
    else:
        expect_nan = not fmt.infinity and _overflows(fmt, word)
    if reference_nan != expect_nan:
        raise ConversionError(f"ml-dtypes {fmt.name} gives 0x{reference:02x} for "
                              f"0x{word:08x} against the overflow rule")
    if expect_nan:
        return fmt.nan
    if fmt.infinity:
        expect_inf = magnitude == 0x7F800000 or _overflows(fmt, word)
        if is_inf8(reference, dtype) != expect_inf or (expect_inf and reference >> 7 != word >> 31):
            raise ConversionError(f"ml-dtypes {fmt.name} gives 0x{reference:02x} for "
                                  f"0x{word:08x} against the overflow rule")
    return reference


def _check_narrow(dtype, words, codes):
    fmt = FP8_FORMATS[dtype]
    wide = np.array(words, dtype=np.uint32).view(np.float32)
    with np.errstate(all="ignore"):
        reference = wide.astype(fmt.npdtype).view(np.uint8)
    for word, code, ref in zip(words, codes, reference):
        expect = expected_narrow(dtype, word, int(ref))
        if code != expect:
            raise ConversionError(f"{fmt.name} narrowing of 0x{word:08x}: model 0x{code:02x}, "
                                  f"ml-dtypes 0x{expect:02x}")


def _check_widen(dtype, codes, words):
    fmt = FP8_FORMATS[dtype]
    reference = np.array(codes, dtype=np.uint8).view(fmt.npdtype).astype(np.float32)
    for code, word, ref in zip(codes, words, reference.view(np.uint32)):
        expect = NAN32 if is_nan32(int(ref)) else int(ref)
        if word != expect:
            raise ConversionError(f"{fmt.name} widening of 0x{code:02x}: model 0x{word:08x}, "
                                  f"ml-dtypes 0x{expect:08x}")


_WIDE8 = {}


def fp8_widen_all(dtype, codes):
    """FP8 codes to slot words, every one checked against ml-dtypes."""
    if dtype not in _WIDE8:
        _WIDE8[dtype] = [fp8_widen(dtype, code) for code in range(256)]
    table = _WIDE8[dtype]
    words = [table[code & 0xFF] for code in codes]
    _check_widen(dtype, [code & 0xFF for code in codes], words)
    return words


def fp8_narrow_all(dtype, words):
    """Slot words to FP8 codes, every one checked against ml-dtypes."""
    words = [w & MASK32 for w in words]
    codes = [fp8_narrow(dtype, w) for w in words]
    _check_narrow(dtype, words, codes)
    return codes


# ----------------------------------------------------------------------------
# Payload packing
# ----------------------------------------------------------------------------

def unpack(dtype, payload):
    """Payload bytes to element bit patterns, element i at byte offset i*size."""
    size = ELEMENT_BYTES[dtype]
    return [int.from_bytes(payload[i:i + size], "little")
            for i in range(0, len(payload) - len(payload) % size, size)]


def pack(dtype, elements):
    size = ELEMENT_BYTES[dtype]
    return b"".join(int(e).to_bytes(size, "little") for e in elements)


def reduce_payloads(opcode, dtype, payloads):
    """Slot words after the payloads arrive in the given order."""
    words = widen_all(dtype, unpack(dtype, payloads[0]))
    for payload in payloads[1:]:
        incoming = widen_all(dtype, unpack(dtype, payload))
        words = [combine(opcode, dtype, w, e) for w, e in zip(words, incoming)]
    return words


def narrow_all(dtype, words):
    if dtype in FP8_FORMATS:
        return fp8_narrow_all(dtype, words)
    return [narrow(dtype, w) for w in words]


def result_payload(dtype, words):
    return pack(dtype, narrow_all(dtype, words))
