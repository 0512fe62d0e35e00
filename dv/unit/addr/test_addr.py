"""Unit tests of abt_addr against the addressing model."""
import random
import struct

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge

import addr_model as m

RESET_CYCLES = 5
F32_SPECIAL = {
    "nan": 0x7FC00000, "-nan": 0xFFC00001, "+inf": 0x7F800000, "-inf": 0xFF800000,
    "+den": 0x00000001, "-den": 0x80400000, "-zero": 0x80000000,
}


def read(signal):
    value = signal.value
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def f32(value):
    if isinstance(value, str):
        return F32_SPECIAL[value]
    return struct.unpack("<I", struct.pack("<f", value))[0]


def make_tex(fmt=m.RGBA8, view=m.VIEW_2D, width=16, height=16, layers=1, levels=1, base_line=0x1000):
    offsets, stride = m.level_table(fmt, width, height, levels)
    tex = m.zero(m.TEX)
    tex.update(format=fmt, view=view, width_m1=width - 1, height_m1=height - 1,
               layers_m1=layers - 1, levels_m1=levels - 1, base_line=base_line,
               layer_stride=stride, srgb=int(fmt == m.RGBA8 and base_line % 2 == 1))
    tex["level_offset"] = offsets + [0] * (15 - levels)
    return tex


def make_lane(s=0.5, t=0.5, linear=0, level=0, layer=0, probes=1, ds=0.0, dt=0.0, blend=0,
              level_frac=0, active=1):
    lane = m.zero(m.LANE_LOD)
    lane.update(active=active, s=f32(s), t=f32(t), linear=linear, level=level, layer=layer,
                probes=probes, probe_ds=f32(ds), probe_dt=f32(dt), blend=blend,
                level_frac=level_frac)
    return lane


