"""The footprint FIFO head check on lines whose tag parity is bad: counters, refetches and fault addresses."""
import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from model.sample import SAMPLE_LOD
from model.tmu import BUS_ERROR, FAULT_LINE_BUS, FAULT_XLATE, XLATE_FAULT, Record
from tmu_env.env import REG_PARK_CMD, REG_PARK_VALID, park_info
from tmu_env.error_counts import check_error_counters
from tmu_env.inject import (
    ALL_WORDS,
    BANKS,
    CNT_DATA_DBE,
    CNT_REFETCH,
    CNT_STATE_PARITY,
    CNT_TAG_PARITY,
    DATA_BITS,
    WORD_BITS,
    DataStore,
    Line,
    flip_state_parity,
    flip_tag_bit,
    flip_tag_parity,
    handle_int,
    lines_held_by,
    run_warp,
    store_word,
    tag_bank,
    texel_quad,
)
from tmu_env.memory import RESP_DECERR, RESP_SLVERR
from tmu_env.registers import CNT_BUS_ERROR, CNT_XLATE_FAULT
from tmu_env.stimulus import warp
from test_refetch import Blocker, refetch_env, refetches, wait_completed, walks_of
from test_refetch import block_head as refetch_block_head

PARK_SLOTS = 16
PARK_CANCEL = 2
# memory latency once the blocking fill has gone out
FAST_LATENCY = 20
# the line's state is written a few cycles after its last beat
SETTLE = 20
LINE_BITS = 7
VA_BITS = 48
# warp ids of the blocking quad and of the quads under test
BLOCKING = 2
UNDER_TEST = 3


async def head_env(dut, seed):
    """The refetch tests' environment, with every error counter at zero after its warm-up."""
    env, textures = await refetch_env(dut, seed)
    await check_error_counters(env, {}, "after the warm-up:")
    return env, textures


def quads_on(desc, point, warp_id=UNDER_TEST):
    """Eight quads on the texel point of level 0."""
    return warp(warp_id, [texel_quad(desc, *point)] * 8)


def line_of(env, desc, point):
    return Line(env, warp(0, [texel_quad(desc, *point)])[0])


async def resident_line(env, desc, point):
    """The line of the point, once a warp of its own has brought it in."""
    await run_warp(env, quads_on(desc, point, 1))
    return line_of(env, desc, point)


async def block_head(env, desc, tile):
    """The refetch tests' blocking quad, on tile number tile of texture 1."""
    blocker = Blocker(desc)
    blocker.next = tile
    await refetch_block_head(env, blocker, BLOCKING)


def blocking_fill_outstanding(env):
    return any(burst.arid < 0x80 and burst.sent == 0 for burst in env.memory.pending)


async def hold_line(env, other, tile, beats, latency=FAST_LATENCY):
    """Sends the blocking quad and then the quads under test, whose fills take latency cycles.

    Returns the one tag line that the quads hold while they wait behind the blocking fill.
    """
    await block_head(env, other, tile)
    env.memory.latency = latency
    held = await lines_held_by(env, beats)
    assert len(held) == 1, f"the quads hold {held}, expected one line"
    return held[0]


async def drain_quads(env):
    """Waits for every result, first making sure that the blocking fill still held the quads at the injection."""
    assert blocking_fill_outstanding(env), "the blocking fill returned before the injection"
    await env.wait_done(20000)
    env.check()


def check_bus_errors(env):
    statuses = [result.status for result in env.monitor.results if result.warp_id == UNDER_TEST]
    assert statuses == [BUS_ERROR] * 8, f"statuses of the quads on the line {statuses}"


def check_one_refetch(env, ars, line):
    seen = refetches(env, ars)
    assert [addr for _, addr in seen] == [line.pa], f"refetch ARs {seen}, expected one to {line.pa:#x}"
    return seen


