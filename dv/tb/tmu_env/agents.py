"""pyuvm agents around the pin-level models of the shader, L2, MMU and APB ports."""
from dataclasses import dataclass

from cocotb.triggers import FallingEdge
from cocotbext.apb import Apb4Bus
from pyuvm import ConfigDB, uvm_agent, uvm_analysis_port, uvm_component, uvm_driver, uvm_monitor, uvm_sequencer
from pyuvm import uvm_sequence_item, uvm_subscriber

from .apb import NoisyApbMaster
from .memory import L2Memory
from .mmu import MmuModel
from .shader import ResultMonitor, ShaderDriver


def options(component):
    return ConfigDB().get(component, "", "TMU_OPTIONS")


def dut_of(component):
    return ConfigDB().get(component, "", "DUT")


def clock_of(component):
    return ConfigDB().get(component, "", "CLOCK")


def noise_seed(settings, offset):
    """Seed of one port's idle noise, or None with the noise off."""
    seed = settings["idle_noise"]
    return None if seed is None else seed * 8 + offset


class WarpItem(uvm_sequence_item):
    """Eight request beats of one warp."""

    def __init__(self, name="warp", beats=None, generation=0):
        super().__init__(name)
        self.beats = list(beats or [])
        self.generation = generation

    def __str__(self):
        head = self.beats[0] if self.beats else None
        return f"warp {head.warp_id if head else '-'} ops {[beat.op for beat in self.beats]}"


@dataclass
class ShaderEvent:
    """A request beat accepted by the block, or a warp held for want of a request credit."""

    kind: str
    beat: object
    cycle: int


@dataclass
class CreditEvent:
    """The block's result credit count fell to zero with this result."""

    result: object
    cycle: int


@dataclass
class MemoryEvent:
    """An AR accepted ("ar"), a burst completed ("r") or bursts dropped by a reset ("reset")."""

    kind: str
    burst: object
    cycle: int


@dataclass
class WalkEvent:
    walk: object
    fault: int
    cycle: int


@dataclass
class ApbTransfer:
    address: int
    write: bool
    data: int
    error: int
    cycle: int


# Shader agent


class ShaderSequencer(uvm_sequencer):
    pass


class ShaderUvmDriver(uvm_driver):
    """Hands warps from the sequencer to the pin-level driver, which spends the request credits."""

    def build_phase(self):
        settings = options(self)
        self.bfm = ShaderDriver(
            dut_of(self), clock_of(self), settings["pause_chance"], settings["seed"] + 3, noise_seed(settings, 0)
        )
        self.request_port = uvm_analysis_port("request_port", self)

    def connect_phase(self):
        clock = clock_of(self)
        self.bfm.listeners.append(lambda kind, beat: self.request_port.write(ShaderEvent(kind, beat, clock.now)))

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            self.bfm.take(item.beats, item.generation)
            self.seq_item_port.item_done()


class ShaderUvmMonitor(uvm_monitor):
    """Publishes every result beat, and the moments the block runs out of result credits."""

    def build_phase(self):
        settings = options(self)
        self.bfm = ResultMonitor(
            dut_of(self), clock_of(self), settings["buffer_depth"], settings["credit_chance"], settings["seed"] + 4
        )
        self.ap = uvm_analysis_port("ap", self)
        self.credit_port = uvm_analysis_port("credit_port", self)
        # Subscribers first, so a test's own listener sees a result after the scoreboard has
        self.bfm.listeners.append(self.ap.write)
        clock = clock_of(self)
        self.bfm.credit_listeners.append(lambda result: self.credit_port.write(CreditEvent(result, clock.now)))


class ShaderAgent(uvm_agent):
    def build_phase(self):
        self.driver = ShaderUvmDriver("driver", self)
        self.monitor = ShaderUvmMonitor("monitor", self)
        self.sequencer = ShaderSequencer("sequencer", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)


# Memory side responders


class L2Responder(uvm_component):
    """The L2 read slave on the AXI port, publishing its AR and completed bursts."""

    def build_phase(self):
        settings = options(self)
        self.memory = L2Memory(
            dut_of(self),
            clock_of(self),
            settings["latency"],
            settings["jitter"],
            settings["seed"] + 1,
            settings["interleave"],
            settings["arready_chance"],
            noise_seed(settings, 1),
        )
        self.ap = uvm_analysis_port("ap", self)
        clock = clock_of(self)
        self.memory.listeners.append(lambda kind, burst: self.ap.write(MemoryEvent(kind, burst, clock.now)))


class MmuResponder(uvm_component):
    """The MMU model on the walk port, publishing every walk response."""

    def build_phase(self):
        settings = options(self)
        self.mmu = MmuModel(
            dut_of(self),
            clock_of(self),
            settings["walk_latency"],
            settings["walk_jitter"],
            settings["seed"] + 2,
            settings["mmu_ready_chance"],
            noise_seed(settings, 2),
        )
        self.ap = uvm_analysis_port("ap", self)
        clock = clock_of(self)
        self.mmu.listeners.append(lambda walk, fault: self.ap.write(WalkEvent(walk, fault, clock.now)))


# APB agent


class ApbMonitor(uvm_monitor):
    """Publishes every completed APB transfer, whoever drove it.

    A transfer is taken at the falling edge of its last access cycle, where the
    master samples PREADY and PRDATA too. The slave changes its outputs only after
    a rising edge and every master drives after one, so these are the values that
    the next rising edge completes. The master hands its data back at that falling
    edge, and this coroutine waited on the edge before the master did, so the
    transfer is published before a test can see the data, even as its last act.
    """

    def build_phase(self):
        self.dut = dut_of(self)
        self.clock = clock_of(self)
        self.ap = uvm_analysis_port("ap", self)
        self.transfers = []

    async def run_phase(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if dut.rst_n.value != 1:
                continue
            if dut.psel.value == 1 and dut.penable.value == 1 and dut.pready.value == 1:
                write = dut.pwrite.value == 1
                data = int(dut.pwdata.value) if write else int(dut.prdata.value)
                # stamped with the rising edge that completes it
                transfer = ApbTransfer(int(dut.paddr.value), write, data, int(dut.pslverr.value), self.clock.now + 1)
                self.transfers.append(transfer)
                self.ap.write(transfer)


class ApbAgent(uvm_agent):
    """cocotbext-apb master for register access, and the transfer monitor."""

    def build_phase(self):
        dut = dut_of(self)
        settings = options(self)
        self.master = NoisyApbMaster(
            Apb4Bus.from_entity(dut), dut.clk, noise_seed(settings, 3), seednum=settings["seed"] + 5
        )
        self.master.return_int = True
        self.master.log.setLevel("WARNING")
        self.monitor = ApbMonitor("monitor", self)


# Checking


class ScoreboardComponent(uvm_subscriber):
    """Feeds every result into the scoreboard and publishes each checked beat."""

    def build_phase(self):
        self.scoreboard = None
        self.checked_port = uvm_analysis_port("checked_port", self)

    def write(self, result):
        self.scoreboard.on_result(result)
