"""Unit tests of the cube front and LOD pair against the reference model."""
import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge

import layout
import lod_model as model
from lod_model import bits_of

SPECIALS = [0x00000000, 0x80000000, 0x00000001, 0x807FFFFF, 0x7F800000, 0xFF800000,
            0x7FC00000, 0xFFC00001, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000]


def samp_state(mag=0, minf=0, mip=model.MIP_LINEAR, aniso=1, bias=0.0, min_lod=0.0, max_lod=15.99):
    return {"mag_linear": mag, "min_linear": minf, "mip_mode": mip, "address_u": 0, "address_v": 0,
            "max_aniso": aniso, "lod_bias": int(round(bias * 256)) & 0xFFFF,
            "min_lod": int(round(min_lod * 256)), "max_lod": min(4095, int(round(max_lod * 256)))}


def texture(width=256, height=256, levels=9, view=model.VIEW_2D, layers=1):
    return {"level_offset": [0] * 15, "layer_stride": 0, "base_line": 0, "format": 0, "srgb": 0,
            "view": view, "width_m1": width - 1, "height_m1": height - 1, "layers_m1": layers - 1,
            "levels_m1": levels - 1}


def lane_req(s=0.0, t=0.0, r=0.0, lod=0.0, grad=(0.0,) * 6):
    def raw(value):
        return value if isinstance(value, int) else bits_of(value)
    return {"s": raw(s), "t": raw(t), "r": raw(r), "lod": raw(lod), "grad": [raw(g) for g in grad]}


def quad(op, lanes, tex, samp, mask=0xF, null=0, status=0, tag=0):
    return {"req": {"id": {"slot": tag & 31, "beat": (tag >> 5) & 7, "warp_id": (tag >> 8) & 63,
                           "lane_mask": mask},
                    "op": op, "desc_index": tag & 0xFFFF, "samp_index": 0, "null_quad": null,
                    "status": status, "lane": lanes},
            "desc_entry": tag & 63, "samp_entry": (tag >> 3) & 63, "tex": tex, "samp": samp}


def grad_quad(grads, tex, samp, op=model.OP_SAMPLE_GRAD, **kwargs):
    """Every lane with the same gradients (dsdx, dtdx, dsdy, dtdy)."""
    dsdx, dtdx, dsdy, dtdy = grads
    lanes = [lane_req(s=0.25, t=0.5, grad=(dsdx, dtdx, 0.0, dsdy, dtdy, 0.0)) for _ in range(4)]
    return quad(op, lanes, tex, samp, **kwargs)


def diff_quad(s0, t0, dx, dy, tex, samp, op=model.OP_SAMPLE, lod=0.0, **kwargs):
    """Lanes of a 2x2 block at s0 + x * dx + y * dy."""
    lanes = []
    for y in range(2):
        for x in range(2):
            lanes.append(lane_req(s=s0 + x * dx[0] + y * dy[0], t=t0 + x * dx[1] + y * dy[1], lod=lod))
    return quad(op, lanes, tex, samp, **kwargs)


def describe(expected, actual, prefix=""):
    notes = []
    if isinstance(expected, dict):
        for key in expected:
            notes += describe(expected[key], actual[key], f"{prefix}.{key}")
    elif isinstance(expected, list):
        for index, (e, a) in enumerate(zip(expected, actual)):
            notes += describe(e, a, f"{prefix}[{index}]")
    elif expected != actual:
        notes.append(f"{prefix}: expected {expected:#x} got {actual:#x}")
    return notes


async def start(dut):
    # Reset goes low at once, ahead of the first edge, which the checkers sample
    dut.rst_n.value = Immediate(0)
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    dut.in_valid.value = 0
    dut.in_data.value = 0
    dut.out_ready.value = 0
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert len(dut.in_data) == layout.width(layout.QUAD_DSC)
    assert len(dut.face_data) == layout.width(layout.QUAD_FACE)
    assert len(dut.out_data) == layout.width(layout.QUAD_LOD)


