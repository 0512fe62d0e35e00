"""Texel cache invalidates against failing fills and refetches, counters and interrupt under bursts, reset."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_LOD
from model.tmu import BUS_ERROR, DESC_ERROR, OK
from test_fault_corners import (
    CENTRE,
    COUNTER_NAMES,
    OVERFLOW,
    PARK_CANCEL,
    PARK_SLOTS,
    QUEUE_DEPTH,
    check_fault_counters,
    command,
    compare_by_unit,
    corner_env,
    fail_line,
    line_at,
    lanes_quad,
    ok_quad,
    parked_record,
    park_table,
    results_of,
    unmap_page,
    wait_for,
    wait_parked,
)
from tmu_env.env import (
    CNT_BUS_ERROR,
    CNT_DESC_ERROR,
    CNT_XLATE_FAULT,
    REG_COUNTER_IRQ_ENABLE,
    REG_CTRL,
    REG_DESC_COUNT,
    REG_FAULTQ_HEAD0,
    REG_FAULTQ_HEAD1,
    REG_FAULTQ_HEAD2,
    REG_FAULTQ_STATUS,
    REG_INVALIDATE,
    REG_IRQ_CLEAR,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PARK_VALID,
    REG_STATUS,
    err_count,
    park_info,
)
from tmu_env.inject import CNT_DATA_DBE, CNT_REFETCH, REFETCH_ID, DataStore, counters, texel_quad
from tmu_env.memory import RESP_DECERR, RESP_SLVERR
from tmu_env.stimulus import warp

INVALIDATE_TEXEL_CACHE = 1
INVALIDATE_TLB = 4
SLOW_L2 = dict(latency=300, jitter=0)


async def invalidate_texel_cache(env, limit=4000):
    """Writes INVALIDATE.TEXEL_CACHE and returns the cycles of the write and of the first read of 0."""
    await env.write(REG_INVALIDATE, INVALIDATE_TEXEL_CACHE)
    written = env.clock.now
    for _ in range(limit):
        if not (await env.read(REG_INVALIDATE)) & INVALIDATE_TEXEL_CACHE:
            return written, env.clock.now
    raise AssertionError("the texel cache invalidate did not complete")


def completions(env, pa, since):
    """Cycles at which bursts to pa completed from cycle since on, with their ARID and response."""
    return [(cycle, arid, resp) for cycle, arid, addr, resp in env.memory.completed if addr == pa and cycle >= since]


def ars_to(env, pa, start=0, arid=None):
    return [(cycle, i) for cycle, i, addr, _ in env.memory.ar_log[start:] if addr == pa and (arid is None or i == arid)]


@cocotb.test()
async def test_invalidate_with_failing_fills_pending(dut):
    """A texel cache invalidate written while fills that will end in SLVERR and DECERR are PENDING.

    The clear point needs no PENDING line, so INVALIDATE reads 1 until the failing fills have
    returned. Their quads return BUS_ERROR with one record per failing fill, and the same quads
    sent after the invalidate fetch every line again and make records of their own.
    """
    env, desc = await corner_env(dut, 711, **SLOW_L2)
    points = [(20, 36), (44, 38), (3, 40), (60, 44)]
    lines = [line_at(desc, *point) for point in points]
    fail_line(env, lines[0], RESP_SLVERR)
    fail_line(env, lines[1], RESP_DECERR)
    quads = [lanes_quad(desc, [points[0], points[2], points[2], points[3]]), texel_quad(desc, *points[1]),
             texel_quad(desc, *points[2]), texel_quad(desc, *points[3])]
    quads += [ok_quad(desc, n) for n in range(4, 8)]
    pas = [env.mmu.translate(va) for va in lines]

    for round_number, warp_id in enumerate((10, 11)):
        start, since = len(env.memory.ar_log), env.clock.now
        env.send_warp(warp(warp_id, quads))
        await wait_for(env, lambda: all(ars_to(env, pa, start) for pa in pas), "fills of the four lines")
        written, done = await invalidate_texel_cache(env)
        await env.wait_done(20000)
        env.check()
        last_fill = max(cycle for pa in pas for cycle, _, _ in completions(env, pa, since))
        dut._log.info(f"round {round_number}: invalidate written {written}, read 0 by {done}, last fill done {last_fill}")
        assert done > last_fill, "the invalidate completed while fills of the quads were PENDING"
        statuses = [r.status for r in results_of(env, warp_id)]
        assert statuses == [BUS_ERROR, BUS_ERROR, OK, OK] + [OK] * 4, f"round {round_number} statuses {statuses}"
    for va, pa in zip(lines, pas):
        fills = ars_to(env, pa)
        assert len(fills) == 2, f"line {va:#x} filled {len(fills)} times over two rounds with an invalidate between"
    records = await env.drain_faults()
    compare_by_unit(env, records, env.fill_records())
    assert len(records) == 4, f"{len(records)} records for two failing fills in each of two rounds"
    await check_fault_counters(env)


@cocotb.test()
async def test_invalidate_during_refetch(dut):
    """A texel cache invalidate while the refetch after a double-bit error is in flight, once ending OKAY and
    once in SLVERR.

    The invalidate must wait for the refetch. The first warp returns OK from the refetched line,
    the second BUS_ERROR with one LINE_BUS record for the failing refetch.
    """
    env, desc = await corner_env(dut, 712, **SLOW_L2)
    store = DataStore(dut)
    for round_number, (point, resp) in enumerate((((5, 1), None), ((21, 3), RESP_SLVERR))):
        va = line_at(desc, *point)
        pa = env.mmu.translate(va)
        data = bytes(env.memory.read(pa, 128))
        # the invalidate of the round before cleared the cache, so the line is brought in again
        env.send_warp(warp(30 + round_number, [texel_quad(desc, *point)]))
        await env.wait_done(20000)
        assert store.corrupt_line(data, [9, 33], banks=range(8), words=(0, 1)), f"line {va:#x} not resident"
        if resp is not None:
            fail_line(env, va, resp)
        warp_id = 20 + round_number
        start, since = len(env.memory.ar_log), env.clock.now
        env.send_warp(warp(warp_id, [texel_quad(desc, *point)] + [ok_quad(desc, n) for n in range(1, 8)]))
        await wait_for(env, lambda: ars_to(env, pa, start, REFETCH_ID), "the refetch AR")
        written, done = await invalidate_texel_cache(env)
        await env.wait_done(20000)
        env.check()
        refetch_done = [cycle for cycle, arid, _ in completions(env, pa, since) if arid == REFETCH_ID]
        dut._log.info(f"round {round_number}: invalidate written {written}, read 0 by {done}, refetch done {refetch_done}")
        assert refetch_done and done > refetch_done[0], "the invalidate completed with the refetch outstanding"
        statuses = [r.status for r in results_of(env, warp_id)]
        assert statuses[0] == (OK if resp is None else BUS_ERROR), f"round {round_number} statuses {statuses}"
    records = await env.drain_faults()
    fills = env.fill_records()
    assert len(fills) == 1, f"failing line bursts {fills}"
    compare_by_unit(env, records, fills)
    dbe, refetch = await counters(env, CNT_DATA_DBE, CNT_REFETCH)
    assert (dbe, refetch) == (2, 2), f"DATA_DBE {dbe}, REFETCH {refetch} for two corrupted lines"
    await env.write(err_count(CNT_DATA_DBE), 0)
    await env.write(err_count(CNT_REFETCH), 0)
    await check_fault_counters(env)


async def irq_matches(env, enable):
    status = await env.read(REG_IRQ_STATUS)
    await ClockCycles(env.dut.clk, 1)
    pin = int(env.dut.irq.value)
    assert pin == int(bool(status & enable)), f"irq {pin} with IRQ_STATUS {status:#x} and IRQ_ENABLE {enable:#x}"
    return status


@cocotb.test()
async def test_counters_and_irq_under_bursts(dut):
    """Every fault counted under a burst of mixed faults, a counter cleared in the middle, and the interrupt.

    COUNTER_CHANGED follows only the counters enabled in COUNTER_IRQ_ENABLE, IRQ_STATUS shows
    FAULTQ_NONEMPTY whatever IRQ_ENABLE says, and the pin is their masked OR throughout.
    """
    env, desc = await corner_env(dut, 713)
    watch = {"wrong": []}

    async def pin_watch():
        # With IRQ_ENABLE zero the pin must stay low whatever IRQ_STATUS holds
        while True:
            await RisingEdge(dut.clk)
            if watch.get("enable") == 0 and dut.irq.value == 1:
                watch["wrong"].append(env.clock.now)

    cocotb.start_soon(pin_watch())

    async def edge_watch():
        # DESC_ERROR result beats and the write to its counter, sampled at the same edges
        edge = 0
        while True:
            await RisingEdge(dut.clk)
            edge += 1
            if dut.res_valid.value == 1 and int(dut.res_status.value) == DESC_ERROR:
                watch.setdefault("results", []).append(edge)
            if (dut.psel.value == 1 and dut.penable.value == 1 and dut.pready.value == 1 and dut.pwrite.value == 1
                    and int(dut.paddr.value) == err_count(CNT_DESC_ERROR)):
                watch["write"] = edge

    cocotb.start_soon(edge_watch())
    watch["enable"] = 0
    await env.write(REG_COUNTER_IRQ_ENABLE, 1 << CNT_BUS_ERROR)
    fault_va = line_at(desc, 9, 60)
    saved = unmap_page(env, fault_va)
    bad = [line_at(desc, 20, 36), line_at(desc, 44, 38), line_at(desc, 3, 40)]
    fail_line(env, bad[0], RESP_SLVERR)
    fail_line(env, bad[1], RESP_DECERR)
    fail_line(env, bad[2], RESP_SLVERR)
    env.memory.add_error(env.layout.desc_base + 64 * 40, 64, RESP_SLVERR)
    await env.set_counts(90, 1)

    # index errors alone: DESC_ERROR is not enabled, so only FAULTQ_NONEMPTY rises
    env.send_warp(warp(1, [dict(op=SAMPLE_LOD, desc=100 + n, **CENTRE) for n in range(8)]))
    await env.wait_done(20000)
    assert (await irq_matches(env, 0)) == 1, "IRQ_STATUS after index errors with only BUS_ERROR enabled"
    await env.write(REG_IRQ_ENABLE, 2)
    watch["enable"] = None
    assert (await irq_matches(env, 2)) == 1

    # the burst: index errors, table and line bus errors, walks that fault, clean quads
    quads = []
    for n in range(48):
        kind = n % 6
        if kind == 0:
            quads.append(dict(op=SAMPLE_LOD, desc=100 + n, **CENTRE))
        elif kind == 1:
            quads.append(dict(op=SAMPLE_LOD, desc=80 + n % 2, **CENTRE))
        elif kind == 2:
            quads.append(texel_quad(desc, *((20, 36), (44, 38), (3, 40))[(n // 6) % 3]))
        elif kind == 3:
            quads.append(dict(op=SAMPLE_LOD, desc=0, samp=3, **CENTRE))
        else:
            quads.append(ok_quad(desc, n % 8))
    # two warps whose beat 4 faults are cancelled as they park
    faulting = [warp(40 + n, [ok_quad(desc, b) for b in range(4)] + [texel_quad(desc, 9, 60)]
                     + [ok_quad(desc, b) for b in range(5, 8)]) for n in range(2)]
    expected_parks = [parked_record(env, beats[4]) for beats in faulting]
    for n, beats in enumerate(faulting):
        env.scoreboard.cancel(40 + n, 4)
        env.send_warp(beats)
    env.send_quads(quads, first_warp_id=2)

    # DESC_ERROR cleared in the middle of the burst, at a cycle the ports show
    await wait_for(env, lambda: env.scoreboard.by_status[DESC_ERROR] >= 14, "the first index errors of the burst")
    _, error = await env.access(err_count(CNT_DESC_ERROR), write=True, value=0xFFFF)
    access_end = env.clock.now
    assert error == 0
    await wait_parked(env, 2)
    table = await park_table(env)
    for warp_id in (40, 41):
        await command(env, table[warp_id][0], PARK_CANCEL)
    await env.wait_done(40000)
    env.check()
    # The write takes effect in the cycle after its access phase. A result in that cycle is
    # counted after the clear, and so is one in the access phase if that is the cycle of the write.
    write_edge, edges = watch["write"], watch["results"]
    low = sum(1 for edge in edges if edge > write_edge)
    high = sum(1 for edge in edges if edge >= write_edge)
    (desc_errors,) = await counters(env, CNT_DESC_ERROR)
    near = [edge - write_edge for edge in edges if abs(edge - write_edge) <= 4]
    dut._log.info(f"DESC_ERROR cleared by the write ending at {access_end}: reads {desc_errors}, bounds {low} to {high},"
                  f" DESC_ERROR results at {near} cycles from the access phase")

    status = await irq_matches(env, 2)
    assert status == 3, f"IRQ_STATUS {status:#x} after bus errors with BUS_ERROR enabled"
    await env.write(REG_IRQ_CLEAR, 2)
    assert (await irq_matches(env, 2)) == 1
    await env.write(REG_IRQ_ENABLE, 3)
    assert (await irq_matches(env, 3)) == 1
    records = await env.drain_faults()
    expected = [e.record for e in env.scoreboard.records] + env.fill_records() + expected_parks
    compare_by_unit(env, records, expected)
    assert (await irq_matches(env, 3)) == 0
    # the clear of a counter is not an event, and the pin stays low
    await env.write(err_count(CNT_BUS_ERROR), 0)
    assert (await irq_matches(env, 3)) == 0
    env.mmu.pages.update(saved)
    assert not watch["wrong"], f"irq high with IRQ_ENABLE zero at cycles {watch['wrong'][:4]}"

    shown = await counters(env, *range(len(COUNTER_NAMES)))
    values = dict(zip(COUNTER_NAMES, shown))
    dut._log.info(f"counters after the burst {values}, {len(env.walk_faults)} faulting walks")
    assert values["BUS_ERROR"] == 0 and values["XLATE_FAULT"] == len(env.walk_faults)
    assert values["XLATE_FAULT"] >= 1 and values["FAULTQ_OVERFLOW"] == 0
    others = {name: value for name, value in values.items()
              if name not in ("BUS_ERROR", "XLATE_FAULT", "DESC_ERROR") and value}
    assert not others, f"counters without events {others}"
    # DESC_ERROR counts result beats, so the results sent after the write are what it must read
    assert low <= desc_errors <= high, f"DESC_ERROR {desc_errors} after the clear, expected {low} to {high}"


@cocotb.test()
async def test_reset_with_records_and_parks(dut):
    """Reset while the fault queue is full and overflowed and four warps are parked; the traffic after it is clean.

    Every register of the fault path returns to its reset value, and after the tables are set up
    again the same warps sample without a record, and a new fault parks and records as usual.
    """
    env, desc = await corner_env(dut, 714)
    await env.write(REG_IRQ_ENABLE, 3)
    await env.write(REG_COUNTER_IRQ_ENABLE, 0x3FFF)
    fault_va = line_at(desc, 9, 60)
    saved = unmap_page(env, fault_va)
    fail_line(env, line_at(desc, 20, 36))

    def fault_warp(warp_id):
        return warp(warp_id, [ok_quad(desc, n) for n in range(2)] + [texel_quad(desc, 9, 60)]
                    + [ok_quad(desc, n) for n in range(3, 8)])

    for warp_id in range(4):
        env.send_warp(fault_warp(warp_id))
    await wait_parked(env, 4)
    env.send_quads([dict(op=SAMPLE_LOD, desc=1 + n, **CENTRE) for n in range(QUEUE_DEPTH + 8)], first_warp_id=8)
    env.send_warp(warp(30, [texel_quad(desc, 20, 36)] * 8))
    await wait_for(env, lambda: env.scoreboard.by_status[DESC_ERROR] >= QUEUE_DEPTH, "a full fault queue")
    # a bus error fill on its way when the reset comes
    env.send_warp(warp(31, [texel_quad(desc, 3, 40)]))
    await ClockCycles(dut.clk, 10)
    status = await env.read(REG_FAULTQ_STATUS)
    assert status == QUEUE_DEPTH | OVERFLOW, f"FAULTQ_STATUS {status:#x} before the reset"
    assert (await env.read(REG_PARK_VALID)) == 0xF

    await env.reset()
    await ClockCycles(dut.clk, 40)
    values = {
        "FAULTQ_STATUS": await env.read(REG_FAULTQ_STATUS),
        "PARK_VALID": await env.read(REG_PARK_VALID),
        "IRQ_STATUS": await env.read(REG_IRQ_STATUS),
        "IRQ_ENABLE": await env.read(REG_IRQ_ENABLE),
        "COUNTER_IRQ_ENABLE": await env.read(REG_COUNTER_IRQ_ENABLE),
        "HEAD0": await env.read(REG_FAULTQ_HEAD0),
        "HEAD1": await env.read(REG_FAULTQ_HEAD1),
        "HEAD2": await env.read(REG_FAULTQ_HEAD2),
        "INVALIDATE": await env.read(REG_INVALIDATE),
        "CTRL": await env.read(REG_CTRL),
        "DESC_COUNT": await env.read(REG_DESC_COUNT),
    }
    for slot in range(PARK_SLOTS):
        info = await env.read(park_info(slot))
        if info >> 31:
            values[f"PARK_INFO{slot}"] = info
    for index, name in enumerate(COUNTER_NAMES):
        values[name] = await env.read(err_count(index))
    wrong = {name: hex(value) for name, value in values.items() if value}
    assert not wrong, f"nonzero after reset: {wrong}"
    assert (await env.read(REG_STATUS)) == 1, "STATUS is not IDLE alone after reset"
    assert dut.irq.value == 0

    # clean traffic on the same warp ids, pages mapped and errors gone
    env.mmu.pages.update(saved)
    env.memory.clear_errors()
    env.walk_faults.clear()
    first_after = len(env.monitor.results)
    await env.start_tables()
    await env.set_counts(1, 1)
    for warp_id in range(4):
        env.send_warp(fault_warp(warp_id))
    env.send_warp(warp(30, [texel_quad(desc, 20, 36)] * 8))
    await env.wait_done(20000)
    env.check()
    assert (await env.read(REG_FAULTQ_STATUS)) == 0, "clean traffic after reset made records"
    after = env.monitor.results[first_after:]
    assert len(after) == 40 and all(r.status == OK for r in after), "clean traffic after reset returned an error"

    # a new fault parks in a free slot and records as usual
    # the line is resident and its page in the TLB since the clean traffic, so both are invalidated
    saved = unmap_page(env, fault_va)
    await env.invalidate(INVALIDATE_TEXEL_CACHE | INVALIDATE_TLB)
    beats = fault_warp(5)
    expected = [parked_record(env, beats[2])]
    env.send_warp(beats)
    valid = await wait_parked(env, 1)
    records = await env.drain_faults()
    compare_by_unit(env, records, expected)
    assert records[0].park_slot == (valid & -valid).bit_length() - 1
    env.mmu.pages.update(saved)
    await command(env, records[0].park_slot, 1)
    await env.wait_done(20000)
    env.check()
    assert (await env.read(REG_PARK_VALID)) == 0
    (xlate, bus) = await counters(env, CNT_XLATE_FAULT, CNT_BUS_ERROR)
    assert (xlate, bus) == (len(env.walk_faults), 0), f"XLATE_FAULT {xlate}, BUS_ERROR {bus} after the reset"


@cocotb.test()
async def test_fill_records_in_arrival_order(dut):
    """Eight failing fills whose last beats interleave on the R channel record in the order those beats arrived.

    A LINE_BUS record is made when the fill's second beat arrives, and the records of one unit
    enter the queue in the order the unit found the errors.
    """
    env, desc = await corner_env(dut, 715, jitter=8)
    points = [(8 * column + 2, 36 + 4 * (column % 2)) for column in range(8)]
    for number, point in enumerate(points):
        fail_line(env, line_at(desc, *point), RESP_SLVERR if number % 2 else RESP_DECERR)
    # an ERROR line is filled again by its next lookup, so every round makes eight new records
    rounds = 6
    for number in range(rounds):
        env.send_warp(warp(12 + number, [texel_quad(desc, *point) for point in points]))
        await env.wait_done(20000)
    env.check()
    failed = env.memory.failed_bursts(line_fills=True)
    cycles = [cycle for cycle, _, _ in failed]
    dut._log.info(f"failing fills (cycle, ARID, PA) {[(c, hex(i), hex(a)) for c, i, a in failed]}")
    assert len(failed) == 8 * rounds, f"{len(failed)} failing fills for eight lines in {rounds} rounds"
    assert any(b - a == 1 for a, b in zip(cycles, cycles[1:])), "no two fills ended on consecutive cycles"
    records = await env.drain_faults()
    compare_by_unit(env, records, env.fill_records(), ordered=("fill",))
