"""Faults that meet each other or a full resource: a full fault queue, all park slots taken, mixed faults."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler, element_address
from model.tmu import (
    BUS_ERROR,
    DESC_ERROR,
    FAULT_DESC_BUS,
    FAULT_DESC_INDEX,
    FAULT_DESC_INVALID,
    FAULT_SAMP_INDEX,
    FAULT_SAMP_INVALID,
    FAULT_XLATE,
    OK,
    XLATE_FAULT,
    Record,
)
from tmu_env.env import (
    CNT_FAULTQ_OVERFLOW,
    REG_COUNTER_IRQ_ENABLE,
    REG_FAULTQ_POP,
    REG_FAULTQ_STATUS,
    REG_INVALIDATE,
    REG_IRQ_CLEAR,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_STATUS,
    err_count,
    park_info,
    start_env,
)
from tmu_env.inject import CNT_DATA_DBE, CNT_REFETCH, DataStore, counters, texel_quad
from tmu_env.memory import RESP_DECERR, RESP_OKAY, RESP_SLVERR
from tmu_env.stimulus import warp

PARK_REPLAY = 1
PARK_CANCEL = 2
INVALIDATE_DESC_CACHE = 2
OVERFLOW = 1 << 8
QUEUE_DEPTH = 64
PARK_SLOTS = 16
ALL_SLOTS = (1 << PARK_SLOTS) - 1
CENTRE = dict(s=[0.1, 0.4, 0.6, 0.9], t=[0.2, 0.7, 0.3, 0.8])
# the unit that makes each record type, for the ordering rule of the fault queue
UNIT_OF_TYPE = {0: "descriptor", 1: "descriptor", 2: "descriptor", 3: "descriptor", 4: "descriptor",
                5: "fill", 6: "translation", 7: "data"}
COUNTER_NAMES = ("DATA_SBE", "DATA_DBE", "TAG_PARITY", "STATE_PARITY", "TLB_PARITY", "DESC_PARITY", "FIFO_DBE",
                 "REQ_DBE", "BUS_ERROR", "XLATE_FAULT", "DESC_ERROR", "FAULTQ_OVERFLOW", "REFETCH", "META_ERROR")


# Geometry

def line_at(desc, x, y):
    va, _ = element_address(desc, 0, 0, x, y)
    return va & ~0x7F


def lanes_quad(desc, points, desc_index=0, mask=0xF):
    """SAMPLE_LOD with lane l at the centre of texel points[l] of level 0."""
    s = [(x + 0.5) / desc.width for x, _ in points]
    t = [(y + 0.5) / desc.height for _, y in points]
    return dict(op=SAMPLE_LOD, s=s, t=t, desc=desc_index, mask=mask)


def ok_quad(desc, number, desc_index=0):
    """A quad on the resident rows 0 to 7 of the texture, one texel per beat number."""
    return dict(texel_quad(desc, (5 * number + 3) % desc.width, number % 8), desc=desc_index)


def unmap_page(env, va):
    """Removes the 4 KiB page of va from the page tables and returns it for a later remap."""
    vpn = va >> 12
    return {vpn: env.mmu.pages.pop(vpn)}


def fail_line(env, va, resp=RESP_SLVERR):
    env.memory.add_error(env.mmu.translate(va), 128, resp)


# Environment

async def corner_env(dut, seed, textures=None, samplers=None, **options):
    """Texture 0 is 64x64 RGBA8 on 4 KiB pages, and its rows 0 to 7 are brought in by a warm-up warp."""
    settings = dict(watchdog_cycles=30000)
    settings.update(options)
    textures = textures or [Descriptor(fmt=RGBA8, width=64, height=64)]
    # the run's seed moves the textures within their pages and changes the L2 and walk timing
    seed += 1009 * int(cocotb.RANDOM_SEED)
    dut._log.info(f"environment seed {seed}")
    env = await start_env(dut, textures, samplers or [Sampler()], seed=seed, **settings)
    desc = textures[0]
    env.walk_faults = []
    env.mmu.listeners.append(lambda walk, fault: env.walk_faults.append(walk.vpn) if fault else None)
    env.send_warp(warp(63, [ok_quad(desc, n) for n in range(8)]))
    await env.wait_done(20000)
    env.check()
    return env, desc


def results_of(env, warp_id):
    return [r for r in env.monitor.results if r.warp_id == warp_id]


async def wait_for(env, condition, what, limit=20000):
    for _ in range(limit):
        if condition():
            return env.clock.now
        await RisingEdge(env.dut.clk)
    env.dump()
    raise AssertionError(f"timed out waiting for {what}")


async def wait_results(env, warp_id, count, limit=20000):
    await wait_for(env, lambda: len(results_of(env, warp_id)) >= count, f"{count} results of warp {warp_id}", limit)


async def wait_parked(env, count, limit=20000):
    valid = 0
    for _ in range(limit // 8):
        valid = await env.read(REG_PARK_VALID)
        if bin(valid).count("1") >= count:
            return valid
        await ClockCycles(env.dut.clk, 4)
    env.dump()
    raise AssertionError(f"PARK_VALID {valid:#x}, expected {count} parked warps")


async def park_table(env):
    """{warp id: (park slot, resume beat, line VA)} of every valid park slot."""
    table = {}
    valid = await env.read(REG_PARK_VALID)
    for slot in range(PARK_SLOTS):
        info = await env.read(park_info(slot))
        assert bool(info >> 31) == bool((valid >> slot) & 1), f"PARK_INFO {slot} {info:#x}, PARK_VALID {valid:#x}"
        if not info >> 31:
            continue
        address = await env.read_park_address(slot)
        warp_id = (info >> 5) & 0x3F
        assert warp_id not in table, f"warp {warp_id} parked twice"
        table[warp_id] = (slot, (info >> 11) & 7, address)
    return table


async def command(env, slot, code):
    await env.write(REG_PARK_CMD, slot | (code << 4))


def parked_record(env, beat, parked=True):
    """The translation fault record of a beat, predicted from the page tables of this moment."""
    prediction = env.model.predict(beat)
    assert prediction.status == XLATE_FAULT, f"warp {beat.warp_id} beat {beat.beat} does not fault"
    return Record(FAULT_XLATE, XLATE_FAULT, beat.beat, beat.warp_id, prediction.record.address, beat.desc_index,
                  parked=parked, candidates=prediction.record.candidates)


def unit_of(record):
    kind = record.type
    if kind == 7 and record.address == 0:
        return "request"
    return UNIT_OF_TYPE[kind]


def compare_by_unit(env, records, expected, ordered=("descriptor",)):
    """Records of one unit keep their order, records of different units interleave freely.

    Units left out of ordered are compared after sorting by warp, beat and address. Translation
    faults of warps that race each other have no order a test can predict, and the order of fill
    records is checked on its own by test_fill_records_in_arrival_order.
    """
    for unit in sorted({unit_of(r) for r in list(records) + list(expected)}):
        seen = [r for r in records if unit_of(r) == unit]
        want = [r for r in expected if unit_of(r) == unit]
        if unit not in ordered:
            seen = sorted(seen, key=lambda r: (r.warp_id, r.beat, r.parked, r.address))
            want = sorted(want, key=lambda r: (r.warp_id, r.beat, int(r.parked), r.address))
        if [(r.type, r.address) for r in seen] != [(r.type, r.address) for r in want]:
            env.dut._log.info(f"{unit} records seen {[(r.type, hex(r.address)) for r in seen]}")
            env.dut._log.info(f"{unit} records expected {[(r.type, hex(r.address)) for r in want]}")
        env.compare_records(seen, want)


def failed_bursts(env):
    return sum(1 for _, _, _, resp in env.memory.completed if resp != RESP_OKAY)


async def check_fault_counters(env, overflow=0, others_zero=True):
    """DESC_ERROR, BUS_ERROR, XLATE_FAULT and FAULTQ_OVERFLOW against what the ports showed."""
    values = await counters(env, *range(len(COUNTER_NAMES)))
    shown = dict(zip(COUNTER_NAMES, values))
    env.dut._log.info(f"error counters {shown}")
    want = {
        "DESC_ERROR": env.scoreboard.by_status[DESC_ERROR],
        "BUS_ERROR": failed_bursts(env),
        "XLATE_FAULT": len(env.walk_faults),
        "FAULTQ_OVERFLOW": overflow,
    }
    wrong = {name: (shown[name], value) for name, value in want.items() if shown[name] != value}
    if others_zero:
        for index, name in enumerate(COUNTER_NAMES):
            if name not in want and values[index]:
                wrong[name] = (values[index], 0)
    assert not wrong, f"counters (read, expected): {wrong}"
    return shown


# Tests

@cocotb.test()
async def test_queue_full_faults_keep_coming(dut):
    """A full fault queue drops the next records but still parks, fails and counts; drained, it records again.

    Sixty-four descriptor index errors fill the queue. A parking translation fault, a failing
    line fill and another index error then find it full: their records are dropped, OVERFLOW
    is set, FAULTQ_OVERFLOW counts three, the warp is still parked and shows in its park slot.
    After one pop the next record is kept and the one after it dropped again.
    """
    env, desc = await corner_env(dut, 701)
    await env.write(REG_IRQ_ENABLE, 3)
    await env.write(REG_COUNTER_IRQ_ENABLE, 1 << CNT_FAULTQ_OVERFLOW)
    env.send_quads([dict(op=SAMPLE_LOD, desc=1 + n, **CENTRE) for n in range(QUEUE_DEPTH)], first_warp_id=0)
    await env.wait_done(20000)
    env.check()
    assert (await env.read(REG_FAULTQ_STATUS)) == QUEUE_DEPTH, "queue not full after 64 index errors"
    irq_status = await env.read(REG_IRQ_STATUS)
    assert irq_status == 1 and dut.irq.value == 1, f"IRQ_STATUS {irq_status:#x}, irq {dut.irq.value}"

    # three faults against the full queue
    fault_va = line_at(desc, 9, 60)
    saved = unmap_page(env, fault_va)
    bus_va = line_at(desc, 20, 36)
    assert bus_va >> 12 != fault_va >> 12
    fail_line(env, bus_va)
    parked_beats = warp(20, [ok_quad(desc, n) for n in range(2)] + [texel_quad(desc, 9, 60)]
                        + [ok_quad(desc, n) for n in range(3, 8)])
    expected_park = parked_record(env, parked_beats[2])
    env.send_warp(parked_beats)
    env.send_warp(warp(21, [texel_quad(desc, 20, 36)] + [ok_quad(desc, n) for n in range(1, 8)]))
    env.send_warp(warp(22, [dict(op=SAMPLE_LOD, desc=100, **CENTRE)] + [ok_quad(desc, n) for n in range(1, 8)]))
    valid = await wait_parked(env, 1)
    for warp_id, count in ((20, 2), (21, 8), (22, 8)):
        await wait_results(env, warp_id, count)
    await ClockCycles(dut.clk, 20)
    assert [r.status for r in results_of(env, 21)][0] == BUS_ERROR
    status, (dropped,) = await env.read(REG_FAULTQ_STATUS), await counters(env, CNT_FAULTQ_OVERFLOW)
    assert status == QUEUE_DEPTH | OVERFLOW, f"FAULTQ_STATUS {status:#x} after three records against a full queue"
    assert dropped == 3, f"FAULTQ_OVERFLOW {dropped}, three records were made against the full queue"
    assert (await env.read(REG_STATUS)) & 6 == 6, "STATUS does not mirror FAULTQ_NONEMPTY and FAULTQ_OVERFLOW"
    assert (await env.read(REG_IRQ_STATUS)) == 3 and dut.irq.value == 1, "COUNTER_CHANGED not set by the overflow"
    table = await park_table(env)
    assert list(table) == [20], f"park slots {table}"
    slot, resume, address = table[20]
    assert valid == 1 << slot and resume == 2, f"PARK_VALID {valid:#x}, PARK_INFO {table}"
    assert address in expected_park.candidates, f"PARK_ADDR {address:#x}, expected {fault_va:#x}"
    head = await env.read_fault()
    assert (head.type, head.address, head.warp_id, head.beat) == (FAULT_DESC_INDEX, 1, 0, 0), f"head {head}"

    # one pop makes room for exactly one more record
    await env.write(REG_FAULTQ_POP, 1)
    assert (await env.read(REG_FAULTQ_STATUS)) == (QUEUE_DEPTH - 1) | OVERFLOW
    env.send_warp(warp(23, [dict(op=SAMPLE_LOD, desc=101, **CENTRE), dict(op=SAMPLE_LOD, desc=102, **CENTRE)]
                       + [ok_quad(desc, n) for n in range(2, 8)]))
    await wait_results(env, 23, 8)
    await ClockCycles(dut.clk, 10)
    assert (await env.read(REG_FAULTQ_STATUS)) == QUEUE_DEPTH | OVERFLOW
    assert (await counters(env, CNT_FAULTQ_OVERFLOW)) == [4]
    by_quad = {(e.record.warp_id, e.record.beat): e.record for e in env.scoreboard.records}
    kept = [e.record for e in env.scoreboard.records[1:QUEUE_DEPTH]] + [by_quad[(23, 0)]]
    records = []
    for _ in range(QUEUE_DEPTH):
        records.append(await env.read_fault())
        await env.write(REG_FAULTQ_POP, 1)
    env.compare_records(records, kept)
    assert (await env.read(REG_FAULTQ_STATUS)) == OVERFLOW, "OVERFLOW did not stay set after the drain"
    empty = await env.read_fault()
    assert (empty.valid, empty.type, empty.address, empty.warp_id) == (0, 0, 0, 0), f"empty head {empty}"
    await env.write(REG_FAULTQ_POP, 2)
    assert (await env.read(REG_FAULTQ_STATUS)) == 0
    assert (await env.read(REG_IRQ_STATUS)) == 2 and dut.irq.value == 1
    await env.write(REG_IRQ_CLEAR, 2)
    assert (await env.read(REG_IRQ_STATUS)) == 0 and dut.irq.value == 0

    # the parked warp replays, and new faults are recorded again
    fills_before = len(env.fill_records())
    env.mmu.pages.update(saved)
    await command(env, slot, PARK_REPLAY)
    env.send_warp(warp(24, [texel_quad(desc, 20, 36), dict(op=SAMPLE_LOD, desc=103, **CENTRE)]
                       + [ok_quad(desc, n) for n in range(2, 8)]))
    await env.wait_done(20000)
    env.check()
    assert [r.beat for r in results_of(env, 20)] == list(range(8))
    assert (await env.read(REG_PARK_VALID)) == 0
    records = await env.drain_faults()
    later = [e.record for e in env.scoreboard.records if e.record.warp_id == 24]
    fills = env.fill_records()[fills_before:]
    assert fills, "the failing line was not filled again after the drain"
    compare_by_unit(env, records, later + fills)
    assert (await env.read(REG_IRQ_STATUS)) == 0, "COUNTER_CHANGED set by a counter whose enable is clear"
    await check_fault_counters(env, overflow=4)


@cocotb.test()
async def test_park_slots_full_commands_every_order(dut):
    """Sixteen parked warps, a seventeenth fault, and REPLAY and CANCEL in every order against the slots.

    The commands cover CANCEL, CANCEL then REPLAY on one slot, codes 0 and 3, a command to an
    empty slot, REPLAY while the page is still unmapped (the warp parks again), REPLAY then
    CANCEL on one slot after the fix, and REPLAY of the rest in reverse slot order.
    """
    env, desc = await corner_env(dut, 702)
    fault_va = line_at(desc, 9, 60)
    saved = unmap_page(env, fault_va)

    def fault_warp(warp_id, fault_beats):
        quads = [texel_quad(desc, 9, 60) if n in fault_beats else ok_quad(desc, n) for n in range(8)]
        return warp(warp_id, quads)

    warps = {warp_id: fault_warp(warp_id, {warp_id % 8}) for warp_id in range(PARK_SLOTS)}
    expected = [parked_record(env, beats[warp_id % 8]) for warp_id, beats in warps.items()]
    for beats in warps.values():
        env.send_warp(beats)
    await wait_parked(env, PARK_SLOTS)
    late = fault_warp(40, {0, 3})
    expected += [parked_record(env, late[0], parked=False), parked_record(env, late[3], parked=False)]
    env.send_warp(late)
    await wait_results(env, 40, 8)
    for warp_id in warps:
        await wait_results(env, warp_id, warp_id % 8)
    await ClockCycles(dut.clk, 30)
    assert [r.status for r in results_of(env, 40)] == [XLATE_FAULT, OK, OK, XLATE_FAULT, OK, OK, OK, OK]
    table = await park_table(env)
    assert sorted(table) == list(range(PARK_SLOTS)), f"parked warps {sorted(table)}"
    wrong = {w: t for w, t in table.items() if t[1] != w % 8 or t[2] != fault_va}
    assert not wrong, f"PARK_INFO resume beat or PARK_ADDR wrong: {wrong}"
    assert all(len(results_of(env, w)) == w % 8 for w in warps), "a parked warp returned a beat past its fault"
    records = await env.drain_faults()
    compare_by_unit(env, records, expected)
    slots = {(r.warp_id, r.beat): r.park_slot for r in records if r.parked}
    assert all(slots[(w, w % 8)] == table[w][0] for w in warps), f"record PARK_SLOT against PARK_INFO: {slots}"

    # cancel, cancel then replay, ignored codes
    env.scoreboard.cancel(1, 1)
    env.scoreboard.cancel(2, 2)
    await command(env, table[1][0], PARK_CANCEL)
    await command(env, table[2][0], PARK_CANCEL)
    await command(env, table[2][0], PARK_REPLAY)
    await command(env, table[3][0], 0)
    await command(env, table[3][0], 3)
    await wait_results(env, 1, 8)
    await wait_results(env, 2, 8)
    await ClockCycles(dut.clk, 50)
    freed = (1 << table[1][0]) | (1 << table[2][0])
    assert (await env.read(REG_PARK_VALID)) == ALL_SLOTS & ~freed, "codes 0 and 3 or a second command acted"
    assert len(results_of(env, 3)) == 3
    await command(env, table[1][0], PARK_REPLAY)
    await ClockCycles(dut.clk, 60)
    assert (await env.read(REG_PARK_VALID)) == ALL_SLOTS & ~freed, "a command to an empty slot acted"

    # replay with the page still unmapped parks the warp again
    walks = len(env.walk_faults)
    await command(env, table[4][0], PARK_REPLAY)
    again = []
    for _ in range(400):
        await ClockCycles(dut.clk, 10)
        if (await env.read(REG_FAULTQ_STATUS)) & 0x7F:
            again = await env.drain_faults()
            break
    assert len(again) == 1, f"records after a replay into the same fault: {again}"
    compare_by_unit(env, again, [parked_record(env, warps[4][4])])
    table = await park_table(env)
    assert table[4][1] == 4 and again[0].park_slot == table[4][0], f"re-parked warp 4: {table[4]}, {again}"
    assert len(results_of(env, 4)) == 4, "the re-faulted beat returned a result"
    assert len(env.walk_faults) > walks, "the replayed beat did not walk again"

    # after the fix: replay then cancel on one slot, cancel another, replay the rest in reverse
    env.mmu.pages.update(saved)
    env.scoreboard.cancel(5, 5)
    await command(env, table[6][0], PARK_REPLAY)
    await command(env, table[6][0], PARK_CANCEL)
    await command(env, table[5][0], PARK_CANCEL)
    for warp_id, (slot, _, _) in sorted(table.items(), key=lambda item: -item[1][0]):
        if warp_id not in (5, 6):
            await command(env, slot, PARK_REPLAY)
    await env.wait_done(40000)
    env.check()
    assert (await env.read(REG_PARK_VALID)) == 0
    assert (await env.read(REG_FAULTQ_STATUS)) == 0, "replays after the fix made records"
    for warp_id in list(warps) + [40]:
        order = [r.beat for r in results_of(env, warp_id)]
        assert order == list(range(8)), f"warp {warp_id} results in beat order {order}"
    assert [r.status for r in results_of(env, 6)] == [OK] * 8, "CANCEL after REPLAY on one slot acted"
    await check_fault_counters(env)


@cocotb.test()
async def test_cancel_and_replay_race_results(dut):
    """CANCEL or REPLAY written as soon as a park shows, while the warp's later beats are still in flight.

    Warp 50 faults on beat 6 and warp 51 on beat 1, each cancelled at once. Warp 52 faults on
    beat 7 and is replayed at once into the same fault, so it parks again, and is replayed after
    the fix. Every beat returns exactly once and in order, with one record per park.
    """
    from test_model_cases import poll_then_park_command

    env, desc = await corner_env(dut, 703)
    fault_va = line_at(desc, 9, 60)
    saved = unmap_page(env, fault_va)
    expected = []
    for warp_id, fault_beat, code in ((50, 6, PARK_CANCEL), (51, 1, PARK_CANCEL), (52, 7, PARK_REPLAY)):
        beats = warp(warp_id, [texel_quad(desc, 9, 60) if n == fault_beat else ok_quad(desc, n) for n in range(8)])
        expected.append(parked_record(env, beats[fault_beat]))
        if code == PARK_CANCEL:
            env.scoreboard.cancel(warp_id, fault_beat)
        env.send_warp(beats)
        slot, seen = await poll_then_park_command(env, code)
        dut._log.info(f"warp {warp_id}: park slot {slot} seen at {seen}, command {code} written")
        if code == PARK_CANCEL:
            await wait_results(env, warp_id, 8)
        else:
            expected.append(parked_record(env, beats[fault_beat]))
            for _ in range(500):
                if (await env.read(REG_FAULTQ_STATUS)) & 0x7F == len(expected):
                    break
                await ClockCycles(dut.clk, 8)
            else:
                raise AssertionError("the warp replayed into its fault did not park again")
            valid = await wait_parked(env, 1)
            assert len(results_of(env, warp_id)) == 7, "the replayed beat returned while its page is unmapped"
            env.mmu.pages.update(saved)
            await command(env, (valid & -valid).bit_length() - 1, PARK_REPLAY)
    await env.wait_done(20000)
    env.check()
    for warp_id in (50, 51, 52):
        order = [r.beat for r in results_of(env, warp_id)]
        assert order == list(range(8)), f"warp {warp_id} results {order}"
    records = await env.drain_faults()
    compare_by_unit(env, records, expected)
    assert (await env.read(REG_PARK_VALID)) == 0
    await check_fault_counters(env)


@cocotb.test()
async def test_mixed_faults_one_warp(dut):
    """One warp with an index error, a reserved op, a bus error with a double-bit error in one quad and a
    translation fault with a bus error in another quad: each status, one record per rule, then the replay.

    The translation fault parks the warp at beat 4. After the page is mapped the replayed beat 4
    still returns BUS_ERROR, from a new fill of its failing line with a record of its own.
    """
    env, desc = await corner_env(dut, 704)
    store = DataStore(dut)
    fault_va = line_at(desc, 9, 60)
    dbe_first, dbe_second = (5, 1), (21, 3)
    resident = [line_at(desc, *point) for point in (dbe_first, dbe_second)]
    warm_lines = {va for b in env.driver.sent[:8] for va in env.model.predict(b).lines}
    assert set(resident) <= warm_lines, "a line for the double-bit errors is not resident"
    saved = unmap_page(env, fault_va)
    slverr_va, decerr_va = line_at(desc, 20, 36), line_at(desc, 44, 38)
    assert fault_va >> 12 not in (slverr_va >> 12, decerr_va >> 12)
    fail_line(env, slverr_va, RESP_SLVERR)
    fail_line(env, decerr_va, RESP_DECERR)
    for va in resident:
        data = bytes(env.memory.read(env.mmu.translate(va), 128))
        assert store.corrupt_line(data, [11, 50], banks=range(8), words=(0, 1)), f"line {va:#x} not resident"

    quads = [
        dict(op=SAMPLE_LOD, desc=5, **CENTRE),
        dict(op=6, desc=5, **CENTRE),
        lanes_quad(desc, [dbe_first, (20, 36), (3, 2), (3, 3)]),
        texel_quad(desc, 20, 36),
        lanes_quad(desc, [(9, 60), (44, 38), dbe_second, (3, 2)]),
        ok_quad(desc, 5),
        ok_quad(desc, 6),
        ok_quad(desc, 7),
    ]
    beats = warp(7, quads)
    expected = [parked_record(env, beats[4])]
    assert expected[0].candidates == (fault_va,), f"faulting lines {expected[0].candidates}"
    env.send_warp(beats)
    valid = await wait_parked(env, 1)
    await ClockCycles(dut.clk, 100)
    statuses = [r.status for r in results_of(env, 7)]
    assert statuses == [DESC_ERROR, DESC_ERROR, BUS_ERROR, BUS_ERROR], f"results before the replay {statuses}"
    records = await env.drain_faults()

    env.mmu.pages.update(saved)
    await command(env, (valid & -valid).bit_length() - 1, PARK_REPLAY)
    await env.wait_done(20000)
    env.check()
    statuses = [r.status for r in results_of(env, 7)]
    assert statuses == [DESC_ERROR, DESC_ERROR, BUS_ERROR, BUS_ERROR, BUS_ERROR, OK, OK, OK], statuses
    records += await env.drain_faults()
    expected += [e.record for e in env.scoreboard.records if e.record.type != FAULT_XLATE]
    fills = env.fill_records()
    expected += fills
    dut._log.info(f"records {records}")
    decerr_fills = sum(1 for r in fills if r.address == decerr_va)
    dut._log.info(f"{decerr_fills} failing fills of the DECERR line, {len(fills)} failing fills in all")
    assert decerr_fills >= 1, "the replayed quad did not fill its failing line"
    compare_by_unit(env, records, expected)
    dbe, refetch = await counters(env, CNT_DATA_DBE, CNT_REFETCH)
    dut._log.info(f"DATA_DBE {dbe}, REFETCH {refetch} for two lines with double-bit errors")
    assert dbe == refetch and dbe <= 2, f"DATA_DBE {dbe}, REFETCH {refetch}"
    await env.write(err_count(CNT_DATA_DBE), 0)
    await env.write(err_count(CNT_REFETCH), 0)
    await check_fault_counters(env)


@cocotb.test()
async def test_table_faults_and_fixed_descriptor(dut):
    """Descriptor and sampler faults on one beat, then a descriptor fixed and invalidated under a parked warp.

    The first warp meets every pair of descriptor and sampler faults, and the first check in
    the specified order decides each record. The second warp parks on a descriptor whose
    texture is unmapped. Software points that descriptor at a mapped texture, makes an invalid
    descriptor valid and invalidates the descriptor cache while the warp is parked. The replay
    then samples the new textures, and a descriptor on a failing block fails again.
    """
    good = Descriptor(fmt=RGBA8, width=64, height=64)
    broken = Descriptor(fmt=RGBA8, width=32, height=32)
    fixed = Descriptor(fmt=RGBA8, width=32, height=32)
    # a nonzero base keeps start_env from placing a texture for it
    invalid = Descriptor(fmt=13, base=128)
    textures = [good, invalid, good, good, broken, fixed]
    samplers = [Sampler(), Sampler(mip_mode=3)] + [Sampler()] * 6
    env, desc = await corner_env(dut, 705, textures, samplers)
    for offset in range(0, 32 * 32 * 4 + 4096, 4096):
        env.mmu.pages.pop((broken.base + offset) >> 12, None)
    env.memory.add_error(env.layout.desc_base + 64, 64, RESP_SLVERR)
    env.memory.add_error(env.layout.samp_base + 64, 64, RESP_DECERR)

    table = [(1, 1), (2, 4), (0, 5), (1, 99), (9, 99), (9, 99), (2, 1), (0, 0)]
    quads = [dict(op=SAMPLE_LOD, desc=d, samp=s, **CENTRE) for d, s in table]
    quads[5]["op"] = 12
    env.send_warp(warp(30, quads))
    await env.wait_done(20000)
    env.check()
    kinds = [e.record.type for e in env.scoreboard.records]
    assert kinds == [FAULT_DESC_INVALID, FAULT_DESC_BUS, FAULT_SAMP_INVALID, FAULT_SAMP_INDEX, FAULT_DESC_INDEX,
                     FAULT_DESC_INVALID, FAULT_DESC_BUS], f"model record types {kinds}"
    records = await env.drain_faults()
    compare_by_unit(env, records, [e.record for e in env.scoreboard.records])

    # a warp parks on the broken descriptor with a failing descriptor right behind it
    quads = [ok_quad(desc, n) for n in range(3)]
    quads += [dict(texel_quad(broken, 5, 5), desc=4), dict(texel_quad(broken, 9, 9), desc=4)]
    quads += [dict(texel_quad(good, 6, 6), desc=1), dict(texel_quad(good, 7, 7), desc=3)]
    quads += [dict(texel_quad(broken, 1, 30), desc=4)]
    beats = warp(31, quads)
    expected = [parked_record(env, beats[3])]
    env.send_warp(beats)
    valid = await wait_parked(env, 1)
    await ClockCycles(dut.clk, 100)
    early = await env.drain_faults()
    dut._log.info(f"records while parked: {early}")
    fixed_image = Descriptor(fmt=RGBA8, width=32, height=32, base=fixed.base)
    env.layout.write_descriptor(4, fixed_image)
    env.layout.write_descriptor(1, good)
    await env.write(REG_INVALIDATE, INVALIDATE_DESC_CACHE)
    for _ in range(300):
        if not (await env.read(REG_INVALIDATE)) & INVALIDATE_DESC_CACHE:
            break
    else:
        raise AssertionError("the descriptor cache invalidate did not complete with a parked warp")
    assert (await env.read(REG_PARK_VALID)) == valid, "the invalidate changed the parked warp"
    await command(env, (valid & -valid).bit_length() - 1, PARK_REPLAY)
    await env.wait_done(20000)
    env.check()
    statuses = [r.status for r in results_of(env, 31)]
    assert statuses == [OK] * 6 + [DESC_ERROR, OK], f"statuses after the fix {statuses}"
    late = await env.drain_faults()
    behind = [r for r in early if r.type != FAULT_XLATE]
    dut._log.info(f"records after the replay: {late}")
    expected.append(env.scoreboard.records[-1].record)
    compare_by_unit(env, [r for r in early if r.type == FAULT_XLATE] + late, expected)
    # Beats 5 and 6 can reach the descriptor cache before beat 3 parks the warp. Whether they
    # then record is open in the specification, so such records are only logged.
    allowed = {(31, 5, FAULT_DESC_INVALID), (31, 6, FAULT_DESC_BUS)}
    assert all((r.warp_id, r.beat, r.type) in allowed for r in behind), f"records while parked {behind}"
    if behind:
        dut._log.warning(f"dropped beats behind the park made records before it: {behind}")
    await check_fault_counters(env)


@cocotb.test()
async def test_bus_and_data_error_one_quad(dut):
    """A quad with a failing fill on one line and a double-bit error that survives both refetches on another.

    BUS_ERROR comes before DATA_ERROR, so the quad returns BUS_ERROR, and the failing fill makes
    its LINE_BUS record. Whether the quad also makes a FAULT_DATA record is not settled by the
    specification, so that record is only checked for its content when it is made.
    """
    from tmu_env.inject import TIMING

    env, desc = await corner_env(dut, 706, **dict(TIMING, watchdog_cycles=30000))
    store = DataStore(dut)
    data_point, bus_point = (5, 1), (20, 36)
    data_va, bus_va = line_at(desc, *data_point), line_at(desc, *bus_point)
    data = bytes(env.memory.read(env.mmu.translate(data_va), 128))
    slots = store.corrupt_line(data, [21, 22], banks=range(8), words=(0, 1))
    assert len(slots) == 1, f"slots of the resident line {slots}"
    watcher = cocotb.start_soon(store.corrupt_landing(data, [21, 22], slot=slots[0], times=2))
    fail_line(env, bus_va)
    beats = warp(8, [lanes_quad(desc, [data_point, bus_point, data_point, data_point])]
                 + [ok_quad(desc, n) for n in range(2, 9)])
    env.send_warp(beats)
    await env.wait_done(20000)
    bus_pa, data_pa = env.mmu.translate(bus_va), env.mmu.translate(data_va)
    bursts = [(cycle, hex(arid), "bus line" if addr == bus_pa else "data line", resp)
              for cycle, arid, addr, resp in env.memory.completed if addr in (bus_pa, data_pa)]
    dut._log.info(f"beat 0 result at {results_of(env, 8)[0].cycle}, bursts done (cycle, ARID, line, RRESP) {bursts}")
    records = await env.drain_faults()
    dbe, refetch = await counters(env, CNT_DATA_DBE, CNT_REFETCH)
    dut._log.info(f"records {records}; DATA_DBE {dbe}, REFETCH {refetch}, both refetches corrupted {watcher.done()}")
    env.check()
    statuses = [r.status for r in results_of(env, 8)]
    assert statuses[0] == BUS_ERROR, f"statuses {statuses}"
    data_records = [r for r in records if r.type == 7]
    for record in data_records:
        assert (record.warp_id, record.beat, record.status, record.address) == (8, 0, BUS_ERROR, data_va), (
            f"FAULT_DATA record {record} for a quad that returned BUS_ERROR")
    if data_records:
        dut._log.warning(f"the BUS_ERROR quad also made {len(data_records)} FAULT_DATA record(s)")
    compare_by_unit(env, [r for r in records if r.type != 7], env.fill_records())
    await env.write(err_count(CNT_DATA_DBE), 0)
    await env.write(err_count(CNT_REFETCH), 0)
    await check_fault_counters(env)
