"""A second refetch against the held ERROR of a refetch whose translation faulted."""
import cocotb
from cocotb.triggers import FallingEdge

from model.texture import RGBA8, Descriptor, Sampler
from model.tmu import OK
from test_clear_point import WALK_LATENCY, settled, spread_tiles, zero_counters
from test_refetch_timing import (
    FILL_LATENCY,
    INV_TEXEL_CACHE,
    INV_TLB,
    PortWatch,
    flip_until_counted,
    read_again,
    refetch_list,
    round_quad,
    statuses,
    update_problems,
    verdict,
)
from tmu_env.env import REG_PARK_CMD, REG_PARK_VALID, start_env
from tmu_env.inject import (
    CNT_REFETCH,
    CNT_STATE_PARITY,
    LINE_ERROR,
    LINE_PENDING,
    LINE_READY,
    REFETCH_ID,
    Line,
    count_snapshot,
    flip_state_parity,
    line_update_causes,
    refetch_request,
)
from tmu_env.mmu import PAGE_64K
from tmu_env.registers import CNT_XLATE_FAULT
from tmu_env.stimulus import warp
from tmu_env.tiles import tile_quad, tile_va
from tmu_env.timing import NEVER, BurstGate

# run length, one quiet R cycle in this many among the run's last beats (0 for none), R1's walk response
# against the run's first last beat, second flips against that response
XLATE_ROUNDS = ((0, 0, 0, (-4,)), (16, 6, 0, (-8, -4, 0, 3, 6)), (16, 6, 1, (-4,)), (16, 6, 2, (-4,)),
                (16, 6, 3, (-4,)), (16, 6, 4, (-4,)), (16, 6, 5, (-4,)), (16, 3, 1, (-4,)), (16, 2, 1, (-4,)),
                (16, 0, 2, (-8, 0, 10)), (6, 0, -2, (0,)))
# cycles from R1's walk request to the release of the fill run
RUN_HOLD = 24
PARK_REPLAY = 1
PARK_POLL = 64
WANT_UPDATES = [(LINE_ERROR, 0, 1), (LINE_PENDING, 0, 0), (LINE_ERROR, 0, 1), (LINE_PENDING, 0, 0),
                (LINE_READY, 0, 0)]


async def wait_or_parked(env, beats, limit=20000):
    """Waits for the results of beats and returns None, or the PARK_VALID bits if the warp is parked first."""
    for cycle in range(limit):
        await FallingEdge(env.dut.clk)
        if all(getattr(beat, "result", None) is not None for beat in beats):
            await env.wait_done(limit)
            return None
        if cycle % PARK_POLL == PARK_POLL - 1:
            parked = await env.read(REG_PARK_VALID)
            if parked:
                return parked
    raise AssertionError(f"no result and no park within {limit} cycles")


