"""Every cause of a line refetch, each with the refetch AR, every error counter and the results checked."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.texture import RGBA8, Descriptor, Sampler
from model.tmu import BUS_ERROR, FAULT_LINE_BUS, Record
from tmu_env.env import err_count, start_env
from tmu_env.inject import (
    ALL_WORDS,
    CNT_DATA_DBE,
    CNT_REFETCH,
    CNT_STATE_PARITY,
    CNT_TAG_PARITY,
    REFETCH_ID,
    TIMING,
    SLOTS,
    DataStore,
    Line,
    flip,
    flip_state_parity,
    handle_int,
    flip_tag_parity,
    lines_held_by,
    run_warp,
    texel_quad,
)
from tmu_env.memory import RESP_SLVERR
from tmu_env.registers import CNT_BUS_ERROR, CNT_XLATE_FAULT
from tmu_env.stimulus import warp

ERR_COUNTERS = 14
NAMES = ("DATA_SBE", "DATA_DBE", "TAG_PARITY", "STATE_PARITY", "TLB_PARITY", "DESC_PARITY", "FIFO_DBE", "REQ_DBE",
         "BUS_ERROR", "XLATE_FAULT", "DESC_ERROR", "FAULTQ_OVERFLOW", "REFETCH", "META_ERROR")
# a blocking fill that returns late keeps the quads under test waiting in the footprint FIFO
SLOW_LATENCY = 900
FAST_LATENCY = 20
SETTLE = 20
# the recorded PA word holds PA[39:7] in its low bits
LINE_PA_MASK = (1 << 33) - 1
RECORDED_PA_BIT = 12


async def refetch_env(dut, seed):
    """Texture 0 for the lines under test, texture 1 for the quads that hold the FIFO head."""
    textures = [Descriptor(fmt=RGBA8, width=64, height=64), Descriptor(fmt=RGBA8, width=128, height=128)]
    env = await start_env(dut, textures, [Sampler()], seed=seed, **dict(TIMING, watchdog_cycles=8000))
    # tables, pages and TLB entries of both textures first, so the counters start from quiet traffic
    await run_warp(env, warp(60, [texel_quad(textures[0], 60, 60), texel_quad(textures[1], 120, 120) | dict(desc=1)]))
    env.check()
    return env, textures


class Blocker:
    """Quads on lines of texture 1 not read before, each of which holds the FIFO head for one fill."""

    def __init__(self, desc):
        self.desc = desc
        self.next = 0

    def warp(self, warp_id):
        tile = self.next
        self.next += 1
        return warp(warp_id, [texel_quad(self.desc, 8 * (tile % 16) + 2, 4 * (tile // 16) + 1) | dict(desc=1)])


async def block_head(env, blocker, warp_id, latency=SLOW_LATENCY):
    """Sends a blocking quad whose fill returns after latency cycles, then puts the memory back to fast."""
    env.memory.latency = latency
    ars = len(env.memory.ar_log)
    env.send_warp(blocker.warp(warp_id))
    for _ in range(2000):
        await RisingEdge(env.dut.clk)
        if any(arid < 0x80 for _, arid, _, _ in env.memory.ar_log[ars:]):
            break
    else:
        raise AssertionError("the blocking quad's fill never went out")
    env.memory.latency = FAST_LATENCY


async def wait_completed(env, pa, limit=3000):
    for _ in range(limit):
        if any(addr == pa for _, _, addr, _ in env.memory.completed):
            return
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"no burst to {pa:#x} completed")


async def read_counters(env):
    return [await env.read(err_count(n)) for n in range(ERR_COUNTERS)]


def named(counts):
    return {NAMES[n]: count for n, count in enumerate(counts) if count}


def refetches(env, start):
    return [(cycle, addr) for cycle, arid, addr, _ in env.memory.ar_log[start:] if arid == REFETCH_ID]


def walks_of(env, va, start):
    return [cycle for cycle, _, vpn in env.mmu.walk_log[start:] if vpn == va >> 12]


async def check_counters(env, expected, note):
    """Every error counter against expected {index: value}, the rest zero."""
    counts = await read_counters(env)
    want = [expected.get(n, 0) for n in range(ERR_COUNTERS)]
    wrong = {NAMES[n]: (counts[n], want[n]) for n in range(ERR_COUNTERS) if counts[n] != want[n]}
    env.dut._log.info(f"{note}: counters {dict((NAMES[n], c) for n, c in enumerate(counts) if c)}")
    assert not wrong, f"{note}: error counters (read, expected) {wrong}"


@cocotb.test()
async def test_refetch_double_bit(dut):
    """A double-bit error in a READY line at the FIFO head: one refetch from the recorded PA, no walk."""
    env, (desc, _) = await refetch_env(dut, 1101)
    store = DataStore(dut)
    await run_warp(env, warp(1, [texel_quad(desc, 10, 6)] * 8))
    line = Line(env, warp(0, [texel_quad(desc, 10, 6)])[0])
    ars, walks = len(env.memory.ar_log), len(env.mmu.walk_log)
    assert store.corrupt_line(line.data, [3, 40], **ALL_WORDS), "the line is not in the data store"
    await run_warp(env, warp(2, [texel_quad(desc, 10, 6)] * 8))
    env.check()
    seen = refetches(env, ars)
    dut._log.info(f"refetch ARs {seen}, line PA {line.pa:#x}")
    assert [addr for _, addr in seen] == [line.pa], f"refetch ARs {seen}, expected one to {line.pa:#x}"
    assert not walks_of(env, line.va, walks), "the refetch walked"
    await check_counters(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, "double-bit error")


def recorded_pa_ram(dut):
    return dut.u_miss.u_slots.u_pa_ram


@cocotb.test()
async def test_refetch_double_bit_bad_recorded_pa(dut):
    """A double-bit error in a line whose recorded PA has bad parity: the refetch is translated again, to the right PA."""
    env, (desc, _) = await refetch_env(dut, 1107)
    store = DataStore(dut)
    await run_warp(env, warp(1, [texel_quad(desc, 6, 26)] * 8))
    line = Line(env, warp(0, [texel_quad(desc, 6, 26)])[0])
    ars = len(env.memory.ar_log)
    slots = store.corrupt_line(line.data, [9, 30], **ALL_WORDS)
    assert len(slots) == 1, f"line slots {slots}"
    ram = recorded_pa_ram(dut)
    assert len(ram.mem) == SLOTS, f"the recorded PA RAM has {len(ram.mem)} words"
    word = handle_int(ram.mem[slots[0]])
    assert word is not None and word & LINE_PA_MASK == line.pa >> 7, (
        f"recorded PA word {word} of slot {slots[0]} does not hold line PA {line.pa:#x}"
    )
    # a middle bit, so a refetch that trusted the word would read another line
    flip(ram.mem[slots[0]], [RECORDED_PA_BIT])
    await run_warp(env, warp(2, [texel_quad(desc, 6, 26)] * 8))
    seen = refetches(env, ars)
    counts = await read_counters(env)
    dut._log.info(f"slot {slots[0]}, refetch ARs {seen}, line PA {line.pa:#x}, counters {named(counts)}")
    env.check()
    assert [addr for _, addr in seen] == [line.pa], f"refetch ARs {seen}, expected one to {line.pa:#x}"
    await check_counters(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, "double-bit error, bad recorded PA")


@cocotb.test()
async def test_refetch_state_parity(dut):
    """A READY line's state parity goes bad while its quads wait for the FIFO head: one refetch from the recorded PA."""
    env, (desc, other) = await refetch_env(dut, 1102)
    blocker = Blocker(other)
    await run_warp(env, warp(1, [texel_quad(desc, 20, 9)] * 8))
    line = Line(env, warp(0, [texel_quad(desc, 20, 9)])[0])
    ars, walks = len(env.memory.ar_log), len(env.mmu.walk_log)
    await block_head(env, blocker, 2)
    held = await lines_held_by(env, warp(3, [texel_quad(desc, 20, 9)] * 8))
    assert len(held) == 1, f"the quads hold {held}, expected one line"
    flip_state_parity(dut, *held[0])
    await env.wait_done(20000)
    env.check()
    seen = refetches(env, ars)
    dut._log.info(f"tag line {held[0]}, refetch ARs {seen}, line PA {line.pa:#x}")
    assert [addr for _, addr in seen] == [line.pa], f"refetch ARs {seen}, expected one to {line.pa:#x}"
    assert not walks_of(env, line.va, walks), "the refetch walked"
    await check_counters(env, {CNT_STATE_PARITY: 1, CNT_REFETCH: 1}, "state parity")


