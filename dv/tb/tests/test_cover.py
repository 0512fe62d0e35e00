"""Sweeps and injections for the cover points that the other modules leave open."""
import random

import cocotb
from cocotb.triggers import ClockCycles

from model.fp import f32_to_f16_bits
from model.sample import SAMPLE, SAMPLE_GRAD, SAMPLE_LOD
from model.texture import (
    ADDR_BORDER,
    ADDR_CLAMP,
    ADDR_MIRROR,
    ADDR_WRAP,
    FORMAT_NAMES,
    MIP_LINEAR,
    MIP_NEAREST,
    RGBA8,
    SRGB_FORMATS,
    VIEW_2D,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
    Descriptor,
    Sampler,
)
from model.tmu import (
    DATA_ERROR,
    FAULT_DATA,
    FAULT_XLATE,
    OK,
    XLATE_FAULT,
    Prediction,
    Record,
    pass_lines,
)
from test_cube import direction_quad
from test_parity import request_ram_entries
from tmu_env import coverage
from tmu_env.env import (
    CNT_XLATE_FAULT,
    REG_CTRL,
    REG_FAULTQ_STATUS,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_PERF_HITS,
    REG_PERF_MISSES,
    park_info,
    start_env,
)
from tmu_env.inject import CNT_REQ_DBE, CNT_TLB_PARITY, TIMING, counters, flip, flip_tlb_ppn, texel_quad
from tmu_env.mmu import FAULT_PERMISSION
from tmu_env.stimulus import beat, random_quad, run_quads, warp

PARK_REPLAY = 1
PARK_CANCEL = 2
ADDRESS_MODES = (ADDR_WRAP, ADDR_MIRROR, ADDR_CLAMP, ADDR_BORDER)
VIEWS = (VIEW_2D, VIEW_2D_ARRAY, VIEW_CUBE)
BORDER = tuple(f32_to_f16_bits(v) for v in (0.75, -0.5, 2.0, 0.25))
FIFO_ENTRIES = 512


async def settle(env):
    """Writes the counts, with the last register access of the test among them."""
    coverage.flush()


def sample_points():
    return {name: count for name, count in coverage.TOTALS.items() if name.startswith("sample/")}


# Format by filter by address mode by view


def sweep_descriptor(fmt, view):
    if view == VIEW_CUBE:
        return Descriptor(fmt=fmt, view=view, width=8, height=8, layers=6, levels=2)
    # odd sizes on every other format, so that wrap and mirror meet partial tiles
    width, height = (16, 8) if fmt % 2 == 0 else (12, 7)
    srgb = int(view == VIEW_2D_ARRAY and fmt in SRGB_FORMATS)
    layers = 3 if view == VIEW_2D_ARRAY else 1
    return Descriptor(fmt=fmt, srgb=srgb, view=view, width=width, height=height, layers=layers, levels=3)


def sweep_sampler(filter_index, mode):
    linear = int(filter_index > 0)
    return Sampler(
        mag_linear=linear,
        min_linear=linear,
        mip_mode=MIP_LINEAR if filter_index == 2 else MIP_NEAREST,
        address_u=mode,
        address_v=ADDRESS_MODES[3 - mode],
        max_aniso=1 + linear,
        border=BORDER,
    )


def sweep_quads(rng, desc, desc_index, samp_index):
    """Two quads of one bin: explicit LODs over the address range, and implicit derivatives."""
    quads = []
    if desc.view == VIEW_CUBE:
        for _ in range(2):
            directions = [[rng.uniform(-1, 1) for _ in range(3)] for _ in range(4)]
            quad = direction_quad(directions)
            quad["lod"] = [rng.uniform(0.0, 1.5) for _ in range(4)]
            quads.append(quad)
    else:
        s = [rng.uniform(-1.3, 2.3) for _ in range(4)]
        t = [rng.uniform(-1.3, 2.3) for _ in range(4)]
        r = [rng.uniform(-0.6, desc.layers - 0.4) for _ in range(4)]
        lod = [rng.uniform(-0.5, 2.5) for _ in range(4)]
        quads.append(dict(op=SAMPLE_LOD, s=s, t=t, r=r, lod=lod))
        quads.append(random_quad(rng, SAMPLE, scale_log2=(-5.0, -1.0), anisotropy_log2=(0.0, 1.5),
                                 span=(-1.2, 2.2), layers=desc.layers))
    for quad in quads:
        quad.update(desc=desc_index, samp=samp_index)
    return quads


