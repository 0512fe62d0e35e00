"""Texel cache clear point against a fill still outstanding, and the refetch watch behind a run of line updates."""
import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from model.texture import RGBA8, Descriptor, Sampler
from tmu_env.coverage import event_hook
from tmu_env.env import REG_INVALIDATE, start_env
from tmu_env.inject import (
    ALL_WORDS,
    CNT_DATA_DBE,
    CNT_REFETCH,
    REFETCH_ID,
    DataStore,
    Line,
    count_snapshot,
    counters,
    flip_state_parity,
    handle_int,
    line_state,
    texel_quad,
)
from tmu_env.mmu import PAGE_64K
from tmu_env.preload import error_counter_flop
from tmu_env.stimulus import warp
from tmu_env.tiles import pair_quad, set_of, tile_quad, tile_va, tiles_in_set
from tmu_env.timing import BurstGate

SET_WAYS = 16
ERROR_COUNTERS = 14
INV_TEXEL_CACHE = 1
INV_TLB = 4
LINE_FILL_IDS = 128
# reads of INVALIDATE while the fill is held, about 600 cycles
HOLD_READS = 300
WALK_LATENCY = 30


# Tag lines and counters

def held_now(dut, idle):
    """Tag lines whose count word differs from its idle value, so some sub-pass holds them."""
    return sorted(key for key, value in count_snapshot(dut).items() if value != idle[key])


async def settled(env, idle, ready, settle=8, limit=3000):
    """The held tag lines once ready() is true and they have not changed for settle cycles."""
    stable, keys = 0, None
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        now = held_now(env.dut, idle)
        stable = stable + 1 if now == keys else 0
        keys = now
        if stable >= settle and ready():
            return keys
    raise AssertionError(f"held tag lines {keys} did not settle within {limit} cycles")


async def wait_results(env, beats, limit=20000):
    for _ in range(limit):
        if all(getattr(beat, "result", None) is not None for beat in beats):
            return
        await RisingEdge(env.dut.clk)
    missing = [(beat.warp_id, beat.beat) for beat in beats if getattr(beat, "result", None) is None]
    raise AssertionError(f"no result for {missing[:8]} within {limit} cycles")


async def zero_counters(env):
    for index in range(ERROR_COUNTERS):
        await env.write(0x200 + 4 * index, 0)


async def counter_mismatches(env, want):
    values = await counters(env, *range(ERROR_COUNTERS))
    expected = [want.get(index, 0) for index in range(ERROR_COUNTERS)]
    return {index: (values[index], expected[index]) for index in range(ERROR_COUNTERS) if values[index] != expected[index]}


async def outcome(env, want_counters):
    """Every result, the counters and the fault queue, gathered so that one failure does not hide the rest."""
    problems = []
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error).splitlines()[0])
    wrong = await counter_mismatches(env, want_counters)
    if wrong:
        problems.append(f"ERR_COUNT n: (read, expected) {wrong}")
    records = await env.drain_faults()
    if records:
        problems.append(f"{len(records)} fault records, expected none: {records[:2]}")
    return problems


# Refetch watch behind a run of READY updates

