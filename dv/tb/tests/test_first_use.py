"""First use after reset of every warp slot, fill, walk, park slot, queue entry, table cache entry and register."""
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from model.sample import SAMPLE, SAMPLE_BIAS, SAMPLE_GRAD, SAMPLE_LOD
from model.texture import MIP_LINEAR, RGB10A2, RGBA8, RGBA16F, Descriptor, Sampler, element_address
from model.tmu import BUS_ERROR, DESC_ERROR, FAULT_LINE_BUS, XLATE_FAULT, Record
from test_fault_corners import (
    compare_by_unit,
    line_at,
    ok_quad,
    park_table,
    parked_record,
    unmap_page,
    wait_for,
    wait_parked,
)
from test_ordering import distinct_line_quads
from test_refetch import SETTLE, Blocker, block_head, wait_completed
from test_smoke import check_credit_window
from test_spec_registers import MAPPED
from tmu_env.env import (
    CNT_BUS_ERROR,
    CNT_DESC_ERROR,
    CNT_FAULTQ_OVERFLOW,
    CNT_XLATE_FAULT,
    ID_VALUE,
    REG_CTRL,
    REG_FAULTQ_POP,
    REG_FAULTQ_STATUS,
    REG_ID,
    REG_INVALIDATE,
    REG_IRQ_STATUS,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_PERF_CYCLES,
    REG_PERF_HITS,
    REG_PERF_MISSES,
    REG_PERF_QUADS,
    REG_PERF_RBEATS,
    REG_STATUS,
    build_test,
    park_info,
    power_up,
    start_env,
)
from tmu_env.error_counts import check_error_counters
from tmu_env.inject import (
    ALL_WORDS,
    CNT_DATA_DBE,
    CNT_REFETCH,
    CNT_STATE_PARITY,
    REFETCH_ID,
    DataStore,
    Line,
    flip_state_parity,
    lines_held_by,
    texel_quad,
)
from tmu_env.memory import RESP_OKAY, RESP_SLVERR
from tmu_env.mmu import PAGE_4K, PAGE_64K
from tmu_env.shader import WARP_SLOTS
from tmu_env.stimulus import ALL_OPS, beat, random_quad, warp
from tmu_env.tiles import set_of, tile_va, tiles_in_set

LINE_FILL_IDS = 128
WALK_IDS = 8
CACHE_LINES = 256
FILL_LINES = 192
WAYS = 16
SETS_PER_BANK = 4
TLB_ENTRIES = 32
PARK_SLOTS = 16
QUEUE_DEPTH = 64
OVERFLOW = 1 << 8
PARK_REPLAY = 1
PARK_CANCEL = 2
INV_TEXEL_CACHE = 1
INV_DESC_CACHE = 2
INV_TLB = 4
STATUS_IDLE = 1
RESERVED_OP = 5
HELD = 10**6
DESC_ENTRIES = 64
SAMP_ENTRIES = 64
TABLE_BLOCK = 64
DESC_FETCH_IDS = range(0xC0, 0xD0)
SAMP_FETCH_IDS = range(0xD0, 0xE0)
# addresses next to mapped ones, and the words PARK_INFO leaves out of each slot
UNMAPPED = [0x00C, 0x01C, 0x02C, 0x034, 0x04C, 0x064, 0x07C, 0x088, 0x0FC, 0x238, 0x27C, 0x284, 0x2FC, 0x314,
            0x800, 0xFFC] + [0x10C + 16 * k for k in range(PARK_SLOTS)]


def run_seed(base):
    """The environment seed: the run's seed moves textures within their pages and changes the port timing."""
    return base + 1009 * int(cocotb.RANDOM_SEED)


# Environment

class Marks:
    """Positions in the environment's logs at a reset, so that checks count only what came after it."""

    def __init__(self, env):
        self.env = env
        self.cycle = env.clock.now
        self.records = len(env.scoreboard.records)
        self.results = len(env.monitor.results)
        self.ars = len(env.memory.ar_log)
        self.walks = len(env.mmu.walk_log)
        self.faults = len(env.walk_faults)
        self.rbeats = env.memory.r_beats

    def results_since(self):
        return self.env.monitor.results[self.results :]

    def expected_records(self):
        return [e.record for e in self.env.scoreboard.records[self.records :]]

    def failed_bursts(self, line_fills=None):
        return [
            (cycle, arid, addr)
            for cycle, arid, addr, resp in self.env.memory.completed
            if cycle > self.cycle and resp != RESP_OKAY and (line_fills is None or (arid <= REFETCH_ID) == line_fills)
        ]

    def fill_records(self):
        return [Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, self.env.line_va(addr), 0)
                for _, _, addr in self.failed_bursts(line_fills=True)]

    def refetches(self):
        return [(cycle, addr) for cycle, arid, addr, _ in self.env.memory.ar_log[self.ars :] if arid == REFETCH_ID]

    def walk_faults(self):
        return len(self.env.walk_faults) - self.faults

    def walked_pages(self):
        return [vpn for _, _, vpn in self.env.mmu.walk_log[self.walks :]]


def watch_walk_faults(env):
    env.walk_faults = []
    env.mmu.listeners.append(lambda walk, fault: env.walk_faults.append(walk.vpn) if fault else None)


async def fresh_env(dut, base, **options):
    """An environment after its first reset, with the table bases written and CTRL.ENABLE set."""
    settings = dict(watchdog_cycles=30000)
    settings.update(options)
    seed = run_seed(base)
    dut._log.info(f"environment seed {seed}")
    env = await start_env(dut, seed=seed, **settings)
    watch_walk_faults(env)
    return env, random.Random(seed)


async def power_on(dut, base, on_release=None, **options):
    """An environment after its first reset, with nothing written, and on_release run as in env.reset."""
    settings = dict(watchdog_cycles=30000)
    settings.update(options)
    seed = run_seed(base)
    dut._log.info(f"environment seed {seed}")
    env = build_test(dut, seed=seed, **settings).env
    await power_up(dut)
    await env.reset(on_release=on_release)
    cocotb.start_soon(env.watchdog.run())
    watch_walk_faults(env)
    return env, random.Random(seed)


async def load_tables(env, textures, samplers, page=PAGE_4K, first=0):
    """Places the textures whose base is zero, writes both tables from index first and sets the counts."""
    for index, desc in enumerate(textures):
        if isinstance(desc, Descriptor) and desc.base == 0 and desc.valid:
            env.layout.place_texture(desc, page=page)
        env.layout.write_descriptor(first + index, desc)
    for index, samp in enumerate(samplers):
        env.layout.write_sampler(first + index, samp)
    await env.set_counts(first + len(textures), first + len(samplers))


async def reset_again(env, cycles=2):
    """A reset with nothing in flight, then the table bases and CTRL.ENABLE as after every reset."""
    await env.reset(cycles=cycles)
    await env.start_tables()
    return Marks(env)


async def check_fault_counters(env, marks, expected=None, note=""):
    """DESC_ERROR, BUS_ERROR and XLATE_FAULT against the ports since the marks, the rest as given or zero."""
    want = {
        CNT_DESC_ERROR: sum(1 for r in marks.results_since() if r.status == DESC_ERROR),
        CNT_BUS_ERROR: len(marks.failed_bursts()),
        CNT_XLATE_FAULT: marks.walk_faults(),
    }
    want.update(expected or {})
    await check_error_counters(env, {n: v for n, v in want.items() if v}, note)


def beat_of(quad, warp_id=0, number=0):
    return beat(warp_id, number, **quad)


def line_of(env, quad, lane=0):
    """VA, PA and bytes of the line that lane reads first."""
    prediction = env.model.predict(beat_of(quad))
    keys = sorted(key for key in prediction.texels if key[2] == lane)
    va = prediction.texels[keys[0]][0]
    pa = env.mmu.translate(va)
    return va, pa, bytes(env.memory.read(pa, 128))