async def run(dut, quads, rng=None, gap=0.0, stall=0.0, timeout=None):
    """Drive every quad, compare the face and LOD outputs in order, return cycles used."""
    rng = rng or random.Random(1)
    faces = []
    results = []
    sent = 0
    cycles = 0
    limit = timeout or (len(quads) * 8 + 200)
    errors = []
    while len(results) < len(quads):
        offer = sent < len(quads) and rng.random() >= gap
        dut.in_valid.value = int(offer)
        dut.in_data.value = layout.pack(layout.QUAD_DSC, quads[sent]) if offer else 0
        dut.out_ready.value = int(rng.random() >= stall)
        await ReadOnly()
        if offer and dut.in_ready.value:
            sent += 1
        if dut.face_valid.value and dut.face_ready.value:
            faces.append(layout.unpack(layout.QUAD_FACE, dut.face_data.value.to_unsigned()))
        if dut.out_valid.value and dut.out_ready.value:
            results.append(layout.unpack(layout.QUAD_LOD, dut.out_data.value.to_unsigned()))
        await RisingEdge(dut.clk)
        cycles += 1
        assert cycles < limit, f"timeout: sent {sent}, faces {len(faces)}, results {len(results)}"
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    for index, (source, face, result) in enumerate(zip(quads, faces, results)):
        expected_face = model.cube_front(source)
        notes = describe(expected_face, face, "face")
        expected = model.lod(expected_face)
        notes += describe(expected, result, "lod")
        if notes:
            errors.append(f"quad {index}: " + "; ".join(notes[:6]))
    for line in errors[:10]:
        dut._log.error(line)
    assert not errors, f"{len(errors)} of {len(quads)} quads mismatched"
    return cycles, results


def seen(results, field):
    return {lane[field] for quad_out in results for lane in quad_out["lane"] if lane["active"]}


@cocotb.test()
async def test_magnification_and_minification(dut):
    await start(dut)
    tex = texture(256, 256, 9)
    quads = []
    for texels in [0.25, 0.5, 1.0, 1.5, 2.0, 3.0, 4.0, 7.9, 8.0, 100.0, 255.0, 256.0, 1000.0, 1e6]:
        step = texels / 256
        for samp in [samp_state(mag=1, minf=0), samp_state(mag=0, minf=1, mip=model.MIP_NEAREST),
                     samp_state(mag=1, minf=1, mip=model.MIP_NONE)]:
            quads.append(diff_quad(0.125, 0.25, (step, 0.0), (0.0, step), tex, samp))
            quads.append(diff_quad(0.5, 0.5, (0.0, -step), (step, 0.0), tex, samp))
    await run(dut, quads)


@cocotb.test()
async def test_specification_example(dut):
    """The worked example of the level-of-detail section: four probes on level 0."""
    await start(dut)
    tex = texture(256, 256, 9)
    samp = samp_state(mag=0, minf=1, mip=model.MIP_LINEAR, aniso=16)
    quads = [diff_quad(0.25, 0.25, (1 / 64, 0.0), (1 / 256, 0.0), tex, samp)]
    _, results = await run(dut, quads)
    for lane in results[0]["lane"]:
        assert (lane["probes"], lane["level"], lane["level_frac"], lane["linear"]) == (4, 0, 0, 0)
        assert lane["probe_ds"] == bits_of(1 / 64) and lane["probe_dt"] == 0
    assert results[0]["max_probes"] == 4


@cocotb.test()
async def test_special_values(dut):
    """Zero, denormal, NaN and infinite gradients, coordinates and LOD values."""
    await start(dut)
    tex = texture(512, 128, 10)
    samp = samp_state(mag=1, minf=1, aniso=16)
    quads = []
    for a in SPECIALS:
        for b in [0x3B800000, 0x00000000, 0x7FC00000, 0x7F800000]:
            quads.append(grad_quad((a, b, b, a), tex, samp))
            quads.append(grad_quad((b, a, a, 0), tex, samp))
            lanes = [lane_req(s=a, t=b), lane_req(s=b, t=a), lane_req(s=a, t=a), lane_req(s=b, t=b)]
            quads.append(quad(model.OP_SAMPLE, lanes, tex, samp))
            quads.append(quad(model.OP_SAMPLE_BIAS, [lane_req(s=0.5, lod=a)] * 4, tex, samp))
            quads.append(quad(model.OP_SAMPLE_LOD, [lane_req(lod=a), lane_req(lod=b), lane_req(lod=a),
                                                    lane_req(lod=2.5)], tex, samp))
    await run(dut, quads)


