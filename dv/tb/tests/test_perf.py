"""Throughput and AXI read-data utilisation, printed as METRIC lines, with every result checked."""
import math
import random

import cocotb
from cocotb.triggers import RisingEdge

from model.sample import SAMPLE
from model.texture import BC6H_SF16, BC7, MIP_LINEAR, MIP_NONE, RGBA8, Descriptor, Sampler, level_offsets
from tmu_env.env import REG_PERF_CYCLES, REG_PERF_MISSES, REG_PERF_QUADS, REG_PERF_RBEATS, start_env
from tmu_env.mmu import PAGE_64K
from tmu_env.stimulus import fill_bptc, quad_at, warp

PERF = dict(latency=256, jitter=0, interleave=False, arready_chance=1.0, walk_latency=32, walk_jitter=0,
            mmu_ready_chance=1.0, pause_chance=0.0, buffer_depth=64, credit_chance=1.0, watchdog_cycles=6000)
WARPS = 2000
TRILINEAR_WARPS = 500
BILINEAR_THRESHOLD = 0.9
R_BUSY_THRESHOLD = 0.85
PERF_REGS = (
    ("PERF_CYCLES", REG_PERF_CYCLES),
    ("PERF_QUADS", REG_PERF_QUADS),
    ("PERF_MISSES", REG_PERF_MISSES),
    ("PERF_RBEATS", REG_PERF_RBEATS),
)


def bilinear_quad(rng, desc, size):
    x, y = rng.random(), rng.random()
    angle = rng.uniform(0, 2 * math.pi)
    step = rng.uniform(1.0, 1.4) / size
    dx = (step * math.cos(angle), step * math.sin(angle))
    dy = (-step * math.sin(angle), step * math.cos(angle))
    s, t = quad_at(x, y, dx, dy)
    return dict(op=SAMPLE, desc=desc, s=s, t=t)


async def bilinear_run(dut, textures, size, seed, same_coordinates, fmt=RGBA8):
    rng = random.Random(seed)
    descs = [Descriptor(fmt=fmt, width=size, height=size) for _ in range(textures)]
    samp = Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_NONE)
    env = await start_env(dut, descs, [samp], seed=seed, page=PAGE_64K, **PERF)
    if fmt != RGBA8:
        # Builder blocks spread over the modes, which random bytes would not. They take a generator
        # of their own, so the quads are those of the RGBA8 run.
        blocks = random.Random(seed + 1)
        for desc in descs:
            fill_bptc(env, desc, blocks)
    for number in range(WARPS):
        quads = []
        for _ in range(8):
            quad = bilinear_quad(rng, 0, size)
            quad["desc"] = rng.randrange(textures) if same_coordinates else 0
            quads.append(quad)
        env.send_warp(warp(number % 64, quads))
    await env.wait_done(limit=400000)
    env.check()
    sent = env.driver.sent
    # a beat driven after edge n is accepted at edge n + 1, and both ends are counted
    first = min(beat.accepted_cycle for beat in sent) + 1
    last = max(result.cycle for result in env.monitor.results)
    cycles = last - first + 1
    return 8 * WARPS / cycles, cycles


@cocotb.test()
async def test_bilinear_throughput(dut):
    rate, cycles = await bilinear_run(dut, 1, 64, 61, False)
    dut._log.info(f"METRIC quads_per_clock={rate:.3f} (one 64x64 texture, {8 * WARPS} quads in {cycles} cycles)")
    print(f"METRIC quads_per_clock={rate:.3f}")
    assert rate >= BILINEAR_THRESHOLD, f"{rate:.3f} quads per clock, the target is {BILINEAR_THRESHOLD}"


@cocotb.test()
async def test_bilinear_throughput_16_textures(dut):
    rate, cycles = await bilinear_run(dut, 16, 16, 62, True)
    dut._log.info(
        f"METRIC quads_per_clock_16_textures={rate:.3f} ({8 * WARPS} quads in {cycles} cycles, target {BILINEAR_THRESHOLD})"
    )
    print(f"METRIC quads_per_clock_16_textures={rate:.3f}")
    assert rate >= BILINEAR_THRESHOLD, f"{rate:.3f} quads per clock with 16 textures, the target is {BILINEAR_THRESHOLD}"


async def bptc_throughput(dut, fmt, name):
    rate, cycles = await bilinear_run(dut, 1, 64, 61, False, fmt)
    dut._log.info(f"METRIC quads_per_clock_{name}={rate:.3f} (one 64x64 texture, {8 * WARPS} quads in {cycles} cycles)")
    print(f"METRIC quads_per_clock_{name}={rate:.3f}")
    assert rate >= BILINEAR_THRESHOLD, f"{rate:.3f} quads per clock on {name}, the target is {BILINEAR_THRESHOLD}"


@cocotb.test()
async def test_bilinear_throughput_bc7(dut):
    await bptc_throughput(dut, BC7, "bc7")


@cocotb.test()
async def test_bilinear_throughput_bc6h(dut):
    await bptc_throughput(dut, BC6H_SF16, "bc6h_sf16")


