"""Data-store ECC: corrected and refetched words, persistent errors and recovery time."""
import random

import cocotb
from cocotb.triggers import Timer

from model.texture import BC6H_SF16, BC7, RGBA8, Descriptor, Sampler
from model.tmu import DATA_ERROR, FAULT_DATA, CacheCounters, Prediction, Record
from tmu_env.env import start_env
from tmu_env.error_counts import check_error_counters
from tmu_env.inject import (
    ALL_WORDS,
    BANKS,
    CNT_DATA_DBE,
    CNT_DATA_SBE,
    CNT_REFETCH,
    RECOVERY_LIMIT,
    REFETCH_AR_LATENCY,
    REFETCH_ID,
    TIMING,
    Line,
    clear_counters,
    flip,
    handle_int,
    run_warp,
    spread_quad,
    store_word,
    texel_quad,
    warp_latency,
)
from tmu_env.store_writes import StepDataStore
from tmu_env.stimulus import fill_bptc, warp


@cocotb.test()
async def test_injection_handles(dut):
    """Every RAM model and parity flop the error tests write is reachable and takes a written value."""
    await start_env(dut, seed=200)
    handles = {
        "data store": dut.u_data.u_store.g_bank[7].u_bank.u_ram.mem[255],
        "footprint payload": dut.u_fpfifo.u_payload_ram.mem[0],
        "footprint side": dut.u_fpfifo.u_side_ram.mem[0],
        "request RAM": dut.u_fe.u_reqram.g_bank[1].u_ram.mem[0],
        "state parity": dut.u_tag.g_bank[3].u_bank.state_parity_q,
        "tag parity": dut.u_tag.g_bank[3].u_bank.tag_parity_q,
        "reference count": dut.u_tag.g_bank[3].u_bank.count_code_q[63],
        "miss entry": dut.u_miss.u_word_ram.mem[0],
    }
    wrong = []
    for name, handle in handles.items():
        old = flip(handle, [0])
        await Timer(1, "ps")
        if handle_int(handle) != old ^ 1:
            wrong.append(name)
        flip(handle, [0])
    assert not wrong, f"writes not taken: {wrong}"

    # two flips of one data-store row in one time step must both land
    store = StepDataStore(dut)
    row = store_word(dut, 7, 255)
    await Timer(1, "ps")
    old = handle_int(row)
    store.corrupt(7, 255, 0, [0])
    store.corrupt(7, 255, 1, [0])
    await Timer(1, "ps")
    both = handle_int(row)
    store.corrupt(7, 255, 0, [0])
    store.corrupt(7, 255, 1, [0])
    await Timer(1, "ps")
    assert both == old ^ 1 ^ (1 << 72), f"row {old:#x} became {both:#x} after flips in both words"
    assert handle_int(row) == old, "the row was not put back"


async def ecc_env(dut, seed, fmt=RGBA8, **options):
    desc = Descriptor(fmt=fmt, width=64, height=64)
    settings = dict(TIMING)
    settings.update(options)
    env = await start_env(dut, [desc], [Sampler()], seed=seed, **settings)
    if fmt != RGBA8:
        fill_bptc(env, desc, random.Random(seed))
    return env, desc


def line_warp(warp_id, desc, x, y):
    return warp(warp_id, [texel_quad(desc, x, y)] + [spread_quad(desc, x & ~1, y & ~1) for _ in range(7)])


@cocotb.test()
async def test_data_single_bit(dut):
    """A single-bit error in every word of a resident line is corrected and counted."""
    env, desc = await ecc_env(dut, 201)
    store = StepDataStore(dut)
    beats = line_warp(1, desc, 10, 5)
    await run_warp(env, beats)
    line = Line(env, beats[0])
    slots = store.corrupt_line(line.data, [13], **ALL_WORDS)
    assert slots, "the line is not in the data store"
    ars = len(env.memory.ar_log)
    beats = line_warp(2, desc, 10, 5)
    await run_warp(env, beats)
    env.check()
    # every pass of the second warp counts each corrected word it reads
    expected = CacheCounters(resident=[line.va])
    expected.corrected = {(line.va, bank, word) for bank in range(BANKS) for word in (0, 1)}
    for beat in beats:
        expected.run(beat.prediction)
    dut._log.info(f"slots {slots}, the model counts {expected.single_bit} corrected words")
    assert expected.single_bit > 0, "the model reads none of the corrupted words"
    await check_error_counters(env, {CNT_DATA_SBE: expected.single_bit}, "single-bit errors:")
    assert len(env.memory.ar_log) == ars, "a corrected line was fetched again"


