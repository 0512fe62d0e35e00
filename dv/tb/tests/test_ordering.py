"""Result order of one shader warp id across a park, fills in flight, and reset with many fills outstanding."""
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from tmu_env.env import REG_PARK_CMD, REG_PARK_VALID, REG_STATUS, start_env
from tmu_env.inject import TIMING, texel_quad
from tmu_env.mmu import PAGE_64K
from tmu_env.stimulus import warp

PARK_REPLAY = 1
LINE_FILL_IDS = 128


@cocotb.test()
async def test_same_warp_id_across_park(dut):
    """The older of two warps with one shader warp id parks; the younger returns nothing before its replay."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=501)
    env.send_warp(warp(62, [texel_quad(desc, 3 + 4 * n, 2 + n % 4) for n in range(8)]))
    await env.wait_done(20000)
    first = (desc.base + 8192 + 4095) // 4096 * 4096
    saved = {vpn: env.mmu.pages.pop(vpn) for vpn in range(first >> 12, ((desc.base + 16383) >> 12) + 1) if vpn in env.mmu.pages}
    older = warp(5, [texel_quad(desc, 3 + 4 * n, 60 if n == 2 else 1 + n % 3) for n in range(8)])
    younger = warp(5, [texel_quad(desc, 2 + 4 * n, 2) for n in range(8)])
    env.send_warp(older)
    env.send_warp(younger)
    for _ in range(300):
        await ClockCycles(dut.clk, 10)
        valid = await env.read(REG_PARK_VALID)
        if valid:
            break
    else:
        raise AssertionError("the older warp did not park")
    await ClockCycles(dut.clk, 600)
    seen = [r.beat for r in env.monitor.results if r.warp_id == 5]
    assert seen == [0, 1], f"results of warp id 5 while the older warp is parked: {seen}"
    assert all(beat.accepted_cycle >= 0 for beat in younger), "the younger warp was not accepted"
    env.mmu.pages.update(saved)
    await env.write(REG_PARK_CMD, (valid.bit_length() - 1) | (PARK_REPLAY << 4))
    await env.wait_done(20000)
    env.check()
    seen = [r.beat for r in env.monitor.results if r.warp_id == 5]
    assert seen == list(range(8)) * 2, f"result order of warp id 5: {seen}"
    # the scoreboard pops expected beats in send order, so the older warp's results came first
    assert all(b.result.cycle < younger[0].result.cycle for b in older)


def distinct_line_quads(desc, count, rng):
    """Quads whose four lanes sit in four different lines, each line used once."""
    tiles_x, tiles_y = desc.width // 8, desc.height // 4
    tiles = list(range(tiles_x * tiles_y))
    rng.shuffle(tiles)
    quads = []
    for index in range(count):
        lanes = tiles[4 * index : 4 * index + 4]
        s = [(8 * (tile % tiles_x) + 3.5) / desc.width for tile in lanes]
        t = [(4 * (tile // tiles_x) + 1.5) / desc.height for tile in lanes]
        quads.append(dict(op=SAMPLE_LOD, s=s, t=t))
    return quads


@cocotb.test()
async def test_fills_outstanding(dut):
    """Misses on fresh lines with a 256-cycle memory: the number of line fills in flight at once."""
    rng = random.Random(502)
    desc = Descriptor(fmt=RGBA8, width=1024, height=512)
    env = await start_env(dut, [desc], [Sampler()], seed=502, page=PAGE_64K, **TIMING)
    quads = distinct_line_quads(desc, 8 * 64, rng)
    for number in range(64):
        env.send_warp(warp(number, quads[8 * number : 8 * number + 8]))
    await env.wait_done(200000)
    env.check()
    fills = env.memory.max_fills
    dut._log.info(f"METRIC max_fills_outstanding={fills} (ARIDs used {len({a for _, a, _, _ in env.memory.ar_log if a < 0x80})})")
    print(f"METRIC max_fills_outstanding={fills}")
    assert fills <= LINE_FILL_IDS


@cocotb.test()
async def test_reset_many_fills(dut):
    """Reset with as many fills outstanding as the traffic reaches, then clean traffic from the reset state."""
    rng = random.Random(503)
    desc = Descriptor(fmt=RGBA8, width=1024, height=512)
    env = await start_env(dut, [desc], [Sampler()], seed=503, page=PAGE_64K, **TIMING)
    quads = distinct_line_quads(desc, 8 * 64, rng)
    for number in range(40):
        env.send_warp(warp(number, quads[8 * number : 8 * number + 8]))
    peak = 0
    for _ in range(3000):
        await RisingEdge(dut.clk)
        fills = sum(1 for burst in env.memory.pending if burst.arid < 0x80)
        peak = max(peak, fills)
        if fills >= 120 or (peak and fills < peak - 8):
            break
    dut._log.info(f"METRIC fills_at_reset={fills} (peak {peak}, {len(env.mmu.pending)} walks outstanding)")
    print(f"METRIC fills_at_reset={fills}")
    assert fills >= 32, f"only {fills} fills outstanding before the reset"
    await env.reset(cycles=6)
    await ClockCycles(dut.clk, 20)
    assert (await env.read(REG_STATUS)) & 1, "not idle after reset"
    await env.start_tables()
    await env.set_counts(1, 1)
    follow = distinct_line_quads(desc, 8 * 64, random.Random(504))[: 8 * 24]
    for number in range(24):
        env.send_warp(warp(number, follow[8 * number : 8 * number + 8]))
    await env.wait_done(200000)
    env.check()