def make_quad(tex, lanes, mode_u=m.WRAP, mode_v=m.WRAP, null=0, status=0, tag=0):
    quad = m.zero(m.QUAD_LOD)
    quad["id"].update(slot=tag % 32, beat=(tag // 32) % 8, warp_id=(tag * 7) % 64,
                      lane_mask=sum(lane["active"] << i for i, lane in enumerate(lanes)))
    quad.update(null_quad=null, status=status, desc_entry=tag % 64, samp_entry=(tag * 5) % 64)
    quad["tex"] = tex
    quad["samp"]["address_u"] = mode_u
    quad["samp"]["address_v"] = mode_v
    quad["lane"] = lanes
    quad["max_probes"] = max([lane["probes"] for lane in lanes if lane["active"]] or [1])
    return quad


class Bench:
    """Drives quads and collects sub-passes. Between quads the input holds the last quad,
    unless idle gives the word to drive there in every cycle without a valid quad."""

    def __init__(self, dut, ready_chance=1.0, gap_chance=0.0, seed=1, idle=None):
        self.dut = dut
        self.ready_chance = ready_chance
        self.gap_chance = gap_chance
        self.rng = random.Random(seed)
        self.idle = idle
        self.subs = []
        self.words = []
        self.cycles = 0

    async def start(self, clock=True):
        # Reset goes low at once, ahead of the simulator's first evaluation, because an
        # input that starts from a random value can give an edge there, and the checkers
        # sample every edge with reset high
        self.dut.rst_n.value = Immediate(0)
        if clock:
            cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        self.dut.quad_valid.value = 0
        self.dut.quad_data.value = self.idle() if self.idle else 0
        self.dut.sub_ready.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(self.dut.clk)
            if self.idle:
                self.dut.quad_data.value = self.idle()
        self.dut.rst_n.value = 1

    async def run(self, quads, limit=None):
        expected = [p for q in quads for p in m.expected_passes(q)]
        limit = limit or 200 + 40 * len(expected)
        pending = list(quads)
        current = None
        passes_seen = 0
        accept_cycles = []
        for cycle in range(limit):
            await RisingEdge(self.dut.clk)
            self.dut.sub_ready.value = int(self.rng.random() < self.ready_chance)
            if current is None and pending and self.rng.random() >= self.gap_chance:
                current = pending.pop(0)
                self.dut.quad_data.value = m.pack(m.QUAD_LOD, current)
            elif current is None and self.idle:
                self.dut.quad_data.value = self.idle()
            self.dut.quad_valid.value = int(current is not None)
            await ReadOnly()
            if current is not None and read(self.dut.quad_ready):
                accept_cycles.append(cycle)
                current = None
            if read(self.dut.sub_valid) and read(self.dut.sub_ready):
                word = read(self.dut.sub_data)
                sub = m.unpack(m.SUBPASS, word)
                self.subs.append((cycle, sub))
                self.words.append((cycle, word))
                passes_seen += sub["mark"]["last_sub"]
            if passes_seen == len(expected) and not pending and current is None:
                break
        await RisingEdge(self.dut.clk)
        self.dut.quad_valid.value = 0
        if self.idle:
            self.dut.quad_data.value = self.idle()
        assert passes_seen == len(expected), f"{passes_seen} passes out of {len(expected)} expected"
        self.cycles = cycle
        return check(expected, [s for _, s in self.subs]), accept_cycles


def tally(expected):
    """Kinds of texels and passes the model expects, for the test log."""
    counts = {"line": 0, "border": 0, "corner": 0, "null": 0, "conflict": 0}
    for want in expected:
        counts["null"] += want.null_pass
        counts["conflict"] += want.conflicts()
        for ref in want.texel:
            if ref["valid"]:
                counts["border" if ref["border"] else "corner" if ref["corner"] else "line"] += 1
    return counts


def check(expected, subs):
    """Compare sub-passes with the model's passes; returns the number of split passes."""
    position = 0
    splits = 0
    for number, want in enumerate(expected):
        group = []
        while True:
            assert position < len(subs), f"pass {number}: sub-passes missing"
            group.append(subs[position])
            position += 1
            if group[-1]["mark"]["last_sub"]:
                break
        where = f"pass {number} (quad tag {want.info['id']})"
        assert len(group) <= m.TEXELS, f"{where}: {len(group)} sub-passes"
        if len(group) > 1:
            splits += 1
        if not want.conflicts():
            assert len(group) == 1, f"{where}: split without a conflict"
        seen = [0] * m.TEXELS
        for index, sub in enumerate(group):
            mark = sub["mark"]
            assert mark["first_sub"] == int(index == 0), f"{where}: first_sub"
            assert mark["last_sub"] == int(index == len(group) - 1), f"{where}: last_sub"
            assert mark["last_pass"] == want.last_pass, f"{where}: last_pass"
            assert mark["null_pass"] == want.null_pass, f"{where}: null_pass"
            assert sub["info"] == want.info, f"{where}: info {sub['info']} != {want.info}"
            used = {}
            for k, ref in enumerate(sub["texel"]):
                if not ref["valid"]:
                    continue
                seen[k] += 1
                exp = want.texel[k]
                assert exp["valid"], f"{where}: texel {k} not expected"
                assert ref == exp, f"{where}: texel {k} {ref} != {exp}"
                if not m.needs_line(ref):
                    continue
                assert sub["line_valid"] >> ref["line"] & 1, f"{where}: texel {k} line missing"
                assert sub["line_va"][ref["line"]] == want.va[k], \
                    f"{where}: texel {k} line {sub['line_va'][ref['line']]:#x} != {want.va[k]:#x}"
                assert used.setdefault(ref["bank"], want.va[k]) == want.va[k], \
                    f"{where}: data bank {ref['bank']} holds two lines"
            lines = {ref["line"] for ref in sub["texel"] if m.needs_line(ref)}
            assert sub["line_valid"] == sum(1 << b for b in lines), f"{where}: stray line"
        for k in range(m.TEXELS):
            assert seen[k] == want.texel[k]["valid"], f"{where}: texel {k} sent {seen[k]} times"
    assert position == len(subs), "extra sub-passes"
    return splits


async def run_quads(dut, quads, **options):
    bench = Bench(dut, **options)
    await bench.start()
    splits, _ = await bench.run(quads)
    counts = tally([p for q in quads for p in m.expected_passes(q)])
    dut._log.info(f"{len(quads)} quads, {len(bench.subs)} sub-passes, {splits} split passes, texels and "
                  f"passes {counts}")
    return splits


EDGE_COORDS = [0.0, 0.25, 0.5, 0.75, 1.0, 1.25, 1.5, 2.0, -0.5, -0.25, -1e-30, 1e-30, 0.99999994,
               -1.0, 3.0, 2.9999998, -2.0000002, 1e9, -1e9]


@cocotb.test()
async def test_one_texel_level(dut):
    """Texel centres and half-texel edges of a 1x1 level under every mode."""
    quads = []
    tag = 0
    big = make_tex(m.RGBA8, m.VIEW_2D, 16384, 16384, levels=15, base_line=0x1FF_FFFF_FF00)
    for tex, level in ((make_tex(m.RGBA8, m.VIEW_2D, 1, 1), 0), (big, 14)):
        for mode in (m.WRAP, m.MIRROR, m.CLAMP, m.BORDER):
            for linear in (0, 1):
                for n in range(0, len(EDGE_COORDS), 4):
                    coords = (EDGE_COORDS[n:n + 4] * 4)[:4]
                    lanes = [make_lane(s, EDGE_COORDS[-1 - i], linear, level) for i, s in enumerate(coords)]
                    quads.append(make_quad(tex, lanes, mode, mode, tag=tag))
                    tag += 1
    await run_quads(dut, quads)


@cocotb.test()
async def test_special_coordinates(dut):
    """NaN, infinities, denormals and negative zero under every mode."""
    quads = []
    names = list(F32_SPECIAL)
    tex = make_tex(m.RGBA8, m.VIEW_2D, 20, 10, levels=3)
    for mode in (m.WRAP, m.MIRROR, m.CLAMP, m.BORDER):
        for linear in (0, 1):
            for n in range(len(names)):
                lanes = [make_lane(names[(n + i) % len(names)], names[(n + 2 * i + 1) % len(names)],
                                   linear, level=i % 3) for i in range(4)]
                quads.append(make_quad(tex, lanes, mode, (mode + n) % 4, tag=n))
            lanes = [make_lane(0.3, 0.6, linear, probes=4, ds=ds) for ds in ("nan", "+inf", "-den", 1e30)]
            quads.append(make_quad(tex, lanes, mode, mode))
    await run_quads(dut, quads)


@cocotb.test()
async def test_clamp_border_edges(dut):
    """Edges of non-power-of-two levels under clamp and border."""
    quads = []
    rng = random.Random(3)
    for width, height in ((5, 3), (20, 10), (13, 1), (1, 7), (100, 37)):
        tex = make_tex(m.RGBA8, m.VIEW_2D, width, height, levels=1)
        points = []
        for size in (width, height):
            points.append([e / size for e in (0, 0.5, 1, size - 1, size - 0.5, size)]
                          + [(e + 1 / 512) / size for e in (0, 0.5, size - 0.5)]
                          + [(e - 1 / 512) / size for e in (0, 0.5, size - 0.5)])
        for mode in (m.CLAMP, m.BORDER, m.WRAP, m.MIRROR):
            for linear in (0, 1):
                for n in range(0, 12, 4):
                    lanes = [make_lane(points[0][n + i], rng.choice(points[1]), linear) for i in range(4)]
                    quads.append(make_quad(tex, lanes, mode, (mode + linear) % 4))
    await run_quads(dut, quads)


@cocotb.test()
async def test_levels_and_layers(dut):
    """Level 14, deep arrays and line addresses that wrap at 2^41."""
    quads = []
    rng = random.Random(4)
    for fmt in (m.RGBA8, m.RGBA16F, m.BC1, m.BC3):
        tex = make_tex(fmt, m.VIEW_2D_ARRAY, 16384, 64, layers=2048, levels=15,
                       base_line=(1 << 41) - 0x12345)
        for level in (0, 5, 6, 13, 14):
            lanes = [make_lane(rng.uniform(-1, 2), rng.uniform(-1, 2), rng.randint(0, 1), level,
                               layer=rng.choice((0, 1, 1000, 2047))) for _ in range(4)]
            quads.append(make_quad(tex, lanes, rng.randint(0, 3), rng.randint(0, 3)))
    await run_quads(dut, quads)


@cocotb.test()
async def test_formats(dut):
    """Tiles and banks of every format."""
    quads = []
    rng = random.Random(5)
    for fmt in range(10):
        for width, height in ((64, 64), (37, 21), (300, 5), (16, 16)):
            tex = make_tex(fmt, m.VIEW_2D, width, height, levels=2)
            for _ in range(6):
                lanes = [make_lane(rng.uniform(0, 1), rng.uniform(0, 1), rng.randint(0, 1),
                                   rng.randint(0, 1)) for _ in range(4)]
                quads.append(make_quad(tex, lanes, rng.randint(0, 3), rng.randint(0, 3)))
    await run_quads(dut, quads, ready_chance=0.7, seed=5)


@cocotb.test()
async def test_anisotropic_trilinear(dut):
    """Probe counts 1 to 16 per lane, blending lanes and lanes that sit out passes."""
    quads = []
    rng = random.Random(6)
    tex = make_tex(m.RGBA8, m.VIEW_2D_ARRAY, 256, 128, layers=4, levels=8)
    for n in range(1, 17):
        lanes = []
        for lane in range(4):
            probes = n if lane == 0 else rng.randint(1, n)
            level = rng.randint(0, 6)
            lanes.append(make_lane(rng.uniform(-0.5, 1.5), rng.uniform(-0.5, 1.5), rng.randint(0, 1),
                                   level, layer=rng.randint(0, 3), probes=probes,
                                   ds=rng.uniform(-0.3, 0.3), dt=rng.uniform(-0.3, 0.3),
                                   blend=rng.randint(0, 1), level_frac=rng.randint(0, 255),
                                   active=int(lane == 0 or rng.random() < 0.8)))
        quads.append(make_quad(tex, lanes, rng.randint(0, 3), rng.randint(0, 3), tag=n))
    await run_quads(dut, quads, ready_chance=0.6, gap_chance=0.2, seed=6)


def split_quads():
    quads = []
    rng = random.Random(7)
    for width in (10, 9, 3, 24, 17):
        tex = make_tex(m.RGBA8, m.VIEW_2D, width, width, levels=1)
        lanes = [make_lane(1 - 0.25 / width, 1 - 0.25 / width, 1) for _ in range(4)]
        quads.append(make_quad(tex, lanes, m.WRAP, m.WRAP))
        lanes = [make_lane(rng.random(), rng.random(), 1) for _ in range(4)]
        quads.append(make_quad(tex, lanes, m.WRAP, m.MIRROR))
    tex = make_tex(m.RGBA8, m.VIEW_2D, 1024, 1024, levels=1)
    for _ in range(20):
        lanes = [make_lane(rng.random(), rng.random(), 1) for _ in range(4)]
        quads.append(make_quad(tex, lanes, m.WRAP, m.WRAP))
    return quads


@cocotb.test()
async def test_split(dut):
    """Footprints across the seam of odd wrapped levels and lanes far apart."""
    splits = await run_quads(dut, split_quads(), ready_chance=0.8, seed=7)
    assert splits > 10, "the split cases did not split"


@cocotb.test()
async def test_cube_seams(dut):
    """Footprints across every edge and corner of every face, 1x1 faces included."""
    quads = []
    rng = random.Random(10)
    edges = [0.0, 1e-7, 0.25, 0.5, 0.999, 0.9999999, 1.0, -0.1, 1.1, "+inf", "-inf"]
    for size, levels in ((1, 1), (2, 2), (5, 1), (16, 5), (64, 7)):
        for fmt in (m.RGBA8, m.RGBA16F, m.BC1, m.BC2):
            tex = make_tex(fmt, m.VIEW_CUBE, size, size, layers=6, levels=levels, base_line=0x7_0000)
            for face in range(6):
                lanes = []
                for lane in range(4):
                    level = rng.randint(0, levels - 1)
                    lanes.append(make_lane(rng.choice(edges), rng.choice(edges), int(lane != 3), level,
                                           layer=face, blend=int(level < levels - 1 and rng.random() < 0.5),
                                           probes=rng.choice((1, 1, 3)), ds=rng.uniform(-0.5, 0.5),
                                           dt=rng.uniform(-0.5, 0.5)))
                quads.append(make_quad(tex, lanes, rng.randint(0, 3), rng.randint(0, 3), tag=face))
    await run_quads(dut, quads, ready_chance=0.8, seed=10)


@cocotb.test()
async def test_null_quads(dut):
    """Null quads, error quads and quads without an active lane make one null pass."""
    tex = make_tex(m.RGBA16F, m.VIEW_2D, 8, 8, levels=2)
    full = [make_lane(0.3, 0.3, 1, 0, probes=3, ds=0.1, blend=1) for _ in range(4)]
    quads = [
        make_quad(tex, full, null=1, tag=1),
        make_quad(tex, full, status=1, tag=2),
        make_quad(tex, full, status=3, tag=3),
        make_quad(tex, [make_lane(active=0) for _ in range(4)], tag=4),
        make_quad(tex, full, tag=5),
        make_quad(tex, full, null=1, tag=6),
    ]
    await run_quads(dut, quads, ready_chance=0.5, seed=8)


def random_quad(rng, tag):
    fmt = rng.randrange(13)
    view = rng.choice((m.VIEW_2D, m.VIEW_2D_ARRAY, m.VIEW_CUBE))
    kind = rng.random()
    if kind < 0.5:
        width, height = rng.randint(1, 40), rng.randint(1, 40)
    elif kind < 0.8:
        width, height = 1 << rng.randint(0, 14), 1 << rng.randint(0, 14)
    else:
        width, height = rng.randint(1, 16384), rng.randint(1, 16384)
    if view == m.VIEW_CUBE:
        height = width
    levels = rng.randint(1, max(width, height).bit_length())
    layers = {m.VIEW_2D: 1, m.VIEW_CUBE: 6}.get(view) or rng.choice((1, 2, 6, rng.randint(1, 2048)))
    tex = make_tex(fmt, view, width, height, layers, levels, rng.getrandbits(41))
    lanes = []
    aniso = rng.random() < 0.3
    for _ in range(4):
        level = rng.randint(0, levels - 1)
        blend = int(level < levels - 1 and rng.random() < 0.3)
        coords = [rng.choice((rng.uniform(-4, 5), rng.uniform(0, 1), rng.random() * 2 ** rng.randint(-30, 30)
                              * rng.choice((-1, 1)), rng.choice(list(F32_SPECIAL))))
                  if rng.random() < 0.2 else rng.uniform(-1.5, 2.5) for _ in range(2)]
        steps = [rng.uniform(-2, 2) * 2 ** rng.randint(-12, 2) for _ in range(2)]
        lanes.append(make_lane(coords[0], coords[1], rng.randint(0, 1), level,
                               rng.randint(0, layers - 1), rng.randint(1, 16) if aniso else 1,
                               steps[0], steps[1], blend, rng.randint(0, 255),
                               int(rng.random() < 0.9)))
    null = int(rng.random() < 0.05)
    status = rng.choice((0,) * 19 + (1,))
    return make_quad(tex, lanes, rng.randint(0, 3), rng.randint(0, 3), null, status, tag)


@cocotb.test()
async def test_random(dut):
    """Random textures, samplers and lanes on fixed seeds, with back-pressure."""
    for seed in (11, 12, 13):
        rng = random.Random(seed)
        quads = [random_quad(rng, n) for n in range(250)]
        bench = Bench(dut, ready_chance=rng.choice((0.5, 0.9, 1.0)), gap_chance=0.1, seed=seed)
        await bench.start(clock=seed == 11)
        splits, _ = await bench.run(quads)
        dut._log.info(f"seed {seed}: {len(quads)} quads, {len(bench.subs)} sub-passes, {splits} split")


@cocotb.test()
async def test_throughput(dut):
    """Single-pass quads without conflicts go through at one per clock."""
    rng = random.Random(9)
    tex = make_tex(m.RGBA8, m.VIEW_2D, 256, 256, levels=1)
    quads = []
    for n in range(200):
        s, t = rng.random(), rng.random()
        lanes = [make_lane(s + dx / 256, t + dy / 256, 1) for dx, dy in ((0, 0), (1, 0), (0, 1), (1, 1))]
        quads.append(make_quad(tex, lanes, m.CLAMP, m.CLAMP, tag=n))
    bench = Bench(dut, ready_chance=1.0, seed=9)
    await bench.start()
    splits, accepted = await bench.run(quads)
    assert splits == 0
    span = accepted[-1] - accepted[0]
    assert span == len(quads) - 1, f"{len(quads)} quads accepted over {span + 1} cycles"
    first, last = bench.subs[0][0], bench.subs[-1][0]
    assert last - first == len(quads) - 1, f"sub-passes over {last - first + 1} cycles"


def with_unused(quad, fill):
    """The quad with lane fields that no pass reads set by fill(width): every field of an
    inactive lane but its active bit, and every lane field of a null quad. The active lanes
    of an error quad keep theirs, because the input contract still holds for them."""
    quad = m.unpack(m.QUAD_LOD, m.pack(m.QUAD_LOD, quad))
    lane_bits = m.width_of(m.LANE_LOD)
    for number, lane in enumerate(quad["lane"]):
        if quad["null_quad"] or not lane["active"]:
            unused = m.unpack(m.LANE_LOD, fill(lane_bits))
            unused["active"] = unused["active"] if quad["null_quad"] else 0
            quad["lane"][number] = unused
    return quad


@cocotb.test()
async def test_unloaded_data(dut):
    """Random idle input data and random unused lane fields leave every sub-pass unchanged.

    Each stimulus runs once with zeros on the idle input and in the unused lane fields and
    then once per seed with random bits there. Every run must match the model, and every
    sub-pass must leave in the same cycle with the same bits as in the zero run.
    """
    width = m.width_of(m.QUAD_LOD)
    rng = random.Random(14)
    mixed = []
    for n in range(60):
        quad = random_quad(rng, n)
        for lane in quad["lane"]:
            lane["active"] &= int(rng.random() < 0.7)
        quad["max_probes"] = max([lane["probes"] for lane in quad["lane"] if lane["active"]] or [1])
        quad["id"]["lane_mask"] = sum(lane["active"] << i for i, lane in enumerate(quad["lane"]))
        mixed.append(quad)
    stimuli = (("split", split_quads(), 0.8, 0.0, 7), ("mixed", mixed, 0.7, 0.3, 15))
    first = True
    for name, quads, ready_chance, gap_chance, seed in stimuli:
        runs = {}
        for fill_seed in (None, 1, 2, 3, 4, 5):
            fill = random.Random(fill_seed).getrandbits if fill_seed else (lambda bits: 0)
            fill_quads = [with_unused(q, fill) for q in quads]
            bench = Bench(dut, ready_chance, gap_chance, seed, idle=lambda fill=fill: fill(width))
            await bench.start(clock=first)
            first = False
            await bench.run(fill_quads)
            runs[fill_seed] = bench.words
        for fill_seed, words in runs.items():
            assert len(words) == len(runs[None]), f"{name}, seed {fill_seed}: {len(words)} sub-passes"
            for number, ((cycle, word), (zero_cycle, zero_word)) in enumerate(zip(words, runs[None])):
                assert cycle == zero_cycle, f"{name}, seed {fill_seed}: sub-pass {number} in cycle {cycle}"
                assert word == zero_word, (f"{name}, seed {fill_seed}: sub-pass {number} differs in bits "
                                           f"{word ^ zero_word:#x}")
        dut._log.info(f"{name}: {len(quads)} quads, {len(runs[None])} sub-passes, equal in 6 runs")