# APB in the first cycles after reset

class PortWatch:
    """The ports at every falling edge from the first cycle after reset, numbered from 0.

    Started just after the edge that first samples rst_n high, so cycle 0 is the first
    cycle after reset and each value is the one that the edge ending the cycle samples.
    """

    READY = ("pready", "m_axi_rready", "mmu_rsp_ready")
    QUIET = ("irq", "res_valid", "m_axi_arvalid", "mmu_req_valid")

    def __init__(self, dut, cycles):
        self.dut = dut
        self.cycles = cycles
        self.wrong = []
        self.req_credits = []
        self.res_credits = []
        self.first_beat = None
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        for cycle in range(self.cycles):
            await FallingEdge(dut.clk)
            for name in self.READY:
                if int(getattr(dut, name).value) != 1:
                    self.wrong.append(f"{name} low in cycle {cycle}")
            for name in self.QUIET:
                if int(getattr(dut, name).value) != 0:
                    self.wrong.append(f"{name} high in cycle {cycle}")
            if dut.req_credit.value == 1:
                self.req_credits.append(cycle)
            if dut.res_credit.value == 1:
                self.res_credits.append(cycle)
            if self.first_beat is None and dut.req_valid.value == 1 and int(dut.req_beat.value) == 0:
                self.first_beat = cycle


def setup_phase(dut, address):
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = address


async def read_back_to_back(env, addresses):
    """Reads the addresses in consecutive two-cycle accesses, the first with its setup phase already driven.

    Returns (address, prdata, pslverr, cycle of the access phase) for each read.
    """
    dut = env.dut
    seen = []
    for index, address in enumerate(addresses):
        if index:
            setup_phase(dut, address)
            await RisingEdge(dut.clk)
        dut.penable.value = 1
        await FallingEdge(dut.clk)
        assert int(dut.pready.value) == 1, f"pready low in the access phase of {address:#05x}"
        seen.append((address, int(dut.prdata.value), int(dut.pslverr.value), env.clock.now))
        await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    return seen


def sweep_order():
    """PERF_CYCLES first and last, STATUS near the end, every other mapped and the unmapped words between."""
    middle = sorted(MAPPED - {REG_PERF_CYCLES, REG_STATUS}) + UNMAPPED
    return [REG_PERF_CYCLES] + middle + [REG_STATUS, REG_PERF_CYCLES]


def check_sweep(seen, released, status=STATUS_IDLE):
    """Every read against the reset values of the register map, PERF_CYCLES against the cycles since reset."""
    wrong = []
    for address, data, error, _ in seen:
        if address in UNMAPPED:
            want, want_error = 0, 1
        else:
            want = {REG_ID: ID_VALUE, REG_STATUS: status}.get(address, 0)
            want_error = 0
        if address == REG_PERF_CYCLES:
            continue
        if (data, error) != (want, want_error):
            wrong.append(f"{address:#05x} reads {data:#x} pslverr {error}, expected {want:#x} pslverr {want_error}")
    assert not wrong, f"{len(wrong)} reads off the reset values: {wrong[:6]}"
    (_, first, first_error, first_cycle), (_, last, _, last_cycle) = seen[0], seen[-1]
    assert first_error == 0
    # the clock counter and the reset may wake in either order at the edge that ends the reset
    since = first_cycle - released
    assert since in (0, 1), f"the first read was {since} cycles after the reset returned"
    assert first <= 2, f"PERF_CYCLES {first} in the first cycle after reset"
    assert last - first == last_cycle - first_cycle, (
        f"PERF_CYCLES rose by {last - first} over {last_cycle - first_cycle} cycles")


async def sweep_after_reset(env, cycles=1, status=STATUS_IDLE, on_release=None):
    """A reset whose first cycle is the access phase of the first of back-to-back reads of every register.

    Returns the port watch, which has seen the first cycles after the reset.
    """
    dut = env.dut
    addresses = sweep_order()

    def release():
        setup_phase(dut, addresses[0])
        if on_release is not None:
            on_release()

    # the APB master of the environment must be idle, it lets go of psel on the edge after its last access
    await ClockCycles(dut.clk, 2)
    await env.reset(cycles=cycles, on_release=release)
    released = env.clock.now
    watch = PortWatch(dut, 2 * len(addresses) + 8)
    seen = await read_back_to_back(env, addresses)
    await watch.task
    assert not watch.wrong, f"ports in the first cycles after reset: {watch.wrong[:6]}"
    check_sweep(seen, released, status)
    env.dut._log.info(f"{len(seen)} registers read in cycles {seen[0][3] - released} to {seen[-1][3] - released}"
                      f" after reset")
    check_credit_window(env.credit_edges)
    return watch


# Warp slots and request credits

def slot_quads(rng, desc_count, fault_beat=None):
    """Eight different quads of any op, with an index error on fault_beat so that its record names the warp slot."""
    quads = []
    for number in range(8):
        op = rng.choice(ALL_OPS)
        quad = random_quad(rng, op, scale_log2=(-7.0, -3.0), anisotropy_log2=(0.0, 1.0), span=(0.0, 1.0),
                           lod=(0.0, 2.0))
        quad.update(desc=rng.randrange(desc_count), samp=rng.randrange(2), mask=rng.randrange(1, 16))
        if number == fault_beat:
            quad.update(desc=desc_count + number)
        quads.append(quad)
    return quads


async def use_warp_slots(env, rng):
    """32 warps accepted with CTRL.ENABLE clear, so every warp slot and credit is taken once before any issue."""
    dut = env.dut
    marks = Marks(env)
    textures = [Descriptor(fmt=RGBA8, width=64, height=64, levels=3), Descriptor(fmt=RGBA16F, width=32, height=32)]
    samplers = [Sampler(), Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, max_aniso=4)]
    await load_tables(env, textures, samplers)
    await env.write(REG_CTRL, 0)
    await wait_for(env, lambda: env.driver.pulses_since_reset >= WARP_SLOTS, "32 request credits after reset", 100)
    assert env.driver.credits == WARP_SLOTS, f"the shader holds {env.driver.credits} request credits after reset"
    warp_ids = rng.sample(range(64), WARP_SLOTS)
    warps = [warp(warp_id, slot_quads(rng, len(textures), number % 8)) for number, warp_id in enumerate(warp_ids)]
    for beats in warps:
        env.send_warp(beats)
    last = warps[-1][-1]
    await wait_for(env, lambda: last.accepted_cycle >= 0, "every beat of 32 warps accepted", 5000)
    await ClockCycles(dut.clk, 40)
    assert env.driver.credits == 0 and env.driver.pulses_since_reset == WARP_SLOTS, (
        f"{env.driver.credits} credits left and {env.driver.pulses_since_reset} pulses with 32 warps in the slots")
    assert not marks.results_since(), "a result with CTRL.ENABLE clear"
    status = await env.read(REG_STATUS)
    assert status & STATUS_IDLE == 0, f"STATUS {status:#x} with 32 warps waiting"
    assert not any(arid <= REFETCH_ID for _, arid, _, _ in env.memory.ar_log[marks.ars :]), "a line fill before issue"
    await env.write(REG_CTRL, 1)
    await env.wait_done(40000)
    env.check()

    records = await env.drain_faults()
    compare_by_unit(env, records, marks.expected_records())
    slots = {}
    for record in records:
        slots.setdefault(record.warp_id, set()).add(record.warp_slot)
    assert all(len(used) == 1 for used in slots.values()), f"warp slots by warp id {slots}"
    taken = sorted(used.pop() for used in slots.values())
    assert taken == list(range(WARP_SLOTS)), f"warp slots of the 32 warps in flight together: {taken}"
    assert (await env.read(REG_PERF_QUADS)) == 8 * WARP_SLOTS
    await check_fault_counters(env, marks, note="warp slots:")

    # every slot and credit again, now in use while results return
    second = [warp(warp_id, slot_quads(rng, len(textures))) for warp_id in warp_ids]
    for beats in second:
        env.send_warp(beats)
    await env.wait_done(40000)
    env.check()
    await env.finish()
    assert (await env.read(REG_PERF_QUADS)) == 16 * WARP_SLOTS
    assert env.driver.pulses_since_reset == 3 * WARP_SLOTS


