"""Directed tests for the counterexamples found by the Murphi models of the texel cache."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_GRAD, SAMPLE_LOD
from model.texture import MIP_LINEAR, RGBA8, Descriptor, Sampler
from model.tmu import DATA_ERROR, FAULT_DATA, FAULT_XLATE, XLATE_FAULT, Prediction, Record
from tmu_env.coverage import event_hook
from tmu_env.env import REG_INVALIDATE, REG_PARK_CMD, REG_PARK_VALID, start_env
from tmu_env.inject import (
    ALL_WORDS,
    CNT_DATA_DBE,
    CNT_FIFO_DBE,
    CNT_META_ERROR,
    CNT_REFETCH,
    CNT_STATE_PARITY,
    CNT_TAG_PARITY,
    DATA_BITS,
    LINES_PER_TAG_BANK,
    REFETCH_ID,
    SLOTS,
    WORD_BITS,
    DataStore,
    Line,
    RamWatch,
    clear_counters,
    counters,
    flip,
    flip_count,
    flip_state_parity,
    handle_int,
    run_warp,
    tag_bank,
    texel_quad,
)
from tmu_env.stimulus import beat, warp

PARK_CANCEL = 2
INVALIDATE_TEXEL_CACHE = 1
# minor-axis footprint in texels, small enough that sixteen probes stay in one 8x4 tile
MINOR_STEP = 0.25
TAG_BANKS = 4


def texel_warp(warp_id, desc, x, y, desc_index=0):
    return warp(warp_id, [dict(texel_quad(desc, x, y), desc=desc_index)] * 8)


def tile_quad(desc, tiles, desc_index=0):
    """Four lanes on four lines, one texel of each listed 8x4 tile."""
    s, t = [], []
    for lane, (tx, ty) in enumerate(tiles):
        x = 8 * tx + 4 * (lane & 1)
        y = 4 * ty + (lane >> 1)
        s.append((x + 0.5) / desc.width)
        t.append((y + 0.5) / desc.height)
    return dict(op=SAMPLE_LOD, s=s, t=t, desc=desc_index)


def warm_quads(desc, count, desc_index=0):
    """Quads that bring count distinct lines of desc into the cache, four per quad."""
    columns = desc.width // 8
    quads = []
    for number in range(count // 4):
        tx = 2 * (number % (columns // 2))
        ty = 2 * (number // (columns // 2))
        quads.append(tile_quad(desc, [(tx, ty), (tx + 1, ty), (tx, ty + 1), (tx + 1, ty + 1)], desc_index))
    return quads


async def run_quads_as_warps(env, quads, first_warp_id, limit=100000):
    for start in range(0, len(quads), 8):
        env.send_warp(warp((first_warp_id + start // 8) % 64, quads[start : start + 8]))
    await env.wait_done(limit)


def aniso_quad(desc, x, y, ratio, desc_index=0, samp_index=1):
    """SAMPLE_GRAD with every lane on texel (x, y) of level 0 and an x footprint ratio times its y footprint."""
    s = [(x + 0.5) / desc.width] * 4
    t = [(y + 0.5) / desc.height] * 4
    grad = [ratio * MINOR_STEP / desc.width, 0.0, 0.0, 0.0, MINOR_STEP / desc.height, 0.0]
    return dict(op=SAMPLE_GRAD, s=s, t=t, grad=[grad] * 4, desc=desc_index, samp=samp_index)


def probe_quad(env, desc, x, y, count, desc_index=0, samp_index=1):
    """An anisotropic quad with count passes whose every probe reads the line of (x, y)."""
    for offset in (0.5, 0.25, 0.75, 0.1, 0.9, 0.0):
        ratio = max(1.0, count - offset)
        quad = aniso_quad(desc, x, y, ratio, desc_index, samp_index)
        prediction = env.model.predict(beat(0, 0, **quad))
        if prediction.lanes[0].plan.count == count and len(prediction.lines) == 1:
            return quad
    raise AssertionError(f"no gradient gives {count} probes inside one line")


def idle_counts(dut):
    """Every tag bank's reference-count words, as {(bank, line): value}."""
    values = {}
    for bank in range(TAG_BANKS):
        unit = tag_bank(dut, bank)
        for index in range(LINES_PER_TAG_BANK):
            values[(bank, index)] = handle_int(unit.count_code_q[index])
    return values


def held_now(dut, idle, bank=None):
    """Lines whose count word differs from its idle value, so some FIFO entry uses them."""
    now = idle_counts(dut)
    return [key for key, value in now.items() if value != idle[key] and (bank is None or key[0] == bank)]


