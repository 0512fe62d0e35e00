"""Descriptor, sampler, bus and translation errors, the fault queue, parking and counters."""
import random

import cocotb
from cocotb.triggers import ClockCycles

from model.sample import SAMPLE, SAMPLE_LOD
from model.texture import RG16F, RGBA8, VIEW_CUBE, Descriptor, Sampler
from model.tmu import (
    DESC_ERROR,
    FAULT_DESC_INDEX,
    FAULT_SAMP_INDEX,
    FAULT_XLATE,
    XLATE_FAULT,
    Record,
)
from tmu_env.env import (
    CNT_BUS_ERROR,
    CNT_DESC_ERROR,
    CNT_FAULTQ_OVERFLOW,
    CNT_XLATE_FAULT,
    ID_VALUE,
    REG_COUNTER_IRQ_ENABLE,
    REG_CTRL,
    REG_DESC_BASE_LO,
    REG_DESC_COUNT,
    REG_FAULTQ_POP,
    REG_FAULTQ_STATUS,
    REG_ID,
    REG_IRQ_CLEAR,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_SAMP_COUNT,
    REG_STATUS,
    err_count,
    park_info,
    start_env,
)
from tmu_env.memory import RESP_DECERR, RESP_SLVERR
from tmu_env.stimulus import run_quads, warp

CENTRE = dict(s=[0.1, 0.4, 0.6, 0.9], t=[0.2, 0.7, 0.3, 0.8])
PARK_REPLAY = 1
PARK_CANCEL = 2


async def counters(env, *indices):
    return [await env.read(err_count(n)) for n in indices]


async def check_records(env, expected=None):
    records = await env.drain_faults()
    env.compare_records(records, expected)
    return records


@cocotb.test()
async def test_index_and_op_errors(dut):
    """Reserved ops and indices beyond DESC_COUNT and SAMP_COUNT, in the specified order."""
    textures = [Descriptor(fmt=RGBA8, width=8, height=8), Descriptor(fmt=RGBA8, width=4, height=4)]
    env = await start_env(dut, textures, [Sampler(), Sampler(mip_mode=1)], seed=31)
    quads = [dict(op=op, **CENTRE) for op in range(4, 16)]
    quads += [dict(op=SAMPLE_LOD, desc=d, **CENTRE) for d in (2, 3, 100, 0xFFFF)]
    quads += [dict(op=SAMPLE_LOD, samp=s, **CENTRE) for s in (2, 0x800, 0xFFF)]
    quads += [dict(op=SAMPLE_LOD, desc=5, samp=7, **CENTRE), dict(op=9, desc=5, samp=7, **CENTRE)]
    quads += [dict(op=7, mask=0, **CENTRE), dict(op=SAMPLE, desc=9, mask=0, **CENTRE)]
    quads += [dict(op=SAMPLE_LOD, desc=1, samp=1, **CENTRE)]
    await run_quads(env, quads)
    records = await check_records(env)
    assert sum(1 for r in records if r.type == FAULT_DESC_INDEX) == 5
    assert sum(1 for r in records if r.type == FAULT_SAMP_INDEX) == 3
    errors = env.scoreboard.by_status[DESC_ERROR]
    assert (await counters(env, CNT_DESC_ERROR)) == [errors], f"DESC_ERROR counter, {errors} results"


def invalid_descriptors():
    good = dict(fmt=RGBA8, width=8, height=8, levels=4)
    cases = [
        dict(valid=0),
        dict(fmt=13),
        dict(fmt=15),
        dict(fmt=RG16F, srgb=1),
        dict(view=3),
        dict(levels=5),
        dict(layers=2),
        dict(view=VIEW_CUBE, width=8, height=4, layers=6, levels=1),
        dict(view=VIEW_CUBE, layers=5),
        dict(reserved=1),
        dict(reserved=1 << 156),
    ]
    out = []
    for change in cases:
        fields = dict(good)
        fields.update(change)
        out.append(Descriptor(**fields))
    return out


