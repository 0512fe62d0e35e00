"""Border colours across samplers, cube LOD under scaled directions, and accuracy for every probe count."""
import math
import random

import cocotb

from model.fp import f16_bits_to_float, f16_ulp
from model.sample import SAMPLE, SAMPLE_GRAD
from model.texture import (
    ADDR_BORDER,
    MIP_LINEAR,
    RGBA8,
    RGBA16F,
    VIEW_CUBE,
    Descriptor,
    Sampler,
)
from model.tmu import OK
from tmu_env.env import start_env
from tmu_env.stimulus import warp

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


def bound(fmt, exact):
    if fmt == RGBA8:
        return 1 / 255
    return 2 * f16_ulp(exact)


@cocotb.test()
async def test_accuracy_every_probe_count(dut):
    """Every N from 1 to 16 on RGBA8 and RGBA16F: results equal the model and lie within the bound of the float64 path."""
    rng = random.Random(603)
    textures = [Descriptor(fmt=RGBA8, width=128, height=128, levels=8),
                Descriptor(fmt=RGBA16F, width=128, height=128, levels=8)]
    samplers = [Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, max_aniso=16),
                Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, max_aniso=16, address_u=1, address_v=2)]
    env = await start_env(dut, textures, samplers, seed=603)
    quads = []
    for desc_index, desc in enumerate(textures):
        for count in range(1, 17):
            for repeat in range(3):
                quad = aniso_quad(desc, count, rng)
                quads.append(quad | dict(desc=desc_index, samp=repeat % 2))
        for _ in range(4):
            mixed = [rng.randint(1, 16) for _ in range(4)]
            quads.append(aniso_quad(desc, 0, rng, mixed) | dict(desc=desc_index))
    rng.shuffle(quads)
    for start in range(0, len(quads), 8):
        env.send_warp(warp((start // 8) % 64, quads[start : start + 8]))
    await env.wait_done(400000)
    env.check()
    counts = {fmt: set() for fmt in (RGBA8, RGBA16F)}
    worst = {fmt: 0.0 for fmt in (RGBA8, RGBA16F)}
    failures = []
    for beat in env.driver.sent:
        prediction = beat.prediction
        if prediction.status != OK or prediction.desc is None:
            continue
        fmt = prediction.desc.fmt
        for lane in prediction.lanes:
            if lane is None:
                continue
            counts[fmt].add(lane.plan.count)
            for channel in range(4):
                h = f16_bits_to_float(lane.fp16[channel])
                f = lane.exact[channel]
                limit = bound(fmt, f)
                if not math.isfinite(h) or abs(h - f) > limit:
                    failures.append(f"format {fmt} N {lane.plan.count} channel {channel}: {h} vs {f}")
                else:
                    worst[fmt] = max(worst[fmt], abs(h - f) / limit)
    dut._log.info(f"probe counts {dict((k, sorted(v)) for k, v in counts.items())}, worst error / bound {worst}")
    for fmt, seen in counts.items():
        assert seen == set(range(1, 17)), f"format {fmt}: probe counts {sorted(seen)}"
    assert not failures, f"{len(failures)} channels outside the bound, first {failures[:3]}"