async def wait_held(dut, idle, beats, settle=30, limit=3000):
    """Held lines once every beat is accepted and some line is held, settle cycles later."""
    for _ in range(limit):
        await RisingEdge(dut.clk)
        if all(b.accepted_cycle >= 0 for b in beats) and held_now(dut, idle):
            break
    else:
        raise AssertionError("the warp holds no line")
    await ClockCycles(dut.clk, settle)
    return held_now(dut, idle)


async def wait_accepted(dut, beats, settle=40, limit=5000):
    for _ in range(limit):
        if all(b.accepted_cycle >= 0 for b in beats):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError("beats were never accepted")
    await ClockCycles(dut.clk, settle)


def store_bank0(dut):
    """Data words of bank 0 of every slot, as (low, high) or None."""
    words = []
    for slot in range(SLOTS):
        value = handle_int(dut.u_data.u_store.g_bank[0].u_bank.u_ram.mem[slot])
        if value is None:
            words.append(None)
        else:
            words.append((value & ((1 << DATA_BITS) - 1), (value >> WORD_BITS) & ((1 << DATA_BITS) - 1)))
    return words


def bank0_key(data):
    return int.from_bytes(data[0:8], "little"), int.from_bytes(data[8:16], "little")


async def poll_then_park_command(env, command, delay=0, limit=4000):
    """Reads PARK_VALID back to back and writes PARK_CMD delay cycles after a slot shows."""
    dut = env.dut
    await env.apb.wait()
    await ClockCycles(dut.clk, 2)
    dut.pwrite.value = 0
    dut.paddr.value = REG_PARK_VALID
    valid = 0
    for _ in range(limit):
        dut.psel.value = 1
        dut.penable.value = 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        await RisingEdge(dut.clk)
        valid = int(dut.prdata.value) & 0xFFFF
        if valid:
            break
    dut.psel.value = 0
    dut.penable.value = 0
    assert valid, "no warp was parked"
    slot = (valid & -valid).bit_length() - 1
    seen = env.clock.now
    if delay:
        await ClockCycles(dut.clk, delay)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = REG_PARK_CMD
    dut.pwdata.value = slot | (command << 4)
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    return slot, seen


# Environments

async def cache_env(dut, seed, extra=(), samplers=None, **options):
    """A 256x256 RGBA8 texture that can fill every set, plus the extra descriptors, each on fresh pages."""
    big = Descriptor(fmt=RGBA8, width=256, height=256)
    textures = [big] + list(extra)
    samplers = samplers or [Sampler(), Sampler(max_aniso=16)]
    env = await start_env(dut, textures, samplers, seed=seed, **options)
    return env, big


def walk_pending(env, va):
    """True while the walk of the page of va has been requested and not answered."""
    vpn = va >> 12
    asked = [c for c, _, v in env.mmu.walk_log if v == vpn]
    answered = [c for c, _, v in env.mmu.response_log if v == vpn]
    return bool(asked) and len(answered) < len(asked)


# Tests

@cocotb.test()
async def test_stale_slot_address_refetch(dut):
    """A line whose state parity goes bad while its walk is outstanding returns its own data.

    Every set is filled first, so the slot the line takes held another line whose address was
    recorded. The walk is made slow, the eight quads of one warp are tagged on the line, and
    then its state parity is flipped. The refetch must wait for the fill and read the line's own
    address, so every result is the line's data.
    """
    target = Descriptor(fmt=RGBA8, width=64, height=64)
    env, big = await cache_env(dut, 301, extra=[target], watchdog_cycles=8000)
    await run_quads_as_warps(env, warm_quads(big, 1024), 0)
    env.check()
    previous = store_bank0(dut)
    warm_lines = {}
    for quad in warm_quads(big, 1024):
        for va in env.model.predict(beat(0, 0, **quad)).lines:
            warm_lines[bank0_key(env.memory.read(env.mmu.translate(va), 16))] = va

    # the descriptor comes in through a line on the texture's last page
    await run_warp(env, texel_warp(39, target, 60, 60, desc_index=1))
    beats = texel_warp(40, target, 10, 5, desc_index=1)
    line = Line(env, beats[0])
    await clear_counters(env, CNT_STATE_PARITY, CNT_REFETCH, CNT_TAG_PARITY, CNT_DATA_DBE)
    env.mmu.latency, env.mmu.jitter = 600, 0
    idle = idle_counts(dut)
    ars = len(env.memory.ar_log)
    env.send_warp(beats)
    held = await wait_held(dut, idle, beats)
    assert len(held) == 1, f"lines held by the warp: {held}"
    assert walk_pending(env, line.va), "the walk was answered before the injection, the case did not arise"
    assert not any(addr == line.pa for _, _, addr, _ in env.memory.ar_log[ars:]), "the fill was issued early"
    bank, index = held[0]
    flip_state_parity(dut, bank, index)
    dut._log.info(f"line {line.va:#x} at tag bank {bank} line {index}, state parity flipped at {env.clock.now}")

    await env.wait_done(20000)
    env.mmu.latency = 30
    env.check()
    slots = DataStore(dut).line_slots(line.data)
    assert slots, "the line is not in the data store"
    before = [previous[slot] for slot in slots]
    dut._log.info(f"slots {slots}, held before: {[hex(warm_lines[w]) if w in warm_lines else w for w in before]}")
    assert any(word in warm_lines for word in before), "the slot held no earlier line, the stale address was not set up"
    fills = [(c, i) for c, i, a, _ in env.memory.ar_log[ars:] if a == line.pa and i != REFETCH_ID]
    refetches = [(c, hex(a)) for c, i, a, _ in env.memory.ar_log[ars:] if i == REFETCH_ID]
    done = [c for c, i, a, _ in env.memory.completed if a == line.pa and i != REFETCH_ID]
    state, refetch = await counters(env, CNT_STATE_PARITY, CNT_REFETCH)
    dut._log.info(f"fill AR {fills}, fill done {done}, refetch AR {refetches}, STATE_PARITY {state}, REFETCH {refetch}")
    assert all(addr == hex(line.pa) for _, addr in refetches), f"refetch from another address: {refetches}"
    assert (state, refetch) == (1, 1), f"STATE_PARITY {state}, REFETCH {refetch}, expected one detection and one refetch"
    assert refetches and done and refetches[0][0] > done[0], "the refetch did not wait for the fill that owned the slot"


