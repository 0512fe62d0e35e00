"""BC6H and BC7 textures: directed and random blocks, views, filters, address modes and descriptor errors."""
import random

import cocotb

from model.fp import f32_to_f16_bits
from model.sample import SAMPLE, SAMPLE_GRAD, SAMPLE_LOD
from model.texture import (
    ADDR_BORDER,
    ADDR_CLAMP,
    ADDR_MIRROR,
    ADDR_WRAP,
    BC6H_SF16,
    BC6H_UF16,
    BC7,
    BPTC_FORMATS,
    MIP_LINEAR,
    MIP_NEAREST,
    MIP_NONE,
    VIEW_2D,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
    Descriptor,
    Sampler,
)
from model.tmu import DESC_ERROR, FAULT_DESC_INVALID, OK
from test_cube import direction_quad
from test_random import random_run
from tmu_env import bc6h_blocks, bc7_blocks, coverage
from tmu_env.env import CNT_DESC_ERROR, start_env
from tmu_env.error_counts import check_error_counters
from tmu_env.stimulus import (
    block_bilinear_quad,
    block_texel_quads,
    bptc_image,
    random_quad,
    run_quads,
    write_block,
)

BLOCKS_PER_ROW = 16
BORDER = tuple(f32_to_f16_bits(v) for v in (0.75, -0.5, 2.0, 0.25))
FP16_NEG_INF = 0xFC00
FP16_NAN = 0x7E00
# (format, srgb) of every BC6H and BC7 variant
VARIANTS = ((BC7, 0), (BC7, 1), (BC6H_UF16, 0), (BC6H_SF16, 0))
FILTERS = ("nearest", "bilinear", "trilinear", "anisotropic")


def filter_sampler(name, mode=ADDR_WRAP):
    linear = int(name != "nearest")
    mip = {"nearest": MIP_NEAREST, "bilinear": MIP_NONE}.get(name, MIP_LINEAR)
    return Sampler(
        mag_linear=linear,
        min_linear=linear,
        mip_mode=mip,
        address_u=mode,
        address_v=mode,
        max_aniso=16 if name == "anisotropic" else 1,
        border=BORDER,
    )


def bptc_points():
    return {name: count for name, count in coverage.TOTALS.items() if name.startswith(("bc7/", "bc6h/"))}


def place(env, rng, desc):
    return env.layout.place_texture(desc, data=bptc_image(rng, desc))


def twin(desc, **change):
    """A second descriptor of the same texture in memory."""
    fields = dict(base=desc.base, fmt=desc.fmt, srgb=desc.srgb, view=desc.view, width=desc.width,
                  height=desc.height, layers=desc.layers, levels=desc.levels)
    fields.update(change)
    return Descriptor(**fields)


