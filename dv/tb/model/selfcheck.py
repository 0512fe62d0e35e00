"""Model self-checks without a simulator: run "python -m model.selfcheck [quads]" from dv/tb."""
import math
import random
import sys
import time

from . import bc6h, bc7, tables
from .fp import f16_bits_to_float, f32_to_bits, f32_to_f16_bits, fadd, fmul, round_f32
from .sample import (
    SAMPLE,
    SAMPLE_BIAS,
    SAMPLE_GRAD,
    SAMPLE_LOD,
    Geometry,
    accuracy_bound,
    face_vector,
    log2_q88,
    map_index,
    plan_lane,
    reduce,
    seam,
    select_face,
)
from .texture import (
    ADDR_MIRROR,
    ADDR_WRAP,
    BC1,
    BC2,
    BC3,
    BC4,
    BC5,
    BC6H_FORMATS,
    BC6H_SF16,
    BC6H_UF16,
    BC7,
    FORMAT_NAMES,
    MIP_LINEAR,
    MIP_NEAREST,
    MIP_NONE,
    R32F,
    RG16F,
    RGB10A2,
    RGBA8,
    RGBA16F,
    SRGB_FORMATS,
    VIEW_2D,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
    Descriptor,
    Sampler,
    bc6h_mode,
    bc7_header,
    convert_texel,
    decode_bptc,
    element_address,
    level_offsets,
)
from .tmu import DESC_ERROR, FAULT_DESC_INVALID, OK, Registers, SparseMemory, TmuModel

checks = 0


def check(condition, message):
    global checks
    checks += 1
    if not condition:
        raise AssertionError(message)


def check_examples():
    # layout example
    desc = Descriptor(base=0, fmt=RGBA8, width=20, height=10, levels=3)
    offsets, stride = level_offsets(desc)
    check(offsets == [0, 1152, 1664] and stride == 1792, f"layout {offsets} {stride}")

    # 1x1 level examples
    def column(s, mode, linear):
        fixed = reduce(reduce(math.floor(s * 2**24), mode, False), mode, False)
        u = (fixed * 1) >> 16
        if not linear:
            return u >> 8, None
        u1 = u - 128
        return u1 >> 8, u1 & 255

    check(column(0.5, ADDR_WRAP, True) == (0, 0), "wrap 0.5")
    check(column(0.0, ADDR_WRAP, True) == (-1, 128), "wrap 0.0")
    check(map_index(-1, 1, ADDR_WRAP) == 0, "wrap -1 on 1x1")
    check(column(1.25, ADDR_MIRROR, True) == (0, 192), "mirror 1.25")
    check(map_index(1, 1, ADDR_MIRROR) == 0, "mirror 1 on 1x1")

    # level of detail example
    desc = Descriptor(width=256, height=256, levels=9)
    samp = Sampler(max_aniso=16, mip_mode=MIP_LINEAR)
    geom = Geometry(0.5, 0.5, 1 / 64, 0.0, 1 / 256, 0.0, 0, False)
    plan = plan_lane(SAMPLE, desc, samp, geom, 0.0)
    check(plan.count == 4 and plan.lam == 0 and plan.major_x, f"lod example {plan}")

    # MIP_NEAREST keeps an exact half on the finer level
    samp = Sampler(mip_mode=MIP_NEAREST, lod_bias=128 + 256)
    plan = plan_lane(SAMPLE_LOD, desc, samp, geom, 0.0)
    check(plan.level == 1, f"mip nearest half {plan}")
    samp = Sampler(mip_mode=MIP_NEAREST, lod_bias=129 + 256)
    check(plan_lane(SAMPLE_LOD, desc, samp, geom, 0.0).level == 2, "mip nearest above half")