@cocotb.test()
async def test_cancel_before_park_applied(dut):
    """CANCEL written as soon as the park shows returns beats 0 to 7 as XLATE_FAULT in beat order.

    Beat 0 reads an unmapped page and parks the warp. PARK_VALID is read back to back and
    CANCEL is written 0 to 8 cycles after the slot shows. The later beats are held at the
    shader until the command is written, so the warp has no beat in flight as in the model,
    or they are sent at once and are in flight behind the fault.
    """
    good = Descriptor(fmt=RGBA8, width=64, height=64)
    env, big = await cache_env(dut, 302, extra=[good])
    unmapped = big.base + 128 * 32 * 60
    env.mmu.unmap(unmapped & ~0xFFF, 4096)
    expected = []
    cases = [(held, delay) for held in (True, False) for delay in (0, 1, 3, 8)]
    for number, (held, delay) in enumerate(cases):
        warp_id = 20 + number
        quads = [dict(texel_quad(big, 5, 60 * 4 + 1))] + [dict(texel_quad(good, 3 + number, 7), desc=1)] * 7
        beats = warp(warp_id, quads)
        prediction = env.model.predict(beats[0])
        assert prediction.status == XLATE_FAULT, "beat 0 does not fault"
        expected.append(Record(FAULT_XLATE, XLATE_FAULT, 0, warp_id, prediction.record.address, 0, parked=True,
                               candidates=prediction.record.candidates))
        env.scoreboard.cancel(warp_id, 0)
        if held:
            env.driver.blocked.add((warp_id, 1))
        env.send_warp(beats)
        slot, seen = await poll_then_park_command(env, PARK_CANCEL, delay)
        env.driver.blocked.discard((warp_id, 1))
        await env.wait_done(20000)
        order = [r.beat for r in env.monitor.results if r.warp_id == warp_id]
        dut._log.info(f"held {held} delay {delay}: park slot {slot} seen at {seen}, result beats {order}")
        assert order == list(range(8)), f"results of warp {warp_id} in beat order {order}"
    env.check()
    records = await env.drain_faults()
    env.compare_records(records, expected)
    assert (await env.read(REG_PARK_VALID)) == 0, "a park slot is still in use"