@cocotb.test()
async def test_format_filter_mode_sweep(dut):
    """Every format under every filter, U address mode and view, each result checked against the model."""
    rng = random.Random(401)
    textures = [sweep_descriptor(fmt, view) for fmt in range(len(FORMAT_NAMES)) for view in VIEWS]
    samplers = [sweep_sampler(f, mode) for f in range(3) for mode in ADDRESS_MODES]
    env = await start_env(dut, textures, samplers, seed=401, jitter=30, watchdog_cycles=8000)
    before = sample_points()
    quads = []
    for desc_index, desc in enumerate(textures):
        for samp_index in range(len(samplers)):
            # a cube has no address modes, so one sampler of each filter will do
            if desc.view == VIEW_CUBE and samp_index % len(ADDRESS_MODES):
                continue
            quads += sweep_quads(rng, desc, desc_index, samp_index)
    rng.shuffle(quads)
    await run_quads(env, quads, limit=400000)
    after = sample_points()
    missed = sorted(name for name in after if after[name] == before.get(name, 0))
    assert not missed, f"{len(missed)} sample bins without an OK result: {missed[:6]}"
    dut._log.info(f"{len(quads)} quads over {len(after)} sample bins")


# Walk faults


def line_of(env, quad):
    lines = env.model.predict(beat(0, 0, **quad)).lines
    assert len(lines) == 1, f"quad reads {len(lines)} lines"
    return lines[0]