@cocotb.test()
async def test_second_refetch_ahead_of_held_xlate_close(dut):
    """A refetch that translates again faults and closes with ERROR behind a fill run while a second refetch starts.

    Each round sends one quad on a new line A whose page walk faults and is held, then a run of
    quads on other new lines whose fills are held. A's state parity is flipped, so the head check
    counts STATE_PARITY and its refetch R1 waits for A's fill. The walk is then answered with the
    fault, so the fill closes A with ERROR and the translation flag. R1 has no recorded address
    and translates again, marks A PENDING and walks. That walk is held, the run's fills are let
    go with their first beats ahead of their last ones, and R1's walk is answered with the fault
    at a chosen cycle against the run's first completed burst, so R1's ERROR waits behind fills
    that close in consecutive cycles. A's page is mapped from then on. A's state parity is
    flipped again at an offset from R1's walk response, so the head check counts STATE_PARITY
    again and requests a second refetch R2, which translates, now without a fault, and fetches.

    The first round has no run and gives the cycles from R1's walk response to its ERROR on a
    quiet R channel. Most rounds leave one quiet R cycle in every two, three or six among the
    run's last beats, so that R1's close can be taken in a quiet cycle and then wait behind the
    bursts that complete after it. The last rounds have no quiet cycle.

    The refetch entry must not be ready from R1's walk response until the cycle before R1's
    ERROR reaches the update register, R2's request must be taken in that cycle, R2's PENDING
    must follow that ERROR, and A's updates must be ERROR, PENDING, ERROR (both ERRORs with the
    translation flag), PENDING, READY. The quad must return the model's data after R2's READY,
    with STATE_PARITY 2, REFETCH 2, XLATE_FAULT 2, no record, one refetch AR to A's PA and three
    walks of its page, and a later quad on A must return the model's data. Every round must have
    its second detection before R1's ERROR reaches the update register, and every round with a
    run must see that ERROR later than on the quiet channel. A parked quad fails the round and
    is replayed.
    """
    desc = Descriptor(fmt=RGBA8, width=1024, height=512)
    small = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc, small], [Sampler()], seed=97, page=PAGE_64K, latency=FILL_LATENCY, jitter=0,
                          interleave=True, walk_latency=WALK_LATENCY, walk_jitter=0, watchdog_cycles=3000)
    gate = BurstGate(env.memory)
    memory = env.memory
    mmu = env.mmu
    await env.invalidate(INV_TEXEL_CACHE | INV_TLB)
    await zero_counters(env)
    longest = max(run for run, _, _, _ in XLATE_ROUNDS)
    tiles = spread_tiles(desc, None, longest, 4)
    pas = [env.mmu.translate(tile_va(desc, tile)) for tile in tiles]
    quads = [tile_quad(desc, tile) for tile in tiles]

    # first beats of the run, then its last beats in order with a quiet cycle in every `quiet`
    order = {}
    gaps = {"quiet": 0, "count": 0}

    def run_order(eligible):
        def rank(burst):
            if burst.addr in order:
                return (burst.sent, order[burst.addr])
            return (-1, 0)

        chosen = min(eligible, key=rank)
        if gaps["quiet"] and chosen.addr in order and chosen.sent == 1:
            gaps["count"] += 1
            if gaps["count"] % gaps["quiet"] == 0:
                return None
        return chosen

    memory.pick = run_order
    rounds = [(run, quiet, lead, offset) for run, quiet, lead, offsets in XLATE_ROUNDS for offset in offsets]
    quiet_close = None
    reached = []
    problems = []
    for number, (run, quiet, lead, offset) in enumerate(rounds):
        a_quad = dict(round_quad(small, number), desc=1)
        a_beats = warp(number % 32, [a_quad])
        line = Line(env, a_beats[0])
        vpn = line.va >> 12
        mmu.set_fault(line.va)
        order.clear()
        order.update({pa: index for index, pa in enumerate(pas[:run])})
        gaps.update(quiet=quiet, count=0)
        marks = (len(memory.completed), len(mmu.walk_log), len(mmu.response_log))
        walks = []
        events = {}

        def on_answer(walk, fault, vpn=vpn, line=line, walks=walks, events=events):
            if walk.vpn != vpn:
                return
            if len(walks) >= 2 and walk is walks[1]:
                events["r1_answer"] = (env.clock.now, fault)
                # R2 finds the page mapped
                mmu.clear_fault(line.va)

        mmu.listeners.append(on_answer)

        # A's walk held, the run's fills held behind A's quad
        watch = PortWatch(env, [CNT_STATE_PARITY])
        idle = count_snapshot(dut)
        updates = []
        takes = []
        waiting = []
        readies = []

        def on_cycle(now, vpn=vpn, walks=walks, events=events, updates=updates, takes=takes, waiting=waiting,
                     readies=readies, run=run, lead=lead, offset=offset, a_beats=a_beats):
            # the fill's walk and R1's are held, R2's goes as usual
            for walk in mmu.pending:
                if len(walks) < 2 and walk.vpn == vpn and all(walk is not other for other in walks):
                    walk.ready_cycle = NEVER
                    walks.append(walk)
            if "key" in events:
                update = line_update_causes(dut, *events["key"])
                if update is not None:
                    updates.append((now, *update))
                    dut._log.info(f"A's update (state, data flag, translation flag) {update} in cycle {now}")
                    for problem in update_problems([(cycle, state, data) for cycle, state, data, _ in updates[-2:]]):
                        dut._log.error(f"A's updates: {problem}")
            valid, ready = refetch_request(dut)
            if ready:
                readies.append(now)
            if valid:
                waiting.append(now)
                if ready:
                    takes.append(now)
                    dut._log.info(f"refetch request taken in cycle {now}")
            result = getattr(a_beats[0], "result", None)
            if result is not None and "result" not in events:
                events["result"] = now
            # R1's walk held, the run and R1's walk response placed against each other
            if len(walks) >= 2 and "release" not in events:
                start = now + RUN_HOLD
                events["release"] = start
                for fill in list(gate.held):
                    gate.release(fill, start)
                respond = start + run + lead
                walks[1].ready_cycle = respond
                events["due"] = respond + 1 + offset
            if events.get("due") == now:
                flip_state_parity(dut, *events["key"])
                events["flip"] = now

        watch.listeners.append(on_cycle)
        gate.shut = True
        env.send_warp(a_beats)
        keys = await settled(env, idle, lambda: len(walks) == 1)
        assert len(keys) == 1, f"A's quad holds tag lines {keys}"
        a_key = keys[0]
        events["key"] = a_key
        run_warps = [warp(48 + part, quads[8 * part : min(8 * part + 8, run)]) for part in range((run + 7) // 8)]
        for beats in run_warps:
            env.send_warp(beats)
        await settled(env, idle, lambda: len(gate.held) == run, settle=30)
        assert sorted(burst.addr for burst in gate.held) == sorted(pas[:run]), (
            f"held fills {sorted(hex(burst.addr) for burst in gate.held)}"
        )
        gate.shut = False

        # first flip while A's walk is out, then the walk faults
        await flip_until_counted(dut, watch, a_key)
        walks[0].ready_cycle = env.clock.now + 1
        parked = await wait_or_parked(env, a_beats)
        watch.running = False
        mmu.listeners.remove(on_answer)
        mmu.clear_fault(line.va)

        # what the round reached
        note = (f"run {run}" + (f" quiet 1 in {quiet}" if quiet else "") + f", walk response {lead} after the run's"
                f" first last beat, second flip {offset}")
        status = statuses(a_beats)[0]
        completed = memory.completed[marks[0] :]
        lasts = sorted(cycle for cycle, arid, addr, _ in completed if arid < REFETCH_ID and addr in order)
        a_walks = [cycle for cycle, _, walk_vpn in mmu.walk_log[marks[1] :] if walk_vpn == vpn]
        answers = [cycle for cycle, _, walk_vpn in mmu.response_log[marks[2] :] if walk_vpn == vpn]
        errors = [cycle for cycle, state, _, _ in updates if state == LINE_ERROR]
        pendings = [cycle for cycle, state, _, _ in updates if state == LINE_PENDING]
        r1_close = errors[1] if len(errors) >= 2 else None
        r1_answer = events.get("r1_answer", (None, None))[0]
        second = watch.detections[1:]
        r2_waits = [cycle for cycle in waiting if takes and cycle > takes[0]]
        held_for = None
        early = []
        if r1_close is not None and r1_answer is not None:
            if quiet_close is None:
                quiet_close = r1_close - r1_answer
            held_for = r1_close - r1_answer - quiet_close
            early = [cycle for cycle in readies if r1_answer <= cycle < r1_close - 1]
        free = next((cycle for cycle in readies if r1_answer is not None and cycle >= r1_answer), None)
        dut._log.info(f"{note}: A at tag line {a_key}, walks of A's page {a_walks}, answered {answers}, run let go"
                      f" for {events.get('release')}, run last beats {lasts[:1]} to {lasts[-1:]}, detections"
                      f" {watch.detections}, second flip {events.get('flip')}, refetch requests taken {takes},"
                      f" R1's walk answered {events.get('r1_answer')}, refetch entry ready again in cycle {free},"
                      f" R1's ERROR in cycle {r1_close} held {held_for} cycles, R2's PENDING in cycle {pendings[1:2]}, refetch AR {refetch_list(watch)},"
                      f" updates (cycle, state, data, translation) {updates}, quad status {status} in cycle"
                      f" {events.get('result')}, PARK_VALID {parked}")
        found = []
        if parked:
            found.append(f"A's quad was parked as a faulted quad (PARK_VALID {parked:#x})")
            slot = (parked & -parked).bit_length() - 1
            await env.write(REG_PARK_CMD, slot | (PARK_REPLAY << 4))
            await env.wait_done(20000)
            status = statuses(a_beats)[0]
        if "flip" not in events:
            found.append("the second state flip was never made")
        if events.get("r1_answer", (None, 0))[1] == 0:
            found.append(f"R1's walk was not answered with a fault: {events.get('r1_answer')}")
        if second and r1_close is not None and second[0] < r1_close:
            reached.append(note)
        else:
            found.append(f"second detection {second[:1]} not before R1's ERROR in cycle {r1_close}")
        if run and (held_for is None or held_for <= 0):
            found.append(f"R1's ERROR was not held behind the run ({held_for} cycles against the quiet close)")
        if [update[1:] for update in updates] != WANT_UPDATES:
            found.append(f"A's updates {[update[1:] for update in updates]}, expected {WANT_UPDATES}")
        found += update_problems([(cycle, state, data) for cycle, state, data, _ in updates])
        if len(takes) != 2:
            found.append(f"refetch requests taken in cycles {takes}, expected two")
        elif r1_close is not None:
            want_take = r1_close - 1 if r2_waits and r2_waits[0] < r1_close - 1 else r2_waits[0] if r2_waits else None
            if takes[1] != want_take:
                found.append(f"R2's request, waiting from cycle {r2_waits[:1]}, taken in cycle {takes[1]}, expected"
                             f" {want_take} with R1's ERROR in the update register in cycle {r1_close}")
        if early:
            found.append(f"refetch entry ready in cycles {early} while R1's ERROR of cycle {r1_close} waited")
        if len(pendings) >= 2 and r1_close is not None and pendings[1] < r1_close:
            found.append(f"R2's PENDING in cycle {pendings[1]} ahead of R1's ERROR in cycle {r1_close}")
        if status != OK:
            found.append(f"quad status {status}, expected the model's data after R2")
        if updates and events.get("result") is not None and events["result"] <= updates[-1][0]:
            found.append(f"quad result in cycle {events['result']}, before A's last update in cycle {updates[-1][0]}")
        found += await verdict(env, {CNT_STATE_PARITY: 2, CNT_REFETCH: 2, CNT_XLATE_FAULT: 2}, [])
        if [addr for _, addr in watch.refetch_ars] != [line.pa]:
            found.append(f"refetch AR {refetch_list(watch)}, expected one to PA {line.pa:#x}")
        elif len(answers) == 3 and watch.refetch_ars[0][0] <= answers[2]:
            found.append(f"refetch AR {refetch_list(watch)} before R2's walk response in cycle {answers[2]}")
        if len(a_walks) != 3:
            found.append(f"walks of A's page in cycles {a_walks}, expected the fill's, R1's and R2's")

        # A read again
        await read_again(env, a_quad, number, found)
        for problem in found:
            dut._log.error(f"{note}: {problem}")
        problems += [f"{note}: {problem}" for problem in found]
        await env.invalidate(INV_TEXEL_CACHE | INV_TLB)
        await zero_counters(env)
        env.scoreboard.records.clear()

    memory.pick = None
    dut._log.info(f"R1's ERROR {quiet_close} cycles after its walk response on a quiet R channel, second detection"
                  f" before R1's ERROR in rounds {reached}")
    assert not problems, " | ".join(problems)
    await env.finish()
