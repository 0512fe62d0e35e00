"""Reset, credits, the ID register and one warp of nearest RGBA8 at level 0."""
import random

import cocotb
from cocotb.triggers import ClockCycles

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from tmu_env.env import ID_VALUE, REG_ID, REG_STATUS, TmuEnv
from tmu_env.stimulus import warp


def check_credit_window(edges):
    assert edges, "no request credit within 64 cycles of reset"
    assert edges[0] <= 4, f"first request credit in cycle {edges[0]} after reset, the limit is 4"
    expected = list(range(edges[0], edges[0] + 32))
    assert edges == expected, f"request credits in cycles {edges}, expected 32 consecutive"


@cocotb.test()
async def test_reset_credits_id(dut):
    env = TmuEnv(dut, seed=1)
    await env.start()
    await ClockCycles(dut.clk, 40)
    check_credit_window(env.credit_edges)
    assert env.driver.credits == 32, f"shader holds {env.driver.credits} request credits"
    ident = await env.read(REG_ID)
    assert ident == ID_VALUE, f"ID {ident:#x}"
    status = await env.read(REG_STATUS)
    assert status & 1, f"STATUS {status:#x} not IDLE after reset"


@cocotb.test()
async def test_nearest_rgba8_warp(dut):
    rng = random.Random(2)
    env = TmuEnv(dut, seed=2)
    await env.start()
    desc = env.layout.place_texture(Descriptor(fmt=RGBA8, width=32, height=16, levels=1))
    env.layout.write_descriptor(0, desc)
    env.layout.write_sampler(0, Sampler())
    await env.set_counts(1, 1)
    quads = []
    for _ in range(8):
        s = [rng.uniform(0, 1) for _ in range(4)]
        t = [rng.uniform(0, 1) for _ in range(4)]
        quads.append(dict(op=SAMPLE_LOD, s=s, t=t))
    env.send_warp(warp(5, quads))
    await env.wait_done(limit=20000)
    env.check()
    assert env.scoreboard.checked == 8