@cocotb.test()
async def test_invalidate_with_quad_stalled_at_tag(dut):
    """A texel cache invalidate completes while a quad waits at TAG for a way, and the quad then allocates.

    Every set is filled, and every reference-count word of every tag bank is given a double-bit
    error, which locks all 256 lines. A quad on a new line then has no victim and waits at TAG.
    The invalidate must complete, clear the locks and let the quad allocate and return its
    data. The model pins a line through one uncorrectable count with one way per set; here the
    injection pins every way at once, which is the closest state the top level reaches.
    """
    target = Descriptor(fmt=RGBA8, width=64, height=64)
    env, big = await cache_env(dut, 303, extra=[target], watchdog_cycles=20000)
    await run_quads_as_warps(env, warm_quads(big, 1024), 0)
    env.check()
    for bank in range(TAG_BANKS):
        for index in range(LINES_PER_TAG_BANK):
            flip_count(dut, bank, index, [0, 1])
    await clear_counters(env, CNT_META_ERROR)

    beats = texel_warp(41, target, 30, 13, desc_index=1)
    env.send_warp(beats)
    await wait_accepted(dut, beats, settle=400)
    early = [r for r in env.monitor.results if r.warp_id == 41]
    (meta,) = await counters(env, CNT_META_ERROR)
    dut._log.info(f"{len(early)} results of the warp before the invalidate, META_ERROR {meta}")
    assert not early, "the quad found a way although every line was locked, the stall was not reached"
    event_hook("locked_set")
    await env.write(REG_INVALIDATE, INVALIDATE_TEXEL_CACHE)
    written = env.clock.now
    for _ in range(2000):
        if not (await env.read(REG_INVALIDATE)) & INVALIDATE_TEXEL_CACHE:
            break
    else:
        raise AssertionError("the texel cache invalidate did not complete with a quad waiting at TAG")
    complete = env.clock.now
    await env.wait_done(20000)
    env.check()
    first = min(r.cycle for r in env.monitor.results if r.warp_id == 41)
    (meta,) = await counters(env, CNT_META_ERROR)
    dut._log.info(f"invalidate written {written}, complete by {complete}, first result {first}, META_ERROR {meta}")
    assert meta >= 1, "no uncorrectable reference count was counted"
    assert first > written, "the quad returned before the invalidate"
    # the locks are gone, so all the lines can be replaced again
    await run_quads_as_warps(env, warm_quads(big, 1024), 42)
    env.check()


@cocotb.test()
async def test_refetch_pending_at_detect(dut):
    """A double-bit error on a line used by back-to-back FIFO entries is refetched exactly once.

    Three cases: eight consecutive quads on one resident line, one quad whose two passes read
    the same resident line, and eight quads on a line whose words are corrupted as its fill
    lands. Each time REFETCH and DATA_DBE must count one and every result is OK.
    """
    env, big = await cache_env(dut, 304, watchdog_cycles=8000)
    store = DataStore(dut)

    async def one_refetch(name, beats, corrupt):
        line = Line(env, beats[0])
        await clear_counters(env, CNT_DATA_DBE, CNT_REFETCH, CNT_STATE_PARITY)
        ars = len(env.memory.ar_log)
        task = await corrupt(line)
        env.send_warp(beats)
        await env.wait_done(20000)
        if task is not None:
            await task
        env.check()
        dbe, refetch, state = await counters(env, CNT_DATA_DBE, CNT_REFETCH, CNT_STATE_PARITY)
        refetches = [hex(a) for _, i, a, _ in env.memory.ar_log[ars:] if i == REFETCH_ID]
        dut._log.info(f"{name}: DATA_DBE {dbe}, REFETCH {refetch}, STATE_PARITY {state}, refetch AR {refetches}")
        assert (dbe, refetch) == (1, 1), f"{name}: DATA_DBE {dbe}, REFETCH {refetch}, expected one of each"
        assert refetches == [hex(line.pa)], f"{name}: refetch AR {refetches}, line PA {line.pa:#x}"

    async def resident(line):
        assert store.corrupt_line(line.data, [5, 44], **ALL_WORDS), "the line is not in the data store"

    await run_warp(env, texel_warp(1, big, 20, 9))
    await one_refetch("consecutive quads", texel_warp(2, big, 20, 9), resident)

    double = probe_quad(env, big, 44, 17, 2)
    await run_warp(env, warp(3, [double]))
    await one_refetch("two passes", warp(4, [double]), resident)

    async def landing(line):
        return cocotb.start_soon(store.corrupt_landing(line.data, [9, 50]))

    await one_refetch("fresh fill", texel_warp(5, big, 100, 41), landing)


