"""Result order of one shader warp id across a park, 128 fills in flight, and reset with 128 fills and a refetch outstanding."""
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from tmu_env.env import (
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_PERF_MISSES,
    REG_PERF_QUADS,
    REG_PERF_RBEATS,
    REG_STATUS,
    err_count,
    start_env,
)
from tmu_env.inject import ALL_WORDS, REFETCH_ID, TIMING, DataStore, Line, run_warp, texel_quad
from tmu_env.mmu import PAGE_64K
from tmu_env.stimulus import warp

PARK_REPLAY = 1
LINE_FILL_IDS = 128
# six warps of four fresh lines per quad ask for 192 fills
FILL_WARPS = 6
AFTER_RESET_WARPS = 4
HOLD_LIMIT = 2000
ERR_COUNTERS = 14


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


def fills_by_reason(memory, reason):
    return [fills for _, fills, why in memory.hold_log if why == reason]


async def fills_env(dut, seed, warps):
    """Quads on fresh lines, four lines to a quad, with the L2 model holding every line fill."""
    rng = random.Random(seed)
    desc = Descriptor(fmt=RGBA8, width=1024, height=512)
    env = await start_env(dut, [desc], [Sampler()], seed=seed, page=PAGE_64K, **TIMING)
    quads = distinct_line_quads(desc, 8 * warps, rng)
    return env, desc, quads


@cocotb.test()
async def test_fills_outstanding(dut):
    """The L2 model answers no line fill until 128 are outstanding: exactly 128 fills go out, one per ARID."""
    env, _, quads = await fills_env(dut, 502, FILL_WARPS)
    env.memory.hold_line_fills(LINE_FILL_IDS, limit=HOLD_LIMIT)
    for number in range(FILL_WARPS):
        env.send_warp(warp(number, quads[8 * number : 8 * number + 8]))
    await env.wait_done(40000)
    await env.finish()
    memory = env.memory
    reached = fills_by_reason(memory, "reached")
    arids = {arid for _, arid, _, _ in memory.ar_log if arid < 0x80}
    lines = {va for beat in env.driver.sent for va in beat.prediction.lines}
    misses = await env.read(REG_PERF_MISSES)
    beats = await env.read(REG_PERF_RBEATS)
    dut._log.info(f"METRIC max_fills_outstanding={memory.max_fills} (hold {memory.hold_log}, {len(arids)} ARIDs used)")
    dut._log.info(f"PERF_MISSES {misses} for {len(lines)} lines, PERF_RBEATS {beats} for {memory.r_beats} R beats")
    print(f"METRIC max_fills_outstanding={memory.max_fills}")
    assert reached == [LINE_FILL_IDS], f"line fills outstanding while the L2 model held them: {memory.hold_log}"
    assert memory.max_fills == LINE_FILL_IDS, f"{memory.max_fills} line fills in flight at most, expected {LINE_FILL_IDS}"
    assert arids == set(range(LINE_FILL_IDS)), f"ARIDs of line fills {sorted(arids)}"
    assert misses == len(lines), f"PERF_MISSES {misses} for {len(lines)} distinct lines"
    assert beats == memory.r_beats, f"PERF_RBEATS {beats}, {memory.r_beats} R beats"


