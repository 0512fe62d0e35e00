"""Data-store errors injected at a fixed rate per word read, with the recovery time of every affected warp."""
import random

import cocotb

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from tmu_env.env import start_env
from tmu_env.inject import (
    CNT_DATA_DBE,
    CNT_DATA_SBE,
    CNT_REFETCH,
    RECOVERY_LIMIT,
    TIMING,
    Line,
    RateInjector,
    counters,
    warp_latency,
)
from tmu_env.mmu import PAGE_64K
from tmu_env.stimulus import warp

WARPS = 240


def line_quad(desc, tile):
    """Four bilinear lanes on the four 2x2 blocks at odd columns of one 8x4 tile.

    Between them the lanes read each of the line's sixteen 64-bit words once, so one
    draw per word of the line is one draw per word read.
    """
    tiles_x = desc.width // 8
    x0, y0 = 8 * (tile % tiles_x), 4 * (tile // tiles_x)
    corners = [(x0 + 1, y0), (x0 + 5, y0), (x0 + 1, y0 + 2), (x0 + 5, y0 + 2)]
    s = [(x + 1) / desc.width for x, _ in corners]
    t = [(y + 1) / desc.height for _, y in corners]
    return dict(op=SAMPLE_LOD, s=s, t=t)


@cocotb.test()
async def test_data_error_rate(dut):
    """Isolated warps, half on resident lines and half on new ones, with 1/1,000 single-bit and 1/10,000 double-bit errors per word read."""
    rng = random.Random(206)
    desc = Descriptor(fmt=RGBA8, width=512, height=512)
    sampler = Sampler(mag_linear=1, min_linear=1)
    env = await start_env(dut, [desc], [sampler], seed=206, page=PAGE_64K, **TIMING)
    injector = RateInjector(dut, 207)
    fresh = list(range(8 * WARPS))
    recent = []
    affected = []
    slowest = 0
    for number in range(WARPS):
        fill = number % 2 == 0
        tiles = [fresh.pop(0) for _ in range(8)] if fill else rng.sample(recent[-96:], 8)
        beats = warp(number % 64, [line_quad(desc, tile) for tile in tiles])
        lines = [Line(env, beat) for beat in beats]
        (before,) = await counters(env, CNT_DATA_DBE)
        tasks = []
        for line in lines:
            if fill:
                tasks.append(cocotb.start_soon(injector.inject_landing(line.data)))
            else:
                injector.inject_line(line.data)
        env.send_warp(beats)
        await env.wait_done(20000)
        for task in tasks:
            task.cancel()
        latency = warp_latency(beats)
        slowest = max(slowest, latency)
        (after,) = await counters(env, CNT_DATA_DBE)
        if after != before:
            affected.append(latency)
        if fill:
            recent += tiles
    env.check()
    sbe, dbe, refetch = await counters(env, CNT_DATA_SBE, CNT_DATA_DBE, CNT_REFETCH)
    worst = max(affected, default=0)
    dut._log.info(
        f"METRIC max_error_warp_latency={worst} ({len(affected)} affected warps of {WARPS}, {injector.singles} single"
        f" and {injector.doubles} double injections, DATA_SBE {sbe}, DATA_DBE {dbe}, REFETCH {refetch},"
        f" slowest warp {slowest})"
    )
    print(f"METRIC max_error_warp_latency={worst}")
    assert injector.doubles >= 1 and affected, "no double-bit error was detected, the run shows nothing"
    assert worst <= RECOVERY_LIMIT, f"an affected warp took {worst} cycles"