async def wait_parked(env, count, limit=5000):
    for _ in range(limit // 10):
        valid = await env.read(REG_PARK_VALID)
        if bin(valid).count("1") >= count:
            return valid
        await ClockCycles(env.dut.clk, 10)
    raise AssertionError(f"PARK_VALID {valid:#x}, expected {count} parked warps")


@cocotb.test()
async def test_permission_fault(dut):
    """Permission faults park two warps; the fixed page replays one, the other is cancelled."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=402)
    faulted = []

    def walk_answered(walk, fault):
        if fault:
            faulted.append((walk.vpn, fault))

    env.mmu.listeners.append(walk_answered)

    # warp 9 faults at beat 3 and warp 12 at beat 5, each on a page of its own
    cases = [(9, 3, texel_quad(desc, 5, 40)), (12, 5, texel_quad(desc, 21, 56))]
    resident = [texel_quad(desc, 3 * n, 2) for n in range(8)]
    resident_pages = {line_of(env, quad) >> 12 for quad in resident}
    warps = {}
    expected = []
    for warp_id, fault_beat, quad in cases:
        va = line_of(env, quad)
        assert va >> 12 not in resident_pages, "the faulting line shares a page with the others"
        env.mmu.set_fault(va, FAULT_PERMISSION)
        quads = list(resident)
        quads[fault_beat] = quad
        beats = warp(warp_id, quads)
        warps[warp_id] = (beats, va)
        prediction = env.model.predict(beats[fault_beat])
        assert prediction.status == XLATE_FAULT, f"model gives status {prediction.status} for the faulting beat"
        expected.append(Record(FAULT_XLATE, XLATE_FAULT, fault_beat, warp_id, va, 0, parked=True))
    assert len({va >> 12 for _, va in warps.values()}) == 2

    for beats, _ in warps.values():
        env.send_warp(beats)
    valid = await wait_parked(env, 2)
    await ClockCycles(dut.clk, 100)
    records = sorted(await env.drain_faults(), key=lambda record: record.warp_id)
    env.compare_records(records, expected)
    assert len({record.park_slot for record in records}) == 2, f"two warps in one park slot: {records}"
    slots = {}
    for record, (warp_id, fault_beat, _) in zip(records, cases):
        slot = record.park_slot
        assert valid >> slot & 1, f"record names park slot {slot}, PARK_VALID {valid:#x}"
        info = await env.read(park_info(slot))
        assert info >> 31 and (info >> 5) & 0x3F == warp_id and (info >> 11) & 7 == fault_beat, f"PARK_INFO {info:#x}"
        address = await env.read_park_address(slot)
        assert address == warps[warp_id][1], f"PARK_ADDR {address:#x}, expected {warps[warp_id][1]:#x}"
        results = [r.beat for r in env.monitor.results if r.warp_id == warp_id]
        assert results == list(range(fault_beat)), f"warp {warp_id} returned beats {results} before its command"
        slots[warp_id] = slot
    assert all(fault == FAULT_PERMISSION for _, fault in faulted)
    (xlate,) = await counters(env, CNT_XLATE_FAULT)
    assert xlate == len(faulted) >= 2, f"XLATE_FAULT {xlate} for {len(faulted)} faulting walks"

    # the page of warp 9 is fixed, so its replay walks again and completes
    replay_va = warps[9][1]
    walks = sum(1 for _, _, vpn in env.mmu.walk_log if vpn == replay_va >> 12)
    env.mmu.clear_fault(replay_va)
    await env.write(REG_PARK_CMD, slots[9] | (PARK_REPLAY << 4))
    env.scoreboard.cancel(12, 5)
    await env.write(REG_PARK_CMD, slots[12] | (PARK_CANCEL << 4))
    await env.wait_done(20000)
    env.check()
    assert sum(1 for _, _, vpn in env.mmu.walk_log if vpn == replay_va >> 12) > walks, "the faulted page was not walked again"
    statuses = [(r.beat, r.status) for r in env.monitor.results if r.warp_id == 12]
    assert statuses[5:] == [(n, XLATE_FAULT) for n in range(5, 8)], f"cancelled warp results {statuses}"
    assert all(r.status == OK for r in env.monitor.results if r.warp_id == 9)
    assert (await env.read(REG_PARK_VALID)) == 0
    assert (await env.read(REG_FAULTQ_STATUS)) == 0, "replayed or cancelled beats made records"
    (xlate,) = await counters(env, CNT_XLATE_FAULT)
    assert xlate == len(faulted), f"XLATE_FAULT {xlate} for {len(faulted)} faulting walks"
    await settle(env)


# Micro-TLB parity

# A PPN that no other field of the micro-TLB is likely to hold
MARKED_PA = 0xA5_C3B6_9000


@cocotb.test()
async def test_tlb_parity(dut):
    """A stored PPN bit flips: the lookup walks again, the quad reads the right data and TLB_PARITY counts once."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=403)
    first, second, third = texel_quad(desc, 2, 40), texel_quad(desc, 18, 40), texel_quad(desc, 34, 41)
    va = line_of(env, first)
    page = va & ~0xFFF
    assert {line_of(env, q) & ~0xFFF for q in (second, third)} == {page}
    assert len({line_of(env, q) for q in (first, second, third)}) == 3

    # move the page to a marked frame, so that its PPN can be found in the entries
    old = env.mmu.translate(page)
    env.memory.write(MARKED_PA, bytes(env.memory.read(old, 4096)))
    env.mmu.map_4k(page, MARKED_PA)
    resident = [texel_quad(desc, 4 * n, 2) for n in range(7)]
    await run_quads(env, [first] + resident)
    walks = [n for n in range(len(env.mmu.walk_log)) if env.mmu.walk_log[n][2] == page >> 12]
    assert len(walks) == 1, f"{len(walks)} walks for the page"

    flip_tlb_ppn(dut, MARKED_PA >> 12, bit=3)
    await run_quads(env, [second] + resident, first_warp_id=1)
    walks = [entry for entry in env.mmu.walk_log if entry[2] == page >> 12]
    assert len(walks) == 2, f"{len(walks)} walks for the page, expected a second one after the parity error"
    (parity,) = await counters(env, CNT_TLB_PARITY)
    assert parity == 1, f"TLB_PARITY {parity}"

    # the walked translation is stored again and hits
    await run_quads(env, [third] + resident, first_warp_id=2)
    walks = [entry for entry in env.mmu.walk_log if entry[2] == page >> 12]
    assert len(walks) == 2, f"{len(walks)} walks for the page after the refill"
    parity, xlate = await counters(env, CNT_TLB_PARITY, CNT_XLATE_FAULT)
    assert (parity, xlate) == (1, 0), f"TLB_PARITY {parity}, XLATE_FAULT {xlate}"
    assert (await env.read(REG_FAULTQ_STATUS)) == 0, "a TLB parity error made a record"
    await settle(env)


# Request RAM


@cocotb.test()
async def test_request_ram_double_bits(dut):
    """Double-bit errors in the first and last stored beats of a warp: two DATA_ERROR results, REQ_DBE reads 2."""
    textures = [Descriptor(fmt=RGBA8, width=64, height=64, levels=3)]
    samplers = [Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR)]
    env = await start_env(dut, textures * 3, samplers, seed=404, **TIMING)
    desc = textures[0]
    await run_quads(env, [texel_quad(desc, 2 * n, 6) for n in range(8)])
    await env.write(REG_CTRL, 0)
    quads = [dict(texel_quad(desc, 4 * n, 10), desc=2) for n in range(8)]
    beats = warp(6, quads)
    words = await request_ram_entries(env, beats)
    for number in (0, 7):
        flip(words[number], [5, 9], "req_dbe")
        # the beat's descriptor index is lost with it, so the record carries zero
        env.scoreboard.expect(6, number, Prediction(DATA_ERROR, 0, Record(FAULT_DATA, DATA_ERROR, number, 6, 0, 0)))
    await env.write(REG_CTRL, 1)
    await env.wait_done(20000)
    env.check()
    env.compare_records(await env.drain_faults())
    (dbe,) = await counters(env, CNT_REQ_DBE)
    assert dbe == 2, f"REQ_DBE {dbe}"
    await settle(env)