@cocotb.test()
async def test_validation_errors(dut):
    """Every descriptor and sampler validation rule, each failing alone."""
    env = await start_env(dut, seed=32)
    descriptors = invalid_descriptors()
    good = env.layout.place_texture(Descriptor(fmt=RGBA8, width=8, height=8, levels=4))
    misaligned = Descriptor(fmt=RGBA8, width=8, height=8, levels=4, base=good.base + 64)
    descriptors = [good, misaligned] + descriptors
    for index, desc in enumerate(descriptors):
        if desc.base == 0:
            desc.base = good.base
        env.layout.write_descriptor(index, desc)
    samplers = [
        Sampler(),
        Sampler(valid=0),
        Sampler(mip_mode=3),
        Sampler(max_aniso=0),
        Sampler(max_aniso=17),
        Sampler(max_aniso=31),
        Sampler(min_lod=257, max_lod=256),
        Sampler(reserved=0x80),
        Sampler(reserved=0x01),
    ]
    for index, samp in enumerate(samplers):
        env.layout.write_sampler(index, samp)
    await env.set_counts(len(descriptors), len(samplers))
    quads = [dict(op=SAMPLE_LOD, desc=d, **CENTRE) for d in range(len(descriptors))]
    quads += [dict(op=SAMPLE_LOD, samp=s, **CENTRE) for s in range(len(samplers))]
    # a failed entry is kept, so its second use fails the same way
    quads += [dict(op=SAMPLE_LOD, desc=3, **CENTRE), dict(op=SAMPLE_LOD, samp=2, **CENTRE)]
    # descriptor checks come before sampler checks
    quads += [dict(op=SAMPLE_LOD, desc=2, samp=1, **CENTRE)]
    await run_quads(env, quads)
    await check_records(env)


@cocotb.test()
async def test_table_bus_errors(dut):
    """SLVERR and DECERR on descriptor and sampler fetches."""
    env = await start_env(dut, seed=33)
    desc = env.layout.place_texture(Descriptor(fmt=RGBA8, width=8, height=8))
    for index in range(8):
        env.layout.write_descriptor(index, desc)
        env.layout.write_sampler(index, Sampler())
    await env.set_counts(8, 8)
    # descriptors 2 and 3 share one 64-byte block, 4 and 5 another; samplers 4 to 7 one block
    env.memory.add_error(env.layout.desc_base + 64, 64, RESP_SLVERR)
    env.memory.add_error(env.layout.desc_base + 128, 64, RESP_DECERR)
    env.memory.add_error(env.layout.samp_base + 64, 64, RESP_DECERR)
    quads = [dict(op=SAMPLE_LOD, desc=d, **CENTRE) for d in range(8)]
    quads += [dict(op=SAMPLE_LOD, samp=s, **CENTRE) for s in range(8)]
    quads += [dict(op=SAMPLE_LOD, desc=2, samp=5, **CENTRE)]
    await run_quads(env, quads)
    await check_records(env)
    bus, desc_errors = await counters(env, CNT_BUS_ERROR, CNT_DESC_ERROR)
    assert desc_errors == env.scoreboard.by_status[DESC_ERROR]
    failed = env.memory.failed_bursts(line_fills=False)
    assert failed and bus == len(failed), f"BUS_ERROR counter {bus}, {len(failed)} failed table fetches"


@cocotb.test()
async def test_line_bus_errors(dut):
    """SLVERR and DECERR on line fills: BUS_ERROR results and one LINE_BUS record per failing fill."""
    rng = random.Random(34)
    env = await start_env(dut, seed=34)
    desc = env.layout.place_texture(Descriptor(fmt=RGBA8, width=64, height=16))
    env.layout.write_descriptor(0, desc)
    env.layout.write_sampler(0, Sampler())
    await env.set_counts(1, 1)
    # tile (2, 1) and tile (5, 3) fail
    bad = [(2, 1, RESP_SLVERR), (5, 3, RESP_DECERR)]
    for tx, ty, resp in bad:
        va = desc.base + 128 * (ty * 8 + tx)
        env.memory.add_error(env.mmu.translate(va), 128, resp)
    quads = []
    for _ in range(48):
        s = [rng.uniform(0, 1) for _ in range(4)]
        t = [rng.uniform(0, 1) for _ in range(4)]
        quads.append(dict(op=SAMPLE_LOD, s=s, t=t))
    for tx, ty, _ in bad:
        quads.append(dict(op=SAMPLE_LOD, s=[(8 * tx + 3.5) / 64] * 4, t=[(4 * ty + 1.5) / 16] * 4, mask=0x3))
    await run_quads(env, quads)
    fills = env.fill_records()
    assert len(fills) >= 2, f"{len(fills)} failing fills"
    await check_records(env, fills)
    (bus,) = await counters(env, CNT_BUS_ERROR)
    assert bus == len(fills), f"BUS_ERROR counter {bus} for {len(fills)} failing fills"


async def faulting_texture(env):
    desc = env.layout.place_texture(Descriptor(fmt=RGBA8, width=64, height=64))
    env.layout.write_descriptor(0, desc)
    env.layout.write_sampler(0, Sampler())
    await env.set_counts(1, 1)
    return desc


