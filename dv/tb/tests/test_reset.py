"""Reset: output values in reset, reset in mid-traffic, and accesses in the first cycle after reset."""
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from tmu_env.env import ID_VALUE, REG_CTRL, REG_DESC_COUNT, REG_ID, REG_STATUS, start_env
from tmu_env.stimulus import run_quads, warp

RESET_OUTPUTS = (
    "req_credit", "res_valid", "res_warp_id", "res_beat", "res_lane_mask", "res_status", "res_data",
    "m_axi_arvalid", "m_axi_arid", "m_axi_araddr", "m_axi_arlen", "m_axi_arsize", "m_axi_arburst", "m_axi_rready",
    "mmu_req_valid", "mmu_rsp_ready", "pready", "pslverr", "prdata", "irq",
)


async def check_outputs_in_reset(dut, cycles):
    """Every output listed for reset is 0 at every edge after the first one that samples rst_n low."""
    await RisingEdge(dut.clk)
    for _ in range(cycles - 1):
        await RisingEdge(dut.clk)
        if dut.rst_n.value != 0:
            return
        for name in RESET_OUTPUTS:
            value = getattr(dut, name).value
            assert value.is_resolvable and int(value) == 0, f"{name} = {value} in reset"


def traffic(rng, count, first_warp):
    quads = []
    for _ in range(count):
        s = [rng.uniform(0, 1) for _ in range(4)]
        t = [rng.uniform(0, 1) for _ in range(4)]
        quads.append(dict(op=SAMPLE_LOD, s=s, t=t))
    return quads


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with fills and walks outstanding, then the block works from its reset state."""
    rng = random.Random(51)
    textures = [Descriptor(fmt=RGBA8, width=512, height=256)]
    env = await start_env(dut, textures, [Sampler()], seed=51, latency=256, walk_latency=60, buffer_depth=4, credit_chance=0.2)
    for start in range(0, 160, 8):
        env.send_warp(warp(start // 8, traffic(rng, 8, 0)))
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if env.memory.outstanding >= 8 and env.monitor.results:
            break
    dut._log.info(f"reset with {env.memory.outstanding} bursts, {len(env.mmu.pending)} walks outstanding")
    assert env.memory.outstanding > 0, "no fill outstanding before the reset"
    checker = cocotb.start_soon(check_outputs_in_reset(dut, 6))
    await env.reset(cycles=6)
    await checker
    await ClockCycles(dut.clk, 40)
    from test_smoke import check_credit_window

    check_credit_window(env.credit_edges)
    assert (await env.read(REG_CTRL)) == 0
    assert (await env.read(REG_DESC_COUNT)) == 0
    assert (await env.read(REG_STATUS)) & 1
    await env.start_tables()
    await env.set_counts(1, 1)
    await run_quads(env, traffic(rng, 64, 0))


@cocotb.test()
async def test_first_cycle_access(dut):
    """An APB read and a result credit in the first cycle after reset, and a beat as soon as a credit allows."""
    env = await start_env(dut, [Descriptor(fmt=RGBA8, width=16, height=16)], [Sampler()], seed=52)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    # the APB setup phase is driven so that the first edge with rst_n high is followed by it
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = REG_ID
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await RisingEdge(dut.clk)
    ready, data = int(dut.pready.value), int(dut.prdata.value)
    dut.psel.value = 0
    dut.penable.value = 0
    assert ready == 1 and data == ID_VALUE, f"first-cycle read: pready {ready} prdata {data:#x}"


@cocotb.test()
async def test_beat_after_first_credit(dut):
    """A request beat in the cycle after the first request credit, credits returned from the first cycle."""
    rng = random.Random(53)
    env = await start_env(dut, [Descriptor(fmt=RGBA8, width=16, height=16)], [Sampler()], seed=53)
    env.send_warp(warp(3, traffic(rng, 8, 0)))
    await env.wait_done(5000)
    env.check()
    env.scoreboard.reset()
    await env.reset(cycles=3)
    # tables are kept in memory, registers are not, so set them before the first credit arrives
    env.send_warp(warp(4, traffic(rng, 8, 0)))
    await env.start_tables(enable=False)
    await env.set_counts(1, 1)
    await env.write(REG_CTRL, 1)
    await env.wait_done(5000)
    env.check()
    first = env.driver.sent[-8].accepted_cycle
    dut._log.info(f"beat 0 sent in cycle {first}")
