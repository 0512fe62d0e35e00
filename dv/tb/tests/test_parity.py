"""Tag, state, footprint FIFO, request RAM and reference-count errors."""
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_LOD
from model.texture import MIP_LINEAR, RGBA8, Descriptor, Sampler
from model.tmu import DATA_ERROR, FAULT_DATA, Prediction, Record
from tmu_env.env import REG_CTRL, start_env
from tmu_env.error_counts import check_error_counters
from tmu_env.inject import (
    CNT_FIFO_DBE,
    CNT_META_ERROR,
    CNT_REFETCH,
    CNT_REQ_DBE,
    CNT_STATE_PARITY,
    CNT_TAG_PARITY,
    TIMING,
    Line,
    RamWatch,
    count_snapshot,
    counters,
    flip,
    flip_count,
    handle_int,
    flip_state_parity,
    flip_tag_parity,
    lines_held_by,
    run_warp,
    spread_quad,
    texel_quad,
)
from tmu_env.stimulus import warp

INV_TEXEL_CACHE = 1
INV_TLB = 4
NULL = dict(op=SAMPLE_LOD, mask=0)
# descriptor 2 names texture 0 again, so that records show a descriptor index other than zero
ALIAS = 2


async def two_textures(dut, seed, **options):
    """Texture 0 for the quads under test, texture 1 for the quads that hold the FIFO head."""
    textures = [Descriptor(fmt=RGBA8, width=64, height=64, levels=3), Descriptor(fmt=RGBA8, width=128, height=128)]
    samplers = [Sampler(), Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR)]
    settings = dict(TIMING)
    settings.update(options)
    env = await start_env(dut, textures + [textures[0]], samplers, seed=seed, **settings)
    return env, textures