# Footprint FIFO


@cocotb.test()
async def test_footprint_fifo_full(dut):
    """A quad waits at the FIFO head on a slow walk while anisotropic quads fill the FIFO behind it.

    Every pass of the anisotropic quads reads one resident line, so PERF_HITS counts the
    entries written behind the head, and it stops once the FIFO is full.
    """
    # every level of the small texture is one line
    small = Descriptor(fmt=RGBA8, width=8, height=4, levels=4)
    big = Descriptor(fmt=RGBA8, width=64, height=64)
    samplers = [Sampler(), Sampler(mip_mode=MIP_LINEAR, max_aniso=16)]
    env = await start_env(dut, [small, big], samplers, seed=405, watchdog_cycles=30000)
    grad = [[2.83, 0.0, 0.0, 0.0, 0.05, 0.0]] * 4
    probe = dict(op=SAMPLE_GRAD, s=[0.3] * 4, t=[0.4] * 4, grad=grad, samp=1)
    prediction = env.model.predict(beat(0, 0, **probe))
    passes = pass_lines(prediction)
    assert len(passes) >= 24 and all(len(lines) == 1 for lines in passes), f"passes {passes}"
    await run_quads(env, [probe, texel_quad(big, 1, 1) | dict(desc=1)])

    head = texel_quad(big, 40, 50) | dict(desc=1)
    head_page = line_of(env, head) >> 12
    assert not [entry for entry in env.mmu.walk_log if entry[2] == head_page], "the head's page was walked before"
    behind = 7 + 8 * 4
    assert behind * len(passes) > 2 * FIFO_ENTRIES
    await env.write(REG_PERF_HITS, 0)
    await env.write(REG_PERF_MISSES, 0)
    env.mmu.latency, env.mmu.jitter = 5000, 0
    env.send_warp(warp(20, [head] + [probe] * 7))
    for number in range(4):
        env.send_warp(warp(21 + number, [probe] * 8))

    # poll until the hits stop rising, well before the walk returns
    hits, stable = 0, 0
    while stable < 20:
        await ClockCycles(dut.clk, 40)
        assert head_page not in [entry[2] for entry in env.mmu.response_log], "the walk returned first"
        now = await env.read(REG_PERF_HITS)
        stable = stable + 1 if now == hits and now else 0
        hits = now
    env.mmu.latency, env.mmu.jitter = 30, 10
    dut._log.info(f"PERF_HITS stopped at {hits} with the head waiting, {behind * len(passes)} passes behind it")
    # The head takes one entry and 511 entries behind it hit. Up to two more sub-passes can have
    # made their lookups while they wait in the lookup stage and the tag output register.
    assert FIFO_ENTRIES - 1 <= hits <= FIFO_ENTRIES + 1, f"PERF_HITS stopped at {hits}"
    coverage.event_hook("footprint_fifo_full")

    await env.wait_done(40000)
    env.check()
    hits, misses = await env.read(REG_PERF_HITS), await env.read(REG_PERF_MISSES)
    assert (hits, misses) == (behind * len(passes), 1), f"PERF_HITS {hits}, PERF_MISSES {misses}"
    await settle(env)