@cocotb.test()
async def test_bias_and_clamp_extremes(dut):
    await start(dut)
    tex = texture(1024, 1024, 11)
    quads = []
    for bias in [-128.0, -127.99609375, -3.5, -0.00390625, 0.0, 0.5, 1.0, 127.99609375]:
        for shader_bias in [-1e9, -128.0, -1.25, 0.0, 0.99609375, 127.99609375, 1e9]:
            for min_lod, max_lod in [(0.0, 15.99609375), (0.0, 0.0), (2.5, 2.5), (1.0, 4.0), (15.99609375, 15.99609375)]:
                samp = samp_state(mag=0, minf=1, mip=model.MIP_LINEAR, bias=bias, min_lod=min_lod, max_lod=max_lod)
                quads.append(diff_quad(0.1, 0.2, (3 / 1024, 0.0), (0.0, 5 / 1024), tex, samp,
                                       op=model.OP_SAMPLE_BIAS, lod=shader_bias))
                quads.append(quad(model.OP_SAMPLE_LOD, [lane_req(lod=shader_bias)] * 4, tex, samp))
    await run(dut, quads)


@cocotb.test()
async def test_mip_modes_and_last_level(dut):
    await start(dut)
    quads = []
    for levels in [1, 2, 5, 15]:
        tex = texture(16384, 16384, levels)
        for mip in [model.MIP_NONE, model.MIP_NEAREST, model.MIP_LINEAR, 3]:
            for mag, minf in [(0, 0), (0, 1), (1, 0), (1, 1)]:
                samp = samp_state(mag=mag, minf=minf, mip=mip)
                values = [0.0, 0.00390625, 0.5, 0.50390625, 0.49609375, 1.0, 1.5, levels - 1.5,
                          levels - 1.0, levels - 0.99609375, levels - 0.5, levels, 15.99]
                values += [k + 0.25 for k in range(16)] + [k + 0.5 for k in range(16)]
                for lod_value in values:
                    quads.append(quad(model.OP_SAMPLE_LOD, [lane_req(lod=lod_value)] * 4, tex, samp))
    _, results = await run(dut, quads)
    assert seen(results, "level") == set(range(15))
    assert seen(results, "blend") == {0, 1}
    assert seen(results, "linear") == {0, 1}


@cocotb.test()
async def test_probe_counts(dut):
    """Every ratio N from 1 to 16 under every maximum anisotropy, along both axes."""
    await start(dut)
    tex = texture(256, 64, 9)
    quads = []
    for aniso in range(1, 17):
        samp = samp_state(mag=1, minf=1, aniso=aniso)
        for ratio in [1.0, 1.01, 1.5, 2.0, 2.1, 3.0, 3.2, 4.0, 5.5, 7.0, 8.0, 9.9, 12.0, 15.0, 15.5, 16.0, 17.0, 40.0]:
            minor = 2.0 / 256
            quads.append(grad_quad((minor * ratio, 0.0, 0.0, minor * 256 / 64), tex, samp))
            quads.append(grad_quad((0.0, -minor, -minor * ratio, 0.0), tex, samp))
            quads.append(grad_quad((minor * ratio, minor * ratio * 0.5, minor * 0.3, -minor), tex, samp))
    _, results = await run(dut, quads)
    assert seen(results, "probes") == set(range(1, 17))


