"""Directed nearest-filtered RGBA8 over address modes, levels, layers and ops."""
import random

import cocotb

from model.fp import f32_to_f16_bits
from model.sample import SAMPLE, SAMPLE_BIAS, SAMPLE_GRAD, SAMPLE_LOD
from model.texture import (
    ADDR_BORDER,
    ADDR_CLAMP,
    ADDR_MIRROR,
    ADDR_WRAP,
    MIP_LINEAR,
    MIP_NEAREST,
    MIP_NONE,
    RGBA8,
    VIEW_2D_ARRAY,
    Descriptor,
    Sampler,
)
from tmu_env.env import start_env
from tmu_env.stimulus import ALL_OPS, random_quad, run_quads

MODES = (ADDR_WRAP, ADDR_MIRROR, ADDR_CLAMP, ADDR_BORDER)
BORDER = tuple(f32_to_f16_bits(v) for v in (0.25, -1.5, 3.0, 0.75))

# FP32 patterns that the request port must clean or handle
POS_NAN = 0x7FC00000
SIGNALLING_NAN = 0x7F800001
NEG_NAN = 0xFFC00000
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
DENORMAL = 0x00000001
NEG_DENORMAL = 0x807FFFFF
NEG_ZERO = 0x80000000
BELOW_ONE = 0x3F7FFFFF
SPECIALS = [POS_NAN, SIGNALLING_NAN, NEG_NAN, POS_INF, NEG_INF, DENORMAL, NEG_DENORMAL, NEG_ZERO, BELOW_ONE,
            1e30, -1e30, 3.0, -2.0, 2.9999998, -2.0000002, 1.0]


def mode_samplers():
    return [Sampler(address_u=u, address_v=v, border=BORDER) for u in MODES for v in MODES]


@cocotb.test()
async def test_address_modes(dut):
    """Every pair of address modes on a power-of-two and an odd-sized texture."""
    rng = random.Random(10)
    textures = [Descriptor(fmt=RGBA8, width=8, height=4), Descriptor(fmt=RGBA8, width=5, height=3)]
    env = await start_env(dut, textures, mode_samplers(), seed=10)
    quads = []
    for desc in range(2):
        for samp in range(16):
            s = [rng.uniform(-3.2, 4.2) for _ in range(4)]
            t = [rng.uniform(-3.2, 4.2) for _ in range(4)]
            quads.append(dict(op=SAMPLE_LOD, desc=desc, samp=samp, s=s, t=t))
            quads.append(dict(op=SAMPLE_LOD, desc=desc, samp=samp, s=[-0.01, 1.0, 2.0, -1.0], t=[0.999, -0.5, 1.5, 2.5]))
    await run_quads(env, quads)


@cocotb.test()
async def test_one_by_one_level(dut):
    """Texel centres and half-texel edges on 1x1 levels under every mode."""
    textures = [
        Descriptor(fmt=RGBA8, width=1, height=1),
        Descriptor(fmt=RGBA8, width=4, height=2, levels=3),
        Descriptor(fmt=RGBA8, width=1, height=8, levels=4),
    ]
    samplers = [Sampler(address_u=m, address_v=m, mip_mode=MIP_NEAREST, border=BORDER) for m in MODES]
    env = await start_env(dut, textures, samplers, seed=11)
    points = [0.5, 0.0, 1.0, -0.5, 1.5, 2.0, -1.0, 1.25, 0.75, -0.25, 2.5, 0.99999994]
    quads = []
    for desc, lod in ((0, 0.0), (1, 2.0), (1, 5.0), (2, 3.0)):
        for samp in range(4):
            for start in range(0, len(points), 4):
                s = points[start : start + 4]
                t = list(reversed(s))
                quads.append(dict(op=SAMPLE_LOD, desc=desc, samp=samp, s=s, t=t, lod=[lod] * 4))
    await run_quads(env, quads)


@cocotb.test()
async def test_special_coordinates(dut):
    """NaN, infinite, denormal and boundary coordinates under every mode."""
    textures = [Descriptor(fmt=RGBA8, width=16, height=8)]
    env = await start_env(dut, textures, mode_samplers(), seed=12)
    quads = []
    for samp in (0, 5, 10, 15, 3, 12):
        for start in range(0, len(SPECIALS), 4):
            s = SPECIALS[start : start + 4]
            t = list(reversed(SPECIALS))[start : start + 4]
            quads.append(dict(op=SAMPLE_LOD, samp=samp, s=s, t=t))
            quads.append(dict(op=SAMPLE_LOD, samp=samp, s=[0.3] * 4, t=s))
    # special LOD values on a mipmapped texture are in test_ops_and_mips
    await run_quads(env, quads)


