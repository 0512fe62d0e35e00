"""Texel cache unit tests: tag stage, footprint FIFO and data store with a modelled miss table."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import cache_bench
import cache_types as ct
from cache_bench import CacheBench


async def start(dut, seed, real_miss=False, reset_cycles=5):
    # Reset is driven low before the first rising edge, because the port starts at a random
    # value and the bound checkers are only disabled while it is low
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    bench = CacheBench(dut, seed, real_miss)
    bench.reset_inputs()
    for _ in range(reset_cycles):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    return bench


def line_in_set(rng, tag_set, taken=()):
    while True:
        line_va = rng.getrandbits(41)
        if ct.set_hash(line_va) == tag_set and line_va not in taken:
            return line_va


def read_bank(subs):
    """Data bank of the first texel that reads memory. Border and cube corner texels read none."""
    for sub in subs:
        for ref in sub["texel"]:
            if ref["valid"] and not ref["border"] and not ref["corner"]:
                return ref["bank"]
    raise AssertionError("no texel reads memory")


def finish(bench):
    for item in bench.mismatches[:5]:
        cocotb.log.error("mismatch %s", item)
    assert not bench.mismatches, bench.mismatches[:5]
    assert not bench.expected
    counts = bench.ref_counts()
    assert not counts, "references left: %s" % counts


@cocotb.test()
async def same_line_twice(dut):
    bench = await start(dut, 11)
    line_va = 0x12345678
    bench.add_quad([[{0: line_va}]])
    bench.add_quad([[{0: line_va}]])
    await bench.run()
    finish(bench)
    assert len(bench.miss.allocs) == 1
    assert bench.perf[ct.PERF_HITS] == 1
    assert bench.perf[ct.PERF_MISSES] == 1


@cocotb.test()
async def same_set_back_to_back(dut):
    bench = await start(dut, 12)
    rng = random.Random(5)
    first = line_in_set(rng, 2)
    second = line_in_set(rng, 2, {first})
    bench.add_quad([[{1: first}]])
    bench.add_quad([[{1: second}]])
    bench.add_quad([[{1: first}]])
    bench.add_quad([[{1: second}]])
    await bench.run()
    finish(bench)
    slots = [slot for _, slot, _ in bench.miss.allocs]
    assert len(slots) == 2 and slots[0] != slots[1]
    assert all(slot >> 6 == 1 and (slot >> 4) & 3 == 2 for slot in slots)


async def lock_one_set(bench, rng, set_index, bank, holder, cycles):
    """Seventeen lines of one set while fills are held: sixteen ways lock, the next lookup stalls, then all finish."""
    lines = []
    for _ in range(17):
        lines.append(line_in_set(rng, set_index, set(lines)))
    holder.hold = True
    for line_va in lines:
        bench.add_quad([[{bank: line_va}]])
    for _ in range(6):
        bench.add_quad([[{0: 0x100}]])
    await bench.run(cycles=cycles)
    assert len(bench.miss.allocs) == 16, len(bench.miss.allocs)
    stalled = bench.sub_stalled
    await bench.run(cycles=100)
    assert bench.sub_stalled > stalled and len(bench.miss.allocs) == 16
    holder.hold = False
    await bench.run()
    finish(bench)
    assert len(bench.miss.allocs) == 18


@cocotb.test()
async def locked_set(dut):
    bench = await start(dut, 13)
    await lock_one_set(bench, random.Random(6), 1, 2, bench.miss, 300)


@cocotb.test()
async def many_misses_reverse_fills(dut):
    bench = await start(dut, 14)
    rng = random.Random(7)
    bench.miss.hold = True
    bench.miss.reverse = True
    for _ in range(40):
        lines = {bank: rng.getrandbits(41) for bank in range(4) if rng.random() < 0.7}
        bench.add_quad([[lines or {0: rng.getrandbits(41)}]])
    await bench.run(cycles=600)
    outstanding = len(bench.miss.jobs)
    assert outstanding == len(bench.miss.allocs) and outstanding > 64, outstanding
    bench.miss.hold = False
    await bench.run()
    finish(bench)


@cocotb.test()
async def random_traffic(dut):
    bench = await start(dut, 15)
    rng = random.Random(8)
    pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(48)]
    bench.miss.bus_vas = {pool[0][1], pool[1][1]}
    bench.miss.xlate_vas = {pool[2][1], pool[3][1]}
    bench.miss.alloc_rate = 0.7
    bench.miss.latency = (4, 80)
    bench.pass_rate = 0.8
    for _ in range(200):
        if rng.random() < 0.05:
            bench.add_null(bench.quad_id())
            continue
        passes = []
        for _ in range(rng.choice([1, 1, 2, 3])):
            subs = []
            for _ in range(rng.choice([1, 1, 1, 2])):
                lines = {}
                for _ in range(rng.randint(1, 4)):
                    bank, line_va = rng.choice(pool)
                    lines[bank] = line_va
                subs.append(lines)
            passes.append(subs)
        bench.add_quad(passes)
    await bench.run()
    finish(bench)
    assert bench.perf[ct.PERF_HITS] > 100
    dut._log.info("allocs %d, hit cycles %d, passes %d", len(bench.miss.allocs),
                  bench.perf[ct.PERF_HITS], len(bench.passes))


@cocotb.test()
async def hit_throughput(dut):
    bench = await start(dut, 25)
    lines = {0: 0x800, 1: 0x801, 2: 0x842, 3: 0x843}
    bench.add_quad([[lines]])
    await bench.run()
    count = 200
    for _ in range(count):
        bench.add_quad([[lines]])
    start_cycle = bench.cycle
    await bench.run()
    finish(bench)
    spent = bench.cycle - start_cycle
    dut._log.info("%d hit sub-passes in %d cycles", count, spent)
    assert spent <= count + 12, spent


@cocotb.test()
async def fifo_full(dut):
    bench = await start(dut, 26)
    lines = {1: 0x900, 2: 0x941}
    bench.pass_rate = 0.0
    for _ in range(600):
        bench.add_quad([[lines]])
    await bench.run(cycles=800)
    assert bench.subs and int(dut.u_fpfifo.full.value) == 1
    bench.pass_rate = 0.5
    await bench.run()
    finish(bench)


@cocotb.test()
async def replacement(dut):
    bench = await start(dut, 22)
    rng = random.Random(9)
    pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(700)]
    bench.miss.bus_vas = {pool[index][1] for index in range(0, 700, 97)}
    bench.miss.latency = (2, 120)
    bench.miss.alloc_rate = 0.9
    bench.pass_rate = 0.9
    for _ in range(600):
        lines = {}
        for _ in range(rng.randint(1, 4)):
            bank, line_va = rng.choice(pool[:rng.choice([40, 700])])
            lines[bank] = line_va
        bench.add_quad([[lines]])
    await bench.run()
    finish(bench)
    assert len(bench.miss.allocs) > 300


@cocotb.test()
async def bus_and_xlate_errors(dut):
    bench = await start(dut, 16)
    bus, xlate, good = 0x1000, 0x2001, 0x3002
    bench.miss.bus_vas = {bus}
    bench.miss.xlate_vas = {xlate}
    bench.add_quad([[{0: bus, 2: good}]])
    bench.add_quad([[{1: xlate, 2: good}]])
    await bench.run()
    bench.add_quad([[{0: bus}], [{1: xlate}]])
    bench.add_quad([[{0: bus}]])
    await bench.run()
    finish(bench)
    statuses = [item["info"]["status"] for item in bench.passes]
    assert statuses == [ct.STATUS_BUS_ERROR, ct.STATUS_XLATE_FAULT, ct.STATUS_BUS_ERROR,
                        ct.STATUS_XLATE_FAULT, ct.STATUS_BUS_ERROR], statuses
    assert sum(1 for _, _, va in bench.miss.allocs if va == bus) >= 2


@cocotb.test()
async def double_bit_error_refetch(dut):
    bench = await start(dut, 17)
    line_va = 0x0ABCDEF
    bench.add_quad([[{0: line_va}]])
    await bench.run()
    slot = bench.slot_of(line_va)

    # One error, cured by the refetch
    _, passes = bench.add_quad([[{0: line_va}]])
    bench.flip_data(slot, read_bank(passes[0]), [5, 70])
    await bench.run()
    finish(bench)
    assert len(bench.miss.refetches) == 1 and bench.miss.refetches[0][1:] == (slot, line_va)
    assert bench.errors[ct.CNT_DATA_DBE] == 1

    # Every refetch comes back bad: DATA_ERROR after the second
    quad, passes = bench.add_quad([[{0: line_va}]])
    bench.expect_error_quad(passes)
    bank = read_bank(passes[0])
    bench.miss.corrupt_bank = bank
    bench.miss.corrupt_refetches = 2
    bench.flip_data(slot, bank, [3, 40])
    await bench.run()
    finish(bench)
    assert len(bench.miss.refetches) == 3
    assert bench.errors[ct.CNT_DATA_DBE] == 4
    assert len(bench.faults) == 1
    fault = bench.faults[0]
    assert fault["kind"] == ct.FAULT_DATA and fault["address"] == line_va << 7
    assert fault["status"] == ct.STATUS_DATA_ERROR
    assert fault["id"] == quad

    # The line is good again after a later refetch
    _, passes = bench.add_quad([[{0: line_va}]])
    await bench.run()
    finish(bench)


@cocotb.test()
async def single_bit_error(dut):
    bench = await start(dut, 18)
    line_va = 0x55AA55
    bench.add_quad([[{3: line_va}]])
    await bench.run()
    _, passes = bench.add_quad([[{3: line_va}]])
    bench.flip_data(bench.slot_of(line_va), read_bank(passes[0]), [17])
    await bench.run()
    finish(bench)
    assert bench.errors[ct.CNT_DATA_SBE] == 1 and not bench.miss.refetches


@cocotb.test()
async def fifo_payload_error(dut):
    bench = await start(dut, 19)
    line_va = 0x777000
    bench.pass_rate = 0.0
    for _ in range(10):
        bench.add_quad([[{0: line_va}]])
    quad, late = bench.add_quad([[{0: line_va}], [{0: line_va}]])
    quad, early = bench.add_quad([[{1: line_va + 1}], [{1: line_va + 1}]])
    bench.add_quad([[{0: line_va}]])
    await bench.run(cycles=200)
    assert bench.sent == 15
    # Entries 11 (second pass of one quad) and 12 (first pass of the next)
    bench.flip_fifo_payload(11, [1, 2])
    bench.flip_fifo_payload(12, [100, 101])
    # Side word 0 of entry 14 is lost in the first copy only
    bench.flip_fifo_side(14, [4, 9])
    bench.expect_error_quad([late[1]])
    bench.expect_error_quad(early)
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    # Two lost payloads and one side word taken from its second copy
    assert bench.errors[ct.CNT_FIFO_DBE] == 3
    assert len(bench.faults) == 2 and all(item["address"] == 0 for item in bench.faults)


@cocotb.test()
async def tag_parity_error(dut):
    bench = await start(dut, 20)
    line_va = 0x1F0F0F
    bench.add_quad([[{3: line_va}]])
    await bench.run()
    bench.flip_tag(bench.slot_of(line_va), 9)
    bench.add_quad([[{3: line_va}]])
    bench.add_quad([[{3: line_va}]])
    await bench.run()
    finish(bench)
    assert bench.errors[ct.CNT_TAG_PARITY] == 1
    assert len(bench.miss.allocs) == 2


@cocotb.test()
async def state_parity_at_head(dut):
    bench = await start(dut, 23)
    line_va = 0x3C3C3C
    bench.add_quad([[{1: line_va}]])
    await bench.run()
    bench.pass_rate = 0.0
    for _ in range(8):
        bench.add_quad([[{1: line_va}]])
    await bench.run(cycles=40)
    assert bench.sent == 9
    bench.flip_state_parity(bench.slot_of(line_va))
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    assert bench.errors[ct.CNT_STATE_PARITY] == 1
    assert len(bench.miss.refetches) == 1 and len(bench.miss.allocs) == 1


@cocotb.test()
async def refcount_errors(dut):
    bench = await start(dut, 24)
    line_va = 0x0DDBA11
    other = 0x0DDBA15
    bench.add_quad([[{0: line_va, 1: other}]])
    await bench.run()

    # A corrected count goes on as before
    bench.flip_count(bench.slot_of(other), [3])
    for _ in range(4):
        bench.add_quad([[{1: other}]])
    await bench.run()
    finish(bench)

    # A lost count pins its line
    bench.flip_count(bench.slot_of(line_va), [2, 12])
    for _ in range(4):
        bench.add_quad([[{0: line_va}]])
    await bench.run()
    assert not bench.mismatches
    assert bench.errors[ct.CNT_META_ERROR] == 1
    assert len(bench.miss.allocs) == 2
    pinned = int(dut.u_tag.g_bank[0].u_bank.pinned_q.value)
    assert pinned == 1 << (bench.slot_of(line_va) & 63)
    await bench.invalidate()
    await bench.run(cycles=2)
    assert int(dut.u_tag.g_bank[0].u_bank.pinned_q.value) == 0
    finish(bench)


@cocotb.test()
async def invalidate(dut):
    bench = await start(dut, 21)
    line_va = 0x4242
    bench.add_quad([[{2: line_va}]])
    bench.add_null(bench.quad_id())
    await bench.run()
    await bench.run(cycles=5)
    await bench.invalidate()
    bench.add_quad([[{2: line_va}]])
    await bench.run()
    finish(bench)
    assert len(bench.miss.allocs) == 2


def random_quads(bench, rng, pool, count):
    for _ in range(count):
        if rng.random() < 0.05:
            bench.add_null(bench.quad_id())
            continue
        passes = []
        for _ in range(rng.choice([1, 1, 2, 3])):
            subs = []
            for _ in range(rng.choice([1, 1, 1, 2])):
                lines = {}
                for _ in range(rng.randint(1, 4)):
                    bank, line_va = rng.choice(pool)
                    lines[bank] = line_va
                subs.append(lines)
            passes.append(subs)
        bench.add_quad(passes)


@cocotb.test()
async def miss_table_traffic(dut):
    bench = await start(dut, 31, real_miss=True)
    rng = random.Random(32)
    pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(300)]
    bench.miss.bus_vas = {pool[0][1], pool[1][1]}
    bench.miss.xlate_vas = {pool[2][1], pool[3][1]}
    bench.pass_rate = 0.9
    random_quads(bench, rng, pool[:60], 150)
    random_quads(bench, rng, pool, 150)
    await bench.run()
    finish(bench)
    assert len(bench.miss.allocs) > 200
    statuses = {item["info"]["status"] for item in bench.passes}
    assert {ct.STATUS_BUS_ERROR, ct.STATUS_XLATE_FAULT} <= statuses
    assert bench.errors[ct.CNT_BUS_ERROR] > 0 and bench.miss_faults > 0


@cocotb.test()
async def miss_table_locked_set(dut):
    bench = await start(dut, 33, real_miss=True)
    await lock_one_set(bench, random.Random(34), 3, 1, bench.memory, 400)


@cocotb.test()
async def miss_table_refetch(dut):
    bench = await start(dut, 35, real_miss=True)
    line_va = 0x0ABCDEF
    bench.add_quad([[{2: line_va}]])
    await bench.run()
    slot = bench.slot_of(line_va)

    _, passes = bench.add_quad([[{2: line_va}]])
    bench.flip_data(slot, read_bank(passes[0]), [5, 70])
    await bench.run()
    finish(bench)
    assert len(bench.miss.refetches) == 1 and bench.errors[ct.CNT_REFETCH] == 1

    _, passes = bench.add_quad([[{2: line_va}]])
    bench.expect_error_quad(passes)
    bank = read_bank(passes[0])
    bench.miss.corrupt_bank = bank
    bench.miss.corrupt_refetches = 2
    bench.flip_data(slot, bank, [3, 40])
    await bench.run()
    finish(bench)
    assert len(bench.miss.refetches) == 3 and bench.errors[ct.CNT_REFETCH] == 3
    assert bench.errors[ct.CNT_DATA_DBE] == 4
    assert len(bench.faults) == 1 and bench.faults[0]["address"] == line_va << 7


@cocotb.test()
async def miss_table_state_parity_in_flight(dut):
    bench = await start(dut, 36, real_miss=True)
    line_va = 0x1234567
    bench.memory.hold = True
    bench.add_quad([[{3: line_va}]])
    await bench.run(cycles=60)
    assert len(bench.miss.allocs) == 1 and bench.memory.bursts
    bench.flip_state_parity(bench.slot_of(line_va))
    await bench.run(cycles=20)
    bench.memory.hold = False
    await bench.run()
    finish(bench)
    assert bench.errors[ct.CNT_STATE_PARITY] == 1 and len(bench.miss.refetches) == 1


async def traffic_with_flips(bench, rng, pool, quads, every):
    """Random traffic while READY rows take double- and single-bit flips."""
    random_quads(bench, rng, pool, quads)
    flipped = {}
    while not bench.done():
        await bench.run(cycles=every)
        ready = []
        for _, slot, _ in bench.miss.allocs[-64:]:
            state = int(bench.dut.u_tag.g_bank[slot >> 6].u_bank.state_q[slot & 63].value)
            if state == ct.LINE_READY and bench.cycle - flipped.get(slot, -10000) > 1000:
                ready.append(slot)
        if ready:
            slot = rng.choice(ready)
            flipped[slot] = bench.cycle
            bits = [rng.randrange(144)]
            if rng.random() < 0.5:
                bits.append((bits[0] + 1 + rng.randrange(70)) % 72 + 72 * (bits[0] // 72))
            bench.flip_data(slot, rng.randrange(8), bits)


@cocotb.test()
async def random_errors(dut):
    bench = await start(dut, 41)
    rng = random.Random(42)
    pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(40)]
    bench.pass_rate = 0.9
    bench.miss.latency = (4, 60)
    await traffic_with_flips(bench, rng, pool, 300, 40)
    finish(bench)
    assert bench.errors[ct.CNT_DATA_DBE] > 3 and bench.errors[ct.CNT_DATA_SBE] > 3
    assert not bench.faults


@cocotb.test()
async def miss_table_random_errors(dut):
    bench = await start(dut, 43, real_miss=True)
    rng = random.Random(44)
    pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(40)]
    bench.pass_rate = 0.9
    await traffic_with_flips(bench, rng, pool, 300, 40)
    finish(bench)
    assert bench.errors[ct.CNT_DATA_DBE] > 3 and bench.errors[ct.CNT_DATA_SBE] > 3
    assert not bench.faults


async def accept_all(bench, limit=5000):
    """Cycles until every queued sub-pass was taken by the tag stage."""
    spent = 0
    while bench.subs:
        await bench.run(cycles=1)
        spent += 1
        assert spent < limit, "tag stage stopped taking sub-passes"
    return spent


@cocotb.test()
async def miss_throughput(dut):
    bench = await start(dut, 51)
    rng = random.Random(52)
    # Few enough lines that no set locks while the fills come back
    count = 48
    for _ in range(count):
        bench.add_quad([[{rng.randrange(4): rng.getrandbits(41)}]])
    spent = await accept_all(bench)
    dut._log.info("%d one-miss sub-passes taken in %d cycles", count, spent)
    assert spent <= count + 4, spent
    await bench.run()
    for _ in range(count // 2):
        lines = {bank: rng.getrandbits(41) for bank in rng.sample(range(4), 2)}
        bench.add_quad([[lines]])
    spent = await accept_all(bench)
    dut._log.info("%d two-miss sub-passes taken in %d cycles", count // 2, spent)
    assert spent <= count + 4, spent
    await bench.run()
    finish(bench)


@cocotb.test()
async def tight_miss_table(dut):
    bench = await start(dut, 53)
    rng = random.Random(54)
    pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(120)]
    bench.miss.capacity = 2
    bench.miss.alloc_rate = 0.5
    bench.miss.latency = (2, 30)
    random_quads(bench, rng, pool, 200)
    await bench.run()
    finish(bench)
    assert len(bench.miss.allocs) > 100


@cocotb.test()
async def corner_texel_shares_bank(dut):
    bench = await start(dut, 55)
    line_va = 0x2468ACE
    bench.corner_rate = 0.0
    _, passes = bench.add_quad([[{2: line_va}]])
    sub = passes[0][0]
    corner = ct.blank(ct.TEXEL_REF)
    corner.update(valid=1, corner=1)
    texel = ct.blank(ct.TEXEL_REF)
    texel.update(valid=1, line=2, bank=0, word=1, half=1)
    sub["texel"][0] = corner
    sub["texel"][1] = texel
    await bench.run()
    finish(bench)
    assert bench.passes[-1]["raw"][1] == cache_bench.bank_row(line_va, 0)


@cocotb.test()
async def data_flag_errors(dut):
    bench = await start(dut, 56)
    lost, bus, xlate, good = 0x5000, 0x6001, 0x7002, 0x8003
    bench.miss.data_vas = {lost}
    bench.miss.bus_vas = {bus}
    bench.miss.xlate_vas = {xlate}
    first, _ = bench.add_quad([[{0: lost, 2: good}]])
    bench.add_quad([[{0: lost}, {1: bus}]])
    bench.add_quad([[{0: lost}, {3: xlate}]])
    # Two passes on the line: still one record, made at the end of the quad
    last, _ = bench.add_quad([[{0: lost}], [{0: lost}]])
    await bench.run()
    finish(bench)
    statuses = [item["info"]["status"] for item in bench.passes]
    assert statuses == [ct.STATUS_DATA_ERROR, ct.STATUS_BUS_ERROR, ct.STATUS_XLATE_FAULT,
                        ct.STATUS_DATA_ERROR, ct.STATUS_DATA_ERROR], statuses
    assert not bench.miss.refetches
    # Only the quads that return DATA_ERROR get a DATA record, with their own identity
    assert [item["id"] for item in bench.faults] == [first, last], bench.faults
    for item in bench.faults:
        assert item["kind"] == ct.FAULT_DATA and item["status"] == ct.STATUS_DATA_ERROR
        assert item["address"] == lost << 7


def block_head(bench, line_va=0x0100):
    """Quads that hold the data store's read, check and output stages while it cannot send."""
    bench.pass_rate = 0.0
    for _ in range(3):
        bench.add_quad([[{0: line_va}]])