async def check_rows_flipped(dut, slot, before, bits):
    """Both words of every bank row of the slot hold the flips once the time step that made them is over."""
    await FallingEdge(dut.clk)
    mask = sum(1 << bit for bit in bits)
    wrong = []
    for bank in range(BANKS):
        now = handle_int(store_word(dut, bank, slot))
        for word in range(2):
            change = ((now ^ before[bank]) >> (WORD_BITS * word)) & ((1 << DATA_BITS) - 1)
            if change != mask:
                wrong.append((bank, word, hex(change)))
    assert not wrong, f"rows of slot {slot} whose flips did not all land (bank, word, change): {wrong}"


def tag_address_bit(dut, bank, line, va):
    """A stored tag bit that holds a bit of the line VA, and that VA bit, found by matching the tag with the VA."""
    handle = tag_bank(dut, bank).tag_q[line]
    value, width = handle_int(handle), len(handle.value)
    assert value is not None, f"tag {bank}/{line} is not resolvable"
    for low in range(LINE_BITS, VA_BITS):
        field = min(width, VA_BITS - low)
        if value & ((1 << field) - 1) == (va >> low) & ((1 << field) - 1) and field >= 8:
            # a middle bit of the field, so that the VA read from the tag names another mapped-looking line
            return field // 2, low + field // 2
    raise AssertionError(f"tag {bank}/{line} holds {value:#x} ({width} bits), which no slice of VA {va:#x} matches")


async def park_registers(env):
    """PARK_VALID and the three registers of every park slot."""
    values = {"PARK_VALID": await env.read(REG_PARK_VALID)}
    for slot in range(PARK_SLOTS):
        for offset, name in ((0, "INFO"), (4, "ADDR_LO"), (8, "ADDR_HI")):
            values[f"PARK_{name}[{slot}]"] = await env.read(park_info(slot) + offset)
    return values


async def check_parks_empty(env):
    parks = await park_registers(env)
    nonzero = {name: hex(value) for name, value in parks.items() if value}
    assert not nonzero, f"park registers that are not zero: {nonzero}"


# Item: TAG_PARITY at the head check


@cocotb.test()
async def test_double_bit_error_bad_tag(dut):
    """A double-bit error in a READY line whose tag parity went bad after its lookup, with a valid recorded PA.

    The refetch reads the recorded PA and needs no tag, and no record is made, so the head
    check counts DATA_DBE and REFETCH and no TAG_PARITY.
    """
    env, (desc, other) = await head_env(dut, 1201)
    store = DataStore(dut)
    point = (12, 22)
    line = await resident_line(env, desc, point)
    slots = store.line_slots(line.data)
    assert len(slots) == 1, f"line slots {slots}"
    ars, walks = len(env.memory.ar_log), len(env.mmu.walk_log)
    bank, index = await hold_line(env, other, 0, quads_on(desc, point))

    # every word of the line gets the same two flips, both words of a row in one time step
    before = [handle_int(store_word(dut, row_bank, slots[0])) for row_bank in range(BANKS)]
    store.corrupt_line(line.data, [3, 40], **ALL_WORDS)
    flip_tag_parity(dut, bank, index)
    await check_rows_flipped(dut, slots[0], before, [3, 40])

    await drain_quads(env)
    seen = check_one_refetch(env, ars, line)
    dut._log.info(f"tag line {bank}/{index}, slot {slots[0]}, refetch ARs {seen}, line PA {line.pa:#x}")
    assert not walks_of(env, line.va, walks), "the refetch walked"
    await check_error_counters(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1}, "double-bit error, bad tag:")
    records = await env.drain_faults()
    env.compare_records(records, [])


