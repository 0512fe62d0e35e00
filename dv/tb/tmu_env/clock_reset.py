"""Clock and synchronous reset."""
import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge

CLOCK_PERIOD_NS = 3.125
# 3,125 ps does not split into two equal whole steps, so the high phase takes the odd picosecond
CLOCK_HIGH_NS = 1.563


async def start_clock(dut):
    # Reset is applied at once, before the clock starts. A deposit would wait for the first
    # edge, which would then run on the random start values of unreset flops.
    dut.rst_n.value = Immediate(0)
    cocotb.start_soon(Clock(dut.clk, CLOCK_PERIOD_NS, unit="ns", period_high=CLOCK_HIGH_NS).start())
    await RisingEdge(dut.clk)


async def reset(dut, cycles=8, on_release=None):
    """on_release runs after the last edge that samples rst_n low, so flops it writes keep their value."""
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, cycles)
    if on_release is not None:
        on_release()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


class CycleCounter:
    """Counts clock edges so that every agent can stamp its events."""

    def __init__(self, dut):
        self.dut = dut
        self.now = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.now += 1


class Watchdog:
    """Fails the test when no result has been seen for too many cycles."""

    def __init__(self, dut, limit):
        self.dut = dut
        self.limit = limit
        self.idle = 0
        self.armed = True
        self.on_expire = None

    def kick(self):
        self.idle = 0

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.armed:
                self.idle += 1
                if self.idle >= self.limit and self.on_expire:
                    self.on_expire()
                assert self.idle < self.limit, f"watchdog: no progress for {self.limit} cycles"
