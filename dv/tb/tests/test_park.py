"""Fault parking with beats still to come, cancel, invalidates, all park slots in use and trilinear faults."""
import cocotb
from cocotb.triggers import ClockCycles

from model.sample import SAMPLE_LOD
from model.texture import MIP_LINEAR, RGBA8, Descriptor, Sampler, element_address
from model.tmu import FAULT_XLATE, XLATE_FAULT, Record
from tmu_env.env import REG_FAULTQ_STATUS, REG_INVALIDATE, REG_PARK_CMD, REG_PARK_VALID, park_info, start_env
from tmu_env.inject import counters, texel_quad
from tmu_env.stimulus import warp

PARK_REPLAY = 1
PARK_CANCEL = 2
CNT_XLATE_FAULT = 9
INV_TEXEL_CACHE = 1
INV_TLB = 4


async def fault_env(dut, seed, **options):
    """Texture 0 is 64x64 RGBA8 whose second half (rows 32 and up) can be unmapped."""
    textures = [Descriptor(fmt=RGBA8, width=64, height=64), Descriptor(fmt=RGBA8, width=64, height=64, levels=2)]
    samplers = [Sampler(), Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR)]
    env = await start_env(dut, textures, samplers, seed=seed, **options)
    return env, textures


def unmap_pages(env, first_va, last_va):
    """Removes the pages from first_va to last_va and returns them for a later remap."""
    saved = {}
    for vpn in range(first_va >> 12, (last_va >> 12) + 1):
        if vpn in env.mmu.pages:
            saved[vpn] = env.mmu.pages.pop(vpn)
    return saved


def unmap_lower_half(env, desc):
    # rows 32 and up of a 64x64 RGBA8 texture start 8 KiB in; keep the page shared with row 31
    first = (desc.base + 8192 + 4095) // 4096 * 4096
    return unmap_pages(env, first, desc.base + 16384 - 1)


def fault_warp(warp_id, desc, fault_beats):
    quads = []
    for number in range(8):
        y = 60 if number in fault_beats else 2 + number % 4
        quads.append(texel_quad(desc, 3 + 4 * number, y))
    return warp(warp_id, quads)


