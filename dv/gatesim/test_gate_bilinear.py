"""Three warps of bilinear RGBA8 on a cold cache, checked against the reference model."""
import random

import cocotb

from gate_watch import XWatch, control_outputs
from model.sample import SAMPLE_LOD
from model.texture import RGBA8, Descriptor, Sampler
from tmu_env.env import TmuEnv
from tmu_env.stimulus import warp

WARPS = 3
# Control outputs of the block, watched for X when no netlist list is given
CONTROL = ("req_credit", "res_valid", "m_axi_arvalid", "m_axi_rready", "mmu_req_valid", "mmu_rsp_ready", "pready",
           "pslverr", "irq")


@cocotb.test()
async def test_bilinear_rgba8_misses(dut):
    rng = random.Random(7)
    env = TmuEnv(dut, seed=7)
    watch = XWatch(dut, control_outputs(CONTROL)).start()
    await env.start()
    desc = env.layout.place_texture(Descriptor(fmt=RGBA8, width=64, height=64, levels=1))
    env.layout.write_descriptor(0, desc)
    env.layout.write_sampler(0, Sampler(mag_linear=1, min_linear=1))
    await env.set_counts(1, 1)

    # Every line starts cold, so the first touch of each one is a miss
    for warp_id in range(WARPS):
        quads = []
        for _ in range(8):
            s = [rng.uniform(0, 1) for _ in range(4)]
            t = [rng.uniform(0, 1) for _ in range(4)]
            quads.append(dict(op=SAMPLE_LOD, s=s, t=t))
        env.send_warp(warp(warp_id, quads))
    await env.wait_done(limit=50000)
    env.check()
    assert env.scoreboard.checked == 8 * WARPS, f"{env.scoreboard.checked} beats checked"
    # Beyond the descriptor and sampler fetches every AR is a texel line fill
    assert len(env.memory.ar_log) > 2, f"{len(env.memory.ar_log)} AR bursts"
    watch.check_ran()
