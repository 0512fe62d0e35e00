"""Data-store corruption that keeps every flip made to one RAM word in one time step."""
from cocotb.utils import get_sim_time

from .coverage import inject_hook
from .inject import WORD_BITS, DataStore, handle_int, store_word


class StepWrites:
    """The values written to RAM words in the current time step.

    cocotb holds a write back until the end of the time step and keeps only the last
    write per handle, while a read still returns the old value. Two read-modify-write
    flips of one word in one step (word 0 and word 1 of a bank row, or taking one
    error out and putting another in) would then keep only the second, so every flip
    starts from the value written earlier in the same step.
    """

    def __init__(self):
        self.step = None
        self.values = {}

    def value(self, handle):
        now = get_sim_time("step")
        if now != self.step:
            self.step, self.values = now, {}
        if id(handle) in self.values:
            return self.values[id(handle)][1]
        return handle_int(handle)

    def flip(self, handle, bits, kind=None):
        if kind is not None:
            inject_hook(kind)
        old = self.value(handle)
        if old is None:
            old = 0
        new = old ^ sum(1 << bit for bit in bits)
        handle.value = new
        # the handle is kept with its value so that its id stays unique for the step
        self.values[id(handle)] = (handle, new)
        return old


STEP_WRITES = StepWrites()


class StepDataStore(DataStore):
    """DataStore whose corruptions of one word in one time step all take effect."""

    def corrupt(self, bank, slot, word, bits):
        STEP_WRITES.flip(
            store_word(self.dut, bank, slot),
            [WORD_BITS * word + bit for bit in bits],
            "data_sbe" if len(bits) == 1 else "data_dbe",
        )

    def word_value(self, bank, slot):
        return STEP_WRITES.value(store_word(self.dut, bank, slot))