@cocotb.test()
async def test_lane_mask_and_status(dut):
    await start(dut)
    tex = texture(64, 64, 7, view=model.VIEW_2D_ARRAY, layers=9)
    samp = samp_state(mag=1, minf=1, aniso=4)
    quads = []
    for mask in range(16):
        for null, status in [(0, 0), (1, 0), (1, 3), (0, 1), (0, 4)]:
            lanes = [lane_req(s=0.1 * l, t=0.2, r=float(l) * 2.5, grad=(0.1, 0.02 * l, 0, 0.01, 0.05, 0))
                     for l in range(4)]
            quads.append(quad(model.OP_SAMPLE_GRAD, lanes, tex, samp, mask=mask, null=null, status=status,
                              tag=mask * 7 + status))
    await run(dut, quads)


@cocotb.test()
async def test_array_layers(dut):
    await start(dut)
    quads = []
    values = [-1.0, -0.5, -0.49, -0.0, 0.0, 0.49, 0.5, 0.51, 1.5, 2.5, 3.49999, 6.5, 7.5, 8.0, 2046.5,
              2047.0, 2047.6, 4095.9, 1e30, 0x7F800000, 0xFF800000, 0x7FC00000, 0x00000001]
    for view, layers in [(model.VIEW_2D_ARRAY, 8), (model.VIEW_2D_ARRAY, 1), (model.VIEW_2D_ARRAY, 2048),
                         (model.VIEW_2D, 1)]:
        tex = texture(32, 32, 6, view=view, layers=layers)
        for first in range(0, len(values), 4):
            group = (values[first:first + 4] + [0.0] * 4)[:4]
            quads.append(quad(model.OP_SAMPLE, [lane_req(s=0.1, t=0.2, r=v) for v in group], tex, samp_state()))
    await run(dut, quads)


@cocotb.test()
async def test_quad_differences(dut):
    """FP32 subtraction of the coarse differences: cancellation, alignment, rounding, overflow."""
    await start(dut)
    rng = random.Random(4242)
    tex = texture(128, 128, 8)
    samp = samp_state(aniso=16)
    quads = []
    for _ in range(1500):
        base = random_fp32(rng)
        lanes = []
        for _ in range(4):
            kind = rng.random()
            if kind < 0.3:
                value = (base + rng.randint(-3, 3)) & 0xFFFFFFFF
            elif kind < 0.5:
                value = base ^ (1 << 31)
            elif kind < 0.8:
                shift = rng.randint(0, 30) << 23
                value = (base - shift) if ((base >> 23) & 0xFF) > (shift >> 23) else base
                value ^= rng.getrandbits(1) << 31
            else:
                value = random_fp32(rng)
            lanes.append(lane_req(s=value & 0xFFFFFFFF, t=random_fp32(rng)))
        quads.append(quad(rng.choice([model.OP_SAMPLE, model.OP_SAMPLE_BIAS]), lanes, tex, samp))
    await run(dut, quads)


def cube_texture(size=256, levels=9):
    return texture(size, size, levels, view=model.VIEW_CUBE, layers=6)


def direction_quad(p0, dx, dy, tex, samp, op=model.OP_SAMPLE, **kwargs):
    """Lanes of a 2x2 block with directions p0 + x * dx + y * dy."""
    lanes = []
    for y in range(2):
        for x in range(2):
            point = [p0[axis] + x * dx[axis] + y * dy[axis] for axis in range(3)]
            lanes.append(lane_req(s=point[0], t=point[1], r=point[2]))
    return quad(op, lanes, tex, samp, **kwargs)


