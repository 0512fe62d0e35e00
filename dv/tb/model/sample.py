"""Per-lane sampling arithmetic, with a float64 filter beside the exact one for the accuracy bound."""
import math
from dataclasses import dataclass, field

from . import tables
from .fp import (
    FP16_NAN,
    f16_bits_to_float,
    f16_ulp,
    f32_to_f16_bits,
    fadd,
    fix,
    fmul,
    fsub,
    ftz,
    nan_to_zero,
    q88,
    round_f32,
    sat16,
)
from .texture import (
    ADDR_CLAMP,
    ADDR_MIRROR,
    ADDR_WRAP,
    UNORM8_FORMATS,
    MIP_LINEAR,
    MIP_NEAREST,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
    channel_denominators,
)

SAMPLE = 0
SAMPLE_BIAS = 1
SAMPLE_LOD = 2
SAMPLE_GRAD = 3

FACE_POS_X, FACE_NEG_X, FACE_POS_Y, FACE_NEG_Y, FACE_POS_Z, FACE_NEG_Z = range(6)


def log2_q88(value):
    if value == 0.0:
        return -32768
    if math.isinf(value):
        return 32767
    mantissa, exponent = math.frexp(abs(value))
    fraction = 2.0 * mantissa - 1.0
    return 256 * (exponent - 1) + tables.T_LOG[math.floor(fraction * 128)]


def face_vector(face, x, y, z):
    """(sc, tc, m) of a vector for one face, negation flipping the sign only."""
    if face == FACE_POS_X:
        return -z, -y, x
    if face == FACE_NEG_X:
        return z, -y, -x
    if face == FACE_POS_Y:
        return x, z, y
    if face == FACE_NEG_Y:
        return x, -z, -y
    if face == FACE_POS_Z:
        return x, -y, z
    return -x, -y, -z


def select_face(x, y, z):
    if abs(z) >= abs(y) and abs(z) >= abs(x):
        return FACE_POS_Z if math.copysign(1.0, z) > 0 else FACE_NEG_Z
    if abs(y) >= abs(x):
        return FACE_POS_Y if math.copysign(1.0, y) > 0 else FACE_NEG_Y
    return FACE_POS_X if math.copysign(1.0, x) > 0 else FACE_NEG_X


def cube_reciprocal(m):
    mantissa, exponent = math.frexp(m)
    exponent -= 1
    x = 2.0 * mantissa
    y0 = tables.T_RCP_F32[math.floor((x - 1.0) * 128)]
    y1 = fmul(y0, fsub(2.0, fmul(x, y0)))
    y2 = fmul(y1, fsub(2.0, fmul(x, y1)))
    # exponent change only, flushed when below the normal range
    return ftz(round_f32(y2 * 2.0**-exponent))


@dataclass
class Geometry:
    s: float
    t: float
    dsdx: float
    dtdx: float
    dsdy: float
    dtdy: float
    layer: int
    cube: bool


def cube_geometry(s, t, r, dx, dy):
    x, y, z = s, t, r
    derivs = [dx, dy]
    if any(math.isinf(v) for v in (x, y, z)):
        x, y, z = (math.copysign(1.0, v) if math.isinf(v) else 0.0 for v in (x, y, z))
        derivs = [(0.0, 0.0, 0.0), (0.0, 0.0, 0.0)]
    face = select_face(x, y, z)
    sc, tc, m = face_vector(face, x, y, z)
    if m == 0.0:
        return Geometry(0.5, 0.5, 0.0, 0.0, 0.0, 0.0, face, True)
    q = cube_reciprocal(m)
    a = fmul(sc, q)
    b = fmul(tc, q)
    s_face = fmul(fadd(a, 1.0), 0.5)
    t_face = fmul(fadd(b, 1.0), 0.5)
    out = []
    for vector in derivs:
        dsc, dtc, dm = face_vector(face, *vector)
        dsd = fmul(fmul(q, fsub(dsc, fmul(a, dm))), 0.5)
        dtd = fmul(fmul(q, fsub(dtc, fmul(b, dm))), 0.5)
        out += [nan_to_zero(dsd), nan_to_zero(dtd)]
    return Geometry(s_face, t_face, out[0], out[1], out[2], out[3], face, True)


