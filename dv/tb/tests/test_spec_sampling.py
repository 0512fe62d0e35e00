"""Result credits, border colours per format, LOD limits, small and odd levels, the largest textures and special texels."""
import math
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.fp import bits_to_f32, f16_bits_to_float, f32_to_f16_bits
from model.sample import SAMPLE, SAMPLE_BIAS, SAMPLE_GRAD, SAMPLE_LOD
from model.texture import (
    ADDR_BORDER,
    ADDR_CLAMP,
    ADDR_MIRROR,
    ADDR_WRAP,
    BC1,
    FORMAT_NAMES,
    MIP_LINEAR,
    MIP_NEAREST,
    MIP_NONE,
    R32F,
    RG16F,
    RGBA8,
    RGBA16F,
    SRGB_FORMATS,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
    Descriptor,
    Sampler,
    element_address,
    level_offsets,
)
from model.tmu import OK
from tmu_env.env import start_env
from tmu_env.layout import random_image
from tmu_env.mmu import PAGE_64K
from tmu_env.shader import f32_bits
from tmu_env.stimulus import beat, warp

MODES = (ADDR_WRAP, ADDR_MIRROR, ADDR_CLAMP, ADDR_BORDER)
POS_INF = 0x7F800000
NEG_INF = 0xFF800000
NAN = 0x7FC00000


