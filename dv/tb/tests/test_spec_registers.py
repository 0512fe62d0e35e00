"""Register reset values and access types, counters, the interrupt, CTRL.ENABLE, invalidates and table limits."""
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from model.tmu import DESC_ERROR, FAULT_DESC_INDEX, FAULT_SAMP_INDEX, OK, CacheCounters, Record
from tmu_env.env import (
    CNT_BUS_ERROR,
    CNT_DESC_ERROR,
    ID_VALUE,
    REG_COUNTER_IRQ_ENABLE,
    REG_CTRL,
    REG_DESC_BASE_HI,
    REG_DESC_BASE_LO,
    REG_DESC_COUNT,
    REG_FAULTQ_HEAD0,
    REG_FAULTQ_HEAD1,
    REG_FAULTQ_HEAD2,
    REG_FAULTQ_POP,
    REG_FAULTQ_STATUS,
    REG_ID,
    REG_INVALIDATE,
    REG_IRQ_CLEAR,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_PERF_CYCLES,
    REG_PERF_HITS,
    REG_PERF_MISSES,
    REG_PERF_QUADS,
    REG_PERF_RBEATS,
    REG_SAMP_BASE_HI,
    REG_SAMP_BASE_LO,
    REG_SAMP_COUNT,
    REG_STATUS,
    err_count,
    park_info,
    start_env,
)
from tmu_env.inject import texel_quad
from tmu_env.memory import RESP_SLVERR
from tmu_env.stimulus import beat, warp

STATUS_IDLE = 1
STATUS_INV_BUSY = 8
IRQ_FAULTQ = 1
IRQ_COUNTER = 2
INV_TEXEL_CACHE = 1
INV_DESC_CACHE = 2
INV_TLB = 4
ERR_COUNTERS = 14
PERF = (REG_PERF_QUADS, REG_PERF_HITS, REG_PERF_MISSES, REG_PERF_RBEATS)
CLEARED = PERF + (err_count(CNT_DESC_ERROR), err_count(CNT_BUS_ERROR))

# Writable fields of every RW register
RW_MASKS = {
    REG_CTRL: 0x1,
    REG_DESC_BASE_LO: 0xFFFFFFC0,
    REG_DESC_BASE_HI: 0xFF,
    REG_DESC_COUNT: 0x1FFFF,
    REG_SAMP_BASE_LO: 0xFFFFFFC0,
    REG_SAMP_BASE_HI: 0xFF,
    REG_SAMP_COUNT: 0x1FFF,
    REG_IRQ_ENABLE: 0x3,
    REG_COUNTER_IRQ_ENABLE: 0x3FFF,
}
PARK_REGISTERS = [park_info(k) + offset for k in range(16) for offset in (0, 4, 8)]
READ_ONLY = [REG_ID, REG_STATUS, REG_IRQ_STATUS, REG_FAULTQ_STATUS, REG_FAULTQ_HEAD0, REG_FAULTQ_HEAD1,
             REG_FAULTQ_HEAD2, REG_PARK_VALID] + PARK_REGISTERS
WRITE_ONLY = [REG_FAULTQ_POP, REG_PARK_CMD]
COUNTERS = [err_count(n) for n in range(ERR_COUNTERS)] + [REG_PERF_CYCLES] + list(PERF)
MAPPED = set(RW_MASKS) | set(READ_ONLY) | set(WRITE_ONLY) | set(COUNTERS) | {REG_INVALIDATE, REG_IRQ_CLEAR}


async def access(env, address, write=False, value=0):
    """One APB access, returning (prdata, pslverr, cycle of its access phase)."""
    data, error = await env.access(address, write, value)
    return data, error, env.clock.now


async def wait_status(env, address, mask, value, limit=400):
    for _ in range(limit):
        if (await env.read(address)) & mask == value:
            return
    raise AssertionError(f"register {address:#x} & {mask:#x} never read {value:#x}")