def quad_geometry(op, desc, s, t, r, grad):
    """Coordinates, derivatives and layer of the four lanes, from cleaned inputs."""
    lanes = range(4)
    if op in (SAMPLE, SAMPLE_BIAS):
        diff = [[nan_to_zero(fsub(c[1], c[0])), nan_to_zero(fsub(c[2], c[0]))] for c in (s, t, r)]
        dx = [(diff[0][0], diff[1][0], diff[2][0])] * 4
        dy = [(diff[0][1], diff[1][1], diff[2][1])] * 4
    elif op == SAMPLE_GRAD:
        dx = [(grad[lane][0], grad[lane][1], grad[lane][2]) for lane in lanes]
        dy = [(grad[lane][3], grad[lane][4], grad[lane][5]) for lane in lanes]
    else:
        dx = dy = [(0.0, 0.0, 0.0)] * 4
    out = []
    for lane in lanes:
        if desc.view == VIEW_CUBE:
            out.append(cube_geometry(s[lane], t[lane], r[lane], dx[lane], dy[lane]))
            continue
        layer = 0
        if desc.view == VIEW_2D_ARRAY:
            value = r[lane]
            rounded = value if math.isinf(value) else math.floor(value + 0.5)
            layer = int(min(max(rounded, 0), desc.layers - 1))
        out.append(Geometry(s[lane], t[lane], dx[lane][0], dx[lane][1], dy[lane][0], dy[lane][1], layer, False))
    return out


@dataclass
class LanePlan:
    """Discrete choices of one lane."""

    level: int = 0
    blend: bool = False
    frac: int = 0
    count: int = 1
    major_x: bool = True
    linear: bool = False
    lam: int = 0


def plan_lane(op, desc, samp, geom, lod):
    plan = LanePlan()
    if op == SAMPLE_LOD:
        lambda_base = q88(lod)
    else:
        lw = log2_q88(float(desc.width))
        lh = log2_q88(float(desc.height))
        lux = sat16(log2_q88(geom.dsdx) + lw)
        lvx = sat16(log2_q88(geom.dtdx) + lh)
        luy = sat16(log2_q88(geom.dsdy) + lw)
        lvy = sat16(log2_q88(geom.dtdy) + lh)
        lx = max(lux, lvx)
        ly = max(luy, lvy)
        plan.major_x = lx >= ly
        lmax, lmin = max(lx, ly), min(lx, ly)
        leta = min(lmax - lmin, tables.LOGK[samp.max_aniso])
        plan.count = next(n for n in range(1, 17) if tables.LOGK[n] >= leta)
        lambda_base = sat16(lmax - leta)
    shader_bias = q88(lod) if op == SAMPLE_BIAS else 0
    lambda1 = sat16(lambda_base + samp.lod_bias + shader_bias)
    lam = min(max(lambda1, samp.min_lod), samp.max_lod)
    plan.lam = lam
    plan.linear = bool(samp.mag_linear if lam <= 0 else samp.min_linear)
    top = 256 * (desc.levels - 1)
    if samp.mip_mode == MIP_NEAREST:
        plan.level = (min(max(lam, 0), top) + 127) >> 8
    elif samp.mip_mode == MIP_LINEAR:
        d = min(max(lam, 0), top)
        plan.level = d >> 8
        plan.frac = d & 255
        plan.blend = plan.frac != 0
    return plan


def reduce(value, mode, cube):
    if cube:
        return min(max(value, 0), (1 << 24) - 1)
    if mode in (ADDR_WRAP, ADDR_MIRROR):
        if math.isinf(value):
            return 0
        return value % ((1 << 24) if mode == ADDR_WRAP else (1 << 25))
    return min(max(value, -(1 << 25)), 3 << 24)


def probe_offset(count, index, derivative):
    if count == 1 or derivative == 0.0 or math.isinf(derivative):
        return 0
    return math.floor(tables.PROBE[count][index] * derivative * 256)


def map_index(index, size, mode):
    """Index within the level, or None for a texel outside it under BORDER."""
    if mode == ADDR_WRAP:
        return index % size
    if mode == ADDR_MIRROR:
        n = index % (2 * size)
        return n if n < size else 2 * size - 1 - n
    if mode == ADDR_CLAMP:
        return min(max(index, 0), size - 1)
    return index if 0 <= index < size else None


