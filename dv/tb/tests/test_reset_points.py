"""One-cycle resets placed at chosen edges around port events, each followed by bring-up and checked traffic."""
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from model.sample import SAMPLE, SAMPLE_LOD
from model.texture import BC1, BC7, MIP_LINEAR, RGBA8, RGBA16F, VIEW_2D_ARRAY, VIEW_CUBE, Descriptor, Sampler
from model.texture import element_address
from model.tmu import BUS_ERROR, DESC_ERROR, FAULT_LINE_BUS, FAULT_XLATE, XLATE_FAULT, Record
from tmu_env.env import (
    ID_VALUE,
    REFETCH_ARID,
    REG_COUNTER_IRQ_ENABLE,
    REG_CTRL,
    REG_DESC_BASE_HI,
    REG_DESC_BASE_LO,
    REG_DESC_COUNT,
    REG_FAULTQ_HEAD0,
    REG_FAULTQ_POP,
    REG_FAULTQ_STATUS,
    REG_ID,
    REG_INVALIDATE,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_PERF_HITS,
    REG_PERF_MISSES,
    REG_PERF_QUADS,
    REG_PERF_RBEATS,
    REG_SAMP_BASE_HI,
    REG_SAMP_BASE_LO,
    REG_SAMP_COUNT,
    REG_STATUS,
    park_info,
    start_env,
)
from tmu_env.error_counts import check_error_counters
from tmu_env.inject import ALL_WORDS, DataStore, Line
from tmu_env.memory import RESP_DECERR, RESP_OKAY, RESP_SLVERR
from tmu_env.registers import CNT_BUS_ERROR, CNT_DESC_ERROR, CNT_XLATE_FAULT
from tmu_env.stimulus import fill_bptc, random_quad, warp

PARK_REPLAY = 1
PARK_CANCEL = 2
INV_TEXEL_CACHE = 1
INV_DESC_CACHE = 2
INV_TLB = 4
INV_ALL = 7
IRQ_ALL = 3
COUNTERS_ALL = 0x3FFF
TABLE_ARID_FIRST = 0xC0

# Descriptor table
GOOD = 0
BLOCK = 1
CUBE = 2
ARRAY = 3
ERRORS = 4
FAULTS = 5
INVALID_DESC = 6
# one 64-byte block of two descriptors, fetched with SLVERR
BUS_ERROR_DESCS = (8, 9)
DESC_COUNT = 10

# Sampler table
BILINEAR = 0
ANISO = 1
NEAREST = 2
INVALID_SAMP = 3
# one 64-byte block of four samplers, fetched with DECERR
BUS_ERROR_SAMPS = (4, 5, 6, 7)
SAMP_COUNT = 8

# Texels of the error texture whose lines end in SLVERR or DECERR, on separate lines
ERROR_TEXELS = ((4, 4), (20, 12), (36, 20), (52, 28), (4, 44), (20, 52), (36, 60), (52, 36))
# Rows of the fault texture that stay mapped, and rows whose pages are unmapped
MAPPED_ROWS = (1, 5, 9, 13)
FAULT_ROWS = (48, 52, 56, 63)

# Memory, MMU and shader behaviour, drawn once per run
SETTINGS = dict(
    latency=(10, 40, 120),
    jitter=(0, 60),
    interleave=(True, False),
    arready_chance=(0.5, 1.0),
    walk_latency=(10, 40),
    walk_jitter=(0, 30),
    mmu_ready_chance=(0.5, 1.0),
    pause_chance=(0.0, 0.2),
    credit_chance=(0.3, 1.0),
)


# Shares of the traffic before a reset, and the shares that make rare events common
MIXED = dict(aniso=0.3, bilinear=0.15, cube=0.12, block=0.12, array=0.1, error=0.08, fault=0.08, desc=0.05)
MORE_ERRORS = dict(MIXED, error=0.4)
MORE_FAULTS = dict(MIXED, fault=0.4)
MORE_TABLE_ERRORS = dict(MIXED, desc=0.4)


# Events, as the port values that the coming rising edge samples


def ar_taken(dut):
    return dut.m_axi_arvalid.value == 1 and dut.m_axi_arready.value == 1