@cocotb.test()
async def test_cube_faces(dut):
    """Every face, axis ties, scaled directions and the coarse-derivative case across faces."""
    await start(dut)
    tex = cube_texture(256, 9)
    samp = samp_state(mag=1, minf=1, aniso=8)
    quads = []
    for scale in [1.0, 4.0, 0.001, 3e30]:
        quads.append(direction_quad((4 * scale, 0, 0), (0, 0, -0.05 * scale), (0, 0.05 * scale, 0), tex, samp))
        for axis in range(3):
            for sign in (1.0, -1.0):
                p0 = [0.3 * scale, -0.2 * scale, 0.1 * scale]
                p0[axis] = sign * scale
                dx = [0.01 * scale, 0.002 * scale, -0.003 * scale]
                dy = [-0.001 * scale, 0.02 * scale, 0.004 * scale]
                quads.append(direction_quad(p0, dx, dy, tex, samp))
                quads.append(direction_quad(p0, dx, dy, tex, samp, op=model.OP_SAMPLE_LOD))
    ties = [(1.0, 1.0, 1.0), (-1.0, 1.0, -1.0), (1.0, -1.0, 0.5), (0.5, 1.0, -1.0), (-2.0, 2.0, 0.0),
            (0.0, 0.0, 0.0), (-0.0, -0.0, -0.0), (0.0, 0.0, -0.0)]
    for point in ties:
        lanes = [lane_req(s=point[0], t=point[1], r=point[2]) for _ in range(4)]
        quads.append(quad(model.OP_SAMPLE, lanes, tex, samp))
    # Lanes of one quad on different faces
    quads.append(quad(model.OP_SAMPLE, [lane_req(s=1.0, t=0.9, r=0.2), lane_req(s=0.9, t=1.0, r=0.2),
                                        lane_req(s=1.0, t=0.2, r=1.01), lane_req(s=-1.0, t=0.0, r=0.0)], tex, samp))
    await run(dut, quads)


@cocotb.test()
async def test_cube_special_values(dut):
    await start(dut)
    tex = cube_texture(64, 7)
    samp = samp_state(mag=0, minf=1, aniso=16)
    quads = []
    for special in SPECIALS:
        for position in range(3):
            point = [0.25, -0.5, 1.0]
            point[position] = special
            lanes = [lane_req(s=point[0], t=point[1], r=point[2]),
                     lane_req(s=0.3, t=point[1], r=point[2]),
                     lane_req(s=point[0], t=0.6, r=point[2]),
                     lane_req(s=special, t=special, r=special)]
            quads.append(quad(model.OP_SAMPLE, lanes, tex, samp))
            grads = [0.01, special, -0.02, special, 0.03, 0.0]
            lanes = [lane_req(s=point[0], t=point[1], r=point[2], grad=grads) for _ in range(4)]
            quads.append(quad(model.OP_SAMPLE_GRAD, lanes, tex, samp))
    await run(dut, quads)


@cocotb.test()
async def test_cube_random(dut):
    await start(dut)
    rng = random.Random(777)
    quads = []
    for tag in range(1500):
        size = rng.choice([1, 2, 16, 256, 1024, 16384])
        tex = cube_texture(size, rng.randint(1, size.bit_length()))
        samp = samp_state(mag=rng.getrandbits(1), minf=rng.getrandbits(1), mip=rng.randint(0, 2),
                          aniso=rng.randint(1, 16), bias=rng.uniform(-4, 4))
        scale = 10.0 ** rng.uniform(-6, 6)
        p0 = [rng.uniform(-1, 1) * scale for _ in range(3)]
        step = scale * 10.0 ** rng.uniform(-5, 0)
        dx = [rng.uniform(-1, 1) * step for _ in range(3)]
        dy = [rng.uniform(-1, 1) * step for _ in range(3)]
        op = rng.randint(0, 3)
        if op == model.OP_SAMPLE_GRAD:
            lanes = []
            for _ in range(4):
                point = [rng.uniform(-1, 1) * scale for _ in range(3)]
                grads = [rng.uniform(-1, 1) * step for _ in range(6)]
                lanes.append(lane_req(s=point[0], t=point[1], r=point[2], grad=grads))
            quads.append(quad(op, lanes, tex, samp, mask=rng.choice([15, 15, rng.randint(0, 15)]), tag=tag))
        else:
            quads.append(direction_quad(p0, dx, dy, tex, samp, op=op, mask=rng.choice([15, 15, rng.randint(0, 15)]),
                                        status=rng.choice([0] * 15 + [1]), tag=tag))
    await run(dut, quads, rng=random.Random(5), gap=0.2, stall=0.3)