async def error_line_case(env, desc, other, x, y, inject):
    """A line whose fill ends in SLVERR while its quads wait behind a blocking fill.

    inject(bank, index) runs once the line is ERROR and before its quads reach the head.
    Returns the line and the AR and walk log positions from before the fill.
    """
    blocker = Blocker(other)
    beats = warp(3, [texel_quad(desc, x, y)] * 8)
    line = Line(env, beats[0])
    env.memory.add_error(line.pa, 128, RESP_SLVERR)
    ars, walks = len(env.memory.ar_log), len(env.mmu.walk_log)
    await block_head(env, blocker, 2)
    held = await lines_held_by(env, beats)
    assert len(held) == 1, f"the quads hold {held}, expected one line"
    await wait_completed(env, line.pa)
    # the line's state is written a few cycles after its last beat
    await ClockCycles(env.dut.clk, SETTLE)
    assert env.memory.pending, "the blocking fill is no longer outstanding"
    inject(*held[0])
    return line, held[0], ars, walks


@cocotb.test()
async def test_refetch_bus_error_line_state_parity(dut):
    """An ERROR line after SLVERR whose state parity goes bad is refetched, and returns OK from the repaired memory."""
    env, (desc, other) = await refetch_env(dut, 1103)

    def inject(bank, index):
        env.memory.clear_errors()
        flip_state_parity(dut, bank, index)

    line, held, ars, walks = await error_line_case(env, desc, other, 33, 17, inject)
    await env.wait_done(20000)
    seen = refetches(env, ars)
    counts = await read_counters(env)
    dut._log.info(f"tag line {held}, refetch ARs {seen}, line PA {line.pa:#x}, counters {named(counts)}")
    env.check()
    records = await env.drain_faults()
    env.compare_records(records, [Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, line.va, 0)])
    assert [addr for _, addr in seen] == [line.pa], f"refetch ARs {seen}, expected one to {line.pa:#x}"
    assert len(walks_of(env, line.va, walks)) <= 1, "the refetch walked"
    await check_counters(env, {CNT_BUS_ERROR: 1, CNT_STATE_PARITY: 1, CNT_REFETCH: 1}, "bus error line, state parity")