@cocotb.test()
async def test_fifo_payload_error_end_of_quad(dut):
    """A payload double-bit error on the last entry of a two-pass quad gives one DATA_ERROR, then the next quad.

    Beat 1 is a trilinear quad (a fine and a coarse pass) behind beat 0, whose line waits for a
    slow walk. The payload words written for beat 1 are found by watching the payload RAM, and
    the last one is corrupted before beat 2 is let through. Beat 1 must return DATA_ERROR with
    one FAULT_DATA record at address 0, and beats 0 and 2 to 7 their data, in order.
    """
    trilinear = Descriptor(fmt=RGBA8, width=64, height=64, levels=7)
    blocker = Descriptor(fmt=RGBA8, width=64, height=64)
    samplers = [Sampler(mip_mode=MIP_LINEAR)]
    env = await start_env(dut, [trilinear, blocker], samplers, seed=305, watchdog_cycles=8000)
    quad = dict(op=SAMPLE_LOD, s=[10.5 / 64] * 4, t=[5.5 / 64] * 4, lod=[0.5] * 4)
    prediction = env.model.predict(beat(0, 1, **quad))
    plan = prediction.lanes[0].plan
    assert plan.blend and len(prediction.lines) == 2, f"the quad is not a two-pass quad: {plan} {prediction.lines}"
    # the trilinear lines and the descriptors are resident, the blocker's page is not
    await run_warp(env, warp(1, [quad] * 8))
    follower = dict(texel_quad(blocker, 3, 3), desc=1)
    await run_warp(env, warp(2, [follower] * 8))

    warp_id = 7
    beats = warp(warp_id, [dict(texel_quad(blocker, 40, 50), desc=1), quad] + [follower] * 6)
    env.driver.blocked.add((warp_id, 2))
    env.mmu.latency, env.mmu.jitter = 500, 0
    payload = dut.u_fpfifo.u_payload_ram
    watch = RamWatch(dut, payload)
    watch.start(env.clock)
    env.send_warp(beats)
    await wait_accepted(dut, beats[:2], settle=60)
    watch.stop()
    await RisingEdge(dut.clk)
    written = watch.written()
    dut._log.info(f"payload entries written for beats 0 and 1: {written}")
    assert len(written) >= 3, f"{len(written)} payload entries written, expected the blocker and two passes"
    last = written[-1]
    flip(payload.mem[last], [0, 1], "fifo_dbe")
    record = Record(FAULT_DATA, DATA_ERROR, 1, warp_id, 0, 0)
    env.scoreboard.expect(warp_id, 1, Prediction(DATA_ERROR, 0, record))
    await clear_counters(env, CNT_FIFO_DBE)
    env.driver.blocked.discard((warp_id, 2))
    await env.wait_done(20000)
    env.mmu.latency = 30
    env.check()
    order = [(r.beat, r.status) for r in env.monitor.results if r.warp_id == warp_id]
    dut._log.info(f"results {order}")
    records = await env.drain_faults()
    env.compare_records(records, [record])
    (fifo,) = await counters(env, CNT_FIFO_DBE)
    assert fifo == 1, f"FIFO_DBE {fifo}"
    # the quad's lines were released through the side array, so they can be used again
    await run_warp(env, warp(8, [quad] * 8))
    env.check()


async def flip_held(env, idle, bank, flipped, log):
    """Flips the state parity of every line of bank that is held and not flipped before."""
    for key in held_now(env.dut, idle, bank):
        if key not in flipped:
            flip_state_parity(env.dut, *key)
            flipped.add(key)
            log.append((env.clock.now, key))


@cocotb.test()
async def test_kill_mark_bypass(dut):
    """A way killed by bad state parity while its line is looked up back to back never hits twice.

    A stream of two-pass quads reads one resident line, and the state parity of each way that
    holds the line is flipped while the stream runs. The next lookup kills the way and allocates
    the line again, while the FIFO head refetches the old way. The run is made once with free
    result credits and once with the credits withheld, so the FIFO is full and the compares
    stall, then returned slowly. The bound checkers fire on a double hit in a set, and every
    result must be the line's data.
    """
    env, big = await cache_env(dut, 306, watchdog_cycles=30000)
    double = probe_quad(env, big, 20, 9, 2)
    sixteen = probe_quad(env, big, 20, 9, 16)
    await run_warp(env, warp(1, [double] * 8))
    await clear_counters(env, CNT_TAG_PARITY, CNT_STATE_PARITY, CNT_REFETCH)
    idle = idle_counts(dut)

    # free-running stream
    for number in range(6):
        env.send_warp(warp(10 + number, [double] * 8))
    bank = None
    for _ in range(200):
        await RisingEdge(dut.clk)
        held = held_now(dut, idle)
        if held:
            bank = held[0][0]
            break
    assert bank is not None, "the stream holds no line"
    flipped, log = set(), []
    for gap in (0, 3, 9, 17, 30):
        await ClockCycles(dut.clk, gap + 1)
        await flip_held(env, idle, bank, flipped, log)
    await env.wait_done(20000)
    env.check()
    tag_first, state_first, refetch_first = await counters(env, CNT_TAG_PARITY, CNT_STATE_PARITY, CNT_REFETCH)
    dut._log.info(f"free run: flips {log}, TAG_PARITY {tag_first}, STATE_PARITY {state_first}, REFETCH {refetch_first}")

    # the same with the FIFO full
    env.monitor.credit_chance = 0.0
    for number in range(16):
        env.send_warp(warp(20 + number, [sixteen] * 8))
    await ClockCycles(dut.clk, 700)
    # a way repaired by a refetch can hold the line again, so every step flips every way in use
    first_flips = len(log)
    for _ in range(4):
        await flip_held(env, idle, bank, set(), log)
        await ClockCycles(dut.clk, 50)
    env.monitor.credit_chance = 0.02
    for _ in range(12):
        await ClockCycles(dut.clk, 150)
        await flip_held(env, idle, bank, set(), log)
    env.monitor.credit_chance = 1.0
    await env.wait_done(60000)
    env.check()
    tag, state, refetch = await counters(env, CNT_TAG_PARITY, CNT_STATE_PARITY, CNT_REFETCH)
    dut._log.info(f"all flips {log}, TAG_PARITY {tag}, STATE_PARITY {state}, REFETCH {refetch}")
    assert first_flips >= 2 and len(log) > first_flips, f"{len(log)} flips, the case did not arise"
    assert tag_first >= 1 and tag > tag_first, "no lookup found the bad parity"


