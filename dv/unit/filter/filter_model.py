"""Texel conversion and filtering as the Sampling arithmetic section of the interface document defines them."""
import math
import struct
from fractions import Fraction

QNAN16 = 0x7E00
POS_INF16 = 0x7C00
NEG_INF16 = 0xFC00

FMT_RGBA8, FMT_RGB10A2, FMT_RG16F, FMT_RGBA16F, FMT_R32F = 0, 1, 2, 3, 4
FMT_BC1, FMT_BC2, FMT_BC3, FMT_BC4, FMT_BC5 = 5, 6, 7, 8, 9

SRGB_BITS = 13
R32F_INF_EXP = 16


class Value:
    """A converted channel: finite with an exact value, or an infinity or NaN."""

    def __init__(self, x=Fraction(0), inf=0, nan=False):
        self.x = Fraction(x)
        self.inf = inf
        self.nan = nan

    def __repr__(self):
        return "nan" if self.nan else ("%+dinf" % self.inf if self.inf else str(float(self.x)))


def srgb_linear(code):
    c = code / 255.0
    return c / 12.92 if c <= 0.04045 else ((c + 0.055) / 1.055) ** 2.4


def srgb_table(code):
    if code == 0:
        return Fraction(0)
    exact = Fraction(srgb_linear(code))
    exponent = math.floor(math.log2(exact))
    scaled = exact * Fraction(2) ** (SRGB_BITS - 1 - exponent)
    return math.floor(scaled + Fraction(1, 2)) * Fraction(2) ** (exponent - SRGB_BITS + 1)


def half_value(half):
    sign = -1 if half >> 15 else 1
    exponent = (half >> 10) & 0x1F
    mant = half & 0x3FF
    if exponent == 0x1F:
        return Value(nan=True) if mant else Value(inf=sign)
    if exponent == 0:
        return Value(sign * Fraction(mant, 1 << 24))
    return Value(sign * Fraction(mant | 0x400) * Fraction(2) ** (exponent - 25))


def single_value(bits):
    sign = -1 if bits >> 31 & 1 else 1
    exponent = (bits >> 23) & 0xFF
    mant = bits & 0x7FFFFF
    if exponent == 0xFF and mant:
        return Value(nan=True)
    if exponent == 0:
        return Value(0)
    if exponent - 127 >= R32F_INF_EXP:
        return Value(inf=sign)
    return Value(sign * Fraction(mant | 0x800000) * Fraction(2) ** (exponent - 150))


def denominators(fmt, srgb_flag):
    if fmt == FMT_RGB10A2:
        return [1023, 1023, 1023, 3]
    if fmt in (FMT_RG16F, FMT_RGBA16F, FMT_R32F):
        return [1, 1, 1, 1]
    return [1 if srgb_flag and c < 3 else 255 for c in range(4)]


def codes_value(codes, srgb_flag):
    return [Value(srgb_table(v)) if srgb_flag and c < 3 else Value(v) for c, v in enumerate(codes)]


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
    """Channel values of one texel from its little-endian bits."""
    if fmt == FMT_RGBA8:
        return codes_value([(bits >> (8 * c)) & 0xFF for c in range(4)], srgb_flag)
    if fmt == FMT_RGB10A2:
        return [Value((bits >> (10 * c)) & 0x3FF) for c in range(3)] + [Value((bits >> 30) & 3)]
    if fmt == FMT_RG16F:
        return [half_value(bits & 0xFFFF), half_value((bits >> 16) & 0xFFFF), Value(0), Value(1)]
    if fmt == FMT_RGBA16F:
        return [half_value((bits >> (16 * c)) & 0xFFFF) for c in range(4)]
    if fmt == FMT_R32F:
        return [single_value(bits & 0xFFFFFFFF), Value(0), Value(0), Value(1)]
    raise ValueError(fmt)


def decode_bc(fmt, srgb_flag, block, n):
    return codes_value(bc_texel(fmt, block, n), srgb_flag)


def border_values(color, fmt, srgb_flag):
    """The FP16 border colour scaled by each channel's denominator."""
    out = []
    for c, denominator in enumerate(denominators(fmt, srgb_flag)):
        value = half_value((color >> (16 * c)) & 0xFFFF)
        out.append(Value(value.x * denominator, value.inf, value.nan))
    return out


def end_constant(q):
    k = -math.ceil(math.log2(q))
    constant = math.floor(Fraction(2) ** (15 - k) / q + Fraction(1, 2))
    assert 1 << 15 <= constant < 1 << 16
    return constant, k


def round_half(value):
    """RNE of a rational to FP16."""
    sign = 0x8000 if value < 0 else 0
    mag = abs(value)
    if mag == 0:
        return sign
    exponent = max(math.floor(math.log2(mag)), -14)
    while Fraction(2) ** exponent > mag and exponent > -14:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= mag:
        exponent += 1
    step = Fraction(2) ** (exponent - 10)
    units = mag / step
    whole = math.floor(units)
    rest = units - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole & 1):
        whole += 1
    result = whole * step
    if result >= 65520 or result > 65504:
        return sign | 0x7C00
    if result < Fraction(2) ** -14:
        return sign | int(result * (1 << 24))
    e = math.floor(math.log2(result))
    mant = int(result / Fraction(2) ** (e - 10)) - 0x400
    return sign | ((e + 15) << 10) | mant


