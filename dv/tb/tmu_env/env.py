"""Top-level environment: agents, reference model, scoreboard and register access."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.apb import Apb4Bus, ApbMaster

from model.tmu import BUS_ERROR, FAULT_LINE_BUS, Record, Registers, TmuModel

from .clock_reset import CycleCounter, Watchdog, reset, start_clock
from .layout import Layout
from .memory import L2Memory
from .mmu import PAGE_4K, MmuModel
from .scoreboard import EnvMemory, Scoreboard
from .shader import ShaderDriver, ResultMonitor

# Register offsets
REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_DESC_BASE_LO = 0x010
REG_DESC_BASE_HI = 0x014
REG_DESC_COUNT = 0x018
REG_SAMP_BASE_LO = 0x020
REG_SAMP_BASE_HI = 0x024
REG_SAMP_COUNT = 0x028
REG_INVALIDATE = 0x030
REG_IRQ_STATUS = 0x040
REG_IRQ_ENABLE = 0x044
REG_IRQ_CLEAR = 0x048
REG_FAULTQ_STATUS = 0x050
REG_FAULTQ_POP = 0x054
REG_FAULTQ_HEAD0 = 0x058
REG_FAULTQ_HEAD1 = 0x05C
REG_FAULTQ_HEAD2 = 0x060
REG_PARK_CMD = 0x080
REG_PARK_VALID = 0x084
REG_ERR_COUNT = 0x200
REG_COUNTER_IRQ_ENABLE = 0x280
REG_PERF_CYCLES = 0x300
REG_PERF_QUADS = 0x304
REG_PERF_HITS = 0x308
REG_PERF_MISSES = 0x30C
REG_PERF_RBEATS = 0x310

ID_VALUE = 0x41425401

CNT_BUS_ERROR = 8
CNT_XLATE_FAULT = 9
CNT_DESC_ERROR = 10
CNT_FAULTQ_OVERFLOW = 11


def park_info(slot):
    return 0x100 + 16 * slot


def err_count(index):
    return REG_ERR_COUNT + 4 * index


class FaultRecord:
    def __init__(self, head0, head1, head2):
        self.type = head0 & 7
        self.warp_slot = (head0 >> 3) & 0x1F
        self.beat = (head0 >> 8) & 7
        self.warp_id = (head0 >> 11) & 0x3F
        self.status = (head0 >> 17) & 7
        self.park_slot = (head0 >> 20) & 0xF
        self.parked = (head0 >> 24) & 1
        self.reserved = (head0 >> 25) & 0x3F
        self.valid = head0 >> 31
        self.address = head1 | ((head2 & 0xFFFF) << 32)
        self.desc_index = head2 >> 16

    def __repr__(self):
        return (
            f"FaultRecord(type={self.type}, slot={self.warp_slot}, beat={self.beat}, warp={self.warp_id}, "
            f"status={self.status}, parked={self.parked}/{self.park_slot}, address={self.address:#x}, "
            f"desc={self.desc_index}, valid={self.valid})"
        )


class TmuEnv:
    def __init__(
        self,
        dut,
        seed=1,
        latency=20,
        jitter=0,
        interleave=True,
        arready_chance=1.0,
        walk_latency=30,
        walk_jitter=10,
        mmu_ready_chance=1.0,
        pause_chance=0.0,
        buffer_depth=16,
        credit_chance=1.0,
        watchdog_cycles=5000,
    ):
        self.dut = dut
        self.seed = seed
        self.clock = CycleCounter(dut)
        self.memory = L2Memory(dut, self.clock, latency, jitter, seed + 1, interleave, arready_chance)
        self.mmu = MmuModel(dut, self.clock, walk_latency, walk_jitter, seed + 2, mmu_ready_chance)
        self.driver = ShaderDriver(dut, self.clock, pause_chance, seed + 3)
        self.monitor = ResultMonitor(dut, self.clock, buffer_depth, credit_chance, seed + 4)
        self.apb = ApbMaster(Apb4Bus.from_entity(dut), dut.clk, seednum=seed + 5)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")
        self.layout = Layout(self.memory, self.mmu, seed + 6)
        self.regs = Registers(self.layout.desc_base, 0, self.layout.samp_base, 0)
        self.model = TmuModel(EnvMemory(self.memory, self.mmu), self.regs)
        self.watchdog = Watchdog(dut, watchdog_cycles)
        self.watchdog.on_expire = self.dump
        self.scoreboard = Scoreboard(dut, self.driver, self.monitor, self.model, self.watchdog)
        self.credit_edges = []

    async def start(self, enable=True):
        dut = self.dut
        dut.rst_n.value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
            getattr(dut, name).value = 0
        await start_clock(dut)
        await self.reset()
        cocotb.start_soon(self.watchdog.run())
        await self.start_tables(enable)

    async def start_tables(self, enable=True):
        """Table bases and CTRL.ENABLE, as after every reset."""
        await self.write(REG_DESC_BASE_LO, self.regs.desc_base & 0xFFFFFFFF)
        await self.write(REG_DESC_BASE_HI, self.regs.desc_base >> 32)
        await self.write(REG_SAMP_BASE_LO, self.regs.samp_base & 0xFFFFFFFF)
        await self.write(REG_SAMP_BASE_HI, self.regs.samp_base >> 32)
        if enable:
            await self.write(REG_CTRL, 1)

    async def reset(self, cycles=8):
        self.driver.reset()
        self.monitor.reset()
        self.monitor.advertise = 0
        await reset(self.dut, cycles)
        self.credit_edges = []
        cocotb.start_soon(self._credit_window(self.credit_edges))
        self.scoreboard.reset()
        self.driver.credits = 0
        self.monitor.owed = 0
        self.monitor.advertise = self.monitor.buffer_depth

    async def _credit_window(self, edges, length=64):
        # Edge n ends cycle n after reset, the cycle that starts at the first edge with rst_n high
        for edge in range(1, length + 1):
            await RisingEdge(self.dut.clk)
            if self.dut.rst_n.value != 1:
                return
            if self.dut.req_credit.value == 1:
                edges.append(edge)

    # Register access

    async def read(self, address, error=False):
        return await self.apb.read(address, error_expected=error)

    async def write(self, address, value, error=False):
        await self.apb.write(address, value, error_expected=error)

    async def access(self, address, write=False, value=0):
        """One APB access driven here, returning (prdata, pslverr) of its access phase."""
        await self.apb.wait()
        # the APB master deasserts psel on the edge after it reports idle
        await ClockCycles(self.dut.clk, 2)
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = value
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        while True:
            await RisingEdge(dut.clk)
            if dut.pready.value == 1:
                break
        data, error = int(dut.prdata.value), int(dut.pslverr.value)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        return data, error

    async def set_counts(self, descriptors, samplers):
        self.regs.desc_count = descriptors
        self.regs.samp_count = samplers
        await self.write(REG_DESC_COUNT, descriptors)
        await self.write(REG_SAMP_COUNT, samplers)

    async def invalidate(self, bits, limit=5000):
        await self.write(REG_INVALIDATE, bits)
        for _ in range(limit):
            if not (await self.read(REG_INVALIDATE)) & bits:
                return
        raise AssertionError(f"INVALIDATE {bits:#x} still busy after {limit} reads")

    async def read_fault(self):
        head0 = await self.read(REG_FAULTQ_HEAD0)
        head1 = await self.read(REG_FAULTQ_HEAD1)
        head2 = await self.read(REG_FAULTQ_HEAD2)
        return FaultRecord(head0, head1, head2)

    async def pop_fault(self):
        await self.write(REG_FAULTQ_POP, 1)

    async def drain_faults(self):
        records = []
        while True:
            count = (await self.read(REG_FAULTQ_STATUS)) & 0x7F
            if count == 0:
                return records
            records.append(await self.read_fault())
            await self.pop_fault()

    # Traffic

    def send_warp(self, beats):
        self.driver.send_warp(beats)

    async def wait_done(self, limit=200000):
        """Waits until every sent beat has its result, then lets the bus settle."""
        for cycle in range(limit):
            await RisingEdge(self.dut.clk)
            if not self.driver.busy and self.scoreboard.outstanding == 0:
                break
            if cycle and cycle % 20000 == 0:
                self.dut._log.info(f"{self.scoreboard.checked} results so far, {self.scoreboard.outstanding} beats in flight")
            if self.scoreboard.outstanding == 0:
                self.watchdog.kick()
        else:
            self.dump()
            raise AssertionError(f"{self.scoreboard.outstanding} beats still without a result after {limit} cycles")
        await ClockCycles(self.dut.clk, 4)

    def dump(self):
        log = self.dut._log
        log.info(f"{len(self.driver.sent)} beats sent, {len(self.monitor.results)} results")
        log.info(f"{len(self.memory.ar_log)} AR: {[(c, hex(i), hex(a), n) for c, i, a, n in self.memory.ar_log[:12]]}")
        log.info(f"{len(self.mmu.walk_log)} walks: {[(c, i, hex(v)) for c, i, v in self.mmu.walk_log[:12]]}")

    def check(self):
        if self.scoreboard.errors or self.scoreboard.outstanding:
            self.dump()
        self.scoreboard.check()
        assert not self.memory.protocol_errors, self.memory.protocol_errors[:4]
        assert not self.mmu.protocol_errors, self.mmu.protocol_errors[:4]

    def line_va(self, pa):
        """VA of a mapped PA, from the MMU model's page tables."""
        frame = pa >> 12
        for vpn, (ppn, _) in self.mmu.pages.items():
            if ppn == frame:
                return (vpn << 12) | (pa & 0xFFF)
        raise AssertionError(f"PA {pa:#x} is not mapped")

    def fill_records(self):
        """The records of failing line fills: one per fill, in the order the fills completed."""
        return [
            Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, self.line_va(addr), 0)
            for _, _, addr in self.memory.failed_bursts(line_fills=True)
        ]

    def compare_records(self, records, expected=None):
        """Compares fault records read from the queue with the model's, in order."""
        expected = [e.record for e in self.scoreboard.records] if expected is None else expected
        assert len(records) == len(expected), (
            f"{len(records)} fault records, expected {len(expected)}: {records} expected {expected}"
        )
        for seen, want in zip(records, expected):
            assert seen.valid == 1 and seen.reserved == 0, f"record flags {seen}"
            if want.type == 5:
                assert seen.warp_slot == 0, f"fill record with a warp slot {seen}"
            assert seen.type == want.type, f"record type {seen}, expected {want}"
            assert seen.status == want.status, f"record status {seen}, expected {want}"
            assert (seen.warp_id, seen.beat) == (want.warp_id, want.beat), f"record quad {seen}, expected {want}"
            assert seen.desc_index == want.desc_index, f"record descriptor index {seen}, expected {want}"
            assert seen.parked == int(want.parked), f"record parked {seen}, expected {want}"
            allowed = want.candidates or (want.address,)
            assert seen.address in allowed, f"record address {seen}, expected one of {[hex(a) for a in allowed]}"


async def start_env(dut, textures=(), samplers=(), seed=1, page=None, scatter=False, enable=True, **options):
    """An environment after reset with the given textures and samplers in its tables.

    Descriptors whose base is left at zero are placed in fresh mapped memory first.
    """
    env = TmuEnv(dut, seed=seed, **options)
    await env.start(enable)
    for index, desc in enumerate(textures):
        if getattr(desc, "base", 1) == 0:
            env.layout.place_texture(desc, page=PAGE_4K if page is None else page, scatter=scatter)
        env.layout.write_descriptor(index, desc)
    for index, samp in enumerate(samplers):
        env.layout.write_sampler(index, samp)
    await env.set_counts(len(textures), len(samplers))
    return env
