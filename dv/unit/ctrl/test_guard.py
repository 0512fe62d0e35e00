"""Register cases that the mutant table showed uncovered: each invalidate bit alone drives STATUS.INV_BUSY."""
import cocotb
from cocotb.triggers import ClockCycles

from test_regs import INVALIDATE, STATUS, pulse, setup

INV_BUSY = 0x8


@cocotb.test()
async def inv_busy_per_bit(dut):
    """STATUS.INV_BUSY is the OR of the three INVALIDATE bits, so any one bit alone sets it."""
    apb = await setup(dut)

    # Texel cache, then descriptor cache, each held pending by a block that is not quiet
    for bit in (0x1, 0x2):
        dut.regs_quiet.value = 0
        await apb.write(INVALIDATE, bit)
        assert await apb.read(INVALIDATE) == bit
        status = await apb.read(STATUS)
        assert status & INV_BUSY, f"STATUS {status:#x} with only INVALIDATE {bit:#x} pending"
        dut.regs_quiet.value = 1
        await ClockCycles(dut.clk, 5)
        await pulse(dut, dut.texel_inval_done if bit == 0x1 else dut.desc_inval_done)
        assert await apb.read(INVALIDATE) == 0
        assert (await apb.read(STATUS)) & INV_BUSY == 0

    # TLB alone, held pending until the walks are reported done
    await apb.write(INVALIDATE, 0x4)
    status = await apb.read(STATUS)
    assert status & INV_BUSY, f"STATUS {status:#x} with only the TLB invalidate pending"
    await pulse(dut, dut.tlb_inval_done)
    assert (await apb.read(STATUS)) & INV_BUSY == 0