@cocotb.test()
async def tag_parity_at_head(dut):
    bench = await start(dut, 57)
    line_va = 0x0C0FFEE
    bench.add_quad([[{1: line_va}]])
    await bench.run()
    slot = bench.slot_of(line_va)

    # A READY line needs no VA, so its queued quads read it as usual
    block_head(bench)
    for _ in range(4):
        bench.add_quad([[{1: line_va}]])
    await bench.run(cycles=30)
    bench.flip_tag(slot, 11)
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    assert not bench.miss.refetches and bench.errors[ct.CNT_TAG_PARITY] == 0

    # A double-bit error on it refetches without trusting the VA. The refetch reads the PA the
    # fill recorded and does not need the tag, so the head check counts no TAG_PARITY
    line_va = 0x0C0FFEF
    bench.add_quad([[{2: line_va}]])
    await bench.run()
    slot = bench.slot_of(line_va)
    block_head(bench)
    _, passes = bench.add_quad([[{2: line_va}]])
    await bench.run(cycles=30)
    bench.flip_tag(slot, 3)
    bench.flip_data(slot, read_bank(passes[0]), [5, 70])
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    assert bench.miss.refetch_va_bad == [1]
    assert bench.errors[ct.CNT_TAG_PARITY] == 0

    # When every refetch fails the record carries no address. The bad tag made the line miss
    # from now on, so a fresh one is used. Only the third check, which would name the line in the
    # record, counts TAG_PARITY
    line_va = 0x0C0FFF0
    bench.add_quad([[{2: line_va}]])
    await bench.run()
    slot = bench.slot_of(line_va)
    block_head(bench)
    _, passes = bench.add_quad([[{2: line_va}]])
    bench.expect_error_quad(passes)
    await bench.run(cycles=30)
    bench.flip_tag(slot, 30)
    bank = read_bank(passes[0])
    bench.miss.corrupt_bank = bank
    bench.miss.corrupt_refetches = 2
    bench.flip_data(slot, bank, [3, 40])
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    assert bench.miss.refetch_va_bad == [1, 1, 1]
    assert bench.errors[ct.CNT_TAG_PARITY] == 1
    assert len(bench.faults) == 1 and bench.faults[0]["kind"] == ct.FAULT_DATA
    assert bench.faults[0]["address"] == 0


