"""Top-level environment: a pyuvm test and environment with agents, reference model, scoreboard and coverage."""
import cocotb
from cocotb.triggers import ClockCycles, Lock, RisingEdge
from pyuvm import (
    ConfigDB,
    ObjectionHandler,
    uvm_build_phase,
    uvm_connect_phase,
    uvm_end_of_elaboration_phase,
    uvm_env,
    uvm_factory,
    uvm_root,
    uvm_run_phase,
    uvm_start_of_simulation_phase,
    uvm_test,
)

from model.tmu import BUS_ERROR, FAULT_LINE_BUS, Record, Registers, TmuModel

from . import coverage
from .agents import ApbAgent, L2Responder, MmuResponder, ScoreboardComponent, ShaderAgent
from .clock_reset import CycleCounter, Watchdog, reset, start_clock
from .coverage import CoverageCollector
from .layout import Layout
from .mmu import PAGE_4K
from .shader import WARP_SLOTS
# Tests take the register offsets from here
from .registers import *  # noqa: F401,F403
from .scoreboard import EnvMemory, Scoreboard
from .sequences import QuadSequence, WarpSequence

DEFAULT_OPTIONS = dict(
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
    # a seed turns on random data on every idle input and masked lane
    idle_noise=None,
)


REFETCH_ARID = 0x80


def park_info(slot):
    return 0x100 + 16 * slot


def err_count(index):
    return REG_ERR_COUNT + 4 * index


async def power_up(dut):
    """Reset held and APB idle from time zero, then the clock started."""
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
        getattr(dut, name).value = 0
    await start_clock(dut)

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


class TmuEnv(uvm_env):
    """Agents of the five ports, the reference model, the scoreboard and the coverage collector.

    The children are built depth first in the order below, so the pin-level models start
    their coroutines as clock, L2, MMU, shader driver, result monitor, APB. Coroutines woken
    by one clock edge run in that order, and the tests' cycle counts depend on it.
    """

    def __new__(cls, *args, **options):
        # TmuEnv(dut, seed=..., ...) builds a whole fresh test and returns its environment
        if args and not isinstance(args[0], str):
            return build_test(args[0], **options).env
        return super().__new__(cls)

    def __init__(self, name, parent=None, **options):
        if isinstance(name, str):
            super().__init__(name, parent)

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.options = ConfigDB().get(self, "", "TMU_OPTIONS")
        self.seed = self.options["seed"]
        self.clock = CycleCounter(self.dut)
        ConfigDB().set(self, "*", "CLOCK", self.clock)
        self.l2 = L2Responder("l2", self)
        self.mmu_agent = MmuResponder("mmu", self)
        self.shader = ShaderAgent("shader", self)
        self.apb_agent = ApbAgent("apb", self)
        self.checker = ScoreboardComponent("scoreboard", self)
        self.coverage = CoverageCollector("coverage", self)

    def connect_phase(self):
        dut = self.dut
        self.memory = self.l2.memory
        self.mmu = self.mmu_agent.mmu
        self.driver = self.shader.driver.bfm
        self.monitor = self.shader.monitor.bfm
        self.apb = self.apb_agent.master
        # The APB master hands every waiting reader the responses it finds, so concurrent
        # readers would lose each other's data. Register accesses take turns.
        self.apb_lock = Lock()
        self.layout = Layout(self.memory, self.mmu, self.seed + 6)
        self.regs = Registers(self.layout.desc_base, 0, self.layout.samp_base, 0)
        self.model = TmuModel(EnvMemory(self.memory, self.mmu), self.regs)
        self.watchdog = Watchdog(dut, self.options["watchdog_cycles"])
        self.watchdog.on_expire = self.dump
        self.scoreboard = Scoreboard(dut, self.driver, self.monitor, self.model, self.watchdog, subscribe=False)
        self.checker.scoreboard = self.scoreboard
        self.credit_edges = []

        # Analysis connections
        self.shader.monitor.ap.connect(self.checker.analysis_export)
        self.monitor.listeners.append(self.driver.note_result)
        self.scoreboard.checked_listeners.append(
            lambda beat, result, expected: self.checker.checked_port.write((beat, result, expected))
        )
        self.checker.checked_port.connect(self.coverage.results_export)
        self.shader.driver.request_port.connect(self.coverage.request_export)
        self.shader.monitor.credit_port.connect(self.coverage.credit_export)
        self.l2.ap.connect(self.coverage.memory_export)
        self.mmu_agent.ap.connect(self.coverage.walk_export)
        self.apb_agent.monitor.ap.connect(self.coverage.apb_export)
        self.coverage.outstanding = self.outstanding_by_warp

    def outstanding_by_warp(self):
        self.scoreboard._take_sent()
        return {warp_id: len(queue) for warp_id, queue in self.scoreboard.queues.items() if queue}

    async def start(self, enable=True):
        await power_up(self.dut)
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

    async def reset(self, cycles=8, on_release=None):
        self.coverage.reset_seen()
        self.driver.reset()
        self.monitor.reset()
        self.monitor.advertise = 0
        await reset(self.dut, cycles, on_release)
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
        async with self.apb_lock:
            return await self.apb.read(address, error_expected=error)

    async def write(self, address, value, error=False):
        async with self.apb_lock:
            await self.apb.write(address, value, error_expected=error)

    async def access(self, address, write=False, value=0, on_phase=None):
        """One APB access driven here, returning (prdata, pslverr) of its access phase.

        on_phase, when given, is called with "setup" and then "access" as each phase is driven.
        """
        await self.apb.wait()
        self.apb.hold = True
        # the APB master deasserts psel on the edge after it reports idle
        await ClockCycles(self.dut.clk, 2)
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = value
        if on_phase:
            on_phase("setup")
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        if on_phase:
            on_phase("access")
        while True:
            await RisingEdge(dut.clk)
            if dut.pready.value == 1:
                break
        data, error = int(dut.prdata.value), int(dut.pslverr.value)
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        self.apb.hold = False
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

    async def read_park_address(self, slot):
        return (await self.read(park_info(slot) + 4)) | ((await self.read(park_info(slot) + 8)) << 32)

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
        """Starts a sequence of one warp on the shader sequencer."""
        self.run_sequence(WarpSequence("warp", [beats]))

    def send_quads(self, quads, first_warp_id=0):
        """Starts a sequence that packs beat() keyword dicts into warps."""
        self.run_sequence(QuadSequence("quads", quads, first_warp_id))

    def run_sequence(self, sequence):
        # The driver counts the warps until they reach it, so wait_done sees them as busy
        sequence.generation = self.driver.generation
        self.driver.pending += sequence.warp_count()
        cocotb.start_soon(sequence.start(self.shader.sequencer))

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
        coverage.flush()

    def dump(self):
        log = self.dut._log
        log.info(f"{len(self.driver.sent)} beats sent, {len(self.monitor.results)} results")
        log.info(f"{len(self.memory.ar_log)} AR: {[(c, hex(i), hex(a), n) for c, i, a, n in self.memory.ar_log[:12]]}")
        log.info(f"{len(self.mmu.walk_log)} walks: {[(c, i, hex(v)) for c, i, v in self.mmu.walk_log[:12]]}")

    def check(self):
        coverage.flush()
        if self.scoreboard.errors or self.scoreboard.outstanding:
            self.dump()
        self.scoreboard.check()
        assert not self.memory.protocol_errors, self.memory.protocol_errors[:4]
        assert not self.mmu.protocol_errors, self.mmu.protocol_errors[:4]
        assert not self.driver.protocol_errors, self.driver.protocol_errors[:4]
        assert not self.monitor.protocol_errors, self.monitor.protocol_errors[:4]
        if not self.driver.busy:
            self.check_quiet()

    def check_quiet(self):
        """With every sent beat answered, every warp slot is free and no line or walk is outstanding.

        Every quad waits for its lines, so a fill, refetch or walk can outlast the last
        result only by a fault of the block. A descriptor or sampler prefetch can, and
        finish() waits for those.
        """
        lines = [burst for burst in self.memory.pending if burst.arid <= REFETCH_ARID]
        walks = self.mmu.pending + ([self.mmu.current] if self.mmu.current else [])
        assert not lines, f"{len(lines)} line bursts outstanding with every result back: {lines[:4]}"
        assert not walks, f"{len(walks)} walks outstanding with every result back: {walks[:4]}"
        assert self.driver.credits == WARP_SLOTS, (
            f"the shader holds {self.driver.credits} request credits with every result back, expected {WARP_SLOTS}"
        )

    async def finish(self, limit=20000):
        """Waits until no burst is outstanding, then checks the block idle through STATUS and the ports."""
        for _ in range(limit):
            if not self.memory.pending:
                break
            await RisingEdge(self.dut.clk)
        else:
            raise AssertionError(f"{len(self.memory.pending)} bursts still outstanding after {limit} cycles")
        self.check()
        status = await self.read(REG_STATUS)
        assert status & 0xF == 1, f"STATUS {status:#x} at the end, expected IDLE alone"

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