async def run_warps(env, quads, first_warp_id=0, limit=100000):
    beats = []
    for start in range(0, len(quads), 8):
        beats.append(warp((first_warp_id + start // 8) % 64, quads[start : start + 8]))
        env.send_warp(beats[-1])
    await env.wait_done(limit)
    env.check()
    return [b for group in beats for b in group]


def lane_bits(result, lane):
    return [(result.data >> (64 * lane + 16 * channel)) & 0xFFFF for channel in range(4)]


# Result and request credits


class PortLog:
    """Per-edge record of the credit ports, beat 7 results and the always-ready inputs."""

    def __init__(self, dut):
        self.dut = dut
        self.edge = 0
        self.beat7 = []
        self.credits = []
        self.result_credits = 0
        self.results = 0
        self.overdrawn = []
        self.not_ready = []
        self.running = False
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            if dut.rst_n.value != 1:
                self.result_credits = self.results = 0
                self.running = False
                continue
            # the cycle that ends at the first edge with rst_n high is still in reset for the block
            if not self.running:
                self.running = True
                continue
            if dut.m_axi_rready.value != 1 or dut.mmu_rsp_ready.value != 1 or dut.pready.value != 1:
                self.not_ready.append(self.edge)
            # a result needs a credit taken before its own cycle
            if dut.res_valid.value == 1:
                if self.results >= self.result_credits:
                    self.overdrawn.append(self.edge)
                self.results += 1
                if int(dut.res_beat.value) == 7:
                    self.beat7.append(self.edge)
            if dut.res_credit.value == 1:
                self.result_credits += 1
            if dut.req_credit.value == 1:
                self.credits.append(self.edge)

    def credit_delays(self, first, last):
        """Cycles from each beat 7 result to its request credit, for the results between two edges."""
        sevens = [edge for edge in self.beat7 if first <= edge < last]
        credits = [edge for edge in self.credits if first < edge <= last]
        if len(credits) != len(sevens):
            return {f"{len(credits)} credits for {len(sevens)} beat 7 results"}
        return {credit - seven for credit, seven in zip(credits, sevens)}


async def wait_results(env, count, limit):
    for _ in range(limit):
        if len(env.monitor.results) >= count:
            break
        await RisingEdge(env.dut.clk)
    await ClockCycles(env.dut.clk, 300)
    env.watchdog.kick()
    return len(env.monitor.results)


@cocotb.test()
async def test_credits_under_back_pressure(dut):
    """No result credits: 32 warps are taken and no result leaves. 255 credits give 255 results, one more gives one.

    The credits of the second half are given from the first cycle after reset.
    """
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=951, buffer_depth=0, credit_chance=0.0, watchdog_cycles=20000)
    # the 32 request credits of reset are all in before the log starts
    await ClockCycles(dut.clk, 40)
    log = PortLog(dut)
    start = log.edge
    rng = random.Random(951)

    def quads(count):
        return [dict(op=SAMPLE_LOD, s=[rng.random() for _ in range(4)], t=[rng.random() for _ in range(4)])
                for _ in range(count)]

    for number in range(34):
        env.send_warp(warp(number, quads(8)))
    await ClockCycles(dut.clk, 800)
    assert len(env.driver.sent) == 256, f"{len(env.driver.sent)} beats accepted without result credits"
    assert not env.monitor.results, "results sent without result credits"
    assert env.driver.credits == 0 and len(env.driver.queue) == 2

    env.monitor.advertise = 255
    seen = await wait_results(env, 256, 1000)
    assert seen == 255, f"{seen} results for 255 result credits"
    env.monitor.advertise = 1
    seen = await wait_results(env, 257, 500)
    assert seen == 256, f"{seen} results for 256 result credits"
    env.monitor.credit_chance = 1.0
    await env.wait_done(40000)
    env.check()
    first_window = (start, log.edge)

    # 255 credits from the first cycle after reset, none returned
    env.monitor.credit_chance = 0.0
    before = len(env.monitor.results)
    env.driver.reset()
    env.monitor.reset()
    env.monitor.advertise = 255
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 6)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    env.scoreboard.reset()
    env.driver.credits = 0
    env.monitor.owed = 0
    released = log.edge
    await env.start_tables()
    await env.set_counts(1, 1)
    for number in range(32):
        env.send_warp(warp(number, quads(8)))
    seen = await wait_results(env, before + 256, 2500) - before
    assert seen == 255, f"{seen} results for 255 credits given from the first cycle after reset"
    env.monitor.advertise = 1
    seen = await wait_results(env, before + 257, 500) - before
    assert seen == 256, f"{seen} results for 256 result credits"
    env.monitor.credit_chance = 1.0
    await env.wait_done(40000)
    env.check()
    assert not log.overdrawn, f"results without a result credit at edges {log.overdrawn[:4]}"
    assert not log.not_ready, f"rready, mmu_rsp_ready or pready low outside reset at edges {log.not_ready[:4]}"
    # one request credit for every beat 7 result, whatever its delay
    delays = log.credit_delays(*first_window) | log.credit_delays(released + 40, log.edge)
    assert all(isinstance(delay, int) for delay in delays), f"request credits: {delays}"
    dut._log.info(f"request credits came {sorted(delays)} cycles after the beat 7 results")


@cocotb.test()
async def test_request_credit_after_beat_7(dut):
    """A warp's request credit comes back in the cycle after its beat 7 result."""
    desc = Descriptor(fmt=RGBA8, width=64, height=64)
    env = await start_env(dut, [desc], [Sampler()], seed=958, credit_chance=0.5)
    await ClockCycles(dut.clk, 40)
    log = PortLog(dut)
    rng = random.Random(958)
    for number in range(12):
        quads = [dict(op=SAMPLE_LOD, s=[rng.random() for _ in range(4)], t=[rng.random() for _ in range(4)])
                 for _ in range(8)]
        env.send_warp(warp(number, quads))
    await env.wait_done(20000)
    env.check()
    delays = log.credit_delays(0, log.edge)
    assert delays == {1}, f"request credits came {sorted(delays, key=str)} cycles after beat 7 results"


# Border colour


def fp16(value):
    return f32_to_f16_bits(value)


BORDERS = [
    (fp16(0.25), fp16(-1.5), fp16(3.0), fp16(0.75)),
    (0x7C00, 0xFC00, 0x7E01, 0x8000),
    (0x0001, 0x7BFF, 0xFBFF, 0x3C00),
]


def border_result(bits):
    # A border lane returns the border channel itself, a NaN as 0x7E00 and -0.0 as +0.0 (A = 0)
    if (bits & 0x7C00) == 0x7C00 and bits & 0x3FF:
        return 0x7E00
    return 0 if bits == 0x8000 else bits


@cocotb.test()
async def test_border_colour_every_format(dut):
    """ADDR_BORDER on every format, with and without sRGB, for plain, special and extreme border colours."""
    rng = random.Random(952)
    textures = []
    for fmt in range(len(FORMAT_NAMES)):
        for srgb in (0, 1) if fmt in SRGB_FORMATS else (0,):
            textures.append(Descriptor(fmt=fmt, srgb=srgb, width=8, height=8, levels=2))
    cube = len(textures)
    textures.append(Descriptor(fmt=RGBA8, view=VIEW_CUBE, width=4, height=4, layers=6))
    samplers = []
    for border in BORDERS:
        for linear in (0, 1):
            samplers.append(Sampler(mag_linear=linear, min_linear=linear, address_u=ADDR_BORDER,
                                    address_v=ADDR_BORDER, border=border))
        samplers.append(Sampler(mag_linear=1, min_linear=1, address_u=ADDR_BORDER, address_v=ADDR_CLAMP, border=border))
    env = await start_env(dut, textures, samplers, seed=952)

    # lanes 0 to 2 lie outside on s for every sampler, at alpha = beta = 128. Lane 3 is on the
    # last texel centre, where a linear footprint gives the border texels a weight of zero.
    outside = [-0.5, 1.5, -3.0]
    quads = []
    for desc in range(cube):
        for samp in range(len(samplers)):
            t = [rng.choice([-0.25, 0.0, 0.5, 1.0, 1.75]) for _ in range(3)]
            quads.append(dict(op=SAMPLE_LOD, desc=desc, samp=samp, s=outside + [7.5 / 8], t=t + [rng.choice([0.5, 7.5]) / 8],
                              lod=[0.0, 1.0, 0.0, 0.0]))
    # a cube ignores the address modes, so no lane sees the border
    for samp in range(len(samplers)):
        directions = [(1.0, 0.999, -0.999), (-0.999, -1.0, 0.999), (0.3, 0.2, -1.0), (POS_INF, 1.0, NEG_INF)]
        s, t, r = (list(axis) for axis in zip(*directions))
        quads.append(dict(op=SAMPLE_LOD, desc=cube, samp=samp, s=s, t=t, r=r))
    rng.shuffle(quads)
    beats = await run_warps(env, quads)

    wrong = []
    border_lanes = 0
    for sent in beats:
        if not sent.lane_mask:
            continue
        assert sent.result.status == OK
        samp = samplers[sent.samp_index]
        data = lane_bits(sent.result, 0) + lane_bits(sent.result, 1) + lane_bits(sent.result, 2)
        if sent.desc_index == cube:
            if any(lane_bits(sent.result, lane) == [border_result(b) for b in samp.border] for lane in range(4)):
                wrong.append(f"cube quad with sampler {sent.samp_index} returned the border colour")
            continue
        expected = [border_result(b) for b in samp.border] * 3
        border_lanes += 3
        if samp.mag_linear and samp.border == BORDERS[1]:
            # an infinite border texel of weight zero makes NaN, and so does a NaN border
            data += lane_bits(sent.result, 3)[:3]
            expected += [0x7E00] * 3
        if data != expected:
            name = FORMAT_NAMES[textures[sent.desc_index].fmt]
            wrong.append(f"{name} sampler {sent.samp_index}: {[hex(v) for v in data]}, expected {[hex(v) for v in expected]}")
    dut._log.info(f"{border_lanes} border lanes checked against the border colour")
    assert not wrong, f"{len(wrong)} quads wrong: {wrong[:4]}"


# Level of detail


@cocotb.test()
async def test_lod_bias_and_clamp_limits(dut):
    """lod_bias, min_lod and max_lod at their limits, saturating shader LODs and the magnification boundary."""
    textures = [Descriptor(fmt=RGBA8, width=64, height=64, levels=7), Descriptor(fmt=RGBA8, width=40, height=24, levels=6)]
    # address_w is unused by 2D views, so it takes odd values here
    samplers = [
        Sampler(mip_mode=MIP_LINEAR, lod_bias=0x7FFF, min_lod=0, max_lod=0xFFF, address_w=ADDR_BORDER),
        Sampler(mip_mode=MIP_LINEAR, mag_linear=1, lod_bias=-0x8000, min_lod=0, max_lod=0xFFF, address_w=ADDR_MIRROR),
        Sampler(mip_mode=MIP_NEAREST, min_linear=1, min_lod=0xFFF, max_lod=0xFFF),
        Sampler(mip_mode=MIP_LINEAR, mag_linear=1, min_lod=0, max_lod=0),
        Sampler(mip_mode=MIP_NEAREST, min_linear=1, min_lod=128, max_lod=640),
        Sampler(mip_mode=MIP_LINEAR, mag_linear=1, min_linear=0, max_lod=0xFFF),
        Sampler(mip_mode=MIP_NONE, mag_linear=0, min_linear=1, lod_bias=-1, max_lod=0xFFF),
        Sampler(mip_mode=MIP_LINEAR, mag_linear=1, min_linear=1, max_aniso=16, lod_bias=0x7FFF, max_lod=0xFFF),
    ]
    env = await start_env(dut, textures, samplers, seed=953)
    lods = [POS_INF, NEG_INF, 1e30, -1e30, 0.0, 1 / 256, -1 / 256, 0.5 / 256, 127.99609375, -128.0, 5.5, NAN]
    s, t = [0.3, 0.3 + 1 / 64, 0.3, 0.3 + 1 / 64], [0.6, 0.6, 0.6 + 1 / 64, 0.6 + 1 / 64]
    quads = []
    for desc in range(2):
        for samp in range(len(samplers)):
            for start in range(0, len(lods), 4):
                part = lods[start : start + 4]
                quads.append(dict(op=SAMPLE_LOD, desc=desc, samp=samp, s=s, t=t, lod=part))
                quads.append(dict(op=SAMPLE_BIAS, desc=desc, samp=samp, s=s, t=t, lod=part))
            # one texel of level 0 per pixel gives lambda_base 0 on the 64-wide texture
            quads.append(dict(op=SAMPLE, desc=desc, samp=samp, s=s, t=t))
            grad = [[1 / 64, 0.0, 0.0, 0.0, 1 / 64, 0.0], [POS_INF, 0.0, 0.0, 0.0, 1e-30, 0.0],
                    [1 / 64, 0.0, 0.0, 0.0, 1 / 128, 0.0], [NAN, NEG_INF, 0.0, 0.0, 0.0, 0.0]]
            quads.append(dict(op=SAMPLE_GRAD, desc=desc, samp=samp, s=s, t=t, grad=grad))
    beats = await run_warps(env, quads)

    # lambda of every SAMPLE_LOD lane, from the level of detail equations
    wrong = []
    for sent in beats:
        if sent.op != SAMPLE_LOD or not sent.lane_mask:
            continue
        samp = samplers[sent.samp_index]
        for lane, result in enumerate(sent.prediction.lanes):
            lam = spec_lambda(samp, sent.lod[lane])
            if (result.plan.lam, result.plan.linear) != (lam, bool(samp.mag_linear if lam <= 0 else samp.min_linear)):
                wrong.append(f"sampler {sent.samp_index} lod {sent.lod[lane]}: model plan {result.plan}, lambda {lam}")
    assert not wrong, f"{len(wrong)} lanes where the model's LOD differs from the equations: {wrong[:3]}"

    def plans(samp, op):
        return [lane.plan for b in beats if b.samp_index == samp and b.op == op for lane in b.prediction.lanes if lane]

    lambdas = {p.lam for p in plans(0, SAMPLE_LOD) + plans(0, SAMPLE_BIAS)}
    assert {0, 0xFFF} <= lambdas, f"lod_bias 0x7FFF gave lambdas {sorted(lambdas)}"
    assert all(p.lam == 0xFFF and p.linear for p in plans(2, SAMPLE)), "min_lod = max_lod = 0xFFF"
    assert all(p.lam == 0 and p.linear for p in plans(3, SAMPLE_GRAD)), "min_lod = max_lod = 0 magnifies"
    boundary = {(p.lam, p.linear) for p in plans(5, SAMPLE_LOD)}
    assert {(0, True), (1, False)} <= boundary, f"magnification boundary not met: {sorted(boundary)}"
    assert any(p.count == 16 for p in plans(7, SAMPLE_GRAD)), "no lane reached 16 probes"


def q88_of(value):
    # q88 of a cleaned FP32 input: NaN reads as zero and infinities saturate
    value = bits_to_f32(f32_bits(value))
    if value != value:
        return 0
    if value in (float("inf"), float("-inf")):
        return 32767 if value > 0 else -32768
    return max(-32768, min(32767, math.floor(value * 256)))


def spec_lambda(samp, lod):
    lam = max(-32768, min(32767, q88_of(lod) + samp.lod_bias))
    return min(max(lam, samp.min_lod), samp.max_lod)


# Small and odd-sized levels


def spec_level_layout(width, height, levels, tile_w, tile_h, block=1):
    """Level offsets and the layer stride, from the level, tile and line rules."""
    offsets, offset = [], 0
    for level in range(levels):
        w, h = max(1, width >> level), max(1, height >> level)
        w, h = -(-w // block), -(-h // block)
        offsets.append(offset)
        offset += 128 * -(-w // tile_w) * -(-h // tile_h)
    return offsets, offset


@cocotb.test()
async def test_small_and_odd_levels(dut):
    """1x1 and odd-sized levels under every address mode, linear and trilinear, and the documented 20x10 layout."""
    textures = [
        Descriptor(fmt=RGBA8, width=1, height=1),
        Descriptor(fmt=RGBA8, width=7, height=5, levels=3),
        Descriptor(fmt=RGBA8, view=VIEW_2D_ARRAY, width=20, height=10, layers=2, levels=3),
        Descriptor(fmt=RGBA8, width=1, height=16, levels=5),
        Descriptor(fmt=BC1, width=5, height=3, levels=3),
        Descriptor(fmt=RGBA16F, width=3, height=1, levels=2),
    ]
    samplers = [Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, address_u=mode, address_v=MODES[3 - mode],
                        border=BORDERS[0]) for mode in MODES]
    samplers.append(Sampler(mip_mode=MIP_NEAREST))
    samplers.append(Sampler(mag_linear=1, min_linear=1))
    samplers.append(Sampler(mag_linear=1, min_linear=1, address_u=ADDR_MIRROR, address_v=ADDR_MIRROR))
    env = await start_env(dut, textures, samplers, seed=954)

    # the example of the levels section, from the rules and from the model
    assert spec_level_layout(20, 10, 3, 8, 4) == ([0, 1152, 1664], 1792)
    assert level_offsets(textures[2]) == ([0, 1152, 1664], 1792)
    assert spec_level_layout(5, 3, 3, 4, 4, block=4) == level_offsets(textures[4])

    points = [0.0, 0.5, 1.0, -0.25, 1.25, 0.999, 2.0, -1.0]
    quads = []
    for desc in range(len(textures)):
        for samp in range(4):
            for lod in (0.0, 1.0, 1.5, 2.0, 2.5, 4.0):
                s = points[:4] if lod in (0.0, 2.0, 4.0) else points[4:]
                t = list(reversed(s))
                quads.append(dict(op=SAMPLE_LOD, desc=desc, samp=samp, s=s, t=t, r=[0.0, 1.0, 1.0, 0.4], lod=[lod] * 4))
    # 1x1 examples of the texel coordinates section, linear and nearest
    one = dict(op=SAMPLE_LOD, desc=0, s=[0.5, 0.0, 1.25, -7.3], t=[0.5, 0.0, 0.25, 3.9])
    quads += [one | dict(samp=4), one | dict(samp=5), one | dict(samp=6)]
    # level 2 of layer 1 of the 20x10 array: its only tile starts 1792 + 1664 bytes in
    quads.append(dict(op=SAMPLE_LOD, desc=2, samp=4, s=[0.1] * 4, t=[0.5] * 4, r=[1.0] * 4, lod=[2.0] * 4))
    beats = await run_warps(env, quads)

    # one texel whatever the weights, so every lane and filter returns the same value
    ones = [b for b in beats if b.desc_index == 0 and b.lane_mask and b.samp_index in (4, 5, 6) and b.op == SAMPLE_LOD
            and b.s == one["s"]]
    values = {tuple(lane_bits(b.result, lane)) for b in ones for lane in range(4)}
    assert len(values) == 1, f"1x1 level gave {len(values)} different values: {values}"

    line_va = textures[2].base + 1792 + 1664
    line_pa = env.mmu.translate(line_va)
    assert any(addr == line_pa for _, arid, addr, _ in env.memory.ar_log if arid < 0x80), (
        f"no fill of the line at VA {line_va:#x}, PA {line_pa:#x}"
    )


# The largest textures and descriptor fields at their limits

TOP_VA = 1 << 48


def spec_line(desc, tile_w, tile_h, layer, level, x, y):
    """VA of the line that holds texel (x, y), modulo 2^48 (uncompressed formats)."""
    offsets, stride = spec_level_layout(desc.width, desc.height, desc.levels, tile_w, tile_h)
    tiles_x = -(-max(1, desc.width >> level) // tile_w)
    return (desc.base + layer * stride + offsets[level] + 128 * ((y // tile_h) * tiles_x + x // tile_w)) % TOP_VA


def map_lines(env, rng, beats, textures):
    """Maps the 4 KiB page of every line the beats read to a fresh frame of random texels."""
    for sent in beats:
        for _ in range(100):
            prediction = env.model.predict(sent)
            missing = [va for va in prediction.lines if env.mmu.translate(va) is None]
            if not missing:
                break
            for va in missing:
                if env.mmu.translate(va) is None:
                    _, frame = env.layout._take(4096, 4096)
                    env.mmu.map_4k(va & ~0xFFF, frame)
                    fmt = textures[sent.desc_index].fmt
                    env.memory.write(frame, bytes(random_image(rng, fmt, 4096)))
        else:
            raise AssertionError("pages of a quad still unmapped")


@cocotb.test()
async def test_largest_textures(dut):
    """16384-texel levels with 15 levels, 2048 layers, a 16384 cube, and bases at the top of the 48-bit space."""
    rng = random.Random(955)
    array = Descriptor(fmt=RGBA16F, view=VIEW_2D_ARRAY, width=16384, height=16384, layers=2048, levels=15,
                       base=TOP_VA - (1 << 40))
    textures = [
        array,
        Descriptor(fmt=RGBA8, view=VIEW_CUBE, width=16384, height=16384, layers=6, levels=15, base=0x7FFF_0000_0000),
        Descriptor(fmt=RGBA8, width=16384, height=1, levels=15, base=0x1234_5600_0000),
        Descriptor(fmt=RGBA8, width=1, height=16384, levels=15, base=0x0000_0100_0000),
        Descriptor(fmt=BC1, width=16384, height=16384, levels=15, base=0x3000_0000_0000),
        # the second line of this texture wraps to VA 0
        Descriptor(fmt=RGBA8, width=16, height=4, base=TOP_VA - 128),
    ]
    samplers = [
        Sampler(mip_mode=MIP_NEAREST, max_lod=0xFFF),
        Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, max_aniso=16, max_lod=0xFFF),
        Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR, address_u=ADDR_MIRROR, address_v=ADDR_CLAMP, max_lod=0xFFF),
    ]
    env = await start_env(dut, textures, samplers, seed=955, walk_latency=10)
    assert all(desc.is_valid() for desc in textures)
    edge = 1 - 2.0**-20
    quads = []
    for desc in range(5):
        for samp in range(3):
            quads.append(dict(op=SAMPLE_LOD, desc=desc, samp=samp, s=[0.0, edge, 0.5, edge], t=[0.0, 0.0, edge, edge],
                              r=[0.0, 2047.0, 1e9, 1000.4], lod=[0.0, 13.5, 14.0, 7.25]))
            quads.append(dict(op=SAMPLE, desc=desc, samp=samp, s=[0.25, 0.25 + 2.0**-6, 0.25, 0.25 + 2.0**-6],
                              t=[0.7, 0.7, 0.7 + 2.0**-10, 0.7 + 2.0**-10], r=[2047.0] * 4))
    cube_directions = [(1.0, 1.0, 1.0), (-1.0, 0.0, 0.0), (0.0, -1.0, 1.0 - 2.0**-20), (0.0, 0.0, -1.0)]
    s, t, r = (list(axis) for axis in zip(*cube_directions))
    quads.append(dict(op=SAMPLE_LOD, desc=1, samp=1, s=s, t=t, r=r, lod=[0.0, 14.0, 3.5, 0.0]))
    quads.append(dict(op=SAMPLE_LOD, desc=5, samp=0, s=[0.25, 0.75, 0.49, 0.51], t=[0.5] * 4))
    # texels named by the address rule of the levels section, with their expected lines
    named = []
    for layer, level, x, y in ((2047, 0, 16383, 16383), (1024, 14, 0, 0), (0, 3, 1000, 2000), (1500, 9, 31, 0)):
        size = 16384 >> level
        quads.append(dict(op=SAMPLE_LOD, desc=0, samp=0, s=[(x + 0.5) / size] * 4, t=[(y + 0.5) / size] * 4,
                          r=[float(layer)] * 4, lod=[float(level)] * 4))
        named.append(spec_line(array, 4, 4, layer, level, x, y))
    map_lines(env, rng, [beat(0, 0, **quad) for quad in quads], textures)
    beats = await run_warps(env, quads, limit=200000)
    assert all(b.result.status == OK for b in beats)

    for va in named:
        pa = env.mmu.translate(va)
        assert pa is not None and any(addr == pa & ~0x7F for _, arid, addr, _ in env.memory.ar_log if arid < 0x80), (
            f"no fill for the line at VA {va:#x}"
        )
    low = [vpn for _, _, vpn in env.mmu.walk_log if vpn == 0]
    assert low, "no walk of page 0 for the texture that wraps past 2^48"


# Special texel values


@cocotb.test()
async def test_special_texels(dut):
    """NaN, infinite, denormal and large texels of RG16F, RGBA16F and R32F under nearest, linear and trilinear."""
    rng = random.Random(956)
    env = await start_env(dut, seed=956)
    textures = [Descriptor(fmt=fmt, width=16, height=16, levels=5) for fmt in (RG16F, RGBA16F, R32F)]
    for index, desc in enumerate(textures):
        env.layout.place_texture(desc, finite=False)
        env.layout.write_descriptor(index, desc)
    r32f = textures[2]
    specials = [0x47800000, 0x477FFFFF, 0x00000001, 0x80000000, NAN, NEG_INF, 0x0DA24260, 0xC7800000, 0x3F800000]
    for number, bits in enumerate(specials):
        va, size = element_address(r32f, 0, 0, number, 3)
        env.layout.write_va(va, bits.to_bytes(size, "little"))
    samplers = [Sampler(), Sampler(mag_linear=1, min_linear=1), Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR)]
    for index, samp in enumerate(samplers):
        env.layout.write_sampler(index, samp)
    await env.set_counts(len(textures), len(samplers))
    quads = []
    for desc in range(3):
        for samp in range(3):
            for _ in range(4):
                quads.append(dict(op=SAMPLE_LOD, desc=desc, samp=samp, s=[rng.random() for _ in range(4)],
                                  t=[rng.random() for _ in range(4)], lod=[rng.uniform(0, 4) for _ in range(4)]))
    # the directed R32F texels, alone and in pairs
    for number in range(len(specials)):
        s = (number + 0.5) / 16
        quads.append(dict(op=SAMPLE_LOD, desc=2, samp=0, s=[s] * 4, t=[3.5 / 16] * 4))
        quads.append(dict(op=SAMPLE_LOD, desc=2, samp=1, s=[s + 0.5 / 16, s, s + 0.25 / 16, s + 1 / 16],
                          t=[3.5 / 16, 3.25 / 16, 3.5 / 16, 4.0 / 16]))
    await run_warps(env, quads)
    infinite = [b for b in env.driver.sent if b.lane_mask and any(
        f16_bits_to_float(bits) in (float("inf"), float("-inf")) for lane in range(4) for bits in lane_bits(b.result, lane))]
    dut._log.info(f"{len(infinite)} beats with an infinite channel")
    assert infinite, "no infinite result, the special texels were not reached"


@cocotb.test()
async def test_64k_page_ignores_low_ppn_bits(dut):
    """The MMU answers 64 KiB pages with junk in the low four PPN bits, which the TMU must ignore."""
    rng = random.Random(957)
    textures = [Descriptor(fmt=RGBA8, width=256, height=256, levels=3), Descriptor(fmt=RGBA16F, width=64, height=64)]
    env = await start_env(dut, textures, [Sampler(mag_linear=1, min_linear=1, mip_mode=MIP_LINEAR)], seed=957, page=PAGE_64K)
    answer = env.mmu._answer
    junk = []

    def answer_with_junk(vpn):
        ppn, size, fault = answer(vpn)
        if size == PAGE_64K and not fault:
            # low PPN bits that no correct 64 KiB translation may use
            ppn |= (vpn & 0xF) ^ 0xF
            junk.append(vpn)
        return ppn, size, fault

    env.mmu._answer = answer_with_junk
    quads = []
    for _ in range(24):
        desc = rng.randrange(2)
        s, t = [rng.random() for _ in range(4)], [rng.random() for _ in range(4)]
        quads.append(dict(op=SAMPLE_LOD, desc=desc, s=s, t=t, lod=[rng.uniform(0, 2)] * 4))
    await run_warps(env, quads)
    assert junk, "no 64 KiB walk was answered"