def check_tables():
    for k in range(128):
        exact = 256 * math.log2(1 + k / 128) + 0.5
        check(abs(exact - round(exact)) > 1e-6 or exact == round(exact), f"T_log {k} too close to a tie")
    check(tables.T_LOG[0] == 0 and tables.T_LOG[64] == 150, "T_log values")
    for n in range(1, 17):
        check(log2_q88(float(n)) == tables.LOGK[n], f"LOGK[{n}]")
    check(tables.PROBE[1][1] == 0, "N = 1 table")
    check(tables.PROBE[3][1] == -16384 and tables.PROBE[3][3] == 16384, "P[3]")
    check_filter_tables()
    for k in range(128):
        check(abs(tables.T_RCP_F32[k] * (1 + (2 * k + 1) / 256) - 1) < 2**-15, f"T_rcp {k}")
    # FP32 and FP16 conventions
    check(fmul(2.0**-100, 2.0**-30) == 0.0, "product flush")
    check(math.copysign(1.0, fmul(-(2.0**-100), 2.0**-30)) < 0, "signed flush")
    check(fadd(1.0, 2.0**-24) == 1.0 and fadd(1.0, 3 * 2.0**-24) == 1.0 + 2.0**-22, "RNE add")
    check(f32_to_f16_bits(65520.0) == 0x7C00 and f32_to_f16_bits(65519.0) == 0x7BFF, "FP16 overflow")
    check(f32_to_f16_bits(2.0**-25) == 0 and f32_to_f16_bits(1.5 * 2.0**-25) == 1, "FP16 denormal rounding")
    check(f32_to_f16_bits(math.nan) == 0x7E00, "FP16 NaN")
    check_conversions_against_numpy()


def check_filter_tables():
    # K(Q) in [2^15, 2^16) and never a tie
    for n in range(1, 17):
        for d in tables.DENOMINATORS:
            q = 3 * n * d
            k = tables.scale_shift(q)
            check(2.0 ** (-k - 1) < q <= 2.0**-k, f"k({q})")
            constant = tables.SCALE[q]
            check(2**15 <= constant < 2**16, f"K({q}) = {constant}")
            check((2 ** (16 - k) + q) % (2 * q) != 0, f"K({q}) is a tie")
            check(abs(constant * q * 2.0**k / 2**15 - 1) <= 2.0**-16, f"K({q}) relative error")
    # sRGB table: 13 significant bits, no entry near a tie, within 2^-13.1 relative
    check(tables.SRGB[0] == 0.0 and tables.SRGB[255] == 1.0, "sRGB ends")
    for code in range(1, 256):
        exact = tables.srgb_linear(code / 255)
        exponent = math.frexp(exact)[1] - 1
        scaled = math.ldexp(exact, 12 - exponent) + 0.5
        check(abs(scaled - round(scaled)) > 1e-6, f"sRGB {code} too close to a tie")
        entry = tables.SRGB[code]
        mantissa = math.ldexp(entry, 12 - exponent)
        check(mantissa == int(mantissa) and mantissa <= 2**13, f"sRGB {code} has more than 13 bits")
        check(abs(entry - exact) <= 2.0**-13.1 * exact, f"sRGB {code} relative error")
        check(entry == math.ldexp(entry, 24) / 2**24 and math.ldexp(entry, 24) == int(math.ldexp(entry, 24)),
              f"sRGB {code} not a multiple of 2^-24")


def check_conversions_against_numpy():
    import numpy as np

    rng = random.Random(3)
    values = [rng.uniform(-1, 1) * 2.0 ** rng.randint(-160, 135) for _ in range(20000)]
    values += [2.0**128 - 2.0**103, 2.0**128 - 2.0**104, 65519.999, 65520.0, 2.0**-25, 3 * 2.0**-26]
    with np.errstate(over="ignore"):
        for value in values:
            expected = float(np.float32(value))
            check(round_f32(value) == expected, f"binary32 rounding of {value!r}")
            single = np.float32(value)
            half = int(np.array([single], dtype=np.float32).astype(np.float16).view(np.uint16)[0])
            check(f32_to_f16_bits(float(single)) == half, f"binary16 rounding of {float(single)!r}")
    for bits in range(0, 0x10000, 7):
        value = f16_bits_to_float(bits)
        reference = float(np.array([bits], dtype=np.uint16).view(np.float16)[0])
        check(value == reference or (value != value and reference != reference), f"FP16 {bits:#06x}")


