"""Fills outstanding, page walks, out-of-order fills and invalidates."""
import random

import cocotb

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, RGBA16F, Descriptor, Sampler
from tmu_env.env import REG_INVALIDATE, REG_PERF_MISSES, REG_PERF_RBEATS, REG_STATUS, start_env
from tmu_env.mmu import PAGE_4K, PAGE_64K
from tmu_env.stimulus import run_quads


@cocotb.test()
async def test_many_fills_outstanding(dut):
    """Quads whose lanes all miss on distinct lines, with a 256-cycle memory latency."""
    rng = random.Random(41)
    env = await start_env(dut, seed=41, latency=256, jitter=0, interleave=False, buffer_depth=64, watchdog_cycles=4000)
    desc = env.layout.place_texture(Descriptor(fmt=RGBA8, width=1024, height=512))
    env.layout.write_descriptor(0, desc)
    env.layout.write_sampler(0, Sampler())
    await env.set_counts(1, 1)
    # 128 tiles across by 128 down; every lane gets a tile of its own
    tiles = rng.sample(range(128 * 128), 4 * 8 * 40)
    quads = []
    for start in range(0, len(tiles), 4):
        s = [((tile % 128) * 8 + 4) / 1024 for tile in tiles[start : start + 4]]
        t = [((tile // 128) * 4 + 2) / 512 for tile in tiles[start : start + 4]]
        quads.append(dict(op=SAMPLE_LOD, s=s, t=t))
    await run_quads(env, quads)
    misses = await env.read(REG_PERF_MISSES)
    beats = await env.read(REG_PERF_RBEATS)
    dut._log.info(f"METRIC max_fills_outstanding={env.memory.max_fills}")
    dut._log.info(f"PERF_MISSES {misses}, PERF_RBEATS {beats}, AR {len(env.memory.ar_log)}, R beats {env.memory.r_beats}")
    assert misses == len(tiles), f"PERF_MISSES {misses} for {len(tiles)} distinct lines"
    assert beats == env.memory.r_beats, f"PERF_RBEATS {beats}, {env.memory.r_beats} R beats"
    assert env.memory.max_fills <= 128


@cocotb.test()
async def test_walks_and_page_sizes(dut):
    """Scattered 4 KiB and 64 KiB pages, walks out of order and merged per page."""
    rng = random.Random(42)
    env = await start_env(dut, seed=42, latency=30, jitter=100, walk_latency=10, walk_jitter=200, mmu_ready_chance=0.5, watchdog_cycles=6000)
    textures = [
        Descriptor(fmt=RGBA8, width=256, height=256, levels=3),
        Descriptor(fmt=RGBA16F, width=128, height=128, levels=2),
        Descriptor(fmt=RGBA8, width=512, height=64),
    ]
    for index, (desc, page) in enumerate(zip(textures, (PAGE_4K, PAGE_64K, PAGE_4K))):
        env.layout.place_texture(desc, page=page, scatter=True)
        env.layout.write_descriptor(index, desc)
    env.layout.write_sampler(0, Sampler(mip_mode=1))
    await env.set_counts(3, 1)
    quads = []
    for _ in range(40 * 8):
        desc = rng.randrange(3)
        # a quad's lanes fall in one or two pages, so misses meet walks in flight
        x, y = rng.random(), rng.random()
        s = [x + rng.uniform(0, 0.02) for _ in range(4)]
        t = [y + rng.uniform(0, 0.02) for _ in range(4)]
        quads.append(dict(op=SAMPLE_LOD, desc=desc, s=s, t=t, lod=[rng.choice([0.0, 1.0, 2.0])] * 4))
    await run_quads(env, quads)
    walks = len(env.mmu.walk_log)
    pages = len({vpn for _, _, vpn in env.mmu.walk_log})
    dut._log.info(f"METRIC walks={walks} distinct_pages_walked={pages} max_walks_outstanding={env.mmu.max_outstanding}")
    assert env.mmu.max_outstanding <= 8


@cocotb.test()
async def test_out_of_order_fills(dut):
    """Bursts returned in any order with beats of different IDs interleaved."""
    rng = random.Random(43)
    env = await start_env(dut, seed=43, latency=5, jitter=300, interleave=True, arready_chance=0.6, watchdog_cycles=6000)
    desc = env.layout.place_texture(Descriptor(fmt=RGBA8, width=128, height=128, levels=8), page=PAGE_64K)
    env.layout.write_descriptor(0, desc)
    env.layout.write_sampler(0, Sampler(mip_mode=1))
    await env.set_counts(1, 1)
    quads = []
    for _ in range(30 * 8):
        s = [rng.uniform(0, 1) for _ in range(4)]
        t = [rng.uniform(0, 1) for _ in range(4)]
        quads.append(dict(op=SAMPLE_LOD, s=s, t=t, lod=[rng.uniform(0, 7)] * 4))
    await run_quads(env, quads)
    order = [arid for _, arid, _, _ in env.memory.ar_log if arid < 0x80]
    dut._log.info(f"{len(order)} fills, {env.memory.r_beats} R beats")


def sweep(rng, count, desc=0, span=(0.0, 1.0)):
    return [dict(op=SAMPLE_LOD, desc=desc, s=[rng.uniform(*span) for _ in range(4)], t=[rng.uniform(*span) for _ in range(4)],
                 lod=[rng.choice([0.0, 1.0])] * 4) for _ in range(count)]


@cocotb.test()
async def test_invalidate(dut):
    """Rewritten texels, a changed sampler and remapped pages are seen after the three invalidates."""
    rng = random.Random(44)
    env = await start_env(dut, seed=44, watchdog_cycles=6000)
    first = env.layout.place_texture(Descriptor(fmt=RGBA8, width=32, height=32, levels=2))
    second = env.layout.place_texture(Descriptor(fmt=RGBA8, width=16, height=8, levels=2))
    env.layout.write_descriptor(0, first)
    env.layout.write_descriptor(1, second)
    env.layout.write_sampler(0, Sampler(mip_mode=1))
    await env.set_counts(2, 1)
    await run_quads(env, sweep(rng, 32, span=(-1.0, 2.0)) + sweep(rng, 32, desc=1, span=(-1.0, 2.0)))
    # second texture rewritten in place, first texture moved to fresh frames with new data, sampler changed
    env.layout.write_va(second.base, rng.getrandbits(8 * 1024).to_bytes(1024, "little"))
    first_pages = sorted(vpn for vpn in env.mmu.pages if first.base >> 12 <= vpn <= (first.base + 5119) >> 12)
    for vpn in first_pages:
        _, frame = env.layout._take(4096, 4096)
        env.memory.write(frame, rng.getrandbits(8 * 4096).to_bytes(4096, "little"))
        env.mmu.map_4k(vpn << 12, frame)
    env.layout.write_sampler(0, Sampler(mip_mode=1, address_u=1, address_v=2))
    await env.write(REG_INVALIDATE, 7)
    busy = await env.read(REG_STATUS)
    await env.invalidate(7)
    assert not (await env.read(REG_STATUS)) & 8, "STATUS.INV_BUSY still set"
    dut._log.info(f"STATUS right after the invalidate write {busy:#x}")
    await run_quads(env, sweep(rng, 32, span=(-1.0, 2.0)) + sweep(rng, 32, desc=1, span=(-1.0, 2.0)))