async def check_refetch(env, line, ars_before, walks_before):
    refetches = [(cycle, arid, addr) for cycle, arid, addr, _ in env.memory.ar_log[ars_before:] if arid == REFETCH_ID]
    assert refetches, f"no AR with ARID {REFETCH_ID:#x}: {env.memory.ar_log[ars_before:]}"
    assert all(addr == line.pa for _, _, addr in refetches), f"refetch addresses {refetches}, line PA {line.pa:#x}"
    walks = [vpn for cycle, _, vpn in env.mmu.walk_log[walks_before:] if vpn == line.va >> 12 and cycle >= refetches[0][0]]
    assert not walks, f"the refetch walked VPN {line.va >> 12:#x}"
    return refetches


def timeline(env, beats, line):
    """Acceptance, AR and completion cycles of the line's bursts and the last result, for the log."""
    bursts = [(cycle, hex(arid)) for cycle, arid, addr, _ in env.memory.ar_log if addr == line.pa]
    done = [(cycle, hex(arid)) for cycle, arid, addr, _ in env.memory.completed if addr == line.pa]
    walks = [cycle for cycle, _, vpn in env.mmu.walk_log if vpn == line.va >> 12]
    return (
        f"beat 0 accepted {beats[0].accepted_cycle + 1}, walks {walks}, AR {bursts}, R done {done},"
        f" last result {max(beat.result.cycle for beat in beats)}"
    )


@cocotb.test()
async def test_data_double_bit_resident(dut):
    """A double-bit error on a resident line: refetch from the recorded PA, OK results, recovery time."""
    env, desc = await ecc_env(dut, 202)
    store = StepDataStore(dut)
    beats = line_warp(1, desc, 20, 9)
    await run_warp(env, beats)
    line = Line(env, beats[0])
    ars, walks = len(env.memory.ar_log), len(env.mmu.walk_log)
    assert store.corrupt_line(line.data, [3, 40], **ALL_WORDS), "the line is not in the data store"
    beats = line_warp(2, desc, 20, 9)
    latency = await run_warp(env, beats)
    env.check()
    refetches = await check_refetch(env, line, ars, walks)
    dut._log.info(f"METRIC dbe_resident_warp_latency={latency} (limit {RECOVERY_LIMIT})")
    dut._log.info(timeline(env, beats, line))
    print(f"METRIC dbe_resident_warp_latency={latency}")
    # the head entry fails once, and the entries behind it wait for the refetched line
    await check_error_counters(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, "double-bit error on a resident line:")
    assert len(refetches) == 1, f"refetch ARs {refetches}"
    assert latency <= RECOVERY_LIMIT, f"warp took {latency} cycles after a double-bit error"


async def double_bit_fill(dut, seed, fmt, metric):
    """An isolated warp whose own new line takes a double-bit error as it lands, timed from beat 0."""
    env, desc = await ecc_env(dut, seed, fmt)
    store = StepDataStore(dut)
    # a warm-up warp on another line brings in the tables and the page
    await run_warp(env, line_warp(1, desc, 1, 17))
    beats = line_warp(2, desc, 33, 17)
    line = Line(env, beats[0])
    ars, walks = len(env.memory.ar_log), len(env.mmu.walk_log)
    injector = cocotb.start_soon(store.corrupt_landing(line.data, [7, 51]))
    env.send_warp(beats)
    await env.wait_done(20000)
    slots = await injector
    env.check()
    latency = warp_latency(beats)
    dut._log.info(f"METRIC {metric}={latency} (slot {slots}, limit {RECOVERY_LIMIT})")
    dut._log.info(timeline(env, beats, line))
    print(f"METRIC {metric}={latency}")
    # DATA_DBE of 0 means the line was read before the injection reached the RAM model
    await check_error_counters(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, "double-bit error on the warp's own fill:")
    refetches = await check_refetch(env, line, ars, walks)
    assert len(refetches) == 1, f"refetch ARs {refetches}"
    assert latency <= RECOVERY_LIMIT, f"warp took {latency} cycles after a double-bit error on its own fill"


@cocotb.test()
async def test_data_double_bit_fill(dut):
    """A double-bit error injected as the line lands, read by the warp that missed on it."""
    await double_bit_fill(dut, 203, RGBA8, "dbe_fill_warp_latency")


@cocotb.test()
async def test_data_double_bit_fill_bc7(dut):
    """The isolated warp with a double-bit error on its own fill, on a BC7 texture."""
    await double_bit_fill(dut, 206, BC7, "dbe_fill_warp_latency_bc7")


@cocotb.test()
async def test_data_double_bit_fill_bc6h(dut):
    """The isolated warp with a double-bit error on its own fill, on a BC6H_SF16 texture."""
    await double_bit_fill(dut, 207, BC6H_SF16, "dbe_fill_warp_latency_bc6h")