def float64_face(point, dx, dy):
    """Face, face coordinates and their derivatives in float64, for the accuracy bound."""
    size = [abs(v) for v in point]
    axis = 2 if size[2] >= size[1] and size[2] >= size[0] else (1 if size[1] >= size[0] else 0)
    face = 2 * axis + int(point[axis] < 0)
    sc_axis, sc_negate, tc_axis, tc_negate = model.FACE_TABLE[face]
    sign = -1.0 if point[axis] < 0 else 1.0

    def coord(vector, src, flip):
        return -vector[src] if flip else vector[src]

    m = size[axis]
    sc, tc = coord(point, sc_axis, sc_negate), coord(point, tc_axis, tc_negate)
    result = {"face": face, "s": 0.5 * sc / m + 0.5, "t": 0.5 * tc / m + 0.5}
    for name, vector in (("x", dx), ("y", dy)):
        dm = sign * vector[axis]
        result[f"ds{name}"] = 0.5 * (coord(vector, sc_axis, sc_negate) * m - sc * dm) / (m * m)
        result[f"dt{name}"] = 0.5 * (coord(vector, tc_axis, tc_negate) * m - tc * dm) / (m * m)
    return result


@cocotb.test()
async def test_cube_accuracy(dut):
    """Face coordinates and lambda against float64, for unnormalized and scaled directions."""
    await start(dut)
    rng = random.Random(99)
    size = 256
    tex = cube_texture(size, 9)
    samp = samp_state(mag=1, minf=1, mip=model.MIP_LINEAR, aniso=1)
    quads, expected = [], []
    for tag in range(400):
        scale = 10.0 ** rng.uniform(-3, 3)
        p0 = [rng.uniform(-1, 1) * scale for _ in range(3)]
        p0[rng.randint(0, 2)] = rng.choice([-1, 1]) * scale
        step = scale * 10.0 ** rng.uniform(-3.5, -1)
        dx = [rng.uniform(-1, 1) * step for _ in range(3)]
        dy = [rng.uniform(-1, 1) * step for _ in range(3)]
        grads = dx + dy
        lanes = [lane_req(s=p0[0], t=p0[1], r=p0[2], grad=grads)] * 4
        quads.append(quad(model.OP_SAMPLE_GRAD, lanes, tex, samp, tag=tag))
        point = [model.value_of(bits_of(v)) for v in p0]
        vectors = [[model.value_of(bits_of(v)) for v in vector] for vector in (dx, dy)]
        expected.append(float64_face(point, *vectors))
    _, results = await run(dut, quads)
    worst_coord = worst_lambda = 0.0
    checked = 0
    for result, ref in zip(results, expected):
        lane = result["lane"][0]
        assert lane["layer"] == ref["face"]
        for axis in ("s", "t"):
            worst_coord = max(worst_coord, abs(model.value_of(lane[axis]) - ref[axis]))
        rho_x = size * max(abs(ref["dsx"]), abs(ref["dtx"]))
        rho_y = size * max(abs(ref["dsy"]), abs(ref["dty"]))
        lam = math.log2(max(rho_x, rho_y))
        if 0.05 < lam < 7.95:
            checked += 1
            worst_lambda = max(worst_lambda, abs(lane["level"] + lane["level_frac"] / 256 - lam))
    dut._log.info(f"worst face coordinate error {worst_coord:.3g}, worst lambda error {worst_lambda:.4f} over {checked}")
    assert checked > 100
    assert worst_coord < 2.0 ** -20
    # log2 table on 7 mantissa bits and 8 fraction bits of lambda
    assert worst_lambda < 0.02


def random_fp32(rng):
    choice = rng.random()
    if choice < 0.08:
        return rng.choice(SPECIALS)
    if choice < 0.5:
        return bits_of(rng.uniform(-4.0, 4.0))
    sign = rng.getrandbits(1) << 31
    exponent = rng.randint(100, 140)
    return sign | (exponent << 23) | rng.getrandbits(23)


