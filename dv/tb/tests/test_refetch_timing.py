"""Refetch AR timing alone and behind a run of completed fills, and faults on the line of one or two refetches."""
import cocotb
from cocotb.triggers import FallingEdge

from model.texture import RGBA8, Descriptor, Sampler
from model.tmu import BUS_ERROR, DATA_ERROR, FAULT_DATA, FAULT_LINE_BUS, OK, Record
from test_clear_point import (
    LINE_FILL_IDS,
    WALK_LATENCY,
    counter_mismatches,
    hold_fill_run,
    settled,
    spread_tiles,
    zero_counters,
)
from tmu_env.env import start_env
from tmu_env.inject import (
    ALL_WORDS,
    CNT_DATA_DBE,
    CNT_META_ERROR,
    CNT_REFETCH,
    CNT_STATE_PARITY,
    LINE_ERROR,
    LINE_PENDING,
    LINE_READY,
    REFETCH_AR_LATENCY,
    REFETCH_ID,
    DataStore,
    Line,
    count_snapshot,
    flip_fill_entry,
    flip_refetch_word,
    flip_state_parity,
    handle_int,
    line_state,
    line_update,
    refetch_entry,
    rewind_probe,
    texel_quad,
)
from tmu_env.memory import RESP_SLVERR
from tmu_env.mmu import PAGE_64K
from tmu_env.preload import error_counter_flop
from tmu_env.registers import CNT_BUS_ERROR
from tmu_env.stimulus import warp
from tmu_env.tiles import tile_quad, tile_va
from tmu_env.timing import NEVER, BurstGate

INV_TEXEL_CACHE = 1
INV_TLB = 4
FILL_LATENCY = 20
# a refetch that stays outstanding long enough for its entry's word to be hit while it waits
REFETCH_LATENCY = 120
# state flips around the close of the refetch, 0 first as it times the others
CLOSE_OFFSETS = (0, -3, -2, -1, 1, 2, 3, 5, 8)
# second state flips around the close of a refetch that lost its word while it waited
WAITING_OFFSETS = (None, -2, -1, 1, 2, 4, 0)
# cycles for the head check and for the refetch entry to take the request
WAIT_LIMIT = 200
REQUEST_SETTLE = 8
# fill releases after the state flip, across the head check and the refetch request
RELEASE_OFFSETS = tuple(range(0, 16)) + (24, 40)
TWO_BITS = [4, 5]
# fills that end back to back behind the first refetch's beats, and second state flips against its last beat
HELD_CLOSE_RUNS = {16: (-24, -10, -3, 0, 8, 12, 14, 15, 17, 18, 19), 6: (-24, -6, 0, 3, 5, 7, 8, 9)}
# cycles from the first refetch's AR to the release of its beats and of the fill run
REFETCH_HOLD = 40
# the run's last fills (gap, count) held back from the rest, with the second flip well ahead of R1's close
TAILS = ((1, 1), (2, 1), (3, 1), (4, 1), (6, 1), (2, 2), (2, 5), (3, 3), (1, 3), (1, 2), (1, 5))
TAIL_OFFSET = -10
# the second request taken in the cycle in which R1's ERROR is in the update register, run last
SAME_CYCLE_OFFSET = 16
# second state flips against R1's PENDING when R1 loses its word as the PENDING goes out
PENDING_OFFSETS = (1, 2, 3, 5, 8)
# A's fill let go this many cycles before the run's last beats start
PENDING_LEAD = 4


class PortWatch:
    """Refetch AR handshakes, detections and the first nonzero value of chosen error counters.

    All are sampled at falling edges, so a handshake seen in cycle n is taken at the edge that
    ends cycle n, and a count seen in cycle n was written at the edge that starts it. A
    detection is a cycle with the data store's rewind probe high.
    """

    def __init__(self, env, counters):
        self.env = env
        self.refetch_ars = []
        self.detections = []
        self.first = dict.fromkeys(counters)
        self.listeners = []
        self.running = True
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.env.dut
        flops = {index: error_counter_flop(dut, index) for index in self.first}
        probe = rewind_probe(dut)
        while self.running:
            await FallingEdge(dut.clk)
            now = self.env.clock.now
            if handle_int(probe) != 0:
                self.detections.append(now)
            if dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1 and handle_int(dut.m_axi_arid) == REFETCH_ID:
                self.refetch_ars.append((now, handle_int(dut.m_axi_araddr)))
            for index, flop in flops.items():
                if self.first[index] is None and handle_int(flop):
                    self.first[index] = now
            for listener in self.listeners:
                listener(now)


async def verdict(env, want_counters, want_records=None):
    """Results, counters and fault records, gathered so that one failure does not hide the rest."""
    problems = []
    try:
        env.check()
    except AssertionError as error:
        problems.append(str(error).splitlines()[0])
    wrong = await counter_mismatches(env, want_counters)
    if wrong:
        problems.append(f"ERR_COUNT n: (read, expected) {wrong}")
    records = await env.drain_faults()
    try:
        env.compare_records(records, want_records)
    except AssertionError as error:
        problems.append(str(error).splitlines()[0])
    return problems


