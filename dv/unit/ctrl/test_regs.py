"""Register block tests over APB: every register, invalidates, fault queue and park views, counters, irq."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster

from bench_inputs import zero_inputs

ID = 0x000
CTRL = 0x004
STATUS = 0x008
DESC_BASE_LO = 0x010
DESC_BASE_HI = 0x014
DESC_COUNT = 0x018
SAMP_BASE_LO = 0x020
SAMP_BASE_HI = 0x024
SAMP_COUNT = 0x028
INVALIDATE = 0x030
IRQ_STATUS = 0x040
IRQ_ENABLE = 0x044
IRQ_CLEAR = 0x048
FAULTQ_STATUS = 0x050
FAULTQ_POP = 0x054
FAULTQ_HEAD0 = 0x058
FAULTQ_HEAD1 = 0x05C
FAULTQ_HEAD2 = 0x060
PARK_CMD = 0x080
PARK_VALID = 0x084
PARK_BASE = 0x100
COUNTER_BASE = 0x200
COUNTER_IRQ_ENABLE = 0x280
PERF_BASE = 0x300
ERR_COUNTERS = 14
PERF_COUNTERS = 5
EVENT_W = 5
EVENT_UNITS = 7
PERF_UNITS = 3


def events(counts, unit=0, per_unit=ERR_COUNTERS):
    """Packs {counter: count} for one unit into the flat event-count port."""
    value = 0
    for index, count in counts.items():
        value |= count << (EVENT_W * (unit * per_unit + index))
    return value


def event_bits(mask, per_unit=ERR_COUNTERS):
    """One event of every counter whose bit is set in mask, all from the first unit."""
    return events({index: 1 for index in range(per_unit) if (mask >> index) & 1}, per_unit=per_unit)
BLOCK_ID = 0x41425401
MASK32 = 0xFFFFFFFF

# Read-write fields: offset -> mask of writable, readable bits
RW_FIELDS = {
    CTRL: 0x1,
    DESC_BASE_LO: 0xFFFFFFC0,
    DESC_BASE_HI: 0xFF,
    DESC_COUNT: 0x1FFFF,
    SAMP_BASE_LO: 0xFFFFFFC0,
    SAMP_BASE_HI: 0xFF,
    SAMP_COUNT: 0x1FFF,
    IRQ_ENABLE: 0x3,
    COUNTER_IRQ_ENABLE: 0x3FFF,
}


def mapped_offsets():
    offsets = [ID, CTRL, STATUS, DESC_BASE_LO, DESC_BASE_HI, DESC_COUNT, SAMP_BASE_LO,
               SAMP_BASE_HI, SAMP_COUNT, INVALIDATE, IRQ_STATUS, IRQ_ENABLE, IRQ_CLEAR,
               FAULTQ_STATUS, FAULTQ_POP, FAULTQ_HEAD0, FAULTQ_HEAD1, FAULTQ_HEAD2, PARK_CMD,
               PARK_VALID, COUNTER_IRQ_ENABLE]
    for slot in range(16):
        offsets += [PARK_BASE + 16 * slot, PARK_BASE + 16 * slot + 4, PARK_BASE + 16 * slot + 8]
    offsets += [COUNTER_BASE + 4 * index for index in range(ERR_COUNTERS)]
    offsets += [PERF_BASE + 4 * index for index in range(PERF_COUNTERS)]
    return offsets


def pack_record(kind, slot, beat, warp_id, mask, status, parked, park_slot, address, desc_index):
    """fault_rec_t as a packed vector, first field most significant; the index travels in the quad id."""
    value = kind
    for field, width in ((slot, 5), (beat, 3), (warp_id, 6), (mask, 4), (desc_index, 16), (status, 3), (parked, 1),
                         (park_slot, 4), (address, 48)):
        value = (value << width) | field
    return value


class PulseCounter:
    """Counts the cycles in which a one-bit output is high."""

    def __init__(self, dut, signal):
        self.count = 0
        self.dut = dut
        self.signal = signal
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.dut.clk)
            if int(self.signal.value):
                self.count += 1


async def setup(dut):
    zero_inputs(dut)
    dut.rst_n.value = 0
    dut.clk.value = 0
    # Reset and a low clock come before the clock starts, so that its first edge rises and sees reset
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    assert int(dut.pready.value) == 0, "pready must be low in reset"
    assert int(dut.prdata.value) == 0 and int(dut.pslverr.value) == 0 and int(dut.irq.value) == 0
    dut.rst_n.value = 1
    await FallingEdge(dut.clk)
    assert int(dut.pready.value) == 1, "pready must be high in the first cycle after reset"
    apb = ApbMaster(ApbBus.from_entity(dut), dut.clk)
    apb.return_int = True
    return apb


async def pulse(dut, signal, value=1, cycles=1):
    await FallingEdge(dut.clk)
    signal.value = value
    for _ in range(cycles):
        await FallingEdge(dut.clk)
    signal.value = 0


@cocotb.test()
async def reset_values(dut):
    """Every mapped register reads its reset value, ID reads the block id."""
    apb = await setup(dut)
    dut.regs_quiet.value = 1
    dut.regs_warps_idle.value = 1
    for offset in mapped_offsets():
        value = await apb.read(offset)
        if offset == PERF_BASE:
            assert value > 0, "PERF_CYCLES must count from reset"
            continue
        expected = BLOCK_ID if offset == ID else (1 if offset == STATUS else 0)
        assert value == expected, f"offset {offset:#05x} reads {value:#x}"
    # IDLE needs both no warp slot in use and nothing in flight
    dut.regs_warps_idle.value = 0
    assert await apb.read(STATUS) == 0
    dut.regs_warps_idle.value = 1
    dut.regs_quiet.value = 0
    assert await apb.read(STATUS) == 0
    dut.regs_quiet.value = 1
    dut.regs_desc_busy.value = 1
    assert await apb.read(STATUS) == 0, "a descriptor fetch or prefetch in flight keeps IDLE low"
    dut.regs_desc_busy.value = 0
    assert await apb.read(STATUS) == 1


@cocotb.test()
async def read_write_fields(dut):
    """RW fields keep exactly their bits and drive the configuration."""
    apb = await setup(dut)
    rng = random.Random(1)
    for offset, mask in RW_FIELDS.items():
        for value in (MASK32, 0, rng.getrandbits(32), rng.getrandbits(32)):
            await apb.write(offset, value)
            read = await apb.read(offset)
            assert read == value & mask, f"offset {offset:#05x}: wrote {value:#x}, read {read:#x}"
    await apb.write(DESC_BASE_LO, 0x12345678)
    await apb.write(DESC_BASE_HI, 0xAB)
    await apb.write(DESC_COUNT, 0x1ABCD)
    await apb.write(SAMP_BASE_LO, 0x87654321)
    await apb.write(SAMP_BASE_HI, 0x1CD)
    await apb.write(SAMP_COUNT, 0xFFFF)
    await apb.write(CTRL, 1)
    await FallingEdge(dut.clk)
    assert int(dut.cfg_desc_base.value) == 0xAB12345640
    assert int(dut.cfg_desc_count.value) == 0x1ABCD
    assert int(dut.cfg_samp_base.value) == 0xCD87654300
    assert int(dut.cfg_samp_count.value) == 0x1FFF
    assert int(dut.cfg_enable.value) == 1
    # A write to a read-only register is ignored without an error
    await apb.write(ID, 0)
    await apb.write(STATUS, MASK32)
    assert await apb.read(ID) == BLOCK_ID
    assert await apb.read(STATUS) == 0


@cocotb.test()
async def unmapped_addresses(dut):
    """Unmapped addresses answer pslverr, read zero and ignore writes."""
    apb = await setup(dut)
    for offset in (0x00C, 0x01C, 0x02C, 0x034, 0x04C, 0x064, 0x088, 0x10C, 0x1FC, 0x238, 0x27C,
                   0x284, 0x314, 0x400, 0xFFC):
        await apb.write(offset, MASK32, error_expected=True)
        value = await apb.read(offset, error_expected=True)
        assert value == 0
    for offset in (FAULTQ_POP, PARK_CMD, IRQ_CLEAR):
        assert await apb.read(offset) == 0


@cocotb.test()
async def invalidates(dut):
    """The descriptor invalidate waits for quiet and pulses go once; the texel one is held until
    the tag stage answers. TLB waits for done."""
    apb = await setup(dut)
    desc_go = PulseCounter(dut, dut.desc_inval_go)
    tlb_req = PulseCounter(dut, dut.tlb_inval_req)
    dut.regs_quiet.value = 0
    await apb.write(INVALIDATE, 0x3)
    assert await apb.read(INVALIDATE) == 0x3
    assert (await apb.read(STATUS)) & 0x8
    assert int(dut.texel_inval_pending.value) == 1 and int(dut.desc_inval_pending.value) == 1
    await ClockCycles(dut.clk, 10)
    assert desc_go.count == 0
    await apb.write(INVALIDATE, 0x1)
    dut.regs_quiet.value = 1
    await ClockCycles(dut.clk, 5)
    assert desc_go.count == 1
    assert await apb.read(INVALIDATE) == 0x3, "each bit stays set until its unit answers"
    assert int(dut.texel_inval_pending.value) == 1
    await pulse(dut, dut.texel_inval_done)
    assert await apb.read(INVALIDATE) == 0x2
    assert int(dut.texel_inval_pending.value) == 0
    await pulse(dut, dut.desc_inval_done)
    assert await apb.read(INVALIDATE) == 0
    assert int(dut.desc_inval_pending.value) == 0
    await ClockCycles(dut.clk, 5)
    assert desc_go.count == 1, "go pulses once per invalidate"

    await apb.write(INVALIDATE, 0x4)
    await ClockCycles(dut.clk, 5)
    assert tlb_req.count == 1
    assert await apb.read(INVALIDATE) == 0x4
    await apb.write(INVALIDATE, 0x4)
    await ClockCycles(dut.clk, 5)
    assert tlb_req.count == 1, "a second write to a pending invalidate must have no effect"
    await pulse(dut, dut.tlb_inval_done)
    assert await apb.read(INVALIDATE) == 0
    assert (await apb.read(STATUS)) & 0x8 == 0


@cocotb.test()
async def fault_queue_view(dut):
    """Head record fields, queue status, pop and clear-overflow pulses, and the queue interrupt."""
    apb = await setup(dut)
    pops = PulseCounter(dut, dut.fq_pop)
    clears = PulseCounter(dut, dut.fq_clear_overflow)
    assert await apb.read(FAULTQ_HEAD0) == 0
    record = pack_record(kind=6, slot=21, beat=5, warp_id=43, mask=0xA, status=3, parked=1,
                         park_slot=9, address=0xBEEF_1234_5680, desc_index=0x7E21)
    dut.fq_head.value = record
    dut.fq_head_valid.value = 1
    dut.fq_count.value = 64
    dut.fq_overflow.value = 1
    head0 = 6 | (21 << 3) | (5 << 8) | (43 << 11) | (3 << 17) | (9 << 20) | (1 << 24) | (1 << 31)
    assert await apb.read(FAULTQ_HEAD0) == head0
    assert await apb.read(FAULTQ_HEAD1) == 0x1234_5680
    assert await apb.read(FAULTQ_HEAD2) == 0xBEEF | (0x7E21 << 16)
    assert await apb.read(FAULTQ_STATUS) == 64 | (1 << 8)
    assert await apb.read(STATUS) == 0x6
    assert await apb.read(IRQ_STATUS) == 0x1
    assert int(dut.irq.value) == 0
    await apb.write(IRQ_ENABLE, 0x1)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1
    await apb.write(FAULTQ_POP, 0x1)
    await apb.write(FAULTQ_POP, 0x2)
    await apb.write(FAULTQ_POP, 0x3)
    await ClockCycles(dut.clk, 2)
    assert pops.count == 2 and clears.count == 2
    dut.fq_head_valid.value = 0
    dut.fq_count.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 0
    assert await apb.read(FAULTQ_HEAD0) == 0
    assert await apb.read(FAULTQ_HEAD1) == 0


@cocotb.test()
async def park_view_and_commands(dut):
    """PARK_VALID and every PARK_INFO word, and PARK_CMD passed on as one pulse."""
    apb = await setup(dut)
    rng = random.Random(2)
    slots = [rng.randrange(32) for _ in range(16)]
    ids = [rng.randrange(64) for _ in range(16)]
    beats = [rng.randrange(8) for _ in range(16)]
    vas = [rng.getrandbits(48) for _ in range(16)]
    valid = rng.getrandbits(16)
    dut.fq_park_valid.value = valid
    dut.fq_park_warp_slot.value = sum(value << (5 * index) for index, value in enumerate(slots))
    dut.fq_park_warp_id.value = sum(value << (6 * index) for index, value in enumerate(ids))
    dut.fq_park_beat.value = sum(value << (3 * index) for index, value in enumerate(beats))
    dut.fq_park_va.value = sum(value << (48 * index) for index, value in enumerate(vas))
    assert await apb.read(PARK_VALID) == valid
    for index in range(16):
        # a slot that holds no warp reads zero in all three words
        held = (valid >> index) & 1
        info = slots[index] | (ids[index] << 5) | (beats[index] << 11) | (1 << 31)
        assert await apb.read(PARK_BASE + 16 * index) == (info if held else 0)
        assert await apb.read(PARK_BASE + 16 * index + 4) == (vas[index] & MASK32 if held else 0)
        assert await apb.read(PARK_BASE + 16 * index + 8) == (vas[index] >> 32 if held else 0)

    seen = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.fq_cmd_valid.value):
                seen.append((int(dut.fq_cmd.value), int(dut.fq_cmd_park_slot.value)))

    cocotb.start_soon(watch())
    await apb.write(PARK_CMD, 0x1B)
    await apb.write(PARK_CMD, 0x27)
    await ClockCycles(dut.clk, 2)
    assert seen == [(1, 11), (2, 7)]


@cocotb.test()
async def error_counters(dut):
    """Error counters count pulses, clear on write, saturate, and set COUNTER_CHANGED when enabled."""
    apb = await setup(dut)
    rng = random.Random(3)
    counts = [rng.randrange(1, 6) for _ in range(ERR_COUNTERS)]
    await apb.write(COUNTER_IRQ_ENABLE, 1 << 5)
    for step in range(max(counts)):
        bits = sum(1 << index for index in range(ERR_COUNTERS) if counts[index] > step and index != 5)
        await pulse(dut, dut.err_event, event_bits(bits))
    for index in range(ERR_COUNTERS):
        expected = 0 if index == 5 else counts[index]
        assert await apb.read(COUNTER_BASE + 4 * index) == expected, f"counter {index}"
    assert await apb.read(IRQ_STATUS) == 0, "a disabled counter must not set COUNTER_CHANGED"
    await pulse(dut, dut.err_event, event_bits(1 << 5))
    assert await apb.read(IRQ_STATUS) == 0x2
    await apb.write(IRQ_ENABLE, 0x2)
    await FallingEdge(dut.clk)
    assert int(dut.irq.value) == 1
    await apb.write(IRQ_CLEAR, 0x2)
    assert await apb.read(IRQ_STATUS) == 0
    assert int(dut.irq.value) == 0

    # Clear on write
    await apb.write(COUNTER_BASE + 4 * 3, 0x1234)
    assert await apb.read(COUNTER_BASE + 4 * 3) == 0
    assert await apb.read(COUNTER_BASE + 4 * 4) == counts[4]

    # Saturation: preload through the hierarchy, then count past the top
    await FallingEdge(dut.clk)
    counters = int(dut.u_regs.u_unit.counter.value)
    counters |= (MASK32 - 1) << (32 * 8)
    dut.assert_off.value = 1
    dut.u_regs.u_unit.counter.value = counters
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.assert_off.value = 0
    for _ in range(3):
        await pulse(dut, dut.err_event, event_bits(1 << 8))
    assert await apb.read(COUNTER_BASE + 4 * 8) == MASK32
    # A saturated enabled counter still sets COUNTER_CHANGED
    await apb.write(COUNTER_IRQ_ENABLE, 1 << 8)
    await pulse(dut, dut.err_event, event_bits(1 << 8))
    assert await apb.read(IRQ_STATUS) == 0x2


@cocotb.test()
async def perf_counters(dut):
    """PERF_CYCLES counts every cycle, the others count pulses, wrap and clear on write."""
    apb = await setup(dut)
    await FallingEdge(dut.clk)
    first = await apb.read(PERF_BASE)
    second = await apb.read(PERF_BASE)
    assert second > first
    await apb.write(PERF_BASE, 0)
    assert await apb.read(PERF_BASE) < 10
    for index in range(1, PERF_COUNTERS):
        for _ in range(index + 2):
            await pulse(dut, dut.perf_event, event_bits(1 << index, PERF_COUNTERS))
        assert await apb.read(PERF_BASE + 4 * index) == index + 2
    await apb.write(PERF_BASE + 4, 0)
    assert await apb.read(PERF_BASE + 4) == 0
    await FallingEdge(dut.clk)
    perf = int(dut.u_regs.u_unit.perf.value) | (MASK32 << 64)
    dut.u_regs.u_unit.perf.value = perf
    await pulse(dut, dut.perf_event, event_bits(1 << 2, PERF_COUNTERS))
    assert await apb.read(PERF_BASE + 8) == 0


@cocotb.test()
async def counters_add_events_of_one_cycle(dut):
    """Events of one counter from several units, and several from one unit, add up in one cycle."""
    apb = await setup(dut)
    # DATA_SBE (0): three from one unit and two from another; BUS_ERROR (8): one from each of three units
    value = events({0: 3}, unit=5) | events({0: 2}, unit=1)
    for unit in (1, 3, 4):
        value |= events({8: 1}, unit=unit)
    await pulse(dut, dut.err_event, value)
    assert await apb.read(COUNTER_BASE) == 5
    assert await apb.read(COUNTER_BASE + 4 * 8) == 3

    # The largest count of every unit at once
    top = (1 << EVENT_W) - 1
    value = 0
    for unit in range(EVENT_UNITS):
        value |= events({2: top}, unit=unit)
    await pulse(dut, dut.err_event, value)
    assert await apb.read(COUNTER_BASE + 4 * 2) == EVENT_UNITS * top

    # Performance counts from the three reporting units
    await apb.write(PERF_BASE + 8, 0)
    value = 0
    for unit in range(PERF_UNITS):
        value |= events({2: unit + 1}, unit=unit, per_unit=PERF_COUNTERS)
    await pulse(dut, dut.perf_event, value)
    assert await apb.read(PERF_BASE + 8) == 6


async def write_in_event_cycle(dut, address, port, value):
    """One APB write whose access phase meets the given event counts on port."""
    await FallingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = address
    dut.pwdata.value = 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    port.value = value
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    port.value = 0


@cocotb.test()
async def counter_clear_meets_event(dut):
    """A counter cleared in the cycle of its events reads their number, for error and performance counters."""
    apb = await setup(dut)
    for _ in range(3):
        await pulse(dut, dut.err_event, event_bits(1 << 4))
        await pulse(dut, dut.perf_event, event_bits(0b11110, PERF_COUNTERS))
    await write_in_event_cycle(dut, COUNTER_BASE + 4 * 4, dut.err_event, events({4: 2}))
    assert await apb.read(COUNTER_BASE + 4 * 4) == 2, "error counter written in an event cycle"
    for index in range(1, PERF_COUNTERS):
        await write_in_event_cycle(dut, PERF_BASE + 4 * index, dut.perf_event,
                                   events({index: index}, per_unit=PERF_COUNTERS))
        assert await apb.read(PERF_BASE + 4 * index) == index, f"performance counter {index} written in an event cycle"


@cocotb.test()
async def access_across_one_cycle_reset(dut):
    """A read set up at a one-cycle reset waits for pready, reads the reset value, and traffic goes on."""
    apb = await setup(dut)
    await apb.write(CTRL, 1)
    await apb.write(IRQ_ENABLE, 0x3)
    assert await apb.read(CTRL) == 1

    # The reset edge samples the setup phase
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = CTRL
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.penable.value = 1
    assert int(dut.pready.value) == 0, "pready must be low after the reset edge"
    await FallingEdge(dut.clk)
    assert int(dut.pready.value) == 1, "pready must be high in the first cycle after reset"
    assert int(dut.prdata.value) == 0 and int(dut.pslverr.value) == 0, "CTRL must read its reset value"
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0

    for offset, mask in RW_FIELDS.items():
        assert await apb.read(offset) == 0, f"offset {offset:#05x} must read its reset value"
        await apb.write(offset, MASK32)
        assert await apb.read(offset) == mask
    assert await apb.read(ID) == BLOCK_ID