@cocotb.test()
async def miss_table_entry_lost(dut):
    bench = await start(dut, 58, real_miss=True)
    line_va = 0x0BADBEE
    bench.memory.hold = True
    bench.add_quad([[{0: line_va, 1: line_va + 1}]])
    while not bench.memory.bursts or len(bench.memory.bursts) < 2:
        await bench.run(cycles=1)
    entry = next(burst["id"] for burst in bench.memory.bursts if burst["va"] == line_va)
    handle = dut.u_miss.entry_ref_q[entry]
    handle.value = int(handle.value) ^ 0x3
    bench.miss.data_vas = {line_va}
    bench.memory.hold = False
    await bench.run()
    finish(bench)
    assert bench.passes[-1]["info"]["status"] == ct.STATUS_DATA_ERROR
    # The record comes from the data store with the quad, not from the miss table
    assert bench.miss_faults == 0 and bench.errors[ct.CNT_META_ERROR] >= 1
    assert len(bench.faults) == 1 and bench.faults[0]["address"] == line_va << 7


@cocotb.test()
async def miss_table_tag_bad_without_address(dut):
    bench = await start(dut, 59, real_miss=True)
    good, faulted = 0x0100, 0x0A0A0A0
    bench.miss.xlate_vas = {faulted}
    bench.pass_rate = 0.0
    for _ in range(3):
        bench.add_quad([[{0: good}]])
    bench.add_quad([[{3: faulted}]])
    await bench.run(cycles=300)
    slot = bench.slot_of(faulted)
    assert int(dut.u_tag.g_bank[3].u_bank.state_q[slot & 63].value) == ct.LINE_ERROR
    bench.flip_tag(slot, 20)
    bench.miss.xlate_vas = set()
    bench.miss.data_vas = {faulted}
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    assert bench.passes[-1]["info"]["status"] == ct.STATUS_DATA_ERROR
    assert bench.passes[-1]["xlate_fault"] == 0
    assert bench.miss.refetch_va_bad == [1]
    assert bench.miss_faults == 0 and bench.errors[ct.CNT_TAG_PARITY] == 1
    # The tag is bad, so the record names no line
    assert len(bench.faults) == 1 and bench.faults[0]["address"] == 0


