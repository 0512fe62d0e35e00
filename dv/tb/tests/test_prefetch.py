"""Descriptor prefetch against the descriptor invalidate and against failed fetches."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.texture import RGBA8, Descriptor, Sampler
from model.tmu import DESC_ERROR, FAULT_XLATE, XLATE_FAULT
from tmu_env.env import (
    CNT_BUS_ERROR,
    CNT_DESC_ERROR,
    CNT_XLATE_FAULT,
    REG_INVALIDATE,
    REG_PARK_CMD,
    REG_PARK_VALID,
    err_count,
    start_env,
)
from tmu_env.inject import TIMING, spread_quad, texel_quad
from tmu_env.memory import RESP_DECERR
from tmu_env.stimulus import warp

INVALIDATE_DESC_CACHE = 2
PARK_CANCEL = 2
BLOCK = 64


def desc_block(env, index):
    return (env.layout.desc_base + 32 * index) & ~(BLOCK - 1)


def table_ars(env, block, start=0, end=None):
    """(AR cycle, completion cycle, response) of every single-beat burst to the block."""
    out = []
    for cycle, arid, addr, beats in env.memory.ar_log:
        if addr != block or beats != 1 or cycle < start or (end is not None and cycle >= end):
            continue
        done = [(end_cycle, resp) for end_cycle, done_id, done_addr, resp in env.memory.completed
                if done_id == arid and done_addr == addr and end_cycle > cycle]
        out.append((cycle,) + (min(done) if done else (None, None)))
    return out


def serve_old_data(env, block, old):
    """Bursts to the block that are outstanding now return old, the data the L2 held when it took their AR.

    The L2 model reads its memory when it drives a beat, so a rewrite of the table
    would otherwise reach a fetch that was already on its way.
    """
    # The bursts themselves are kept, because an id() can be reused once a burst is freed
    stale = [burst for burst in env.memory.pending if burst.addr == block]
    drive = env.memory._drive_beat
    value = int.from_bytes(old, "little")

    def drive_old(burst):
        drive(burst)
        if any(burst is item for item in stale):
            env.dut.m_axi_rdata.value = value

    env.memory._drive_beat = drive_old
    return len(stale)


async def invalidate_done(env, bits, limit=5000):
    for _ in range(limit):
        if not (await env.read(REG_INVALIDATE)) & bits:
            return env.clock.now
    raise AssertionError(f"INVALIDATE {bits:#x} still busy after {limit} reads")


@cocotb.test()
async def test_rewrite_during_prefetch(dut):
    """A descriptor is rewritten and the descriptor cache invalidated while its prefetch is in flight."""
    first = Descriptor(fmt=RGBA8, width=32, height=32)
    old = Descriptor(fmt=RGBA8, width=32, height=32)
    env = await start_env(dut, [first, first, old], [Sampler(mag_linear=1, min_linear=1)], seed=601, **TIMING)
    new = env.layout.place_texture(Descriptor(fmt=RGBA8, width=32, height=32))
    block = desc_block(env, 2)
    hits = [spread_quad(first, 2 * n, 4 + n) for n in range(8)]
    later = [spread_quad(old, 3 * n + 1, 2 * n + 3) | dict(desc=2) for n in range(8)]

    # the lines, tables and pages of the holding warp are brought in first
    env.send_warp(warp(5, hits))
    await env.wait_done(20000)

    # both warps carry id 5, so the second issues only after the first has returned beat 7
    holding = warp(5, hits)
    rewritten = warp(5, later)
    env.send_warp(holding)
    env.send_warp(rewritten)
    prefetch = None
    while prefetch is None:
        await RisingEdge(dut.clk)
        done = [beat.result.cycle for beat in holding if getattr(beat, "result", None) is not None]
        assert len(done) < 8, "the first warp returned before any fetch of the second warp's descriptor went out"
        fetches = table_ars(env, block)
        if fetches:
            prefetch = fetches[0]
    old_bytes = bytes(env.memory.read(block, BLOCK))
    env.layout.write_descriptor(2, new)
    stale = serve_old_data(env, block, old_bytes)
    await env.write(REG_INVALIDATE, INVALIDATE_DESC_CACHE)
    written = env.clock.now
    complete = await invalidate_done(env, INVALIDATE_DESC_CACHE)
    await env.wait_done(20000)
    env.check()

    fetch = table_ars(env, block, prefetch[0], prefetch[0] + 1)[0]
    last_hold = max(beat.result.cycle for beat in holding)
    dut._log.info(
        f"fetch of the descriptor block AR {fetch[0]} data {fetch[1]}, {stale} burst(s) served the old descriptor,"
        f" invalidate written {written} complete by {complete}, first warp done {last_hold},"
        f" fetches of the block {table_ars(env, block)}"
    )
    assert fetch[1] is not None and fetch[1] > written, f"the fetch {fetch} was not in flight at the invalidate ({written})"
    assert last_hold > written + 1, f"the second warp may have issued before the invalidate ({last_hold}, {written})"

    # later warps on the rewritten descriptor sample the new texture
    for warp_id in (6, 7):
        env.send_warp(warp(warp_id, [spread_quad(new, 5 * n + 2, 3 * n + 1) | dict(desc=2) for n in range(8)]))
    await env.wait_done(20000)
    env.check()


def unmap_lower_half(env, desc):
    """Unmaps the 4 KiB pages that hold only rows 32 and up of a 64x64 RGBA8 texture."""
    first = (desc.base + 8192 + 4095) // 4096 * 4096
    for vpn in range(first >> 12, (desc.base + 16384 - 1) // 4096 + 1):
        env.mmu.pages.pop(vpn, None)


async def wait_parked(env, limit=2000):
    for _ in range(limit):
        valid = await env.read(REG_PARK_VALID)
        if valid:
            return valid.bit_length() - 1
    raise AssertionError("the warp was never parked")


@cocotb.test()
async def test_failed_prefetch_records(dut):
    """DECERR on descriptors used by a parked and cancelled warp, by masked beats and by an ordinary warp."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc] * 8, [Sampler()], seed=602)
    # descriptor 2 is used by active beats, 4 only by masked beats and 6 only by beats after the cancel
    failing = {index: desc_block(env, index) for index in (2, 4, 6)}
    for block in failing.values():
        env.memory.add_error(block, BLOCK, RESP_DECERR)

    env.send_warp(warp(8, [texel_quad(desc, 3 + 4 * n, 2 + n % 4) for n in range(8)]))
    await env.wait_done(20000)
    unmap_lower_half(env, desc)

    cancelled = warp(9, [
        texel_quad(desc, 5, 60),
        texel_quad(desc, 6, 6) | dict(desc=2),
        texel_quad(desc, 6, 6, mask=0) | dict(desc=4),
        texel_quad(desc, 7, 7) | dict(desc=2),
        texel_quad(desc, 7, 7, mask=0) | dict(desc=4),
        texel_quad(desc, 8, 8) | dict(desc=6),
        texel_quad(desc, 9, 9) | dict(desc=6),
        texel_quad(desc, 10, 10) | dict(desc=6),
    ])
    xlate_record = env.model.predict(cancelled[0]).record
    env.driver.blocked |= {(9, n) for n in range(1, 8)}
    env.send_warp(cancelled)
    slot = await wait_parked(env)
    parked = env.clock.now

    # beats 1 to 4 arrive while the warp is parked and not cancelled
    env.driver.blocked -= {(9, n) for n in range(1, 5)}
    await ClockCycles(dut.clk, 300)
    env.scoreboard.cancel(9, 0)
    await env.write(REG_PARK_CMD, slot | (PARK_CANCEL << 4))
    cancel = env.clock.now
    await ClockCycles(dut.clk, 100)
    assert not await env.read(REG_PARK_VALID), "the cancel was not carried out"
    env.driver.blocked.clear()
    await env.wait_done(20000)
    env.check()

    ordinary = warp(10, [
        texel_quad(desc, 6, 6) | dict(desc=2),
        texel_quad(desc, 6, 6, mask=0) | dict(desc=2),
        texel_quad(desc, 12, 3),
        texel_quad(desc, 7, 7) | dict(desc=2),
        texel_quad(desc, 7, 7, mask=0) | dict(desc=4),
        texel_quad(desc, 8, 8) | dict(desc=2),
        texel_quad(desc, 9, 9, mask=0x5) | dict(desc=2),
        texel_quad(desc, 10, 10) | dict(desc=2),
    ])
    env.send_warp(ordinary)
    await env.wait_done(20000)
    env.check()

    records = await env.drain_faults()
    expected = [entry.record for entry in env.scoreboard.records]
    held = table_ars(env, failing[2], parked, cancel)
    dut._log.info(
        f"records {records}; fetches of descriptor 2 while parked {held}, in all {table_ars(env, failing[2])},"
        f" of descriptor 4 {table_ars(env, failing[4])}, of descriptor 6 {table_ars(env, failing[6])}"
    )
    assert records, "no fault record"
    head = records[0]
    assert (head.type, head.parked, head.beat, head.warp_id) == (FAULT_XLATE, 1, 0, 9), f"parked record {head}"
    assert head.address == xlate_record.address, f"parked record {head}, line VA {xlate_record.address:#x}"
    env.compare_records(records[1:], expected)
    assert held and all(resp == RESP_DECERR for _, _, resp in held), f"no failed prefetch while the warp was parked: {held}"
    assert not table_ars(env, failing[4]), "a descriptor used only by masked beats was fetched"
    assert not table_ars(env, failing[6]), "a descriptor used only by beats of a cancelled warp was fetched"

    bus, desc_errors, xlate = [await env.read(err_count(n)) for n in (CNT_BUS_ERROR, CNT_DESC_ERROR, CNT_XLATE_FAULT)]
    failed = env.memory.failed_bursts(line_fills=False)
    results = env.scoreboard.by_status[DESC_ERROR]
    dut._log.info(f"BUS_ERROR {bus}, DESC_ERROR {desc_errors}, XLATE_FAULT {xlate}, {len(failed)} failed table fetches")
    assert results == 5 and desc_errors == results, f"DESC_ERROR counter {desc_errors}, {results} DESC_ERROR results"
    assert bus == len(failed), f"BUS_ERROR counter {bus}, {len(failed)} failed table fetches at the port"
    assert env.scoreboard.by_status[XLATE_FAULT] == 8, "the cancelled warp did not return eight XLATE_FAULT beats"