class TmuTest(uvm_test):
    """Base test: the environment, started by a cocotb test that then drives it."""

    def build_phase(self):
        self.env = TmuEnv.create("env", self)


# Phases up to run, run started in the background; the cocotb test is the run phase's body
STARTING_PHASES = (
    uvm_build_phase,
    uvm_connect_phase,
    uvm_end_of_elaboration_phase,
    uvm_start_of_simulation_phase,
    uvm_run_phase,
)


def build_test(dut, test=TmuTest, **options):
    """A fresh test hierarchy under uvm_root, built, connected and running.

    uvm_root is one object for the whole simulation, so the singletons and the children
    left by an earlier cocotb test are cleared first, as pyuvm's run_test does.
    """
    unknown = set(options) - set(DEFAULT_OPTIONS)
    assert not unknown, f"unknown environment options {sorted(unknown)}"
    coverage.flush()
    uvm_root.clear_singletons()
    uvm_factory().clear_overrides()
    root = uvm_root()
    root.clear_children()
    ObjectionHandler().clear()
    ConfigDB().set(None, "*", "DUT", dut)
    ConfigDB().set(None, "*", "TMU_OPTIONS", dict(DEFAULT_OPTIONS, **options))
    root.uvm_test_top = uvm_factory().create_component_by_type(test, "", "uvm_test_top", root)
    for phase in STARTING_PHASES:
        root.running_phase = phase
        phase.traverse(root.uvm_test_top)
    return root.uvm_test_top


async def start_env(dut, textures=(), samplers=(), seed=1, page=None, scatter=False, enable=True, **options):
    """An environment after reset with the given textures and samplers in its tables.

    Descriptors whose base is left at zero are placed in fresh mapped memory first.
    """
    env = build_test(dut, seed=seed, **options).env
    await env.start(enable)
    for index, desc in enumerate(textures):
        if getattr(desc, "base", 1) == 0:
            env.layout.place_texture(desc, page=PAGE_4K if page is None else page, scatter=scatter)
        env.layout.write_descriptor(index, desc)
    for index, samp in enumerate(samplers):
        env.layout.write_sampler(index, samp)
    await env.set_counts(len(textures), len(samplers))
    return env
