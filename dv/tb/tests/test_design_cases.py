"""Directed cases from the design review of the RTL against the interface specification."""
import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from model.tmu import DATA_ERROR
from tmu_env.env import REG_PARK_CMD, REG_PARK_VALID, park_info, start_env
from tmu_env.inject import TIMING, clear_counters, counters, flip, texel_quad
from tmu_env.stimulus import warp

PARK_REPLAY = 1
CNT_FIFO_DBE = 6
FPFIFO_DEPTH = 512


def two_line_quad(desc, x, near_y, far_y):
    """Lanes 0 and 1 on texel (x, near_y), lanes 2 and 3 on texel (x, far_y) of level 0."""
    s = [(x + 0.5) / desc.width] * 4
    t = [(near_y + 0.5) / desc.height] * 2 + [(far_y + 0.5) / desc.height] * 2
    return dict(op=SAMPLE_LOD, s=s, t=t)


@cocotb.test()
async def test_xlate_fault_outranks_fifo_payload_error(dut):
    """A quad whose footprint FIFO payload is lost while one of its lines has a translation fault is a faulted
    quad: its warp is parked and the beat does not return DATA_ERROR. REPLAY then completes the warp."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=811, **TIMING)
    # Rows 0 to 7 resident, rows 32 and up unmapped
    env.send_warp(warp(62, [texel_quad(desc, 3 + 4 * n, 2 + n % 4) for n in range(8)]))
    await env.wait_done(20000)
    saved = {}
    for vpn in range((desc.base + 8192 + 4095) >> 12, (desc.base + 16384 - 1 >> 12) + 1):
        if vpn in env.mmu.pages:
            saved[vpn] = env.mmu.pages.pop(vpn)
    await clear_counters(env, CNT_FIFO_DBE)
    # Beats 0 and 1 miss and hold the FIFO head, so beat 2's entry stays in the RAM until it is corrupted
    quads = [texel_quad(desc, 3, 20), texel_quad(desc, 11, 20), two_line_quad(desc, 3, 2, 60)]
    quads += [texel_quad(desc, 3 + 4 * n, 2) for n in range(5)]
    fifo = dut.u_fpfifo
    first = int(fifo.write_ptr_q.value)
    target = first + 2
    env.send_warp(warp(5, quads))
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if int(fifo.write_ptr_q.value) > target:
            break
    assert int(fifo.fetch_ptr_q.value) <= target, "beat 2's entry was read before it could be corrupted"
    flip(fifo.u_payload_ram.mem[target % FPFIFO_DEPTH], [3, 4])
    parked = 0
    for _ in range(400):
        await ClockCycles(dut.clk, 10)
        statuses = [r.status for r in env.monitor.results if r.warp_id == 5 and r.beat == 2]
        assert DATA_ERROR not in statuses, "beat 2 returned DATA_ERROR although one of its lines has a translation fault"
        parked = await env.read(REG_PARK_VALID)
        if parked:
            break
    assert parked, "the warp with the faulted quad was never parked"
    info = await env.read(park_info(parked.bit_length() - 1))
    assert (info >> 11) & 7 == 2, f"PARK_INFO {info:#x}, expected RESUME_BEAT 2"
    env.mmu.pages.update(saved)
    await env.write(REG_PARK_CMD, (parked.bit_length() - 1) | (PARK_REPLAY << 4))
    await env.wait_done(40000)
    env.check()
    (fifo_dbe,) = await counters(env, CNT_FIFO_DBE)
    assert fifo_dbe == 1, f"FIFO_DBE {fifo_dbe}"