# Cube seams: (face, edge) -> (neighbour face, column and row as functions of k and W)
SEAMS = {
    (FACE_POS_X, "i-"): (FACE_POS_Z, lambda k, w: (w - 1, k)),
    (FACE_POS_X, "i+"): (FACE_NEG_Z, lambda k, w: (0, k)),
    (FACE_POS_X, "j-"): (FACE_POS_Y, lambda k, w: (w - 1, w - 1 - k)),
    (FACE_POS_X, "j+"): (FACE_NEG_Y, lambda k, w: (w - 1, k)),
    (FACE_NEG_X, "i-"): (FACE_NEG_Z, lambda k, w: (w - 1, k)),
    (FACE_NEG_X, "i+"): (FACE_POS_Z, lambda k, w: (0, k)),
    (FACE_NEG_X, "j-"): (FACE_POS_Y, lambda k, w: (0, k)),
    (FACE_NEG_X, "j+"): (FACE_NEG_Y, lambda k, w: (0, w - 1 - k)),
    (FACE_POS_Y, "i-"): (FACE_NEG_X, lambda k, w: (k, 0)),
    (FACE_POS_Y, "i+"): (FACE_POS_X, lambda k, w: (w - 1 - k, 0)),
    (FACE_POS_Y, "j-"): (FACE_NEG_Z, lambda k, w: (w - 1 - k, 0)),
    (FACE_POS_Y, "j+"): (FACE_POS_Z, lambda k, w: (k, 0)),
    (FACE_NEG_Y, "i-"): (FACE_NEG_X, lambda k, w: (w - 1 - k, w - 1)),
    (FACE_NEG_Y, "i+"): (FACE_POS_X, lambda k, w: (k, w - 1)),
    (FACE_NEG_Y, "j-"): (FACE_POS_Z, lambda k, w: (k, w - 1)),
    (FACE_NEG_Y, "j+"): (FACE_NEG_Z, lambda k, w: (w - 1 - k, w - 1)),
    (FACE_POS_Z, "i-"): (FACE_NEG_X, lambda k, w: (w - 1, k)),
    (FACE_POS_Z, "i+"): (FACE_POS_X, lambda k, w: (0, k)),
    (FACE_POS_Z, "j-"): (FACE_POS_Y, lambda k, w: (k, w - 1)),
    (FACE_POS_Z, "j+"): (FACE_NEG_Y, lambda k, w: (k, 0)),
    (FACE_NEG_Z, "i-"): (FACE_POS_X, lambda k, w: (w - 1, k)),
    (FACE_NEG_Z, "i+"): (FACE_NEG_X, lambda k, w: (0, k)),
    (FACE_NEG_Z, "j-"): (FACE_POS_Y, lambda k, w: (w - 1 - k, 0)),
    (FACE_NEG_Z, "j+"): (FACE_NEG_Y, lambda k, w: (w - 1 - k, w - 1)),
}


def seam(face, i, j, size):
    if i < 0 or i >= size:
        neighbour, place = SEAMS[(face, "i-" if i < 0 else "i+")]
        return (neighbour,) + place(j, size)
    neighbour, place = SEAMS[(face, "j-" if j < 0 else "j+")]
    return (neighbour,) + place(i, size)


@dataclass
class Texel:
    """Channel values as the filter weighs them, and the exact values of the float64 path."""

    value: tuple
    exact: tuple


@dataclass
class LaneResult:
    value: tuple = (0.0, 0.0, 0.0, 0.0)
    exact: tuple = (0.0, 0.0, 0.0, 0.0)
    fp16: tuple = (0, 0, 0, 0)
    plan: LanePlan = field(default_factory=LanePlan)
    sums: tuple = (0, 0, 0, 0)


@dataclass
class Tap:
    """One tap: its weight v_k, its bilinear weight u_k for the float64 path, and its texel."""

    weight: int
    bilinear: int
    texel: Texel
    corner: bool = False


class Accumulator:
    """The exact sum A of one lane and channel, with its NaN and infinity flags."""

    def __init__(self):
        self.total = 0
        self.nan = False
        self.plus = False
        self.minus = False

    def add(self, weight, value):
        if value != value:
            self.nan = True
        elif math.isinf(value):
            if weight == 0:
                self.nan = True
            elif value > 0:
                self.plus = True
            else:
                self.minus = True
        else:
            # exact in binary64: a 26-bit weight times a 24-bit significand
            product = math.floor(weight * abs(value) * 2.0**24)
            self.total += -product if value < 0 else product

    def result(self, q):
        """(value before rounding, FP16 bits) for the final scale Q = 3 * N * D."""
        if self.nan or (self.plus and self.minus):
            return math.nan, FP16_NAN
        if self.plus:
            return math.inf, 0x7C00
        if self.minus:
            return -math.inf, 0xFC00
        if self.total == 0:
            return 0.0, 0
        magnitude = abs(self.total)
        top = magnitude.bit_length() - 1
        a = magnitude >> (top - 15) if top >= 15 else magnitude << (15 - top)
        value = math.ldexp(a * tables.SCALE[q], top + tables.scale_shift(q) - 78)
        if self.total < 0:
            value = -value
        return value, f32_to_f16_bits(value)


