"""Data-store errors at a fixed rate per word read with every warp slot in use, and recovery from detection."""
import math
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from model.sample import SAMPLE_GRAD, SAMPLE_LOD
from model.texture import MIP_LINEAR, MIP_NONE, RGBA8, Descriptor, Sampler, element_address
from tmu_env.env import start_env
from tmu_env.error_counts import CreditWatch, check_error_counters
from tmu_env.inject import (
    BANKS,
    DATA_BITS,
    WORD_BITS,
    CNT_DATA_DBE,
    CNT_DATA_SBE,
    CNT_REFETCH,
    RECOVERY_LIMIT,
    REFETCH_AR_LATENCY,
    REFETCH_ID,
    TIMING,
    RateInjector,
    RefetchWatch,
    counters,
    store_word,
)
from tmu_env.mmu import PAGE_64K
from tmu_env.rerun import restart
from tmu_env.store_writes import STEP_WRITES, StepDataStore
from tmu_env.stimulus import warp

WARPS = 5000
MIN_WARPS = 2000
# share of warps on tiles never read before, the rest reread the tiles of a small pool
NEW_SHARE = 0.2
POOL = 32
MIN_DETECTIONS = 20
# warps handed to the shader ahead of the one being accepted, so it never waits for stimulus
AHEAD = 6
WARP_SLOTS = 32
# per 64-bit word read, from the requirements
SINGLE_RATE = 1e-3
DOUBLE_RATE = 1e-4
# Warps without injection before and after the measured ones. Every error is then
# detected after the shader has filled every slot, and the slots stay full until the
# last affected warp is done.
WARM_WARPS = WARP_SLOTS + 2 * AHEAD
TAIL_WARPS = 2 * WARP_SLOTS