@cocotb.test()
async def test_reset_many_fills(dut):
    """A one-cycle reset with 128 line fills and a refetch outstanding, then the same and new lines from the reset state."""
    rng = random.Random(503)
    desc = Descriptor(fmt=RGBA8, width=1024, height=512)
    small = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc, small], [Sampler()], seed=503, page=PAGE_64K, **TIMING)
    quads = distinct_line_quads(desc, 8 * (FILL_WARPS + AFTER_RESET_WARPS), rng)
    memory = env.memory

    # a resident line with a double-bit error in every word, read first, so its refetch waits with the fills
    target = [texel_quad(small, 21, 13) | dict(desc=1)] * 8
    await run_warp(env, warp(63, target))
    line = Line(env, warp(63, target)[0])
    assert DataStore(dut).corrupt_line(line.data, [5, 44], **ALL_WORDS), "the line is not in the data store"
    memory.hold_line_fills(LINE_FILL_IDS, limit=HOLD_LIMIT, release=False, refetch=True)
    env.send_warp(warp(62, target))
    for number in range(FILL_WARPS):
        env.send_warp(warp(number, quads[8 * number : 8 * number + 8]))
    for _ in range(4 * HOLD_LIMIT):
        await RisingEdge(dut.clk)
        if memory.hold_log:
            break
    # a few cycles more, so that the block can try a 129th fill before the reset
    await ClockCycles(dut.clk, 16)
    fills = memory.line_fills_pending()
    refetches = [burst for burst in memory.pending if burst.arid == REFETCH_ID]
    dut._log.info(f"METRIC fills_at_reset={fills} (hold {memory.hold_log}, {len(refetches)} refetch,"
                  f" {len(env.mmu.pending)} walks outstanding)")
    print(f"METRIC fills_at_reset={fills}")
    assert memory.hold_log and memory.hold_log[0][2] == "reached", f"the L2 model's hold ended {memory.hold_log}"
    assert fills == LINE_FILL_IDS, f"{fills} fills outstanding at the reset"
    assert [burst.addr for burst in refetches] == [line.pa], f"refetches outstanding at the reset {refetches}"

    # the L2 model drops its bursts with the reset, so no R beat of a request from before it arrives
    await env.reset(cycles=1)
    reset_cycle = env.clock.now
    ars = len(memory.ar_log)
    rbeats = memory.r_beats
    assert not memory.pending, f"{len(memory.pending)} bursts left in the L2 model after the reset"
    await ClockCycles(dut.clk, 40)
    status = await env.read(REG_STATUS)
    assert status == 1, f"STATUS {status:#x} after the reset, expected IDLE alone"
    assert len(memory.ar_log) == ars, "AR issued after the reset before any request"
    counts = [await env.read(address) for address in (REG_PERF_QUADS, REG_PERF_MISSES, REG_PERF_RBEATS)]
    counts += [await env.read(err_count(n)) for n in range(ERR_COUNTERS)]
    assert not any(counts), f"PERF_QUADS, PERF_MISSES, PERF_RBEATS and the error counters after the reset {counts}"

    # the lines that were PENDING or refetching at the reset come first, then fresh ones
    await env.start_tables()
    await env.set_counts(2, 1)
    follow = [warp(0, target)] + [warp(1 + n, quads[8 * n : 8 * n + 8]) for n in range(FILL_WARPS + AFTER_RESET_WARPS)]
    for beats in follow:
        env.send_warp(beats)
    await env.wait_done(40000)
    await env.finish()
    completed = [(cycle, arid) for cycle, arid, _, _ in memory.completed if cycle > reset_cycle]
    for cycle, arid in completed:
        issued = [c for c, a, _, _ in memory.ar_log[ars:] if a == arid and c < cycle]
        assert issued, f"burst ID {arid:#x} completed at cycle {cycle} without an AR after the reset"
    lines = {va for beats in follow for sent in beats for va in sent.prediction.lines}
    misses = await env.read(REG_PERF_MISSES)
    beats = await env.read(REG_PERF_RBEATS)
    fill_ars = sum(1 for _, arid, _, _ in memory.ar_log[ars:] if arid < 0x80)
    refetch_ars = sum(1 for _, arid, _, _ in memory.ar_log[ars:] if arid == REFETCH_ID)
    dut._log.info(f"after the reset: {fill_ars} fills, {refetch_ars} refetches, {len(lines)} lines,"
                  f" PERF_MISSES {misses}, PERF_RBEATS {beats}")
    assert misses == len(lines) == fill_ars, f"PERF_MISSES {misses}, {fill_ars} fills for {len(lines)} lines"
    assert refetch_ars == 0, f"{refetch_ars} refetches after the reset, the line was filled afresh"
    assert beats == memory.r_beats - rbeats, f"PERF_RBEATS {beats}, {memory.r_beats - rbeats} R beats after the reset"