@cocotb.test()
async def miss_table_refetch_lost(dut):
    """The refetch waits for the fill that owns its slot and loses its own word meanwhile: the
    line is closed with the data flag, so the head stops waiting and its quad returns DATA_ERROR."""
    bench = await start(dut, 60, real_miss=True)
    line_va = 0x2345678
    bench.memory.hold = True
    quad, _ = bench.add_quad([[{1: line_va}]])
    await bench.run(cycles=60)
    assert len(bench.miss.allocs) == 1 and bench.memory.bursts
    bench.flip_state_parity(bench.slot_of(line_va))
    refetch = dut.u_miss.u_refetch
    for _ in range(200):
        await bench.run(cycles=1)
        if int(refetch.state_q.value) == 1:
            break
    else:
        raise AssertionError("the refetch never waited for the fill")
    refetch.word_q.value = int(refetch.word_q.value) ^ 0x41
    bench.miss.data_vas = {line_va}
    await bench.run(cycles=20)
    bench.memory.hold = False
    await bench.run()
    finish(bench)
    assert bench.passes[-1]["info"]["status"] == ct.STATUS_DATA_ERROR
    assert bench.errors[ct.CNT_META_ERROR] == 1 and bench.errors[ct.CNT_REFETCH] == 0
    assert bench.miss_faults == 0 and len(bench.faults) == 1
    fault = bench.faults[0]
    assert fault["kind"] == ct.FAULT_DATA and fault["address"] == line_va << 7
    assert fault["id"] == quad


def lock_set_by_lost_counts(bench, rng, set_index, bank):
    """Sixteen resident lines fill one set, then every count of the set is made unreadable."""
    lines = []
    for _ in range(16):
        lines.append(line_in_set(rng, set_index, set(lines)))
        bench.add_quad([[{bank: lines[-1]}]])
    return lines


