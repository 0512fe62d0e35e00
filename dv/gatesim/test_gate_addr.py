"""The addressing unit's bench on its netlist, with the X watch."""
import test_addr

from gate_watch import IdleUnknown, watched_tests


def idle_unknown(dut):
    return IdleUnknown(dut, {"quad_valid": ["quad_data"]})


globals().update(watched_tests(test_addr, __name__))
globals().update(watched_tests(test_addr, __name__, idle_unknown, "_idle_x"))