class LaneSampler:
    """Samples one lane. fetch(layer, level, x, y, key) returns a Texel and notes the line."""

    def __init__(self, desc, samp, fetch, border):
        self.desc = desc
        self.samp = samp
        self.fetch = fetch
        self.denominators = channel_denominators(desc.fmt, desc.srgb)
        self.border = Texel(tuple(border[c] * self.denominators[c] for c in range(4)), border)

    def texel(self, layer, level, size_w, size_h, i, j, key):
        """The texel at (i, j), or None for a cube corner texel, which the filter folds into the others."""
        desc, samp = self.desc, self.samp
        if desc.view != VIEW_CUBE:
            x = map_index(i, size_w, samp.address_u)
            y = map_index(j, size_h, samp.address_v)
            if x is None or y is None:
                return self.border
            return self.fetch(layer, level, x, y, key)
        inside_i = 0 <= i < size_w
        inside_j = 0 <= j < size_h
        if inside_i and inside_j:
            return self.fetch(layer, level, i, j, key)
        if inside_i or inside_j:
            face, x, y = seam(layer, i, j, size_w)
            return self.fetch(face, level, x, y, key)
        return None

    def level_taps(self, geom, plan, s_fixed, t_fixed, level, key):
        """Taps of one probe at one level with their weights v_k (three times the bilinear weight)."""
        desc = self.desc
        size_w = max(1, desc.width >> level)
        size_h = max(1, desc.height >> level)
        u = (s_fixed * size_w) >> 16
        v = (t_fixed * size_h) >> 16
        if not plan.linear:
            texel = self.texel(geom.layer, level, size_w, size_h, u >> 8, v >> 8, key + (0,))
            return [Tap(3 * 65536, 65536, texel)]
        u1 = u - 128
        v1 = v - 128
        i0, j0 = u1 >> 8, v1 >> 8
        alpha, beta = u1 & 255, v1 & 255
        weights = [(256 - alpha) * (256 - beta), alpha * (256 - beta), (256 - alpha) * beta, alpha * beta]
        places = [(i0, j0), (i0 + 1, j0), (i0, j0 + 1), (i0 + 1, j0 + 1)]
        texels = [
            self.texel(geom.layer, level, size_w, size_h, i, j, key + (tap,)) for tap, (i, j) in enumerate(places)
        ]
        corner = next((tap for tap, texel in enumerate(texels) if texel is None), None)
        taps = []
        for tap, texel in enumerate(texels):
            if corner is None:
                taps.append(Tap(3 * weights[tap], weights[tap], texel))
            elif tap == corner:
                # the float64 path still takes the corner as the average of the other three
                exact = tuple(sum(texels[k].exact[c] for k in range(4) if k != corner) / 3 for c in range(4))
                taps.append(Tap(0, weights[tap], Texel((0.0,) * 4, exact), corner=True))
            else:
                taps.append(Tap(3 * weights[tap] + weights[corner], weights[tap], texel))
        return taps

    def sample(self, op, geom, lod, lane):
        desc, samp = self.desc, self.samp
        plan = plan_lane(op, desc, samp, geom, lod)
        cube = geom.cube
        s_base = reduce(fix(geom.s, 24), samp.address_u, cube)
        t_base = reduce(fix(geom.t, 24), samp.address_v, cube)
        ds, dt = (geom.dsdx, geom.dtdx) if plan.major_x else (geom.dsdy, geom.dtdy)
        count = 1 if op == SAMPLE_LOD else plan.count
        plan.count = count
        sums = [Accumulator() for _ in range(4)]
        total_exact = [0.0] * 4
        for index in range(1, count + 1):
            s_probe = reduce(s_base + probe_offset(count, index, ds), samp.address_u, cube)
            t_probe = reduce(t_base + probe_offset(count, index, dt), samp.address_v, cube)
            levels = [(plan.level, 256 - plan.frac if plan.blend else 256, 0)]
            if plan.blend:
                levels.append((plan.level + 1, plan.frac, 1))
            for level, level_weight, coarse in levels:
                taps = self.level_taps(geom, plan, s_probe, t_probe, level, (index, coarse, lane))
                for tap in taps:
                    if tap.corner:
                        continue
                    for c in range(4):
                        sums[c].add(level_weight * tap.weight, tap.texel.value[c])
                bilinear = self.float64_level(taps)
                for c in range(4):
                    total_exact[c] += bilinear[c] * level_weight / 256
        values, bits = [], []
        for c in range(4):
            value, code = sums[c].result(3 * count * self.denominators[c])
            values.append(value)
            bits.append(code)
        out_exact = tuple(total_exact[c] / count for c in range(4))
        return LaneResult(tuple(values), out_exact, tuple(bits), plan, tuple(acc.total for acc in sums))

    @staticmethod
    def float64_level(taps):
        """Float64 value of one probe at one level, with the float64 bilinear weights."""
        if len(taps) == 1:
            return taps[0].texel.exact
        return tuple(sum(tap.bilinear / 65536 * tap.texel.exact[c] for tap in taps) for c in range(4))


def border_texel(samp):
    """The border colour as FP16 values."""
    return tuple(f16_bits_to_float(samp.border[c]) for c in range(4))


def accuracy_bound(fmt, srgb, channel, exact):
    """Allowed |h - f| of one result channel: one UNORM8 code, or 2 FP16 ULP of the float64 value."""
    if fmt in UNORM8_FORMATS and not (srgb and channel < 3):
        return 1 / 255
    return 2 * f16_ulp(exact)
