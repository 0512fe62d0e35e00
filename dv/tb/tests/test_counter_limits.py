"""Error counters at 0xFFFF_FFFF and performance counters across their wrap, with COUNTER_CHANGED and irq."""
import cocotb
from cocotb.triggers import ClockCycles

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from model.tmu import DESC_ERROR, CacheCounters, pass_words
from tmu_env.env import (
    REG_COUNTER_IRQ_ENABLE,
    REG_IRQ_CLEAR,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PERF_CYCLES,
    REG_PERF_HITS,
    REG_PERF_MISSES,
    REG_PERF_QUADS,
    REG_PERF_RBEATS,
    err_count,
    start_env,
)
from tmu_env.inject import CNT_DATA_SBE, DataStore, Line, run_warp
from tmu_env.preload import COUNTER_MAX, perf_counter_flop, preload_perf, reset_with_error_counts
from tmu_env.registers import CNT_DESC_ERROR
from tmu_env.stimulus import beat, warp

COUNTER_CHANGED = 2
BAD_DESC = 5


def desc_error_warp(warp_id, count):
    """count beats with a descriptor index beyond DESC_COUNT, the rest null."""
    return warp(warp_id, [dict(op=SAMPLE_LOD, desc=BAD_DESC)] * count)


def predicted(beats, status):
    return sum(1 for sent in beats if sent.prediction.status == status)


async def irq_state(env):
    """IRQ_STATUS.COUNTER_CHANGED and the irq pin, sampled after the read has settled."""
    status = await env.read(REG_IRQ_STATUS)
    await ClockCycles(env.dut.clk, 2)
    return (status >> 1) & 1, int(env.dut.irq.value)


async def clear_changed(env):
    await env.write(REG_IRQ_CLEAR, COUNTER_CHANGED)
    changed, irq = await irq_state(env)
    assert (changed, irq) == (0, 0), f"COUNTER_CHANGED {changed}, irq {irq} after IRQ_CLEAR"


async def restart(env, descriptors=1, samplers=1):
    await env.start_tables()
    await env.set_counts(descriptors, samplers)


@cocotb.test()
async def test_error_counter_saturates(dut):
    """DESC_ERROR stops at 0xFFFF_FFFF, and an event on the stopped counter still sets COUNTER_CHANGED."""
    desc = Descriptor(fmt=RGBA8, width=16, height=16)
    env = await start_env(dut, [desc], [Sampler()], seed=901)
    start = COUNTER_MAX - 2
    await reset_with_error_counts(env, {CNT_DESC_ERROR: start})
    await restart(env)
    value = await env.read(err_count(CNT_DESC_ERROR))
    assert value == start, f"ERR_COUNT {CNT_DESC_ERROR} reads {value:#x} after the preload of {start:#x}"
    await env.write(REG_COUNTER_IRQ_ENABLE, 1 << CNT_DESC_ERROR)
    await env.write(REG_IRQ_ENABLE, COUNTER_CHANGED)
    expected = start

    # two events reach the limit, then one more on the stopped counter
    for warp_id, count in ((1, 2), (2, 1), (3, 3)):
        beats = desc_error_warp(warp_id, count)
        await run_warp(env, beats)
        env.check()
        expected = min(COUNTER_MAX, expected + predicted(beats, DESC_ERROR))
        value = await env.read(err_count(CNT_DESC_ERROR))
        changed, irq = await irq_state(env)
        dut._log.info(f"warp {warp_id}: DESC_ERROR {value:#x}, expected {expected:#x}, COUNTER_CHANGED {changed}, irq {irq}")
        assert value == expected, f"DESC_ERROR {value:#x} after warp {warp_id}, expected {expected:#x}"
        assert (changed, irq) == (1, 1), f"COUNTER_CHANGED {changed}, irq {irq} after {count} DESC_ERROR results"
        await env.drain_faults()
        await clear_changed(env)

    # with its enable bit clear, the stopped counter sets nothing
    await env.write(REG_COUNTER_IRQ_ENABLE, 0)
    await run_warp(env, desc_error_warp(4, 1))
    env.check()
    value = await env.read(err_count(CNT_DESC_ERROR))
    changed, irq = await irq_state(env)
    assert value == COUNTER_MAX, f"DESC_ERROR {value:#x} with its interrupt disabled"
    assert (changed, irq) == (0, 0), f"COUNTER_CHANGED {changed}, irq {irq} from a counter whose enable bit is clear"

    # a write clears the stopped counter and it counts again
    await env.write(err_count(CNT_DESC_ERROR), 0)
    beats = desc_error_warp(5, 2)
    await run_warp(env, beats)
    env.check()
    value = await env.read(err_count(CNT_DESC_ERROR))
    assert value == predicted(beats, DESC_ERROR), f"DESC_ERROR {value:#x} after the clear and two events"