@cocotb.test()
async def test_state_parity_bad_tag(dut):
    """A bad state parity on a READY line whose tag parity is bad too, with a valid recorded PA.

    The refetch reads the recorded PA. A bad state hides whether the walk faulted, so the head
    check counts TAG_PARITY with STATE_PARITY and REFETCH.
    """
    env, (desc, other) = await head_env(dut, 1202)
    point = (36, 10)
    line = await resident_line(env, desc, point)
    ars, walks = len(env.memory.ar_log), len(env.mmu.walk_log)
    bank, index = await hold_line(env, other, 1, quads_on(desc, point))
    flip_state_parity(dut, bank, index)
    flip_tag_parity(dut, bank, index)
    await RisingEdge(dut.clk)

    await drain_quads(env)
    seen = check_one_refetch(env, ars, line)
    dut._log.info(f"tag line {bank}/{index}, refetch ARs {seen}, line PA {line.pa:#x}")
    assert not walks_of(env, line.va, walks), "the refetch walked"
    await check_error_counters(env, {CNT_STATE_PARITY: 1, CNT_REFETCH: 1, CNT_TAG_PARITY: 1},
                               "state parity, bad tag:")
    records = await env.drain_faults()
    env.compare_records(records, [])


# Item: fault address of a bus-error line whose tag is bad


async def bus_error_line_bad_tag(dut, seed, point, resp, during_fill):
    """A line fill that ends in resp while its quads wait behind a blocking fill, with one stored tag bit
    flipped either while the fill is in flight or after it has closed, before the quads' head check.

    The flipped bit holds a VA bit, so a record or register that took its address from the tag
    would name another line. The fill's LINE_BUS record is made when its last beat arrives and
    names the line VA, the quads return BUS_ERROR, no refetch starts, no warp is parked, and the
    head check counts nothing because it needs no tag.
    """
    env, (desc, other) = await head_env(dut, seed)
    line = line_of(env, desc, point)
    env.memory.add_error(line.pa, 128, resp)
    ars = len(env.memory.ar_log)
    # the fill under test returns after the injection when the tag goes bad during the fill
    bank, index = await hold_line(env, other, 2, quads_on(desc, point), latency=200 if during_fill else FAST_LATENCY)
    tag_bit, va_bit = tag_address_bit(dut, bank, index, line.va)
    if not during_fill:
        await wait_completed(env, line.pa)
        await ClockCycles(dut.clk, SETTLE)
    else:
        assert not any(addr == line.pa for _, _, addr, _ in env.memory.completed), "the fill ended before the injection"
    flip_tag_bit(dut, bank, index, tag_bit)
    dut._log.info(f"line VA {line.va:#x} in tag line {bank}/{index}, tag bit {tag_bit} (VA bit {va_bit}) flipped,"
                  f" so the tag names {line.va ^ (1 << va_bit):#x}")
    if during_fill:
        await wait_completed(env, line.pa)
        await ClockCycles(dut.clk, SETTLE)
    env.memory.latency = FAST_LATENCY

    await drain_quads(env)
    check_bus_errors(env)
    seen = refetches(env, ars)
    assert not seen, f"refetches of a bus-error line whose tag parity is bad: {seen}"
    records = await env.drain_faults()
    dut._log.info(f"records {records}")
    env.compare_records(records, [Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, line.va, 0)])
    await check_parks_empty(env)
    await check_error_counters(env, {CNT_BUS_ERROR: 1}, "bus-error line, bad tag:")


@cocotb.test()
async def test_bus_error_tag_bad_after_close(dut):
    """SLVERR fill, tag bit flipped after the line closed: one LINE_BUS record with the line VA."""
    await bus_error_line_bad_tag(dut, 1203, (50, 30), RESP_SLVERR, during_fill=False)


@cocotb.test()
async def test_bus_error_tag_bad_during_fill(dut):
    """DECERR fill, tag bit flipped while the fill is in flight: one LINE_BUS record with the line VA."""
    await bus_error_line_bad_tag(dut, 1204, (20, 50), RESP_DECERR, during_fill=True)