def random_quad(rng, tag):
    width = rng.choice([1, 2, 3, 7, 64, 100, 256, 1000, 4096, 16384])
    height = rng.choice([1, 5, 64, 256, 333, 2048, 16384])
    max_levels = max(width, height).bit_length()
    view = rng.choice([model.VIEW_2D, model.VIEW_2D_ARRAY, model.VIEW_CUBE])
    if view == model.VIEW_CUBE:
        height = width
        max_levels = width.bit_length()
    layers = {model.VIEW_2D: 1, model.VIEW_2D_ARRAY: rng.randint(1, 2048), model.VIEW_CUBE: 6}[view]
    tex = texture(width, height, rng.randint(1, max_levels), view=view, layers=layers)
    min_lod = rng.randint(0, 4095)
    max_lod = rng.randint(min_lod, 4095)
    if rng.random() < 0.5:
        min_lod, max_lod = 0, rng.choice([4095, max_lod])
    samp = {"mag_linear": rng.getrandbits(1), "min_linear": rng.getrandbits(1), "mip_mode": rng.randint(0, 2),
            "address_u": rng.randint(0, 3), "address_v": rng.randint(0, 3), "max_aniso": rng.randint(1, 16),
            "lod_bias": rng.choice([0, 0, rng.getrandbits(16), rng.randint(-1024, 1024) & 0xFFFF]),
            "min_lod": min_lod, "max_lod": max_lod}
    op = rng.randint(0, 3)
    scale = 2.0 ** rng.randint(-16, 2)
    lanes = []
    for _ in range(4):
        if rng.random() < 0.7:
            s, t = bits_of(rng.uniform(-2, 2)), bits_of(rng.uniform(-2, 2))
        else:
            s, t = random_fp32(rng), random_fp32(rng)
        grad = [bits_of(rng.uniform(-1, 1) * scale) if rng.random() < 0.85 else random_fp32(rng) for _ in range(6)]
        lod = bits_of(rng.uniform(-20, 20)) if rng.random() < 0.8 else random_fp32(rng)
        r = bits_of(rng.uniform(-4, 2100)) if rng.random() < 0.8 else random_fp32(rng)
        lanes.append({"s": s, "t": t, "r": r, "lod": lod, "grad": grad})
    if op in (model.OP_SAMPLE, model.OP_SAMPLE_BIAS) and rng.random() < 0.6:
        base_s, base_t = rng.uniform(-2, 2), rng.uniform(-2, 2)
        dx = (rng.uniform(-1, 1) * scale, rng.uniform(-1, 1) * scale)
        dy = (rng.uniform(-1, 1) * scale, rng.uniform(-1, 1) * scale)
        for index, lane in enumerate(lanes):
            x, y = index & 1, index >> 1
            lane["s"] = bits_of(base_s + x * dx[0] + y * dy[0])
            lane["t"] = bits_of(base_t + x * dx[1] + y * dy[1])
    mask = rng.choice([0xF, 0xF, rng.randint(0, 15)])
    null = int(rng.random() < 0.03)
    status = rng.choice([0] * 20 + [1, 2, 3, 4])
    return quad(op, lanes, tex, samp, mask=mask, null=null, status=status, tag=tag)


@cocotb.test()
async def test_random_with_backpressure(dut):
    await start(dut)
    rng = random.Random(20261220)
    quads = [random_quad(rng, tag) for tag in range(3000)]
    await run(dut, quads, rng=random.Random(7), gap=0.3, stall=0.4)


@cocotb.test()
async def test_random_full_rate(dut):
    """One quad per clock in and out when the output is always ready."""
    await start(dut)
    rng = random.Random(31337)
    quads = [random_quad(rng, tag) for tag in range(1000)]
    cycles, _ = await run(dut, quads, rng=random.Random(3))
    assert cycles <= len(quads) + 30, f"{len(quads)} quads took {cycles} cycles"
