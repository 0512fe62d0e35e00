"""Format conversion and filtering as the Sampling arithmetic section of the interface document defines them."""
import math
from fractions import Fraction

import numpy as np

QNAN32 = 0x7FC00000
QNAN16 = 0x7E00
ONE32 = 0x3F800000
ONE_THIRD32 = 0x3EAAAAAB

FMT_RGBA8, FMT_RGB10A2, FMT_RG16F, FMT_RGBA16F, FMT_R32F = 0, 1, 2, 3, 4
FMT_BC1, FMT_BC2, FMT_BC3, FMT_BC4, FMT_BC5 = 5, 6, 7, 8, 9


# FP32 values are carried as 32-bit integers so that signs of zero and NaNs survive
def to_float(bits):
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


def to_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def flush(bits):
    """Denormal operands and results become zero of the same sign."""
    if (bits >> 23) & 0xFF == 0:
        return bits & 0x80000000
    return bits


def fp_result(value):
    bits = to_bits(value)
    if is_nan(bits):
        return QNAN32
    return flush(bits)


def fadd(a, b):
    with np.errstate(all="ignore"):
        return fp_result(to_float(flush(a)) + to_float(flush(b)))


def fmul(a, b):
    with np.errstate(all="ignore"):
        return fp_result(to_float(flush(a)) * to_float(flush(b)))


def exact_to_fp32(value):
    """RNE of a non-negative rational to FP32 (normal range only)."""
    value = Fraction(value)
    if value == 0:
        return 0
    exponent = 0
    while value >= 2:
        value /= 2
        exponent += 1
    while value < 1:
        value *= 2
        exponent -= 1
    scaled = value * (1 << 23)
    mant = int(scaled)
    rest = scaled - mant
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and mant % 2 == 1):
        mant += 1
    if mant == 1 << 24:
        mant >>= 1
        exponent += 1
    return ((exponent + 127) << 23) | (mant & 0x7FFFFF)


def unorm(code, bits):
    return exact_to_fp32(Fraction(code, (1 << bits) - 1))


def srgb(code):
    c = code / 255.0
    linear = c / 12.92 if c <= 0.04045 else ((c + 0.055) / 1.055) ** 2.4
    return to_bits(np.float32(linear))


def half_to_single(half):
    value = np.array([half], dtype=np.uint16).view(np.float16)[0]
    bits = to_bits(np.float32(value))
    return bits


def single_to_half(bits):
    if is_nan(bits):
        return QNAN16
    with np.errstate(all="ignore"):
        return int(np.array([to_float(bits)], dtype=np.float32).astype(np.float16).view(np.uint16)[0])