@cocotb.test()
async def test_reset_values(dut):
    """Every mapped register reads its reset value, and PERF_CYCLES counts every cycle from reset."""
    env = await start_env(dut, seed=901, enable=False)
    # start_env has written the table bases, so the block is reset once more before the reads
    await env.reset()
    released = env.clock.now
    cycles, error, first = await access(env, REG_PERF_CYCLES)
    assert error == 0
    later, _, second = await access(env, REG_PERF_CYCLES)
    assert later - cycles == second - first, f"PERF_CYCLES rose {later - cycles} over {second - first} cycles"
    since = first - released
    assert abs(cycles - since) <= 2, f"PERF_CYCLES {cycles} read {since} cycles after reset"

    expected = {address: 0 for address in MAPPED}
    expected[REG_ID] = ID_VALUE
    expected[REG_STATUS] = STATUS_IDLE
    # Every park register of an empty slot reads zero, and IRQ_CLEAR reads zero as a W1C register
    del expected[REG_PERF_CYCLES]
    wrong = []
    for address in sorted(expected):
        value = await env.read(address)
        if value != expected[address]:
            wrong.append(f"{address:#05x} reads {value:#x}, reset value {expected[address]:#x}")
    assert not wrong, f"{len(wrong)} registers off their reset value: {wrong[:6]}"
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def test_access_types(dut):
    """RW masks, reserved bits, RO and WO registers, byte-address bits and the whole unmapped window."""
    env = await start_env(dut, seed=902, enable=False, watchdog_cycles=100000)

    # RW fields take every pattern, reserved bits read zero
    for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, 0x0, 0x12345678):
        for address in RW_MASKS:
            await env.write(address, pattern)
        for address, mask in RW_MASKS.items():
            value = await env.read(address)
            assert value == pattern & mask, f"RW {address:#x} reads {value:#x} after {pattern:#x}, mask {mask:#x}"

    # RO registers ignore writes without PSLVERR
    before = {address: await env.read(address) for address in READ_ONLY}
    for address in READ_ONLY:
        _, error, _ = await access(env, address, True, 0xFFFFFFFF)
        assert error == 0, f"write to RO {address:#x} gave PSLVERR"
    for address in READ_ONLY:
        value = await env.read(address)
        assert value == before[address], f"RO {address:#x} changed from {before[address]:#x} to {value:#x}"

    # WO registers read zero, also after a write that has nothing to do
    for address in WRITE_ONLY:
        assert (await env.read(address)) == 0, f"WO {address:#x} reads nonzero"
    await env.write(REG_FAULTQ_POP, 3)
    assert (await env.read(REG_FAULTQ_POP)) == 0

    # paddr[1:0] is ignored
    for low in (1, 2, 3):
        data, error, _ = await access(env, REG_ID | low)
        assert (data, error) == (ID_VALUE, 0), f"ID at {REG_ID | low:#x} reads {data:#x} with PSLVERR {error}"
        _, error, _ = await access(env, REG_DESC_COUNT | low, True, 0x100 + low)
        assert error == 0
        assert (await env.read(REG_DESC_COUNT)) == 0x100 + low
        _, error, _ = await access(env, 0x00C | low)
        assert error == 1, f"unmapped {0x00C | low:#x} read without PSLVERR"

    # every unmapped word of the window, with the RW registers holding a known pattern
    pattern = 0x5A5A5A5A
    for address in RW_MASKS:
        await env.write(address, pattern)
    wrong = []
    for address in range(0, 0x1000, 4):
        if address in MAPPED:
            continue
        data, error, _ = await access(env, address)
        if (data, error) != (0, 1):
            wrong.append(f"read {address:#05x} gave {data:#x} PSLVERR {error}")
        _, error, _ = await access(env, address, True, 0xFFFFFFFF)
        if error != 1:
            wrong.append(f"write {address:#05x} without PSLVERR")
    assert not wrong, f"{len(wrong)} unmapped accesses wrong: {wrong[:6]}"
    for address, mask in RW_MASKS.items():
        value = await env.read(address)
        assert value == pattern & mask, f"RW {address:#x} reads {value:#x} after the unmapped writes"
    status = await env.read(REG_STATUS)
    assert status == STATUS_IDLE, f"STATUS {status:#x} after the unmapped writes"
    for address in (REG_INVALIDATE, REG_FAULTQ_STATUS, REG_PARK_VALID, REG_IRQ_STATUS):
        assert (await env.read(address)) == 0, f"{address:#x} nonzero after the unmapped writes"
    await ClockCycles(dut.clk, 2)


