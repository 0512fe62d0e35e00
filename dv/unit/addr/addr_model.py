"""Reference model of texture addressing, written from the specification in exact rationals."""
from dataclasses import dataclass, field
from fractions import Fraction
from math import floor

LANES = 4
TEXELS = 16
LINE_VA_BITS = 41
MAX_ANISO = 16

WRAP, MIRROR, CLAMP, BORDER = range(4)
FACE = 4  # the reduction and index rule of a cube face
VIEW_2D, VIEW_2D_ARRAY, VIEW_CUBE = range(3)
RGBA8, RGB10A2, RG16F, RGBA16F, R32F, BC1, BC2, BC3, BC4, BC5, BC6H_UF16, BC6H_SF16, BC7 = range(13)
STATUS_OK = 0


# Struct layouts of abt_pkg, first field at the most significant end
def array(count, element):
    return ("array", count, element)


QUAD_ID = [("slot", 5), ("beat", 3), ("warp_id", 6), ("lane_mask", 4), ("desc_index", 16)]
TEX = [("level_offset", array(15, 26)), ("layer_stride", 26), ("base_line", 41), ("format", 4),
       ("srgb", 1), ("view", 2), ("width_m1", 14), ("height_m1", 14), ("layers_m1", 11),
       ("levels_m1", 4)]
SAMP = [("mag_linear", 1), ("min_linear", 1), ("mip_mode", 2), ("address_u", 2),
        ("address_v", 2), ("max_aniso", 5), ("lod_bias", 16), ("min_lod", 12), ("max_lod", 12)]
LANE_LOD = [("active", 1), ("s", 32), ("t", 32), ("layer", 11), ("linear", 1), ("level", 4),
            ("blend", 1), ("level_frac", 8), ("probes", 5), ("probe_ds", 32), ("probe_dt", 32)]
QUAD_LOD = [("id", QUAD_ID), ("null_quad", 1), ("status", 3), ("desc_entry", 6),
            ("samp_entry", 6), ("tex", TEX), ("samp", SAMP), ("max_probes", 5),
            ("lane", array(LANES, LANE_LOD))]
TEXEL_REF = [("valid", 1), ("border", 1), ("corner", 1), ("line", 2), ("bank", 3), ("word", 1),
             ("half", 1), ("block_texel", 4)]
WEIGHT = [("active", 1), ("linear", 1), ("alpha", 8), ("beta", 8), ("coarse", 1), ("blend", 1),
          ("level_frac", 8), ("probes", 5)]
PASS_INFO = [("id", QUAD_ID), ("status", 3), ("desc_entry", 6), ("samp_entry", 6),
             ("format", 4), ("srgb", 1), ("weight", array(LANES, WEIGHT))]
MARK = [("first_sub", 1), ("last_sub", 1), ("last_pass", 1), ("null_pass", 1)]
SUBPASS = [("mark", MARK), ("info", PASS_INFO), ("line_valid", 4),
           ("line_va", array(4, LINE_VA_BITS)), ("texel", array(TEXELS, TEXEL_REF))]


def width_of(spec):
    if isinstance(spec, int):
        return spec
    if isinstance(spec, tuple):
        return spec[1] * width_of(spec[2])
    return sum(width_of(s) for _, s in spec)


def pack(spec, value):
    if isinstance(spec, int):
        assert 0 <= value < (1 << spec), (value, spec)
        return value
    if isinstance(spec, tuple):
        _, count, element = spec
        out = 0
        for i in reversed(range(count)):
            out = (out << width_of(element)) | pack(element, value[i])
        return out
    out = 0
    for name, sub in spec:
        out = (out << width_of(sub)) | pack(sub, value[name])
    return out


def unpack(spec, bits):
    if isinstance(spec, int):
        return bits & ((1 << spec) - 1)
    if isinstance(spec, tuple):
        _, count, element = spec
        w = width_of(element)
        return [unpack(element, bits >> (i * w)) for i in range(count)]
    out = {}
    shift = width_of(spec)
    for name, sub in spec:
        shift -= width_of(sub)
        out[name] = unpack(sub, bits >> shift)
    return out


def zero(spec):
    return unpack(spec, 0)


# Texture layout
def tile_of(fmt):
    """Tile size in texels and the size of one texel or block in bytes."""
    if fmt == RGBA16F:
        return 4, 4, 8, False
    if fmt in (BC1, BC4):
        return 16, 16, 8, True
    if fmt in (BC2, BC3, BC5, BC6H_UF16, BC6H_SF16, BC7):
        return 16, 8, 16, True
    return 8, 4, 4, False


def level_size(extent, level):
    return max(1, extent >> level)


