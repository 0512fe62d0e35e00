"""Cube cases that the mutant table showed uncovered: derivatives that cancel exactly or flush to zero."""
import cocotb

import lod_model as model
from test_lod import cube_texture, lane_req, quad, run, samp_state, start


@cocotb.test()
async def test_cube_zero_derivatives(dut):
    """Lanes along one ray and lanes a denormal apart give zero face derivatives from nonzero operands."""
    await start(dut)
    tex = cube_texture(256, 9)
    samp = samp_state(mag=1, minf=1, aniso=4)
    quads = []
    for axis in range(3):
        for sign in (1.0, -1.0):
            base = [0.375, -0.25, 0.625]
            base[axis] = sign * 1.5

            # One ray: every lane is the same direction at a power-of-two scale
            lanes = [lane_req(s=base[0] * k, t=base[1] * k, r=base[2] * k) for k in (1.0, 2.0, 4.0, 8.0)]
            quads.append(quad(model.OP_SAMPLE, lanes, tex, samp))
            quads.append(quad(model.OP_SAMPLE_BIAS, lanes, tex, samp))

            # Minor coordinates a denormal step apart, so their differences flush to zero
            for tiny in (1.5e-38, -1.5e-38):
                lanes = []
                for lane in range(4):
                    point = list(base)
                    for minor in range(3):
                        if minor != axis:
                            point[minor] = tiny - lane * 1.0e-39
                    lanes.append(lane_req(s=point[0], t=point[1], r=point[2]))
                quads.append(quad(model.OP_SAMPLE, lanes, tex, samp))
    await run(dut, quads)