def error_quad(desc_index):
    return dict(op=SAMPLE_LOD, desc=desc_index, s=[0.3] * 4, t=[0.6] * 4)


async def run_beats(env, beats, limit=20000):
    env.send_warp(beats)
    await env.wait_done(limit)
    env.check()


async def irq_after_write(env, address, value):
    """Writes a register and returns irq in its access phase and in the cycle after."""
    _, error, _ = await access(env, address, True, value)
    assert error == 0
    during = int(env.dut.irq.value)
    await RisingEdge(env.dut.clk)
    return during, int(env.dut.irq.value)


@cocotb.test()
async def test_interrupt_set_mask_clear(dut):
    """IRQ_STATUS bits, their masks in IRQ_ENABLE and COUNTER_IRQ_ENABLE, IRQ_CLEAR and the irq pin."""
    desc = Descriptor(fmt=RGBA8, width=16, height=16)
    env = await start_env(dut, [desc], [Sampler()], seed=903)

    def dut_irq():
        return int(dut.irq.value)

    # every counter enabled but DESC_ERROR, so a DESC_ERROR beat sets FAULTQ_NONEMPTY only
    await env.write(REG_COUNTER_IRQ_ENABLE, 0x3FFF & ~(1 << CNT_DESC_ERROR))
    await run_beats(env, warp(1, [error_quad(3)]))
    assert (await env.read(err_count(CNT_DESC_ERROR))) == 1
    assert (await env.read(REG_IRQ_STATUS)) == IRQ_FAULTQ, "COUNTER_CHANGED set by a counter whose enable is clear"
    assert dut_irq() == 0, "irq high with IRQ_ENABLE clear"

    # IRQ_ENABLE masks the pin, and a write takes effect in the cycle after its access phase
    during, after = await irq_after_write(env, REG_IRQ_ENABLE, IRQ_FAULTQ)
    assert (during, after) == (0, 1), f"irq {during} in the access phase and {after} after it"
    during, after = await irq_after_write(env, REG_IRQ_ENABLE, IRQ_COUNTER)
    assert (during, after) == (1, 0), f"irq {during} in the access phase and {after} after it"

    # IRQ_STATUS is read only and IRQ_CLEAR touches bit 1 only
    await env.write(REG_IRQ_STATUS, 0)
    await env.write(REG_IRQ_CLEAR, 0xFFFFFFFD)
    assert (await env.read(REG_IRQ_STATUS)) == IRQ_FAULTQ

    # an enabled counter sets COUNTER_CHANGED
    await env.write(REG_COUNTER_IRQ_ENABLE, 1 << CNT_DESC_ERROR)
    await run_beats(env, warp(2, [error_quad(4)]))
    assert (await env.read(REG_IRQ_STATUS)) == IRQ_FAULTQ | IRQ_COUNTER
    assert dut_irq() == 1, "irq low with COUNTER_CHANGED set and enabled"

    # neither clearing the enable nor clearing the counter clears the bit
    await env.write(REG_COUNTER_IRQ_ENABLE, 0)
    await env.write(err_count(CNT_DESC_ERROR), 0xFFFFFFFF)
    assert (await env.read(err_count(CNT_DESC_ERROR))) == 0
    assert (await env.read(REG_IRQ_STATUS)) == IRQ_FAULTQ | IRQ_COUNTER, "COUNTER_CHANGED cleared without IRQ_CLEAR"

    during, after = await irq_after_write(env, REG_IRQ_CLEAR, IRQ_COUNTER)
    assert (during, after) == (1, 0), f"irq {during} in the IRQ_CLEAR access phase and {after} after it"
    assert (await env.read(REG_IRQ_STATUS)) == IRQ_FAULTQ

    # FAULTQ_NONEMPTY follows the queue, not IRQ_CLEAR
    await env.write(REG_IRQ_ENABLE, IRQ_FAULTQ | IRQ_COUNTER)
    await ClockCycles(dut.clk, 2)
    assert dut_irq() == 1
    records = await env.drain_faults()
    assert len(records) == 2, f"{len(records)} fault records"
    await ClockCycles(dut.clk, 2)
    assert (await env.read(REG_IRQ_STATUS)) == 0
    assert dut_irq() == 0, "irq high with IRQ_STATUS clear"

    # with COUNTER_IRQ_ENABLE clear again no DESC_ERROR sets the bit
    await run_beats(env, warp(3, [error_quad(5)]))
    assert (await env.read(REG_IRQ_STATUS)) == IRQ_FAULTQ
    await env.drain_faults()
    await ClockCycles(dut.clk, 2)