def allow_status(env, status, record_type=None):
    """Lets a quad on one line of the returned set return status in place of the model's result."""
    allowed = set()

    def predictor(beat, result, expected):
        lines = expected.lines or []
        if len(lines) != 1 or lines[0] not in allowed:
            return None
        record = None
        if record_type is not None:
            record = Record(record_type, status, beat.beat, beat.warp_id, lines[0], beat.desc_index)
        return type(expected)(status, 0, record)

    env.scoreboard.alternates.append(predictor)
    return allowed


def statuses(beats):
    return [getattr(getattr(beat, "result", None), "status", None) for beat in beats]


async def resident_line(env, gate, idle, warp_id, quad):
    """Fills the line of quad and returns it with the tag line it took."""
    gate.shut = True
    env.send_warp(warp(warp_id, [quad]))
    keys = await settled(env, idle, lambda: len(gate.held) == 1)
    assert len(keys) == 1, f"the quad holds tag lines {keys}"
    gate.shut = False
    gate.release_all(env.clock.now + 1)
    await env.wait_done(20000)
    env.check()
    return Line(env, warp(warp_id, [quad])[0]), keys[0]


# Refetch AR latency

def refetch_latency(watch, line, counted=None):
    """Problems with the single detection and refetch AR of one error in line, and the latency seen.

    counted is the cycle in which DATA_DBE first read 1, which cannot come before the detection
    that counted it.
    """
    problems = []
    ars = [(cycle, hex(addr)) for cycle, addr in watch.refetch_ars]
    if len(watch.detections) != 1:
        problems.append(f"detections in cycles {watch.detections}, expected one")
    if [addr for _, addr in watch.refetch_ars] != [line.pa]:
        problems.append(f"refetch AR {ars}, expected one to PA {line.pa:#x}")
    if not watch.detections or not watch.refetch_ars:
        return problems, None
    detected, latency = watch.detections[0], watch.refetch_ars[0][0] - watch.detections[0]
    if counted is not None and counted < detected:
        problems.append(f"DATA_DBE first read 1 in cycle {counted}, before the detection in cycle {detected}")
    if latency != REFETCH_AR_LATENCY:
        problems.append(f"refetch AR taken {latency} cycles after the detection (cycle {watch.refetch_ars[0][0]}"
                        f" against {detected}), expected exactly {REFETCH_AR_LATENCY}")
    return problems, latency


@cocotb.test()
async def test_refetch_ar_after_detection(dut):
    """A double-bit error found while 112 fills close on consecutive cycles, and one found on an idle block.

    The traffic of the first case is that of the refetch watch test of the clear point tests,
    without the state flip. Line D is resident with a double-bit error in every word, and 128 new
    lines are allocated with their fills held, 16 ahead of D's quads in the footprint FIFO and
    112 behind. The L2 model sends every first beat and then the last beats on 128 consecutive
    cycles in FIFO order, so fills close in every cycle from the detection to the refetch AR. In
    the second case, with nothing else in flight, one quad reads a fresh resident line E with a
    double-bit error in every word. In both cases the refetch AR must be taken exactly
    REFETCH_AR_LATENCY cycles after the rewind probe shows the detection and go to the line's
    recorded PA, the line's quads must return the model's data, DATA_DBE and REFETCH must read 1
    and every other counter 0.
    """
    desc = Descriptor(fmt=RGBA8, width=1024, height=512)
    small = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc, small], [Sampler()], seed=91, page=PAGE_64K, latency=20, jitter=0,
                          interleave=True, walk_latency=WALK_LATENCY, walk_jitter=0, watchdog_cycles=3000)
    gate = BurstGate(env.memory)
    memory = env.memory
    await env.invalidate(INV_TEXEL_CACHE | INV_TLB)
    idle = count_snapshot(dut)

    target = dict(texel_quad(small, 21, 13), desc=1)
    line, _ = await resident_line(env, gate, idle, 63, target)
    order, d_warp = await hold_fill_run(env, gate, idle, desc, small, line, target)
    start = len(memory.completed)
    watch = PortWatch(env, [CNT_DATA_DBE])
    gate.shut = False
    gate.release_all(env.clock.now + 1)
    await env.wait_done(20000)
    memory.pick = None
    watch.running = False

    lasts = sorted(cycle for cycle, arid, addr, _ in memory.completed[start:] if arid < REFETCH_ID and addr in order)
    counted = watch.first[CNT_DATA_DBE]
    ars = watch.refetch_ars
    detected = watch.detections[0] if watch.detections else None
    between = [cycle for cycle in lasts if detected is not None and ars and detected <= cycle <= ars[0][0]]
    dut._log.info(f"last beats {lasts[0]} to {lasts[-1]}, detections {watch.detections}, DATA_DBE first read 1 in"
                  f" cycle {counted}, refetch AR {[(cycle, hex(addr)) for cycle, addr in ars]},"
                  f" {len(between)} fills closed from the detection to the AR")
    assert len(lasts) == LINE_FILL_IDS and lasts[-1] - lasts[0] == LINE_FILL_IDS - 1, (
        f"the last beats of the {len(lasts)} fills did not come on consecutive cycles: {lasts[:4]} ... {lasts[-4:]}"
    )
    assert detected is not None and ars and lasts[0] < detected and ars[0][0] < lasts[-1], (
        f"detection in cycle {detected} and refetch AR {ars[:1]} not inside the run of last beats"
        f" {lasts[0]} to {lasts[-1]}"
    )

    problems, run_latency = refetch_latency(watch, line, counted)
    problems += await verdict(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, [])
    d_status = statuses(d_warp)
    if d_status != [OK] * 8:
        problems.append(f"D's quads returned {d_status}")
    problems = [f"behind the fill run: {problem}" for problem in problems]

    # the same error on an idle block
    await zero_counters(env)
    quiet_quad = dict(texel_quad(small, 45, 29), desc=1)
    quiet, _ = await resident_line(env, gate, count_snapshot(dut), 61, quiet_quad)
    assert quiet.va != line.va and quiet.pa not in order, "line E is not a fresh line"
    assert DataStore(dut).corrupt_line(quiet.data, [5, 44], **ALL_WORDS), "line E is not in the data store"
    watch = PortWatch(env, [CNT_DATA_DBE])
    e_warp = warp(60, [quiet_quad])
    env.send_warp(e_warp)
    await env.wait_done(20000)
    watch.running = False
    dut._log.info(f"idle block: detections {watch.detections}, DATA_DBE first read 1 in cycle"
                  f" {watch.first[CNT_DATA_DBE]}, refetch AR {refetch_list(watch)}")
    found, quiet_latency = refetch_latency(watch, quiet, watch.first[CNT_DATA_DBE])
    found += await verdict(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, [])
    if statuses(e_warp) != [OK] * len(e_warp):
        found.append(f"E's quad returned {statuses(e_warp)}")
    problems += [f"idle block: {problem}" for problem in found]

    print(f"METRIC refetch_ar_latency_fill_run={run_latency}")
    print(f"METRIC refetch_ar_latency_idle={quiet_latency}")
    assert not problems, " | ".join(problems)
    await env.finish()


