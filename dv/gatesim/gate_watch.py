"""X watch on the control outputs of a netlist under a cocotb test."""
import os

import cocotb
from cocotb.regression import TestGenerator
from cocotb.simtime import get_sim_time
from cocotb.triggers import RisingEdge
from cocotb.types import LogicArray


def control_outputs(default=None):
    """The outputs run_cocotb.py picked from the netlist, or the given list on RTL."""
    names = os.environ.get("GATESIM_CONTROL", "").split()
    if names:
        return names
    if default is None:
        raise AssertionError("GATESIM_CONTROL is not set, so there are no control outputs to watch")
    return list(default)


class XWatch:
    """Fails the test at the first edge that samples an X or Z on a watched output.

    Edges are counted from the last edge that sampled rst_n low. Edge 1 is the
    first with rst_n high, and it samples the outputs of the last reset cycle.
    Only edges with rst_n high are checked. The benches start the clock and
    lower rst_n in the same step at time zero, so the flops may miss the first
    low edge, and the reset cycles are left to the reset check.
    """

    def __init__(self, dut, names, clock="clk", reset="rst_n"):
        missing = [name for name in names if not hasattr(dut, name)]
        if missing:
            raise AssertionError(f"X watch: the bench has no output {', '.join(missing)}")
        self.handles = [(name, getattr(dut, name)) for name in names]
        self.clock = getattr(dut, clock)
        self.reset = getattr(dut, reset)
        self.edges = 0
        self.samples = 0

    def start(self):
        cocotb.start_soon(self.run())
        return self

    async def run(self):
        armed = False
        while True:
            await RisingEdge(self.clock)
            if str(self.reset.value) == "0":
                armed = True
                self.edges = 0
                continue
            if not armed:
                continue
            self.edges += 1
            self.samples += 1
            for name, handle in self.handles:
                bits = str(handle.value)
                if bits.strip("01"):
                    raise AssertionError(
                        f"X watch: {name} is {bits} at edge {self.edges} after reset ({get_sim_time('ns'):.1f} ns)"
                    )

    def check_ran(self):
        """A watch that never saw reset checked nothing, which must not pass."""
        if not self.samples:
            raise AssertionError("X watch: no edge was sampled after reset")


class GatedData:
    """A data input that carries what the bench wrote while its valid is high, and X while it is low."""

    def __init__(self, handle):
        self.handle = handle
        self.stored = 0
        self.valid = 0

    def drive(self):
        self.handle.value = self.stored if self.valid else LogicArray("X" * len(self.handle))

    @property
    def value(self):
        return self.handle.value

    @value.setter
    def value(self, word):
        self.stored = word
        self.drive()


class GatedValid:
    def __init__(self, handle, fields):
        self.handle = handle
        self.fields = fields

    @property
    def value(self):
        return self.handle.value

    @value.setter
    def value(self, bit):
        self.handle.value = bit
        for field in self.fields:
            field.valid = int(bit)
            field.drive()


class IdleUnknown:
    """The bench top with X on the data of every listed input while its valid is low.

    In the block, the stage ahead of a unit does not reset its data, so a unit
    sees X there until the first transfer. groups maps each valid to its data.
    """

    def __init__(self, dut, groups):
        self._dut = dut
        self._ports = {}
        for valid, names in groups.items():
            fields = [GatedData(getattr(dut, name)) for name in names]
            self._ports[valid] = GatedValid(getattr(dut, valid), fields)
            self._ports.update(zip(names, fields))

    def __getattr__(self, name):
        ports = self.__dict__.get("_ports", {})
        if name in ports:
            return ports[name]
        return getattr(self._dut, name)


def watched(test, module, dut_view=None, suffix=""):
    """A copy of a unit bench's test with the X watch running beside it."""

    async def body(dut):
        watch = XWatch(dut, control_outputs()).start()
        await test.func(dut_view(dut) if dut_view else dut)
        watch.check_ran()

    body.__name__ = body.__qualname__ = test.name + suffix
    body.__module__ = module
    body.__doc__ = test.doc
    return cocotb.test(body)


def watched_tests(unit, module, dut_view=None, suffix=""):
    """Every test of a unit bench module, watched, by name."""
    tests = {name: value for name, value in vars(unit).items() if isinstance(value, TestGenerator)}
    if not tests:
        raise AssertionError(f"no tests in {unit.__name__}")
    return {name + suffix: watched(test, module, dut_view, suffix) for name, test in tests.items()}