def face_to_direction(face, sc, tc, m):
    # face_vector is a signed permutation, so its inverse is its transpose
    basis = [face_vector(face, *unit) for unit in ((1.0, 0.0, 0.0), (0.0, 1.0, 0.0), (0.0, 0.0, 1.0))]
    target = (sc, tc, m)
    return tuple(sum(basis[axis][row] * target[row] for row in range(3)) for axis in range(3))


def texel_of_direction(direction, size):
    face = select_face(*direction)
    sc, tc, m = face_vector(face, *direction)
    return face, math.floor((sc / m + 1) / 2 * size), math.floor((tc / m + 1) / 2 * size)


def check_seams():
    epsilon = 1e-6
    for size in (1, 2, 5, 8):
        for face in range(6):
            for k in range(size):
                centre = 2 * (k + 0.5) / size - 1
                for i, j, sc, tc in (
                    (-1, k, -1 - epsilon, centre),
                    (size, k, 1 + epsilon, centre),
                    (k, -1, centre, -1 - epsilon),
                    (k, size, centre, 1 + epsilon),
                ):
                    expected = texel_of_direction(face_to_direction(face, sc, tc, 1.0), size)
                    check(seam(face, i, j, size) == expected, f"seam face {face} ({i},{j}) size {size}")


FORMATS = [RGBA8, RGB10A2, RG16F, RGBA16F, R32F, BC1, BC2, BC3, BC4, BC5, BC6H_UF16, BC6H_SF16, BC7]