async def check_refetch_record(env, line, tag_va, fill_records):
    """The records of the line's fills, then the LINE_BUS record of its failing refetch.

    A refetch whose line VA came from a bad tag makes a LINE_BUS record of address zero.
    """
    records = await env.drain_faults()
    env.dut._log.info(f"records {records}, line VA {line.va:#x}, VA in the bad tag {tag_va:#x}")
    refetch = Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, 0, 0)
    env.compare_records(records, fill_records + [refetch])
    await check_parks_empty(env)


@cocotb.test()
async def test_refetch_bus_error_bad_tag_ready_line(dut):
    """A double-bit error in a READY line whose tag has a flipped bit, and the refetch from the recorded PA ends in SLVERR.

    The quads return BUS_ERROR and the refetch makes a LINE_BUS record, which must not name the VA in the bad tag.
    """
    env, (desc, other) = await head_env(dut, 1205)
    store = DataStore(dut)
    point = (44, 14)
    line = await resident_line(env, desc, point)
    env.memory.add_error(line.pa, 128, RESP_SLVERR)
    ars = len(env.memory.ar_log)
    bank, index = await hold_line(env, other, 3, quads_on(desc, point))
    tag_bit, va_bit = tag_address_bit(dut, bank, index, line.va)
    assert store.corrupt_line(line.data, [3, 40], **ALL_WORDS), "the line is not in the data store"
    flip_tag_bit(dut, bank, index, tag_bit)
    await RisingEdge(dut.clk)

    await drain_quads(env)
    check_bus_errors(env)
    check_one_refetch(env, ars, line)
    await check_refetch_record(env, line, line.va ^ (1 << va_bit), [])
    # A double-bit error alone on a READY line refetches from the recorded PA, so no TAG_PARITY
    await check_error_counters(env, {CNT_DATA_DBE: 1, CNT_REFETCH: 1, CNT_BUS_ERROR: 1}, "refetch bus error, bad tag:")


@cocotb.test()
async def test_refetch_bus_error_bad_tag_error_line(dut):
    """An ERROR line after SLVERR gets bad state parity and a flipped tag bit, and its refetch ends in SLVERR again.

    The fill's record names the line VA, and the refetch's record must not name the VA in the bad tag.
    """
    env, (desc, other) = await head_env(dut, 1206)
    point = (26, 42)
    line = line_of(env, desc, point)
    env.memory.add_error(line.pa, 128, RESP_SLVERR)
    ars = len(env.memory.ar_log)
    bank, index = await hold_line(env, other, 4, quads_on(desc, point))
    tag_bit, va_bit = tag_address_bit(dut, bank, index, line.va)
    await wait_completed(env, line.pa)
    await ClockCycles(dut.clk, SETTLE)
    flip_state_parity(dut, bank, index)
    flip_tag_bit(dut, bank, index, tag_bit)
    await RisingEdge(dut.clk)

    await drain_quads(env)
    check_bus_errors(env)
    check_one_refetch(env, ars, line)
    fill = Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, line.va, 0)
    await check_refetch_record(env, line, line.va ^ (1 << va_bit), [fill])
    # A bad state with a bad tag counts TAG_PARITY at the head check
    await check_error_counters(env, {CNT_STATE_PARITY: 1, CNT_REFETCH: 1, CNT_BUS_ERROR: 2, CNT_TAG_PARITY: 1},
                               "error line refetch bus error, bad tag:")


def lanes_quad(desc, points):
    """SAMPLE_LOD with lane l at the centre of texel points[l] of level 0."""
    s = [(x + 0.5) / desc.width for x, _ in points]
    t = [(y + 0.5) / desc.height for _, y in points]
    return dict(op=SAMPLE_LOD, s=s, t=t)