class Blocker:
    """Quads on lines of texture 1 not read before, each of which holds the FIFO head for one fill."""

    def __init__(self, desc):
        self.desc = desc
        self.next = 0

    def quad(self):
        tile = self.next
        self.next += 1
        x, y = 8 * (tile % 16) + 2, 4 * (tile // 16) + 1
        return texel_quad(self.desc, x, y) | dict(desc=1)

    def warp(self, warp_id):
        return warp(warp_id, [self.quad()])


async def held_line(env, blocker, warp_id, beats):
    """Sends a blocking warp, then beats, and returns the single tag line the beats hold."""
    blocking = blocker.warp(warp_id)
    env.send_warp(blocking)
    assert await lines_held_by(env, None), "the blocking quad holds no line"
    held = await lines_held_by(env, beats)
    assert len(held) == 1, f"the quads hold {held}, expected one line"
    return held[0]


def ar_to(env, pa, start, arid=None):
    return [entry for entry in env.memory.ar_log[start:] if entry[2] == pa and (arid is None or entry[1] == arid)]


@cocotb.test()
async def test_state_parity_at_head(dut):
    """A READY line's state parity flips while its quad waits for the FIFO head: refetch, OK result."""
    env, (desc, other) = await two_textures(dut, 301)
    blocker = Blocker(other)
    await run_warp(env, warp(1, [texel_quad(desc, 9, 9)] * 8))
    line = Line(env, warp(0, [texel_quad(desc, 9, 9)])[0])
    ars = len(env.memory.ar_log)
    bank, index = await held_line(env, blocker, 2, warp(3, [texel_quad(desc, 9, 9)] * 8))
    flip_state_parity(dut, bank, index)
    await env.wait_done(20000)
    env.check()
    dut._log.info(f"tag line {bank}/{index}, AR {ar_to(env, line.pa, ars)}")
    # the head check fails once, and the refetch rewrites the state and its parity
    await check_error_counters(env, {CNT_STATE_PARITY: 1, CNT_REFETCH: 1}, "state parity at the head:")
    assert ar_to(env, line.pa, ars), "the line was not fetched again"


@cocotb.test()
async def test_state_parity_fill_in_flight(dut):
    """The state parity of a line whose fill is in flight flips: OK result, STATE_PARITY counted."""
    env, (desc, other) = await two_textures(dut, 302)
    await run_warp(env, warp(1, [texel_quad(desc, 1, 1)]))
    beats = warp(2, [texel_quad(desc, 41, 21)] * 8)
    line = Line(env, beats[0])
    held = await lines_held_by(env, beats)
    assert len(held) == 1, f"held lines {held}"
    assert not [entry for entry in env.memory.completed if entry[2] == line.pa], "the fill is no longer in flight"
    flip_state_parity(dut, *held[0])
    await env.wait_done(20000)
    env.check()
    state, refetch = await counters(env, CNT_STATE_PARITY, CNT_REFETCH)
    dut._log.info(f"tag line {held[0]}, STATE_PARITY {state}, REFETCH {refetch}")
    assert state >= 1, "STATE_PARITY not counted"


@cocotb.test()
async def test_state_parity_reused_slot(dut):
    """A slot reused for a line whose walk is still pending gets a state parity flip: never the old line's data."""
    env, (desc, other) = await two_textures(dut, 303)
    # fill every slot with a line of texture 1, then drop them all
    quads = []
    for tile in range(256):
        x, y = 8 * (tile % 16) + 1, 4 * (tile // 16) + 2
        quads.append(texel_quad(other, x, y) | dict(desc=1))
    for start in range(0, 256, 8):
        env.send_warp(warp(start // 8, quads[start : start + 8]))
    await env.wait_done(100000)
    env.check()
    await env.invalidate(INV_TEXEL_CACHE | INV_TLB)
    env.mmu.latency = 600
    cases = []
    for number, (x, y) in enumerate([(5, 3), (29, 22), (50, 47), (12, 60)]):
        # two cases can share a page, so every case starts with its walk still to come
        await env.invalidate(INV_TLB)
        beats = warp(40 + number, [texel_quad(desc, x, y)] * 8)
        line = Line(env, beats[0])
        held = await lines_held_by(env, beats)
        assert len(held) == 1, f"held lines {held}"
        assert not ar_to(env, line.pa, 0), "the line's fill went out before its state parity was flipped"
        dut._log.info(f"line {line.va:#x} in tag line {held[0]}, walks pending {[hex(w.vpn) for w in env.mmu.pending]}")
        flip_state_parity(dut, *held[0])
        cases.append(held[0])
        await env.wait_done(20000)
    env.check()
    state, refetch = await counters(env, CNT_STATE_PARITY, CNT_REFETCH)
    dut._log.info(f"tag lines {cases}, STATE_PARITY {state}, REFETCH {refetch}")
    assert state >= 1, "STATE_PARITY not counted"


@cocotb.test()
async def test_tag_parity(dut):
    """A tag parity error on a resident line forces a miss in another way: new fill, OK results."""
    env, (desc, other) = await two_textures(dut, 304)
    blocker = Blocker(other)
    await run_warp(env, warp(1, [texel_quad(desc, 17, 13)] * 8))
    line = Line(env, warp(0, [texel_quad(desc, 17, 13)])[0])
    bank, index = await held_line(env, blocker, 2, warp(3, [texel_quad(desc, 17, 13)] * 8))
    ars = len(env.memory.ar_log)
    flip_tag_parity(dut, bank, index)
    await env.wait_done(20000)
    await run_warp(env, warp(4, [texel_quad(desc, 17, 13)] * 8))
    env.check()
    (tag,) = await counters(env, CNT_TAG_PARITY)
    fills = ar_to(env, line.pa, ars)
    dut._log.info(f"tag line {bank}/{index}, TAG_PARITY {tag}, fills of the line {fills}")
    assert tag >= 1, "TAG_PARITY not counted"
    assert fills, "no forced miss: the line was not fetched again"


def trilinear_quad(desc, x, y):
    """Lanes in four tiles of level 0, blended with level 1 at fraction 128."""
    s = [(x + dx) / desc.width for dx in (0, 8, 0, 8)]
    t = [(y + dy) / desc.height for dy in (0, 0, 4, 4)]
    return dict(op=SAMPLE_LOD, samp=1, s=s, t=t, lod=[0.5] * 4)


async def payload_error(dut, seed, position, ram_name, bits, expect_error, every_entry=False):
    """Corrupts one footprint FIFO entry of a trilinear quad while the FIFO head is held."""
    env, (desc, other) = await two_textures(dut, seed)
    blocker = Blocker(other)
    reset_counts = count_snapshot(dut)
    await run_warp(env, warp(1, [trilinear_quad(desc, 40.5, 50.5) | dict(desc=ALIAS), blocker.quad()]))
    ram = getattr(dut.u_fpfifo, ram_name)
    # three warps of misses ahead keep the quad's entries in the RAM, behind the FIFO's output buffer
    for number in range(3):
        env.send_warp(warp(20 + number, [blocker.quad() for _ in range(8)]))
    assert await lines_held_by(env, None, settle=20), "the blocking quads hold no line"
    watch = RamWatch(dut, ram)
    task = watch.start(env.clock)
    quad = trilinear_quad(desc, 20.5, 9.5) | dict(desc=ALIAS)
    quads = [quad] + [NULL] * 7 if position == "first" else [NULL] * 7 + [quad]
    beats = warp(3, quads)
    number = 0 if position == "first" else 7
    env.send_warp(beats)
    while beats[-1].accepted_cycle < 0:
        await RisingEdge(dut.clk)
    quiet = 0
    for _ in range(2000):
        count = len(watch.changes)
        await RisingEdge(dut.clk)
        quiet = quiet + 1 if len(watch.changes) == count and count else 0
        if quiet >= 40:
            break
    watch.stop()
    await task
    order = watch.written()
    assert order, "no footprint FIFO entry was written"
    index = order[0] if position == "first" else order[-1]
    for target in order if every_entry else [index]:
        flip(ram.mem[target], bits, "fifo_dbe" if len(bits) == 2 else None)
    if expect_error:
        record = Record(FAULT_DATA, DATA_ERROR, number, 3, 0, ALIAS)
        env.scoreboard.expect(3, number, Prediction(DATA_ERROR, 0, record))
    await env.wait_done(20000)
    env.check()
    # normal traffic on the same lines and set afterwards
    rng = random.Random(seed)
    for round_ in range(8):
        quads = [trilinear_quad(desc, 20.5 + rng.uniform(-2, 2), 9.5 + rng.uniform(-2, 2)) for _ in range(8)]
        env.send_warp(warp(10 + round_, quads))
    await env.wait_done(40000)
    env.check()
    records = await env.drain_faults()
    env.compare_records(records)
    (fifo,) = await counters(env, CNT_FIFO_DBE)
    leaked = [key for key, value in count_snapshot(dut).items() if value != reset_counts[key]]
    dut._log.info(f"entries written {order}, corrupted {index}, FIFO_DBE {fifo}, lines still counted {leaked}")
    assert fifo >= 1, "FIFO_DBE not counted"
    if not every_entry:
        # one corrupted payload word retires with one entry
        await check_error_counters(env, {CNT_FIFO_DBE: 1}, "footprint FIFO payload error:")
    assert not leaked, f"reference counts not back to zero after the traffic: {leaked[:8]}"


@cocotb.test()
async def test_fifo_payload_first_pass(dut):
    """A payload double-bit error in the first pass of a trilinear quad: one DATA_ERROR result, no leaked lines."""
    await payload_error(dut, 305, "first", "u_payload_ram", [0, 1], True)


@cocotb.test()
async def test_fifo_payload_last_pass(dut):
    """A payload double-bit error in the last pass of a trilinear quad: one DATA_ERROR result, no leaked lines."""
    await payload_error(dut, 306, "last", "u_payload_ram", [0, 1], True)


@cocotb.test()
async def test_fifo_side_one_copy(dut):
    """Two flipped bits in one copy of the side-array words of a warp are repaired from the other copy."""
    await payload_error(dut, 307, "first", "u_side_ram", [0, 1], False, every_entry=True)


async def request_ram_entries(env, beats):
    """Accepts a warp with issue stopped and returns the request RAM word of each beat."""
    dut = env.dut
    rams = [dut.u_fe.u_reqram.g_bank[bank].u_ram for bank in range(2)]
    watches = [RamWatch(dut, ram) for ram in rams]
    tasks = [w.start(env.clock) for w in watches]
    env.send_warp(beats)
    while beats[-1].accepted_cycle < 0:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 10)
    for w, task in zip(watches, tasks):
        w.stop()
        await task
    changes = sorted((cycle, bank, index) for bank, w in enumerate(watches) for cycle, index in w.changes)
    entries = []
    for _, bank, index in changes:
        if (bank, index) not in entries:
            entries.append((bank, index))
    assert len(entries) == 8, f"{len(entries)} request RAM words written for eight beats: {changes}"
    return [rams[bank].mem[index] for bank, index in entries]


@cocotb.test()
async def test_request_ram_errors(dut):
    """A double-bit error in a stored beat returns DATA_ERROR with a FAULT_DATA record, a single-bit error is corrected."""
    env, (desc, other) = await two_textures(dut, 308)
    await run_warp(env, warp(1, [spread_quad(desc, 2 * n, 6) for n in range(8)]))
    await env.write(REG_CTRL, 0)
    beats = warp(5, [spread_quad(desc, 4 * n, 10) | dict(desc=ALIAS) for n in range(8)])
    words = await request_ram_entries(env, beats)
    flip(words[3], [0, 1], "req_dbe")
    flip(words[5], [2])
    # a beat lost in the request RAM has no descriptor index, so its record carries zero
    env.scoreboard.expect(5, 3, Prediction(DATA_ERROR, 0, Record(FAULT_DATA, DATA_ERROR, 3, 5, 0, 0)))
    await env.write(REG_CTRL, 1)
    await env.wait_done(20000)
    env.check()
    records = await env.drain_faults()
    env.compare_records(records)
    # the single-bit error is corrected and not counted
    await check_error_counters(env, {CNT_REQ_DBE: 1}, "request RAM errors:")


@cocotb.test()
async def test_reference_count_errors(dut):
    """A single-bit count error is corrected; a double-bit one locks the line, which still reads correctly."""
    env, (desc, other) = await two_textures(dut, 309)
    blocker = Blocker(other)
    reset_counts = count_snapshot(dut)
    await run_warp(env, warp(1, [texel_quad(desc, 30, 30)] * 8))
    line = Line(env, warp(0, [texel_quad(desc, 30, 30)])[0])
    bank, index = await held_line(env, blocker, 2, warp(3, [texel_quad(desc, 30, 30)] * 8))
    flip_count(dut, bank, index, [1])
    await env.wait_done(20000)
    env.check()
    leaked = [key for key, value in count_snapshot(dut).items() if value != reset_counts[key]]
    assert not leaked, f"count not back to zero after a corrected error: {leaked}"
    (meta,) = await counters(env, CNT_META_ERROR)
    assert meta == 0, f"META_ERROR {meta} for a single-bit error"
    held = await held_line(env, blocker, 4, warp(5, [texel_quad(desc, 30, 30)] * 8))
    flip_count(dut, *held, [0, 1])
    await env.wait_done(20000)
    ars = len(env.memory.ar_log)
    # the locked line keeps its data and is not fetched again
    await run_warp(env, warp(6, [texel_quad(desc, 30, 30)] * 8))
    env.check()
    (meta,) = await counters(env, CNT_META_ERROR)
    assert meta >= 1, "META_ERROR not counted"
    assert not ar_to(env, line.pa, ars), "the locked line was fetched again"
    await env.invalidate(INV_TEXEL_CACHE)
    await run_warp(env, warp(7, [texel_quad(desc, 30, 30)] * 8 ))
    env.check()
    # one line first found uncorrectable before the clear point, none after it
    await check_error_counters(env, {CNT_META_ERROR: 1}, "reference count errors:")


@cocotb.test()
async def test_miss_entry_double_bit(dut):
    """An uncorrectable miss entry drops its fill: DATA_ERROR and a FAULT_DATA record for the quad, META_ERROR counted."""
    env, (desc, other) = await two_textures(dut, 310)
    await run_warp(env, warp(1, [texel_quad(desc, 1, 1)]))
    beats = warp(2, [texel_quad(desc, 45, 37)])
    line = Line(env, beats[0])
    ars = len(env.memory.ar_log)
    env.send_warp(beats)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        fills = ar_to(env, line.pa, ars)
        if fills:
            break
    else:
        raise AssertionError("no fill for the line")
    entry = fills[0][1]
    # After the AR the R beats take the slot from the entry's protected copy, not from its word
    word = dut.u_miss.entry_ref_q[entry]
    await ClockCycles(dut.clk, 50)
    flip(word, [0, 1], "miss_entry_error")
    await ClockCycles(dut.clk, env.memory.latency - 60)
    dut._log.info(f"miss entry {entry} holds {handle_int(word):018x} just before the fill data arrives")
    record = Record(FAULT_DATA, DATA_ERROR, 0, 2, line.va, 0)
    env.scoreboard.expect(2, 0, Prediction(DATA_ERROR, 0, record))
    await env.wait_done(20000)
    env.check()
    records = await env.drain_faults()
    env.compare_records(records)
    (meta,) = await counters(env, CNT_META_ERROR)
    dut._log.info(f"miss entry {entry}, META_ERROR {meta}")
    assert meta >= 1, "META_ERROR not counted"
    # the line is ERROR now; a later lookup allocates another way and fills it again
    await run_warp(env, warp(3, [texel_quad(desc, 45, 37)] * 8))
    env.check()
    # the uncorrectable entry counts once, and its dropped fill counts no BUS_ERROR
    await check_error_counters(env, {CNT_META_ERROR: 1}, "miss entry error:")