@cocotb.test()
async def test_refetch_faulted_line_state_parity(dut):
    """A line whose walk faulted gets bad state parity and its page mapped: the refetch translates again and returns OK."""
    env, (desc, other) = await refetch_env(dut, 1104)
    blocker = Blocker(other)
    # texel rows 32 to 47 sit in a 4 KiB page that no earlier quad used, so the line walks
    beats = warp(3, [texel_quad(desc, 44, 40)] * 8)
    line = Line(env, beats[0])
    env.mmu.set_fault(line.va)
    ars, walks, answers = len(env.memory.ar_log), len(env.mmu.walk_log), len(env.mmu.response_log)
    await block_head(env, blocker, 2)
    held = await lines_held_by(env, beats)
    assert len(held) == 1, f"the quads hold {held}, expected one line"
    for _ in range(2000):
        if any(vpn == line.va >> 12 for _, _, vpn in env.mmu.response_log[answers:]):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError("the line's walk was never answered")
    await ClockCycles(dut.clk, SETTLE)
    assert env.memory.pending, "the blocking fill is no longer outstanding"
    env.mmu.clear_fault(line.va)
    flip_state_parity(dut, *held[0])
    await env.wait_done(20000)
    seen = refetches(env, ars)
    fills = [(cycle, hex(arid)) for cycle, arid, addr, _ in env.memory.ar_log[ars:] if addr == line.pa]
    line_walks = walks_of(env, line.va, walks)
    counts = await read_counters(env)
    dut._log.info(f"tag line {held[0]}, refetch ARs {seen}, ARs to the line {fills}, walks of its page {line_walks},"
                  f" counters {named(counts)}")
    env.check()
    records = await env.drain_faults()
    env.compare_records(records, [])
    assert [addr for _, addr in seen] == [line.pa], f"refetch ARs {seen}, expected one to {line.pa:#x}"
    assert len(line_walks) == 2, f"walks of the line's page {line_walks}, expected the faulting one and one more"
    await check_counters(env, {CNT_XLATE_FAULT: 1, CNT_STATE_PARITY: 1, CNT_REFETCH: 1}, "faulted line, state parity")


