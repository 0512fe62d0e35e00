"""Reference model of the cube front and LOD steps, written from the specification's equations."""
import math
import struct
from fractions import Fraction

import numpy as np

OP_SAMPLE, OP_SAMPLE_BIAS, OP_SAMPLE_LOD, OP_SAMPLE_GRAD = 0, 1, 2, 3
VIEW_2D, VIEW_2D_ARRAY, VIEW_CUBE = 0, 1, 2
MIP_NONE, MIP_NEAREST, MIP_LINEAR = 0, 1, 2
STATUS_OK = 0
QNAN = 0x7FC00000

# log2 table on the top 7 mantissa bits, Q8.8
LOG2_MANT = [math.floor(256 * math.log2(1 + i / 128) + 0.5) for i in range(128)]


def bits_of(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def value_of(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def is_nan(bits):
    return (bits >> 23) & 0xFF == 0xFF and bits & 0x7FFFFF != 0


def is_denormal_or_zero(bits):
    return (bits >> 23) & 0xFF == 0


def flush(bits):
    """Denormal to signed zero."""
    return bits & 0x80000000 if is_denormal_or_zero(bits) else bits


def fp32_sub(a_bits, b_bits):
    """IEEE FP32 a - b, round to nearest even, denormals flushed on input and output."""
    a = np.float32(value_of(flush(a_bits)))
    b = np.float32(value_of(flush(b_bits)))
    with np.errstate(all="ignore"):
        result = np.float32(a - b)
    bits = int(result.view(np.uint32))
    if is_nan(bits):
        return QNAN
    return flush(bits)


def fp32_round(value):
    """Nonzero exact value to FP32, nearest even with an unbounded exponent, then flushed or overflowed."""
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    elif Fraction(2) ** (exponent + 1) <= magnitude:
        exponent += 1
    scaled = magnitude / Fraction(2) ** exponent * (1 << 23)
    mantissa = math.floor(scaled)
    remainder = scaled - mantissa
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and mantissa & 1):
        mantissa += 1
    if mantissa == 1 << 24:
        mantissa >>= 1
        exponent += 1
    if exponent < -126:
        return sign
    if exponent > 127:
        return sign | 0x7F800000
    return sign | ((exponent + 127) << 23) | (mantissa - (1 << 23))


def exact(bits):
    exponent = (bits >> 23) & 0xFF
    magnitude = Fraction((1 << 23) | (bits & 0x7FFFFF), 1 << 23) * Fraction(2) ** (exponent - 127)
    return -magnitude if bits >> 31 else magnitude


def is_inf(bits):
    return bits & 0x7FFFFFFF == 0x7F800000


def fp32_mul(a_bits, b_bits):
    a, b = flush(a_bits), flush(b_bits)
    sign = (a ^ b) & 0x80000000
    if is_nan(a) or is_nan(b):
        return QNAN
    if (is_inf(a) and is_denormal_or_zero(b)) or (is_inf(b) and is_denormal_or_zero(a)):
        return QNAN
    if is_inf(a) or is_inf(b):
        return sign | 0x7F800000
    if is_denormal_or_zero(a) or is_denormal_or_zero(b):
        return sign
    return fp32_round(exact(a) * exact(b))


def fp32_add(a_bits, b_bits):
    a, b = flush(a_bits), flush(b_bits)
    if is_nan(a) or is_nan(b):
        return QNAN
    if is_inf(a) and is_inf(b):
        return a if a == b else QNAN
    if is_inf(a):
        return a
    if is_inf(b):
        return b
    if is_denormal_or_zero(a) and is_denormal_or_zero(b):
        return a & b & 0x80000000
    if is_denormal_or_zero(b):
        return a
    if is_denormal_or_zero(a):
        return b
    total = exact(a) + exact(b)
    return 0 if total == 0 else fp32_round(total)


def halve(bits):
    exponent = (bits >> 23) & 0xFF
    if exponent == 0xFF:
        return bits
    if exponent <= 1:
        return bits & 0x80000000
    return bits - (1 << 23)


# Reciprocal seed table on mantissa bits [22:16]
T_RCP = [math.floor(65536 / (1 + (2 * k + 1) / 256) + 0.5) for k in range(128)]
ONE = 0x3F800000
TWO = 0x40000000
HALF = 0x3F000000


def from_fraction(value):
    return fp32_round(Fraction(value))


def reciprocal(m_bits):
    """q = 1/m: seed, two Newton-Raphson steps on x in [1, 2), then the exponent."""
    exponent = ((m_bits >> 23) & 0xFF) - 127
    x = (127 << 23) | (m_bits & 0x7FFFFF)
    y0 = from_fraction(Fraction(T_RCP[(m_bits >> 16) & 0x7F], 65536))
    y1 = fp32_mul(y0, fp32_add(TWO, negate(fp32_mul(x, y0))))
    y2 = fp32_mul(y1, fp32_add(TWO, negate(fp32_mul(x, y1))))
    q_exponent = ((y2 >> 23) & 0xFF) - exponent
    if q_exponent <= 0:
        return y2 & 0x80000000
    return (y2 & 0x807FFFFF) | (q_exponent << 23)


def negate(bits, flip=True):
    return bits ^ 0x80000000 if flip else bits


def clean(bits):
    return 0 if is_nan(bits) else flush(bits)


def no_nan(bits):
    return 0 if is_nan(bits) else bits


# Face table: (sc axis, sc negated, tc axis, tc negated) per face +X, -X, +Y, -Y, +Z, -Z
FACE_TABLE = {0: (2, True, 1, True), 1: (2, False, 1, True), 2: (0, False, 2, False),
              3: (0, False, 2, True), 4: (0, False, 1, True), 5: (0, True, 1, True)}


def cube_lane(direction, deriv_x, deriv_y):
    """Face, face coordinates and face-space derivatives of one lane from cleaned FP32 inputs."""
    infinite = [v & 0x7FFFFFFF == 0x7F800000 for v in direction]
    if any(infinite):
        direction = [(v & 0x80000000) | ONE if inf else 0 for v, inf in zip(direction, infinite)]
    size = [v & 0x7FFFFFFF for v in direction]
    if size[2] >= size[1] and size[2] >= size[0]:
        axis = 2
    elif size[1] >= size[0]:
        axis = 1
    else:
        axis = 0
    negative = bool(direction[axis] >> 31)
    face = 2 * axis + int(negative)
    out = {"layer": face, "dsdx": 0, "dtdx": 0, "dsdy": 0, "dtdy": 0}
    if size[axis] == 0:
        out.update(s=HALF, t=HALF)
        return out
    sc_axis, sc_negate, tc_axis, tc_negate = FACE_TABLE[face]
    q = reciprocal(size[axis])
    a = fp32_mul(negate(direction[sc_axis], sc_negate), q)
    b = fp32_mul(negate(direction[tc_axis], tc_negate), q)
    out["s"] = fp32_mul(fp32_add(a, ONE), HALF)
    out["t"] = fp32_mul(fp32_add(b, ONE), HALF)
    if any(infinite):
        return out
    for name, vector in (("x", deriv_x), ("y", deriv_y)):
        dm = negate(vector[axis], negative)
        for coord, ratio, src_axis, flip in (("s", a, sc_axis, sc_negate), ("t", b, tc_axis, tc_negate)):
            numerator = fp32_add(negate(vector[src_axis], flip), negate(fp32_mul(ratio, dm)))
            out[f"d{coord}d{name}"] = no_nan(fp32_mul(fp32_mul(q, numerator), HALF))
    return out


def sat16(value):
    return max(-32768, min(32767, value))


def log2_fp32(bits):
    """L(v): log2 |v| in Q8.8, zero for the most negative value and infinity for the largest."""
    exponent = (bits >> 23) & 0xFF
    if exponent == 0 or is_nan(bits):
        return -32768
    if exponent == 0xFF:
        return 32767
    return (exponent - 127) * 256 + LOG2_MANT[(bits >> 16) & 0x7F]


def log2_int(value):
    msb = value.bit_length() - 1
    index = ((value - (1 << msb)) * 128) >> msb
    return msb * 256 + LOG2_MANT[index]


LOG2_PROBES = [log2_int(k) for k in range(1, 17)]


def to_q88(bits):
    """FP32 to signed Q8.8, toward minus infinity, saturated; NaN and denormals are zero."""
    if is_nan(bits) or is_denormal_or_zero(bits):
        return 0
    value = value_of(bits)
    if math.isinf(value):
        return 32767 if value > 0 else -32768
    return max(-32768, min(32767, math.floor(value * 256)))


def array_layer(bits, layers_m1):
    if is_nan(bits) or is_denormal_or_zero(bits):
        return 0
    value = value_of(bits)
    if math.isinf(value):
        return layers_m1 if value > 0 else 0
    return max(0, min(layers_m1, math.floor(value + 0.5)))


def step_value(bits):
    if is_nan(bits):
        return 0
    return flush(bits)


def cube_front(quad):
    """quad_dsc dict to the quad_face dict."""
    req = quad["req"]
    tex = quad["tex"]
    op = req["op"]
    lanes = [{key: (clean(value) if key != "grad" else [clean(g) for g in value]) for key, value in lane.items()}
             for lane in req["lane"]]
    face = {
        "id": req["id"], "op": op, "null_quad": req["null_quad"], "status": req["status"],
        "desc_entry": quad["desc_entry"], "samp_entry": quad["samp_entry"],
        "tex": tex, "samp": quad["samp"], "lane": [],
    }
    coarse = {}
    for axis in ("s", "t", "r"):
        coarse[f"d{axis}dx"] = no_nan(fp32_sub(lanes[1][axis], lanes[0][axis]))
        coarse[f"d{axis}dy"] = no_nan(fp32_sub(lanes[2][axis], lanes[0][axis]))
    usable_cube = tex["view"] == VIEW_CUBE and not req["null_quad"] and req["status"] == STATUS_OK
    for lane in lanes:
        if op in (OP_SAMPLE, OP_SAMPLE_BIAS):
            deriv = dict(coarse)
        elif op == OP_SAMPLE_GRAD:
            deriv = dict(zip(("dsdx", "dtdx", "drdx", "dsdy", "dtdy", "drdy"), lane["grad"]))
        else:
            deriv = dict.fromkeys(("dsdx", "dtdx", "drdx", "dsdy", "dtdy", "drdy"), 0)
        out = {"s": lane["s"], "t": lane["t"], "lod": lane["lod"],
               "dsdx": deriv["dsdx"], "dtdx": deriv["dtdx"], "dsdy": deriv["dsdy"], "dtdy": deriv["dtdy"],
               "layer": array_layer(lane["r"], tex["layers_m1"]) if tex["view"] == VIEW_2D_ARRAY else 0}
        if usable_cube:
            out.update(cube_lane((lane["s"], lane["t"], lane["r"]),
                                 (deriv["dsdx"], deriv["dtdx"], deriv["drdx"]),
                                 (deriv["dsdy"], deriv["dtdy"], deriv["drdy"])))
        face["lane"].append(out)
    return face


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


def lod_lane(lane, op, tex, samp):
    """One active lane of the LOD step."""
    width_log = log2_int(tex["width_m1"] + 1)
    height_log = log2_int(tex["height_m1"] + 1)
    lod_fixed = to_q88(lane["lod"])
    max_aniso = samp["max_aniso"]

    if op == OP_SAMPLE_LOD:
        probes = 1
        x_major = True
        lambda_base = lod_fixed
    else:
        lux = sat16(log2_fp32(lane["dsdx"]) + width_log)
        lvx = sat16(log2_fp32(lane["dtdx"]) + height_log)
        luy = sat16(log2_fp32(lane["dsdy"]) + width_log)
        lvy = sat16(log2_fp32(lane["dtdy"]) + height_log)
        lx, ly = max(lux, lvx), max(luy, lvy)
        x_major = lx >= ly
        lmax, lmin = max(lx, ly), min(lx, ly)
        leta = min(lmax - lmin, LOG2_PROBES[max_aniso - 1])
        probes = next(n for n in range(1, 17) if LOG2_PROBES[n - 1] >= leta)
        lambda_base = sat16(lmax - leta)

    bias = signed16(samp["lod_bias"])
    if op == OP_SAMPLE_BIAS:
        bias += lod_fixed
    lam = sat16(lambda_base + bias)
    lam = min(max(lam, samp["min_lod"]), samp["max_lod"])

    levels_m1 = tex["levels_m1"]
    level, frac = 0, 0
    if samp["mip_mode"] == MIP_NEAREST:
        level = min(math.ceil((lam + 128) / 256) - 1, levels_m1)
    elif samp["mip_mode"] == MIP_LINEAR:
        level, frac = lam >> 8, lam & 0xFF
        if level >= levels_m1:
            level, frac = levels_m1, 0

    if probes == 1:
        step_s = step_t = 0
    elif x_major:
        step_s, step_t = step_value(lane["dsdx"]), step_value(lane["dtdx"])
    else:
        step_s, step_t = step_value(lane["dsdy"]), step_value(lane["dtdy"])

    return {
        "active": 1, "s": lane["s"], "t": lane["t"], "layer": lane["layer"],
        "linear": samp["mag_linear"] if lam <= 0 else samp["min_linear"],
        "level": level, "blend": int(frac != 0), "level_frac": frac, "probes": probes,
        "probe_ds": step_s, "probe_dt": step_t,
    }


INACTIVE = {"active": 0, "s": 0, "t": 0, "layer": 0, "linear": 0, "level": 0, "blend": 0,
            "level_frac": 0, "probes": 0, "probe_ds": 0, "probe_dt": 0}


def lod(face):
    """quad_face dict to the quad_lod dict."""
    out = {key: face[key] for key in ("id", "null_quad", "status", "desc_entry", "samp_entry", "tex", "samp")}
    usable = not face["null_quad"] and face["status"] == STATUS_OK
    lanes = []
    for index, lane in enumerate(face["lane"]):
        if usable and (face["id"]["lane_mask"] >> index) & 1:
            lanes.append(lod_lane(lane, face["op"], face["tex"], face["samp"]))
        else:
            lanes.append(dict(INACTIVE))
    out["lane"] = lanes
    out["max_probes"] = max([1] + [lane["probes"] for lane in lanes if lane["active"]])
    return out