class Lane:
    """Exact accumulator of one lane over the passes of a quad."""

    def __init__(self):
        self.acc = [0, 0, 0, 0]
        self.nan = [False] * 4
        self.pos_inf = [False] * 4
        self.neg_inf = [False] * 4
        self.negative = [False] * 4
        self.probes = 1

    def add(self, texels, linear, alpha, beta, level_weight, corner=None):
        """texels: RGBA lists of Value in the order T00, T10, T01, T11 (only T00 for nearest)."""
        if linear:
            u = [(256 - alpha) * (256 - beta), alpha * (256 - beta), (256 - alpha) * beta, alpha * beta]
        else:
            u = [65536]
        v = [3 * w for w in u]
        if corner is not None:
            v = [0 if k == corner else 3 * u[k] + u[corner] for k in range(4)]
        for k, weight in enumerate(v):
            if k == corner:
                continue
            weight *= level_weight
            for c in range(4):
                x = texels[k][c]
                if x.nan or (x.inf and weight == 0):
                    self.nan[c] = True
                elif x.inf > 0:
                    self.pos_inf[c] = True
                elif x.inf < 0:
                    self.neg_inf[c] = True
                else:
                    self.negative[c] = self.negative[c] or x.x < 0
                    term = math.floor(weight * abs(x.x) * (1 << 24))
                    self.acc[c] += -term if x.x < 0 else term

    def result(self, denominator):
        out = []
        for c in range(4):
            if self.nan[c] or (self.pos_inf[c] and self.neg_inf[c]):
                out.append(QNAN16)
            elif self.pos_inf[c]:
                out.append(POS_INF16)
            elif self.neg_inf[c]:
                out.append(NEG_INF16)
            else:
                out.append(finish(self.acc[c], self.probes, denominator[c]))
        return out


def finish(acc, probes, denominator):
    assert abs(acc) < 1 << 80
    if acc == 0:
        return 0
    constant, k = end_constant(3 * probes * denominator)
    top = abs(acc).bit_length() - 1
    significand = abs(acc) >> (top - 15) if top >= 15 else abs(acc) << (15 - top)
    value = significand * constant * Fraction(2) ** (top + k - 78)
    return round_half(-value if acc < 0 else value)


def codes64(codes, srgb_flag):
    return [srgb_linear(v) if srgb_flag and c < 3 else v / 255 for c, v in enumerate(codes)]


def decode64(fmt, srgb_flag, bits):
    """Exact texel values in float64, for finite texels."""
    if fmt == FMT_RGBA8:
        return codes64([(bits >> (8 * c)) & 0xFF for c in range(4)], srgb_flag)
    if fmt == FMT_RGB10A2:
        return [((bits >> (10 * c)) & 0x3FF) / 1023 for c in range(3)] + [((bits >> 30) & 3) / 3]
    if fmt == FMT_RG16F:
        return [half_float(bits & 0xFFFF), half_float((bits >> 16) & 0xFFFF), 0.0, 1.0]
    if fmt == FMT_RGBA16F:
        return [half_float((bits >> (16 * c)) & 0xFFFF) for c in range(4)]
    if fmt == FMT_R32F:
        return [struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0], 0.0, 0.0, 1.0]
    raise ValueError(fmt)


def decode_bc64(fmt, srgb_flag, block, n):
    return codes64(bc_texel(fmt, block, n), srgb_flag)


def border64(color):
    return [half_float((color >> (16 * c)) & 0xFFFF) for c in range(4)]


class Lane64:
    """The float64 equations of the accuracy target for one lane."""

    def __init__(self):
        self.acc = [0.0, 0.0, 0.0, 0.0]
        self.probes = 1

    def add(self, texels, linear, alpha, beta, level_weight, corner=None):
        """texels: RGBA lists of float64 values, T00, T10, T01, T11."""
        if corner is not None:
            own, col, row = texels[corner ^ 3], texels[corner ^ 2], texels[corner ^ 1]
            texels = list(texels)
            texels[corner] = [(own[c] + col[c] + row[c]) / 3 for c in range(4)]
        if linear:
            a, b = alpha / 256, beta / 256
            w = [(1 - a) * (1 - b), a * (1 - b), (1 - a) * b, a * b]
        else:
            w = [1.0]
        for c in range(4):
            self.acc[c] += sum(w[k] * texels[k][c] for k in range(len(w))) * (level_weight / 256)

    def result(self):
        return [a / self.probes for a in self.acc]


def half_float(half):
    value = half_value(half)
    if value.nan:
        return math.nan
    if value.inf:
        return math.inf * value.inf
    return float(value.x)


def within_bound(half, f, unorm8):
    """The accuracy target: one code for UNORM8 channels in [0, 1], 2 ULP for the others."""
    h = half_float(half)
    if unorm8 and 0 <= f <= 1:
        return abs(h - f) <= 1 / 255
    ulp = 2.0 ** (max(math.floor(math.log2(abs(f))), -14) - 10) if f != 0 else 2.0**-24
    return abs(h - f) <= 2 * ulp