def fault_warp(warp_id, desc, fault_beat):
    """A warp whose beat fault_beat reads the second 4 KiB page of the texture."""
    quads = []
    for number in range(8):
        y = 0.9 if number == fault_beat else 0.05
        quads.append(dict(op=SAMPLE_LOD, s=[0.1, 0.3, 0.5, 0.7], t=[y] * 4))
    return warp(warp_id, quads)


def unmap_second_page(env, desc):
    # rows 32 and up of a 64x64 RGBA8 level 0 start 8 KiB into the texture
    page_va = (desc.base + 8192 + 4095) // 4096 * 4096
    saved = {vpn: entry for vpn, entry in env.mmu.pages.items() if vpn >= page_va >> 12}
    for vpn in saved:
        del env.mmu.pages[vpn]
    return saved


async def wait_parked(env, slots, limit=3000):
    for _ in range(limit // 10):
        valid = await env.read(REG_PARK_VALID)
        if bin(valid).count("1") >= slots:
            return valid
        await ClockCycles(env.dut.clk, 10)
    raise AssertionError(f"PARK_VALID {valid:#x}, expected {slots} parked warps")


@cocotb.test()
async def test_translation_fault_replay(dut):
    """A faulting page parks the warp; after the page is mapped, REPLAY completes it."""
    env = await start_env(dut, seed=35)
    desc = await faulting_texture(env)
    saved = unmap_second_page(env, desc)
    beats = fault_warp(9, desc, 3)
    env.send_warp(beats)
    valid = await wait_parked(env, 1)
    await ClockCycles(dut.clk, 200)
    results = [r for r in env.monitor.results if r.warp_id == 9]
    assert [r.beat for r in results] == [0, 1, 2], f"results before replay: {[r.beat for r in results]}"
    slot = valid.bit_length() - 1
    info = await env.read(park_info(slot))
    assert info >> 31 and (info >> 5) & 0x3F == 9 and (info >> 11) & 7 == 3, f"PARK_INFO {info:#x}"
    record = (await env.drain_faults())
    prediction = env.model.predict(beats[3])
    expected = Record(FAULT_XLATE, XLATE_FAULT, 3, 9, prediction.record.address, 0, parked=True, candidates=prediction.record.candidates)
    env.compare_records(record, [expected])
    assert record[0].park_slot == slot
    address = await env.read_park_address(slot)
    assert address in expected.candidates, f"PARK_ADDR {address:#x}"
    env.mmu.pages.update(saved)
    await env.write(REG_PARK_CMD, slot | (PARK_REPLAY << 4))
    await env.wait_done(20000)
    env.check()
    assert (await env.read(REG_PARK_VALID)) == 0
    assert (await counters(env, CNT_XLATE_FAULT)) == [1]
    assert (await env.read(REG_FAULTQ_STATUS)) == 0


@cocotb.test()
async def test_translation_fault_cancel(dut):
    """CANCEL returns the faulted beat and the rest of the warp as XLATE_FAULT without records."""
    env = await start_env(dut, seed=36)
    desc = await faulting_texture(env)
    unmap_second_page(env, desc)
    env.send_warp(fault_warp(12, desc, 5))
    valid = await wait_parked(env, 1)
    slot = valid.bit_length() - 1
    records = await env.drain_faults()
    assert len(records) == 1 and records[0].parked == 1 and records[0].beat == 5, records
    env.scoreboard.cancel(12, 5)
    await env.write(REG_PARK_CMD, slot | (PARK_CANCEL << 4))
    await env.wait_done(20000)
    env.check()
    assert (await env.read(REG_FAULTQ_STATUS)) == 0, "cancelled beats made records"
    assert (await env.read(REG_PARK_VALID)) == 0


@cocotb.test()
async def test_translation_fault_no_park_slot(dut):
    """With all 16 park slots taken, a faulted beat returns XLATE_FAULT with PARKED clear."""
    env = await start_env(dut, seed=37)
    desc = await faulting_texture(env)
    unmap_second_page(env, desc)
    for warp_id in range(16):
        env.send_warp(fault_warp(warp_id, desc, 0))
    await wait_parked(env, 16, limit=20000)
    late = fault_warp(40, desc, 0)
    env.send_warp(late)
    for _ in range(300):
        await ClockCycles(dut.clk, 10)
        if sum(1 for r in env.monitor.results if r.warp_id == 40) == 8:
            break
    records = await env.drain_faults()
    assert len(records) == 17, f"{len(records)} records: {records}"
    assert all(r.parked == 1 for r in records[:16]) and records[16].parked == 0, records
    assert len({r.park_slot for r in records[:16]}) == 16
    assert records[16].warp_id == 40 and records[16].status == XLATE_FAULT and records[16].type == FAULT_XLATE
    for warp_id in range(16):
        env.scoreboard.cancel(warp_id, 0)
    for slot in range(16):
        await env.write(REG_PARK_CMD, slot | (PARK_CANCEL << 4))
    await env.wait_done(40000)
    env.check()
    assert (await env.read(REG_PARK_VALID)) == 0
    assert (await env.read(REG_FAULTQ_STATUS)) == 0


@cocotb.test()
async def test_fault_queue_and_irq(dut):
    """Overflow of the 64-record queue, pops, IRQ and counter registers."""
    env = await start_env(dut, [Descriptor(fmt=RGBA8, width=8, height=8)], [Sampler()], seed=38)
    await env.write(REG_IRQ_ENABLE, 3)
    await env.write(REG_COUNTER_IRQ_ENABLE, 1 << CNT_DESC_ERROR)
    quads = [dict(op=SAMPLE_LOD, desc=1 + n, **CENTRE) for n in range(70)]
    await run_quads(env, quads)
    assert dut.irq.value == 1
    irq_status = await env.read(REG_IRQ_STATUS)
    assert irq_status == 3, f"IRQ_STATUS {irq_status:#x}"
    status = await env.read(REG_FAULTQ_STATUS)
    assert status == 64 | (1 << 8), f"FAULTQ_STATUS {status:#x}"
    assert (await env.read(REG_STATUS)) & 6 == 6
    overflow, desc_errors = await counters(env, CNT_FAULTQ_OVERFLOW, CNT_DESC_ERROR)
    assert (overflow, desc_errors) == (6, 70), f"counters {overflow} {desc_errors}"
    expected = [e.record for e in env.scoreboard.records][:64]
    records = []
    for _ in range(64):
        records.append(await env.read_fault())
        await env.write(REG_FAULTQ_POP, 1)
    env.compare_records(records, expected)
    assert (await env.read(REG_FAULTQ_STATUS)) == 1 << 8
    head = await env.read_fault()
    assert (head.valid, head.type, head.address) == (0, 0, 0), f"empty head {head}"
    await env.write(REG_FAULTQ_POP, 1)
    await env.write(REG_FAULTQ_POP, 2)
    assert (await env.read(REG_FAULTQ_STATUS)) == 0
    assert (await env.read(REG_IRQ_STATUS)) == 2
    await env.write(REG_IRQ_CLEAR, 2)
    assert (await env.read(REG_IRQ_STATUS)) == 0
    assert dut.irq.value == 0
    await env.write(err_count(CNT_DESC_ERROR), 0x1234)
    assert (await counters(env, CNT_DESC_ERROR)) == [0]


@cocotb.test()
async def test_register_access(dut):
    """Access types, masks, unmapped addresses and reset values."""
    env = await start_env(dut, seed=39, enable=False)
    assert (await env.read(REG_ID)) == ID_VALUE
    await env.write(REG_ID, 0)
    assert (await env.read(REG_ID)) == ID_VALUE
    assert (await env.read(REG_CTRL)) == 0
    await env.write(REG_DESC_BASE_LO, 0xFFFFFFFF)
    assert (await env.read(REG_DESC_BASE_LO)) == 0xFFFFFFC0
    await env.write(REG_DESC_COUNT, 0xFFFFFFFF)
    assert (await env.read(REG_DESC_COUNT)) == 0x1FFFF
    await env.write(REG_SAMP_COUNT, 0xFFFFFFFF)
    assert (await env.read(REG_SAMP_COUNT)) == 0x1FFF
    assert (await env.read(REG_FAULTQ_POP)) == 0
    assert (await env.read(REG_PARK_CMD)) == 0
    wrong = []
    for address in (0x00C, 0x02C, 0x10C, 0x1FC, 0x238, 0x314, 0xFFC):
        if (await env.access(address)) != (0, 1):
            wrong.append(f"read {address:#x} gave {await env.access(address)}")
        if (await env.access(address, True, 0xFFFFFFFF))[1] != 1:
            wrong.append(f"write {address:#x}")
    assert not wrong, f"unmapped accesses without PSLVERR or with data: {wrong}"
    for n in range(14):
        assert (await env.read(err_count(n))) == 0
    assert (await env.read(REG_STATUS)) == 1