def table_fetches(env, start):
    """Fetches of the blocks that hold descriptor 0 and sampler 0."""
    descriptors = [a for _, a, addr, _ in env.memory.ar_log[start:] if 0xC0 <= a <= 0xCF and addr == env.regs.desc_base]
    samplers = [a for _, a, addr, _ in env.memory.ar_log[start:] if 0xD0 <= a <= 0xDF and addr == env.regs.samp_base]
    return len(descriptors), len(samplers)


@cocotb.test()
async def test_counters_count_and_clear(dut):
    """PERF counters against the model and the bus, DESC_ERROR and BUS_ERROR, and a clear by any written value."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()] * 5, seed=904)
    # sampler 4 is alone in the second 64-byte block of its table, whose fetches fail
    env.memory.add_error(env.regs.samp_base + 64, 64, RESP_SLVERR)
    for address, value in zip(CLEARED, (0xFFFFFFFF, 0x80000000, 0x1, 0xDEADBEEF, 0x7, 0x100)):
        await env.write(address, value)
        assert (await env.read(address)) == 0, f"counter {address:#x} not cleared by writing {value:#x}"
    # null beats look up and read nothing, and still count as results
    ars = len(env.memory.ar_log)
    await run_beats(env, warp(7, [dict(op=SAMPLE_LOD, mask=0)] * 8))
    assert len(env.memory.ar_log) == ars and not env.mmu.walk_log, "a warp of null beats made a fetch or a walk"
    assert (await env.read(REG_PERF_QUADS)) == 8
    await env.write(REG_PERF_QUADS, 0)
    model = CacheCounters()

    # OK quads on three lines, a null beat, an index error and a sampler index error
    quads = [texel_quad(desc, 1, 1), texel_quad(desc, 2, 1), texel_quad(desc, 9, 1), dict(op=SAMPLE_LOD, mask=0),
             error_quad(1), dict(texel_quad(desc, 1, 5), samp=4), texel_quad(desc, 9, 5), texel_quad(desc, 20, 2)]
    for number in (1, 2):
        beats = warp(number, quads)
        await run_beats(env, beats)
        for sent in beats:
            if sent.prediction.status == OK and sent.lane_mask:
                model.run(sent.prediction)
        values = [await env.read(address) for address in PERF]
        errors = await env.read(err_count(CNT_DESC_ERROR))
        rbeats = sum(count for _, _, _, count in env.memory.ar_log[ars:])
        dut._log.info(f"warp {number}: PERF {values}, DESC_ERROR {errors}, model hits {model.hits} misses {model.misses}")
        assert values == [8 * number, model.hits, model.misses, rbeats], (
            f"PERF_QUADS, HITS, MISSES, RBEATS {values}, expected {[8 * number, model.hits, model.misses, rbeats]}"
        )
        assert errors == 2 * number, f"DESC_ERROR {errors} after {2 * number} DESC_ERROR results"
        failed = len(env.memory.failed_bursts(line_fills=False))
        bus = await env.read(err_count(CNT_BUS_ERROR))
        assert bus == failed >= 1, f"BUS_ERROR {bus} for {failed} failed table fetches"

    # one fetch for the descriptor and one for the sampler that every quad used, descriptor first
    assert table_fetches(env, ars) == (1, 1), f"descriptor and sampler fetches {table_fetches(env, ars)}"
    order = [arid for _, arid, _, _ in env.memory.ar_log[ars:] if arid >= 0xC0]
    assert order[0] <= 0xCF, f"table fetch ARIDs in order {[hex(a) for a in order]}"

    # PERF_CYCLES restarts at the write and counts every cycle after it
    _, _, written = await access(env, REG_PERF_CYCLES, True, 0xFFFFFFFF)
    value, _, read = await access(env, REG_PERF_CYCLES)
    assert read - written - 1 <= value <= read - written, f"PERF_CYCLES {value} read {read - written} cycles after its write"

    for address in CLEARED:
        await env.write(address, random.Random(address).getrandbits(32))
    values = [await env.read(address) for address in CLEARED]
    assert values == [0] * len(CLEARED), f"counters after their clear {values}"
    await env.drain_faults()
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def test_ctrl_enable(dut):
    """With ENABLE clear beats are accepted and credits returned but nothing is issued; clearing it stops issue."""
    desc = Descriptor(fmt=RGBA8, width=256, height=256)
    env = await start_env(dut, [desc], [Sampler()], seed=905, enable=False, latency=150)
    await ClockCycles(dut.clk, 40)
    assert env.driver.credit_pulses == 32, f"{env.driver.credit_pulses} request credits with ENABLE clear"
    rng = random.Random(905)

    def quads(count):
        return [texel_quad(desc, rng.randrange(256), rng.randrange(256)) for _ in range(count)]

    for number in range(3):
        env.send_warp(warp(number, quads(8)))
    await ClockCycles(dut.clk, 400)
    assert len(env.driver.sent) == 24, f"{len(env.driver.sent)} beats accepted with ENABLE clear"
    assert not env.monitor.results, "results with ENABLE clear"
    fills = [entry for entry in env.memory.ar_log if entry[1] < 0x80]
    assert not fills, f"{len(fills)} line fills with ENABLE clear"
    assert not (await env.read(REG_STATUS)) & STATUS_IDLE, "STATUS.IDLE with three warps accepted"
    await env.write(REG_CTRL, 1)
    await env.wait_done(20000)
    env.check()
    assert (await env.read(REG_STATUS)) & STATUS_IDLE

    # clear ENABLE once the first warps are issued: they complete, later warps wait
    for number in range(3):
        env.send_warp(warp(8 + number, quads(8)))
    while len(env.monitor.results) < 25:
        await RisingEdge(dut.clk)
    await env.write(REG_CTRL, 0)
    for number in range(6):
        env.send_warp(warp(16 + number, quads(8)))
    await ClockCycles(dut.clk, 1500)
    assert len(env.driver.sent) == 24 + 72, f"{len(env.driver.sent) - 24} of 72 beats accepted with ENABLE clear"
    late = [r for r in env.monitor.results if r.warp_id >= 16]
    early = [r for r in env.monitor.results[24:] if r.warp_id < 16]
    assert not late, f"{len(late)} results of warps sent after ENABLE was cleared"
    assert len(early) == 24, f"{len(early)} of 24 results of the warps issued before ENABLE was cleared"
    assert not (await env.read(REG_STATUS)) & STATUS_IDLE
    env.watchdog.kick()
    await env.write(REG_CTRL, 1)
    await env.wait_done(40000)
    env.check()
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def test_invalidates_one_at_a_time(dut):
    """W1S bits of INVALIDATE, and the texel cache, TLB and descriptor cache invalidates each alone."""
    first = Descriptor(fmt=RGBA8, width=64, height=64)
    second = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [first, second], [Sampler()], seed=906)
    rng = random.Random(906)

    # a zero write and reserved bits start nothing and read zero
    await env.write(REG_INVALIDATE, 0)
    assert (await env.read(REG_INVALIDATE)) == 0
    await env.write(REG_INVALIDATE, 0xFFFFFFF8)
    assert (await env.read(REG_INVALIDATE)) == 0
    assert not (await env.read(REG_STATUS)) & STATUS_INV_BUSY

    # two lines of level 0 in one page
    tiles = [texel_quad(first, 8 * tile + 2, 1) for tile in range(8)]
    lines = [env.model.predict(beat(0, 0, **quad)).lines[0] for quad in tiles]
    pair = next(n for n in range(7) if lines[n] >> 12 == lines[n + 1] >> 12)
    near, far = tiles[pair], tiles[pair + 1]
    near_line, far_line = lines[pair], lines[pair + 1]
    await run_beats(env, warp(1, [near] * 8))

    # texel cache alone: the rewritten line is read again
    env.layout.write_va(near_line, rng.randbytes(128))
    await env.invalidate(INV_TEXEL_CACHE)
    await run_beats(env, warp(2, [near] * 8))

    # TLB alone: the page moves to a frame of new bytes, and a line not yet cached is read from it
    page = near_line & ~0xFFF
    _, frame = env.layout._take(4096, 4096)
    env.memory.write(frame, rng.randbytes(4096))
    old = env.mmu.translate(page)
    env.mmu.map_4k(page, frame)
    assert env.memory.read(old + (far_line & 0xFFF), 128) != env.memory.read(frame + (far_line & 0xFFF), 128)
    await env.invalidate(INV_TLB)
    await run_beats(env, warp(3, [far] * 8))

    # descriptor cache alone: entry 0 now names the second texture
    env.layout.write_descriptor(0, second)
    await env.invalidate(INV_DESC_CACHE)
    beats = warp(4, [texel_quad(second, 5, 7)] * 8)
    await run_beats(env, beats)
    assert beats[0].prediction.desc.base == second.base

    # an outstanding walk holds the TLB invalidate and a pending fill the texel cache one,
    # and both bits read 1 and show in STATUS.INV_BUSY until they are done
    env.mmu.latency, env.mmu.jitter = 600, 0
    env.memory.latency = 400
    env.send_warp(warp(6, [texel_quad(first, 40, 60)]))
    while not env.mmu.pending:
        await RisingEdge(dut.clk)
    env.mmu.latency, env.mmu.jitter = 30, 10
    await env.write(REG_INVALIDATE, INV_TLB | INV_TEXEL_CACHE)
    busy, status = await env.read(REG_INVALIDATE), await env.read(REG_STATUS)
    await env.write(REG_INVALIDATE, INV_TLB)
    assert busy == INV_TLB | INV_TEXEL_CACHE, f"INVALIDATE reads {busy:#x} with a walk outstanding"
    assert status & STATUS_INV_BUSY, f"STATUS {status:#x} without INV_BUSY"
    await wait_status(env, REG_INVALIDATE, 0xFFFFFFFF, 0, limit=1000)
    assert env.mmu.response_log, "the invalidate finished before the walk returned"
    env.memory.latency = 20
    await env.wait_done(5000)
    env.check()

    # all three at once, written twice
    await env.write(REG_INVALIDATE, 7)
    await env.write(REG_INVALIDATE, 0xFFFFFFFF)
    await wait_status(env, REG_INVALIDATE, 0xFFFFFFFF, 0)
    assert not (await env.read(REG_STATUS)) & STATUS_INV_BUSY
    await run_beats(env, warp(5, [far, near, texel_quad(second, 5, 7)]))
    await ClockCycles(dut.clk, 2)


@cocotb.test()
async def test_table_bases_and_counts_at_limits(dut):
    """Descriptor 0xFFFF and sampler 0xFFF across the 32-bit line of their bases, and counts applied at once."""
    env = await start_env(dut, seed=907)
    desc = env.layout.place_texture(Descriptor(fmt=RGBA8, width=32, height=32))
    other = env.layout.place_texture(Descriptor(fmt=RGBA8, width=16, height=16))

    # tables whose last entries carry into the high base register
    desc_base, samp_base = 0xA7_FFFF_0000, 0x3C_FFFF_C000
    env.layout.desc_base = env.regs.desc_base = desc_base
    env.layout.samp_base = env.regs.samp_base = samp_base
    await env.start_tables()
    for index, table in ((0, desc), (0xFFFE, other), (0xFFFF, desc)):
        env.layout.write_descriptor(index, table)
    for index, samp in ((0, Sampler()), (0xFFE, Sampler(mag_linear=1, min_linear=1)), (0xFFF, Sampler(address_u=1))):
        env.layout.write_sampler(index, samp)
    assert (desc_base + 32 * 0xFFFF) >> 32 != desc_base >> 32 and (samp_base + 16 * 0xFFF) >> 32 != samp_base >> 32
    await env.set_counts(0x10000, 0x1000)
    corner = dict(op=SAMPLE_LOD, s=[0.1, 0.9, 1.3, -0.2], t=[0.2, 0.8, 0.4, 0.6])
    limits = [corner | dict(desc=d, samp=s) for d in (0, 0xFFFE, 0xFFFF) for s in (0, 0xFFE, 0xFFF)]
    await run_beats(env, warp(1, limits[:8]))
    await run_beats(env, warp(2, limits[8:]))
    assert all(b.prediction.status == OK for b in env.driver.sent), "a limit quad is not OK in the model"
    tables = {(arid >> 4, addr) for _, arid, addr, _ in env.memory.ar_log if arid >= 0xC0}
    for kind, address in ((0xC, desc_base + 32 * 0xFFFF), (0xD, samp_base + 16 * 0xFFF)):
        assert (kind, address & ~63) in tables, f"no fetch of the 64-byte block at {address & ~63:#x} with ARID {kind:#x}x"

    # the largest counts are accepted, and a lower count applies to the next lookup
    await env.set_counts(0x1FFFF, 0x1FFF)
    await run_beats(env, warp(3, limits[:8]))
    await env.set_counts(0xFFFF, 0xFFF)
    beats = warp(4, [corner | dict(desc=0xFFFF), corner | dict(samp=0xFFF), corner | dict(desc=0xFFFE, samp=0xFFE)])
    await run_beats(env, beats)
    statuses = [b.result.status for b in beats[:3]]
    assert statuses == [DESC_ERROR, DESC_ERROR, OK], f"statuses after lowering the counts {statuses}"
    expected = [Record(FAULT_DESC_INDEX, DESC_ERROR, 0, 4, 0xFFFF, 0xFFFF), Record(FAULT_SAMP_INDEX, DESC_ERROR, 1, 4, 0xFFF, 0)]
    env.compare_records(await env.drain_faults(), expected)

    # a new base takes effect after the write and a descriptor cache invalidate
    moved = 0x55_0000_0040
    env.layout.desc_base = env.regs.desc_base = moved
    env.layout.write_descriptor(0, other)
    await env.write(REG_DESC_BASE_LO, moved & 0xFFFFFFFF)
    await env.write(REG_DESC_BASE_HI, moved >> 32)
    await env.invalidate(INV_DESC_CACHE)
    beats = warp(5, [corner])
    await run_beats(env, beats)
    assert beats[0].prediction.desc.base == other.base
    assert (await env.read(REG_DESC_BASE_LO)) == moved & 0xFFFFFFC0
    await ClockCycles(dut.clk, 2)