def pin_lines(bench, lines):
    for line_va in lines:
        bench.flip_count(bench.slot_of(line_va), [0, 1])


@cocotb.test()
async def invalidate_with_sub_pass_stalled(dut):
    """A sub-pass holding a hit waits at TAG on a set locked by lost counts; the invalidate
    completes, the sub-pass gives back its hit and repeats its lookups, and its data is right."""
    bench = await start(dut, 61)
    rng = random.Random(62)
    held = 0x0C0C0
    bench.add_quad([[{1: held}]])
    lines = lock_set_by_lost_counts(bench, rng, 2, 0)
    await bench.run()
    pin_lines(bench, lines)
    new = line_in_set(rng, 2, set(lines))
    bench.add_quad([[{0: new, 1: held}]])
    bench.add_quad([[{1: held}]])
    await bench.run(cycles=200)
    assert bench.expected, "the sub-pass found a way in a locked set"
    assert int(dut.u_tag.resolved_q.value) == 0b0010, "the sub-pass does not hold its hit"
    allocs = len(bench.miss.allocs)
    spent = await bench.invalidate()
    dut._log.info("invalidate answered after %d cycles", spent)
    await bench.run()
    finish(bench)
    assert bench.errors[ct.CNT_META_ERROR] == 16, bench.errors[ct.CNT_META_ERROR]
    # Both lines are fetched again after the clear
    assert sorted(va for _, _, va in bench.miss.allocs[allocs:]) == sorted([new, held])


async def clear_waits_for_hidden_fill(dut, bench, holder, rng):
    """A sub-pass allocates a line in bank 0 and then stalls on a set of bank 1 locked by lost
    counts. With the fill held, the line's state parity is flipped, so its PENDING no longer
    reads as PENDING, and an invalidate is asked. The clear point must wait until the fill has
    ended, and the quad must still read its own data after the clear."""
    lines = lock_set_by_lost_counts(bench, rng, 3, 1)
    await bench.run()
    pin_lines(bench, lines)
    held = 0x2A5A5
    blocked = line_in_set(rng, 3, set(lines))
    allocs = len(bench.miss.allocs)
    holder.hold = True
    bench.add_quad([[{0: held, 1: blocked}]])
    await bench.run(cycles=80)
    assert len(bench.miss.allocs) == allocs + 1, "the sub-pass did not allocate its bank 0 line"
    assert int(dut.u_tag.resolved_q.value) == 0b0001, "the sub-pass is not stalled on bank 1"
    slot = bench.slot_of(held)
    state = dut.u_tag.g_bank[slot >> 6].u_bank.state_q[slot & 63]
    assert int(state.value) == ct.LINE_PENDING
    bench.flip_state_parity(slot)

    clears = []
    fill_ends = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.u_tag.clear_q.value):
                clears.append(bench.cycle)
            bank = dut.u_tag.g_bank[slot >> 6]
            if ((int(dut.u_tag.bank_update.value) >> (slot >> 6)) & 1
                    and int(bank.update_index.value) == slot & 63 and not fill_ends):
                fill_ends.append(bench.cycle)

    watcher = cocotb.start_soon(watch())
    task = cocotb.start_soon(bench.invalidate())
    for _ in range(300):
        await RisingEdge(dut.clk)
    assert not clears, "clear point at cycle %d with the fill outstanding" % clears[0]
    assert bench.inval_done == 0, "the invalidate was answered with the fill outstanding"
    holder.hold = False
    await task
    await bench.run()
    watcher.cancel()
    finish(bench)
    dut._log.info("fill ended at cycle %s, clear points at %s", fill_ends, clears)
    assert fill_ends and clears and clears[0] > fill_ends[0]
    # The clear took back the sub-pass's reference, so both its lines are fetched again
    assert sorted(va for _, _, va in bench.miss.allocs[allocs + 1:]) == sorted([held, blocked])


@cocotb.test()
async def clear_waits_for_hidden_pending(dut):
    bench = await start(dut, 75)
    await clear_waits_for_hidden_fill(dut, bench, bench.miss, random.Random(76))


@cocotb.test()
async def miss_table_clear_waits_for_hidden_pending(dut):
    bench = await start(dut, 77, real_miss=True)
    await clear_waits_for_hidden_fill(dut, bench, bench.memory, random.Random(78))


@cocotb.test()
async def locked_set_clears_itself(dut):
    """Without an invalidate, a set that stays locked by lost counts is cleared once the FIFO drains."""
    bench = await start(dut, 63)
    rng = random.Random(64)
    lines = lock_set_by_lost_counts(bench, rng, 1, 3)
    await bench.run()
    pin_lines(bench, lines)
    new = line_in_set(rng, 1, set(lines))
    bench.add_quad([[{3: new, 0: 0x40}]])
    start_cycle = bench.cycle
    await bench.run()
    finish(bench)
    dut._log.info("locked sub-pass done after %d cycles", bench.cycle - start_cycle)
    assert bench.inval_done == 0, "the tag stage answered an invalidate that was never asked"
    assert bench.cycle - start_cycle > 1024
    assert int(dut.u_tag.g_bank[3].u_bank.pinned_q.value) == 0


@cocotb.test()
async def invalidates_under_traffic(dut):
    """Invalidates at random points of random traffic: every pass reads the line it asked for,
    and no reference is left behind."""
    bench = await start(dut, 65)
    rng = random.Random(66)
    pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(60)]
    bench.miss.latency = (4, 60)
    bench.miss.alloc_rate = 0.8
    bench.pass_rate = 0.8
    random_quads(bench, rng, pool, 400)
    answered = []
    while not bench.done():
        await bench.run(cycles=rng.randint(5, 120))
        if not bench.done():
            answered.append(await bench.invalidate())
    finish(bench)
    dut._log.info("%d invalidates, answered within %d cycles", len(answered), max(answered))
    assert len(answered) > 5 and bench.inval_done == len(answered)


# Cycles from the last R beat of a miss to the data-store read of the entry waiting for it: the
# miss table writes the beat in the next cycle and the head reads it in the cycle after that
FILL_TO_READ_CYCLES = 2


@cocotb.test()
async def fill_to_read(dut):
    """Cycles from the last R beat of a miss to the data-store read of the entry waiting for it."""
    bench = await start(dut, 67, real_miss=True)
    gaps = []
    for index in range(8):
        line_va = 0x31000 + 37 * index
        bench.add_quad([[{index % 4: line_va}]])
        await bench.run()
        issue = bench.issues[-1]
        last = bench.memory.last_beat_cycle
        gaps.append(issue - last)
    finish(bench)
    dut._log.info("cycles from the last R beat to the read: %s", gaps)
    assert max(gaps) <= FILL_TO_READ_CYCLES, gaps


