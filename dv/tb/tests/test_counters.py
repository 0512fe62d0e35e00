"""Counters that several units or lines raise in one cycle, checked against the model's counts."""
import cocotb

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from model.tmu import CacheCounters, pass_lines, pass_words
from tmu_env.env import REG_PERF_HITS, REG_PERF_MISSES, REG_PERF_QUADS, REG_PERF_RBEATS, start_env
from tmu_env.inject import CNT_DATA_SBE, DataStore, Line, clear_counters, counters, run_warp
from tmu_env.stimulus import beat, warp

PERF = (REG_PERF_QUADS, REG_PERF_HITS, REG_PERF_MISSES, REG_PERF_RBEATS)


def four_tile_quad(desc, tx, ty):
    """One texel in each of four neighbouring 8x4 tiles, so one pass meets four lines in four tag banks."""
    s, t = [], []
    for lane in range(4):
        x = 8 * (tx + (lane & 1)) + 4 * (lane & 1)
        y = 4 * (ty + (lane >> 1)) + (lane >> 1)
        s.append((x + 0.5) / desc.width)
        t.append((y + 0.5) / desc.height)
    return dict(op=SAMPLE_LOD, s=s, t=t)


async def read_perf(env):
    return [await env.read(address) for address in PERF]


async def clear_perf(env):
    for address in PERF:
        await env.write(address, 0)


def r_beats(env, start):
    return sum(beats for _, _, _, beats in env.memory.ar_log[start:])


@cocotb.test()
async def test_four_hits_in_one_sub_pass(dut):
    """A pass that looks up four lines in one cycle raises PERF_MISSES and then PERF_HITS by four."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=801)
    quad = four_tile_quad(desc, 2, 3)
    prediction = env.model.predict(beat(0, 0, **quad))
    assert [len(lines) for lines in pass_lines(prediction)] == [4], f"passes {pass_lines(prediction)}"
    expected = CacheCounters()
    await clear_perf(env)
    ars = len(env.memory.ar_log)

    # eight quads on four new lines, then the same eight again on the resident lines
    for warp_id in (1, 2):
        beats = warp(warp_id, [quad] * 8)
        await run_warp(env, beats)
        env.check()
        for sent in beats:
            expected.run(sent.prediction)
        quads, hits, misses, rbeats = await read_perf(env)
        dut._log.info(f"warp {warp_id}: PERF_QUADS {quads}, PERF_HITS {hits}, PERF_MISSES {misses}, "
                      f"PERF_RBEATS {rbeats}; model hits {expected.hits}, misses {expected.misses}")
        assert (hits, misses) == (expected.hits, expected.misses), (
            f"PERF_HITS {hits}, PERF_MISSES {misses}, the model counts {expected.hits} and {expected.misses}"
        )
        assert quads == 8 * warp_id, f"PERF_QUADS {quads}"
        assert rbeats == r_beats(env, ars), f"PERF_RBEATS {rbeats}, {r_beats(env, ars)} R beats on the bus"


@cocotb.test()
async def test_two_corrected_words_in_one_entry(dut):
    """Single-bit errors in two words that one FIFO entry reads raise DATA_SBE by two for every read."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=802)
    store = DataStore(dut)
    # lanes 0 and 1 on texel (9, 5) in bank 2 word 0, lanes 2 and 3 on texel (11, 6) in bank 4 word 1
    s = [9.5 / 64, 9.5 / 64, 11.5 / 64, 11.5 / 64]
    t = [5.5 / 64, 5.5 / 64, 6.5 / 64, 6.5 / 64]
    quad = dict(op=SAMPLE_LOD, s=s, t=t)
    first = warp(1, [quad])
    await run_warp(env, first)
    env.check()
    line = Line(env, first[0])
    words = pass_words(first[0].prediction)
    assert len(words) == 1 and len(words[0]) == 2, f"words read {words}"
    slots = store.line_slots(line.data)
    assert slots, "the line is not in the data store"
    expected = CacheCounters(resident=[line.va])
    for line_va, bank, word in sorted(words[0]):
        for slot in slots:
            store.corrupt(bank, slot, word, [17 + 5 * bank])
        expected.corrected.add((line_va, bank, word))
    dut._log.info(f"line {line.va:#x} in slots {slots}, single-bit errors in {sorted(words[0])}")

    for warp_id, count in ((2, 1), (3, 8)):
        await clear_counters(env, CNT_DATA_SBE)
        before = expected.single_bit
        beats = warp(warp_id, [quad] * count)
        await run_warp(env, beats)
        env.check()
        for sent in beats:
            if sent.lane_mask:
                expected.run(sent.prediction)
        (sbe,) = await counters(env, CNT_DATA_SBE)
        dut._log.info(f"warp {warp_id} with {count} quads: DATA_SBE {sbe}, model {expected.single_bit - before}")
        assert sbe == expected.single_bit - before, f"DATA_SBE {sbe}, the model counts {expected.single_bit - before}"