@cocotb.test()
async def test_error_counter_saturates_in_one_step(dut):
    """DATA_SBE one below the limit takes two corrected words of one entry at once and stops at 0xFFFF_FFFF."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=902)
    start = COUNTER_MAX - 1
    await reset_with_error_counts(env, {CNT_DATA_SBE: start})
    await restart(env)
    store = DataStore(dut)
    # lanes 0 and 1 on texel (9, 5) in bank 2 word 0, lanes 2 and 3 on texel (11, 6) in bank 4 word 1
    quad = dict(op=SAMPLE_LOD, s=[9.5 / 64, 9.5 / 64, 11.5 / 64, 11.5 / 64], t=[5.5 / 64, 5.5 / 64, 6.5 / 64, 6.5 / 64])
    first = warp(1, [quad])
    await run_warp(env, first)
    env.check()
    value = await env.read(err_count(CNT_DATA_SBE))
    assert value == start, f"DATA_SBE {value:#x} after a warp without errors, preloaded {start:#x}"
    line = Line(env, first[0])
    words = pass_words(first[0].prediction)
    assert len(words) == 1 and len(words[0]) == 2, f"words read {words}"
    slots = store.line_slots(line.data)
    assert slots, "the line is not in the data store"
    model = CacheCounters(resident=[line.va])
    for line_va, bank, word in sorted(words[0]):
        for slot in slots:
            store.corrupt(bank, slot, word, [17 + 5 * bank])
        model.corrected.add((line_va, bank, word))
    await env.write(REG_COUNTER_IRQ_ENABLE, 1 << CNT_DATA_SBE)
    await env.write(REG_IRQ_ENABLE, COUNTER_CHANGED)

    for warp_id in (2, 3):
        beats = warp(warp_id, [quad])
        await run_warp(env, beats)
        env.check()
        model.run(beats[0].prediction)
        expected = min(COUNTER_MAX, start + model.single_bit)
        value = await env.read(err_count(CNT_DATA_SBE))
        changed, irq = await irq_state(env)
        dut._log.info(f"warp {warp_id}: DATA_SBE {value:#x}, model {model.single_bit} events, COUNTER_CHANGED {changed}")
        assert value == expected, f"DATA_SBE {value:#x}, expected {expected:#x} ({model.single_bit} corrected words)"
        assert (changed, irq) == (1, 1), f"COUNTER_CHANGED {changed}, irq {irq} after {model.single_bit} corrected words"
        await clear_changed(env)


def four_tile_quad(desc, tx, ty):
    """One texel in each of four neighbouring 8x4 tiles, so one pass meets four lines in one cycle."""
    s, t = [], []
    for lane in range(4):
        x = 8 * (tx + (lane & 1)) + 4 * (lane & 1)
        y = 4 * (ty + (lane >> 1)) + (lane >> 1)
        s.append((x + 0.5) / desc.width)
        t.append((y + 0.5) / desc.height)
    return dict(op=SAMPLE_LOD, s=s, t=t)


@cocotb.test()
async def test_perf_counters_wrap(dut):
    """Every performance counter wraps from 0xFFFF_FFFF to zero, also by four hits or misses in one cycle."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=903)
    quad = four_tile_quad(desc, 2, 3)
    model = CacheCounters()
    assert len(env.model.predict(beat(0, 0, **quad)).lines) == 4
    registers = (REG_PERF_QUADS, REG_PERF_HITS, REG_PERF_MISSES, REG_PERF_RBEATS)
    names = dict(zip(registers, ("PERF_QUADS", "PERF_HITS", "PERF_MISSES", "PERF_RBEATS")))

    # first warp: four misses in one sub-pass and seven passes of four hits
    for warp_id, preload in ((1, {REG_PERF_QUADS: COUNTER_MAX, REG_PERF_HITS: COUNTER_MAX - 1,
                                  REG_PERF_MISSES: COUNTER_MAX - 1, REG_PERF_RBEATS: COUNTER_MAX}),
                             (2, {REG_PERF_HITS: COUNTER_MAX - 2})):
        quiet = [await env.read(register) for register in registers]
        preload_perf(dut, preload)
        start = dict(zip(registers, quiet)) | preload
        seen = {register: await env.read(register) for register in preload}
        assert seen == preload, f"performance counters read {seen} after the preload of {preload}"
        ars, hits, misses = len(env.memory.ar_log), model.hits, model.misses
        beats = warp(warp_id, [quad] * 8)
        await run_warp(env, beats)
        env.check()
        for sent in beats:
            model.run(sent.prediction)
        events = {
            REG_PERF_QUADS: 8,
            REG_PERF_HITS: model.hits - hits,
            REG_PERF_MISSES: model.misses - misses,
            REG_PERF_RBEATS: sum(n for _, _, _, n in env.memory.ar_log[ars:]),
        }
        for register in registers:
            value = await env.read(register)
            expected = (start[register] + events[register]) & COUNTER_MAX
            dut._log.info(f"warp {warp_id}: {names[register]} {value:#x}, from {start[register]:#x} and {events[register]} events")
            assert value == expected, (
                f"{names[register]} {value:#x} after warp {warp_id}, expected {expected:#x}"
                f" ({start[register]:#x} and {events[register]} events)"
            )

    # PERF_CYCLES counts on through the wrap
    flop = perf_counter_flop(dut, REG_PERF_CYCLES)
    flop.value = COUNTER_MAX - 20
    written = env.clock.now
    await ClockCycles(dut.clk, 40)
    value = await env.read(REG_PERF_CYCLES)
    elapsed = env.clock.now - written
    dut._log.info(f"PERF_CYCLES {value} read {elapsed} cycles after it was set to 0xFFFF_FFEB")
    assert elapsed - 24 <= value <= elapsed - 18, f"PERF_CYCLES {value:#x} {elapsed} cycles after 0xFFFF_FFEB"
