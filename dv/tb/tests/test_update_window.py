"""Line state updates at the end of a fill against a texel cache invalidate, the tag stage's own clear point and reset."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.texture import RGBA8, Descriptor, Sampler
from model.tmu import BUS_ERROR, FAULT_LINE_BUS, FAULT_XLATE, OK, XLATE_FAULT, Prediction, Record
from tmu_env.coverage import event_hook
from tmu_env.env import (
    CNT_BUS_ERROR,
    CNT_XLATE_FAULT,
    REG_FAULTQ_STATUS,
    REG_INVALIDATE,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_PERF_MISSES,
    REG_PERF_RBEATS,
    REG_STATUS,
    start_env,
)
from tmu_env.inject import CNT_META_ERROR, LINES_PER_TAG_BANK, counters, flip_count, handle_int, tag_bank
from tmu_env.memory import RESP_DECERR, RESP_OKAY, RESP_SLVERR
from tmu_env.stimulus import warp
from tmu_env.tiles import pair_quad, set_of, split_quad, tile_quad, tile_va, tiles_in_set
from tmu_env.timing import (
    NEVER,
    BurstGate,
    falling_at,
    held_walk,
    last_beat_cycle,
    release_walk,
    reset_at,
    walk_response_cycle,
    write_at,
)

SET_WAYS = 16
TAG_BANKS = 4
ERROR_COUNTERS = 14
INV_TEXEL_CACHE = 1
INV_TLB = 4
PARK_REPLAY = 1
KINDS = ("okay", "slverr", "decerr", "xlate")
RESPONSES = dict(slverr=RESP_SLVERR, decerr=RESP_DECERR)
# cycles from the last beat to the action, for the own clear point from the cycle in which the
# lock wait count reaches its limit to the last beat
OFFSETS = range(-4, 5)
# with the locked sub-pass first the clear point always waits for the allocator's FIFO entry,
# so the clear lands at the same distance from the last beat whatever the offset
LOCKED_FIRST_OFFSETS = (-4, 0, 4)
LEAD = 24
WALK_LATENCY = 30


# Geometry

class Geometry:
    """The line under test, lines that share its set, and a full set in another tag bank.

    The line under test (fill) is alone on its page, so its walk is its own. Lines of its
    set (hits, misses) are hit and allocated around its last beat, and the sixteen lockers
    fill one set of another tag bank, whose newcomer line then finds every way locked.
    """

    def __init__(self, desc):
        self.fill = (9, 50)
        fill_va = tile_va(desc, self.fill)
        own_page = {fill_va >> 12}
        target = set_of(fill_va)
        same_set = tiles_in_set(desc, (1, 0), target, range(0, 40), 10, own_page)
        self.hits = same_set[:6]
        self.misses = same_set[6:]
        lock_set = (target + 1) % 4
        lockers = tiles_in_set(desc, (0, 0), lock_set, range(0, 40), SET_WAYS + 1, own_page)
        self.lockers = lockers[:SET_WAYS]
        self.newcomer = lockers[SET_WAYS]
        self.lock_key = None


def count_snapshot(dut):
    """Every tag bank's reference-count words, as {(bank, line): value}."""
    values = {}
    for bank in range(TAG_BANKS):
        unit = tag_bank(dut, bank)
        for line in range(LINES_PER_TAG_BANK):
            values[(bank, line)] = handle_int(unit.count_code_q[line])
    return values


# Environment

async def window_env(dut, seed):
    desc = Descriptor(fmt=RGBA8, width=256, height=256)
    env = await start_env(dut, [desc], [Sampler()], seed=seed, latency=20, jitter=0, interleave=False,
                          walk_latency=WALK_LATENCY, walk_jitter=0, watchdog_cycles=4000)
    env.gate = BurstGate(env.memory)
    env.walk_faults = []
    env.mmu.listeners.append(lambda walk, fault: env.walk_faults.append(walk.vpn) if fault else None)
    geometry = Geometry(desc)
    await find_banks(env, desc, geometry)
    return env, desc, geometry


async def held_keys(env, before, count, limit=2000):
    """Tag lines whose count words moved, once count line bursts are held and the set is settled."""
    stable, keys = 0, []
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        now = [key for key, value in count_snapshot(env.dut).items() if value != before[key]]
        stable = stable + 1 if now == keys else 0
        keys = now
        if len(env.gate.held) >= count and stable >= 8:
            return keys
    raise AssertionError(f"{len(env.gate.held)} bursts held, lines {keys}")


