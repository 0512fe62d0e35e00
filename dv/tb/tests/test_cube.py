"""Cube views: face selection, seams and corners, directed and random."""
import random

import cocotb

from model.sample import SAMPLE_LOD
from model.texture import BC1, RGBA8, VIEW_CUBE, Descriptor, Sampler
from test_random import random_run
from tmu_env.env import start_env
from tmu_env.stimulus import run_quads

AXES = [(1, 0, 0), (-1, 0, 0), (0, 1, 0), (0, -1, 0), (0, 0, 1), (0, 0, -1)]


def direction_quad(directions, lod=0.0):
    s, t, r = (list(component) for component in zip(*directions))
    return dict(op=SAMPLE_LOD, s=s, t=t, r=r, lod=[lod] * 4)


@cocotb.test()
async def test_cube_faces_nearest(dut):
    """Every face centre, ties between axes and directions near every edge, nearest."""
    rng = random.Random(71)
    textures = [Descriptor(fmt=RGBA8, view=VIEW_CUBE, width=size, height=size, layers=6, levels=levels)
                for size, levels in ((8, 4), (1, 1), (3, 2))]
    env = await start_env(dut, textures, [Sampler(mip_mode=1)], seed=71)
    quads = []
    ties = [(1, 1, 0), (1, 1, 1), (-1, 1, -1), (0, -1, -1), (-0.0, 0.0, -0.0), (1, -1, 0), (0.5, 0.5, -0.5), (0, 0, 0)]
    for desc in range(3):
        quads.append(direction_quad(AXES[:4]) | dict(desc=desc))
        quads.append(direction_quad(AXES[4:] + ties[:2]) | dict(desc=desc))
        quads.append(direction_quad(ties[2:6]) | dict(desc=desc))
        quads.append(direction_quad(ties[6:] + [(0.0, 1e-30, 0.0), (3e38, -3e38, 1.0)]) | dict(desc=desc))
        for _ in range(4):
            major = rng.randrange(3)
            directions = []
            for _ in range(4):
                vector = [rng.uniform(-1, 1) for _ in range(3)]
                vector[major] = rng.choice([-1, 1]) * max(abs(vector[(major + 1) % 3]), abs(vector[(major + 2) % 3])) * rng.uniform(1.0, 1.02)
                directions.append(vector)
            quads.append(direction_quad(directions, lod=rng.uniform(0, 3)) | dict(desc=desc))
    await run_quads(env, quads)


@cocotb.test()
async def test_cube_linear_seams(dut):
    """Linear footprints across seams and corners on small faces."""
    rng = random.Random(72)
    textures = [Descriptor(fmt=RGBA8, view=VIEW_CUBE, width=size, height=size, layers=6) for size in (1, 2, 5)]
    env = await start_env(dut, textures, [Sampler(mag_linear=1, min_linear=1)], seed=72)
    quads = []
    for desc in range(3):
        for _ in range(8):
            directions = [[rng.uniform(-1, 1) for _ in range(3)] for _ in range(4)]
            quads.append(direction_quad(directions) | dict(desc=desc))
    await run_quads(env, quads)


@cocotb.test()
async def test_random_cube(dut):
    await random_run(dut, seed=25, linear=True, aniso=True, views=(VIEW_CUBE,), formats=(RGBA8, BC1))
