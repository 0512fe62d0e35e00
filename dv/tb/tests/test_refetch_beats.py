"""Late R beats of a refetch that lost its request word, against a second refetch behind it."""
import cocotb

from model.tmu import DATA_ERROR, FAULT_DATA, OK
from test_clear_point import zero_counters
from test_refetch_timing import (
    TWO_BITS,
    PortWatch,
    allow_status,
    end_round,
    refetch_list,
    resident_line,
    round_quad,
    small_env,
    statuses,
    verdict,
)
from tmu_env.inject import (
    ALL_WORDS,
    CNT_DATA_DBE,
    CNT_META_ERROR,
    CNT_REFETCH,
    LINE_ERROR,
    REFETCH_ID,
    DataStore,
    count_snapshot,
    flip_refetch_word,
    handle_int,
    line_update,
    refetch_request,
)
from tmu_env.stimulus import warp
from tmu_env.timing import NEVER

# cycles after R1's AR at which the second detection, if it has not come, is taken as reached
ANCHOR_LIMIT = 300
# R1's word hit at its AR or in the cycle after its first beat, and its two beats each let go at
# (anchor, offset) from R1's AR or from the second detection
ROUNDS = (
    ("both after R2's request", "ar", ("second", 20), ("second", 21)),
    ("both long after R2's request", "ar", ("second", 150), ("second", 151)),
    ("first early, last after R2's request", "ar", ("ar", 2), ("second", 20)),
    ("spaced around R2's request", "ar", ("second", 3), ("second", 60)),
    ("first at once, last long after", "ar", ("ar", 0), ("second", 120)),
    ("word lost between the beats", "beat", ("ar", 0), ("second", 20)),
    ("word lost between the beats, last soon after", "beat", ("ar", 0), ("second", 3)),
) + tuple(
    (f"first early, last at second detection + {offset}", "ar", ("ar", 2), ("second", offset))
    for offset in (0, 1, 2, 3, 4, 5, 6, 8)
)