def random_texture(rng, memory, base, fmt, srgb, view, width, height, layers, levels, finite=True):
    desc = Descriptor(base=base, fmt=fmt, srgb=srgb, view=view, width=width, height=height, layers=layers, levels=levels)
    _, stride = level_offsets(desc)
    size = stride * layers
    data = bytearray(rng.getrandbits(8) for _ in range(size))
    if finite:
        step = 8 if fmt == RGBA16F else 4
        for offset in range(0, size, step):
            if fmt in (RG16F, RGBA16F):
                for half in range(offset, offset + step, 2):
                    # keep the FP16 exponent below 31, and magnitudes modest
                    data[half + 1] = (data[half + 1] & 0x83) | (rng.randint(8, 18) << 2)
            elif fmt == R32F:
                data[offset + 3] = (data[offset + 3] & 0x80) | rng.randint(0x38, 0x41)
    memory.write(base, bytes(data))
    memory.map(base, base, (size + 4095) // 4096 * 4096)
    return desc


def random_sampler(rng, cube):
    mip = rng.choice([MIP_NONE, MIP_NEAREST, MIP_LINEAR])
    min_lod = rng.randint(0, 256)
    return Sampler(
        mag_linear=rng.randint(0, 1),
        min_linear=rng.randint(0, 1),
        mip_mode=mip,
        address_u=rng.randint(0, 3),
        address_v=rng.randint(0, 3),
        max_aniso=rng.randint(1, 16),
        lod_bias=rng.randint(-512, 512),
        min_lod=min_lod,
        max_lod=rng.randint(min_lod, 15 * 256),
        border=tuple(f32_to_f16_bits(rng.uniform(-2, 2)) for _ in range(4)),
    )


class QuadBeat:
    def __init__(self, **fields):
        self.warp_id = 0
        self.beat = 0
        self.__dict__.update(fields)


def random_beat(rng, op, cube):
    x0, y0 = rng.uniform(-1.5, 2.5), rng.uniform(-1.5, 2.5)
    if cube:
        x0, y0 = rng.uniform(-1, 1), rng.uniform(-1, 1)
    scale = 2.0 ** rng.uniform(-9, 0)
    angle = rng.uniform(0, 2 * math.pi)
    stretch = 2.0 ** rng.uniform(0, 4)
    dx = (scale * stretch * math.cos(angle), scale * stretch * math.sin(angle))
    dy = (-scale * math.sin(angle), scale * math.cos(angle))
    s = [x0, x0 + dx[0], x0 + dy[0], x0 + dx[0] + dy[0]]
    t = [y0, y0 + dx[1], y0 + dy[1], y0 + dx[1] + dy[1]]
    r = [rng.uniform(-0.6, 4.6) for _ in range(4)]
    if cube:
        z0 = rng.choice([-1, 1]) * rng.uniform(0.3, 1)
        r = [z0 + rng.uniform(-0.05, 0.05) for _ in range(4)]
    lod = [rng.uniform(-2, 8) for _ in range(4)]
    grad = [[dx[0], dx[1], rng.uniform(-0.1, 0.1), dy[0], dy[1], rng.uniform(-0.1, 0.1)] for _ in range(4)]
    return QuadBeat(op=op, desc_index=0, samp_index=0, lane_mask=rng.randint(1, 15), s=s, t=t, r=r, lod=lod, grad=grad)


def allowed_error(fmt, srgb, channel, exact):
    return accuracy_bound(fmt, srgb, channel, exact)


def check_accuracy(quads, seed):
    rng = random.Random(seed)
    counts = set()
    worst = {}
    done = 0
    while done < quads:
        memory = SparseMemory()
        fmt = rng.choice(FORMATS)
        srgb = int(fmt in SRGB_FORMATS and rng.random() < 0.5)
        view = rng.choice([VIEW_2D, VIEW_2D_ARRAY, VIEW_CUBE])
        if view == VIEW_CUBE:
            width = height = rng.choice([1, 2, 3, 8, 16, 33])
            layers = 6
        else:
            width, height = rng.randint(1, 70), rng.randint(1, 70)
            layers = rng.randint(1, 4) if view == VIEW_2D_ARRAY else 1
        levels = rng.randint(1, max(width, height).bit_length())
        desc = random_texture(rng, memory, 0x10000, fmt, srgb, view, width, height, layers, levels)
        samp = random_sampler(rng, view == VIEW_CUBE)
        memory.write(0x1000, desc.to_bytes())
        memory.write(0x2000, samp.to_bytes())
        model = TmuModel(memory, Registers(0x1000, 1, 0x2000, 1))
        for _ in range(8):
            beat = random_beat(rng, rng.choice([SAMPLE, SAMPLE_BIAS, SAMPLE_LOD, SAMPLE_GRAD]), view == VIEW_CUBE)
            prediction = model.predict(beat)
            check(prediction.status == OK, f"status {prediction.status}")
            for lane in prediction.lanes:
                if lane is None:
                    continue
                counts.add(lane.plan.count)
                check(all(abs(total) < 2**80 for total in lane.sums), f"accumulator beyond 2^80: {lane.sums}")
                for channel in range(4):
                    h = f16_bits_to_float(lane.fp16[channel])
                    f = lane.exact[channel]
                    # a BC6H_SF16 texel of -Inf puts its channel outside the bound
                    if not math.isfinite(f):
                        continue
                    bound = allowed_error(fmt, srgb, channel, f)
                    error = abs(h - f)
                    key = (fmt, srgb and channel < 3)
                    worst[key] = max(worst.get(key, 0.0), error / bound)
                    check(error <= bound, f"accuracy {fmt} srgb {srgb} channel {channel}: {h} vs {f}, {lane.plan}")
            done += 1
    return counts, worst


def check_prediction():
    memory = SparseMemory()
    desc = Descriptor(base=0x40000, fmt=RGBA8, width=16, height=8, levels=1)
    texels = {}
    for y in range(8):
        for x in range(16):
            va, _ = element_address(desc, 0, 0, x, y)
            value = (x * 16 + y) | (x << 8) | (y << 16) | (0xFF << 24)
            texels[(x, y)] = value
            memory.write(va, value.to_bytes(4, "little"))
    memory.map(0x40000, 0x40000, 4096)
    memory.write(0x1000, desc.to_bytes())
    memory.write(0x2000, Sampler().to_bytes())
    model = TmuModel(memory, Registers(0x1000, 1, 0x2000, 1))
    for x, y in ((0, 0), (15, 7), (9, 3)):
        s = [(x + 0.5) / 16] * 4
        t = [(y + 0.5) / 8] * 4
        beat = QuadBeat(op=SAMPLE_LOD, desc_index=0, samp_index=0, lane_mask=0xF, s=s, t=t, r=[0.0] * 4, lod=[0.0] * 4)
        prediction = model.predict(beat)
        expected = texels[(x, y)]
        lane = prediction.data & ((1 << 64) - 1)
        for channel in range(4):
            code = (expected >> (8 * channel)) & 0xFF
            seen = f16_bits_to_float((lane >> (16 * channel)) & 0xFFFF)
            check(abs(seen - code / 255) <= 0.1 / 255, f"texel {x},{y} channel {channel}: {seen} for code {code}")
    # unmapped texture page faults, empty mask is a null quad
    memory.pages.clear()
    beat.lane_mask = 1
    check(model.predict(beat).status == 3, "translation fault")
    beat.lane_mask = 0
    check(model.predict(beat).status == OK and model.predict(beat).data == 0, "null quad")


def single_texture_model(desc, samp, texels):
    """A model over one texture whose texels (level, x, y) -> word are given, all others zero."""
    memory = SparseMemory()
    desc.base = 0x40000
    _, stride = level_offsets(desc)
    memory.write(desc.base, bytes(stride))
    for (level, x, y), word in texels.items():
        va, size = element_address(desc, 0, level, x, y)
        memory.write(va, word.to_bytes(size, "little"))
    memory.map(desc.base, desc.base, (stride + 4095) // 4096 * 4096)
    memory.write(0x1000, desc.to_bytes())
    memory.write(0x2000, samp.to_bytes())
    return TmuModel(memory, Registers(0x1000, 1, 0x2000, 1))


def check_review_cases():
    # RGBA16F trilinear, frac 1, coarse alpha = beta = 1, coarse T11 = 16384 among 0.25
    desc = Descriptor(fmt=RGBA16F, width=16, height=16, levels=2)
    samp = Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR)
    quarter = sum(0x3400 << (16 * c) for c in range(4))
    texels = {(level, x, y): quarter for level, size in ((0, 16), (1, 8)) for x in range(size) for y in range(size)}
    texels[(1, 4, 4)] = sum(0x7400 << (16 * c) for c in range(4))
    coordinate = (3.5 + 1 / 256) / 8
    beat = QuadBeat(op=SAMPLE_LOD, desc_index=0, samp_index=0, lane_mask=1, s=[coordinate] * 4, t=[coordinate] * 4,
                    r=[0.0] * 4, lod=[1 / 256] * 4)
    lane = single_texture_model(desc, samp, texels).predict(beat).lanes[0]
    check(lane.plan.frac == 1 and lane.fp16 == (0x3404,) * 4, f"RGBA16F review case {lane.fp16} {lane.plan}")
    check(lane.exact[0] == 0.25 + 2.0**-10 - 2.0**-26, f"RGBA16F review case float64 {lane.exact[0]!r}")
    # R32F bilinear at alpha = 128 between 1.0 and -(1 - 2^-13 - 2^-20)
    desc = Descriptor(fmt=R32F, width=16, height=16)
    samp = Sampler(mag_linear=1, min_linear=1)
    texels = {(0, 5, 7): f32_to_bits(1.0), (0, 6, 7): f32_to_bits(-(1.0 - 2.0**-13 - 2.0**-20)),
              (0, 5, 8): f32_to_bits(7.0), (0, 6, 8): f32_to_bits(-3.0)}
    beat = QuadBeat(op=SAMPLE_LOD, desc_index=0, samp_index=0, lane_mask=1, s=[6 / 16] * 4, t=[7.5 / 16] * 4,
                    r=[0.0] * 4, lod=[0.0] * 4)
    lane = single_texture_model(desc, samp, texels).predict(beat).lanes[0]
    check(lane.fp16 == (0x0408, 0, 0, 0x3C00), f"R32F review case {lane.fp16}")
    check(lane.sums[0] == 3 * 2**48 * (2**-14 + 2**-21) * 2**24 // 2**24, f"R32F review case sum {lane.sums[0]}")
    # a zero weight on an infinite texel gives NaN, two signs of infinity give NaN, one gives that infinity
    for words, expected in (((0, 0x7F800000), 0x7E00), ((0x47800000, 0xC7800000), 0x7E00),
                            ((0x47800000, 0x3F800000), 0x7C00)):
        texels = {(0, 5, 7): words[0], (0, 6, 7): words[1]}
        beat.s = [5.5 / 16] * 4 if words[0] == 0 else [6 / 16] * 4
        lane = single_texture_model(desc, samp, texels).predict(beat).lanes[0]
        check(lane.fp16[0] == expected, f"R32F special {words}: {lane.fp16[0]:#06x}, expected {expected:#06x}")


def bptc_texel_beat(s, t):
    return QuadBeat(op=SAMPLE_LOD, desc_index=0, samp_index=0, lane_mask=1, s=[s] * 4, t=[t] * 4, r=[0.0] * 4,
                    lod=[0.0] * 4)


def check_bptc_rules():
    for fmt in (BC6H_UF16, BC6H_SF16, BC7):
        check(Descriptor(fmt=fmt, width=8, height=8).is_valid(), f"format {fmt} invalid")
    check(Descriptor(fmt=BC7, srgb=1, width=8, height=8).is_valid(), "srgb on BC7")
    check(not Descriptor(fmt=13, width=8, height=8).is_valid(), "format 13 valid")
    for fmt in BC6H_FORMATS:
        check(not Descriptor(fmt=fmt, srgb=1, width=8, height=8).is_valid(), f"srgb on format {fmt} valid")
        memory = SparseMemory()
        memory.write(0x1000, Descriptor(fmt=fmt, srgb=1, width=8, height=8).to_bytes())
        memory.write(0x2000, Sampler().to_bytes())
        prediction = TmuModel(memory, Registers(0x1000, 1, 0x2000, 1)).predict(bptc_texel_beat(0.5, 0.5))
        record = prediction.record
        check(prediction.status == DESC_ERROR and record.type == FAULT_DESC_INVALID and record.address == 0x1000,
              f"srgb on format {fmt}: status {prediction.status}, record {record}")
    # BC6H and BC7 tile like BC3
    for fmt in (BC6H_UF16, BC6H_SF16, BC7):
        desc = Descriptor(base=0x80000, fmt=fmt, width=37, height=21, layers=2, view=VIEW_2D_ARRAY, levels=3)
        same = Descriptor(base=0x80000, fmt=BC3, width=37, height=21, layers=2, view=VIEW_2D_ARRAY, levels=3)
        check(level_offsets(desc) == level_offsets(same), f"format {fmt} level offsets")
        for layer, level, x, y in ((0, 0, 0, 0), (1, 0, 36, 20), (0, 1, 17, 9), (1, 2, 8, 4), (0, 0, 21, 6)):
            check(element_address(desc, layer, level, x, y) == element_address(same, layer, level, x, y),
                  f"format {fmt} address of {layer} {level} {x} {y}")


def check_bptc_texels():
    from tmu_env import bc6h_blocks, bc7_blocks

    rng = random.Random(13)
    blocks = [block for _, block in bc7_blocks.directed(rng)] + [bc7_blocks.random_block(rng) for _ in range(200)]
    for block in blocks:
        raw = int.from_bytes(block, "little")
        codes = bc7.decode_block(block)
        for n in range(16):
            x, y = n & 3, n >> 2
            check(tuple(codes[n]) == bc7.decode_texel(block, n), "BC7 block and texel decode differ")
            check(convert_texel(BC7, 0, raw, x, y) == tuple(float(c) for c in codes[n]), "BC7 codes")
            check(convert_texel(BC7, 0, raw, x, y, exact=True) == tuple(c / 255 for c in codes[n]), "BC7 quotients")
            srgb = tuple(tables.SRGB[c] for c in codes[n][:3]) + (float(codes[n][3]),)
            check(convert_texel(BC7, 1, raw, x, y) == srgb, "BC7 sRGB")
    for mode in range(8):
        subsets = (3, 2, 3, 2, 1, 1, 1, 2)[mode]
        shapes = range(16 if mode == 0 else 64) if subsets > 1 else [0]
        for partition in shapes:
            header = bc7_header(int.from_bytes(bc7_blocks.build(mode, partition=partition, rng=rng), "little"))
            check((header.mode, header.partition, header.subsets) == (mode, partition, subsets), f"BC7 header {header}")
    for rotation in range(4):
        for selection in range(2):
            block = bc7_blocks.build(4, rotation=rotation, index_selection=selection, rng=rng)
            header = bc7_header(int.from_bytes(block, "little"))
            check((header.rotation, header.index_selection) == (rotation, selection), f"BC7 mode 4 header {header}")
    reserved = bc7_blocks.reserved_block(rng)
    check(bc7_header(int.from_bytes(reserved, "little")).mode is None, "BC7 reserved header")
    check(all(tuple(texel) == (0, 0, 0, 0) for texel in bc7.decode_block(reserved)), "BC7 reserved texels")

    for fmt in BC6H_FORMATS:
        signed = fmt == BC6H_SF16
        blocks = [block for _, block in bc6h_blocks.directed(rng, signed)]
        blocks += [bc6h_blocks.random_block(rng, signed) for _ in range(200)]
        for block in blocks:
            raw = int.from_bytes(block, "little")
            bits = bc6h.decode_block(block, signed)
            for n in range(16):
                value = convert_texel(fmt, 0, raw, n & 3, n >> 2)
                check(value == tuple(f16_bits_to_float(b) for b in bits[n]) + (1.0,), f"BC6H format {fmt} values")
                check(value == convert_texel(fmt, 0, raw, n & 3, n >> 2, exact=True), "BC6H float64 values")
                check(all(b & 0x7C00 != 0x7C00 or b == 0xFC00 for b in bits[n]), f"BC6H NaN or +Inf {bits[n]}")
                check(signed or all(b < 0x7C00 for b in bits[n]), f"BC6H_UF16 negative or infinite {bits[n]}")
        for mode in range(1, 15):
            block = bc6h_blocks.build(mode, rng=rng)
            check(bc6h_mode(int.from_bytes(block, "little")) == mode, f"BC6H mode {mode}")
        for code in (0b10011, 0b10111, 0b11011, 0b11111):
            block = bc6h_blocks.reserved_block(rng, code)
            check(bc6h_mode(int.from_bytes(block, "little")) is None, f"BC6H reserved {code:#x}")
            texels = [convert_texel(fmt, 0, int.from_bytes(block, "little"), n & 3, n >> 2) for n in range(16)]
            check(all(texel == (0.0, 0.0, 0.0, 1.0) for texel in texels), f"BC6H reserved {code:#x} texels")


def check_negative_infinity():
    """Both -Inf blocks through the filter: -Inf at full weights, NaN with a zero weight on an infinite texel."""
    from tmu_env import bc6h_blocks

    cases = bc6h_blocks.neg_inf_blocks()
    check(len(cases) == 2, f"{len(cases)} -Inf blocks")
    samp = Sampler(mag_linear=1, min_linear=1)
    for label, block in cases:
        raw = int.from_bytes(block, "little")
        bits = bc6h.decode_block(block, True)
        infinite = [[bits[n][c] == 0xFC00 for n in range(16)] for c in range(3)]
        check(any(any(channel) for channel in infinite), f"{label}: no -Inf texel")
        check(all(b != 0xFC00 for texel in bc6h.decode_block(block, False) for b in texel), f"{label}: -Inf unsigned")
        model = single_texture_model(Descriptor(fmt=BC6H_SF16, width=4, height=4), samp, {(0, 0, 0): raw})
        # every 2x2 footprint with alpha = beta = 128 weighs its four texels
        for i in range(3):
            for j in range(3):
                lane = model.predict(bptc_texel_beat((i + 1) / 4, (j + 1) / 4)).lanes[0]
                for c in range(3):
                    taps = [infinite[c][4 * (j + dj) + i + di] for dj in (0, 1) for di in (0, 1)]
                    if any(taps):
                        check(lane.fp16[c] == 0xFC00, f"{label} footprint {i},{j} channel {c}: {lane.fp16[c]:#06x}")
                check(lane.fp16[3] == 0x3C00, f"{label}: alpha {lane.fp16[3]:#06x}")
        # at a texel centre three taps weigh zero, and a zero weight on -Inf gives NaN
        for n in range(16):
            i, j = n & 3, n >> 2
            lane = model.predict(bptc_texel_beat((i + 0.5) / 4, (j + 0.5) / 4)).lanes[0]
            for c in range(3):
                taps = [infinite[c][4 * ((j + dj) % 4) + (i + di) % 4] for dj in (0, 1) for di in (0, 1)]
                expected = 0x7E00 if any(taps[1:]) else 0xFC00 if taps[0] else None
                if expected is not None:
                    check(lane.fp16[c] == expected, f"{label} texel {n} channel {c}: {lane.fp16[c]:#06x}")


def check_bptc():
    check_bptc_rules()
    check_bptc_texels()
    check_negative_infinity()


def check_encoding():
    rng = random.Random(7)
    for _ in range(200):
        desc = Descriptor(
            base=rng.getrandbits(41) << 7, fmt=rng.randint(0, 15), srgb=rng.randint(0, 1), view=rng.randint(0, 3),
            valid=rng.randint(0, 1), width=rng.randint(1, 16384), height=rng.randint(1, 16384),
            layers=rng.randint(1, 2048), levels=rng.randint(1, 16),
        )
        check(Descriptor.decode(desc.encode()) == desc, "descriptor round trip")
        samp = random_sampler(rng, False)
        check(Sampler.decode(samp.encode()) == samp, "sampler round trip")
    check(Descriptor(width=16, height=4, levels=5).is_valid(), "levels limit")
    check(not Descriptor(width=16, height=4, levels=6).is_valid(), "levels beyond limit")
    check(not Descriptor(fmt=RG16F, srgb=1).is_valid(), "srgb on RG16F")
    check(not Descriptor(view=VIEW_CUBE, width=4, height=4, layers=5, levels=1).is_valid(), "cube layers")
    check(not Sampler(max_aniso=0).is_valid() and not Sampler(max_aniso=17).is_valid(), "max_aniso")
    check(not Sampler(min_lod=5, max_lod=4).is_valid(), "min above max")


def main(argv):
    quads = int(argv[1]) if len(argv) > 1 else 3000
    start = time.time()
    check_examples()
    check_tables()
    check_seams()
    check_encoding()
    check_prediction()
    check_review_cases()
    check_bptc()
    counts, worst = check_accuracy(quads, seed=11)
    missing = set(range(1, 17)) - counts
    # a short run need not reach every probe count
    check(not missing or quads < 1000, f"probe counts never reached: {sorted(missing)}")
    for (fmt, srgb_channel), ratio in sorted(worst.items()):
        name = FORMAT_NAMES[fmt]
        print(f"accuracy {name}{' sRGB colour' if srgb_channel else ''}: worst error {ratio:.3f} of the bound")
    print(f"model self-check passed: {checks} checks, {quads} random quads, {time.time() - start:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