def bc_color_palette(block, opaque_only):
    c0 = block & 0xFFFF
    c1 = (block >> 16) & 0xFFFF

    def expand(color):
        r5, g6, b5 = color >> 11, (color >> 5) & 0x3F, color & 0x1F
        return [(r5 << 3) | (r5 >> 2), (g6 << 2) | (g6 >> 4), (b5 << 3) | (b5 >> 2)]

    e0, e1 = expand(c0), expand(c1)
    if c0 > c1 or opaque_only:
        p2 = [(2 * a + b + 1) // 3 for a, b in zip(e0, e1)]
        p3 = [(a + 2 * b + 1) // 3 for a, b in zip(e0, e1)]
        return [e0 + [255], e1 + [255], p2 + [255], p3 + [255]]
    p2 = [(a + b + 1) // 2 for a, b in zip(e0, e1)]
    return [e0 + [255], e1 + [255], p2 + [255], [0, 0, 0, 0]]


def bc_alpha_palette(block):
    a0 = block & 0xFF
    a1 = (block >> 8) & 0xFF
    if a0 > a1:
        return [a0, a1] + [((8 - k) * a0 + (k - 1) * a1 + 3) // 7 for k in range(2, 8)]
    return [a0, a1] + [((6 - k) * a0 + (k - 1) * a1 + 2) // 5 for k in range(2, 6)] + [0, 255]


def bc_texel(fmt, block, n):
    """8-bit RGBA of texel n of a BC block."""
    if fmt == FMT_BC1:
        index = (block >> (32 + 2 * n)) & 3
        return bc_color_palette(block & (2**64 - 1), False)[index]
    if fmt in (FMT_BC2, FMT_BC3):
        color_block = block >> 64
        index = (color_block >> (32 + 2 * n)) & 3
        rgba = list(bc_color_palette(color_block, True)[index])
        if fmt == FMT_BC2:
            rgba[3] = ((block >> (4 * n)) & 0xF) * 17
        else:
            rgba[3] = bc_alpha_palette(block & (2**64 - 1))[(block >> (16 + 3 * n)) & 7]
        return rgba
    if fmt == FMT_BC4:
        return [bc_alpha_palette(block)[(block >> (16 + 3 * n)) & 7], 0, 0, 255]
    red = bc_alpha_palette(block & (2**64 - 1))[(block >> (16 + 3 * n)) & 7]
    high = block >> 64
    green = bc_alpha_palette(high)[(high >> (16 + 3 * n)) & 7]
    return [red, green, 0, 255]


def decode(fmt, srgb_flag, bits):
    """FP32 RGBA of one texel from its little-endian bits (a whole block for BC)."""
    one = ONE32
    if fmt == FMT_RGBA8:
        codes = [(bits >> (8 * c)) & 0xFF for c in range(4)]
        return [srgb(v) if srgb_flag and c < 3 else unorm(v, 8) for c, v in enumerate(codes)]
    if fmt == FMT_RGB10A2:
        return [unorm(bits & 0x3FF, 10), unorm((bits >> 10) & 0x3FF, 10), unorm((bits >> 20) & 0x3FF, 10),
                unorm((bits >> 30) & 3, 2)]
    if fmt == FMT_RG16F:
        return [half_to_single(bits & 0xFFFF), half_to_single((bits >> 16) & 0xFFFF), 0, one]
    if fmt == FMT_RGBA16F:
        return [half_to_single((bits >> (16 * c)) & 0xFFFF) for c in range(4)]
    if fmt == FMT_R32F:
        return [flush(bits & 0xFFFFFFFF), 0, 0, one]
    raise ValueError(fmt)


def decode_bc(fmt, srgb_flag, block, n):
    codes = bc_texel(fmt, block, n)
    return [srgb(v) if srgb_flag and c < 3 else unorm(v, 8) for c, v in enumerate(codes)]


def bilinear(texels, alpha, beta):
    """texels: four RGBA lists in the order T00, T10, T01, T11."""
    w00 = exact_to_fp32(Fraction((256 - alpha) * (256 - beta), 65536))
    w10 = exact_to_fp32(Fraction(alpha * (256 - beta), 65536))
    w01 = exact_to_fp32(Fraction((256 - alpha) * beta, 65536))
    w11 = exact_to_fp32(Fraction(alpha * beta, 65536))
    out = []
    for c in range(4):
        first = fadd(fmul(w00, texels[0][c]), fmul(w10, texels[1][c]))
        second = fadd(fmul(w01, texels[2][c]), fmul(w11, texels[3][c]))
        out.append(fadd(first, second))
    return out


def corner(own, col, row):
    return [fmul(fadd(fadd(own[c], col[c]), row[c]), ONE_THIRD32) for c in range(4)]


def inverse_probes(count):
    return exact_to_fp32(Fraction(math.floor(Fraction(65536, count) + Fraction(1, 2)), 65536))


def lane_result(probes):
    """probes: list of (fine value, coarse value or None, frac) per probe, values as RGBA."""
    acc = None
    for fine, coarse, frac in probes:
        if coarse is None:
            value = fine
        else:
            w_fine = exact_to_fp32(Fraction(256 - frac, 256))
            w_coarse = exact_to_fp32(Fraction(frac, 256))
            value = [fadd(fmul(fine[c], w_fine), fmul(coarse[c], w_coarse)) for c in range(4)]
        acc = value if acc is None else [fadd(acc[c], value[c]) for c in range(4)]
    scale = inverse_probes(len(probes))
    return [single_to_half(fmul(acc[c], scale)) for c in range(4)]
