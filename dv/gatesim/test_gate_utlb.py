"""The micro-TLB's bench on its netlist, with the X watch."""
import test_utlb

from gate_watch import watched_tests

globals().update(watched_tests(test_utlb, __name__))