@cocotb.test()
async def test_warp_slots_first_use(dut):
    """Every warp slot and request credit used once with all eight beats, before any slot is used twice."""
    env, rng = await fresh_env(dut, 1701)
    await use_warp_slots(env, rng)


# Line fills and the refetch entry

async def use_line_fills(env, rng):
    """128 line fills held until all are outstanding and released in a random order, with the first refetch among them.

    The first line of the first quad lands with a double-bit error in every word, so the
    first refetch after reset starts while other fills are still in flight.
    """
    dut = env.dut
    marks = Marks(env)
    memory = env.memory
    memory.latency, memory.jitter, memory.interleave = 256, 64, True
    desc = Descriptor(fmt=RGBA8, width=1024, height=512)
    await load_tables(env, [desc], [Sampler()], page=PAGE_64K)
    # twelve new lines in each set, so that the held fills never lock every way of a set and stop the lookups
    tiles = []
    for bank in ((0, 0), (1, 0), (0, 1), (1, 1)):
        for target in range(SETS_PER_BANK):
            tiles += tiles_in_set(desc, bank, target, range(desc.height // 4), FILL_LINES // 16)
    rng.shuffle(tiles)
    quads = [lines_quad(desc, tiles[n : n + 4]) for n in range(0, FILL_LINES, 4)]
    va, pa, data = line_of(env, quads[0])
    first, second = rng.sample(range(64), 2)
    landing = cocotb.start_soon(DataStore(dut).corrupt_landing(data, [first, second], limit=20000))
    in_flight = []

    def on_ar(kind, burst):
        if kind == "ar" and burst.arid == REFETCH_ID:
            in_flight.append(memory.line_fills_pending())

    memory.listeners.append(on_ar)
    memory.hold_line_fills(LINE_FILL_IDS, limit=4000)
    warp_ids = rng.sample(range(64), 6)
    for number, warp_id in enumerate(warp_ids):
        env.send_warp(warp(warp_id, quads[8 * number : 8 * number + 8]))
    await env.wait_done(60000)
    await env.finish()
    memory.listeners.remove(on_ar)
    assert landing.done(), "the first line never landed"

    reached = [fills for _, fills, why in memory.hold_log if why == "reached"]
    arids = {arid for _, arid, _, _ in memory.ar_log[marks.ars :] if arid < REFETCH_ID}
    assert memory.hold_log, "the L2 model's hold never ended"
    end = memory.hold_log[-1][0]
    held = [addr for cycle, arid, addr, _ in memory.ar_log[marks.ars :] if arid < REFETCH_ID and cycle <= end]
    groups = {}
    for addr in held:
        group = set_group(desc, env.line_va(addr))
        groups[group] = groups.get(group, 0) + 1
    dut._log.info(f"fills by tag bank and set when the hold ended: {sorted(groups.items())}")
    assert max(groups.values()) < WAYS, f"a set was locked by held fills: {sorted(groups.items())}"
    lines = {line for quad in quads for line in env.model.predict(beat_of(quad)).lines}
    misses, rbeats = await env.read(REG_PERF_MISSES), await env.read(REG_PERF_RBEATS)
    refetches = marks.refetches()
    dut._log.info(f"hold {memory.hold_log}, {len(arids)} ARIDs, {len(lines)} lines, PERF_MISSES {misses},"
                  f" refetch ARs {[(c, hex(a)) for c, a in refetches]} with {in_flight} fills in flight, line {va:#x}")
    assert reached and reached[-1] == LINE_FILL_IDS, f"line fills outstanding while held: {memory.hold_log}"
    assert memory.max_fills == LINE_FILL_IDS, f"{memory.max_fills} line fills in flight at most"
    assert arids == set(range(LINE_FILL_IDS)), f"ARIDs of the line fills {sorted(arids)}"
    assert misses == len(lines), f"PERF_MISSES {misses} for {len(lines)} lines"
    assert rbeats == memory.r_beats - marks.rbeats, f"PERF_RBEATS {rbeats}, {memory.r_beats - marks.rbeats} R beats"
    assert [addr for _, addr in refetches] == [pa], f"refetch ARs {refetches}, expected one to {pa:#x}"
    assert in_flight and in_flight[0] > 0, "no other fill was in flight at the refetch"
    records = await env.drain_faults()
    compare_by_unit(env, records, [])
    await check_fault_counters(env, marks, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, "128 fills:")


@cocotb.test()
async def test_line_fills_first_use(dut):
    """Every one of the 128 line fills used for the first time, and the first refetch with fills in flight."""
    env, rng = await fresh_env(dut, 1702)
    await use_line_fills(env, rng)


def set_group(desc, va):
    """(tag bank, set) of a line of level 0 of a 2D RGBA8 texture, as tiles_in_set counts them."""
    tile = (va - desc.base) // 128
    tiles_x = desc.width // 8
    return ((tile % tiles_x) % 2, (tile // tiles_x) % 2), set_of(va)


def lines_quad(desc, tiles):
    """SAMPLE_LOD with lane l at one texel of the line of tiles[l] of level 0."""
    s = [(8 * tx + 2.5) / desc.width for tx, _ in tiles]
    t = [(4 * ty + 1.5) / desc.height for _, ty in tiles]
    return dict(op=SAMPLE_LOD, s=s, t=t)


async def use_cache_lines(env, rng):
    """256 new lines, 16 in each set of each tag bank, then all of them again in another order.

    The victim way is free, so the second pass may miss, but every lookup is a hit or a
    miss and every miss is one line fill.
    """
    dut = env.dut
    marks = Marks(env)
    desc = Descriptor(fmt=RGBA8, width=1024, height=256)
    await load_tables(env, [desc], [Sampler()], page=PAGE_64K)
    tiles = []
    for bank in ((0, 0), (1, 0), (0, 1), (1, 1)):
        for target in range(SETS_PER_BANK):
            tiles += tiles_in_set(desc, bank, target, range(desc.height // 4), CACHE_LINES // 16)
    assert len({tile_va(desc, tile) for tile in tiles}) == CACHE_LINES
    lookups = 0
    for number in range(2):
        rng.shuffle(tiles)
        quads = [lines_quad(desc, tiles[4 * n : 4 * n + 4]) for n in range(CACHE_LINES // 4)]
        env.send_quads(quads, first_warp_id=rng.randrange(64))
        await env.wait_done(40000)
        env.check()
        lookups += CACHE_LINES
        hits, misses = await env.read(REG_PERF_HITS), await env.read(REG_PERF_MISSES)
        fills = sum(1 for _, arid, _, _ in env.memory.ar_log[marks.ars :] if arid < REFETCH_ID)
        dut._log.info(f"pass {number}: PERF_HITS {hits}, PERF_MISSES {misses}, {fills} line fills")
        assert hits + misses == lookups, f"PERF_HITS {hits} and PERF_MISSES {misses} for {lookups} lookups"
        assert misses == fills, f"PERF_MISSES {misses} for {fills} line fills"
        if number == 0:
            assert (hits, misses) == (0, CACHE_LINES), f"first pass: PERF_HITS {hits}, PERF_MISSES {misses}"
    await env.finish()
    await check_fault_counters(env, marks, note="cache lines:")


@cocotb.test()
async def test_cache_lines_first_use(dut):
    """256 new lines spread evenly over the sets of every tag bank, then all of them again."""
    env, rng = await fresh_env(dut, 1717)
    await use_cache_lines(env, rng)


async def use_refetch_entry(env, rng):
    """The refetch entry on the first line the block reads after reset, then on a line filled with SLVERR."""
    dut = env.dut
    marks = Marks(env)
    memory = env.memory
    memory.latency, memory.jitter, memory.interleave = 40, 20, True
    textures = [Descriptor(fmt=RGBA8, width=64, height=64), Descriptor(fmt=RGBA8, width=128, height=128),
                Descriptor(fmt=RGBA8, width=256, height=256)]
    await load_tables(env, textures, [Sampler()])
    small, other, wide = textures

    # the earliest refetch: the first line read after reset, with more fills behind it
    target = texel_quad(small, 21, 13)
    va, pa, data = line_of(env, target)
    first, second = rng.sample(range(64), 2)
    landing = cocotb.start_soon(DataStore(dut).corrupt_landing(data, [first, second], limit=20000))
    env.send_warp(warp(0, [target] * 8))
    for number in range(1, 4):
        env.send_warp(warp(number, [dict(q, desc=2) for q in distinct_line_quads(wide, 8, rng)]))
    await env.wait_done(40000)
    env.check()
    assert landing.done(), "the first line never landed"
    refetches = marks.refetches()
    later = [cycle for cycle, arid, _, _ in memory.ar_log[marks.ars :] if arid < REFETCH_ID]
    dut._log.info(f"first refetch {[(c, hex(a)) for c, a in refetches]}, line fills {later[:4]}..{later[-1:]}")
    assert [addr for _, addr in refetches] == [pa], f"refetch ARs {refetches}, expected one to {pa:#x}"
    await check_fault_counters(env, marks, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, "first refetch:")

    # a line filled with SLVERR whose state goes bad while its quads wait, refetched from the repaired memory
    memory.latency, memory.jitter = 20, 0
    blocker = Blocker(other)
    blocker.next = rng.randrange(64)
    beats = warp(5, [texel_quad(small, 50, 40)] * 8)
    line = Line(env, beats[0])
    memory.add_error(line.pa, 128, RESP_SLVERR)
    await block_head(env, blocker, 4)
    held = await lines_held_by(env, beats)
    assert len(held) == 1, f"the quads hold {held}, expected one line"
    await wait_completed(env, line.pa)
    await ClockCycles(dut.clk, SETTLE)
    assert memory.pending, "the blocking fill is no longer outstanding"
    memory.clear_errors()
    flip_state_parity(dut, *held[0])
    await env.wait_done(20000)
    env.check()
    refetches = marks.refetches()
    dut._log.info(f"tag line {held[0]}, refetch ARs {[(c, hex(a)) for c, a in refetches]}, line PA {line.pa:#x}")
    assert [addr for _, addr in refetches] == [pa, line.pa], f"refetch ARs {refetches}"
    records = await env.drain_faults()
    compare_by_unit(env, records, [Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, line.va, 0)])
    await check_fault_counters(env, marks, {CNT_DATA_DBE: 1, CNT_STATE_PARITY: 1, CNT_REFETCH: 2}, "bus error line:")
    await env.finish()


@cocotb.test()
async def test_refetch_entry_first_use(dut):
    """The first refetch on the first line the block reads, with fills behind it, then a refetch of a bus-error line."""
    env, rng = await fresh_env(dut, 1703)
    await use_refetch_entry(env, rng)


# Walks and the micro-TLB

def page_quads(desc, count, first_row=0, step=None):
    """Single-line quads on count different 4 KiB pages of an RGBA8 texture, one quad per page."""
    quads, pages = [], set()
    rows = desc.height // 4
    for row in range(first_row, rows):
        quad = texel_quad(desc, 3, 4 * row + 1)
        va, _ = line_va(desc, 3, 4 * row + 1)
        page = va >> (16 if step == PAGE_64K else 12)
        if page in pages:
            continue
        pages.add(page)
        quads.append(quad)
        if len(quads) == count:
            return quads
    raise AssertionError(f"only {len(quads)} pages in the texture")


def line_va(desc, x, y):
    va, size = element_address(desc, 0, 0, x, y)
    return va & ~0x7F, size


def same_page_quad(desc, quad_xy, shift):
    """A quad on another line in the same page (4 KiB for shift 12, 64 KiB for 16) and another 4 KiB page."""
    x0, y0 = quad_xy
    va0, _ = line_va(desc, x0, y0)
    for y in range(desc.height):
        for x in range(0, desc.width, 8):
            va, _ = line_va(desc, x, y)
            if va >> shift != va0 >> shift or va == va0:
                continue
            if shift == 16 and va >> 12 == va0 >> 12:
                continue
            return texel_quad(desc, x, y), va
    raise AssertionError("no other line in the page")


def neighbour_quad(desc, quad, shift):
    """A quad on another line of the same page, and for a 64 KiB page on another of its 4 KiB pages."""
    x = int(quad["s"][0] * desc.width)
    y = int(quad["t"][0] * desc.height)
    va, _ = line_va(desc, x, y)
    for dx, dy in ((8, 0), (-8, 0), (0, 4), (0, -4), (0, 8), (0, -8), (0, 16), (0, -16)):
        nx, ny = x + dx, y + dy
        if not (0 <= nx < desc.width and 0 <= ny < desc.height):
            continue
        other, _ = line_va(desc, nx, ny)
        if other >> shift == va >> shift and (shift == 12 or other >> 12 != va >> 12):
            return texel_quad(desc, nx, ny)
    raise AssertionError(f"no other line in the page of {va:#x}")


async def run_one(env, quad, warp_id, desc_index):
    env.send_warp(warp(warp_id, [dict(quad, desc=desc_index)]))
    await env.wait_done(20000)
    env.check()


async def use_walks(env, rng):
    """The first TLB miss and hit of each page size, then after a reset exactly eight walks, one per walk id."""
    dut = env.dut
    marks = Marks(env)
    small_pages = env.layout.place_texture(Descriptor(fmt=RGBA8, width=256, height=256), page=PAGE_4K)
    large_pages = env.layout.place_texture(Descriptor(fmt=RGBA8, width=512, height=512), page=PAGE_64K)
    await load_tables(env, [small_pages, large_pages], [Sampler()])

    # miss then hit on a 4 KiB page, then on a 64 KiB page from another of its 4 KiB pages
    for desc, index, shift in ((small_pages, 0, 12), (large_pages, 1, 16)):
        x, y = rng.randrange(0, desc.width, 8), rng.randrange(desc.height)
        walks = len(env.mmu.walk_log)
        await run_one(env, texel_quad(desc, x, y), 1, index)
        va, _ = line_va(desc, x, y)
        first = env.mmu.walk_log[walks:]
        assert [vpn for _, _, vpn in first] == [va >> 12], f"walks of the first miss on {va:#x}: {first}"
        quad, other = same_page_quad(desc, (x, y), shift)
        walks = len(env.mmu.walk_log)
        await run_one(env, quad, 2, index)
        assert len(env.mmu.walk_log) == walks, (
            f"line {other:#x} walked again, page size {1 << (shift - 10)} KiB: {env.mmu.walk_log[walks:]}")
        dut._log.info(f"{1 << (shift - 10)} KiB page: miss on {va:#x}, hit on {other:#x}")
    await check_fault_counters(env, marks, note="first TLB uses:")

    # eight walks outstanding from reset, four on 4 KiB pages and four on 64 KiB pages
    marks = await reset_again(env)
    await env.set_counts(2, 1)
    quads = ([dict(q, desc=0) for q in page_quads(small_pages, 6, rng.randrange(8))]
             + [dict(q, desc=1) for q in page_quads(large_pages, 6, rng.randrange(8), PAGE_64K)])
    rng.shuffle(quads)
    mmu = env.mmu
    mmu.latency = HELD
    env.send_quads(quads, first_warp_id=rng.randrange(64))
    quiet = 0
    while quiet < 2000 and len(mmu.pending) < WALK_IDS:
        count = len(mmu.walk_log)
        await RisingEdge(dut.clk)
        quiet = quiet + 1 if len(mmu.walk_log) == count else 0
    await ClockCycles(dut.clk, 40)
    held = sorted(walk.walk_id for walk in mmu.pending)
    dut._log.info(f"walk ids held {held}, most outstanding {mmu.max_outstanding}")
    assert held == list(range(WALK_IDS)), f"walk ids outstanding while the MMU model held them: {held}"
    for walk in mmu.pending:
        walk.ready_cycle = env.clock.now + rng.randrange(40)
    mmu.latency = 30
    await env.wait_done(20000)
    await env.finish()
    walked = set(marks.walked_pages())
    pages = {env.model.predict(beat_of(q)).lines[0] >> 12 for q in quads}
    assert walked == pages, f"{len(walked)} pages walked for {len(pages)} pages used"
    await check_fault_counters(env, marks, note="eight walks:")

    # every TLB entry: 32 pages from reset, then each of them again from another line
    marks = await reset_again(env)
    await env.set_counts(2, 1)
    small = page_quads(small_pages, TLB_ENTRIES // 2, rng.randrange(8))
    large = page_quads(large_pages, TLB_ENTRIES // 2, 0, PAGE_64K)
    quads = [dict(q, desc=0) for q in small] + [dict(q, desc=1) for q in large]
    rng.shuffle(quads)
    env.send_quads(quads, first_warp_id=rng.randrange(64))
    await env.wait_done(20000)
    env.check()
    first_pass = len(marks.walked_pages())
    again = [dict(neighbour_quad(small_pages, q, 12), desc=0) for q in small]
    again += [dict(neighbour_quad(large_pages, q, 16), desc=1) for q in large]
    rng.shuffle(again)
    env.send_quads(again, first_warp_id=rng.randrange(64))
    await env.wait_done(20000)
    await env.finish()
    second_pass = len(marks.walked_pages()) - first_pass
    dut._log.info(f"{first_pass} walks for {TLB_ENTRIES} pages, {second_pass} walks when they were used again")
    assert first_pass == TLB_ENTRIES, f"{first_pass} walks for {TLB_ENTRIES} new pages"
    # the entry to replace is free, so the second pass may walk, but never more than once per page
    assert second_pass <= TLB_ENTRIES
    await check_fault_counters(env, marks, note="every TLB entry:")


@cocotb.test()
async def test_walks_first_use(dut):
    """Every walk id used for the first time, and the first TLB miss and hit of each page size."""
    env, rng = await fresh_env(dut, 1704)
    await use_walks(env, rng)


# Fault queue and park slots

CENTRE = dict(s=[0.1, 0.4, 0.6, 0.9], t=[0.2, 0.7, 0.3, 0.8])


def fault_tables():
    """Descriptor 0 good, 1 invalid, 2 and 3 in a failing block, and sampler 0 good, 1 invalid, 4 to 7 failing."""
    textures = [Descriptor(fmt=RGBA8, width=64, height=64), Descriptor(fmt=RGBA8, width=64, height=64, valid=0),
                Descriptor(fmt=RGBA8, width=64, height=64), Descriptor(fmt=RGBA8, width=64, height=64)]
    samplers = [Sampler(), Sampler(max_aniso=0)] + [Sampler(mag_linear=1, min_linear=1)] * 6
    return textures, samplers


def table_error_quads(rng, count):
    """Quads that the descriptor cache rejects, one record each, in every way the tables above allow."""
    kinds = [
        dict(op=RESERVED_OP),
        dict(desc=100),
        dict(samp=50),
        dict(desc=1),
        dict(desc=2),
        dict(desc=3, samp=5),
        dict(samp=1),
        dict(samp=6),
    ]
    quads = []
    for _ in range(count):
        quad = dict(op=SAMPLE_LOD, **CENTRE)
        quad.update(rng.choice(kinds))
        quads.append(quad)
    return quads


async def use_fault_queue(env, rng):
    """The fault queue from empty: its first record, filled to 64 from every unit's records, one dropped, drained."""
    dut = env.dut
    marks = Marks(env)
    textures, samplers = fault_tables()
    await load_tables(env, textures, samplers)
    desc = textures[0]
    for block in (env.layout.desc_base + 64, env.layout.samp_base + 64):
        env.memory.add_error(block, TABLE_BLOCK, RESP_SLVERR)
    bus_va = line_at(desc, rng.randrange(64), rng.randrange(32, 64))
    env.memory.add_error(env.mmu.translate(bus_va), 128, RESP_SLVERR)

    head = await env.read_fault()
    assert (head.valid, head.type, head.address, head.desc_index) == (0, 0, 0, 0), f"empty head after reset {head}"
    assert (await env.read(REG_FAULTQ_STATUS)) == 0

    # the first record after reset, read from the head
    quads = table_error_quads(rng, QUEUE_DEPTH)
    env.send_warp(warp(7, [quads[0]]))
    await env.wait_done(20000)
    env.check()
    assert (await env.read(REG_FAULTQ_STATUS)) == 1
    assert (await env.read(REG_IRQ_STATUS)) & 1 == 1, "IRQ_STATUS.FAULTQ_NONEMPTY clear with one record"
    env.compare_records([await env.read_fault()], marks.expected_records())

    # 62 more from the descriptor cache and one from the fill engine fill it
    ok_beats = [ok_quad(desc, n) for n in range(8)]
    rest = quads[1 : QUEUE_DEPTH - 1]
    rng.shuffle(rest)
    mixed = rest[:3] + [texel_quad(desc, *xy_of(desc, bus_va))] + rest[3:]
    for number in range(0, len(mixed), 8):
        chunk = mixed[number : number + 8]
        env.send_warp(warp(8 + number // 8, chunk + ok_beats[len(chunk) :]))
    await env.wait_done(40000)
    env.check()
    status = await env.read(REG_FAULTQ_STATUS)
    assert status == QUEUE_DEPTH, f"FAULTQ_STATUS {status:#x} with 64 records made since reset"
    assert (await env.read(REG_STATUS)) & 6 == 2, "STATUS does not mirror a full queue without overflow"
    expected = marks.expected_records() + marks.fill_records()

    # one more is dropped
    env.send_warp(warp(30, [dict(op=SAMPLE_LOD, desc=200, **CENTRE)]))
    await env.wait_done(20000)
    env.check()
    status = await env.read(REG_FAULTQ_STATUS)
    assert status == QUEUE_DEPTH | OVERFLOW, f"FAULTQ_STATUS {status:#x} after a record against the full queue"
    records = []
    for _ in range(QUEUE_DEPTH):
        records.append(await env.read_fault())
        await env.write(REG_FAULTQ_POP, 1)
    compare_by_unit(env, records, expected)
    assert (await env.read(REG_FAULTQ_STATUS)) == OVERFLOW
    await env.write(REG_FAULTQ_POP, 2)
    assert (await env.read(REG_FAULTQ_STATUS)) == 0
    await check_fault_counters(env, marks, {CNT_FAULTQ_OVERFLOW: 1}, "fault queue:")
    env.memory.clear_errors()
    await env.finish()


def xy_of(desc, va):
    """A texel of level 0 in the line at va of a 2D RGBA8 texture."""
    tile = (va - desc.base) // 128
    tiles_x = desc.width // 8
    return 8 * (tile % tiles_x) + 2, 4 * (tile // tiles_x) + 1


@cocotb.test()
async def test_fault_queue_first_use(dut):
    """The fault queue filled from empty after reset, one record dropped at 64, then drained."""
    env, rng = await fresh_env(dut, 1705)
    await use_fault_queue(env, rng)


async def park_command(env, slot, code):
    await env.write(REG_PARK_CMD, slot | (code << 4))


async def use_park_slots(env, rng):
    """Commands to park slots never used since reset, then every slot parked once, REPLAY and CANCEL.

    REPLAY and CANCEL are written to every slot before any warp has parked, and to the free
    slots when half of them hold a warp. The specification ignores a command to a slot that
    holds no warp, so the warps that park later in those slots must stay parked.
    """
    dut = env.dut
    marks = Marks(env)

    def since(warp_id):
        return [r for r in marks.results_since() if r.warp_id == warp_id]

    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    await load_tables(env, [desc], [Sampler()])
    fault_xy = (rng.randrange(64), rng.randrange(56, 64))
    fault_va = line_at(desc, *fault_xy)
    for slot in range(PARK_SLOTS):
        await park_command(env, slot, PARK_REPLAY if slot % 2 else PARK_CANCEL)
    await ClockCycles(dut.clk, 20)
    assert (await env.read(REG_PARK_VALID)) == 0
    saved = unmap_page(env, fault_va)

    def fault_warp(warp_id, fault_beat):
        return warp(warp_id, [texel_quad(desc, *fault_xy) if n == fault_beat else ok_quad(desc, n) for n in range(8)])

    warps = {warp_id: fault_warp(warp_id, rng.randrange(8)) for warp_id in rng.sample(range(60), PARK_SLOTS)}
    fault_beat = {warp_id: next(b.beat for b in beats if env.model.predict(b).status == XLATE_FAULT)
                  for warp_id, beats in warps.items()}
    expected = [parked_record(env, beats[fault_beat[w]]) for w, beats in warps.items()]
    order = list(warps)
    for warp_id in order[:8]:
        env.send_warp(warps[warp_id])
    valid = await wait_parked(env, 8)
    for slot in range(PARK_SLOTS):
        if not (valid >> slot) & 1:
            await park_command(env, slot, rng.choice((PARK_REPLAY, PARK_CANCEL)))
    await ClockCycles(dut.clk, 20)
    assert (await env.read(REG_PARK_VALID)) == valid, "a command to an empty slot acted"
    for warp_id in order[8:]:
        env.send_warp(warps[warp_id])
    await wait_parked(env, PARK_SLOTS)
    await ClockCycles(dut.clk, 300)
    early = {w: len(since(w)) for w in warps if len(since(w)) != fault_beat[w]}
    assert not early, f"parked warps that returned beats past their fault: {early}"
    table = await park_table(env)
    assert sorted(slot for slot, _, _ in table.values()) == list(range(PARK_SLOTS)), f"park slots {table}"
    wrong = {w: t for w, t in table.items() if t[1] != fault_beat[w] or t[2] != fault_va}
    assert not wrong, f"PARK_INFO resume beat or PARK_ADDR wrong: {wrong}"

    # a seventeenth fault finds no slot
    late = fault_warp(62, 0)
    expected.append(parked_record(env, late[0], parked=False))
    env.send_warp(late)
    await wait_for(env, lambda: len(since(62)) == 8, "the results of the seventeenth faulting warp")
    assert since(62)[0].status == XLATE_FAULT
    records = await env.drain_faults()
    compare_by_unit(env, records, expected)
    infos = {slot: await env.read(park_info(slot)) for slot in range(PARK_SLOTS)}
    for record in records:
        if record.parked:
            info = infos[record.park_slot]
            assert (info & 0x1F, (info >> 5) & 0x3F) == (record.warp_slot, record.warp_id), (
                f"PARK_INFO {record.park_slot} {info:#x} against record {record}")

    # half are replayed after the fix and half cancelled
    env.mmu.pages.update(saved)
    for warp_id, (slot, resume, _) in table.items():
        if slot % 2:
            env.scoreboard.cancel(warp_id, resume)
            await park_command(env, slot, PARK_CANCEL)
        else:
            await park_command(env, slot, PARK_REPLAY)
    await env.wait_done(40000)
    env.check()
    for warp_id in warps:
        assert [r.beat for r in since(warp_id)] == list(range(8)), f"results of warp {warp_id}"
    assert (await env.read(REG_PARK_VALID)) == 0
    left = {slot: await env.read(park_info(slot) + offset) for slot in range(PARK_SLOTS) for offset in (0, 4, 8)}
    assert not any(left.values()), f"park registers of freed slots: {left}"
    assert (await env.read(REG_FAULTQ_STATUS)) == 0, "records after the replays"
    await check_fault_counters(env, marks, note="park slots:")
    await env.finish()


@cocotb.test()
async def test_park_slots_first_use(dut):
    """REPLAY and CANCEL to park slots never used since reset, then all 16 used once."""
    env, rng = await fresh_env(dut, 1706)
    await use_park_slots(env, rng)


# Descriptor and sampler caches, and invalidates before anything was filled

def table_textures(rng):
    formats = (RGBA8, RGBA16F, RGB10A2)
    textures = [Descriptor(fmt=rng.choice(formats), width=16 << rng.randrange(3), height=16 << rng.randrange(3))
                for _ in range(8)]
    return textures


def table_samplers(rng, count):
    samplers = []
    for _ in range(count):
        linear = rng.randrange(2)
        samplers.append(Sampler(mag_linear=linear, min_linear=linear, address_u=rng.randrange(4),
                                address_v=rng.randrange(4), lod_bias=rng.randrange(-256, 256),
                                border=tuple(rng.choice((0x3C00, 0x3800, 0x0000, 0xBC00)) for _ in range(4))))
    return samplers


async def first_invalidate(env, bits, note):
    """INVALIDATE written as the first access after reset, before any table base or count."""
    marks = Marks(env)
    await env.write(REG_INVALIDATE, bits)
    for _ in range(200):
        if not (await env.read(REG_INVALIDATE)):
            break
    else:
        raise AssertionError(f"{note}: INVALIDATE {bits:#x} never completed")
    status = await env.read(REG_STATUS)
    assert status == STATUS_IDLE, f"{note}: STATUS {status:#x} after the invalidate"
    assert len(env.memory.ar_log) == marks.ars and len(env.mmu.walk_log) == marks.walks, (
        f"{note}: the invalidate fetched or walked")


async def use_table_caches(env, rng, first_reset_done=False):
    """Each invalidate first thing after reset, then both caches from empty with prefetches and failing fetches."""
    dut = env.dut
    textures = table_textures(rng)
    for desc in textures:
        env.layout.place_texture(desc)
    check = [dict(texel_quad(textures[n], 1 + n, 2), desc=n) for n in range(8)]
    every = INV_TEXEL_CACHE | INV_DESC_CACHE | INV_TLB
    for number, bits in enumerate((INV_TEXEL_CACHE, INV_DESC_CACHE, INV_TLB, every)):
        if number or not first_reset_done:
            await env.reset(cycles=1 + number)
        note = f"INVALIDATE {bits:#x} first after reset"
        await first_invalidate(env, bits, note)
        await env.start_tables()
        await load_tables(env, textures, [Sampler()])
        env.send_warp(warp(number, check))
        await env.wait_done(20000)
        env.check()
        dut._log.info(f"{note}: done")

    # both caches from empty: every entry's first lookup, hints with CTRL.ENABLE clear, and failing fetches
    await env.reset(cycles=2)
    marks = Marks(env)
    await env.start_tables(enable=False)
    descriptors = [textures[n % len(textures)] for n in range(DESC_ENTRIES)]
    samplers = table_samplers(rng, SAMP_ENTRIES)
    bad_desc = 2 * rng.randrange(4, DESC_ENTRIES // 2)
    bad_samp = 4 * rng.randrange(2, SAMP_ENTRIES // 4)
    await load_tables(env, descriptors, samplers)
    env.memory.add_error(env.layout.desc_base + 32 * bad_desc, TABLE_BLOCK, RESP_SLVERR)
    env.memory.add_error(env.layout.samp_base + 16 * bad_samp, TABLE_BLOCK, RESP_SLVERR)
    pairs = list(zip(range(DESC_ENTRIES), rng.sample(range(SAMP_ENTRIES), SAMP_ENTRIES)))
    rng.shuffle(pairs)
    # the first warp uses both failing indices, so their prefetches fail with issue held
    first = [bad_desc, bad_samp]
    pairs.sort(key=lambda pair: (pair[0] != first[0] and pair[1] != first[1]))
    quads = []
    for desc_index, samp_index in pairs:
        desc = descriptors[desc_index]
        x, y = rng.randrange(desc.width), rng.randrange(desc.height)
        quads.append(dict(op=rng.choice((SAMPLE_LOD, SAMPLE, SAMPLE_BIAS, SAMPLE_GRAD)), desc=desc_index,
                          samp=samp_index, s=[(x + 0.5 + d) / desc.width for d in (0, 1, 0, 1)],
                          t=[(y + 0.5 + d) / desc.height for d in (0, 0, 1, 1)], lod=[0.0] * 4))
    warp_ids = rng.sample(range(64), len(quads) // 8)

    # the hints of three warps with the L2 model holding every table fetch, so every fetch ID is taken once
    memory = env.memory
    latency = memory.latency
    memory.latency = HELD
    env.driver.pause_chance = 0.75
    most = {DESC_FETCH_IDS[0]: 0, SAMP_FETCH_IDS[0]: 0}

    def on_ar(kind, burst):
        if kind == "ar" and burst.arid >= DESC_FETCH_IDS[0]:
            kind_of = burst.arid & ~0xF
            most[kind_of] = max(most[kind_of], sum(1 for b in memory.pending if b.arid & ~0xF == kind_of))

    memory.listeners.append(on_ar)
    for number, warp_id in enumerate(warp_ids[:3]):
        env.send_warp(warp(warp_id, quads[8 * number : 8 * number + 8]))
    await wait_for(env, lambda: not env.driver.busy, "the first three warps accepted", 2000)
    await ClockCycles(dut.clk, 200)
    memory.listeners.remove(on_ar)
    ids = {arid for _, arid, _, _ in memory.ar_log[marks.ars :]}
    dut._log.info(f"table fetch IDs used while held {sorted(hex(i) for i in ids)}, most outstanding"
                  f" {[(hex(k), v) for k, v in most.items()]}")
    assert ids == set(DESC_FETCH_IDS) | set(SAMP_FETCH_IDS), f"fetch IDs while the L2 model held them {sorted(ids)}"
    assert list(most.values()) == [len(DESC_FETCH_IDS), len(SAMP_FETCH_IDS)], f"table fetches outstanding {most}"
    for burst in memory.pending:
        burst.ready_cycle = env.clock.now + rng.randrange(64)
    memory.latency = latency
    env.driver.pause_chance = 0.0
    await ClockCycles(dut.clk, 300)
    prefetches = [(cycle, arid) for cycle, arid, _, _ in env.memory.ar_log[marks.ars :] if arid >= 0xC0]
    failed = marks.failed_bursts(line_fills=False)
    dut._log.info(f"{len(prefetches)} table fetches with issue held, {len(failed)} failed")
    assert (await env.read(REG_FAULTQ_STATUS)) == 0, "a prefetch made a record"
    await check_fault_counters(env, marks, note="prefetches:")
    await env.write(REG_CTRL, 1)
    for number, warp_id in enumerate(warp_ids[3:], start=3):
        env.send_warp(warp(warp_id, quads[8 * number : 8 * number + 8]))
    await env.wait_done(40000)
    env.check()
    records = await env.drain_faults()
    compare_by_unit(env, records, marks.expected_records())
    await env.finish()
    rejected = sum(1 for r in marks.results_since() if r.status == DESC_ERROR)
    dut._log.info(f"{len(records)} records, {rejected} DESC_ERROR results, failed table fetches"
                  f" {[(c, hex(a)) for c, a, _ in marks.failed_bursts(line_fills=False)]}")
    assert rejected >= 2, "the failing descriptor and sampler were not used"
    await check_fault_counters(env, marks, note="table caches:")
    env.memory.clear_errors()


@cocotb.test()
async def test_table_caches_first_use(dut):
    """Each invalidate issued first thing after reset, then the descriptor and sampler caches from empty."""
    env, rng = await power_on(dut, 1707)
    await use_table_caches(env, rng, first_reset_done=True)


# Registers

@cocotb.test()
async def test_registers_first_cycles(dut):
    """Every register read back to back from the first cycle after the first reset, before any write."""
    order = sweep_order()

    def release():
        setup_phase(dut, order[0])

    seed = run_seed(1708)
    env = build_test(dut, seed=seed, watchdog_cycles=30000).env
    await power_up(dut)
    await env.reset(cycles=3, on_release=release)
    released = env.clock.now
    watch = PortWatch(dut, 2 * len(order) + 8)
    seen = await read_back_to_back(env, order)
    await watch.task
    assert not watch.wrong, f"ports in the first cycles after reset: {watch.wrong[:6]}"
    check_sweep(seen, released)
    check_credit_window(env.credit_edges)
    cocotb.start_soon(env.watchdog.run())
    watch_walk_faults(env)

    # and once more after a one-cycle reset, then traffic
    await sweep_after_reset(env, cycles=1)
    rng = random.Random(seed)
    await env.start_tables()
    desc = Descriptor(fmt=RGBA8, width=32, height=32)
    await load_tables(env, [desc], [Sampler(mag_linear=1, min_linear=1)])
    env.send_warp(warp(1, [texel_quad(desc, rng.randrange(32), rng.randrange(32)) for _ in range(8)]))
    await env.wait_done(20000)
    await env.finish()


# Reset in mid-traffic

async def busy_reset(dut, base, on_release=None, status=STATUS_IDLE):
    """Parked warps, a full queue, a refetch, eight walks and line fills in flight, then a reset.

    The reset is followed by the register sweep from its first cycle. on_release(env) runs
    after the last edge that samples rst_n low, as in env.reset.
    """
    env, rng = await fresh_env(dut, base, latency=24, jitter=16)
    memory, mmu = env.memory, env.mmu
    small = Descriptor(fmt=RGBA8, width=64, height=64)
    big = Descriptor(fmt=RGBA8, width=256, height=256)
    walked = Descriptor(fmt=RGBA8, width=256, height=256)
    env.layout.place_texture(small)
    env.layout.place_texture(big, page=PAGE_64K)
    env.layout.place_texture(walked)
    env.busy_textures = (small, big, walked)
    await load_tables(env, [small, big, walked], [Sampler()])

    # the tables, the pages of the fill texture, and a resident line with a double-bit error in every word
    target = texel_quad(small, 21, 13)
    env.send_warp(warp(63, [ok_quad(small, n) for n in range(7)] + [target]))
    env.send_warp(warp(62, [dict(texel_quad(big, 5, y), desc=1) for y in (0, 40, 80, 120, 160, 200, 240, 255)]))
    await env.wait_done(20000)
    env.check()
    line = Line(env, beat_of(target))
    assert DataStore(dut).corrupt_line(line.data, [5, 44], **ALL_WORDS), "the line is not in the data store"

    # four parked warps and a full, overflowed fault queue
    saved = unmap_page(env, line_at(small, 9, 60))
    for warp_id in range(4):
        env.send_warp(warp(warp_id, [ok_quad(small, n) for n in range(2)] + [texel_quad(small, 9, 60)]
                           + [ok_quad(small, n) for n in range(3, 8)]))
    await wait_parked(env, 4)
    env.send_quads([dict(op=SAMPLE_LOD, desc=100, **CENTRE) for _ in range(QUEUE_DEPTH)], first_warp_id=8)
    await wait_for(env, lambda: sum(1 for r in env.monitor.results if r.status == DESC_ERROR) >= QUEUE_DEPTH,
                   "a full fault queue")

    # the refetch held at the L2 model, then eight walks held at the MMU model, then line fills held
    memory.hold_line_fills(LINE_FILL_IDS, limit=HELD, release=False, refetch=True)
    env.send_warp(warp(20, [target] * 8))
    await wait_for(env, lambda: any(b.arid == REFETCH_ID for b in memory.pending), "the refetch AR", 5000)
    mmu.latency = HELD
    walk_quads = page_quads(walked, WALK_IDS)
    walk_texels = [(int(q["s"][0] * walked.width), int(q["t"][0] * walked.height)) for q in walk_quads]
    env.send_warp(warp(21, [dict(q, desc=2) for q in walk_quads]))
    await wait_for(env, lambda: len(mmu.pending) >= WALK_IDS, "eight walks outstanding", 5000)
    # the fill lines are spread over the sets so that no set locks all its ways and stops the lookups, and
    # with the eight lines that wait for walks they take every miss entry
    warm = {(0, y // 4) for y in (0, 40, 80, 120, 160, 200, 240, 255)}
    locked = {}
    for quad_desc, (x, y) in [(walked, xy) for xy in walk_texels] + [(small, (21, 13))]:
        group = ((x // 8) % 2, (y // 4) % 2), set_of(line_va(quad_desc, x, y)[0])
        locked[group] = locked.get(group, 0) + 1
    room = {}
    for bank in ((0, 0), (1, 0), (0, 1), (1, 1)):
        for target in range(SETS_PER_BANK):
            room[(bank, target)] = WAYS - 1 - locked.get((bank, target), 0)
    wanted = LINE_FILL_IDS - WALK_IDS
    share = {group: min(wanted // len(room), free) for group, free in room.items()}
    for group in sorted(room, key=lambda g: room[g] - share[g], reverse=True):
        if sum(share.values()) >= wanted:
            break
        share[group] += 1
    tiles = []
    for (bank, target), count in share.items():
        found = tiles_in_set(big, bank, target, range(big.height // 4), count + 2)
        tiles += [tile for tile in found if tile not in warm][:count]
    rng.shuffle(tiles)
    quads = [dict(lines_quad(big, tiles[n : n + 4]), desc=1) for n in range(0, len(tiles) - 3, 4)]
    for number in range(0, len(quads), 8):
        env.send_warp(warp(22 + number // 8, quads[number : number + 8]))
    fills, stable = 0, 0
    for _ in range(6000):
        await RisingEdge(dut.clk)
        now = memory.line_fills_pending()
        stable = stable + 1 if now == fills else 0
        fills = now
        if stable >= 400:
            break
    state = dict(
        fills=fills,
        refetches=sum(1 for b in memory.pending if b.arid == REFETCH_ID),
        walks=len(mmu.pending) + (1 if mmu.current else 0),
        parked=bin(await env.read(REG_PARK_VALID)).count("1"),
        queue=await env.read(REG_FAULTQ_STATUS),
        beats=env.scoreboard.outstanding,
    )
    dut._log.info(f"reset with {state}")
    assert state["refetches"] == 1 and state["walks"] == WALK_IDS and state["parked"] == 4, state
    assert state["queue"] == QUEUE_DEPTH | OVERFLOW and state["fills"] == LINE_FILL_IDS - WALK_IDS, state

    def release():
        if on_release is not None:
            on_release(env)

    watch = await sweep_after_reset(env, cycles=rng.choice((1, 2, 5)), status=status, on_release=release)
    assert not memory.pending and not mmu.pending, "bursts or walks from before the reset left in the models"
    mmu.latency = 30
    mmu.pages.update(saved)
    return env, rng, watch


@cocotb.test()
async def test_busy_reset_first_cycle_ports(dut):
    """After a reset in mid-traffic: an APB read and a result credit in the first cycle, a warp on the first credit."""
    first = []

    def release(env):
        # result credits from the first cycle, and beat 0 as soon as the first request credit allows
        env.monitor.advertise = env.monitor.buffer_depth
        small = env.busy_textures[0]
        first.extend(warp(40, [ok_quad(small, n) for n in range(8)]))
        env.send_warp(first)

    # the warp waits in its slot for CTRL.ENABLE, so STATUS.IDLE is clear when the sweep reads it
    env, rng, watch = await busy_reset(dut, 1709, on_release=release, status=0)
    dut._log.info(f"request credits in cycles {watch.req_credits[:2]}..{watch.req_credits[-1:]}, beat 0 in cycle"
                  f" {watch.first_beat}, result credits in cycles {watch.res_credits[:3]}")
    assert watch.res_credits[:1] == [0], f"result credits in cycles {watch.res_credits[:4]}, expected one in cycle 0"
    assert watch.req_credits and watch.req_credits[0] <= 4, f"request credits in cycles {watch.req_credits[:4]}"
    assert watch.first_beat is not None and watch.first_beat <= watch.req_credits[0] + 2, (
        f"beat 0 in cycle {watch.first_beat}, first request credit in cycle {watch.req_credits[0]}")
    marks = Marks(env)
    await env.start_tables(enable=False)
    small, big, walked = env.busy_textures
    await load_tables(env, [small, big, walked], [Sampler()])
    await env.write(REG_CTRL, 1)
    await env.wait_done(20000)
    env.check()
    # the lines and pages that were in flight at the reset, from the reset state
    quads = [dict(q, desc=2) for q in page_quads(walked, WALK_IDS)] + [texel_quad(small, 21, 13)] * 8
    quads += [dict(q, desc=1) for q in distinct_line_quads(big, 16, rng)]
    env.send_quads(quads, first_warp_id=41)
    await env.wait_done(20000)
    await env.finish()
    assert not marks.refetches(), "a refetch after the reset, every line was filled afresh"
    await check_fault_counters(env, marks, note="after the reset:")


@cocotb.test()
async def test_busy_reset_then_warp_slots(dut):
    """Every warp slot and request credit after a reset in mid-traffic."""
    env, rng, _ = await busy_reset(dut, 1710)
    await env.start_tables()
    await use_warp_slots(env, rng)


@cocotb.test()
async def test_busy_reset_then_line_fills(dut):
    """Every line fill and the refetch entry after a reset in mid-traffic."""
    env, rng, _ = await busy_reset(dut, 1711)
    await env.start_tables()
    await use_line_fills(env, rng)


@cocotb.test()
async def test_busy_reset_then_refetch_entry(dut):
    """The earliest refetch and a refetch of a bus-error line after a reset in mid-traffic."""
    env, rng, _ = await busy_reset(dut, 1712)
    await env.start_tables()
    await use_refetch_entry(env, rng)


@cocotb.test()
async def test_busy_reset_then_walks(dut):
    """Every walk id and the first TLB miss and hit of each page size after a reset in mid-traffic."""
    env, rng, _ = await busy_reset(dut, 1713)
    await env.start_tables()
    await use_walks(env, rng)


@cocotb.test()
async def test_busy_reset_then_fault_queue(dut):
    """The fault queue from empty after a reset in mid-traffic that left it full."""
    env, rng, _ = await busy_reset(dut, 1714)
    await env.start_tables()
    await use_fault_queue(env, rng)


@cocotb.test()
async def test_busy_reset_then_park_slots(dut):
    """Commands to unused park slots and every slot used once after a reset that dropped four parked warps."""
    env, rng, _ = await busy_reset(dut, 1715)
    await env.start_tables()
    await use_park_slots(env, rng)


@cocotb.test()
async def test_busy_reset_then_table_caches(dut):
    """Each invalidate first after reset and both table caches from empty, after a reset in mid-traffic."""
    env, rng, _ = await busy_reset(dut, 1716)
    await use_table_caches(env, rng, first_reset_done=True)


@cocotb.test()
async def test_busy_reset_then_cache_lines(dut):
    """256 new lines over every set after a reset in mid-traffic."""
    env, rng, _ = await busy_reset(dut, 1718)
    await env.start_tables()
    await use_cache_lines(env, rng)