def r_beat(dut, first_id, last_id):
    return (dut.m_axi_rvalid.value == 1 and dut.m_axi_rready.value == 1
            and first_id <= int(dut.m_axi_rid.value) <= last_id)


def line_beat(dut):
    return r_beat(dut, 0, REFETCH_ARID - 1)


def refetch_beat(dut):
    return r_beat(dut, REFETCH_ARID, REFETCH_ARID)


def table_beat(dut):
    return r_beat(dut, TABLE_ARID_FIRST, 0xFF)


def failing(dut):
    return int(dut.m_axi_rresp.value) >= RESP_SLVERR


def walk_response(dut):
    return dut.mmu_rsp_valid.value == 1 and dut.mmu_rsp_ready.value == 1


EVENTS = {
    "ar": ar_taken,
    "fill_first_beat": lambda dut: line_beat(dut) and dut.m_axi_rlast.value == 0,
    "fill_last_beat": lambda dut: line_beat(dut) and dut.m_axi_rlast.value == 1,
    "error_beat": lambda dut: line_beat(dut) and failing(dut),
    "error_last_beat": lambda dut: line_beat(dut) and failing(dut) and dut.m_axi_rlast.value == 1,
    "refetch_ar": lambda dut: ar_taken(dut) and int(dut.m_axi_arid.value) == REFETCH_ARID,
    "refetch_first_beat": lambda dut: refetch_beat(dut) and dut.m_axi_rlast.value == 0,
    "refetch_last_beat": lambda dut: refetch_beat(dut) and dut.m_axi_rlast.value == 1,
    "table_beat": table_beat,
    "table_error_beat": lambda dut: table_beat(dut) and failing(dut),
    "walk_request": lambda dut: dut.mmu_req_valid.value == 1 and dut.mmu_req_ready.value == 1,
    "walk_response": lambda dut: walk_response(dut) and int(dut.mmu_rsp_fault.value) == 0,
    "walk_fault": lambda dut: walk_response(dut) and int(dut.mmu_rsp_fault.value) != 0,
    "result_credit": lambda dut: dut.res_credit.value == 1,
    "request_beat": lambda dut: dut.req_valid.value == 1,
    "request_beat_0": lambda dut: dut.req_valid.value == 1 and int(dut.req_beat.value) == 0,
    "result_beat": lambda dut: dut.res_valid.value == 1,
    "result_beat_7": lambda dut: dut.res_valid.value == 1 and int(dut.res_beat.value) == 7,
    "request_credit": lambda dut: dut.req_credit.value == 1,
}
EVENT_TRAFFIC = dict(error_beat=MORE_ERRORS, error_last_beat=MORE_ERRORS, walk_fault=MORE_FAULTS,
                     table_error_beat=MORE_TABLE_ERRORS)


