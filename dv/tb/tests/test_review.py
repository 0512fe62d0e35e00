"""Border colours across samplers, cube LOD under scaled directions, and accuracy for every probe count."""
import math
import random

import cocotb

from model.fp import f16_bits_to_float, f32_to_bits, f32_to_f16_bits
from model.sample import SAMPLE, SAMPLE_GRAD, SAMPLE_LOD, accuracy_bound
from model.texture import (
    ADDR_BORDER,
    BPTC_FORMATS,
    FORMAT_NAMES,
    MIP_LINEAR,
    MIP_NONE,
    R32F,
    RGBA8,
    RGBA16F,
    SRGB_FORMATS,
    VIEW_CUBE,
    Descriptor,
    Sampler,
    element_address,
)
from model.tmu import OK
from tmu_env.env import start_env
from tmu_env.stimulus import fill_bptc, warp

ONE = 0x3C00
HALF = 0x3800
BORDERS = [(0, 0, ONE, ONE), (0, 0, 0, ONE), (ONE, 0, 0, HALF), (0, ONE, 0, 0)]


@cocotb.test()
async def test_border_back_to_back(dut):
    """CLAMP_TO_BORDER quads on samplers of different border colours, alternating every beat."""
    rng = random.Random(601)
    desc = Descriptor(fmt=RGBA8, width=16, height=16)
    samplers = [
        Sampler(mag_linear=linear, min_linear=linear, address_u=ADDR_BORDER, address_v=ADDR_BORDER, border=border)
        for border in BORDERS
        for linear in (0, 1)
    ]
    env = await start_env(dut, [desc], samplers, seed=601)
    order = list(range(len(samplers)))
    for number in range(24):
        quads = []
        for beat in range(8):
            samp = order[(number + beat) % len(order)] if number < 12 else rng.randrange(len(samplers))
            x = rng.choice([-0.3, -0.02, 0.5, 1.01, 1.4]) + rng.uniform(-0.05, 0.05)
            y = rng.choice([-0.2, 0.3, 1.03]) + rng.uniform(-0.05, 0.05)
            s = [x, x + 1 / 16, x, x + 1 / 16]
            t = [y, y, y + 1 / 16, y + 1 / 16]
            quads.append(dict(op=SAMPLE, samp=samp, s=s, t=t))
        env.send_warp(warp(number % 64, quads))
    await env.wait_done(40000)
    env.check()
    borders = sum(
        1
        for beat in env.driver.sent
        for lane in range(4)
        if beat.result.data >> (64 * lane) & ((1 << 64) - 1) in (0, 0x3C00 << 48 | 0x3C00 << 32)
    )
    dut._log.info(f"{borders} lanes returned a pure border colour")


def cube_quad(op, scale, samp=0):
    """The documented quad of directions near +X on 256x256 faces, scaled."""
    directions = [(4.0, 0.0, 0.0), (4.0, 0.0, -0.05), (4.0, 0.05, 0.0), (4.0, 0.05, -0.05)]
    s, t, r = ([scale * d[axis] for d in directions] for axis in range(3))
    quad = dict(op=op, samp=samp, s=s, t=t, r=r)
    if op == SAMPLE_GRAD:
        quad["grad"] = [[0.0, 0.0, -0.05 * scale, 0.0, 0.05 * scale, 0.0] for _ in range(4)]
    return quad


def rotated_cube_quad(op, scale, axis, sign, rng):
    """A random quad around one major axis, scaled, with matching gradients."""
    centre = [rng.uniform(-0.9, 0.9), rng.uniform(-0.9, 0.9)]
    step = 2.0 ** rng.uniform(-9, -3)
    offsets = [(0, 0), (step, 0), (0, step), (step, step)]
    lanes = []
    for dx, dy in offsets:
        vector = [0.0, 0.0, 0.0]
        vector[axis] = sign * 1.0
        vector[(axis + 1) % 3] = centre[0] + dx
        vector[(axis + 2) % 3] = centre[1] + dy
        lanes.append([scale * v for v in vector])
    s, t, r = ([lane[k] for lane in lanes] for k in range(3))
    quad = dict(op=op, s=s, t=t, r=r)
    if op == SAMPLE_GRAD:
        gx = [0.0, 0.0, 0.0]
        gy = [0.0, 0.0, 0.0]
        gx[(axis + 1) % 3] = step * scale
        gy[(axis + 2) % 3] = step * scale
        quad["grad"] = [gx + gy for _ in range(4)]
    return quad