def tile_quad(desc, tile, trilinear):
    """Four lanes on the four 2x2 blocks at odd columns of one 8x4 tile of level 0.

    Between them the lanes read each of the tile's sixteen 64-bit words once. A
    trilinear quad blends levels 0 and 1 at fraction 128 and also reads level 1.
    """
    tiles_x = desc.width // 8
    x0, y0 = 8 * (tile % tiles_x), 4 * (tile // tiles_x)
    corners = [(x0 + 1, y0), (x0 + 5, y0), (x0 + 1, y0 + 2), (x0 + 5, y0 + 2)]
    s = [(x + 1) / desc.width for x, _ in corners]
    t = [(y + 1) / desc.height for _, y in corners]
    if trilinear:
        return dict(op=SAMPLE_LOD, samp=1, s=s, t=t, lod=[0.5] * 4)
    return dict(op=SAMPLE_LOD, samp=0, s=s, t=t)


def words_read(desc, tile, trilinear):
    """{line VA: set of (bank, word)} of the data-store words that tile_quad reads.

    Level 0 is the whole tile. At level 1 the lanes sit at texel coordinates
    x0/2 + 1 and x0/2 + 3 across and y0/2 + 0.5 and y0/2 + 1.5 down, so their
    footprints cover columns x0/2 to x0/2 + 3 and rows y0/2 to y0/2 + 2, wrapped.
    """
    tiles_x = desc.width // 8
    x0, y0 = 8 * (tile % tiles_x), 4 * (tile // tiles_x)
    texels = [(0, x, y) for x in (x0 + 1, x0 + 2, x0 + 5, x0 + 6) for y in range(y0, y0 + 4)]
    if trilinear:
        width, height = desc.width // 2, desc.height // 2
        texels += [(1, x % width, y % height) for x in range(x0 // 2, x0 // 2 + 4) for y in range(y0 // 2, y0 // 2 + 3)]
    words = {}
    for level, x, y in texels:
        va, _ = element_address(desc, 0, level, x, y)
        offset = va % 128
        words.setdefault(va - offset, set()).add((offset // 16, offset % 16 // 8))
    return words


def held_slots(store, line, least=BANKS - 2):
    """Slots that hold the line in at least the given number of banks.

    An error injected earlier stays in the store until the line is refetched, so an
    exact match would hide every line that already took a single-bit error.
    """
    banks = {}
    for _, slot in store.slots_of(line):
        banks[slot] = banks.get(slot, 0) + 1
    return sorted(slot for slot, count in banks.items() if count >= least)


def stored_error(store, slot, bank, word, line):
    """The data bits in which a store word differs from the line's bytes."""
    value = store.word_value(bank, slot)
    if value is None:
        return None
    return ((value >> (WORD_BITS * word)) & ((1 << DATA_BITS) - 1)) ^ store.bank_words(line, bank)[word]


def restore(injector, slot, bank, word, error):
    """Takes an injected error out of a store word, unless a fill has rewritten the word since."""
    bits, number, line = error
    mask = sum(1 << bit for bit in bits)
    found = stored_error(injector.store, slot, bank, word, line)
    if found == mask:
        STEP_WRITES.flip(store_word(injector.dut, bank, slot), [WORD_BITS * word + bit for bit in bits])
    injector.note("restore" if found == mask else "gone", number, line, slot, bank, word, bits)


def inject_words(injector, line, words, dirty, number):
    """Draws for each word the quad reads of a resident line, returns the number of double-bit errors.

    A single-bit error still in a word is taken out before a new error goes in,
    because two errors in one word would make a double-bit error the rate does not
    ask for. A double-bit error still waiting to be found is left alone, and so is
    a line that has not landed yet.
    """
    slots = None
    doubles = 0
    for bank, word in sorted(words):
        bits = injector.draw()
        if bits is None:
            continue
        if slots is None:
            slots = held_slots(injector.store, line)
        hit = False
        for slot in slots:
            earlier = dirty.get((slot, bank, word))
            if earlier is not None and len(earlier[0]) == 2:
                continue
            if earlier is not None:
                restore(injector, slot, bank, word, dirty.pop((slot, bank, word)))
            injector.store.corrupt(bank, slot, word, bits)
            injector.note("resident", number, line, slot, bank, word, bits)
            dirty[(slot, bank, word)] = (bits, number, line)
            hit = True
        if hit:
            doubles += len(bits) == 2
            injector.singles += len(bits) == 1
            injector.doubles += len(bits) == 2
    return doubles


def clear_read_singles(injector, dirty, warps):
    """Takes out every single-bit error whose warp has all its results, so it is not read for the rest of the run."""
    for key, error in list(dirty.items()):
        bits, number, _ = error
        if len(bits) == 1 and all(getattr(beat, "result", None) is not None for beat in warps[number]):
            restore(injector, *key, dirty.pop(key))


class CountingInjector(RateInjector):
    """Counts every word drawn for and every error drawn, whether or not it could be injected."""

    def __init__(self, dut, seed, clock):
        super().__init__(dut, seed, single=SINGLE_RATE, double=DOUBLE_RATE)
        self.store = StepDataStore(dut)
        self.clock = clock
        self.draws = 0
        self.drawn = [0, 0]
        # (cycle, event, warp number, line bytes, slot, bank, word, bits) of every injection and removal
        self.events = []

    def note(self, event, number, line, slot, bank, word, bits):
        self.events.append((self.clock.now, event, number, line, slot, bank, word, tuple(bits)))

    def draw(self):
        self.draws += 1
        bits = super().draw()
        if bits is not None:
            self.drawn[len(bits) - 1] += 1
        return bits


def rate_bound(count, draws, rate, sigmas=5):
    """Whether count errors in draws independent draws fit the rate within the given standard deviations."""
    mean = draws * rate
    return abs(count - mean) <= sigmas * math.sqrt(mean * (1 - rate))


class LandingInjector:
    """Draws an error for every word read of a new line as the line lands, for any number of lines at once.

    One watcher serves every line, because a coroutine per line polling the fill
    port each cycle slows the run down. The timing is that of DataStore.on_landing.
    """

    def __init__(self, dut, injector):
        self.port = dut.u_data.u_store
        self.dut = dut
        self.injector = injector
        self.waiting = {}
        self.singles = 0
        self.doubles = 0
        self.landed = 0
        self.double_lines = []
        # {(slot, bank, word): (bits, warp number, line bytes)} of the injected errors still in the store
        self.dirty = {}

    def add(self, line, va, words, number):
        for half in range(2):
            key = (half, int.from_bytes(bytes(line[64 * half : 64 * half + 64]), "little"))
            self.waiting[key] = (va, [(bank, word) for bank, word in sorted(words) if bank // 4 == half], number, line)

    def draw_half(self, slot, half, line):
        va, words, number, data = line
        for bank, word in words:
            bits = self.injector.draw()
            if bits is None:
                continue
            self.injector.store.corrupt(bank, slot, word, bits)
            self.injector.note("landing", number, data, slot, bank, word, bits)
            self.dirty[(slot, bank, word)] = (bits, number, data)
            if len(bits) == 2:
                self.doubles += 1
                self.double_lines.append(va)
            else:
                self.singles += 1

    async def run(self):
        due = []
        while True:
            await FallingEdge(self.dut.clk)
            for slot, half, line in due:
                self.draw_half(slot, half, line)
            due = []
            if self.port.fill_valid.value != 1:
                continue
            half = int(self.port.fill_half.value)
            slot = int(self.port.fill_slot.value)
            for bank in range(4 * half, 4 * half + 4):
                for word in range(2):
                    self.dirty.pop((slot, bank, word), None)
            if not self.waiting:
                continue
            key = (half, int(self.port.fill_data.value))
            # the refetch of a line writes the same data again, and must not be drawn for twice
            line = self.waiting.pop(key, None)
            if line is not None:
                self.landed += 1
                due.append((slot, half, line))


def refetch_lines(env):
    """{line PA: refetch AR cycles}."""
    lines = {}
    for cycle, arid, addr, _ in env.memory.ar_log:
        if arid == REFETCH_ID:
            lines.setdefault(addr, []).append(cycle)
    return lines


def port_detections(env, pairs, ar_mark=0):
    """Detection cycles of the refetch ARs logged since ar_mark, counted as the L2 model counts its AR cycles.

    pairs holds (detection, AR cycle, address) from the rewind probe and the port, which are
    sampled at falling edges. The L2 model stamps its AR log one edge later or at the same
    edge, so the offset between the two AR cycles is taken from the ARs themselves and must be
    one and the same for all of them.
    """
    logged = [(cycle, addr) for cycle, arid, addr, _ in env.memory.ar_log[ar_mark:] if arid == REFETCH_ID]
    assert [addr for _, addr in logged] == [addr for _, _, addr in pairs], (
        f"refetch ARs logged {[(cycle, hex(addr)) for cycle, addr in logged]} against those seen with the probe"
        f" {[(ar, hex(addr)) for _, ar, addr in pairs]}"
    )
    offsets = {cycle - ar for (cycle, _), (_, ar, _) in zip(logged, pairs)}
    assert len(offsets) <= 1, f"the AR log and the port watch differ by {sorted(offsets)} cycles"
    return [(cycle - (ar - detection), cycle - ar) for (cycle, _), (detection, ar, _) in zip(logged, pairs)]


def recoveries(env, warps, pairs, ar_mark=0, completed_mark=0):
    """One (detection cycle, warp number, cycles to the warp's last result) per refetch.

    Detection is the cycle in which the rewind probe was high, which is REFETCH_AR_LATENCY
    cycles before the refetch AR unless the refetch was held. The affected warp is the warp of
    the first quad in result order that uses the line and returns after the refetch data. The
    marks leave out the AR and completion logs of earlier runs in the same simulation.
    """
    owner = {id(beat): number for number, beats in enumerate(warps) for beat in beats}
    returned = sorted(
        (beat for beats in warps for beat in beats if getattr(beat, "result", None) is not None),
        key=lambda beat: beat.result.cycle,
    )
    detections = port_detections(env, pairs, ar_mark)
    out = []
    refetches = [(cycle, addr) for cycle, arid, addr, _ in env.memory.ar_log[ar_mark:] if arid == REFETCH_ID]
    for (cycle, addr), (detection, _) in zip(refetches, detections):
        done = min(
            (
                end
                for end, done_id, done_addr, _ in env.memory.completed[completed_mark:]
                if done_id == REFETCH_ID and done_addr == addr and end > cycle
            ),
            default=None,
        )
        assert done is not None, f"the refetch at cycle {cycle} of PA {addr:#x} never completed"
        va = env.line_va(addr)
        users = [beat for beat in returned if beat.result.cycle > done and va in (beat.prediction.lines or ())]
        assert users, f"no quad returned on line VA {va:#x} after its refetch at cycle {cycle}"
        number = owner[id(users[0])]
        last = max(beat.result.cycle for beat in warps[number])
        out.append((detection, number, last - detection + 1))
    return out


def held_refetches(env, pairs, ar_mark=0, completed_mark=0):
    """(detection, AR cycle, latency, cause) of every refetch AR not taken REFETCH_AR_LATENCY cycles after its detection.

    The only cause these runs can give is a refetch entry still busy with the previous refetch,
    which is taken as busy up to the last R beat of that refetch. Any other case has cause None.
    """
    detections = port_detections(env, pairs, ar_mark)
    refetches = [(cycle, addr) for cycle, arid, addr, _ in env.memory.ar_log[ar_mark:] if arid == REFETCH_ID]
    ends = [end for end, arid, _, _ in env.memory.completed[completed_mark:] if arid == REFETCH_ID]
    held = []
    for number, ((cycle, addr), (detection, _)) in enumerate(zip(refetches, detections)):
        latency = cycle - detection
        if latency == REFETCH_AR_LATENCY:
            continue
        cause = None
        if number > 0 and latency > REFETCH_AR_LATENCY and refetches[number - 1][0] < detection <= ends[number - 1]:
            previous, end = refetches[number - 1], ends[number - 1]
            cause = f"refetch entry busy with the refetch of PA {previous[1]:#x} (AR {previous[0]}, last beat {end})"
        held.append((detection, cycle, latency, cause))
    return held


def in_flight(warps, cycle):
    """Warps accepted and not yet returned at the given cycle (a warp cut off by a reset counts as not returned)."""
    count = 0
    for beats in warps:
        if beats[0].accepted_cycle < 0 or beats[0].accepted_cycle + 1 > cycle:
            continue
        ends = [beat.result.cycle for beat in beats if getattr(beat, "result", None) is not None]
        if len(ends) < len(beats) or max(ends) >= cycle:
            count += 1
    return count


async def wait_accepted(dut, beats):
    while beats[0].accepted_cycle < 0:
        await RisingEdge(dut.clk)


@cocotb.test()
async def test_data_error_rate(dut):
    """Streaming bilinear and trilinear warps on new and resident lines, 1/1,000 single-bit and 1/10,000 double-bit errors per word read."""
    rng = random.Random(206)
    desc = Descriptor(fmt=RGBA8, width=512, height=512, levels=2)
    samplers = [
        Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_NONE),
        Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR),
    ]
    env = await start_env(dut, [desc], samplers, seed=206, page=PAGE_64K, **TIMING)
    watch = CreditWatch(dut, env.clock)
    watch.start()
    injector = CountingInjector(dut, 207, env.clock)
    landing = LandingInjector(dut, injector)
    cocotb.start_soon(landing.run())
    refetch_watch = RefetchWatch(env)
    refetch_watch.start()
    fresh = list(range((desc.width // 8) * (desc.height // 4)))
    rng.shuffle(fresh)
    seen = set()
    resident_doubles = []
    # warps in flight keep the pool's lines locked, so an injected error is read before its line can go
    pool = [fresh.pop() for _ in range(POOL)]
    warps = []
    new_warps = 0
    total = WARM_WARPS + WARPS + TAIL_WARPS
    for number in range(total):
        if number >= AHEAD:
            await wait_accepted(dut, warps[number - AHEAD])
        clear_read_singles(injector, landing.dirty, warps)
        measured = WARM_WARPS <= number < WARM_WARPS + WARPS
        fill = number < POOL // 8 or (measured and rng.random() < NEW_SHARE and len(fresh) >= 8)
        if number < POOL // 8:
            tiles = pool[8 * number : 8 * number + 8]
        elif fill:
            tiles = [fresh.pop() for _ in range(8)]
        else:
            tiles = rng.sample(pool, 8)
        new_warps += int(fill and measured)
        kinds = [rng.random() < 0.5 for _ in tiles]
        beats = warp(number % 64, [tile_quad(desc, tile, trilinear) for tile, trilinear in zip(tiles, kinds)])
        for beat, tile, trilinear in zip(beats, tiles, kinds):
            lines = env.model.predict(beat).lines
            words = words_read(desc, tile, trilinear)
            assert sorted(words) == sorted(lines), f"words read on {sorted(words)}, the model reads {lines}"
            for va in lines:
                data = bytes(env.memory.read(env.mmu.translate(va), 128))
                if va in seen:
                    if measured and inject_words(injector, data, words[va], landing.dirty, number):
                        resident_doubles.append(va)
                else:
                    if measured:
                        landing.add(data, va, words[va], number)
                    seen.add(va)
        env.send_warp(beats)
        warps.append(beats)
    await env.wait_done(400000)
    watch.stop()
    wrong = len(env.scoreboard.errors)
    print(f"METRIC error_rate_wrong_results={wrong}")
    env.check()
    assert wrong == 0 and env.scoreboard.checked == 8 * total, (
        f"{wrong} wrong results, {env.scoreboard.checked} results checked for {8 * total} beats"
    )

    # DATA_SBE, DATA_DBE and REFETCH are checked against the injections below, and no other counter may move
    sbe, dbe, refetch = await counters(env, CNT_DATA_SBE, CNT_DATA_DBE, CNT_REFETCH)
    await check_error_counters(env, {CNT_DATA_SBE: sbe, CNT_DATA_DBE: dbe, CNT_REFETCH: refetch}, "streaming run:")
    pairs = refetch_watch.pairs()
    times = recoveries(env, warps, pairs)
    held = held_refetches(env, pairs)
    latencies = sorted({ar - detection for detection, ar, _ in pairs})
    worst = max((time for _, _, time in times), default=0)
    loads = [in_flight(warps, detection) for detection, _, _ in times]
    first = min(beats[0].accepted_cycle for beats in warps) + 1
    last = max(beat.result.cycle for beats in warps for beat in beats)
    singles, doubles = injector.singles + landing.singles, injector.doubles + landing.doubles
    dut._log.info(
        f"{WARM_WARPS} + {WARPS} + {TAIL_WARPS} warps ({new_warps} measured on new tiles) in {last - first + 1} cycles,"
        f" {landing.landed} halves of new lines drawn for, single/double injections {injector.singles}/{injector.doubles}"
        f" into resident lines and {landing.singles}/{landing.doubles} into new lines, DATA_SBE {sbe}, DATA_DBE {dbe},"
        f" REFETCH {refetch}, {len(times)} refetch ARs, warps in flight at detection {min(loads, default=0)} to"
        f" {max(loads, default=0)}"
    )
    dut._log.info(
        f"{injector.draws} word reads drawn for, errors drawn {injector.drawn[0]} single and {injector.drawn[1]} double,"
        f" injected {singles} single and {doubles} double (an error drawn for a line not yet in the store, or for"
        f" a word whose double-bit error is still unfound, is not injected)"
    )
    dut._log.info(f"recoveries (detection, warp, cycles): {times}")
    dut._log.info(f"refetch AR latencies seen {latencies}, held refetches (detection, AR, latency, cause): {held}")
    refetched = {env.line_va(addr) for _, arid, addr, _ in env.memory.ar_log if arid == REFETCH_ID}
    by_line = {}
    for event in injector.events:
        by_line.setdefault(event[3], []).append(event)
    for pa, cycles in refetch_lines(env).items():
        data = bytes(env.memory.read(pa, 128))
        events = by_line.get(data, [])
        injected = [event for event in events if len(event[7]) == 2 and event[1] in ("resident", "landing")]
        if len(cycles) > len(injected):
            dut._log.info(
                f"line PA {pa:#x} refetched at {cycles} with {len(injected)} double-bit injections, its events"
                f" (cycle, event, warp, slot, bank, word, bits): {[event[:3] + event[4:] for event in events]}"
            )
    dut._log.info(
        f"double-bit injections followed by a refetch of their line: {sum(va in refetched for va in resident_doubles)}"
        f" of {len(resident_doubles)} resident, {sum(va in refetched for va in landing.double_lines)}"
        f" of {len(landing.double_lines)} new"
    )

    # the measurement's conditions: every error found with every slot filled, and no idle credit until its warp is done
    ramp = warps[WARP_SLOTS - 1][0].accepted_cycle + 1
    early = [(detection, number) for detection, number, _ in times if detection <= ramp]
    idle = {
        (detection, number): watch.idle_in(detection, detection + time - 1)
        for detection, number, time in times
        if watch.idle_in(detection, detection + time - 1)
    }
    dut._log.info(
        f"slots first full at cycle {ramp}, {len(watch.idle)} cycles in the run with a request credit idle,"
        f" at most {watch.most_unspent} credits unspent at once"
    )
    dut._log.info(f"METRIC max_error_recovery_from_detection={worst} ({len(times)} detections, limit {RECOVERY_LIMIT})")
    print(f"METRIC max_error_recovery_from_detection={worst}")
    print(f"METRIC held_refetch_ars={len(held)}")
    print(f"METRIC detected_double_bit_errors={dbe}")
    print(f"METRIC error_rate_word_reads={injector.draws}")
    assert (injector.single, injector.double) == (SINGLE_RATE, DOUBLE_RATE)
    assert WARPS >= MIN_WARPS
    for name, count in (("single", injector.drawn[0]), ("double", injector.drawn[1])):
        rate = SINGLE_RATE if name == "single" else DOUBLE_RATE
        assert rate_bound(count, injector.draws, rate), f"{count} {name}-bit errors drawn in {injector.draws} reads"
    for name, count, rate in (("single", singles, SINGLE_RATE), ("double", doubles, DOUBLE_RATE)):
        assert rate_bound(count, injector.draws, rate, sigmas=4), f"{count} {name}-bit errors injected in {injector.draws} reads"
    assert dbe >= MIN_DETECTIONS, f"{dbe} double-bit errors detected, the run needs at least {MIN_DETECTIONS}"
    assert dbe <= doubles, f"DATA_DBE {dbe} with {doubles} double-bit errors injected"
    assert sbe > 0 or singles == 0, f"DATA_SBE {sbe} with {singles} single-bit errors injected"
    assert refetch == dbe, f"REFETCH {refetch}, DATA_DBE {dbe}: every detection here must refetch its line"
    assert len(times) == refetch, f"{len(times)} refetch ARs, REFETCH counts {refetch}"
    unexplained = [entry for entry in held if entry[3] is None]
    assert not unexplained, f"refetch ARs held with no cause seen (detection, AR, latency, cause): {unexplained}"
    assert not early, f"errors detected before every slot was filled (detection, warp): {early}"
    assert not idle, f"the shader left a request credit idle while an affected warp was measured: {idle}"
    assert worst <= RECOVERY_LIMIT, f"an affected warp took {worst} cycles from detection"


def anisotropic_quad(desc, x, y):
    """SAMPLE_GRAD with 16x anisotropy at lambda 0.5 (levels 0 and 1, 16 probes), lanes 16 texels apart."""
    root = math.sqrt(2.0)
    grad = [[16 * root / desc.width, 0.0, 0.0, 0.0, root / desc.height, 0.0] for _ in range(4)]
    s = [(x + dx + 0.5) / desc.width for dx in (0, 16, 0, 16)]
    t = [(y + dy + 0.5) / desc.height for dy in (0, 0, 16, 16)]
    return dict(op=SAMPLE_GRAD, s=s, t=t, grad=grad)


# The stream keeps 32 or more warps behind the measured one, so every slot is busy while it recovers
ANISO_WARPS = 48
MEASURED_WARP = 6


def anisotropic_stream(desc):
    """Fresh beats of the warm-up warp and of the stream, the same in every run.

    The measured warp reads a new line in beat 0 and another in beat 4.
    """
    shared = [anisotropic_quad(desc, 40 + 2 * n, 40 + n) for n in range(8)]
    measured = [anisotropic_quad(desc, 150, 150)] + shared[1:4] + [anisotropic_quad(desc, 20, 170)] + shared[5:]
    warps = [warp(1 if number == MEASURED_WARP else 3 + number, measured if number == MEASURED_WARP else shared)
             for number in range(ANISO_WARPS)]
    return warp(0, shared), warps


class AnisotropicRun:
    """One run of the stream after a reset, its port logs taken relative to the first cycle after the reset."""

    def __init__(self, name, beats):
        self.name = name
        self.held = []
        # beats of the measured warp whose first line takes a double-bit error as it lands
        self.beats = beats
        self.start = 0
        self.warps = []
        self.end = None
        self.ars = []
        self.results = []
        self.times = []
        self.loads = []
        self.checked = 0

    def first_refetch(self):
        return min((cycle for cycle, arid, _ in self.ars if arid == REFETCH_ID), default=None)

    def before(self, cycle):
        """AR and result events of the run before the given relative cycle, for comparing two runs."""
        ars = [entry for entry in self.ars if entry[0] < cycle]
        results = [entry for entry in self.results if entry[0] < cycle]
        return ars, results


async def anisotropic_run(env, desc, run, watch, limit=400000):
    """Runs the stream until every warp has sent its last result, timing the measured warp on the way."""
    store = StepDataStore(env.dut)
    run.start = await restart(env)
    ar_mark = len(env.memory.ar_log)
    completed_mark = len(env.memory.completed)
    watch_marks = watch.marks()
    checked_mark = env.scoreboard.checked
    warm, run.warps = anisotropic_stream(desc)
    # the lines of the shared quads are brought in first, so the stream runs on resident lines
    env.send_warp(warm)
    await env.wait_done(100000)

    measured = run.warps[MEASURED_WARP]
    watchers = []
    for beat in run.beats:
        va = env.model.predict(measured[beat]).lines[0]
        data = bytes(env.memory.read(env.mmu.translate(va), 128))
        watchers.append(cocotb.start_soon(store.corrupt_landing(data, [5, 37], limit=limit)))
    for beats in run.warps:
        env.send_warp(beats)
    for _ in range(limit):
        await RisingEdge(env.dut.clk)
        if all(getattr(beat, "result", None) is not None for beat in measured):
            break
    else:
        raise AssertionError(f"{run.name}: the measured warp has no last result after {limit} cycles")
    run.end = max(beat.result.cycle for beat in measured) - run.start

    # the tail behind the measured warp is drained and checked too
    await env.wait_done(limit)
    for watcher in watchers:
        assert watcher.done(), f"{run.name}: a target line never landed in the data store"
    run.ars = [(cycle - run.start, arid, addr) for cycle, arid, addr, _ in env.memory.ar_log[ar_mark:]]
    run.results = sorted(
        (beat.result.cycle - run.start, beat.warp_id, beat.beat, beat.result.status, beat.result.data)
        for beats in [warm] + run.warps
        for beat in beats
        if getattr(beat, "result", None) is not None
    )
    pairs = watch.pairs(watch_marks)
    run.times = recoveries(env, run.warps, pairs, ar_mark, completed_mark)
    run.held = held_refetches(env, pairs, ar_mark, completed_mark)
    run.loads = [in_flight(run.warps, detection) for detection, _, _ in run.times]
    count = len(run.beats)
    # each target line fails on its first read only, because its refetch lands clean
    await check_error_counters(env, {CNT_DATA_DBE: count, CNT_REFETCH: count} if count else {}, f"{run.name}:")
    scoreboard = env.scoreboard
    assert not scoreboard.errors, f"{run.name}: {len(scoreboard.errors)} mismatches, first: {scoreboard.errors[0]}"
    for model in (env.memory, env.mmu, env.driver, env.monitor):
        assert not model.protocol_errors, f"{run.name}: {model.protocol_errors[:4]}"
    sent = [beat for beats in [warm] + run.warps for beat in beats]
    missing = [(beat.warp_id, beat.beat) for beat in sent if getattr(beat, "result", None) is None]
    assert not missing, f"{run.name}: beats without a result (warp id, beat): {missing[:8]}"
    run.checked = scoreboard.checked - checked_mark
    assert run.checked == len(sent), f"{run.name}: {run.checked} results checked for {len(sent)} beats"
    env.check()


@cocotb.test()
async def test_anisotropic_recovery(dut):
    """16x anisotropic trilinear warps in every slot, run without errors, with an error in one line of the
    measured warp and with errors in two of its lines, each run after a reset."""
    desc = Descriptor(fmt=RGBA8, width=256, height=256, levels=4)
    sampler = Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, max_aniso=16)
    env = await start_env(dut, [desc], [sampler], seed=208, page=PAGE_64K, **dict(TIMING, watchdog_cycles=20000))
    clean = AnisotropicRun("run without errors", [])
    one = AnisotropicRun("run with one error", [0])
    two = AnisotropicRun("run with two errors", [0, 4])
    watch = RefetchWatch(env)
    watch.start()
    for run in (clean, one, two):
        await anisotropic_run(env, desc, run, watch)
        dut._log.info(
            f"{run.name}: detections (cycle, warp, cycles) {run.times}, held refetches (detection, AR, latency,"
            f" cause) {run.held}, warps in flight at detection {run.loads},"
            f" last result of the measured warp {run.end} cycles after the reset,"
            f" last result of the run {run.results[-1][0]}, {run.checked} results checked"
        )
    await env.reset()

    measured = clean.warps[MEASURED_WARP]
    span = max(beat.result.cycle for beat in measured) - measured[0].accepted_cycle
    lines = [len(env.model.predict(beat).lines) for beat in measured]
    added_one = one.end - clean.end
    added_two = two.end - clean.end
    detected_one = max((time for _, _, time in one.times), default=None)
    detected_two = max((time for _, _, time in two.times), default=None)
    dut._log.info(
        f"lines per quad of the measured warp {lines}, its span from the acceptance of beat 0 without errors"
        f" {span} cycles"
    )
    for name, value in (
        ("aniso_added_one_error", added_one),
        ("aniso_added_two_errors", added_two),
        ("aniso_recovery_one_error", detected_one),
        ("aniso_recovery_two_errors", detected_two),
    ):
        dut._log.info(f"METRIC {name}={value}")
        print(f"METRIC {name}={value}")

    # the runs match cycle for cycle up to the first detection
    for run in (one, two):
        first = run.first_refetch()
        assert first is not None, f"{run.name}: no refetch AR"
        assert run.before(first) == clean.before(first), (
            f"{run.name}: AR or result events before the first refetch AR at cycle {first} differ from the"
            " run without errors, so the runs are not comparable"
        )
    assert not clean.times, f"refetch ARs in the run without errors: {clean.times}"
    for run in (one, two):
        owners = [owner for _, owner, _ in run.times]
        assert owners == [MEASURED_WARP] * len(run.beats), f"{run.name}: detections {run.times}"
    unexplained = [(run.name, entry) for run in (one, two) for entry in run.held if entry[3] is None]
    assert not unexplained, f"refetch ARs held with no cause seen (detection, AR, latency, cause): {unexplained}"
    loads = one.loads + two.loads
    assert min(loads) >= WARP_SLOTS - 1, f"warps in flight at the detections {loads}, the case needs every slot busy"
    assert added_one <= RECOVERY_LIMIT and added_two <= RECOVERY_LIMIT, (
        f"one error adds {added_one} cycles to its warp and two errors add {added_two}, the limit is {RECOVERY_LIMIT}"
    )