@cocotb.test()
async def test_late_beats_after_lost_word_close(dut):
    """R1 loses its word with its beats still to come and closes its line, then R2 starts on another line.

    Each round makes two fresh resident lines A and B with a double-bit error in every word and
    sends one warp with a quad on A and then a quad on B. A's detection starts refetch R1, whose
    burst the L2 model holds beat by beat. Two bits of the refetch entry's word are flipped in
    the cycle of R1's AR, or in the cycle after R1's first beat, so R1 closes A with ERROR and
    the data flag. The head then retires A's entry and detects B, which asks for refetch R2.
    R1's beats, with ARID 0x80 and A's data, are let go at set offsets from R1's AR or from B's
    detection (or from ANCHOR_LIMIT cycles after R1's AR when B is not detected by then).

    R2's AR must come after R1's last beat (one refetch outstanding), A's quad must return
    DATA_ERROR with a FAULT_DATA record naming A, B's quad the model's data, and the counters must
    read DATA_DBE 2, REFETCH 2 and META_ERROR 1. A hang fails by the watchdog. A round reaches
    the case in question when R1's ERROR and B's detection both come before R1's last beat. That
    is logged per round and not required, as the specification leaves the time of R1's close open.
    """
    env, desc, gate = await small_env(dut, 97)
    memory = env.memory
    await zero_counters(env)
    allowed = allow_status(env, DATA_ERROR, FAULT_DATA)
    r1 = {"arm": False, "burst": None, "due": [NEVER, NEVER]}

    def hold_r1(kind, burst):
        if kind == "ar" and burst.arid == REFETCH_ID and r1["arm"]:
            r1["arm"] = False
            r1["burst"] = burst

    def beat_gate(eligible):
        now = env.clock.now
        for burst in eligible:
            if burst is r1["burst"] and now < r1["due"][burst.sent]:
                continue
            return burst
        return None

    # a beat at a time, so that R1's second beat can be held after its first
    memory.interleave = True
    memory.listeners.append(hold_r1)
    memory.pick = beat_gate
    reached = []
    problems = []
    for number, (name, hit, first_beat, last_beat) in enumerate(ROUNDS):
        a_quad = round_quad(desc, 2 * number)
        b_quad = round_quad(desc, 2 * number + 1)
        a_line, a_key = await resident_line(env, gate, count_snapshot(dut), 3 * number % 60, a_quad)
        b_line, b_key = await resident_line(env, gate, count_snapshot(dut), (3 * number + 1) % 60, b_quad)
        await zero_counters(env)
        store = DataStore(dut)
        assert store.corrupt_line(a_line.data, [5, 44], **ALL_WORDS), "line A is not in the data store"
        assert store.corrupt_line(b_line.data, [5, 44], **ALL_WORDS), "line B is not in the data store"
        allowed.clear()
        allowed.add(a_line.va)
        r1.update(arm=True, burst=None, due=[NEVER, NEVER])

        watch = PortWatch(env, [CNT_DATA_DBE])
        events = {"beats": [], "ready": []}

        def on_cycle(now, a_key=a_key, events=events, hit=hit, first_beat=first_beat, last_beat=last_beat):
            beats = events["beats"]
            if dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1 and handle_int(dut.m_axi_rid) == REFETCH_ID:
                beats.append((now, handle_int(dut.m_axi_rlast)))
            if watch.refetch_ars and "ar" not in events:
                events["ar"] = watch.refetch_ars[0][0]
            if "ar" in events and "word" not in events and (hit == "ar" or (beats and now > beats[0][0])):
                flip_refetch_word(dut, TWO_BITS)
                events["word"] = now
            if line_update(dut, *a_key) == (LINE_ERROR, 1) and "close" not in events:
                events["close"] = now
            if "ar" in events and "second" not in events:
                later = [cycle for cycle in watch.detections if cycle > events["ar"]]
                if later:
                    events["second"] = later[0]
                    events.setdefault("anchor", later[0])
            if "ar" in events and len(beats) < 2 and refetch_request(dut)[1] == 1:
                events["ready"].append(now)
            if "ar" in events and now >= events["ar"] + ANCHOR_LIMIT:
                events.setdefault("anchor", now)
            for index, (anchor, offset) in enumerate((first_beat, last_beat)):
                base = events.get("anchor" if anchor == "second" else anchor)
                if r1["due"][index] == NEVER and base is not None:
                    r1["due"][index] = max(base + offset, now + 1)

        watch.listeners.append(on_cycle)
        pair = warp(3 * number % 60 + 2, [a_quad, b_quad])
        env.send_warp(pair)
        await env.wait_done(20000)
        watch.running = False

        # what the round reached
        a_status, b_status = statuses(pair)[:2]
        ars = watch.refetch_ars
        r1_beats = [cycle for cycle, _ in events["beats"][:2]]
        r1_last = r1_beats[-1] if len(r1_beats) == 2 else None
        close, second, word = events.get("close"), events.get("second"), events.get("word")
        r2_ar = ars[1][0] if len(ars) > 1 else None
        note = f"round {number} ({name})"
        dut._log.info(f"{note}: A {a_line.pa:#x} at tag line {a_key}, B {b_line.pa:#x} at tag line {b_key},"
                      f" detections {watch.detections}, refetch AR {refetch_list(watch)}, R1's word hit in cycle"
                      f" {word}, A's ERROR in cycle {close}, R1's beats due {r1['due']}, refetch R beats (cycle,"
                      f" last) {events['beats']}, refetch entry ready before R1's last beat in cycles"
                      f" {events['ready'][:4]}{' ...' if len(events['ready']) > 4 else ''}, statuses A {a_status}"
                      f" B {b_status}")
        if None not in (r1_last, close, second) and close < r1_last and second < r1_last:
            reached.append(number)
            dut._log.info(f"{note}: reached, R1's ERROR in cycle {close} and B's detection in cycle {second} ahead of"
                          f" R1's last beat in cycle {r1_last}, R2's AR in cycle {r2_ar}")
        else:
            dut._log.info(f"{note}: not reached, R1's ERROR in cycle {close}, B's detection in cycle {second},"
                          f" R1's last beat in cycle {r1_last}, R2's AR in cycle {r2_ar}")

        found = []
        if len(r1_beats) != 2 or any(cycle < due for cycle, due in zip(r1_beats, r1["due"])):
            found.append(f"R1's beats in cycles {r1_beats}, planned for {r1['due']}, so the hold did not work")
        if word is None or r1_last is None or word >= r1_last:
            found.append(f"R1's word hit in cycle {word}, not ahead of its last beat in cycle {r1_last}")
        if r2_ar is not None and r1_last is not None and r2_ar <= r1_last:
            found.append(f"R2's AR in cycle {r2_ar} with R1's burst outstanding (last beat in cycle {r1_last})")
        if [addr for _, addr in ars] != [a_line.pa, b_line.pa]:
            found.append(f"refetch AR {refetch_list(watch)}, expected R1 to {a_line.pa:#x} then R2 to {b_line.pa:#x}")
        if len(events["beats"]) != 4:
            found.append(f"{len(events['beats'])} refetch R beats, expected two of R1 and two of R2")
        if a_status != DATA_ERROR:
            found.append(f"A's quad returned {a_status}, expected DATA_ERROR after R1's lost word")
        if b_status != OK:
            found.append(f"B's quad returned {b_status}, expected the model's data after R2")
        found += await verdict(env, {CNT_DATA_DBE: 2, CNT_REFETCH: 2, CNT_META_ERROR: 1})
        for problem in found:
            dut._log.error(f"{note}: {problem}")
        problems += await end_round(env, note, found)

    memory.pick = None
    dut._log.info(f"rounds that reached the case: {reached} of {len(ROUNDS)}")
    print(f"METRIC refetch_late_beat_rounds_reached={len(reached)}")
    assert not problems, " | ".join(problems)
    await env.finish()