class BankWriteReads:
    """Counts, per data bank, the reads made in a cycle in which the bank's fill register writes,
    of the row being written and of another row."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.store = bench.dut.u_data.u_store
        self.same_row = [0] * 8
        self.other_row = [0] * 8
        # (cycle, slot, half) of every beat on the store's fill port
        self.fills = []

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.store.fill_valid.value):
                self.fills.append((self.bench.cycle, int(self.store.fill_slot.value),
                                   int(self.store.fill_half.value)))
            enable = int(self.store.read_enable.value)
            write = int(self.store.fill_write.value)
            rows = int(self.store.read_row.value)
            fill_rows = int(self.store.fill_row.value)
            for bank in range(8):
                if not (enable >> bank) & (write >> bank) & 1:
                    continue
                if (rows >> (8 * bank)) & 0xFF == (fill_rows >> (8 * bank)) & 0xFF:
                    self.same_row[bank] += 1
                else:
                    self.other_row[bank] += 1


@cocotb.test()
async def read_with_last_fill_write(dut):
    """Each quad waits at the head for its own miss and reads its line in the cycle in which the
    banks write the last beat, so every read of the second half's banks takes the fill register."""
    bench = await start(dut, 72)
    monitor = BankWriteReads(bench)
    task = cocotb.start_soon(monitor.run())
    gaps = []
    for index in range(12):
        line_va = 0x52000 + 91 * index
        bench.add_quad([[{index % 4: line_va}]])
        await bench.run()
        slot = bench.slot_of(line_va)
        # The banks write a beat in the cycle after it is on the fill port
        last = max(cycle for cycle, fill_slot, _ in monitor.fills if fill_slot == slot)
        gaps.append(bench.issues[-1] - last)
    task.cancel()
    finish(bench)
    dut._log.info("cycles from the last fill beat to the read: %s, same-row reads per bank %s",
                  gaps, monitor.same_row)
    assert all(gap == 1 for gap in gaps), gaps
    assert sum(monitor.same_row[4:]) > 0 and sum(monitor.same_row[:4]) == 0, monitor.same_row


@cocotb.test()
async def read_with_other_fill_write(dut):
    """A resident line is read at the head every cycle while fills of lines queued behind it land,
    so its banks are read in cycles in which they write other rows."""
    bench = await start(dut, 73)
    resident = {0: 0x6100, 1: 0x6141}
    bench.add_quad([[resident]])
    await bench.run()
    monitor = BankWriteReads(bench)
    task = cocotb.start_soon(monitor.run())
    rng = random.Random(74)
    for index in range(10):
        for _ in range(12):
            bench.add_quad([[resident]])
        bench.add_quad([[{2: 0x7200 + 53 * index, 3: rng.getrandbits(41)}]])
    await bench.run()
    task.cancel()
    finish(bench)
    dut._log.info("reads of another row in a bank write cycle, per bank: %s", monitor.other_row)
    assert sum(monitor.other_row) > 0, monitor.other_row


@cocotb.test()
async def invalidate_with_full_fifo(dut):
    """An invalidate while the FIFO is full and sub-passes with their references wait at the
    tag stage's output: the clear waits until they have been written and read."""
    bench = await start(dut, 68)
    lines = {1: 0x900, 2: 0x941}
    bench.pass_rate = 0.0
    for _ in range(530):
        bench.add_quad([[lines]])
    await bench.run(cycles=800)
    assert int(dut.u_fpfifo.full.value) == 1 and int(dut.u_tag.out_valid_q.value) == 1
    task = cocotb.start_soon(bench.invalidate())
    for _ in range(100):
        await RisingEdge(dut.clk)
    assert bench.inval_done == 0, "the invalidate was answered with entries in the FIFO"
    bench.pass_rate = 1.0
    await task
    await bench.run()
    finish(bench)
    # Both lines are allocated again after the clear
    assert bench.inval_done == 1 and len(bench.miss.allocs) == 4


@cocotb.test()
async def fifo_payload_error_with_line_errors(dut):
    """A quad whose FIFO payload is lost still takes its status from its lines: a translation fault
    outranks the data error and names its line, a bus error outranks it too, and neither quad makes a
    FAULT_DATA record."""
    bench = await start(dut, 71)
    good, xlate, bus = 0x5100, 0x6201, 0x7302
    bench.miss.xlate_vas = {xlate}
    bench.miss.bus_vas = {bus}
    bench.pass_rate = 0.0
    for _ in range(10):
        bench.add_quad([[{0: good}]])
    _, faulted = bench.add_quad([[{0: good, 1: xlate}]])
    _, failed = bench.add_quad([[{2: bus, 0: good}]])
    bench.add_quad([[{0: good}]])
    await bench.run(cycles=200)
    assert bench.sent == 13
    # Entries 10 and 11 lose their payloads
    bench.flip_fifo_payload(10, [1, 2])
    bench.flip_fifo_payload(11, [100, 101])
    bench.expect_error_quad(faulted, status=ct.STATUS_XLATE_FAULT, xlate_va=xlate)
    bench.expect_error_quad(failed, status=ct.STATUS_BUS_ERROR)
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    assert bench.errors[ct.CNT_FIFO_DBE] == 2
    assert not bench.faults, bench.faults


# Refetch watch

async def flip_state_as_pending_lands(bench, slot):
    """Runs until the modelled refetch sends its PENDING, then flips the slot's state parity in the
    cycle the tag stage shows it, before the data store can see it."""
    for _ in range(500):
        job = next((item for item in bench.miss.jobs if item["refetch"]), None)
        if job is not None and job["step"] != "pending":
            break
        await bench.run(cycles=1)
    else:
        raise AssertionError("the refetch never marked its line PENDING")
    await bench.run(cycles=1)
    bench.flip_state_parity(slot)


@cocotb.test()
async def refetch_watch_state_flip_at_pending(dut):
    """The state parity goes bad in the cycle the refetch's PENDING lands. The head must still go
    on once the refetch closes the line, with READY and with a bus error."""
    bench = await start(dut, 72)
    line_va = 0x0D15EA5
    bench.add_quad([[{1: line_va}]])
    await bench.run()
    slot = bench.slot_of(line_va)

    _, passes = bench.add_quad([[{1: line_va}]])
    bench.flip_data(slot, read_bank(passes[0]), [5, 70])
    await flip_state_as_pending_lands(bench, slot)
    await bench.run()
    finish(bench)
    assert len(bench.miss.refetches) == 1
    assert bench.errors[ct.CNT_DATA_DBE] == 1 and bench.errors[ct.CNT_STATE_PARITY] == 0

    # The refetch ends in a bus error, so the quad returns BUS_ERROR
    _, passes = bench.add_quad([[{1: line_va}]])
    bench.flip_data(slot, read_bank(passes[0]), [6, 71])
    bench.miss.bus_vas = {line_va}
    await flip_state_as_pending_lands(bench, slot)
    await bench.run()
    finish(bench)
    assert len(bench.miss.refetches) == 2
    assert bench.passes[-1]["info"]["status"] == ct.STATUS_BUS_ERROR
    assert bench.errors[ct.CNT_DATA_DBE] == 2 and bench.errors[ct.CNT_STATE_PARITY] == 0


def pending_in_update_register(dut, slot):
    update = dut.u_miss.u_update
    bank, index = slot >> 6, slot & 63
    valid = (int(update.update_valid.value) >> bank) & 1
    got_index = (int(update.update_index.value) >> (6 * bank)) & 63
    state = (int(update.update_state.value) >> (2 * bank)) & 3
    return valid and got_index == index and state == ct.LINE_PENDING