async def directed_run(dut, seed, fmt, cases, srgb=False):
    """Every labelled block on its own place of one texture, each texel read nearest and the block read bilinear."""
    rng = random.Random(seed)
    rows = (len(cases) + BLOCKS_PER_ROW - 1) // BLOCKS_PER_ROW
    env = await start_env(dut, seed=seed, watchdog_cycles=8000)
    desc = place(env, rng, Descriptor(fmt=fmt, width=4 * BLOCKS_PER_ROW, height=4 * rows))
    textures = [desc, twin(desc, srgb=1)] if srgb else [desc]
    for index, (_, block) in enumerate(cases):
        write_block(env, desc, block, index % BLOCKS_PER_ROW, index // BLOCKS_PER_ROW)
    for index, texture in enumerate(textures):
        env.layout.write_descriptor(index, texture)
    env.layout.write_sampler(0, Sampler())
    env.layout.write_sampler(1, Sampler(mag_linear=1, min_linear=1))
    await env.set_counts(len(textures), 2)
    before = bptc_points()
    quads = []
    for index in range(len(cases)):
        bx, by = index % BLOCKS_PER_ROW, index // BLOCKS_PER_ROW
        for desc_index in range(len(textures)):
            quads += [quad | dict(desc=desc_index) for quad in block_texel_quads(desc, bx, by)]
            quads.append(block_bilinear_quad(desc, bx, by, rng) | dict(desc=desc_index, samp=1))
    await run_quads(env, quads, limit=400000)
    statuses = {beat.result.status for beat in env.driver.sent if beat.lane_mask}
    assert statuses == {OK}, f"statuses {statuses}"
    after = bptc_points()
    hits = sorted(name for name in after if after[name] > before.get(name, 0))
    dut._log.info(f"{len(cases)} blocks, {len(quads)} quads, {len(hits)} BC6H and BC7 points hit")
    return env, hits


@cocotb.test()
async def test_bc7_directed_blocks(dut):
    """Every BC7 mode, partition shape, rotation, index selection, extreme endpoint and the reserved mode, with and without sRGB."""
    cases = bc7_blocks.directed(random.Random(701))
    _, hits = await directed_run(dut, 701, BC7, cases, srgb=True)
    wanted = [name for name in coverage.POINTS if name.startswith("bc7/")]
    missed = sorted(set(wanted) - set(hits))
    assert not missed, f"{len(missed)} BC7 points not reached by the directed blocks: {missed[:8]}"


@cocotb.test()
async def test_bc6h_uf16_directed_blocks(dut):
    """Every BC6H mode, partition shape, extreme endpoint and reserved mode code, unsigned."""
    cases = bc6h_blocks.directed(random.Random(702), False)
    _, hits = await directed_run(dut, 702, BC6H_UF16, cases)
    missed = sorted(name for name in coverage.POINTS if name.startswith("bc6h/uf16/") and name not in hits)
    assert not missed, f"BC6H_UF16 points not reached by the directed blocks: {missed}"


@cocotb.test()
async def test_bc6h_sf16_directed_blocks(dut):
    """Every BC6H mode, partition shape, extreme endpoint and reserved mode code, signed."""
    cases = bc6h_blocks.directed(random.Random(703), True)
    _, hits = await directed_run(dut, 703, BC6H_SF16, cases)
    missed = sorted(name for name in coverage.POINTS if name.startswith("bc6h/sf16/") and name not in hits)
    assert not missed, f"BC6H_SF16 points not reached by the directed blocks: {missed}"


# Views, filters and address modes on random blocks


def view_descriptor(fmt, srgb, view):
    if view == VIEW_CUBE:
        return Descriptor(fmt=fmt, srgb=srgb, view=view, width=12, height=12, layers=6, levels=4)
    # sizes that are not multiples of the block leave partial blocks at the edges
    layers = 3 if view == VIEW_2D_ARRAY else 1
    return Descriptor(fmt=fmt, srgb=srgb, view=view, width=38, height=21, layers=layers, levels=6)


def view_quads(rng, desc, count, aniso, span):
    quads = []
    for _ in range(count):
        if desc.view == VIEW_CUBE:
            directions = [[rng.uniform(-1, 1) for _ in range(3)] for _ in range(4)]
            quad = direction_quad(directions, lod=rng.uniform(-0.5, 3.5))
            if rng.random() < 0.5:
                # neighbouring directions, so the derivatives choose the level
                base = directions[0]
                step = 2.0 ** rng.uniform(-6, -2)
                offsets = [(0, 0), (step, 0), (0, step), (step, step)]
                quad = dict(op=SAMPLE, s=[base[0] + dx for dx, _ in offsets], t=[base[1] + dy for _, dy in offsets],
                            r=[base[2]] * 4)
            quads.append(quad)
            continue
        op = rng.choice([SAMPLE, SAMPLE_GRAD, SAMPLE_LOD]) if not aniso else rng.choice([SAMPLE, SAMPLE_GRAD])
        quads.append(random_quad(rng, op, scale_log2=(-6.0, -1.0), anisotropy_log2=(0.0, 4.5) if aniso else (0.0, 0.5),
                                 span=span, layers=desc.layers, lod=(-1.0, 5.0)))
    return quads


async def view_run(dut, seed, views, filters, modes, count, span=(-0.2, 1.2)):
    """Random blocks in every variant and view, sampled under every filter and address mode given."""
    rng = random.Random(seed)
    env = await start_env(dut, seed=seed, watchdog_cycles=10000)
    textures = [place(env, rng, view_descriptor(fmt, srgb, view)) for fmt, srgb in VARIANTS for view in views]
    samplers = [filter_sampler(name, mode) for name in filters for mode in modes]
    for index, desc in enumerate(textures):
        env.layout.write_descriptor(index, desc)
    for index, samp in enumerate(samplers):
        env.layout.write_sampler(index, samp)
    await env.set_counts(len(textures), len(samplers))
    quads = []
    for desc_index, desc in enumerate(textures):
        for samp_index, samp in enumerate(samplers):
            for quad in view_quads(rng, desc, count, samp.max_aniso > 1, span):
                quads.append(quad | dict(desc=desc_index, samp=samp_index))
    rng.shuffle(quads)
    await run_quads(env, quads, limit=800000)
    beats = [beat for beat in env.driver.sent if beat.lane_mask]
    wrong = [beat for beat in beats if beat.prediction.status != OK]
    assert not wrong, f"{len(wrong)} quads without an OK prediction"
    counts = {lane.plan.count for beat in beats for lane in beat.prediction.lanes if lane is not None}
    dut._log.info(f"{len(quads)} quads on {len(textures)} textures and {len(samplers)} samplers, probe counts {sorted(counts)}")
    return env, counts


@cocotb.test()
async def test_bptc_views_and_filters(dut):
    """2D, 2D array and cube views of every BC6H and BC7 variant under nearest, bilinear, trilinear and 16x anisotropic filtering."""
    _, counts = await view_run(dut, 704, (VIEW_2D, VIEW_2D_ARRAY, VIEW_CUBE), FILTERS, (ADDR_WRAP, ADDR_CLAMP), 6)
    assert max(counts) >= 8, f"anisotropic quads reached at most {max(counts)} probes"


@cocotb.test()
async def test_bptc_border_and_mirror(dut):
    """Border and mirror address modes on every BC6H and BC7 variant, with footprints far outside the texture."""
    await view_run(dut, 705, (VIEW_2D, VIEW_2D_ARRAY), FILTERS, (ADDR_BORDER, ADDR_MIRROR), 8, span=(-1.5, 2.5))


@cocotb.test()
async def test_bptc_random_traffic(dut):
    """Random BC6H and BC7 quads of every op and view under pauses, back-pressure, memory latency and scattered pages."""
    await random_run(dut, seed=709, warps=60, formats=BPTC_FORMATS, views=(VIEW_2D, VIEW_2D_ARRAY, VIEW_CUBE),
                     linear=True, aniso=True)


# Reserved modes and -Inf texels


@cocotb.test()
async def test_reserved_blocks(dut):
    """Reserved BC7 and BC6H blocks among valid ones: OK results of zero colour and no counter moves."""
    rng = random.Random(706)
    env = await start_env(dut, seed=706)
    codes = (0b10011, 0b10111, 0b11011, 0b11111)
    textures = []
    for fmt, srgb in VARIANTS:
        desc = place(env, rng, Descriptor(fmt=fmt, srgb=srgb, width=32, height=16))
        for by in range(4):
            for bx in range(8):
                # a checkerboard of reserved blocks, so every bilinear footprint across a block edge meets one
                if (bx + by) % 2 == 0:
                    if fmt == BC7:
                        block = bc7_blocks.reserved_block(rng)
                    else:
                        block = bc6h_blocks.reserved_block(rng, codes[(bx // 2 + by) % 4])
                    write_block(env, desc, block, bx, by)
        textures.append(desc)
    for index, desc in enumerate(textures):
        env.layout.write_descriptor(index, desc)
    env.layout.write_sampler(0, Sampler())
    env.layout.write_sampler(1, Sampler(mag_linear=1, min_linear=1))
    await env.set_counts(len(textures), 2)
    before = bptc_points()
    quads = []
    for desc_index, desc in enumerate(textures):
        for by in range(4):
            for bx in range(8):
                if (bx + by) % 2 == 0:
                    quads += [quad | dict(desc=desc_index) for quad in block_texel_quads(desc, bx, by)]
                quads.append(block_bilinear_quad(desc, bx, by, rng) | dict(desc=desc_index, samp=1))
                s = [(4 * bx + rng.uniform(-1, 1)) / desc.width for _ in range(4)]
                t = [(4 * by + rng.uniform(-1, 1)) / desc.height for _ in range(4)]
                quads.append(dict(op=SAMPLE_LOD, desc=desc_index, samp=1, s=s, t=t))
    await run_quads(env, quads)
    statuses = {beat.result.status for beat in env.driver.sent if beat.lane_mask}
    assert statuses == {OK}, f"statuses {statuses}"
    await check_error_counters(env, {}, "reserved blocks:")
    records = await env.drain_faults()
    assert not records, f"fault records {records}"
    after = bptc_points()
    reserved = ["bc7/reserved", "bc6h/uf16/reserved", "bc6h/sf16/reserved"]
    missed = [name for name in reserved if after.get(name, 0) == before.get(name, 0)]
    assert not missed, f"reserved blocks never read: {missed}"


@cocotb.test()
async def test_negative_infinity_bilinear(dut):
    """Both -Inf blocks of BC6H_SF16 in bilinear and nearest samples: -Inf at nonzero weights, NaN with a zero weight."""
    rng = random.Random(707)
    env = await start_env(dut, seed=707)
    desc = place(env, rng, Descriptor(fmt=BC6H_SF16, width=16, height=8))
    cases = bc6h_blocks.neg_inf_blocks()
    assert len(cases) == 2, f"{len(cases)} -Inf blocks"
    places = [(1, 0), (2, 1)]
    for (_, block), (bx, by) in zip(cases, places):
        write_block(env, desc, block, bx, by)
    env.layout.write_descriptor(0, desc)
    env.layout.write_sampler(0, Sampler(mag_linear=1, min_linear=1))
    env.layout.write_sampler(1, Sampler())
    await env.set_counts(1, 2)
    before = bptc_points()
    quads = []
    for bx, by in places:
        # alpha = beta = 128 on every footprint that touches the block, then every texel centre (weights of zero)
        for j in range(-1, 4):
            s = [(4 * bx + i + 1) / desc.width for i in range(-1, 3)]
            t = [(4 * by + j + 1) / desc.height] * 4
            quads.append(dict(op=SAMPLE_LOD, s=s, t=t))
        quads += block_texel_quads(desc, bx, by)
        quads += [quad | dict(samp=1) for quad in block_texel_quads(desc, bx, by)]
        quads += [block_bilinear_quad(desc, bx, by, rng) for _ in range(4)]
    await run_quads(env, quads)
    seen = {FP16_NEG_INF: 0, FP16_NAN: 0}
    for beat in env.driver.sent:
        if not beat.lane_mask:
            continue
        assert beat.result.status == OK, f"status {beat.result.status}"
        for lane in range(4):
            for channel in range(3):
                bits = beat.result.data >> (64 * lane + 16 * channel) & 0xFFFF
                if bits in seen:
                    seen[bits] += 1
    dut._log.info(f"result channels: {seen[FP16_NEG_INF]} of -Inf, {seen[FP16_NAN]} of NaN")
    assert all(seen.values()), f"the -Inf blocks gave {seen}"
    after = bptc_points()
    points = ["bc6h/neg_inf/whole_block", "bc6h/neg_inf/part_of_block"]
    missed = [name for name in points if after.get(name, 0) == before.get(name, 0)]
    assert not missed, f"-Inf points not reached: {missed}"


# Descriptor rules


@cocotb.test()
async def test_bptc_descriptor_errors(dut):
    """srgb on either BC6H format and format codes 13 to 15 give DESC_ERROR and FAULT_DESC_INVALID records."""
    rng = random.Random(708)
    env = await start_env(dut, seed=708)
    good = place(env, rng, Descriptor(fmt=BC6H_UF16, width=16, height=16, levels=3))
    descriptors = [
        good,
        twin(good, srgb=1),
        twin(good, fmt=BC6H_SF16),
        twin(good, fmt=BC6H_SF16, srgb=1),
        twin(good, fmt=BC7, srgb=1),
        twin(good, fmt=13),
        twin(good, fmt=14),
        twin(good, fmt=15),
        twin(good, fmt=13, srgb=1),
    ]
    invalid = {1, 3, 5, 6, 7, 8}
    for index, desc in enumerate(descriptors):
        env.layout.write_descriptor(index, desc)
    env.layout.write_sampler(0, Sampler(mag_linear=1, min_linear=1))
    await env.set_counts(len(descriptors), 1)
    centre = dict(s=[0.1, 0.4, 0.6, 0.9], t=[0.2, 0.7, 0.3, 0.8])
    quads = [dict(op=SAMPLE_LOD, desc=index, **centre) for index in range(len(descriptors))]
    # a failed entry is kept, so its second use fails the same way
    quads += [dict(op=SAMPLE_LOD, desc=index, **centre) for index in (1, 5, 0, 4)]
    await run_quads(env, quads)
    for beat in env.driver.sent:
        if beat.lane_mask:
            want = DESC_ERROR if beat.desc_index in invalid else OK
            assert beat.prediction.status == want, f"descriptor {beat.desc_index}: model status {beat.prediction.status}"
    records = await env.drain_faults()
    env.compare_records(records)
    assert all(record.type == FAULT_DESC_INVALID for record in records), f"records {records}"
    errors = env.scoreboard.by_status[DESC_ERROR]
    assert errors == 8, f"{errors} DESC_ERROR results, expected 8"
    await check_error_counters(env, {CNT_DESC_ERROR: errors}, "BC6H and BC7 descriptor rules:")