# Two faults on the line of one refetch

async def flip_until_counted(dut, watch, key):
    """Flips the state parity of tag line key, waits until STATE_PARITY counts it, and lets the refetch
    request settle in the miss table."""
    await FallingEdge(dut.clk)
    flip_state_parity(dut, *key)
    for _ in range(WAIT_LIMIT):
        await FallingEdge(dut.clk)
        if watch.first[CNT_STATE_PARITY] is not None:
            break
    for _ in range(REQUEST_SETTLE):
        await FallingEdge(dut.clk)


async def small_env(dut, seed):
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=seed, latency=FILL_LATENCY, jitter=0, interleave=False,
                          walk_latency=WALK_LATENCY, walk_jitter=0, watchdog_cycles=3000)
    gate = BurstGate(env.memory)
    await env.invalidate(INV_TEXEL_CACHE | INV_TLB)
    return env, desc, gate


def round_quad(desc, number):
    """A quad on a line of its own for each round."""
    return texel_quad(desc, 8 * (number % 8) + 3, 4 * (number // 8) + 1)


async def read_again(env, quad, number, found):
    """A later quad on the line must return the model's data."""
    again = warp(32 + number % 16, [quad])
    env.send_warp(again)
    await env.wait_done(20000)
    if statuses(again)[0] != OK:
        found.append(f"a later quad on A returned {statuses(again)[0]}, expected the model's data")
    try:
        env.check()
    except AssertionError as error:
        found.append(f"later quad: {str(error).splitlines()[0]}")


def refetch_list(watch):
    return [(cycle, hex(addr)) for cycle, addr in watch.refetch_ars]


async def end_round(env, note, problems):
    """Clears the texel cache, so that a line left with a bad state meets no later round."""
    await env.invalidate(INV_TEXEL_CACHE)
    await zero_counters(env)
    env.scoreboard.records.clear()
    return [f"{note}: {problem}" for problem in problems]


@cocotb.test()
async def test_refetch_word_lost_state_flip_on_close(dut):
    """The refetch entry loses its word, and the state of its line is flipped around the ERROR it lands.

    Each round reads a fresh resident line D, which has a double-bit error in every word, with
    one quad. Once the refetch AR has been taken, two bits of the refetch entry's word are
    flipped, so the entry drops the beats and closes D with ERROR and the data flag. D's state
    parity is flipped at an offset from the cycle in which the tag stage first shows that close
    (offset 0, which runs first and gives the cycle for the earlier offsets). The block must not
    hang. The quad either returns the model's data after a second refetch for the bad state
    (DATA_DBE 1, STATE_PARITY 1, REFETCH 2, META_ERROR 1), or DATA_ERROR with a FAULT_DATA record
    naming D (DATA_DBE 1, REFETCH 1, META_ERROR 1).
    """
    env, desc, gate = await small_env(dut, 92)
    await zero_counters(env)
    allowed = allow_status(env, DATA_ERROR, FAULT_DATA)
    gap = None
    problems = []
    for number, offset in enumerate(CLOSE_OFFSETS):
        quad = round_quad(desc, number)
        env.memory.latency = FILL_LATENCY
        line, d_key = await resident_line(env, gate, count_snapshot(dut), 2 * number, quad)
        await zero_counters(env)
        assert DataStore(dut).corrupt_line(line.data, [5, 44], **ALL_WORDS), "line D is not in the data store"
        env.memory.latency = REFETCH_LATENCY
        allowed.clear()
        allowed.add(line.va)

        watch = PortWatch(env, [CNT_DATA_DBE])
        ready = line_state(dut, *d_key)
        states = [ready]
        events = {}

        def on_cycle(now, d_key=d_key, states=states, events=events, offset=offset, ready=ready):
            state = line_state(dut, *d_key)
            if state != states[-1]:
                states.append(state)
                # the first change after the word is lost that leaves the refetch's PENDING
                if "word" in events and "close" not in events and len(states) >= 3 and states[-2] != ready:
                    events["close"] = (now, state)
            if watch.refetch_ars and "word" not in events:
                events["word"] = (now, handle_int(refetch_entry(dut).state_q))
                flip_refetch_word(dut, TWO_BITS)
            if "flip" in events or "word" not in events:
                return
            if offset >= 0:
                due = events["close"][0] + offset if "close" in events else None
            else:
                due = events["word"][0] + gap + offset
            if due == now:
                flip_state_parity(dut, *d_key)
                events["flip"] = (now, state)

        watch.listeners.append(on_cycle)
        beats = warp(2 * number + 1, [quad])
        env.send_warp(beats)
        await env.wait_done(20000)
        watch.running = False
        status = statuses(beats)[0]
        note = f"offset {offset}"
        dut._log.info(f"{note}: D at tag line {d_key}, DATA_DBE first read 1 in cycle {watch.first[CNT_DATA_DBE]},"
                      f" refetch AR {refetch_list(watch)}, states {states}, word hit (cycle, entry state)"
                      f" {events.get('word')}, close {events.get('close')}, state flipped (cycle, state)"
                      f" {events.get('flip')}, quad status {status}")
        found = []
        if "word" not in events:
            found.append("no refetch AR, so the refetch entry's word was never hit")
        if "close" not in events:
            found.append(f"D's state never left PENDING after the word was hit, states {states}")
        elif gap is None:
            gap = events["close"][0] - events["word"][0]
        if "flip" not in events:
            found.append("the state flip was never made")
        if status == OK:
            want, refetches = {CNT_DATA_DBE: 1, CNT_STATE_PARITY: 1, CNT_REFETCH: 2, CNT_META_ERROR: 1}, 2
        else:
            want, refetches = {CNT_DATA_DBE: 1, CNT_REFETCH: 1, CNT_META_ERROR: 1}, 1
        found += await verdict(env, want)
        if [addr for _, addr in watch.refetch_ars] != [line.pa] * refetches:
            found.append(f"refetch AR {refetch_list(watch)}, expected {refetches} to PA {line.pa:#x}")
        problems += await end_round(env, note, found)
    assert not problems, " | ".join(problems)
    await env.finish()


@cocotb.test()
async def test_refetch_word_lost_before_pending_state_flip(dut):
    """A waiting refetch loses its word, and the state of its line is flipped around the ERROR it lands.

    Each round sends one quad on a new line L whose fill is held, and flips L's state parity, so
    the head check counts STATE_PARITY and its refetch waits for the fill. Two bits of the
    refetch entry's word are then flipped and the fill is let go with OKAY. The fill closes L
    READY and the entry, which never marked L PENDING, closes it with ERROR and the data flag.
    L's state parity is flipped again at an offset from the cycle in which the tag stage first
    shows that close. A first round without the second flip times the close for the earlier
    offsets and must return DATA_ERROR, and offset 0 runs last. The block must not hang. The
    quad either returns the model's data after a refetch for the second bad state (STATE_PARITY
    2, REFETCH 1, META_ERROR 1), or DATA_ERROR with a FAULT_DATA record naming L (STATE_PARITY
    1, META_ERROR 1, no refetch AR).
    """
    env, desc, gate = await small_env(dut, 95)
    await zero_counters(env)
    allowed = allow_status(env, DATA_ERROR, FAULT_DATA)
    gap = None
    problems = []
    for number, offset in enumerate(WAITING_OFFSETS):
        quad = round_quad(desc, number)
        beats = warp(number, [quad])
        line = Line(env, beats[0])
        allowed.clear()
        allowed.add(line.va)
        watch = PortWatch(env, [CNT_STATE_PARITY])
        idle = count_snapshot(dut)
        gate.shut = True
        env.send_warp(beats)
        keys = await settled(env, idle, lambda: len(gate.held) == 1)
        fill = gate.find(line.pa)
        assert len(keys) == 1 and fill is not None, f"the quad holds tag lines {keys}, held fills {gate.held}"
        key = keys[0]
        gate.shut = False
        await flip_until_counted(dut, watch, key)
        waiting = handle_int(refetch_entry(dut).state_q)
        flip_refetch_word(dut, TWO_BITS)
        released = env.clock.now
        gate.release(fill, released + 1)
        states = [line_state(dut, *key)]
        events = {}

        def on_cycle(now, key=key, states=states, events=events, offset=offset, released=released):
            state = line_state(dut, *key)
            if state != states[-1]:
                states.append(state)
                dut._log.info(f"L's state is {state} in cycle {now}")
                # the fill's own update first, then the entry's close
                if now > released and "fill" not in events:
                    events["fill"] = (now, state)
                elif "fill" in events and "close" not in events:
                    events["close"] = (now, state)
            if "flip" in events or offset is None:
                return
            if offset >= 0:
                due = events["close"][0] + offset if "close" in events else None
            else:
                due = released + gap + offset
            if due == now:
                flip_state_parity(dut, *key)
                events["flip"] = (now, state)
                dut._log.info(f"L's state parity flipped in cycle {now}")

        dut._log.info(f"{offset=}: STATE_PARITY first read 1 in cycle {watch.first[CNT_STATE_PARITY]}, refetch entry"
                      f" state {waiting} when its word was hit in cycle {released}, fill let go then")
        watch.listeners.append(on_cycle)
        await env.wait_done(20000)
        watch.running = False
        status = statuses(beats)[0]
        note = "no second flip" if offset is None else f"offset {offset}"
        dut._log.info(f"{note}: L at tag line {key}, STATE_PARITY first read 1 in cycle {watch.first[CNT_STATE_PARITY]},"
                      f" refetch entry state {waiting} when its word was hit, fill let go in cycle {released},"
                      f" states {states}, fill update {events.get('fill')}, close {events.get('close')}, state"
                      f" flipped (cycle, state) {events.get('flip')}, refetch AR {refetch_list(watch)},"
                      f" quad status {status}")
        found = []
        if watch.first[CNT_STATE_PARITY] is None or watch.first[CNT_STATE_PARITY] > released:
            found.append("the bad state was not found while the fill was held")
        if "close" not in events:
            found.append(f"L's state did not change twice after the fill was let go, states {states}")
        elif gap is None:
            gap = events["close"][0] - released
        if "flip" not in events and offset is not None:
            found.append("the second state flip was never made")
        if offset is None and status != DATA_ERROR:
            found.append(f"quad status {status} without the second flip, expected DATA_ERROR from the entry's close")
        if status == OK:
            want, refetches = {CNT_STATE_PARITY: 2, CNT_REFETCH: 1, CNT_META_ERROR: 1}, 1
        else:
            want, refetches = {CNT_STATE_PARITY: 1, CNT_META_ERROR: 1}, 0
        found += await verdict(env, want)
        if [addr for _, addr in watch.refetch_ars] != [line.pa] * refetches:
            found.append(f"refetch AR {refetch_list(watch)}, expected {refetches} to PA {line.pa:#x}")
        problems += await end_round(env, note, found)
    assert not problems, " | ".join(problems)
    await env.finish()


async def state_refetch_behind_failing_fill(dut, seed, cause):
    """A PENDING line's state parity is flipped at the FIFO head, then its own fill fails.

    cause is "bus" (the fill ends in SLVERR) or "entry" (the fill entry's slot reference is made
    uncorrectable before its beats). The fill is let go at an offset from the flip, so that its
    last beat comes before, with and after the head check and the refetch request. When the head
    check counts STATE_PARITY, its refetch must wait for the fill, which closes the line with
    ERROR, and then fetch. The L2 model answers the refetch with OKAY, so the quad returns the
    model's data, or the fill's error status. Without a count, the fill's update overwrote the
    bad state first, and the quad must return the fill's error status with no refetch.
    """
    env, desc, gate = await small_env(dut, seed)
    await zero_counters(env)
    error_status = BUS_ERROR if cause == "bus" else DATA_ERROR
    allowed = allow_status(env, error_status, None if cause == "bus" else FAULT_DATA)
    problems = []
    for number, offset in enumerate(RELEASE_OFFSETS):
        quad = round_quad(desc, number)
        beats = warp(number, [quad])
        line = Line(env, beats[0])
        allowed.clear()
        allowed.add(line.va)
        if cause == "bus":
            env.memory.add_error(line.pa, 128, RESP_SLVERR)
        watch = PortWatch(env, [CNT_STATE_PARITY])
        idle = count_snapshot(dut)
        gate.shut = True
        env.send_warp(beats)
        keys = await settled(env, idle, lambda: len(gate.held) == 1)
        fill = gate.find(line.pa)
        assert len(keys) == 1 and fill is not None, f"the quad holds tag lines {keys}, held fills {gate.held}"
        # the L2 model chose SLVERR as it took the fill's AR, the refetch reads good memory
        env.memory.clear_errors()
        gate.shut = False
        await FallingEdge(dut.clk)
        pending = line_state(dut, *keys[0])
        flip_state_parity(dut, *keys[0])
        if cause == "entry":
            flip_fill_entry(dut, fill.arid, TWO_BITS)
        flipped = env.clock.now
        gate.release(fill, flipped + offset)
        await env.wait_done(20000)
        watch.running = False
        last = [cycle for cycle, arid, addr, _ in env.memory.completed if arid == fill.arid and addr == line.pa][-1]
        status = statuses(beats)[0]
        found_at = watch.first[CNT_STATE_PARITY]
        note = f"{cause}, offset {offset}"
        dut._log.info(f"{note}: line at tag line {keys[0]} in state {pending}, fill ARID {fill.arid:#x}, state"
                      f" flipped in cycle {flipped}, STATE_PARITY first read 1 in cycle {found_at}, fill's last beat"
                      f" at edge {last}, refetch AR {refetch_list(watch)}, quad status {status}")

        found = []
        early = [cycle for cycle, _ in watch.refetch_ars if cycle < last]
        if early:
            found.append(f"refetch AR in cycle {early} while the line's own fill was outstanding (last beat {last})")
        if found_at is not None:
            want = {cause_counter(cause): 1, CNT_STATE_PARITY: 1, CNT_REFETCH: 1}
            refetches = 1
        else:
            want = {cause_counter(cause): 1}
            refetches = 0
            if status != error_status:
                found.append(f"quad status {status} without a refetch, expected {error_status} from the failed fill")
        records = [Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, line.va, 0)] if cause == "bus" else None
        found += await verdict(env, want, records)
        if [addr for _, addr in watch.refetch_ars] != [line.pa] * refetches:
            found.append(f"refetch AR {refetch_list(watch)}, expected {refetches} to PA {line.pa:#x}")
        problems += await end_round(env, note, found)
    assert not problems, " | ".join(problems)
    await env.finish()


def cause_counter(cause):
    return CNT_BUS_ERROR if cause == "bus" else CNT_META_ERROR


@cocotb.test()
async def test_state_refetch_behind_bus_error_fill(dut):
    """A bad state on a PENDING line whose fill then ends in SLVERR: no hang, counters by the error table.

    With STATE_PARITY counted, BUS_ERROR, STATE_PARITY and REFETCH read 1 and one refetch AR
    follows the fill. Every round's only record is the fill's LINE_BUS record.
    """
    await state_refetch_behind_failing_fill(dut, 93, "bus")


@cocotb.test()
async def test_state_refetch_behind_lost_fill_entry(dut):
    """A bad state on a PENDING line whose fill entry becomes uncorrectable: no hang, counters by the error table.

    With STATE_PARITY counted, META_ERROR, STATE_PARITY and REFETCH read 1 and one refetch AR
    follows the fill. A DATA_ERROR quad has a FAULT_DATA record naming the line.
    """
    await state_refetch_behind_failing_fill(dut, 94, "entry")


# A second refetch against the held close of the first

def update_problems(updates):
    """Updates for the line after a refetch's PENDING that come before that refetch's close."""
    problems = []
    for (cycle, state, _), (later, next_state, flag) in zip(updates, updates[1:]):
        if state == LINE_PENDING and next_state == LINE_PENDING:
            problems.append(f"a second PENDING in cycle {later} before the close of the PENDING of cycle {cycle}")
    return problems


@cocotb.test()
async def test_second_refetch_ahead_of_held_close(dut):
    """A refetch that lost its word closes with ERROR behind a fill run while a second refetch of its line starts.

    Each round sends one quad on a new line A with its fill held, then a run of quads on other
    new lines whose fills are held as well. A's state parity is flipped, so the head check counts
    STATE_PARITY and its refetch R1 waits for A's fill. The fill is let go, it closes A READY and
    R1 marks A PENDING. Once R1's AR is taken, two bits of the refetch entry's word are flipped,
    so R1 drops its beats and closes A with ERROR and the data flag. R1's beats and the fill run
    are let go REFETCH_HOLD cycles after that AR, the fills' first beats first, then R1's beats,
    then the fills' last beats on consecutive cycles, so fills close in the cycles in which R1's
    ERROR waits to be sent. A's state parity is flipped again at an offset from R1's last beat,
    so the head check counts STATE_PARITY again and requests a second refetch R2.

    The rounds sweep that offset for two run lengths. Further rounds flip R1's word in the cycle
    in which its PENDING is in the update register, before its AR (R1 then has no AR, and the
    held AR is R2's), and with the run already closing, or hold the run's last fills back by a
    cycle or more, so that a fill closes again after R1's ERROR was about to be sent. The last
    round has R2's request taken in the cycle in which R1's ERROR is in the update register.

    After a refetch's PENDING no other update may reach the line until that refetch closes. With
    R2 the quad must return the model's data after R2's own closing update, A must end READY, and
    a later quad on A must return the model's data (STATE_PARITY 2, REFETCH 2, META_ERROR 1).
    Without R2 the quad returns DATA_ERROR with a FAULT_DATA record naming A (STATE_PARITY 1,
    REFETCH 1, META_ERROR 1). The block must not hang, and at least one round must have its
    second detection before R1's ERROR reaches the update register.
    """
    desc = Descriptor(fmt=RGBA8, width=1024, height=512)
    small = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc, small], [Sampler()], seed=96, page=PAGE_64K, latency=FILL_LATENCY, jitter=0,
                          interleave=True, walk_latency=WALK_LATENCY, walk_jitter=0, watchdog_cycles=3000)
    gate = BurstGate(env.memory)
    memory = env.memory
    await env.invalidate(INV_TEXEL_CACHE | INV_TLB)
    await zero_counters(env)
    allowed = allow_status(env, DATA_ERROR, FAULT_DATA)
    longest = max(HELD_CLOSE_RUNS)
    tiles = spread_tiles(desc, None, longest, 4)
    pas = [env.mmu.translate(tile_va(desc, tile)) for tile in tiles]
    quads = [tile_quad(desc, tile) for tile in tiles]

    # the first refetch AR of a round is held, and the fills of the run go in two passes
    held = []
    hold = {"first": False, "tail": (0, 0)}
    first = {"pa": None}
    order = {}

    def hold_refetch(kind, burst):
        if kind == "ar" and burst.arid == REFETCH_ID and hold["first"]:
            hold["first"] = False
            burst.ready_cycle = NEVER
            held.append(burst)
        # the run's last fills wait when the one before them ends
        gap, count = hold["tail"]
        if kind == "r" and gap and order.get(burst.addr) == len(order) - count - 1:
            for fill in memory.pending:
                if order.get(fill.addr, -1) >= len(order) - count:
                    fill.ready_cycle = env.clock.now + gap

    def run_order(eligible):
        def rank(burst):
            if burst.arid == REFETCH_ID:
                return (0, len(order))
            if burst.addr == first["pa"]:
                return (-1, 0)
            if burst.addr in order:
                return (burst.sent, order[burst.addr])
            return (2, 0)

        return min(eligible, key=rank)

    memory.listeners.append(hold_refetch)
    memory.pick = run_order
    rounds = [("ar", run, offset, (0, 0)) for run, offsets in HELD_CLOSE_RUNS.items() for offset in offsets]
    rounds += [("pending", longest, offset, (0, 0)) for offset in PENDING_OFFSETS]
    rounds += [("ar", longest, TAIL_OFFSET, tail) for tail in TAILS]
    rounds.append(("ar", longest, SAME_CYCLE_OFFSET, (0, 0)))
    reached = []
    problems = []
    for number, (hit, run, offset, tail) in enumerate(rounds):
        a_quad = dict(round_quad(small, number), desc=1)
        a_beats = warp(number % 32, [a_quad])
        line = Line(env, a_beats[0])
        allowed.clear()
        allowed.add(line.va)
        first["pa"] = line.pa
        hold["tail"] = tail
        order.clear()
        order.update({pa: index for index, pa in enumerate(pas[:run])})
        held.clear()
        marks = len(memory.completed)

        # A's fill held with the run's fills behind it
        watch = PortWatch(env, [CNT_STATE_PARITY])
        idle = count_snapshot(dut)
        gate.shut = True
        env.send_warp(a_beats)
        keys = await settled(env, idle, lambda: len(gate.held) == 1)
        a_fill = gate.find(line.pa)
        assert len(keys) == 1 and a_fill is not None, f"A's quad holds tag lines {keys}, held fills {gate.held}"
        a_key = keys[0]
        run_warps = [warp(48 + part, quads[8 * part : min(8 * part + 8, run)]) for part in range((run + 7) // 8)]
        for beats in run_warps:
            env.send_warp(beats)
        await settled(env, idle, lambda: len(gate.held) == run + 1, settle=30)
        fills = [gate.find(pa) for pa in pas[:run]]
        assert None not in fills, f"held fills {sorted(hex(burst.addr) for burst in gate.held)}"
        gate.shut = False

        # first flip while A's fill is out, then the fill is let go
        await flip_until_counted(dut, watch, a_key)
        hold["first"] = True
        released = env.clock.now
        if hit == "pending":
            # A's beats ahead of the run's last beats, so that R1's PENDING comes as the run closes
            for fill in fills:
                gate.release(fill, released + 1)
            released += run - PENDING_LEAD
        gate.release(a_fill, released + 1)
        updates = []
        states = [line_state(dut, *a_key)]
        events = {}

        def on_cycle(now, a_key=a_key, updates=updates, states=states, events=events, run=run, offset=offset,
                     fills=fills, hit=hit, a_beats=a_beats):
            update = line_update(dut, *a_key)
            if update is not None:
                updates.append((now, *update))
                dut._log.info(f"A's update (state, flag) {update} in cycle {now}, refetch AR {refetch_list(watch)},"
                              f" detections {watch.detections}")
                # logged at once, as a checker that stops the simulation ends the round before its summary
                for problem in update_problems(updates[-2:]):
                    dut._log.error(f"A's updates: {problem}")
            state = line_state(dut, *a_key)
            if state != states[-1]:
                states.append(state)
            result = getattr(a_beats[0], "result", None)
            if result is not None and "result" not in events:
                events["result"] = now
                dut._log.info(f"A's quad returned status {result.status} in cycle {now}")
            if hit == "pending":
                if update is not None and update[0] == LINE_PENDING and "word" not in events:
                    flip_refetch_word(dut, TWO_BITS)
                    events["word"] = now
                    events["due"] = now + offset
                if held and "release" not in events:
                    events["release"] = now + REFETCH_HOLD
                    held[0].ready_cycle = now + REFETCH_HOLD
            elif watch.refetch_ars and "word" not in events and held:
                flip_refetch_word(dut, TWO_BITS)
                start = now + REFETCH_HOLD
                events["word"] = now
                events["release"] = start
                events["due"] = start + run + 2 + offset
                held[0].ready_cycle = start
                for fill in fills:
                    gate.release(fill, start)
            if events.get("due") == now:
                flip_state_parity(dut, *a_key)
                events["flip"] = (now, state)

        watch.listeners.append(on_cycle)
        await env.wait_done(20000)
        watch.running = False

        # what the round reached
        status = statuses(a_beats)[0]
        result_cycle = getattr(a_beats[0].result, "cycle", None)
        completed = memory.completed[marks:]
        refetch_lasts = [cycle for cycle, arid, _, _ in completed if arid == REFETCH_ID]
        lasts = sorted(cycle for cycle, arid, addr, _ in completed if arid < REFETCH_ID and addr in order)
        r1_close = next((cycle for cycle, state, flag in updates if state == LINE_ERROR and flag), None)
        second = [cycle for cycle in watch.detections if "word" in events and cycle > events["word"]]
        pending_order = [cycle for cycle, state, _ in updates if state == LINE_PENDING]
        note = f"word lost at {hit}, run {run}, offset {offset}" + (f", tail (gap, count) {tail}" if tail[0] else "")
        dut._log.info(f"{note}: A at tag line {a_key}, fill let go in cycle {released}, R1 word hit in cycle"
                      f" {events.get('word')}, R1 and run let go for {events.get('release')}, refetch AR"
                      f" {refetch_list(watch)}, refetch last beats {refetch_lasts}, run last beats {lasts[:1]} to"
                      f" {lasts[-1:]}, detections {watch.detections}, second flip (cycle, state) {events.get('flip')},"
                      f" updates (cycle, state, flag) {updates}, states {states}, quad status {status} in cycle"
                      f" {result_cycle}")
        found = []
        if "word" not in events:
            found.append("R1's word was never hit, as neither its PENDING nor its AR was seen")
        if "flip" not in events:
            found.append("the second state flip was never made")
        if second and r1_close is not None and second[0] < r1_close:
            reached.append(note)
            if len(pending_order) >= 2 and pending_order[1] < r1_close:
                dut._log.info(f"{note}: R2's PENDING in cycle {pending_order[1]} went out ahead of R1's ERROR in"
                              f" cycle {r1_close}")
        found += update_problems(updates)
        # R1 has no AR when its word is lost before the AR issues
        refetches = len(pending_order)
        ars = refetches if hit == "ar" else refetches - 1
        if refetches == 2:
            want = {CNT_STATE_PARITY: 2, CNT_REFETCH: 2, CNT_META_ERROR: 1}
            if status != OK:
                found.append(f"quad status {status} after a second refetch, expected the model's data")
            if updates and result_cycle is not None and result_cycle <= updates[-1][0]:
                found.append(f"quad result in cycle {result_cycle}, before the last update of A in cycle"
                             f" {updates[-1][0]}")
            if not updates or updates[-1][1:] != (LINE_READY, 0):
                found.append(f"A's last update {updates[-1:]}, expected R2's READY")
        else:
            want = {CNT_STATE_PARITY: 1, CNT_REFETCH: 1, CNT_META_ERROR: 1}
            if status != DATA_ERROR:
                found.append(f"quad status {status} without a second refetch, expected DATA_ERROR")
        found += await verdict(env, want)
        if refetches not in (1, 2):
            found.append(f"{refetches} PENDING updates of A, expected one or two")
        if [addr for _, addr in watch.refetch_ars] != [line.pa] * ars:
            found.append(f"refetch AR {refetch_list(watch)}, expected {ars} to PA {line.pa:#x}")

        # A read again after a second refetch
        if refetches == 2:
            allowed.clear()
            await read_again(env, a_quad, number, found)
        for problem in found:
            dut._log.error(f"{note}: {problem}")
        problems += await end_round(env, note, found)

    memory.pick = None
    dut._log.info(f"second detection before R1's close in rounds {reached}")
    if not reached:
        problems.append("no round had its second detection before R1's ERROR reached the update register")
    assert not problems, " | ".join(problems)
    await env.finish()