@cocotb.test()
async def test_cube_lod_scaled_directions(dut):
    """Cube LOD from face coordinates: scaled direction vectors give the same result, SAMPLE and SAMPLE_GRAD."""
    rng = random.Random(602)
    desc = Descriptor(fmt=RGBA8, view=VIEW_CUBE, width=256, height=256, layers=6, levels=9)
    samplers = [Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR), Sampler(mip_mode=MIP_LINEAR, max_aniso=4)]
    env = await start_env(dut, [desc], samplers, seed=602)
    exact_scales = [1.0, 0.25, 8.0, 2.0**-10, 2.0**12]
    other_scales = [3.0, 0.7, 123.456]
    groups = []
    quads = []
    for op in (SAMPLE, SAMPLE_GRAD):
        for samp in (0, 1):
            group = []
            for scale in exact_scales:
                group.append(len(quads))
                quads.append(cube_quad(op, scale, samp))
            groups.append(group)
            for scale in other_scales:
                quads.append(cube_quad(op, scale, samp))
    for _ in range(6):
        axis, sign = rng.randrange(3), rng.choice([-1.0, 1.0])
        seed = rng.random()
        for op in (SAMPLE, SAMPLE_GRAD):
            group = []
            for scale in exact_scales:
                group.append(len(quads))
                quads.append(rotated_cube_quad(op, scale, axis, sign, random.Random(seed)))
            groups.append(group)
    for start in range(0, len(quads), 8):
        env.send_warp(warp((start // 8) % 64, quads[start : start + 8]))
    await env.wait_done(100000)
    env.check()
    beats = env.driver.sent
    lam = beats[0].prediction.lanes[0].plan.lam / 256
    dut._log.info(f"documented quad: lambda {lam:.3f}, levels {[l.plan.level for l in beats[0].prediction.lanes]}")
    assert abs(lam - 0.68) < 0.05, f"the model gives lambda {lam} for the documented quad"
    for group in groups:
        data = {beats[index].result.data for index in group}
        assert len(data) == 1, f"results differ under power-of-two scaling for quads {group}"


def aniso_quad(desc, count, rng, lanes_count=None):
    """SAMPLE_GRAD lanes whose anisotropy asks for count probes, at random angles on the major axis."""
    s, t, grads = [], [], []
    for lane in range(4):
        n = count if lanes_count is None else lanes_count[lane]
        eta = n - 0.5 if n > 1 else 1.0
        scale = 2.0 ** rng.uniform(-0.5, 1.5) / desc.width
        major_x = rng.random() < 0.5
        long_axis, short_axis = eta * scale, scale
        if major_x:
            grad = [long_axis, 0.0, 0.0, 0.0, short_axis, 0.0]
        else:
            grad = [short_axis, 0.0, 0.0, 0.0, long_axis, 0.0]
        s.append(rng.uniform(-0.2, 1.2))
        t.append(rng.uniform(-0.2, 1.2))
        grads.append(grad)
    return dict(op=SAMPLE_GRAD, s=s, t=t, grad=grads)


def texture_set():
    """Every format at 128x128 with a full mip chain, and the sRGB variant where allowed."""
    textures = []
    for fmt in range(len(FORMAT_NAMES)):
        for srgb in (0, 1) if fmt in SRGB_FORMATS else (0,):
            textures.append(Descriptor(fmt=fmt, srgb=srgb, width=128, height=128, levels=8))
    return textures


def lane_errors(beats):
    """Probe counts seen, the worst error over bound per format, and the channels outside the bound."""
    counts, worst, failures = {}, {}, []
    for beat in beats:
        prediction = beat.prediction
        if prediction.status != OK or prediction.desc is None:
            continue
        desc = prediction.desc
        key = FORMAT_NAMES[desc.fmt] + (" sRGB" if desc.srgb else "")
        for lane in prediction.lanes:
            if lane is None:
                continue
            counts.setdefault(key, set()).add(lane.plan.count)
            for channel in range(4):
                h = f16_bits_to_float(lane.fp16[channel])
                f = lane.exact[channel]
                # a BC6H_SF16 texel of -Inf puts its channel outside the bound
                if not math.isfinite(f):
                    continue
                limit = accuracy_bound(desc.fmt, desc.srgb, channel, f)
                if not math.isfinite(h) or abs(h - f) > limit:
                    failures.append(f"{key} N {lane.plan.count} channel {channel}: {h!r} vs {f!r}")
                else:
                    worst[key] = max(worst.get(key, 0.0), abs(h - f) / limit)
    return counts, worst, failures


@cocotb.test()
async def test_accuracy_every_probe_count(dut):
    """Every N from 1 to 16 on every format, BC7 with and without sRGB and both BC6H formats among them.

    Results equal the model and lie within the bound of the float64 path.
    """
    rng = random.Random(603)
    textures = texture_set()
    samplers = [Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, max_aniso=16),
                Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, max_aniso=16, address_u=1, address_v=2)]
    env = await start_env(dut, textures, samplers, seed=603)
    blocks = random.Random(613)
    for desc in textures:
        if desc.fmt in BPTC_FORMATS:
            fill_bptc(env, desc, blocks)
    quads = []
    for desc_index, desc in enumerate(textures):
        repeats = 3 if desc.fmt in (RGBA8, RGBA16F) and not desc.srgb else 2
        for count in range(1, 17):
            for repeat in range(repeats):
                quad = aniso_quad(desc, count, rng)
                quads.append(quad | dict(desc=desc_index, samp=repeat % 2))
        for _ in range(4):
            mixed = [rng.randint(1, 16) for _ in range(4)]
            quads.append(aniso_quad(desc, 0, rng, mixed) | dict(desc=desc_index, samp=rng.randrange(2)))
    rng.shuffle(quads)
    for start in range(0, len(quads), 8):
        env.send_warp(warp((start // 8) % 64, quads[start : start + 8]))
    await env.wait_done(1500000)
    env.check()
    counts, worst, failures = lane_errors(env.driver.sent)
    dut._log.info(f"probe counts {dict((k, sorted(v)) for k, v in counts.items())}")
    for key in sorted(worst):
        dut._log.info(f"{key}: worst error {worst[key]:.3f} of the bound")
    figure = max(worst.values()) if worst else float("nan")
    dut._log.info(f"METRIC accuracy_worst_error_over_bound={figure:.4f} ({len(env.driver.sent)} beats)")
    print(f"METRIC accuracy_worst_error_over_bound={figure:.4f}")
    for key, seen in counts.items():
        assert seen == set(range(1, 17)), f"{key}: probe counts {sorted(seen)}"
    assert len(counts) == len(textures), f"formats with OK lanes: {sorted(counts)}"
    assert not failures, f"{len(failures)} channels outside the bound, first {failures[:3]}"


# Review cases for rounded filter weights

FP16_QUARTER = 0x3400
FP16_16384 = 0x7400


def write_texel(env, desc, level, x, y, word, layer=0):
    va, size = element_address(desc, layer, level, x, y)
    env.layout.write_va(va, word.to_bytes(size, "little"))


async def single_lane_case(dut, env, quad, expected_bits, name):
    """Sends one warp of the quad, checks the model and the float64 bound, and that the float64 value rounds as stated."""
    env.send_warp(warp(1, [quad] * 8))
    await env.wait_done(40000)
    env.check()
    for beat in env.driver.sent:
        prediction = beat.prediction
        assert prediction.status == OK, f"{name}: status {prediction.status}"
        desc = prediction.desc
        for number, lane in enumerate(prediction.lanes):
            h = f16_bits_to_float(lane.fp16[0])
            f = lane.exact[0]
            seen = (beat.result.data >> (64 * number)) & 0xFFFF
            if beat.beat == 0 and number == 0:
                dut._log.info(f"{name}: result {seen:#06x}, model {lane.fp16[0]:#06x}, float64 {f!r}")
            assert abs(h - f) <= accuracy_bound(desc.fmt, desc.srgb, 0, f), f"{name}: model {h!r} outside the bound of {f!r}"
            assert seen == lane.fp16[0], f"{name}: result {seen:#06x}, model {lane.fp16[0]:#06x}"
            nearest = f32_to_f16_bits(f)
            assert nearest == expected_bits, f"{name}: float64 value {f!r} is nearest {nearest:#06x}, the case did not arise"


@cocotb.test()
async def test_small_coarse_weight_rgba16f(dut):
    """RGBA16F trilinear at level fraction 1/256 and coarse fractions 1/256, coarse T11 of 16384 among 0.25: 0x3404."""
    desc = Descriptor(fmt=RGBA16F, width=16, height=16, levels=2)
    samp = Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR)
    env = await start_env(dut, [desc], [samp], seed=604)
    quarter = sum(FP16_QUARTER << (16 * c) for c in range(4))
    for level, size in ((0, 16), (1, 8)):
        for y in range(size):
            for x in range(size):
                write_texel(env, desc, level, x, y, quarter)
    # coarse footprint (3..4, 3..4) at alpha = beta = 1, so T11 takes weight 1/65536 of the coarse level
    write_texel(env, desc, 1, 4, 4, sum(FP16_16384 << (16 * c) for c in range(4)))
    coordinate = (3.5 + 1 / 256) / 8
    quad = dict(op=SAMPLE_LOD, s=[coordinate] * 4, t=[coordinate] * 4, lod=[1 / 256] * 4)
    plan = env.model.predict(warp(0, [quad])[0]).lanes[0].plan
    assert plan.blend and plan.frac == 1 and plan.level == 0, f"plan {plan}"
    await single_lane_case(dut, env, quad, 0x3404, "RGBA16F small coarse weight")


@cocotb.test()
async def test_r32f_cancellation(dut):
    """R32F bilinear at alpha 1/2 between 1.0 and -(1 - 2^-13 - 2^-20): 0x0408."""
    desc = Descriptor(fmt=R32F, width=16, height=16)
    samp = Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_NONE)
    env = await start_env(dut, [desc], [samp], seed=605)
    near_one = -(1.0 - 2.0**-13 - 2.0**-20)
    write_texel(env, desc, 0, 5, 7, f32_to_bits(1.0))
    write_texel(env, desc, 0, 6, 7, f32_to_bits(near_one))
    # the second row has weight zero
    write_texel(env, desc, 0, 5, 8, f32_to_bits(7.0))
    write_texel(env, desc, 0, 6, 8, f32_to_bits(-3.0))
    quad = dict(op=SAMPLE_LOD, s=[6 / 16] * 4, t=[7.5 / 16] * 4, lod=[0.0] * 4)
    await single_lane_case(dut, env, quad, 0x0408, "R32F cancellation")