@cocotb.test()
async def test_data_double_bit_busy_tlb(dut):
    """The refetch goes out while eight walks to other pages are outstanding, without waiting for them."""
    env, desc = await ecc_env(dut, 204, walk_latency=400, watchdog_cycles=8000)
    store = StepDataStore(dut)
    other = env.layout.place_texture(Descriptor(fmt=RGBA8, width=256, height=256))
    env.layout.write_descriptor(1, other)
    await env.set_counts(2, 1)
    # the other texture's descriptor is fetched now, from a page the busy warp does not use
    quiet = warp(1, [texel_quad(desc, 4, 4), texel_quad(other, 8, 200) | dict(desc=1)])
    await run_warp(env, quiet)
    target = line_warp(2, desc, 44, 30)
    await run_warp(env, target)
    line = Line(env, target[0])
    ars, walks = len(env.memory.ar_log), len(env.mmu.walk_log)
    assert store.corrupt_line(line.data, [0, 63], **ALL_WORDS)
    # beat 0 misses on a line of a resident page, so the corrupted line of beat 7 reaches
    # the FIFO head only after the busy warp's walks have gone out
    affected = warp(3, [texel_quad(desc, 60, 5)] + [texel_quad(desc, 4, 4)] * 6 + [texel_quad(desc, 44, 30)])
    # eight beats on eight fresh 4 KiB pages of the other texture, four tile rows apart
    busy = warp(4, [texel_quad(other, 8, 16 * n) | dict(desc=1) for n in range(8)])
    env.send_warp(affected)
    env.send_warp(busy)
    await env.wait_done(40000)
    env.check()
    refetches = await check_refetch(env, line, ars, walks)
    new_walks = env.mmu.walk_log[walks:]
    refetch_cycle = refetches[0][0]
    busy_vpns = {vpn for _, _, vpn in new_walks}
    answers = [cycle for cycle, _, vpn in env.mmu.response_log if vpn in busy_vpns]
    outstanding = sum(1 for cycle, _, _ in new_walks if cycle <= refetch_cycle)
    recovery = max(beat.result.cycle for beat in affected) - refetch_cycle
    # detection comes REFETCH_AR_LATENCY cycles before the refetch AR, and both ends count, as in the
    # streaming run
    from_detection = recovery + REFETCH_AR_LATENCY + 1
    dut._log.info(
        f"METRIC dbe_busy_tlb_refetch_to_result={recovery} (refetch AR at {refetch_cycle}, {outstanding} walks"
        f" issued before it, walk answers {sorted(answers)}, warp latency {warp_latency(affected)},"
        f" {from_detection} cycles from detection, limit {RECOVERY_LIMIT})"
    )
    print(f"METRIC dbe_busy_tlb_refetch_to_result={recovery}")
    await check_error_counters(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, "double-bit error with walks outstanding:")
    assert len(refetches) == 1, f"refetch ARs {refetches}"
    assert len(new_walks) >= 8, f"{len(new_walks)} walks for the busy warp"
    assert outstanding >= 8, f"{outstanding} walks outstanding when the refetch went out, the case did not arise"
    assert refetch_cycle < min(answers), "the refetch waited for a walk answer"
    assert from_detection <= RECOVERY_LIMIT, f"the affected warp took {from_detection} cycles from detection"


@cocotb.test()
async def test_data_double_bit_persistent(dut):
    """A double-bit error that comes back after each refetch ends in DATA_ERROR and a FAULT_DATA record."""
    env, desc = await ecc_env(dut, 205)
    store = StepDataStore(dut)
    await run_warp(env, line_warp(1, desc, 2, 2))
    beats = warp(2, [texel_quad(desc, 50, 40)] + [texel_quad(desc, 2, 2)] * 7)
    line = Line(env, beats[0])
    await run_warp(env, warp(3, [texel_quad(desc, 50, 40)] * 8))
    await clear_counters(env, CNT_DATA_DBE, CNT_REFETCH)
    slots = store.corrupt_line(line.data, [21, 22], **ALL_WORDS)
    assert len(slots) == 1, f"line slots {slots}"
    watcher = cocotb.start_soon(store.corrupt_landing(line.data, [21, 22], slot=slots[0], times=2))
    record = Record(FAULT_DATA, DATA_ERROR, 0, 2, line.va, 0)
    env.scoreboard.expect(2, 0, Prediction(DATA_ERROR, 0, record))
    env.send_warp(beats)
    await env.wait_done(20000)
    env.check()
    records = await env.drain_faults()
    env.compare_records(records)
    dut._log.info(f"watcher done {watcher.done()}")
    # three detections on one entry, two refetches, and the third retires the entry
    await check_error_counters(env, {CNT_DATA_DBE: 3, CNT_REFETCH: 2}, "persistent double-bit error:")
    assert watcher.done(), "the second refetch never landed"
    refetches = [entry for entry in env.memory.ar_log if entry[1] == REFETCH_ID]
    assert len(refetches) == 2 and all(addr == line.pa for _, _, addr, _ in refetches), f"refetch ARs {refetches}"