@cocotb.test()
async def miss_table_refetch_watch_state_flip(dut):
    """As above with the miss table: the refetch's PENDING lands with a bad state parity, and its
    READY ends the wait."""
    bench = await start(dut, 73, real_miss=True)
    line_va = 0x0D15EA6
    bench.add_quad([[{2: line_va}]])
    await bench.run()
    slot = bench.slot_of(line_va)

    _, passes = bench.add_quad([[{2: line_va}]])
    bench.flip_data(slot, read_bank(passes[0]), [5, 70])
    for _ in range(500):
        await bench.run(cycles=1)
        if pending_in_update_register(dut, slot):
            break
    else:
        raise AssertionError("the refetch never marked its line PENDING")
    await bench.run(cycles=1)
    bench.flip_state_parity(slot)
    await bench.run()
    finish(bench)
    assert len(bench.miss.refetches) == 1 and bench.errors[ct.CNT_REFETCH] == 1
    assert bench.errors[ct.CNT_DATA_DBE] == 1 and bench.errors[ct.CNT_STATE_PARITY] == 0


@cocotb.test()
async def miss_table_refetch_waits_past_fill(dut):
    """A bad state on a line whose fill is still out: the fill's READY comes while the refetch
    waits for the slot, before its PENDING. That READY must not end the wait, so the rewound entry
    is read only after the refetch's own READY."""
    bench = await start(dut, 74, real_miss=True)
    line_va = 0x1357913
    bench.memory.hold = True
    bench.add_quad([[{0: line_va}]])
    await bench.run(cycles=60)
    assert len(bench.miss.allocs) == 1 and bench.memory.bursts
    slot = bench.slot_of(line_va)
    bench.flip_state_parity(slot)
    refetch = dut.u_miss.u_refetch
    for _ in range(200):
        await bench.run(cycles=1)
        if int(refetch.state_q.value) == 1:
            break
    else:
        raise AssertionError("the refetch never waited for the fill")
    first_issue = len(bench.issues)
    bench.memory.hold = False
    pending = None
    for _ in range(2000):
        await bench.run(cycles=1)
        if pending is None and pending_in_update_register(dut, slot):
            pending = bench.cycle
        if bench.done():
            break
    await bench.run()
    finish(bench)
    assert pending is not None, "the refetch never marked its line PENDING"
    early = [cycle for cycle in bench.issues[first_issue:] if cycle <= pending]
    assert not early, "the rewound entry was read at %s, before the refetch's PENDING at %d" % (early, pending)
    assert bench.errors[ct.CNT_STATE_PARITY] == 1 and bench.errors[ct.CNT_REFETCH] == 1


# TAG_PARITY at the head check, and no address from a bad tag

@cocotb.test()
async def tag_parity_bad_state_at_head(dut):
    """A bad state hides whether the line's walk faulted, so its refetch may need the tag: with
    a bad tag as well the head check counts TAG_PARITY next to STATE_PARITY."""
    bench = await start(dut, 75)
    line_va = 0x0C0FFF4
    bench.add_quad([[{1: line_va}]])
    await bench.run()
    slot = bench.slot_of(line_va)
    block_head(bench)
    bench.add_quad([[{1: line_va}]])
    await bench.run(cycles=30)
    bench.flip_tag(slot, 7)
    bench.flip_state_parity(slot)
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    assert bench.miss.refetch_va_bad == [1]
    assert bench.errors[ct.CNT_STATE_PARITY] == 1 and bench.errors[ct.CNT_TAG_PARITY] == 1


@cocotb.test()
async def bus_line_bad_tag_names_no_address(dut):
    """A bus-error line whose tag parity goes bad before its quads' head check: the quads return
    BUS_ERROR, the pass carries no fault address, and the data store makes no record."""
    bench = await start(dut, 76)
    bus, good = 0x0B0B0B0, 0x0B0B0C1
    bench.miss.bus_vas = {bus}
    block_head(bench)
    bench.add_quad([[{2: bus, 0: good}]])
    bench.add_quad([[{2: bus}]])
    await bench.run(cycles=120)
    assert bench.sent == 5
    slot = bench.slot_of(bus)
    assert int(dut.u_tag.g_bank[2].u_bank.state_q[slot & 63].value) == ct.LINE_ERROR
    bench.flip_tag(slot, 12)
    bench.miss.bad_tag_vas = {bus}
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    statuses = [item["info"]["status"] for item in bench.passes[-2:]]
    assert statuses == [ct.STATUS_BUS_ERROR] * 2, statuses
    assert all(item["fault_va"] == 0 for item in bench.passes[-2:])
    assert not bench.miss.refetches and not bench.faults, bench.faults
    assert bench.errors[ct.CNT_TAG_PARITY] == 0


@cocotb.test()
async def fifo_payload_error_faulted_line_bad_tag(dut):
    """A quad whose FIFO payload is lost holds a translation-faulted line whose tag parity is bad.
    The tag cannot name the page, so the quad is not faulted on it: it returns DATA_ERROR with a
    FAULT_DATA record of address zero."""
    bench = await start(dut, 77)
    good, xlate = 0x5110, 0x6211
    bench.miss.xlate_vas = {xlate}
    bench.pass_rate = 0.0
    for _ in range(10):
        bench.add_quad([[{0: good}]])
    _, lost = bench.add_quad([[{0: good, 3: xlate}]])
    bench.add_quad([[{0: good}]])
    await bench.run(cycles=200)
    assert bench.sent == 12
    slot = bench.slot_of(xlate)
    assert int(dut.u_tag.g_bank[3].u_bank.state_q[slot & 63].value) == ct.LINE_ERROR
    # Entry 10 loses its payload
    bench.flip_tag(slot, 5)
    bench.flip_fifo_payload(10, [1, 2])
    bench.expect_error_quad(lost)
    bench.pass_rate = 1.0
    await bench.run()
    finish(bench)
    assert bench.errors[ct.CNT_FIFO_DBE] == 1 and bench.errors[ct.CNT_TAG_PARITY] == 0
    assert not bench.miss.refetches
    assert len(bench.faults) == 1, bench.faults
    assert bench.faults[0]["kind"] == ct.FAULT_DATA and bench.faults[0]["address"] == 0


def update_in_register(dut, slot, state):
    update = dut.u_miss.u_update
    bank, index = slot >> 6, slot & 63
    valid = (int(update.update_valid.value) >> bank) & 1
    got_index = (int(update.update_index.value) >> (6 * bank)) & 63
    got_state = (int(update.update_state.value) >> (2 * bank)) & 3
    data_error = (int(update.update_data_error.value) >> bank) & 1
    return valid and got_index == index and got_state == state, data_error


async def refetch_waits_for_fill(dut, bench, line_va, bank):
    """A fill is held at the memory, its line's state parity goes bad, and the check's refetch
    waits for the fill to let go of the slot."""
    bench.memory.hold = True
    bench.add_quad([[{bank: line_va}]])
    await bench.run(cycles=60)
    assert len(bench.miss.allocs) == 1 and bench.memory.bursts
    slot = bench.slot_of(line_va)
    bench.flip_state_parity(slot)
    refetch = dut.u_miss.u_refetch
    for _ in range(200):
        await bench.run(cycles=1)
        if int(refetch.state_q.value) == 1:
            return slot
    raise AssertionError("the refetch never waited for the fill")