@cocotb.test()
async def test_stalled_compare_keeps_bypass(dut):
    """A compare stalled on a full FIFO just after a kill and allocation hits only the new way.

    Eight quads put one line at the FIFO head, waiting for a slow walk, and its state parity is
    flipped. Quads on another line then fill the FIFO to within a few entries of full, and a warp
    of two-pass quads looks the first line up again: its first compare kills the way and
    allocates the line again, the next stalls on the full FIFO, and meanwhile the old way drains
    once the head is refetched. The FIFO occupancy at the kill is swept around the full mark.
    Result credits are not withheld here, because the waiting head already keeps the FIFO full.
    """
    env, big = await cache_env(dut, 307, watchdog_cycles=20000)
    other = (204, 101)
    sixteen = probe_quad(env, big, other[0], other[1], 16)
    await run_warp(env, warp(1, [sixteen] * 8))
    env.check()
    kills = []
    for number, ahead in enumerate((509, 510, 511, 512, 513)):
        # a fresh line on a fresh page each time, tile column 2n of tile row 40 + 2n
        x, y = 8 * (2 * number) + 4, 4 * (40 + 2 * number) + 1
        first = dict(texel_quad(big, x, y))
        line = Line(env, beat(0, 0, **first))
        again = probe_quad(env, big, x, y, 2)
        rest = ahead - 8
        count16, remainder = divmod(rest, 16)
        b_quads = [sixteen] * count16 + ([probe_quad(env, big, other[0], other[1], remainder)] if remainder else [])
        assert len(b_quads) <= 32
        idle = idle_counts(dut)
        env.mmu.latency, env.mmu.jitter = 1500, 0
        head = warp(2, [first] * 8)
        env.send_warp(head)
        held = await wait_held(dut, idle, head)
        assert len(held) == 1 and walk_pending(env, line.va), f"head line {held}, the case did not arise"
        flip_state_parity(dut, *held[0])
        (tag_before,) = await counters(env, CNT_TAG_PARITY)
        for start in range(0, len(b_quads), 8):
            env.send_warp(warp(3 + start // 8, b_quads[start : start + 8]))
        await ClockCycles(dut.clk, rest + 100)
        (tag_mid,) = await counters(env, CNT_TAG_PARITY)
        assert walk_pending(env, line.va), "the walk returned before the second lookup, the case did not arise"
        env.send_warp(warp(9, [again] * 8))
        await env.wait_done(30000)
        env.mmu.latency = 30
        env.check()
        (tag_after,) = await counters(env, CNT_TAG_PARITY)
        dut._log.info(f"entries ahead {ahead}: head line {held[0]}, TAG_PARITY {tag_before} -> {tag_mid} -> {tag_after}")
        assert tag_mid == tag_before, "a lookup of the other line found the bad way, the kill came too early"
        kills.append(tag_after > tag_mid)
    # a compare that stalls before it reads the bad parity may see the repaired way instead
    assert any(kills), "no lookup after the head found the bad parity, the case did not arise"


# Texel cache clear point

SET_WAYS = 16
OWN_CLEAR_WAIT = 1024


def set_of(va):
    """Set of a line within its tag bank: the XOR fold of the 41-bit line address into two bits."""
    line = va >> 7
    folded = 0
    while line:
        folded ^= line & 3
        line >>= 2
    return folded


def tile_va(desc, tx, ty):
    return desc.base + 128 * (ty * ((desc.width + 7) // 8) + tx)


def tile_texel_quad(desc, tx, ty, dx=2, dy=1, desc_index=0):
    return dict(texel_quad(desc, 8 * tx + dx, 4 * ty + dy), desc=desc_index)


def tiles_in_set(desc, parity, target, rows, count, pages_to_avoid=()):
    """Tiles of one tag bank (tile row and column parity) whose lines fall into one set."""
    found = []
    for ty in rows:
        if ty % 2 != parity[1]:
            continue
        for tx in range(parity[0], (desc.width + 7) // 8, 2):
            va = tile_va(desc, tx, ty)
            if set_of(va) == target and va >> 12 not in pages_to_avoid:
                found.append((tx, ty))
                if len(found) == count:
                    return found
    raise AssertionError(f"only {len(found)} tiles in set {target}")


async def wait_invalidate(env, bits, limit=8000):
    for _ in range(limit):
        if not (await env.read(REG_INVALIDATE)) & bits:
            return env.clock.now
    raise AssertionError(f"INVALIDATE {bits:#x} still busy after {limit} reads")


def walked(env, va):
    return any(v == va >> 12 for _, _, v in env.mmu.walk_log)


def assert_counts_clear(dut):
    """After a clear point and with nothing in flight, every count word holds the code of zero."""
    values = idle_counts(dut)
    words = list(values.values())
    zero = max(set(words), key=words.count)
    odd = sorted(key for key, value in values.items() if value != zero)
    assert zero is not None and not odd, f"count words other than {zero} after the clear: {odd[:8]}"


@cocotb.test()
async def test_invalidate_with_hit_held_at_tag(dut):
    """An invalidate while a sub-pass waits at TAG holding a hit on a line: right results, no hang, no reference left.

    Sixteen lines of one set are allocated behind slow walks, so their ways stay locked by real
    references. A quad then reads a resident line in another tag bank (a hit) and a new line of
    the locked set, so its sub-pass waits at TAG with the hit taken. The invalidate must wait for
    the sixteen fills, clear the cache, and let the sub-pass make both lookups again.
    """
    env, big = await cache_env(dut, 308, watchdog_cycles=30000)
    held_tile = (3, 2)
    hit_tile = (4, 2)
    await run_warp(env, warp(1, [tile_texel_quad(big, *hit_tile)] * 8))
    env.check()
    idle = idle_counts(dut)
    hit_va = tile_va(big, *hit_tile)
    target = set_of(tile_va(big, *held_tile))
    pages = {hit_va >> 12}
    lockers = tiles_in_set(big, (1, 0), target, range(10, 50), SET_WAYS, pages)
    newcomer = tiles_in_set(big, (1, 0), target, range(56, 64), 1, {tile_va(big, *t) >> 12 for t in lockers})[0]
    new_va = tile_va(big, *newcomer)
    assert not any(tile_va(big, *t) >> 12 == new_va >> 12 for t in lockers)

    # lanes 0 and 1 on the resident line (data bank 0), lanes 2 and 3 on the new line (data bank 2)
    s = [(8 * hit_tile[0] + 0.5) / big.width] * 2 + [(8 * newcomer[0] + 0.5) / big.width] * 2
    t = [(4 * hit_tile[1] + 0.5) / big.height] * 2 + [(4 * newcomer[1] + 1.5) / big.height] * 2
    stalled = dict(op=SAMPLE_LOD, s=s, t=t)
    assert env.model.predict(beat(0, 0, **stalled)).lines == [hit_va, new_va]

    env.mmu.latency, env.mmu.jitter = 1500, 0
    for number in range(2):
        env.send_warp(warp(10 + number, [tile_texel_quad(big, *tile) for tile in lockers[8 * number : 8 * number + 8]]))
    beats = warp(12, [stalled])
    env.send_warp(beats)
    await wait_accepted(dut, beats, settle=200)
    held = held_now(dut, idle)
    dut._log.info(f"set {target}: held lines {sorted(held)}")
    groups = {}
    for bank, index in held:
        groups.setdefault((bank, index // SET_WAYS), []).append(index)
    locked = [group for group, members in groups.items() if len(members) == SET_WAYS]
    assert len(locked) == 1 and locked[0][1] == target, f"set {target} is not locked by sixteen lines: {sorted(held)}"
    event_hook("locked_set")
    hit_keys = [key for key in held if key[0] != locked[0][0]]
    assert hit_keys, "the quad holds no hit in another tag bank, the case did not arise"
    assert not walked(env, new_va), "the new line was allocated, the sub-pass did not wait at TAG"

    await env.write(REG_INVALIDATE, INVALIDATE_TEXEL_CACHE)
    written = env.clock.now
    done = await wait_invalidate(env, INVALIDATE_TEXEL_CACHE)
    await env.wait_done(30000)
    env.mmu.latency = 30
    env.check()
    result = [r.cycle for r in env.monitor.results if r.warp_id == 12][0]
    dut._log.info(f"invalidate written {written}, complete by {done}, stalled quad's result {result}")
    assert walked(env, new_va), "the new line was never fetched"
    assert_counts_clear(dut)


@cocotb.test()
async def test_bad_count_cleared_under_traffic(dut):
    """An uncorrectable reference count on a line in use, then an invalidate under traffic, clears the lock."""
    env, big = await cache_env(dut, 309, watchdog_cycles=20000)
    tiles = [(tx, 6) for tx in range(8)]
    await run_warp(env, warp(1, [tile_texel_quad(big, *tile) for tile in tiles]))
    env.check()
    idle = idle_counts(dut)
    await clear_counters(env, CNT_META_ERROR)

    # a slow line at the FIFO head keeps the traffic's lines held
    env.mmu.latency, env.mmu.jitter = 400, 0
    env.send_warp(warp(2, [tile_texel_quad(big, 20, 40)]))
    for number in range(6):
        env.send_warp(warp(3 + number, [tile_texel_quad(big, *tile) for tile in tiles]))
    await ClockCycles(dut.clk, 120)
    held = [key for key in held_now(dut, idle)]
    assert held, "the traffic holds no line"
    victim = held[0]
    flip_count(dut, *victim, [2, 7])
    dut._log.info(f"count of tag line {victim} given a double-bit error at {env.clock.now}, held {sorted(held)}")
    await ClockCycles(dut.clk, 30)
    for number in range(4):
        env.send_warp(warp(9 + number, [tile_texel_quad(big, *tile) for tile in tiles]))
    await ClockCycles(dut.clk, 20)
    await env.write(REG_INVALIDATE, INVALIDATE_TEXEL_CACHE)
    for number in range(4):
        env.send_warp(warp(13 + number, [tile_texel_quad(big, *tile) for tile in reversed(tiles)]))
    done = await wait_invalidate(env, INVALIDATE_TEXEL_CACHE)
    await env.wait_done(30000)
    env.mmu.latency = 30
    env.check()
    (meta,) = await counters(env, CNT_META_ERROR)
    dut._log.info(f"invalidate complete by {done}, META_ERROR {meta}")
    assert meta == 1, f"META_ERROR {meta}, expected one line found uncorrectable"
    assert_counts_clear(dut)


@cocotb.test()
async def test_locked_set_clears_without_invalidate(dut):
    """Every way of one set given an uncorrectable count: a quad on that set completes after the tag stage's own clear point."""
    target_desc = Descriptor(fmt=RGBA8, width=256, height=256)
    env, big = await cache_env(dut, 310, extra=[target_desc], watchdog_cycles=20000)
    await run_quads_as_warps(env, warm_quads(big, 1024), 0)
    env.check()
    idle = idle_counts(dut)

    # a probe line shows the tag bank and set that the quad's line will use
    probe_tile = (5, 3)
    probe_va = tile_va(target_desc, *probe_tile)
    target = set_of(probe_va)
    newcomer = tiles_in_set(target_desc, (1, 1), target, range(41, 64), 1, {probe_va >> 12})[0]
    probe = warp(40, [tile_texel_quad(target_desc, *probe_tile, desc_index=1)])
    env.send_warp(probe)
    held = await wait_held(dut, idle, probe, settle=4)
    await env.wait_done(20000)
    env.check()
    assert len(held) == 1 and held[0][1] // SET_WAYS == target, f"probe line held at {held}, set {target} expected"
    bank = held[0][0]

    await clear_counters(env, CNT_META_ERROR)
    for way in range(SET_WAYS):
        flip_count(dut, bank, SET_WAYS * target + way, [1, 6])
    beats = warp(41, [tile_texel_quad(target_desc, *newcomer, desc_index=1)])
    env.send_warp(beats)
    await env.wait_done(20000)
    env.check()
    accepted = beats[0].accepted_cycle
    result = [r.cycle for r in env.monitor.results if r.warp_id == 41][0]
    (meta,) = await counters(env, CNT_META_ERROR)
    dut._log.info(f"tag bank {bank} set {target}: accepted {accepted}, result {result}, META_ERROR {meta}")
    assert result - accepted >= OWN_CLEAR_WAIT, "the quad found a way at once, the set was not locked"
    assert meta == SET_WAYS, f"META_ERROR {meta}, expected {SET_WAYS} lines found uncorrectable"
    assert_counts_clear(dut)
    # the cache works as before
    await run_quads_as_warps(env, warm_quads(big, 256), 42)
    env.check()