@cocotb.test()
async def test_miss_latency(dut):
    """Cycles from the acceptance of beat 0 to the AR of its line fill, with the tables, page and micro-TLB warm."""
    desc = Descriptor(fmt=RGBA8, width=256, height=256)
    samp = Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_NONE)
    env = await start_env(dut, [desc], [samp], seed=64, page=PAGE_64K, **PERF)
    # 64 texel rows fill a 64 KiB page, so quads 36 rows apart walk every page of the texture
    env.send_warp(warp(0, [quad_at_texel(desc, 4, 36 * n) for n in range(8)]))
    await env.wait_done(20000)
    latencies = []
    for number in range(8):
        beats = warp(10 + number, [quad_at_texel(desc, 20 + 24 * number, 9 + 31 * number)] * 8)
        lines = {env.mmu.translate(va) for va in env.model.predict(beats[0]).lines}
        walks = len(env.mmu.walk_log)
        ars = len(env.memory.ar_log)
        env.send_warp(beats)
        await env.wait_done(20000)
        fills = [(cycle, addr) for cycle, arid, addr, _ in env.memory.ar_log[ars:] if arid < 0x80]
        assert fills and fills[0][1] in lines, f"first fill {fills[:1]}, lines of beat 0 {[hex(a) for a in lines]}"
        assert len(env.mmu.walk_log) == walks, "the micro-TLB was not warm"
        latencies.append(fills[0][0] - (beats[0].accepted_cycle + 1))
    env.check()
    dut._log.info(f"METRIC beat0_to_miss_ar={min(latencies)} (cycles from acceptance to AR, all runs {latencies})")
    print(f"METRIC beat0_to_miss_ar={min(latencies)}")
    print(f"METRIC beat0_to_miss_ar_max={max(latencies)}")


def quad_at_texel(desc, x, y):
    """Every lane at the centre of one texel of level 0."""
    return dict(op=SAMPLE, s=[(x + 0.5) / desc.width] * 4, t=[(y + 0.5) / desc.height] * 4)


def trilinear_quads(rng, count, size, step):
    """Quads in raster sweeps over a grid of 256 by 128 texels, each at a random offset from its point."""
    quads = []
    per_row = size // 256
    per_sweep = per_row * (size // 128)
    for index in range(count):
        cell = index % per_sweep
        x = (256 * (cell % per_row) + 16 + 128 * rng.random()) / size
        y = (128 * (cell // per_row) + 16 + 64 * rng.random()) / size
        s, t = quad_at(x, y, (step / size, 0.0), (0.0, step / size))
        quads.append(dict(op=SAMPLE, s=s, t=t))
    return quads


async def watch_r_channel(dut, clock, cycles):
    while True:
        await RisingEdge(dut.clk)
        if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1:
            cycles.append(clock.now)


def fills_in_flight(memory, start, end):
    """Mean count of line fills between their AR and their last beat over the window."""
    issued = [cycle for cycle, arid, _, _ in memory.ar_log if arid < 0x80]
    done = [cycle for cycle, arid, _, _ in memory.completed if arid < 0x80]
    held = sum(max(0, min(b, end) - max(a, start)) for a, b in zip(sorted(issued), sorted(done)))
    return held / (end - start)


@cocotb.test()
async def test_axi_read_utilisation(dut):
    """Sparse trilinear quads on levels 3 and 4 need more line fills than the R channel can carry."""
    rng = random.Random(63)
    size = 4096
    step = 2.0**3.5
    desc = Descriptor(fmt=RGBA8, width=size, height=size, levels=13)
    env = await start_env(dut, seed=63, **PERF)
    env.layout.place_texture(desc, page=PAGE_64K, data=bytes(0))
    offsets, _ = level_offsets(desc)
    for level in (3, 4):
        length = offsets[level + 1] - offsets[level]
        env.layout.write_va(desc.base + offsets[level], rng.getrandbits(8 * length).to_bytes(length, "little"))
    env.layout.write_descriptor(0, desc)
    env.layout.write_sampler(0, Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, max_aniso=1))
    await env.set_counts(1, 1)
    r_cycles = []
    cocotb.start_soon(watch_r_channel(dut, env.clock, r_cycles))
    quads = trilinear_quads(rng, 8 * TRILINEAR_WARPS, size, step)
    for number in range(TRILINEAR_WARPS):
        env.send_warp(warp(number % 64, quads[8 * number : 8 * number + 8]))
    await env.wait_done(limit=2000000)

    sent = env.driver.sent
    plans = [lane.plan for beat in sent[:4] for lane in beat.prediction.lanes]
    assert all((p.level, p.frac) == (3, 128) for p in plans), f"stimulus does not blend levels 3 and 4: {plans[:4]}"
    lines = [len(beat.prediction.lines) for beat in sent]
    distinct = len({line for beat in sent for line in beat.prediction.lines})

    # window from 2,048 cycles after the first R beat to the acceptance of the last request beat
    start = r_cycles[0] + 2048
    end = max(beat.accepted_cycle for beat in sent) + 1
    busy = sum(1 for cycle in r_cycles if start <= cycle < end) / (end - start)
    held = fills_in_flight(env.memory, start, end)
    quads_done = sum(1 for result in env.monitor.results if start <= result.cycle < end)
    counters = {name: await env.read(reg) for name, reg in PERF_REGS}
    dut._log.info(
        f"stimulus: {sum(lines) / len(lines):.2f} lines per quad, {distinct} distinct lines for {len(lines)} quads"
    )
    dut._log.info(
        f"window {start}..{end}: {busy:.3f} R busy, {quads_done / (end - start):.3f} quads per clock, "
        f"{held:.1f} fills outstanding on average, {env.memory.max_fills} at most, {len(env.mmu.walk_log)} walks"
    )
    dut._log.info("counters over the run: " + ", ".join(f"{name} {value}" for name, value in counters.items()))
    dut._log.info(f"METRIC axi_r_busy={busy:.3f} (target {R_BUSY_THRESHOLD})")
    print(f"METRIC axi_r_busy={busy:.3f}")
    env.check()
    assert busy >= R_BUSY_THRESHOLD, f"R channel busy {busy:.3f} of the window, the target is {R_BUSY_THRESHOLD}"
