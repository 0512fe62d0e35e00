"""The descriptor cache's bench on its netlist, with the X watch."""
from types import SimpleNamespace

import test_dsc

from gate_watch import IdleUnknown, watched_tests


class NetBits:
    """A flop vector of the RTL, read from the netlist's one-bit nets of the same name."""

    def __init__(self, scope, name):
        self.name = name
        self.handles = []
        while True:
            try:
                self.handles.append(scope[f"\\{name}[{len(self.handles)}] "])
            except KeyError:
                break
        if not self.handles:
            raise AssertionError(f"the netlist has no nets {name}[*]")

    def __len__(self):
        return len(self.handles)

    @property
    def value(self):
        word = 0
        for index, handle in enumerate(self.handles):
            bit = str(handle.value)
            if bit not in "01":
                raise ValueError(f"{self.name}[{index}] is {bit}")
            word |= int(bit) << index
        return word


class Missing:
    """What the netlist does not keep, such as RAM arrays and flops split by synthesis."""

    def __init__(self, name):
        self.name = name

    def __getattr__(self, attribute):
        raise AttributeError(f"{self.name}.{attribute} is not kept in the netlist")


class Meta(Missing):
    def __init__(self, scope):
        super().__init__("u_unit.u_meta")
        self.desc_lost = NetBits(scope, "u_unit.u_meta.desc_lost")
        self.samp_lost = NetBits(scope, "u_unit.u_meta.samp_lost")
        self.desc_valid_q = NetBits(scope, "u_unit.u_meta.desc_valid_q")


class GateView:
    """The bench top as test_dsc sees it, with the internal flops it reads mapped onto the netlist."""

    def __init__(self, dut):
        self._dut = dut
        unit = SimpleNamespace(u_meta=Meta(dut.u_dsc))
        for ram in ("u_desc_ram", "u_level_ram", "u_samp_ram"):
            setattr(unit, ram, Missing(f"u_unit.{ram}"))
        self.u_dsc = SimpleNamespace(u_unit=unit)

    def __getattr__(self, name):
        return getattr(self._dut, name)


def idle_unknown(dut):
    return IdleUnknown(GateView(dut), {
        "in_valid": ["in_data"],
        "r_valid": ["r_id", "r_data", "r_resp", "r_last"],
        "pf_valid": ["pf_desc_index", "pf_samp_index"],
        "unpin_valid": ["unpin_desc_entry", "unpin_samp_entry"],
        "border_error_valid": ["border_error_record", "border_error_desc_entry", "border_error_samp_entry",
                               "border_error_id"],
    })


globals().update(watched_tests(test_dsc, __name__, GateView))
globals().update(watched_tests(test_dsc, __name__, idle_unknown, "_idle_x"))