async def wait_parked(env, count, limit=20000):
    valid = 0
    for _ in range(limit // 10):
        valid = await env.read(REG_PARK_VALID)
        if bin(valid).count("1") >= count:
            return valid
        await ClockCycles(env.dut.clk, 10)
    raise AssertionError(f"PARK_VALID {valid:#x}, expected {count} parked warps")


def results_of(env, warp_id):
    return [r.beat for r in env.monitor.results if r.warp_id == warp_id]


async def warm(env, desc, warp_id=63):
    """Loads the tables and the mapped pages, so that later faults come from the unmapped ones."""
    env.send_warp(warp(warp_id, [texel_quad(desc, 3 + 4 * n, 2 + n % 4) for n in range(8)]))
    await env.wait_done(20000)


@cocotb.test()
async def test_park_beats_unsent(dut):
    """Beat 3 faults while beats 4 to 7 are still held by the shader; REPLAY, then the rest arrives."""
    env, (desc, _) = await fault_env(dut, 401)
    await warm(env, desc)
    saved = unmap_lower_half(env, desc)
    beats = fault_warp(9, desc, {3})
    env.driver.blocked |= {(9, n) for n in range(4, 8)}
    env.send_warp(beats)
    valid = await wait_parked(env, 1)
    slot = valid.bit_length() - 1
    await ClockCycles(dut.clk, 100)
    assert results_of(env, 9) == [0, 1, 2], f"results before replay {results_of(env, 9)}"
    info = await env.read(park_info(slot))
    assert (info >> 11) & 7 == 3 and (info >> 5) & 0x3F == 9, f"PARK_INFO {info:#x}"
    env.mmu.pages.update(saved)
    await env.write(REG_PARK_CMD, slot | (PARK_REPLAY << 4))
    await ClockCycles(dut.clk, 300)
    assert results_of(env, 9) == [0, 1, 2, 3], f"results after replay with beats 4 to 7 unsent: {results_of(env, 9)}"
    env.driver.blocked.clear()
    await env.wait_done(20000)
    env.check()
    records = await env.drain_faults()
    assert len(records) == 1 and records[0].parked == 1 and records[0].beat == 3, records
    assert results_of(env, 9) == list(range(8)), f"results {results_of(env, 9)}"
    assert (await env.read(REG_PARK_VALID)) == 0


@cocotb.test()
async def test_park_paused_shader(dut):
    """Beats arrive with gaps; the fault on beat 3 parks the warp and REPLAY completes it once."""
    env, (desc, _) = await fault_env(dut, 402, pause_chance=0.7)
    await warm(env, desc)
    saved = unmap_lower_half(env, desc)
    env.send_warp(fault_warp(10, desc, {3}))
    valid = await wait_parked(env, 1)
    env.mmu.pages.update(saved)
    await env.write(REG_PARK_CMD, (valid.bit_length() - 1) | (PARK_REPLAY << 4))
    await env.wait_done(20000)
    env.check()
    assert results_of(env, 10) == list(range(8))


@cocotb.test()
async def test_park_cancel_beats_arriving(dut):
    """CANCEL while beats 5 to 7 have not arrived: beats 3 to 7 return XLATE_FAULT, one record only."""
    env, (desc, _) = await fault_env(dut, 403)
    await warm(env, desc)
    unmap_lower_half(env, desc)
    env.driver.blocked |= {(12, n) for n in range(5, 8)}
    env.send_warp(fault_warp(12, desc, {3}))
    valid = await wait_parked(env, 1)
    env.scoreboard.cancel(12, 3)
    await env.write(REG_PARK_CMD, (valid.bit_length() - 1) | (PARK_CANCEL << 4))
    await ClockCycles(dut.clk, 200)
    env.driver.blocked.clear()
    await env.wait_done(20000)
    env.check()
    records = await env.drain_faults()
    assert len(records) == 1 and records[0].parked == 1 and records[0].beat == 3, records
    assert (await env.read(REG_PARK_VALID)) == 0
    # the warp slot is free again, and the next warp with that id samples normally
    env.send_warp(warp(12, [texel_quad(desc, 5, 5)] * 8))
    await env.wait_done(20000)
    env.check()


@cocotb.test()
async def test_park_invalidate_pending(dut):
    """Texel cache and TLB invalidates complete while a warp is parked, and the replay then succeeds."""
    env, (desc, _) = await fault_env(dut, 404)
    await warm(env, desc)
    saved = unmap_lower_half(env, desc)
    env.send_warp(fault_warp(14, desc, {2, 6}))
    valid = await wait_parked(env, 1)
    await env.write(REG_INVALIDATE, INV_TEXEL_CACHE | INV_TLB)
    pending = await env.read(REG_INVALIDATE)
    for _ in range(200):
        if not (await env.read(REG_INVALIDATE)):
            break
    else:
        raise AssertionError(f"the invalidates did not complete with a parked warp (INVALIDATE {pending:#x})")
    assert (await env.read(REG_PARK_VALID)) == valid, "the invalidate changed the parked warp"
    env.mmu.pages.update(saved)
    await env.write(REG_PARK_CMD, (valid.bit_length() - 1) | (PARK_REPLAY << 4))
    await env.wait_done(20000)
    env.check()
    assert results_of(env, 14) == list(range(8))
    records = await env.drain_faults()
    assert len(records) == 1 and records[0].beat == 2, records


@cocotb.test()
async def test_park_all_slots_with_traffic(dut):
    """Sixteen parked warps while other warps keep sampling; the 17th fault returns XLATE_FAULT at once."""
    env, (desc, _) = await fault_env(dut, 405)
    await warm(env, desc)
    saved = unmap_lower_half(env, desc)
    for warp_id in range(16):
        env.send_warp(fault_warp(warp_id, desc, {1 + warp_id % 7}))
    await wait_parked(env, 16)
    for warp_id in range(20, 28):
        env.send_warp(warp(warp_id, [texel_quad(desc, (7 * n + warp_id) % 64, (3 * n) % 28) for n in range(8)]))
    late = fault_warp(40, desc, {0})
    env.send_warp(late)
    for _ in range(400):
        await ClockCycles(dut.clk, 10)
        done = all(len(results_of(env, w)) == 8 for w in list(range(20, 28)) + [40])
        if done:
            break
    else:
        raise AssertionError("traffic did not complete while 16 warps were parked")
    statuses = [r.status for r in env.monitor.results if r.warp_id == 40]
    assert statuses[0] == XLATE_FAULT, f"17th fault returned status {statuses[0]}"
    records = await env.drain_faults()
    assert len(records) == 17, f"{len(records)} records"
    assert sum(r.parked for r in records) == 16 and records[-1].parked == 0 and records[-1].warp_id == 40, records
    env.mmu.pages.update(saved)
    for slot in range(16):
        await env.write(REG_PARK_CMD, slot | (PARK_REPLAY << 4))
    await env.wait_done(60000)
    env.check()
    assert (await env.read(REG_PARK_VALID)) == 0
    (xlate,) = await counters(env, CNT_XLATE_FAULT)
    dut._log.info(f"XLATE_FAULT counter {xlate}")
    assert xlate >= 1


@cocotb.test()
async def test_park_trilinear_coarse_fault(dut):
    """A trilinear quad whose coarse level faults while its fine level is resident parks as a whole."""
    env, (_, desc) = await fault_env(dut, 406)
    fine_x, fine_y = 20, 10
    fine_va, _ = element_address(desc, 0, 0, fine_x, fine_y)
    coarse_va, _ = element_address(desc, 0, 1, fine_x // 2, fine_y // 2)
    assert fine_va >> 12 != coarse_va >> 12, "fine and coarse lines share a page"
    s = [(fine_x + 0.5) / 64] * 4
    t = [(fine_y + 0.5) / 64] * 4
    fine = dict(op=SAMPLE_LOD, desc=1, samp=1, s=s, t=t, lod=[0.0] * 4)
    trilinear = dict(op=SAMPLE_LOD, desc=1, samp=1, s=s, t=t, lod=[0.5] * 4)
    env.send_warp(warp(1, [fine] * 8))
    await env.wait_done(20000)
    env.check()
    saved = unmap_pages(env, coarse_va, coarse_va)
    beats = warp(2, [fine, trilinear, fine])
    env.send_warp(beats)
    valid = await wait_parked(env, 1)
    await ClockCycles(dut.clk, 100)
    assert results_of(env, 2) == [0], f"results before replay {results_of(env, 2)}"
    records = await env.drain_faults()
    prediction = env.model.predict(beats[1])
    expected = Record(FAULT_XLATE, XLATE_FAULT, 1, 2, prediction.record.address, 1, parked=True,
                      candidates=prediction.record.candidates)
    env.mmu.pages.update(saved)
    await env.write(REG_PARK_CMD, (valid.bit_length() - 1) | (PARK_REPLAY << 4))
    await env.wait_done(20000)
    env.check()
    assert (await env.read(REG_FAULTQ_STATUS)) == 0
    env.compare_records(records, [expected])
