"""Exact checks of the error counters and of the shader's use of the warp slots."""
import cocotb
from cocotb.triggers import RisingEdge

from .env import err_count

ERR_COUNTERS = 14
COUNTER_NAMES = (
    "DATA_SBE",
    "DATA_DBE",
    "TAG_PARITY",
    "STATE_PARITY",
    "TLB_PARITY",
    "DESC_PARITY",
    "FIFO_DBE",
    "REQ_DBE",
    "BUS_ERROR",
    "XLATE_FAULT",
    "DESC_ERROR",
    "FAULTQ_OVERFLOW",
    "REFETCH",
    "META_ERROR",
)


async def read_error_counters(env):
    return [await env.read(err_count(n)) for n in range(ERR_COUNTERS)]


async def check_error_counters(env, expected, note=""):
    """Reads every error counter and compares it with expected {index: value}, the others with zero.

    Returns the values read, so a test can log them or use one of them further.
    """
    counts = await read_error_counters(env)
    want = [expected.get(n, 0) for n in range(ERR_COUNTERS)]
    wrong = {COUNTER_NAMES[n]: (counts[n], want[n]) for n in range(ERR_COUNTERS) if counts[n] != want[n]}
    seen = {COUNTER_NAMES[n]: value for n, value in enumerate(counts) if value}
    env.dut._log.info(f"{note} error counters {seen}".strip())
    assert not wrong, f"{note} error counters (read, expected) {wrong}".strip()
    return counts


class CreditWatch:
    """Records, from the request port, every cycle in which the shader held a request credit and sent nothing.

    A credit pulse seen at edge P can be spent by a beat 0 taken at edge P + 1 or
    P + 2, depending on the order in which the driver's coroutines run, so a credit
    counts as idle only from edge P + 2 on. A beat of any warp on the port counts as
    busy, because the port takes one beat per cycle and a credit that comes back
    while a warp is being sent must wait for its last beat.
    """

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.unspent = []
        self.idle = []
        self.most_unspent = 0
        self.running = False

    async def run(self):
        self.running = True
        while self.running:
            await RisingEdge(self.dut.clk)
            if self.dut.rst_n.value != 1:
                self.unspent.clear()
                continue
            now = self.clock.now
            valid = self.dut.req_valid.value == 1
            if valid and int(self.dut.req_beat.value) == 0 and self.unspent:
                self.unspent.pop(0)
            if not valid and self.unspent and self.unspent[0] <= now - 2:
                self.idle.append(now)
            if self.dut.req_credit.value == 1:
                self.unspent.append(now)
            self.most_unspent = max(self.most_unspent, len(self.unspent))

    def start(self):
        return cocotb.start_soon(self.run())

    def stop(self):
        self.running = False

    def idle_in(self, first, last):
        """Idle cycles from first to last, both included."""
        return [cycle for cycle in self.idle if first <= cycle <= last]