@cocotb.test()
async def test_no_refetch_bus_error_line_tag_parity(dut):
    """An ERROR line after SLVERR whose tag parity goes bad at the FIFO head: BUS_ERROR results and no refetch."""
    env, (desc, other) = await refetch_env(dut, 1105)

    def inject(bank, index):
        flip_tag_parity(dut, bank, index)

    line, held, ars, _ = await error_line_case(env, desc, other, 50, 30, inject)
    await env.wait_done(20000)
    seen = refetches(env, ars)
    counts = await read_counters(env)
    dut._log.info(f"tag line {held}, refetch ARs {seen}, line PA {line.pa:#x}, counters {named(counts)}")
    env.check()
    assert not seen, f"{len(seen)} refetches of an ERROR line whose tag parity is bad: {seen[:4]}"
    await check_counters(env, {CNT_BUS_ERROR: 1}, "bus error line, tag parity")
    records = await env.drain_faults()
    env.compare_records(records, [Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, line.va, 0)])


@cocotb.test()
async def test_no_refetch_ready_line_tag_parity(dut):
    """A READY line's tag parity goes bad at the FIFO head: OK results and no refetch; the next lookup misses."""
    env, (desc, other) = await refetch_env(dut, 1106)
    blocker = Blocker(other)
    await run_warp(env, warp(1, [texel_quad(desc, 28, 20)] * 8))
    line = Line(env, warp(0, [texel_quad(desc, 28, 20)])[0])
    ars = len(env.memory.ar_log)
    await block_head(env, blocker, 2)
    held = await lines_held_by(env, warp(3, [texel_quad(desc, 28, 20)] * 8))
    assert len(held) == 1, f"the quads hold {held}, expected one line"
    flip_tag_parity(dut, *held[0])
    await env.wait_done(20000)
    seen = refetches(env, ars)
    counts = await read_counters(env)
    dut._log.info(f"tag line {held[0]}, refetch ARs {seen}, counters {named(counts)}")
    env.check()
    assert not seen, f"{len(seen)} refetches of a READY line whose tag parity is bad: {seen[:4]}"
    await check_counters(env, {}, "READY line, tag parity at the head")

    # the lookup finds the bad way, counts it once and fills the line into another way
    before = len(env.memory.ar_log)
    await run_warp(env, warp(4, [texel_quad(desc, 28, 20)] * 8))
    env.check()
    fills = [(cycle, arid) for cycle, arid, addr, _ in env.memory.ar_log[before:] if addr == line.pa]
    dut._log.info(f"fills of the line after the lookup {fills}")
    assert len(fills) == 1 and fills[0][1] < 0x80, f"ARs to the line after the bad tag was looked up: {fills}"
    await check_counters(env, {CNT_TAG_PARITY: 1}, "lookup of the bad way")
