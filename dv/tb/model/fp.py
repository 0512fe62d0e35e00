"""FP32 and FP16 arithmetic with round-to-nearest-even and flush-to-zero."""
import math
import struct

import numpy as np

MIN_NORMAL = 2.0**-126
# binary64 values from here on round to infinity in binary32 and binary16
F32_OVERFLOW = 2.0**128 - 2.0**103
F16_OVERFLOW = 65520.0
_F32 = struct.Struct("<f")
_F16 = struct.Struct("<e")
INF = math.inf
QNAN_BITS = 0x7FC00000
FP16_NAN = 0x7E00


def bits_to_f32(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def f32_to_bits(value):
    if math.isnan(value):
        return QNAN_BITS
    return struct.unpack("<I", struct.pack("<f", value))[0]


def to_bits(value):
    """Bits of a request field given either as an int pattern or as a float."""
    if isinstance(value, (int, np.integer)):
        return int(value) & 0xFFFFFFFF
    return struct.unpack("<I", struct.pack("<f", float(value)))[0]


# An FP32 value is a Python float that binary32 can hold exactly. Sums and products of
# two such values are formed in binary64 and rounded once to binary32, which is exact
# rounding because binary64 carries more than twice the binary32 precision.
def round_f32(value):
    if value != value:
        return value
    if abs(value) >= F32_OVERFLOW:
        return math.copysign(INF, value)
    return _F32.unpack(_F32.pack(value))[0]


def ftz(value):
    if value != 0.0 and abs(value) < MIN_NORMAL:
        return math.copysign(0.0, value)
    return value


def clean_input(bits):
    """Request port FP32: a denormal becomes a signed zero and a NaN becomes +0.0."""
    value = bits_to_f32(bits)
    if math.isnan(value):
        return 0.0
    return ftz(value)


def _finish(value):
    if math.isnan(value):
        return math.nan
    return ftz(round_f32(value))


def fadd(a, b):
    a = ftz(a)
    b = ftz(b)
    if math.isinf(a) and math.isinf(b) and a != b:
        return math.nan
    return _finish(a + b)


def fsub(a, b):
    return fadd(a, -b)


def fmul(a, b):
    a = ftz(a)
    b = ftz(b)
    if (math.isinf(a) and b == 0.0) or (math.isinf(b) and a == 0.0):
        return math.nan
    return _finish(a * b)


def nan_to_zero(value):
    return 0.0 if math.isnan(value) else value


def fix(value, shift):
    """floor(value * 2^shift) as an exact integer, infinities kept as floats."""
    if math.isinf(value):
        return value
    return math.floor(value * (2.0**shift))


def sat16(value):
    return min(max(value, -32768), 32767)


def q88(value):
    return int(sat16(fix(value, 8)))


def f32_to_f16_bits(value):
    if value != value:
        return FP16_NAN
    if abs(value) >= F16_OVERFLOW:
        return 0xFC00 if value < 0 else 0x7C00
    return int.from_bytes(_F16.pack(value), "little")


def f16_bits_to_float(bits):
    return _F16.unpack((bits & 0xFFFF).to_bytes(2, "little"))[0]


def f16_ulp(value):
    """ulp(f) of the accuracy rule: 2^(max(floor(log2 |f|), -14) - 10), and 2^-24 at zero."""
    if value == 0.0:
        return 2.0**-24
    exponent = math.frexp(abs(value))[1] - 1
    return 2.0 ** (max(exponent, -14) - 10)