@cocotb.test()
async def test_translation_fault_after_bad_tag_bus_error_line(dut):
    """One quad whose lane 0 reads a bus-error line with a flipped tag bit and whose other lanes read a line
    whose walk faults. The warp is parked, and its record and park registers name the faulting line,
    never the bus-error line or the VA in its bad tag.
    """
    env, (desc, other) = await head_env(dut, 1207)
    bus_point, fault_point = (20, 20), (44, 40)
    bus, fault = line_of(env, desc, bus_point), line_of(env, desc, fault_point)
    assert bus.va >> 12 != fault.va >> 12, "both lines are in one page"
    assert not walks_of(env, fault.va, 0), "the faulting line's page was walked before"
    beats = warp(UNDER_TEST, [lanes_quad(desc, [bus_point, fault_point, fault_point, fault_point])])
    env.memory.add_error(bus.pa, 128, RESP_SLVERR)
    env.mmu.set_fault(fault.va)
    prediction = env.model.predict(beats[0])
    assert prediction.status == XLATE_FAULT and prediction.record.address == fault.va, (
        f"model status {prediction.status}, record {prediction.record}")
    answers = len(env.mmu.response_log)
    await block_head(env, other, 5)
    held = await lines_held_by(env, beats)
    assert len(held) == 2, f"the quad holds {held}, expected two lines"
    bus_tags = []
    for bank, index in held:
        try:
            bus_tags.append((bank, index, *tag_address_bit(dut, bank, index, bus.va)))
        except AssertionError:
            pass
    assert len(bus_tags) == 1, f"tag lines {held}, those that hold the bus-error line {bus_tags}"
    bank, index, tag_bit, va_bit = bus_tags[0]
    await wait_completed(env, bus.pa)
    for _ in range(2000):
        if any(vpn == fault.va >> 12 for _, _, vpn in env.mmu.response_log[answers:]):
            break
        await RisingEdge(dut.clk)
    else:
        raise AssertionError("the faulting walk was never answered")
    await ClockCycles(dut.clk, SETTLE)
    flip_tag_bit(dut, bank, index, tag_bit)
    dut._log.info(f"bus-error line {bus.va:#x} in tag line {bank}/{index}, tag bit {tag_bit} flipped, so the tag"
                  f" names {bus.va ^ (1 << va_bit):#x}; faulting line {fault.va:#x}")
    assert blocking_fill_outstanding(env), "the blocking fill returned before the injection"

    valid = 0
    for _ in range(400):
        valid = await env.read(REG_PARK_VALID)
        if valid:
            break
        await ClockCycles(dut.clk, 10)
    assert valid and valid & (valid - 1) == 0, f"PARK_VALID {valid:#x}, expected one parked warp"
    slot = valid.bit_length() - 1
    parks = await park_registers(env)
    address = parks[f"PARK_ADDR_LO[{slot}]"] | (parks[f"PARK_ADDR_HI[{slot}]"] << 32)
    others = {name: hex(value) for name, value in parks.items()
              if value and name != "PARK_VALID" and not name.endswith(f"[{slot}]")}
    dut._log.info(f"park slot {slot}: PARK_INFO {parks[f'PARK_INFO[{slot}]']:#x}, PARK_ADDR {address:#x}")
    assert address == fault.va, f"PARK_ADDR {address:#x}, expected the faulting line {fault.va:#x}"
    assert not others, f"registers of empty park slots that are not zero: {others}"
    records = sorted(await env.drain_faults(), key=lambda record: record.type)
    dut._log.info(f"records {records}")
    env.compare_records(records, [Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, bus.va, 0),
                                  Record(FAULT_XLATE, XLATE_FAULT, 0, UNDER_TEST, fault.va, 0, parked=True)])

    env.scoreboard.cancel(UNDER_TEST, 0)
    await env.write(REG_PARK_CMD, slot | (PARK_CANCEL << 4))
    await env.wait_done(20000)
    env.check()
    assert (await env.read(REG_PARK_VALID)) == 0, "the park slot was not freed"
    await check_error_counters(env, {CNT_BUS_ERROR: 1, CNT_XLATE_FAULT: 1}, "translation fault with a bad-tag bus-error line:")