def ceil_div(a, b):
    return -(-a // b)


def tiles_per_row(fmt, width):
    tw, _, _, _ = tile_of(fmt)
    return ceil_div(width, tw)


def level_table(fmt, width, height, levels):
    """Level offsets and layer stride in 128-byte lines."""
    tw, th, _, _ = tile_of(fmt)
    offsets = []
    total = 0
    for level in range(levels):
        offsets.append(total)
        total += ceil_div(level_size(width, level), tw) * ceil_div(level_size(height, level), th)
    return offsets, total


# FP32 inputs
def fp32_decode(bits):
    sign = bits >> 31
    exponent = (bits >> 23) & 0xFF
    mantissa = bits & 0x7FFFFF
    if exponent == 0xFF:
        return "nan" if mantissa else ("-inf" if sign else "+inf")
    if exponent == 0:
        return Fraction(0)
    value = Fraction((1 << 23) | mantissa) * Fraction(2) ** (exponent - 150)
    return -value if sign else value


def floor_fixed(value):
    return Fraction(floor(value * (1 << 24)), 1 << 24)


def reduce_mode(value, mode):
    if mode == WRAP:
        return value - floor(value)
    if mode == MIRROR:
        return value - 2 * floor(value / 2)
    if mode == FACE:
        return min(max(value, Fraction(0)), 1 - Fraction(1, 1 << 24))
    return min(max(value, Fraction(-2)), Fraction(3))


def reduce_coord(bits, mode):
    value = fp32_decode(bits)
    if value == "nan":
        return Fraction(0)
    if value in ("+inf", "-inf"):
        if mode in (WRAP, MIRROR):
            return Fraction(0)
        return reduce_mode(Fraction(1 << 30) * (1 if value == "+inf" else -1), mode)
    return reduce_mode(floor_fixed(value), mode)


def probe_position(count, index):
    """i / (N + 1) - 1/2 with 16 fraction bits, rounded to nearest."""
    return Fraction(floor(Fraction(index << 16, count + 1) + Fraction(1, 2)) - (1 << 15), 1 << 16)


def probe_offset(count, index, step_bits):
    step = fp32_decode(step_bits)
    if isinstance(step, str):
        return Fraction(0)
    return floor_fixed(probe_position(count, index) * step)


def map_index(index, mode, size):
    """Texel index after the address mode, or None for a border texel."""
    if mode == WRAP:
        return index % size
    if mode == MIRROR:
        t = index % (2 * size) - size
        return (size - 1) - (t if t >= 0 else -(1 + t))
    if mode == CLAMP:
        return min(max(index, 0), size - 1)
    if mode == FACE:
        return index
    return index if 0 <= index < size else None


# Neighbour face and its (column, row) per face and edge, from the seam table;
# "k" is the index kept inside the face and "f" stands for W - 1 - k
SEAMS = {
    0: {"i-": (4, "W", "k"), "i+": (5, "0", "k"), "j-": (2, "W", "f"), "j+": (3, "W", "k")},
    1: {"i-": (5, "W", "k"), "i+": (4, "0", "k"), "j-": (2, "0", "k"), "j+": (3, "0", "f")},
    2: {"i-": (1, "k", "0"), "i+": (0, "f", "0"), "j-": (5, "f", "0"), "j+": (4, "k", "0")},
    3: {"i-": (1, "f", "W"), "i+": (0, "k", "W"), "j-": (4, "k", "W"), "j+": (5, "f", "W")},
    4: {"i-": (1, "W", "k"), "i+": (0, "0", "k"), "j-": (2, "k", "W"), "j+": (3, "k", "0")},
    5: {"i-": (0, "W", "k"), "i+": (1, "0", "k"), "j-": (2, "f", "0"), "j+": (3, "f", "W")},
}


def cube_texel(face, x, y, size):
    """Face, column and row of a face texel, or None for a corner texel."""
    out_x, out_y = not 0 <= x < size, not 0 <= y < size
    if out_x and out_y:
        return None
    if not out_x and not out_y:
        return face, x, y
    if out_x:
        edge, keep = ("i-" if x < 0 else "i+"), y
    else:
        edge, keep = ("j-" if y < 0 else "j+"), x
    other, column, row = SEAMS[face][edge]
    value = {"0": 0, "W": size - 1, "k": keep, "f": size - 1 - keep}
    return other, value[column], value[row]


@dataclass
class Axis:
    index: list
    frac: int


def axis_footprint(coord_bits, step_bits, count, probe, mode, size, linear):
    position = reduce_coord(coord_bits, mode)
    if count >= 1:
        position = reduce_mode(position + probe_offset(count, probe, step_bits), mode)
    u = Fraction(floor(position * size * 256), 256)
    if linear:
        shifted = u - Fraction(1, 2)
        i0 = floor(shifted)
        frac = int((shifted - i0) * 256)
        return Axis([map_index(i0, mode, size), map_index(i0 + 1, mode, size)], frac)
    i = floor(u)
    return Axis([map_index(i, mode, size), map_index(i + 1, mode, size)], 0)


def place_texel(fmt, x, y):
    """Tag bank, data bank, word, half and block texel from the byte offset in the line."""
    tw, th, unit, block = tile_of(fmt)
    tx, ty = x // tw, y // th
    xi, yi = x % tw, y % th
    if block:
        bx, by = xi // 4, yi // 4
        offset = unit * (4 * by + bx)
        block_texel = (y % 4) * 4 + (x % 4)
    else:
        per_row = 8 if unit == 4 else 4
        offset = unit * (per_row * yi + xi)
        block_texel = 0
    bank = offset // 16
    word = (offset % 16) // 8 if unit < 16 else 0
    half = (offset % 8) // 4 if unit == 4 else 0
    return tx, ty, {"line": (ty % 2) * 2 + tx % 2, "bank": bank, "word": word, "half": half,
                    "block_texel": block_texel}


def needs_line(ref):
    return ref["valid"] and not ref["border"] and not ref["corner"]


@dataclass
class ExpectedPass:
    last_pass: int
    null_pass: int
    info: dict
    texel: list = field(default_factory=list)
    va: list = field(default_factory=list)

    def conflicts(self):
        lines = [(k, t) for k, t in enumerate(self.texel) if needs_line(t)]
        for a in range(len(lines)):
            for b in range(a + 1, len(lines)):
                ka, ta = lines[a]
                kb, tb = lines[b]
                if self.va[ka] != self.va[kb] and (ta["line"] == tb["line"] or ta["bank"] == tb["bank"]):
                    return True
        return False


def expected_passes(quad):
    """Every pass of a quad in issue order."""
    tex, lanes = quad["tex"], quad["lane"]
    info = zero(PASS_INFO)
    for name in ("id", "status", "desc_entry", "samp_entry"):
        info[name] = quad[name]
    info["format"] = tex["format"]
    info["srgb"] = tex["srgb"]
    active = [lane["active"] for lane in lanes]
    null = quad["null_quad"] or quad["status"] != STATUS_OK or not any(active)
    if null:
        p = ExpectedPass(1, 1, info, [zero(TEXEL_REF) for _ in range(TEXELS)], [0] * TEXELS)
        return [p]
    two = any(lane["active"] and lane["blend"] for lane in lanes)
    count = max(1, quad["max_probes"])
    schedule = [(probe, coarse) for probe in range(1, count + 1) for coarse in ((0, 1) if two else (0,))]
    width, height = tex["width_m1"] + 1, tex["height_m1"] + 1
    mode_u, mode_v = quad["samp"]["address_u"], quad["samp"]["address_v"]
    if tex["view"] == VIEW_CUBE:
        mode_u = mode_v = FACE
    fmt = tex["format"]
    passes = []
    for n, (probe, coarse) in enumerate(schedule):
        p = ExpectedPass(int(n == len(schedule) - 1), 0, dict(info))
        p.info["weight"] = [zero(WEIGHT) for _ in range(LANES)]
        for lane_index, lane in enumerate(lanes):
            in_pass = lane["active"] and probe <= lane["probes"] and (not coarse or lane["blend"])
            texels = [zero(TEXEL_REF) for _ in range(4)]
            vas = [0] * 4
            if in_pass:
                level = lane["level"] + coarse
                w, h = level_size(width, level), level_size(height, level)
                fs = axis_footprint(lane["s"], lane["probe_ds"], lane["probes"], probe, mode_u, w, lane["linear"])
                ft = axis_footprint(lane["t"], lane["probe_dt"], lane["probes"], probe, mode_v, h, lane["linear"])
                p.info["weight"][lane_index] = {
                    "active": 1, "linear": lane["linear"], "alpha": fs.frac, "beta": ft.frac,
                    "coarse": coarse, "blend": lane["blend"], "level_frac": lane["level_frac"],
                    "probes": lane["probes"]}
                layer = 0 if tex["view"] == VIEW_2D else lane["layer"]
                for c in range(4 if lane["linear"] else 1):
                    x, y = fs.index[c % 2], ft.index[c // 2]
                    ref = zero(TEXEL_REF)
                    ref["valid"] = 1
                    texel_layer = layer
                    if tex["view"] == VIEW_CUBE:
                        moved = cube_texel(lane["layer"], x, y, w)
                        if moved is None:
                            x = y = None
                            ref["corner"] = 1
                        else:
                            texel_layer, x, y = moved
                    elif x is None or y is None:
                        ref["border"] = 1
                    base = tex["base_line"] + texel_layer * tex["layer_stride"] + tex["level_offset"][level]
                    if x is not None and y is not None:
                        tx, ty, where = place_texel(fmt, x, y)
                        ref.update(where)
                        vas[c] = (base + ty * tiles_per_row(fmt, w) + tx) % (1 << LINE_VA_BITS)
                    texels[c] = ref
            p.texel += texels
            p.va += vas
        passes.append(p)
    return passes
