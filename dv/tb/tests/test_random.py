"""Random warps with pauses, result backpressure, memory latency and scattered pages."""
import random

import cocotb

from model.fp import f32_to_f16_bits
from model.sample import SAMPLE, SAMPLE_BIAS, SAMPLE_GRAD
from model.texture import (
    RGBA8,
    SRGB_FORMATS,
    VIEW_2D,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
    Descriptor,
    Sampler,
)
from tmu_env.env import start_env
from tmu_env.mmu import PAGE_4K, PAGE_64K
from tmu_env.stimulus import ALL_OPS, random_quad, warp

TRAFFIC = dict(
    latency=40,
    jitter=120,
    interleave=True,
    arready_chance=0.7,
    walk_latency=20,
    walk_jitter=60,
    mmu_ready_chance=0.8,
    pause_chance=0.2,
    buffer_depth=6,
    credit_chance=0.3,
)


def random_descriptor(rng, formats, views):
    fmt = rng.choice(formats)
    view = rng.choice(views)
    if view == VIEW_CUBE:
        width = height = rng.choice([1, 2, 3, 8, 16, 24])
        layers = 6
    else:
        width = rng.choice([1, 2, 3, 5, 8, 16, 31, 64, 100])
        height = rng.choice([1, 2, 4, 7, 16, 33, 64])
        layers = rng.randint(2, 5) if view == VIEW_2D_ARRAY else 1
    levels = rng.randint(1, max(width, height).bit_length())
    srgb = int(fmt in SRGB_FORMATS and rng.random() < 0.4)
    return Descriptor(fmt=fmt, srgb=srgb, view=view, width=width, height=height, layers=layers, levels=levels)


def random_sampler(rng, linear, aniso):
    min_lod = rng.choice([0, 0, 0, 64, 300])
    return Sampler(
        mag_linear=int(linear and rng.random() < 0.7),
        min_linear=int(linear and rng.random() < 0.7),
        mip_mode=rng.choice([0, 1, 2]),
        address_u=rng.randint(0, 3),
        address_v=rng.randint(0, 3),
        max_aniso=rng.randint(1, 16) if aniso else 1,
        lod_bias=rng.choice([0, 0, -256, 100, 512]),
        min_lod=min_lod,
        max_lod=rng.choice([min_lod, min_lod + 200, 3840]),
        border=tuple(f32_to_f16_bits(rng.uniform(-2, 2)) for _ in range(4)),
    )


async def random_run(dut, seed, warps=40, formats=(RGBA8,), views=(VIEW_2D, VIEW_2D_ARRAY), linear=False, aniso=False, ops=ALL_OPS):
    rng = random.Random(seed)
    textures = [random_descriptor(rng, formats, views) for _ in range(10)]
    samplers = [random_sampler(rng, linear, aniso) for _ in range(8)]
    env = await start_env(dut, seed=seed, watchdog_cycles=8000, **TRAFFIC)
    for index, desc in enumerate(textures):
        page = rng.choice([PAGE_4K, PAGE_64K])
        env.layout.place_texture(desc, page=page, scatter=rng.random() < 0.6)
        env.layout.write_descriptor(index, desc)
    for index, samp in enumerate(samplers):
        env.layout.write_sampler(index, samp)
    await env.set_counts(len(textures), len(samplers))
    for _ in range(warps):
        quads = []
        for _ in range(8):
            desc = rng.randrange(len(textures))
            op = rng.choice(ops)
            quad = random_quad(
                rng,
                op,
                scale_log2=(-9.0, 0.5),
                anisotropy_log2=(0.0, 4.0) if aniso else (0.0, 0.0),
                span=(-1.0, 1.0) if textures[desc].view == VIEW_CUBE else (-1.5, 2.5),
                layers=textures[desc].layers,
            )
            if textures[desc].view == VIEW_CUBE:
                quad["r"] = [rng.choice([-1, 1]) * rng.uniform(0.2, 1.2)] * 4
            quad.update(desc=desc, samp=rng.randrange(len(samplers)), mask=rng.choice([0xF, 0xF, 0xF, 0x1, 0x6, 0xB, 0x0]))
            quads.append(quad)
        env.send_warp(warp(rng.randrange(64), quads))
    await env.wait_done(limit=400000)
    env.check()
    dut._log.info(f"{env.scoreboard.checked} results, status counts {dict(env.scoreboard.by_status)}")


# Each test adds one group of features to nearest RGBA8, so a missing feature fails its own test only


@cocotb.test()
async def test_random_nearest_rgba8(dut):
    await random_run(dut, seed=21)


@cocotb.test()
async def test_random_linear_rgba8(dut):
    await random_run(dut, seed=22, linear=True)


@cocotb.test()
async def test_random_anisotropic(dut):
    await random_run(dut, seed=23, linear=True, aniso=True, ops=(SAMPLE, SAMPLE_BIAS, SAMPLE_GRAD))


@cocotb.test()
async def test_random_formats(dut):
    await random_run(dut, seed=24, linear=True, formats=tuple(range(13)))

