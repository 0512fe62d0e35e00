"""Counter values written straight into the register flops, for tests at the counters' limits."""
from .registers import REG_PERF_CYCLES, REG_PERF_RBEATS

COUNTER_MAX = 0xFFFFFFFF
PERF_REGISTERS = range(REG_PERF_CYCLES, REG_PERF_RBEATS + 4, 4)


def error_counter_flop(dut, index):
    return dut.u_regs.counter[index]


def perf_counter_flop(dut, register):
    assert register in PERF_REGISTERS, f"{register:#x} is not a performance counter"
    return dut.u_regs.perf[(register - REG_PERF_CYCLES) // 4]


async def reset_with_error_counts(env, counts, cycles=2):
    """Resets the block and leaves the error counters at the given {index: value}.

    The values are written after the last edge that samples rst_n low. The bound
    checker of the counters flags any other jump of their value, so this is the one
    cycle where they can be written. The table registers must be set again after it.
    """

    def write():
        for index, value in counts.items():
            error_counter_flop(env.dut, index).value = value

    await env.reset(cycles=cycles, on_release=write)


def preload_perf(dut, values):
    """Writes {register: value} into the performance counter flops at once."""
    for register, value in values.items():
        perf_counter_flop(dut, register).value = value