def spread_tiles(desc, avoid_group, count, per_group):
    """Tiles of desc spread over the tag banks and sets, at most per_group in each, none in avoid_group."""
    taken = {}
    tiles = []
    for ty in range(desc.height // 4):
        for tx in range(desc.width // 8):
            group = (tx % 2, ty % 2, set_of(tile_va(desc, (tx, ty))))
            if group == avoid_group or taken.get(group, 0) >= per_group:
                continue
            taken[group] = taken.get(group, 0) + 1
            tiles.append((tx, ty))
            if len(tiles) == count:
                return tiles
    raise AssertionError(f"only {len(tiles)} tiles")


async def hold_fill_run(env, gate, idle, desc, small, line, target, ahead=16):
    """Corrupts resident line D, queues D's warp (62) behind the first `ahead` of LINE_FILL_IDS new lines of desc
    on other tag banks and sets, and holds every fill. The memory then returns their first beats, and after them
    their last beats in FIFO order. Returns the fills' physical addresses with their FIFO order, and D's warp."""
    dut = env.clock.dut
    index, columns = (line.va - small.base) // 128, small.width // 8
    tiles = spread_tiles(desc, (index % columns % 2, index // columns % 2, set_of(line.va)), LINE_FILL_IDS, 9)
    pas = [env.mmu.translate(tile_va(desc, tile)) for tile in tiles]
    quads = [tile_quad(desc, tile) for tile in tiles]

    await zero_counters(env)
    assert DataStore(dut).corrupt_line(line.data, [5, 44], **ALL_WORDS), "line D is not in the data store"
    gate.shut = True
    warps = [warp(number, quads[8 * number : 8 * number + 8]) for number in range(ahead // 8)]
    d_warp = warp(62, [target] * 8)
    warps.append(d_warp)
    warps += [warp(number, quads[8 * number : 8 * number + 8]) for number in range(ahead // 8, LINE_FILL_IDS // 8)]
    for beats in warps:
        env.send_warp(beats)
    await settled(env, idle, lambda: len(gate.held) >= LINE_FILL_IDS, settle=30)
    held = sorted(burst.addr for burst in gate.held)
    assert held == sorted(pas), f"{len(held)} fills held, expected the {LINE_FILL_IDS} new lines"

    order = {pa: number for number, pa in enumerate(pas)}

    def run_order(eligible):
        def rank(burst):
            if burst.arid < REFETCH_ID and burst.addr in order:
                return (burst.sent, order[burst.addr])
            return (2, 0)

        return min(eligible, key=rank)

    env.memory.pick = run_order
    return order, d_warp


@cocotb.test()
async def test_refetch_watch_ends_on_close(dut):
    """A refetch whose PENDING lands with a bad state parity, behind a run of 128 READY updates.

    Line D is resident with a double-bit error in every word. 128 new lines (16 ahead of D's quads
    in the footprint FIFO, 112 behind) are allocated with their fills held, so every fill entry is
    in use. The L2 model then sends the first beat of every fill and after that the last beats on
    128 consecutive cycles in FIFO order. The head reads D after the first 16 lines are READY,
    finds the error and rewinds, and the refetch's PENDING waits behind the READY updates. In the
    cycle it lands, the state parity of D's tag line is flipped. The refetch's own closing update
    must end the head's watch: every result matches the model, DATA_DBE and REFETCH read 1, and
    every other error counter reads zero, as no lookup and no head check meets the bad state.
    """
    desc = Descriptor(fmt=RGBA8, width=1024, height=512)
    small = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc, small], [Sampler()], seed=82, page=PAGE_64K, latency=20, jitter=0,
                          interleave=True, walk_latency=WALK_LATENCY, walk_jitter=0, watchdog_cycles=3000)
    gate = BurstGate(env.memory)
    memory = env.memory
    await env.invalidate(INV_TEXEL_CACHE | INV_TLB)
    idle = count_snapshot(dut)

    # D resident, and its tag line read from the count its held fill leaves raised
    target = dict(texel_quad(small, 21, 13), desc=1)
    gate.shut = True
    env.send_warp(warp(63, [target]))
    keys = await settled(env, idle, lambda: len(gate.held) == 1)
    assert len(keys) == 1, f"D's quad holds tag lines {keys}"
    d_key = keys[0]
    gate.shut = False
    gate.release_all(env.clock.now + 1)
    await env.wait_done(20000)
    env.check()
    line = Line(env, warp(63, [target])[0])
    order, _ = await hold_fill_run(env, gate, idle, desc, small, line, target)
    marks = (len(memory.ar_log), len(memory.completed))
    landed = []

    async def flip_on_landing(limit=4000):
        # D is READY until the refetch's PENDING lands, which is its first change of state
        ready = line_state(dut, *d_key)
        for _ in range(limit):
            await FallingEdge(dut.clk)
            state = line_state(dut, *d_key)
            if state != ready:
                flip_state_parity(dut, *d_key)
                landed.append(env.clock.now)
                ended = sum(1 for _, arid, addr, _ in memory.completed[marks[1]:] if arid < REFETCH_ID and addr in order)
                refetch = [cycle for cycle, arid, _, _ in memory.ar_log[marks[0]:] if arid == REFETCH_ID]
                dut._log.info(f"D's state went from {ready} to {state} at cycle {env.clock.now}, its parity flipped then;"
                              f" {ended} of the {LINE_FILL_IDS} fills had ended, DATA_DBE counted at {detected},"
                              f" refetch AR at {refetch}")
                return

    detected = []

    async def note_detection(limit=4000):
        flop = error_counter_flop(dut, CNT_DATA_DBE)
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if handle_int(flop):
                detected.append(env.clock.now)
                return

    watcher = cocotb.start_soon(flip_on_landing())
    cocotb.start_soon(note_detection())
    gate.shut = False
    gate.release_all(env.clock.now + 1)
    await env.wait_done(20000)
    memory.pick = None
    await watcher

    lasts = sorted(cycle for cycle, arid, addr, _ in memory.completed[marks[1]:] if arid < REFETCH_ID and addr in order)
    refetches = [(cycle, addr) for cycle, arid, addr, _ in memory.ar_log[marks[0]:] if arid == REFETCH_ID]
    dut._log.info(f"last beats {lasts[0]} to {lasts[-1]}, refetch AR {[(c, hex(a)) for c, a in refetches]},"
                  f" PENDING of D landed at {landed}")
    assert len(lasts) == LINE_FILL_IDS and lasts[-1] - lasts[0] == LINE_FILL_IDS - 1, (
        f"the last beats of the {len(lasts)} fills did not come on consecutive cycles: {lasts[:4]} ... {lasts[-4:]}"
    )
    assert landed, "D's line state never changed, no refetch marked it PENDING"
    assert detected and detected[0] < lasts[-1], (
        f"DATA_DBE counted at {detected}, not before the last beat at {lasts[-1]}, so no READY run was ahead of PENDING"
    )
    problems = await outcome(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1})
    if [addr for _, addr in refetches] != [line.pa]:
        problems.append(f"refetch AR {[(c, hex(a)) for c, a in refetches]}, expected one to PA {line.pa:#x}")
    assert not problems, " | ".join(problems)
    await env.finish()


# Clear point with a fill outstanding

@cocotb.test()
async def test_clear_point_waits_for_fill(dut):
    """A clear point made while the fill of a line allocated by the stalled sub-pass is still held.

    Sixteen lockers hold one set of one tag bank through their real references, and a line X of
    another set is held the same way. The pair quad allocates line A in slot S of X's set and
    stalls on the locked set. INVALIDATE.TEXEL_CACHE is written, the lockers' and X's fills end,
    so the footprint FIFO drains, and one bit of S's line state (its parity) is flipped while A's
    fill F is held. F is held until INVALIDATE reads 0, or for about 600 cycles when the clear
    point waits for it. Lines of A's set are then sent one at a time until one is given slot S
    again (line B), F is let go and lands, and B's own fill comes last. Every result must match
    the model and every error counter must read zero, because no lookup and no head check meets
    S between the flip and the clear, which makes every line INVALID.
    """
    desc = Descriptor(fmt=RGBA8, width=256, height=256)
    env = await start_env(dut, [desc], [Sampler()], seed=81, latency=20, jitter=0, interleave=False,
                          walk_latency=WALK_LATENCY, walk_jitter=0, watchdog_cycles=6000)
    gate = BurstGate(env.memory)
    fill = (9, 50)
    fill_va = tile_va(desc, fill)
    fill_pa = env.mmu.translate(fill_va)
    own_page = {fill_va >> 12}
    target = set_of(fill_va)
    same_set = tiles_in_set(desc, (1, 0), target, range(0, 48), SET_WAYS, own_page)
    first, candidates = same_set[0], same_set[1:]
    lock_tiles = tiles_in_set(desc, (0, 0), (target + 1) % 4, range(0, 48), SET_WAYS + 1, own_page)
    lockers, newcomer = lock_tiles[:SET_WAYS], lock_tiles[SET_WAYS]
    newcomer_pa = env.mmu.translate(tile_va(desc, newcomer))

    await env.invalidate(INV_TEXEL_CACHE | INV_TLB)
    await zero_counters(env)
    idle = count_snapshot(dut)

    # lockers and X held by real references, their fills held back
    gate.shut = True
    holders = [warp(1, [tile_quad(desc, tile) for tile in lockers[:8]]),
               warp(2, [tile_quad(desc, tile) for tile in lockers[8:]]),
               warp(3, [tile_quad(desc, first)])]
    for beats in holders:
        env.send_warp(beats)
    keys = await settled(env, idle, lambda: len(gate.held) >= SET_WAYS + 1)
    groups = {}
    for bank, index in keys:
        groups.setdefault((bank, index // SET_WAYS), []).append((bank, index))
    locked = [group for group, members in groups.items() if len(members) == SET_WAYS]
    assert len(keys) == SET_WAYS + 1 and len(locked) == 1, f"lockers and X hold tag lines {keys}"
    first_key = next(key for key in keys if (key[0], key[1] // SET_WAYS) != locked[0])

    # A allocated, the sub-pass stalls on the locked set
    stalled = warp(40, [pair_quad(desc, fill, newcomer)])
    env.send_warp(stalled)
    keys = await settled(env, idle, lambda: gate.find(fill_pa) is not None)
    slot = next(iter(set(keys) - set(sum(groups.values(), []))), None)
    dut._log.info(f"lockers in {locked[0]}, X in {first_key}, A in {slot}")
    assert slot is not None and slot[0] == first_key[0] and slot[1] // SET_WAYS == first_key[1] // SET_WAYS, (
        f"line A took tag line {slot}, not a way of X's set {first_key}"
    )
    assert gate.find(newcomer_pa) is None, "the newcomer line was allocated, the sub-pass did not stall"
    fill_burst = gate.find(fill_pa)
    event_hook("locked_set")

    await env.write(REG_INVALIDATE, INV_TEXEL_CACHE)
    written = env.clock.now
    for burst in list(gate.held):
        if burst is not fill_burst:
            gate.release(burst, env.clock.now + 1)
    await wait_results(env, sum(holders, []))
    flip_state_parity(dut, *slot)
    flipped = env.clock.now

    cleared = None
    for _ in range(HOLD_READS):
        if not (await env.read(REG_INVALIDATE)) & INV_TEXEL_CACHE:
            cleared = env.clock.now
            break
    early = cleared is not None and fill_burst in gate.held
    if fill_burst in gate.held and not early:
        gate.release(fill_burst, env.clock.now + 1)
        for _ in range(4000):
            if not (await env.read(REG_INVALIDATE)) & INV_TEXEL_CACHE:
                cleared = env.clock.now
                break
        else:
            raise AssertionError("INVALIDATE.TEXEL_CACHE still busy 4,000 reads after the fill was let go")
    dut._log.info(f"invalidate written {written}, state flipped {flipped}, INVALIDATE read 0 by {cleared}")
    if early:
        dut._log.error(f"clear point taken with the fill of line A (PA {fill_pa:#x}) still held by the L2 model")

    # later lines of A's set, one at a time, until one is given S again
    repeated = await settled(env, idle, lambda: True)
    dut._log.info(f"after the clear the stalled sub-pass holds {repeated} by cycle {env.clock.now}")
    line_b = None
    for number, tile in enumerate(candidates):
        before = held_now(dut, idle)
        env.send_warp(warp(50 + number, [tile_quad(desc, tile)]))
        keys = await settled(env, idle, lambda: len(held_now(dut, idle)) > len(before))
        taken = sorted(set(keys) - set(before))
        dut._log.info(f"line {tile} sent, holds tag line {taken} by cycle {env.clock.now}")
        if taken == [slot]:
            line_b = (number, tile)
            break
    assert line_b is not None, f"no later line of A's set was given tag line {slot}; after the clear {repeated}"
    b_pa = env.mmu.translate(tile_va(desc, line_b[1]))
    dut._log.info(f"line B is tile {line_b[1]} at PA {b_pa:#x}, after the clear the stalled sub-pass holds {repeated}")

    if fill_burst in gate.held:
        gate.release(fill_burst, env.clock.now + 1)
        await ClockCycles(dut.clk, 40)
    b_burst = gate.find(b_pa)
    assert b_burst is not None, "the fill of line B is not held"
    for burst in list(gate.held):
        if burst is not b_burst:
            gate.release(burst, env.clock.now + 1)
    earlier = [beat for beat in env.driver.sent if beat.warp_id in range(50, 50 + line_b[0])]
    await wait_results(env, stalled + earlier)
    gate.shut = False
    gate.release_all(env.clock.now + 1)
    await env.wait_done(20000)

    problems = await outcome(env, {})
    if early:
        problems.append(f"INVALIDATE.TEXEL_CACHE read 0 at cycle {cleared} while the fill of line A"
                        f" (PA {fill_pa:#x}) was still held by the L2 model")
    assert not problems, " | ".join(problems)
    await env.finish()