class World:
    """Textures, samplers and traffic of one run, and the checks that follow every reset."""

    def __init__(self, env, seed):
        self.env = env
        self.dut = env.dut
        self.rng = random.Random(seed)
        self.next_warp_id = 0
        self.stopping = False
        self.serving = False
        self.sent = []
        self.walk_faults = []
        self.parked = []
        self.commanded = set()
        self.replay_next = True
        env.mmu.listeners.append(lambda walk, fault: fault and self.walk_faults.append(env.clock.now))

    async def build(self):
        env, rng = self.env, self.rng
        layout = env.layout
        self.textures = [
            Descriptor(fmt=RGBA8, width=256, height=256, levels=9),
            Descriptor(fmt=BC7, srgb=1, width=64, height=64, levels=7),
            Descriptor(fmt=RGBA16F, view=VIEW_CUBE, width=16, height=16, layers=6, levels=5),
            Descriptor(fmt=BC1, view=VIEW_2D_ARRAY, width=64, height=32, layers=3, levels=4),
            Descriptor(fmt=RGBA8, width=64, height=64),
            Descriptor(fmt=RGBA8, width=64, height=64),
        ]
        for desc in self.textures:
            layout.place_texture(desc)
        fill_bptc(env, self.textures[BLOCK], rng)
        good = self.textures[GOOD]
        self.textures += [Descriptor(fmt=RGBA8, width=8, height=8, valid=0, base=good.base)] + [good] * 3
        env.memory.add_error(layout.desc_base + 32 * BUS_ERROR_DESCS[0], 64, RESP_SLVERR)
        for index, desc in enumerate(self.textures):
            layout.write_descriptor(index, desc)
        self.samplers = [
            Sampler(mag_linear=1, min_linear=1),
            Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, max_aniso=16),
            Sampler(),
            Sampler(max_aniso=0),
        ] + [Sampler(mag_linear=1)] * len(BUS_ERROR_SAMPS)
        for index, samp in enumerate(self.samplers):
            layout.write_sampler(index, samp)
        env.memory.add_error(layout.samp_base + 16 * BUS_ERROR_SAMPS[0], 64, RESP_DECERR)

        errors = self.textures[ERRORS]
        for number, (x, y) in enumerate(ERROR_TEXELS):
            va, _ = element_address(errors, 0, 0, x, y)
            env.memory.add_error(env.mmu.translate(va & ~0x7F), 128, (RESP_SLVERR, RESP_DECERR)[number % 2])

        # the pages of the fault texture from row 32 on, less the one shared with row 31
        faults = self.textures[FAULTS]
        first = (faults.base + 8192 + 4095) >> 12
        last = (faults.base + 16384 - 1) >> 12
        self.fault_pages = {vpn: env.mmu.pages.pop(vpn) for vpn in range(first, last + 1)}
        for x in (0, 63):
            for row in FAULT_ROWS:
                assert env.mmu.translate(element_address(faults, 0, 0, x, row)[0]) is None, f"texel ({x}, {row}) mapped"
            for row in MAPPED_ROWS:
                assert env.mmu.translate(element_address(faults, 0, 0, x, row)[0]) is not None, f"texel ({x}, {row})"
        await self.bring_up()

    # Quads

    def quad(self, shares):
        rng = self.rng
        roll = rng.random()
        for kind, share in shares.items():
            if roll < share:
                break
            roll -= share
        else:
            kind = "bilinear"
        return getattr(self, f"{kind}_quad")()

    def aniso_quad(self):
        quad = random_quad(self.rng, SAMPLE, scale_log2=(-8.0, -1.0), anisotropy_log2=(0.0, 4.0), span=(-0.5, 1.5))
        return dict(quad, desc=GOOD, samp=ANISO)

    def bilinear_quad(self):
        quad = random_quad(self.rng, SAMPLE_LOD, scale_log2=(-8.0, -4.0), anisotropy_log2=(0.0, 0.0), lod=(0.0, 6.0))
        return dict(quad, desc=GOOD, samp=BILINEAR)

    def cube_quad(self):
        rng = self.rng
        quad = random_quad(rng, SAMPLE, scale_log2=(-6.0, -2.0), anisotropy_log2=(0.0, 2.0), span=(-1.0, 1.0))
        quad["r"] = [rng.choice([-1, 1]) * rng.uniform(0.2, 1.2)] * 4
        return dict(quad, desc=CUBE, samp=rng.choice([BILINEAR, ANISO]))

    def block_quad(self):
        quad = random_quad(self.rng, SAMPLE, scale_log2=(-7.0, -2.0), anisotropy_log2=(0.0, 3.0))
        return dict(quad, desc=BLOCK, samp=self.rng.choice([BILINEAR, ANISO]))

    def array_quad(self):
        quad = random_quad(self.rng, SAMPLE_LOD, scale_log2=(-6.0, -3.0), layers=3, lod=(0.0, 4.0))
        return dict(quad, desc=ARRAY, samp=BILINEAR)

    def texel(self, index, x, y):
        desc = self.textures[index]
        return dict(op=SAMPLE_LOD, desc=index, samp=NEAREST, s=[(x + 0.5) / desc.width] * 4,
                    t=[(y + 0.5) / desc.height] * 4)

    def error_quad(self):
        return self.texel(ERRORS, *self.rng.choice(ERROR_TEXELS))

    def fault_quad(self):
        return self.texel(FAULTS, self.rng.randrange(64), self.rng.choice(FAULT_ROWS))

    def mapped_fault_texture_quad(self):
        return self.texel(FAULTS, self.rng.randrange(64), self.rng.choice(MAPPED_ROWS))

    def desc_quad(self):
        """A quad that the descriptor cache rejects, by op, index, validation or fetch."""
        rng = self.rng
        quad = self.bilinear_quad()
        kind = rng.randrange(6)
        if kind == 0:
            return dict(quad, op=rng.randint(4, 15))
        if kind == 1:
            return dict(quad, desc=rng.choice([DESC_COUNT, DESC_COUNT + 9]))
        if kind == 2:
            return dict(quad, samp=SAMP_COUNT + rng.randrange(4))
        if kind == 3:
            return dict(quad, desc=rng.choice((INVALID_DESC,) + BUS_ERROR_DESCS))
        return dict(quad, samp=rng.choice((INVALID_SAMP,) + BUS_ERROR_SAMPS))

    def warp_id(self):
        self.next_warp_id = (self.next_warp_id + 1) % 64
        return self.next_warp_id

    def send(self, quads):
        beats = warp(self.warp_id(), quads)
        self.sent.append(quads)
        self.env.send_warp(beats)

    async def feed(self, shares=MIXED, ahead=3):
        """Warps of mixed quads until stopped."""
        env = self.env
        self.stopping = False
        while not self.stopping:
            if len(env.driver.queue) + env.driver.pending < ahead:
                self.send([self.quad(shares) for _ in range(8)])
            await RisingEdge(self.dut.clk)

    # Resets

    async def reset(self, cycles=1, after=0):
        """rst_n low for cycles edges, from the edge that comes after edges more."""
        if after:
            await ClockCycles(self.dut.clk, after)
        self.stopping = True
        await self.env.reset(cycles=cycles)
        self.mark()

    def mark(self):
        env = self.env
        self.epoch = dict(
            cycle=env.clock.now,
            completed=len(env.memory.completed),
            r_beats=env.memory.r_beats,
            results=len(env.monitor.results),
            records=len(env.scoreboard.records),
            desc_errors=env.scoreboard.by_status[DESC_ERROR],
            walk_faults=len(self.walk_faults),
        )
        self.parked = []
        self.commanded = set()

    async def reset_on(self, event, offset=0, skip=0, limit=20000):
        """Resets so that rst_n is low at the edge that samples the event, or offset edges after it.

        Returns that edge, or None when the event did not come within limit cycles.
        """
        dut = self.dut
        check = EVENTS[event]
        seen = 0
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if dut.rst_n.value == 1 and check(dut):
                if seen == skip:
                    break
                seen += 1
        else:
            return None
        edge = self.env.clock.now + 1 + offset
        # the feeder stops now, so no warp is queued for the cycles after the reset
        self.stopping = True
        for _ in range(offset):
            await FallingEdge(dut.clk)
        await self.reset()
        return edge

    async def reset_at_event(self, event, offset, skip=0, shares=None):
        """Mixed traffic until the event, a one-cycle reset at it, then the checks after reset."""
        if event in ("table_beat", "table_error_beat"):
            await self.env.invalidate(INV_DESC_CACHE)
        if event.startswith("refetch"):
            await self.start_refetch()
        feeder = cocotb.start_soon(self.feed(shares or EVENT_TRAFFIC.get(event, MIXED)))
        edge = await self.reset_on(event, offset, skip)
        feeder.kill()
        assert edge is not None, f"no {event} event (occurrence {skip + 1}) in 20,000 cycles"
        self.dut._log.info(f"one-cycle reset at edge {edge}, {offset} after {event} {skip + 1}")
        await self.after_reset()

    async def start_refetch(self):
        """A double-bit error in every copy of a resident line, then a quad that reads the line again."""
        env, rng = self.env, self.rng
        quad = self.texel(GOOD, rng.randrange(256), rng.randrange(256))
        beats = warp(self.warp_id(), [quad])
        env.send_warp(beats)
        for _ in range(5000):
            await RisingEdge(self.dut.clk)
            if getattr(beats[0], "result", None) is not None:
                break
        else:
            raise AssertionError("the quad that loads the line never returned")
        line = Line(env, beats[0])
        assert DataStore(self.dut).corrupt_line(line.data, [3, 40], **ALL_WORDS), "the line is not in the data store"
        self.send([quad])

    async def reset_during_invalidate(self, bits, delay):
        """A one-cycle reset delay cycles after an INVALIDATE write in traffic."""
        feeder = cocotb.start_soon(self.feed())
        await ClockCycles(self.dut.clk, self.rng.randint(100, 600))
        await self.env.write(REG_INVALIDATE, bits)
        await ClockCycles(self.dut.clk, delay)
        await self.reset()
        feeder.kill()
        self.dut._log.info(f"one-cycle reset {delay} cycles after INVALIDATE {bits:#x}")
        await self.after_reset()

    # Checks after a reset

    async def after_reset(self, expected=None):
        """Reset values, bring-up, checked traffic, then records and counters against what the ports showed."""
        from test_smoke import check_credit_window

        await self.check_reset_values(expected or {})
        check_credit_window(self.env.credit_edges)
        await self.bring_up()
        await self.check_traffic()

    async def check_reset_values(self, expected):
        env = self.env
        assert self.dut.irq.value == 0, "irq after reset"
        # an INVALIDATE write that waited for the end of reset runs from the reset state
        if expected.pop(REG_INVALIDATE, 0):
            await self.wait_for(REG_INVALIDATE, INV_ALL, clear=True)
        values = {
            REG_CTRL: 0,
            REG_STATUS: 1,
            REG_DESC_BASE_LO: 0,
            REG_DESC_BASE_HI: 0,
            REG_DESC_COUNT: 0,
            REG_SAMP_BASE_LO: 0,
            REG_SAMP_BASE_HI: 0,
            REG_SAMP_COUNT: 0,
            REG_INVALIDATE: 0,
            REG_IRQ_STATUS: 0,
            REG_IRQ_ENABLE: 0,
            REG_FAULTQ_STATUS: 0,
            REG_FAULTQ_HEAD0: 0,
            REG_PARK_VALID: 0,
            park_info(0): 0,
            REG_COUNTER_IRQ_ENABLE: 0,
            REG_PERF_QUADS: 0,
            REG_PERF_HITS: 0,
            REG_PERF_MISSES: 0,
            REG_PERF_RBEATS: 0,
        }
        values.update(expected)
        wrong = {}
        for address, value in values.items():
            seen = await env.read(address)
            if seen != value:
                wrong[f"{address:#05x}"] = (hex(seen), hex(value))
        assert not wrong, f"registers after reset (read, expected): {wrong}"
        await check_error_counters(env, {}, "after reset:")

    async def bring_up(self):
        """Tables, counts and every interrupt source, so that irq is in use when the next reset comes."""
        env = self.env
        await env.start_tables()
        await env.set_counts(DESC_COUNT, SAMP_COUNT)
        await env.write(REG_IRQ_ENABLE, IRQ_ALL)
        await env.write(REG_COUNTER_IRQ_ENABLE, COUNTERS_ALL)

    async def check_traffic(self):
        """The lines of the last warps before the reset, errors, a parked warp and new quads, all checked."""
        env = self.env
        again = self.sent[-3:]
        self.sent = []
        for quads in again:
            self.send([self.mapped_fault_texture_quad() if quad["desc"] == FAULTS else quad for quad in quads])
        quads = [self.error_quad(), self.error_quad(), self.desc_quad(), self.block_quad()]
        self.send(quads + [self.cube_quad() for _ in range(4)])
        fault_warp = self.warp_id()
        fault_beats = [self.mapped_fault_texture_quad() for _ in range(8)]
        fault_beats[2] = self.fault_quad()
        env.send_warp(warp(fault_warp, fault_beats))
        for _ in range(2):
            self.send([self.quad(dict(MIXED, fault=0.0)) for _ in range(8)])

        self.serving = True
        service = cocotb.start_soon(self.service())
        await env.wait_done(100000)
        self.serving = False
        await service
        env.check()
        for _ in range(20000):
            if not env.memory.pending:
                break
            await RisingEdge(self.dut.clk)
        env.check()
        assert [park["record"].warp_id for park in self.parked] == [fault_warp], (
            f"warp {fault_warp} parked on its beat 2 fault, parks {self.parked}")

        records = await env.drain_faults()
        self.compare_records(records)
        status = await env.read(REG_STATUS)
        assert status == 1, f"STATUS {status:#x} with the fault queue drained, expected IDLE alone"
        await self.check_counters()
        if self.fault_pages_mapped():
            for vpn in self.fault_pages:
                env.mmu.pages.pop(vpn)
            await env.invalidate(INV_TLB | INV_TEXEL_CACHE, limit=20000)

    def fault_pages_mapped(self):
        return any(vpn in self.env.mmu.pages for vpn in self.fault_pages)

    async def service(self):
        """Replays or cancels every parked warp, in turn."""
        env = self.env
        while self.serving:
            await ClockCycles(self.dut.clk, 50)
            valid = await env.read(REG_PARK_VALID)
            for slot in range(16):
                if valid >> slot & 1:
                    await self.handle_park(slot)

    async def handle_park(self, slot):
        env = self.env
        info = await env.read(park_info(slot))
        address = await env.read_park_address(slot)
        if (slot, info, address) in self.commanded:
            return
        warp_id, resume = (info >> 5) & 0x3F, (info >> 11) & 7
        env.scoreboard._take_sent()
        beat = next((b for b in env.scoreboard.queues[warp_id] if b.beat == resume), None)
        assert beat is not None, f"park slot {slot} holds warp {warp_id} beat {resume}, which has no result due"
        prediction = env.model.predict(beat)
        assert prediction.status == XLATE_FAULT, f"park slot {slot}: warp {warp_id} beat {resume} predicted {prediction}"
        candidates = prediction.record.candidates or (prediction.record.address,)
        assert address in candidates, f"PARK_ADDR {address:#x} of slot {slot}, expected one of {candidates}"
        record = Record(FAULT_XLATE, XLATE_FAULT, resume, warp_id, address, beat.desc_index, parked=True)
        self.parked.append(dict(slot=slot, record=record))
        if self.replay_next:
            env.mmu.pages.update(self.fault_pages)
            command = PARK_REPLAY
        else:
            env.scoreboard.cancel(warp_id, resume)
            command = PARK_CANCEL
        self.replay_next = not self.replay_next
        self.commanded.add((slot, info, address))
        await env.write(REG_PARK_CMD, slot | (command << 4))

    def compare_records(self, records):
        """Records of one unit in the order that unit made them, units in any order."""
        env, epoch = self.env, self.epoch
        expected = [entry.record for entry in env.scoreboard.records[epoch["records"]:]]
        for _, arid, addr, resp in env.memory.completed[epoch["completed"]:]:
            if resp != RESP_OKAY and arid <= REFETCH_ARID:
                expected.append(Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, env.line_va(addr), 0))
        expected += [park["record"] for park in self.parked]

        def unit(record):
            return "parked" if record.parked else record.type

        for name in sorted({unit(r) for r in records} | {unit(r) for r in expected}, key=str):
            seen = [r for r in records if unit(r) == name]
            want = [r for r in expected if unit(r) == name]
            env.compare_records(seen, want)

    async def check_counters(self):
        env, epoch = self.env, self.epoch
        failed = sum(1 for _, _, _, resp in env.memory.completed[epoch["completed"]:] if resp != RESP_OKAY)
        expected = {
            CNT_BUS_ERROR: failed,
            CNT_XLATE_FAULT: len(self.walk_faults) - epoch["walk_faults"],
            CNT_DESC_ERROR: env.scoreboard.by_status[DESC_ERROR] - epoch["desc_errors"],
        }
        await check_error_counters(env, {n: v for n, v in expected.items() if v}, "after the checked traffic:")
        quads = await env.read(REG_PERF_QUADS)
        rbeats = await env.read(REG_PERF_RBEATS)
        results = len(env.monitor.results) - epoch["results"]
        beats = env.memory.r_beats - epoch["r_beats"]
        assert (quads, rbeats) == (results, beats), (
            f"PERF_QUADS {quads} and PERF_RBEATS {rbeats}, with {results} results and {beats} R beats since the reset")

    # Register accesses

    async def access_with_reset(self, address, write, value, offset):
        """One APB access with rst_n low at its setup edge (-1), its access edge (0) or offset edges after it."""
        resets = []
        phase_of_reset = {-1: "setup", 0: "access"}.get(offset)

        def on_phase(phase):
            if phase == phase_of_reset:
                resets.append(cocotb.start_soon(self.reset()))

        async with self.env.apb_lock:
            data, error = await self.env.access(address, write, value, on_phase)
            if offset >= 1:
                resets.append(cocotb.start_soon(self.reset(after=offset - 1)))
        await resets[0]
        return data, error

    async def wait_for(self, address, mask, clear=False, limit=20000):
        """Reads the register until a bit of mask is set, or until every bit of mask is clear."""
        for _ in range(limit // 20):
            value = await self.env.read(address)
            if bool(value & mask) != clear:
                return value
            await ClockCycles(self.dut.clk, 20)
        raise AssertionError(f"register {address:#05x} reads {value:#x} after {limit} cycles")

    async def reset_at_access(self, kind, offset):
        """Traffic, then one access of the given kind with a one-cycle reset placed against it."""
        env, dut = self.env, self.dut
        feeder = cocotb.start_soon(self.feed(MORE_FAULTS if kind.startswith("park") else MIXED))
        expected = {}
        address, write, value = REG_ID, False, 0
        if kind == "ctrl_on":
            await env.write(REG_CTRL, 0)
            await ClockCycles(dut.clk, 300)
            address, write, value = REG_CTRL, True, 1
            if offset == -1:
                expected[REG_CTRL] = 1
        elif kind == "ctrl_off":
            await ClockCycles(dut.clk, 300)
            address, write, value = REG_CTRL, True, 0
        elif kind == "invalidate":
            await ClockCycles(dut.clk, 300)
            address, write, value = REG_INVALIDATE, True, INV_ALL
            if offset == -1:
                expected[REG_INVALIDATE] = INV_ALL
        elif kind in ("park_replay", "park_cancel"):
            valid = await self.wait_for(REG_PARK_VALID, 0xFFFF)
            slot = (valid & -valid).bit_length() - 1
            command = PARK_REPLAY if kind == "park_replay" else PARK_CANCEL
            address, write, value = REG_PARK_CMD, True, slot | (command << 4)
        elif kind == "pop":
            await self.wait_for(REG_FAULTQ_STATUS, 0x7F)
            address, write, value = REG_FAULTQ_POP, True, 1
        elif kind == "read_quads":
            await ClockCycles(dut.clk, 300)
            address = REG_PERF_QUADS
        else:
            await ClockCycles(dut.clk, 300)
        data, error = await self.access_with_reset(address, write, value, offset)
        feeder.kill()
        dut._log.info(f"one-cycle reset at offset {offset} from the access phase of {kind}")
        assert error == 0, f"PSLVERR on {kind}"
        if kind == "read_id":
            assert data == ID_VALUE, f"ID reads {data:#x}"
        if kind == "read_quads" and offset == -1:
            assert data == 0, f"PERF_QUADS reads {data} in the access that waited for the end of reset"
        await self.after_reset(expected)

    # Resets near the request credits

    async def reset_in_credits(self, credit, offset):
        """A reset after a line fill in busy traffic, then a second one at request credit `credit` of 32."""
        feeder = cocotb.start_soon(self.feed())
        edge = await self.reset_on("fill_last_beat", 1, skip=self.rng.randrange(4))
        feeder.kill()
        assert edge is not None, "no line fill before the first reset"
        second = await self.reset_on("request_credit", offset, skip=credit, limit=100)
        assert second is not None, f"no request credit {credit + 1} after the reset at edge {edge}"
        self.dut._log.info(f"resets at edges {edge} and {second}, {offset} after request credit {credit + 1}")
        await self.after_reset()

    async def double_reset(self, gap, event):
        """Two one-cycle resets gap edges apart, the first just after the event."""
        feeder = cocotb.start_soon(self.feed(EVENT_TRAFFIC.get(event, MIXED)))
        edge = await self.reset_on(event, 1, skip=self.rng.randrange(4))
        feeder.kill()
        assert edge is not None, f"no {event} event before the first reset"
        for _ in range(gap - 2):
            await RisingEdge(self.dut.clk)
        await self.reset()
        self.dut._log.info(f"resets at edges {edge} and {edge + gap}, the first after {event}")
        await self.after_reset()

    async def reset_at_random_edge(self, low, high):
        feeder = cocotb.start_soon(self.feed())
        cycles = self.rng.randint(low, high)
        await ClockCycles(self.dut.clk, cycles)
        await self.reset()
        feeder.kill()
        self.dut._log.info(f"one-cycle reset at edge {self.epoch['cycle'] - 1}, {cycles} cycles into the traffic")
        await self.after_reset()


async def new_world(dut, seed):
    rng = random.Random(seed)
    options = {name: rng.choice(values) for name, values in SETTINGS.items()}
    env = await start_env(dut, seed=seed, buffer_depth=6, watchdog_cycles=20000, **options)
    dut._log.info(f"seed {seed}, {options}")
    world = World(env, seed)
    world.mark()
    await world.build()
    return world


FILL_EVENTS = ("fill_first_beat", "fill_last_beat", "error_beat", "error_last_beat")
MEMORY_EVENTS = ("ar", "refetch_ar", "refetch_first_beat", "refetch_last_beat", "table_beat", "table_error_beat")
PORT_EVENTS = ("walk_request", "walk_response", "walk_fault", "result_credit", "request_beat", "request_beat_0",
               "result_beat", "result_beat_7", "request_credit")
ACCESSES = ("ctrl_on", "ctrl_off", "invalidate", "park_replay", "park_cancel", "pop", "read_id", "read_quads")


async def events(dut, seed, names):
    world = await new_world(dut, seed)
    for event in names:
        for offset in (0, 1):
            skip = 0 if event.startswith("refetch") else world.rng.randrange(6)
            await world.reset_at_event(event, offset, skip=skip)


@cocotb.test()
async def test_reset_at_fill_beats(dut):
    """The first and last R beats of line fills, of good and of failing lines."""
    await events(dut, 61, FILL_EVENTS)


@cocotb.test()
async def test_reset_at_memory_events(dut):
    """AR handshakes, the refetch after a double-bit error, and table fetch beats, good and failing."""
    await events(dut, 62, MEMORY_EVENTS)


@cocotb.test()
async def test_reset_at_port_events(dut):
    """Walk requests and responses, faulting walks, credits, request beats and result beats."""
    await events(dut, 63, PORT_EVENTS)


@cocotb.test()
async def test_reset_at_register_accesses(dut):
    """APB writes of CTRL, INVALIDATE, PARK_CMD and FAULTQ_POP, and reads, reset at the access edge and after it."""
    world = await new_world(dut, 64)
    for kind in ACCESSES:
        for offset in (0, 1):
            await world.reset_at_access(kind, offset)


@cocotb.test()
async def test_reset_at_access_setup(dut):
    """The same accesses with the reset at their setup edge, so that they wait for the end of reset."""
    world = await new_world(dut, 65)
    for kind in ACCESSES:
        await world.reset_at_access(kind, -1)


@cocotb.test()
async def test_reset_during_reset_credits(dut):
    """A second one-cycle reset while the 32 request credits go out, and two resets two and three edges apart."""
    world = await new_world(dut, 66)
    for credit in (0, 1, 9, 31):
        for offset in (0, 1):
            await world.reset_in_credits(credit, offset)
    for gap in (2, 3):
        for event in ("fill_last_beat", "walk_response", "result_beat"):
            await world.double_reset(gap, event)


@cocotb.test()
async def test_reset_at_random_edges(dut):
    """Resets at random edges in mixed traffic."""
    world = await new_world(dut, 67)
    for _ in range(12):
        await world.reset_at_random_edge(20, 1500)