async def find_banks(env, desc, geometry):
    """Holds the fills of the lockers and of the fill's set and reads which tag lines they took."""
    env.gate.shut = True
    before = count_snapshot(env.dut)
    send_tiles(env, desc, 1, geometry.lockers)
    lockers = await held_keys(env, before, SET_WAYS)
    env.gate.shut = False
    env.gate.release_all(env.clock.now + 1)
    await env.wait_done(20000)
    env.gate.shut = True
    before = count_snapshot(env.dut)
    send_tiles(env, desc, 3, geometry.hits + [geometry.fill])
    others = await held_keys(env, before, len(geometry.hits) + 1)
    env.gate.shut = False
    env.gate.release_all(env.clock.now + 1)
    await env.wait_done(20000)
    env.check()
    banks = {bank for bank, _ in lockers}
    sets = {index // SET_WAYS for _, index in lockers}
    env.dut._log.info(f"lockers in tag lines {sorted(lockers)}, the fill's set in {sorted(others)}")
    assert len(lockers) == SET_WAYS and len(banks) == 1 and len(sets) == 1, f"lockers in {sorted(lockers)}"
    assert len({bank for bank, _ in others}) == 1 and len({index // SET_WAYS for _, index in others}) == 1, (
        f"the fill's set is spread over {sorted(others)}"
    )
    assert {bank for bank, _ in others} != banks, "the fill's set and the locked set share a tag bank"
    geometry.lock_key = (banks.pop(), sets.pop())


def send_tiles(env, desc, first_warp_id, tiles):
    for start in range(0, len(tiles), 8):
        env.send_warp(warp(first_warp_id + start // 8, [tile_quad(desc, tile) for tile in tiles[start : start + 8]]))


async def clean(env):
    """Empty texel cache and TLB, zero counters, and the port counts they are compared with."""
    await env.invalidate(INV_TEXEL_CACHE | INV_TLB)
    await env.drain_faults()
    for index in range(ERROR_COUNTERS):
        await env.write(0x200 + 4 * index, 0)
    await env.write(REG_PERF_RBEATS, 0)
    await env.write(REG_PERF_MISSES, 0)
    return Marks(env)


class Marks:
    """Where the L2 and MMU logs stood when a case started."""

    def __init__(self, env):
        self.ars = len(env.memory.ar_log)
        self.completed = len(env.memory.completed)
        self.r_beats = env.memory.r_beats
        self.walk_faults = len(env.walk_faults)


class Case:
    def __init__(self, env, desc, geometry, kind, offset):
        self.env = env
        self.desc = desc
        self.geometry = geometry
        self.kind = kind
        self.offset = offset
        self.fill_va = tile_va(desc, geometry.fill)
        self.fill_pa = env.mmu.translate(self.fill_va)
        self.last = None
        self.clear_cycle = None

    def name(self, action):
        return f"{action} {self.kind} offset {self.offset:+d}"

    def arm(self):
        """Makes the fill under test fail as its kind says, and holds its burst or walk."""
        env = self.env
        if self.kind in RESPONSES:
            env.memory.add_error(self.fill_pa, 128, RESPONSES[self.kind])
        if self.kind == "xlate":
            env.mmu.set_fault(self.fill_va)
            env.mmu.latency = NEVER
        env.gate.shut = True

    async def catch(self, limit=2000):
        """Waits for the fill's AR or walk and keeps it back; returns it."""
        env = self.env
        for _ in range(limit):
            await RisingEdge(env.dut.clk)
            if self.kind == "xlate":
                held = held_walk(env.mmu, self.fill_va >> 12)
                if held is not None:
                    env.mmu.latency = WALK_LATENCY
                    return held
            else:
                held = env.gate.find(self.fill_pa)
                if held is not None:
                    # the response was chosen at the AR, so later fills of the line return OKAY
                    env.memory.clear_errors()
                    return held
        raise AssertionError(f"no fill of line {self.fill_va:#x} within {limit} cycles")

    def release(self, held, last):
        """Lets the fill's last beat (or its walk response) be taken at edge last."""
        self.last = last
        if self.kind == "xlate":
            release_walk(held, last - walk_response_cycle(0))
        else:
            self.env.gate.release(held, last - last_beat_cycle(0))
        cocotb.start_soon(self._after_last())

    async def _after_last(self):
        env = self.env
        await falling_at(env, self.last)
        env.gate.shut = False
        env.gate.release_all(self.last + 1)
        if self.kind == "xlate":
            env.mmu.clear_fault(self.fill_va)

    def check_last(self, marks):
        """The last beat or walk response came at the planned edge."""
        env = self.env
        if self.kind == "xlate":
            seen = [cycle for cycle, _, vpn in env.mmu.response_log if vpn == self.fill_va >> 12]
        else:
            seen = [cycle for cycle, _, addr, _ in env.memory.completed[marks.completed :] if addr == self.fill_pa]
        assert self.last in seen, f"last beat of the fill at {seen}, planned for edge {self.last}"

    async def watch_clear(self, limit):
        """Notes the first cycle from now on in which the tag stage clears the cache."""
        dut = self.env.dut
        for _ in range(limit):
            await RisingEdge(dut.clk)
            if dut.u_tag.clear_q.value == 1:
                self.clear_cycle = self.env.clock.now
                return

    def fills_after(self, edge):
        return [(c, i) for c, i, a, _ in self.env.memory.ar_log if a == self.fill_pa and i < 0x80 and c > edge]

    async def check_counts(self, marks, meta):
        """Error counters against the ports, PERF_RBEATS and PERF_MISSES against the L2 and MMU logs."""
        env = self.env
        values = await counters(env, *range(ERROR_COUNTERS))
        failing = [entry for entry in env.memory.completed[marks.completed :] if entry[3] != RESP_OKAY]
        faults = len(env.walk_faults) - marks.walk_faults
        want = [0] * ERROR_COUNTERS
        want[CNT_BUS_ERROR] = len(failing)
        want[CNT_XLATE_FAULT] = faults
        want[CNT_META_ERROR] = meta
        rbeats = await env.read(REG_PERF_RBEATS)
        misses = await env.read(REG_PERF_MISSES)
        line_ars = sum(1 for _, arid, _, _ in env.memory.ar_log[marks.ars :] if arid < 0x80)
        wrong = {n: (values[n], want[n]) for n in range(ERROR_COUNTERS) if values[n] != want[n]}
        if rbeats != env.memory.r_beats - marks.r_beats:
            wrong["PERF_RBEATS"] = (rbeats, env.memory.r_beats - marks.r_beats)
        # every allocation starts one fill, or one walk that faults (the faulting page holds one line)
        if misses != line_ars + faults:
            wrong["PERF_MISSES"] = (misses, line_ars + faults)
        assert not wrong, f"counters (read, expected) by index: {wrong}"

    def expected_records(self, marks, parked_warp=None):
        env = self.env
        records = [
            Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, env.line_va(addr), 0)
            for _, arid, addr, resp in env.memory.completed[marks.completed :]
            if resp != RESP_OKAY and arid < 0x80
        ]
        if parked_warp is not None:
            records.append(Record(FAULT_XLATE, XLATE_FAULT, 0, parked_warp, self.fill_va, 0, parked=True))
        return records


def assert_counts_clear(dut):
    """With nothing in flight after a clear point, every count word holds the code of zero."""
    values = count_snapshot(dut)
    words = list(values.values())
    zero = max(set(words), key=words.count)
    odd = sorted(key for key, value in values.items() if value != zero)
    assert zero is not None and not odd, f"count words other than {zero}: {odd[:8]}"


async def wait_invalidate(env, limit=4000):
    for _ in range(limit):
        if not (await env.read(REG_INVALIDATE)) & INV_TEXEL_CACHE:
            return env.clock.now
    raise AssertionError(f"INVALIDATE still busy after {limit} reads")


async def wait_unparked(env, limit=20000):
    """Waits for every result, failing at once if a warp parks, because none of these quads may."""
    for _ in range(0, limit, 16):
        await ClockCycles(env.dut.clk, 16)
        if not env.driver.busy and env.scoreboard.outstanding == 0:
            await env.wait_done(100)
            return
        parked = await env.read(REG_PARK_VALID)
        if parked:
            record = await env.read_fault()
            raise AssertionError(f"a warp parked (PARK_VALID {parked:#x}), head record {record}")
    raise AssertionError(f"{env.scoreboard.outstanding} beats without a result after {limit} cycles")


def lock_set(env, geometry):
    bank, index = geometry.lock_key
    for way in range(SET_WAYS):
        flip_count(env.dut, bank, SET_WAYS * index + way, [1, 6])


async def clear_near_last(env, case, held, offset, action):
    """Releases the held fill and places the invalidate write, or the own clear point, at the offset."""
    if action == "invalidate":
        last = env.clock.now + 16
        case.release(held, last)
        await write_at(env, REG_INVALIDATE, INV_TEXEL_CACHE, last + offset)
        await wait_invalidate(env)
        return
    limit = int(env.dut.u_tag.LOCK_WAIT.value)
    await ClockCycles(env.dut.clk, limit - 8 * LEAD)
    for _ in range(4 * limit):
        await RisingEdge(env.dut.clk)
        count = int(env.dut.u_tag.lock_wait_q.value)
        if count >= limit - LEAD:
            break
    else:
        raise AssertionError("the lock wait count never came near its limit, the quad did not wait")
    reached = env.clock.now + (limit - count)
    case.release(held, reached + offset)


# Stalled: the fill's quad waits at the tag stage on a locked set, so a clear point comes
# in the cycles right after the fill's state update, with no footprint FIFO entry to drain.

async def stalled_case(env, desc, geometry, kind, offset, action):
    case = Case(env, desc, geometry, kind, offset)
    marks = await clean(env)
    send_tiles(env, desc, 1, geometry.lockers + geometry.hits)
    await env.wait_done(20000)
    lock_set(env, geometry)
    case.arm()
    waiting = warp(40, [pair_quad(desc, geometry.fill, geometry.newcomer)])
    env.send_warp(waiting)
    behind = [tile_quad(desc, tile) for tile in geometry.hits] + [tile_quad(desc, geometry.fill),
                                                                  tile_quad(desc, geometry.lockers[0])]
    env.send_warp(warp(41, behind))
    held = await case.catch()
    event_hook("locked_set")
    watch = cocotb.start_soon(case.watch_clear(8000))
    await clear_near_last(env, case, held, offset, action)
    await wait_unparked(env)
    await watch
    fills = case.fills_after(case.last)
    env.dut._log.info(
        f"{case.name(action)}: last beat {case.last}, clear {case.clear_cycle}, fills of the line after it {fills}"
    )
    env.check()
    case.check_last(marks)
    assert case.clear_cycle is not None, "no clear point"
    assert len(fills) == 1, f"line {case.fill_va:#x} filled {len(fills)} times after the clear, expected once"
    await case.check_counts(marks, SET_WAYS)
    env.compare_records(await env.drain_faults(), case.expected_records(marks))
    assert_counts_clear(env.dut)


# Split: the fill's line is allocated by a quad of its own, and the next quad's pass splits into a
# sub-pass on that line and one on the locked set. The order of the two sub-passes is free, so the
# second quad either takes the fill's outcome or looks the line up after the clear and reads it again.

SPLIT_KINDS = ("okay", "slverr", "xlate")
ALLOCATOR, SPLIT, BEHIND = 42, 43, 44


async def wait_replaying(env, limit=20000):
    """Waits for every result, replaying each warp that parks, and returns the parked warp ids in order."""
    parked, waiting = [], set()
    for _ in range(0, limit, 16):
        await ClockCycles(env.dut.clk, 16)
        if not env.driver.busy and env.scoreboard.outstanding == 0:
            await env.wait_done(100)
            return parked
        valid = await env.read(REG_PARK_VALID)
        waiting &= {slot for slot in range(16) if valid >> slot & 1}
        for slot in range(16):
            if valid >> slot & 1 and slot not in waiting:
                info = await env.read(0x100 + 16 * slot)
                parked.append((info >> 5) & 0x3F)
                waiting.add(slot)
                await env.write(REG_PARK_CMD, slot | (PARK_REPLAY << 4))
    raise AssertionError(f"{env.scoreboard.outstanding} beats without a result after {limit} cycles")


async def split_case(env, desc, geometry, kind, offset, action, locked_first=False):
    case = Case(env, desc, geometry, kind, offset)
    marks = await clean(env)
    send_tiles(env, desc, 1, geometry.lockers + geometry.hits)
    await env.wait_done(20000)
    lock_set(env, geometry)
    case.arm()
    env.send_warp(warp(ALLOCATOR, [tile_quad(desc, geometry.fill)]))
    # the locked line on lanes 0 and 1 puts its sub-pass first, and no quad behind reads the line
    if locked_first:
        split = split_quad(desc, geometry.newcomer, geometry.fill)
        behind = geometry.hits + [geometry.lockers[0]]
    else:
        split = split_quad(desc, geometry.fill, geometry.newcomer)
        behind = geometry.hits + [geometry.fill, geometry.lockers[0]]
    env.send_warp(warp(SPLIT, [split]))
    env.send_warp(warp(BEHIND, [tile_quad(desc, tile) for tile in behind]))
    held = await case.catch()
    event_hook("locked_set")
    watch = cocotb.start_soon(case.watch_clear(8000))

    # the allocator always holds the line in the FIFO, the split quad only when its line's sub-pass went first
    if kind in RESPONSES:
        env.scoreboard.expect(ALLOCATOR, 0, Prediction(BUS_ERROR, 0))

    def line_first(beat, result, expected):
        if (beat.warp_id, beat.beat) == (SPLIT, 0):
            return Prediction(BUS_ERROR, 0)
        return None

    alternate = kind in RESPONSES and not locked_first
    if alternate:
        env.scoreboard.alternates.append(line_first)
    try:
        await clear_near_last(env, case, held, offset, action)
        if kind == "xlate":
            parked = await wait_replaying(env)
        else:
            await wait_unparked(env)
            parked = []
    finally:
        if alternate:
            env.scoreboard.alternates.remove(line_first)
    await watch
    fills = case.fills_after(case.last)
    split_beat = next(beat for beat in reversed(env.driver.sent) if (beat.warp_id, beat.beat) == (SPLIT, 0))
    split_status = getattr(getattr(split_beat, "result", None), "status", None)
    env.dut._log.info(
        f"{case.name('split ' + action)}: last beat {case.last}, clear {case.clear_cycle}, fills of the line after"
        f" it {fills}, split quad status {split_status}, parked warps {parked}"
    )
    if locked_first:
        # nothing else reads the line after the clear, so the split quad's own lookup fetched it
        assert split_status == OK and SPLIT not in parked and len(fills) == 1, (
            f"split quad status {split_status}, parked warps {parked}, fills of the line after the clear {fills}:"
            " the line's sub-pass was looked up first"
        )
    env.check()
    case.check_last(marks)
    assert case.clear_cycle is not None, "no clear point"
    assert len(fills) == 1, f"line {case.fill_va:#x} filled {len(fills)} times after the clear, expected once"
    if kind == "xlate":
        assert sorted(parked) in ([ALLOCATOR], [ALLOCATOR, SPLIT]), (
            f"parked warps {parked}: the allocator must park, and the split quad may park with it"
        )
    await case.check_counts(marks, SET_WAYS)
    # parked records are made at result return, where the allocator comes first
    records = case.expected_records(marks)
    records += [Record(FAULT_XLATE, XLATE_FAULT, 0, number, case.fill_va, 0, parked=True) for number in sorted(parked)]
    env.compare_records(await env.drain_faults(), records)
    assert_counts_clear(env.dut)


# Streaming: the fill's quads wait in the footprint FIFO while other quads hit and allocate
# lines of the same set around the fill's last beat.

def window_warps(desc, geometry, first_warp_id):
    hits = [tile_quad(desc, tile) for tile in geometry.hits]
    return [
        warp(first_warp_id, hits + [tile_quad(desc, geometry.misses[0])]),
        warp(first_warp_id + 1, list(reversed(hits)) + [tile_quad(desc, geometry.misses[1])]),
        warp(first_warp_id + 2, [tile_quad(desc, geometry.misses[2]), tile_quad(desc, geometry.misses[3])] + hits),
    ]


async def send_at(env, beats, edge):
    await falling_at(env, edge)
    env.send_warp(beats)


async def streaming_case(env, desc, geometry, kind, offset, action):
    case = Case(env, desc, geometry, kind, offset)
    marks = await clean(env)
    send_tiles(env, desc, 1, geometry.hits)
    await env.wait_done(20000)
    case.arm()
    first = warp(50, [tile_quad(desc, geometry.fill)] + [tile_quad(desc, tile) for tile in geometry.hits])
    env.send_warp(first)
    held = await case.catch()
    last = env.clock.now + 20
    case.release(held, last)
    for beats, lead in zip(window_warps(desc, geometry, 51), (12, 6, 0)):
        # no warp goes out into the reset
        if action != "reset" or last - lead < last + offset - 1:
            cocotb.start_soon(send_at(env, beats, last - lead))
    if kind in RESPONSES:
        # the first warp's quad holds the failing line
        env.scoreboard.expect(50, 0, Prediction(BUS_ERROR, 0))
    if action == "invalidate":
        await write_at(env, REG_INVALIDATE, INV_TEXEL_CACHE, last + offset)
        await wait_invalidate(env)
        parked = None
        if kind == "xlate":
            parked = await replay_parked(env)
        await env.wait_done(20000)
        env.check()
        case.check_last(marks)
        # every lookup after the clear misses, so the line is fetched once more (by the replay after a fault)
        env.send_warp(warp(60, [tile_quad(desc, geometry.fill)] * 2 + [tile_quad(desc, t) for t in geometry.hits]))
        await env.wait_done(20000)
        env.check()
        fills = case.fills_after(case.last)
        env.dut._log.info(f"{case.name(action)}: last beat {case.last}, fills of the line after it {fills}")
        assert len(fills) == 1, f"line {case.fill_va:#x} not fetched once after the invalidate: {fills}"
        await case.check_counts(marks, 0)
        env.compare_records(await env.drain_faults(), case.expected_records(marks, parked))
    else:
        await reset_at(env, last + offset)
        await after_reset(env, desc, geometry, case)


async def replay_parked(env, limit=400):
    """Replays the warp parked on the faulting line, whose page is mapped by now, and returns its warp id."""
    for _ in range(limit):
        valid = await env.read(REG_PARK_VALID)
        if valid:
            break
    else:
        raise AssertionError("the warp whose quad reads the faulting line was never parked")
    slot = valid.bit_length() - 1
    info = await env.read(0x100 + 16 * slot)
    await env.write(REG_PARK_CMD, slot | (PARK_REPLAY << 4))
    return (info >> 5) & 0x3F


async def after_reset(env, desc, geometry, case):
    """After the reset: reset values, then the same lines fetched again and checked."""
    from test_smoke import check_credit_window

    env.memory.clear_errors()
    env.mmu.clear_fault(case.fill_va)
    env.mmu.latency = WALK_LATENCY
    env.gate.shut = False
    env.gate.release_all(env.clock.now + 1)
    await ClockCycles(env.dut.clk, 40)
    check_credit_window(env.credit_edges)
    marks = Marks(env)
    values = await counters(env, *range(ERROR_COUNTERS))
    assert not any(values), f"error counters after reset {values}"
    assert (await env.read(REG_FAULTQ_STATUS)) == 0, "fault queue not empty after reset"
    assert (await env.read(REG_PARK_VALID)) == 0, "a park slot in use after reset"
    assert (await env.read(REG_STATUS)) & 0xF == 1, "STATUS not IDLE alone after reset"
    await env.start_tables()
    await env.set_counts(1, 1)
    env.send_warp(warp(60, [tile_quad(desc, geometry.fill)] * 2 + [tile_quad(desc, t) for t in geometry.hits]))
    await env.wait_done(20000)
    env.check()
    fills = [entry for entry in env.memory.ar_log[marks.ars :] if entry[2] == case.fill_pa]
    env.dut._log.info(f"{case.name('reset')}: last beat {case.last}, fills of the line after the reset {fills}")
    assert len(fills) == 1, f"line {case.fill_va:#x} not fetched once after the reset: {fills}"
    rbeats = await env.read(REG_PERF_RBEATS)
    assert rbeats == env.memory.r_beats - marks.r_beats, f"PERF_RBEATS {rbeats} after the reset"
    values = await counters(env, *range(ERROR_COUNTERS))
    assert not any(values), f"error counters after clean traffic {values}"


# Tests

async def recover(env, fill_va, limit=200):
    """After a failed case: replays a parked warp, waits for every result and forgets the mismatches."""
    env.memory.clear_errors()
    env.mmu.clear_fault(fill_va)
    env.mmu.latency = WALK_LATENCY
    env.gate.shut = False
    env.gate.release_all(env.clock.now + 1)
    for _ in range(limit):
        parked = await env.read(REG_PARK_VALID)
        if parked:
            await env.write(REG_PARK_CMD, (parked.bit_length() - 1) | (PARK_REPLAY << 4))
        elif not env.driver.busy and env.scoreboard.outstanding == 0:
            break
        await ClockCycles(env.dut.clk, 50)
    else:
        raise AssertionError(f"{env.scoreboard.outstanding} beats still without a result after a failed case")
    env.scoreboard.errors.clear()
    env.scoreboard.overrides.clear()


async def sweep(env, desc, geometry, kind, run_case, action, offsets=OFFSETS):
    """Runs every offset, so that one failing offset does not hide the others, and fails with all of them."""
    failures = []
    for offset in offsets:
        try:
            await run_case(env, desc, geometry, kind, offset, action)
        except AssertionError as error:
            failures.append(f"offset {offset:+d}: {str(error).splitlines()[0][:240]}")
            env.dut._log.error(f"{kind} offset {offset:+d} failed: {error}")
            await recover(env, tile_va(desc, geometry.fill))
    assert not failures, f"{len(failures)} of {len(offsets)} offsets failed: " + " | ".join(failures)
    await env.finish()


@cocotb.test()
@cocotb.parametrize(kind=KINDS)
async def test_invalidate_stalled_quad(dut, kind):
    """A texel cache invalidate written from four cycles before to four after the last beat of a line whose
    quad waits at the tag stage on a locked set."""
    env, desc, geometry = await window_env(dut, 71)
    await sweep(env, desc, geometry, kind, stalled_case, "invalidate")


@cocotb.test()
@cocotb.parametrize(kind=KINDS)
async def test_invalidate_hits_on_set(dut, kind):
    """A texel cache invalidate written from four cycles before to four after a fill's last beat, while
    other quads hit and allocate lines of its set."""
    env, desc, geometry = await window_env(dut, 72)
    await sweep(env, desc, geometry, kind, streaming_case, "invalidate")


@cocotb.test()
@cocotb.parametrize(kind=KINDS)
async def test_own_clear_near_last_beat(dut, kind):
    """The tag stage's own clear point requested from four cycles before to four after the last beat of the
    line that its waiting quad allocated."""
    env, desc, geometry = await window_env(dut, 73)
    await sweep(env, desc, geometry, kind, stalled_case, "own")


@cocotb.test()
@cocotb.parametrize(kind=KINDS)
async def test_reset_near_last_beat(dut, kind):
    """Reset from four cycles before to four after a fill's last beat, with hits on its set."""
    env, desc, geometry = await window_env(dut, 74)
    await sweep(env, desc, geometry, kind, streaming_case, "reset")


@cocotb.test()
@cocotb.parametrize(kind=SPLIT_KINDS)
async def test_split_pass_invalidate(dut, kind):
    """A texel cache invalidate near a fill's last beat while a quad whose pass is split has one sub-pass on
    the line and one waiting on a locked set."""
    env, desc, geometry = await window_env(dut, 75)
    await sweep(env, desc, geometry, kind, split_case, "invalidate")


@cocotb.test()
@cocotb.parametrize(kind=SPLIT_KINDS)
async def test_split_pass_own_clear(dut, kind):
    """The tag stage's own clear point near a fill's last beat, with the split quad waiting on the locked set."""
    env, desc, geometry = await window_env(dut, 76)
    await sweep(env, desc, geometry, kind, split_case, "own")


async def locked_first_case(env, desc, geometry, kind, offset, action):
    await split_case(env, desc, geometry, kind, offset, action, locked_first=True)


@cocotb.test()
@cocotb.parametrize(kind=SPLIT_KINDS, action=("invalidate", "own"))
async def test_split_pass_locked_first(dut, kind, action):
    """The split pass with its pairs of lanes swapped, so the locked sub-pass is looked up first and the
    line's sub-pass only after the clear point."""
    env, desc, geometry = await window_env(dut, 77)
    await sweep(env, desc, geometry, kind, locked_first_case, action, LOCKED_FIRST_OFFSETS)
