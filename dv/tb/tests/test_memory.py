"""Walks outstanding, page sizes, out-of-order fills and invalidates."""
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, RGBA16F, Descriptor, Sampler
from tmu_env.env import REG_INVALIDATE, REG_STATUS, start_env
from tmu_env.mmu import PAGE_4K, PAGE_64K
from tmu_env.stimulus import beat, run_quads

WALK_IDS = 8
WALK_PAGES = 12
HELD = 10**6
HOLD_LIMIT = 2000


@cocotb.test()
async def test_walks_outstanding(dut):
    """The MMU model answers no walk until eight are outstanding: exactly eight go out, one per walk id."""
    desc = Descriptor(fmt=RGBA8, width=256, height=256)
    env = await start_env(dut, [desc], [Sampler()], seed=45, watchdog_cycles=6000)
    # a row of 8x4 tiles of this texture is one 4 KiB page, so quads four texel rows apart walk pages of their own
    quads = [dict(op=SAMPLE_LOD, s=[(8 * n + 0.5) / 256] * 4, t=[(4 * 5 * n + 0.5) / 256] * 4) for n in range(WALK_PAGES)]
    pages = {env.model.predict(beat(0, 0, **quad)).lines[0] >> 12 for quad in quads}
    assert len(pages) == WALK_PAGES, f"{len(pages)} pages for {WALK_PAGES} quads"
    mmu = env.mmu
    mmu.latency = HELD
    walks = len(mmu.walk_log)
    env.send_quads(quads)
    quiet = 0
    while quiet < HOLD_LIMIT and len(mmu.pending) < WALK_IDS:
        count = len(mmu.walk_log)
        await RisingEdge(dut.clk)
        quiet = quiet + 1 if len(mmu.walk_log) == count else 0
    await ClockCycles(dut.clk, 32)
    held = sorted(walk.walk_id for walk in mmu.pending)
    dut._log.info(f"METRIC max_walks_outstanding={mmu.max_outstanding} (walk ids held {held})")
    print(f"METRIC max_walks_outstanding={mmu.max_outstanding}")
    for walk in mmu.pending:
        walk.ready_cycle = env.clock.now
    mmu.latency = 30
    await env.wait_done(20000)
    await env.finish()
    walked = {vpn for _, _, vpn in mmu.walk_log[walks:]}
    assert held == list(range(WALK_IDS)), f"walk ids outstanding while the MMU model held them: {held}"
    assert mmu.max_outstanding == WALK_IDS, f"{mmu.max_outstanding} walks in flight at most, expected {WALK_IDS}"
    assert walked == pages, f"{len(walked)} pages walked for {len(pages)} pages used"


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