@cocotb.test()
async def test_array_layers(dut):
    """Layer rounding and clamping on a 2D array."""
    textures = [Descriptor(fmt=RGBA8, view=VIEW_2D_ARRAY, width=8, height=8, layers=5)]
    env = await start_env(dut, textures, [Sampler()], seed=13)
    layers = [-0.7, 0.49999997, 0.5, 1.5, 2.5, 3.4999998, 4.5, 100.0, POS_INF, NEG_INF, POS_NAN, NEG_ZERO,
              -0.5, 0.50000006, 3.5, 4.49]
    quads = []
    for start in range(0, len(layers), 4):
        quads.append(dict(op=SAMPLE_LOD, s=[0.1, 0.4, 0.6, 0.9], t=[0.2, 0.7, 0.3, 0.8], r=layers[start : start + 4]))
        quads.append(dict(op=SAMPLE, s=[0.1, 0.2, 0.1, 0.2], t=[0.5, 0.5, 0.6, 0.6], r=layers[start : start + 4]))
    await run_quads(env, quads)


@cocotb.test()
async def test_ops_and_mips(dut):
    """SAMPLE, SAMPLE_BIAS, SAMPLE_LOD and SAMPLE_GRAD with MIP_NONE, MIP_NEAREST and
    MIP_LINEAR with nearest filters, over several levels, biases and LOD clamps."""
    rng = random.Random(14)
    textures = [
        Descriptor(fmt=RGBA8, width=64, height=32, levels=7),
        Descriptor(fmt=RGBA8, width=20, height=10, levels=3),
        Descriptor(fmt=RGBA8, view=VIEW_2D_ARRAY, width=16, height=16, layers=3, levels=5),
    ]
    samplers = [
        Sampler(mip_mode=MIP_NONE),
        Sampler(mip_mode=MIP_NEAREST),
        Sampler(mip_mode=MIP_LINEAR),
        Sampler(mip_mode=MIP_NEAREST, lod_bias=-384, address_u=ADDR_MIRROR, address_v=ADDR_CLAMP),
        Sampler(mip_mode=MIP_LINEAR, lod_bias=200, min_lod=128, max_lod=600, address_u=ADDR_CLAMP),
        Sampler(mip_mode=MIP_NEAREST, min_lod=256, max_lod=256),
    ]
    env = await start_env(dut, textures, samplers, seed=14)
    quads = []
    for op in ALL_OPS:
        for desc in range(3):
            for samp in range(len(samplers)):
                quad = random_quad(rng, op, scale_log2=(-8.0, -1.0), anisotropy_log2=(0.0, 0.0), layers=3, lod=(-1.5, 7.5))
                quad.update(desc=desc, samp=samp, mask=rng.choice([0xF, 0xF, 0x5, 0x8, 0xE]))
                quads.append(quad)
    # exact LOD values around level boundaries and special LODs
    lods = [0.0, 0.5, 0.50390625, 1.49609375, 2.5, 6.0, 9.0, -3.0, POS_NAN, POS_INF, NEG_INF, DENORMAL]
    for samp in (1, 2):
        for start in range(0, len(lods), 4):
            quads.append(dict(op=SAMPLE_LOD, samp=samp, s=[0.3, 0.6, 0.7, 0.1], t=[0.1, 0.2, 0.8, 0.9], lod=lods[start : start + 4]))
            quads.append(dict(op=SAMPLE_BIAS, samp=samp, s=[0.3, 0.31, 0.3, 0.31], t=[0.1, 0.1, 0.11, 0.11], lod=lods[start : start + 4]))
    # special gradients
    grads = [[POS_INF, 0.0, 0.0, 0.0, 0.01, 0.0], [POS_NAN] * 6, [0.0] * 6, [1e-30, NEG_INF, 0.0, DENORMAL, 2.0, 0.0]]
    quads.append(dict(op=SAMPLE_GRAD, samp=1, s=[0.3, 0.6, 0.7, 0.1], t=[0.1, 0.2, 0.8, 0.9], grad=grads))
    quads.append(dict(op=SAMPLE, samp=2, s=[0.3, POS_INF, NEG_INF, POS_NAN], t=[0.1, 0.2, POS_INF, 0.9]))
    await run_quads(env, quads)