@cocotb.test()
async def miss_table_refetch_lost_state_flip(dut):
    """The waiting refetch loses its own word, so it closes the line with ERROR and the data flag
    and sends no PENDING. The state parity goes bad in the cycle that ERROR reaches the tag stage.
    The close in the update register must still end the wait, and the head check then finds the
    bad state and refetches the line once more, which reads it back good."""
    bench = await start(dut, 75, real_miss=True)
    line_va = 0x2468ACE
    slot = await refetch_waits_for_fill(dut, bench, line_va, 2)
    refetch = dut.u_miss.u_refetch
    refetch.word_q.value = int(refetch.word_q.value) ^ 0x41
    await bench.run(cycles=20)
    bench.memory.hold = False
    closes = 0
    for _ in range(2000):
        await bench.run(cycles=1)
        seen, data_error = update_in_register(dut, slot, ct.LINE_ERROR)
        if seen and data_error:
            closes += 1
            await bench.run(cycles=1)
            bench.flip_state_parity(slot)
            break
    else:
        raise AssertionError("the lost refetch never closed its line")
    await bench.run()
    finish(bench)
    assert closes == 1
    assert bench.passes[-1]["info"]["status"] == ct.STATUS_OK
    assert bench.errors[ct.CNT_STATE_PARITY] == 2 and bench.errors[ct.CNT_META_ERROR] == 1
    assert bench.errors[ct.CNT_REFETCH] == 1 and len(bench.miss.refetches) == 2
    assert not bench.faults


@cocotb.test()
async def miss_table_refetch_waits_past_fill_data_error(dut):
    """As the wait past a fill, but the fill loses its entry and closes the slot with ERROR and
    the data flag while the refetch still waits. The rewound entry is read only after the
    refetch's own PENDING, and the refetch's data makes the quad good. Here the PENDING follows
    the fill's close within a few cycles; the modelled case below holds it back for longer."""
    bench = await start(dut, 76, real_miss=True)
    line_va = 0x1357A13
    slot = await refetch_waits_for_fill(dut, bench, line_va, 3)
    entry = next(burst["id"] for burst in bench.memory.bursts if burst["va"] == line_va)
    handle = dut.u_miss.entry_ref_q[entry]
    handle.value = int(handle.value) ^ 0x3
    first_issue = len(bench.issues)
    bench.memory.hold = False
    fill_close = None
    pending = None
    for _ in range(2000):
        await bench.run(cycles=1)
        seen, data_error = update_in_register(dut, slot, ct.LINE_ERROR)
        if fill_close is None and seen and data_error:
            fill_close = bench.cycle
        if pending is None and pending_in_update_register(dut, slot):
            pending = bench.cycle
        if bench.done():
            break
    await bench.run()
    finish(bench)
    assert fill_close is not None, "the fill never closed its slot with the data flag"
    assert pending is not None and pending > fill_close, (fill_close, pending)
    early = [cycle for cycle in bench.issues[first_issue:] if cycle <= pending]
    assert not early, "the rewound entry was read at %s, before the refetch's PENDING at %d" % (early, pending)
    assert bench.passes[-1]["info"]["status"] == ct.STATUS_OK
    assert bench.errors[ct.CNT_STATE_PARITY] == 1 and bench.errors[ct.CNT_REFETCH] == 1
    assert not bench.faults


@cocotb.test()
async def refetch_waits_past_fill_data_error_late_pending(dut):
    """A fill that still owns the slot closes it with ERROR and the data flag while the refetch
    for a bad state waits, and the refetch's PENDING comes only long after. The tag stage shows
    ERROR with the data flag at good parity all that time, which must not end the wait."""
    bench = await start(dut, 77)
    line_va = 0x0CAFE12
    bench.miss.hold = True
    bench.add_quad([[{1: line_va}]])
    await bench.run(cycles=40)
    assert len(bench.miss.allocs) == 1
    slot = bench.slot_of(line_va)
    bench.flip_state_parity(slot)
    for _ in range(200):
        await bench.run(cycles=1)
        refetch = next((item for item in bench.miss.jobs if item["refetch"]), None)
        if refetch is not None:
            break
    else:
        raise AssertionError("the bad state was never refetched")

    # The refetch marks the slot only after the fill has closed it, and late
    refetch["due"] = bench.cycle + 200
    bench.miss.data_vas = {line_va}
    first_issue = len(bench.issues)
    bench.miss.hold = False
    fill_close = None
    pending = None
    for _ in range(2000):
        await bench.run(cycles=1)
        fill_open = any(not item["refetch"] and item["slot"] == slot for item in bench.miss.jobs)
        if fill_close is None and not fill_open:
            fill_close = bench.cycle
            bench.miss.data_vas = set()
        if pending is None and refetch["step"] != "pending":
            pending = bench.cycle
        if bench.done():
            break
    await bench.run()
    finish(bench)
    assert fill_close is not None and pending is not None and pending > fill_close + 100
    early = [cycle for cycle in bench.issues[first_issue:] if cycle <= pending]
    assert not early, "the rewound entry was read at %s, before the refetch's PENDING at %d" % (early, pending)
    assert bench.passes[-1]["info"]["status"] == ct.STATUS_OK
    assert bench.errors[ct.CNT_STATE_PARITY] == 1 and len(bench.miss.refetches) == 1
    assert not bench.faults


@cocotb.test()
async def one_cycle_reset(dut):
    """The shortest reset, one sampled edge, then traffic through the miss table with a bus
    error line and a faulting page."""
    bench = await start(dut, 41, real_miss=True, reset_cycles=1)
    rng = random.Random(42)
    pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(40)]
    bench.miss.bus_vas = {pool[0][1]}
    bench.miss.xlate_vas = {pool[1][1]}
    bench.pass_rate = 0.8
    random_quads(bench, rng, pool, 80)
    await bench.run()
    finish(bench)


async def reset_on_fill_beat(bench, half, limit=20000):
    """Runs the bench until the miss table has a beat of the given half on the data store's fill
    port for the coming edge, and resets the units at exactly that edge."""
    dut = bench.dut
    store = dut.u_data.u_store
    for _ in range(limit):
        await bench.run(cycles=1)
        # The fill port is driven from the miss table's flops and already shows the coming beat
        if int(store.fill_valid.value) and int(store.fill_half.value) == half:
            break
    else:
        raise AssertionError("no fill beat of half %d in %d cycles" % (half, limit))
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def one_cycle_reset_on_fill_beat(dut):
    """One-cycle resets at an edge with a fill beat on the data store's fill port, first of the
    first half, then of the second. A new bench then sends traffic through the miss table from
    the reset state."""
    bench = await start(dut, 47, real_miss=True)
    rng = random.Random(48)
    for half in (0, 1):
        pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(20)]
        random_quads(bench, rng, pool, 30)
        await reset_on_fill_beat(bench, half)
        bench = CacheBench(dut, 49 + half, real_miss=True)
        bench.reset_inputs()
    pool = [(rng.randrange(4), rng.getrandbits(41)) for _ in range(20)]
    bench.pass_rate = 0.8
    random_quads(bench, rng, pool, 40)
    await bench.run()
    finish(bench)
    dut._log.info("%d passes and %d line fills after the last reset, in %d cycles",
                  len(bench.passes), len(bench.miss.allocs), bench.cycle)
    assert bench.passes
