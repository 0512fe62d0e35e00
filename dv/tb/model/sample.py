"""Per-lane sampling arithmetic, with a float64 filter beside the FP32 one for the accuracy bound."""
import math
from dataclasses import dataclass, field

from . import tables
from .fp import (
    f16_bits_to_float,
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
    MIP_LINEAR,
    MIP_NEAREST,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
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
    value: tuple
    exact: tuple


@dataclass
class LaneResult:
    value: tuple = (0.0, 0.0, 0.0, 0.0)
    exact: tuple = (0.0, 0.0, 0.0, 0.0)
    fp16: tuple = (0, 0, 0, 0)
    plan: LanePlan = field(default_factory=LanePlan)


class LaneSampler:
    """Samples one lane. fetch(layer, level, x, y, key) returns a Texel and notes the line."""

    def __init__(self, desc, samp, fetch, border):
        self.desc = desc
        self.samp = samp
        self.fetch = fetch
        self.border = border

    def texel(self, layer, level, size_w, size_h, i, j, key):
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
        ci = min(max(i, 0), size_w - 1)
        cj = min(max(j, 0), size_h - 1)
        own = self.fetch(layer, level, ci, cj, key + (0,))
        face, x, y = seam(layer, i, cj, size_w)
        col = self.fetch(face, level, x, y, key + (1,))
        face, x, y = seam(layer, ci, j, size_w)
        row = self.fetch(face, level, x, y, key + (2,))
        value = tuple(fmul(fadd(fadd(own.value[c], col.value[c]), row.value[c]), tables.ONE_THIRD) for c in range(4))
        exact = tuple((own.exact[c] + col.exact[c] + row.exact[c]) / 3 for c in range(4))
        return Texel(value, exact)

    def level_value(self, geom, plan, s_fixed, t_fixed, level, key):
        desc = self.desc
        size_w = max(1, desc.width >> level)
        size_h = max(1, desc.height >> level)
        u = (s_fixed * size_w) >> 16
        v = (t_fixed * size_h) >> 16
        if not plan.linear:
            return self.texel(geom.layer, level, size_w, size_h, u >> 8, v >> 8, key + (0,))
        u1 = u - 128
        v1 = v - 128
        i0, j0 = u1 >> 8, v1 >> 8
        alpha, beta = u1 & 255, v1 & 255
        t00 = self.texel(geom.layer, level, size_w, size_h, i0, j0, key + (0,))
        t10 = self.texel(geom.layer, level, size_w, size_h, i0 + 1, j0, key + (1,))
        t01 = self.texel(geom.layer, level, size_w, size_h, i0, j0 + 1, key + (2,))
        t11 = self.texel(geom.layer, level, size_w, size_h, i0 + 1, j0 + 1, key + (3,))
        w00 = (256 - alpha) * (256 - beta) / 65536
        w10 = alpha * (256 - beta) / 65536
        w01 = (256 - alpha) * beta / 65536
        w11 = alpha * beta / 65536
        value = tuple(
            fadd(
                fadd(fmul(w00, t00.value[c]), fmul(w10, t10.value[c])),
                fadd(fmul(w01, t01.value[c]), fmul(w11, t11.value[c])),
            )
            for c in range(4)
        )
        exact = tuple(
            w00 * t00.exact[c] + w10 * t10.exact[c] + w01 * t01.exact[c] + w11 * t11.exact[c] for c in range(4)
        )
        return Texel(value, exact)

    def sample(self, op, geom, lod, lane):
        desc, samp = self.desc, self.samp
        plan = plan_lane(op, desc, samp, geom, lod)
        cube = geom.cube
        s_base = reduce(fix(geom.s, 24), samp.address_u, cube)
        t_base = reduce(fix(geom.t, 24), samp.address_v, cube)
        ds, dt = (geom.dsdx, geom.dtdx) if plan.major_x else (geom.dsdy, geom.dtdy)
        count = 1 if op == SAMPLE_LOD else plan.count
        plan.count = count
        total = None
        total_exact = None
        for index in range(1, count + 1):
            s_probe = reduce(s_base + probe_offset(count, index, ds), samp.address_u, cube)
            t_probe = reduce(t_base + probe_offset(count, index, dt), samp.address_v, cube)
            fine = self.level_value(geom, plan, s_probe, t_probe, plan.level, (index, 0, lane))
            if plan.blend:
                coarse = self.level_value(geom, plan, s_probe, t_probe, plan.level + 1, (index, 1, lane))
                keep = (256 - plan.frac) / 256
                take = plan.frac / 256
                value = tuple(fadd(fmul(fine.value[c], keep), fmul(coarse.value[c], take)) for c in range(4))
                exact = tuple(fine.exact[c] * keep + coarse.exact[c] * take for c in range(4))
            else:
                value, exact = fine.value, fine.exact
            if total is None:
                total, total_exact = value, exact
            else:
                total = tuple(fadd(total[c], value[c]) for c in range(4))
                total_exact = tuple(total_exact[c] + exact[c] for c in range(4))
        out = tuple(fmul(total[c], tables.AVERAGE[count]) for c in range(4))
        out_exact = tuple(total_exact[c] / count for c in range(4))
        return LaneResult(out, out_exact, tuple(f32_to_f16_bits(v) for v in out), plan)


def border_texel(samp):
    value = tuple(f16_bits_to_float(samp.border[c]) for c in range(4))
    return Texel(value, value)
