"""Decode and filter bench: random passes against the model of the sampling arithmetic."""
import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import filter_model as model

LANES = 4
TEXELS = 16
ENTRIES = 64
STATUS_OK, STATUS_DESC_ERROR, STATUS_BUS_ERROR, STATUS_XLATE_FAULT, STATUS_DATA_ERROR = range(5)

# Field lists of the packed structs, most significant first
LANE_WEIGHT = [("active", 1), ("linear", 1), ("alpha", 8), ("beta", 8), ("coarse", 1), ("blend", 1),
               ("level_frac", 8), ("probes", 5)]
TEXEL_REF = [("valid", 1), ("border", 1), ("corner", 1), ("line", 2), ("bank", 3), ("word", 1), ("half", 1),
             ("block_texel", 4)]
QUAD_ID = [("slot", 5), ("beat", 3), ("warp_id", 6), ("lane_mask", 4), ("desc_index", 16)]


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), (name, value)
        word = (word << width) | value
    return word


def pack_array(items, width):
    """Packed array [n-1:0]: element 0 in the low bits."""
    word = 0
    for index, item in enumerate(items):
        word |= item << (index * width)
    return word


def pack_pass(p):
    mark = (p["first_sub"] << 3) | (p["last_sub"] << 2) | (p["last_pass"] << 1) | p["null_pass"]
    quad_id = pack(QUAD_ID, p["id"])
    weights = pack_array([pack(LANE_WEIGHT, w) for w in p["weight"]], 33)
    info = quad_id
    for value, width in ((p["status"], 3), (p["desc_entry"], 6), (p["samp_entry"], 6), (p["format"], 4),
                         (p["srgb"], 1)):
        info = (info << width) | value
    info = (info << (33 * LANES)) | weights
    texels = pack_array([pack(TEXEL_REF, t) for t in p["texel"]], 14)
    raw = pack_array(p["raw"], 128)
    word = mark
    id_width = sum(width for _, width in QUAD_ID)
    for value, width in ((info, id_width + 3 + 6 + 6 + 4 + 1 + 33 * LANES), (p["xlate_fault"], 1), (p["fault_va"], 48),
                         (texels, 14 * TEXELS), (raw, 128 * TEXELS)):
        word = (word << width) | value
    return word


def unpack_result(word):
    data = word & ((1 << 256) - 1)
    word >>= 256
    fault_va = word & ((1 << 48) - 1)
    word >>= 48
    xlate = word & 1
    word >>= 1
    status = word & 7
    word >>= 3
    return {"id": word, "status": status, "xlate_fault": xlate, "fault_va": fault_va, "data": data}


def random_half(rng, special):
    if special and rng.random() < 0.15:
        return rng.choice([0x7C00, 0xFC00, 0x7E00, 0x7C01, 0x0000, 0x8000, 0x0001, 0x83FF])
    exponent = rng.randrange(0, 31)
    return (rng.randrange(2) << 15) | (exponent << 10) | rng.randrange(1024)


def random_single(rng, special):
    if special and rng.random() < 0.15:
        return rng.choice([0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0x00000001, 0x807FFFFF, 0, 0x80000000])
    if rng.random() < 0.05:
        return rng.randrange(2) << 31 | rng.randrange(1 << 23)
    if special and rng.random() < 0.4:
        # Around 2^16, where R32F turns into infinity, and below 2^-50, where it is flushed
        exponent = rng.choice([rng.randrange(140, 146), rng.randrange(70, 80), rng.randrange(232, 255)])
        return (rng.randrange(2) << 31) | (exponent << 23) | rng.randrange(1 << 23)
    # Small values lose product bits below the accumulator LSB
    exponent = rng.randrange(60, 143)
    return (rng.randrange(2) << 31) | (exponent << 23) | rng.randrange(1 << 23)


def random_texel_bits(rng, fmt, special):
    if fmt == model.FMT_RG16F:
        return random_half(rng, special) | (random_half(rng, special) << 16)
    if fmt == model.FMT_RGBA16F:
        return sum(random_half(rng, special) << (16 * c) for c in range(4))
    if fmt == model.FMT_R32F:
        return random_single(rng, special)
    return rng.getrandbits(32)


class Quad:
    """One quad as passes, with the expected result computed lane by lane."""

    def __init__(self, rng, serial, borders, kind, bad_borders=frozenset(), directed=None, written=None):
        self.rng = rng
        self.bad_borders = bad_borders
        self.uses_border = False
        self.border_error = None
        self.bound_errors = []
        self.passes = []
        self.id = {"slot": serial % 32, "beat": serial % 8, "warp_id": rng.randrange(64),
                   "lane_mask": rng.randrange(16), "desc_index": rng.randrange(1 << 16)}
        self.desc_entry = rng.randrange(ENTRIES)
        self.samp_entry = rng.randrange(ENTRIES)
        # A sampler entry whose border colour was never written is used by no border texel
        self.border_ok = written is None or self.samp_entry in written
        self.borders = borders
        self.kind = kind
        fmt_choices = [model.FMT_RGBA8, model.FMT_RGB10A2, model.FMT_RG16F, model.FMT_RGBA16F, model.FMT_R32F]
        if kind in ("nearest", "bilinear", "trilinear", "cube"):
            fmt_choices += [model.FMT_BC1, model.FMT_BC2, model.FMT_BC3, model.FMT_BC4, model.FMT_BC5]
        self.format = rng.choice(fmt_choices)
        srgb_formats = (model.FMT_RGBA8, model.FMT_BC1, model.FMT_BC2, model.FMT_BC3)
        self.srgb = int(self.format in srgb_formats and rng.random() < 0.4)
        self.special = kind == "special"
        self.directed = directed or {}
        self.texel_bits = list(self.directed.get("texel_bits", []))
        self.fractions = self.directed.get("fractions")
        if directed:
            self.format = directed["format"]
            self.srgb = 0
            self.id["lane_mask"] = 0xF
        if kind == "null":
            self.build_null()
        else:
            self.build()

    def base_pass(self):
        return {"first_sub": 1, "last_sub": 1, "last_pass": 0, "null_pass": 0, "id": self.id,
                "status": STATUS_OK, "desc_entry": self.desc_entry, "samp_entry": self.samp_entry,
                "format": self.format, "srgb": self.srgb, "weight": [{} for _ in range(LANES)],
                "xlate_fault": 0, "fault_va": 0, "texel": [{} for _ in range(TEXELS)],
                "raw": [self.rng.getrandbits(128) for _ in range(TEXELS)]}

    def build_null(self):
        p = self.base_pass()
        p["null_pass"] = 1
        p["last_pass"] = 1
        p["status"] = self.rng.choice([STATUS_OK, STATUS_DESC_ERROR, STATUS_XLATE_FAULT])
        self.passes = [p]
        self.expected = {"id": pack(QUAD_ID, self.id), "status": p["status"], "xlate_fault": 0, "fault_va": 0,
                         "data": 0}

    def place_texel(self, p, texel_index):
        """Fills one texel reference and its bank row, and returns its channel values and float64 values."""
        rng = self.rng
        ref = {"valid": 1, "line": rng.randrange(4), "bank": rng.randrange(8), "word": rng.randrange(2),
               "half": rng.randrange(2)}
        if self.format == model.FMT_RGBA16F:
            ref["half"] = 0
        if rng.random() < 0.1 and self.kind != "cube" and not self.directed and self.border_ok:
            ref["border"] = 1
        p["texel"][texel_index] = ref
        if self.format >= model.FMT_BC1:
            return self.place_block(p, texel_index, ref)
        bits = self.texel_bits.pop(0) if self.texel_bits else random_texel_bits(rng, self.format, self.special)
        row = p["raw"][texel_index]
        offset = 64 * ref["word"] + (32 * ref["half"] if self.format != model.FMT_RGBA16F else 0)
        width = 64 if self.format == model.FMT_RGBA16F else 32
        row &= ~(((1 << width) - 1) << offset)
        row |= bits << offset
        p["raw"][texel_index] = row
        if ref.get("border"):
            return self.border_texel()
        return model.decode(self.format, self.srgb, bits), model.decode64(self.format, self.srgb, bits)

    def border_texel(self):
        self.uses_border = True
        border = self.borders[self.samp_entry]
        return model.border_values(border, self.format, self.srgb), model.border64(border)

    def place_block(self, p, texel_index, ref):
        rng = self.rng
        ref["half"] = 0
        ref["block_texel"] = rng.randrange(16)
        if self.format in (model.FMT_BC1, model.FMT_BC4):
            block = rng.getrandbits(64)
            row = p["raw"][texel_index] & ~((2**64 - 1) << (64 * ref["word"]))
            p["raw"][texel_index] = row | (block << (64 * ref["word"]))
        else:
            block = rng.getrandbits(128)
            p["raw"][texel_index] = block
        if ref.get("border"):
            return self.border_texel()
        return (model.decode_bc(self.format, self.srgb, block, ref["block_texel"]),
                model.decode_bc64(self.format, self.srgb, block, ref["block_texel"]))

    def check_bound(self, halves, floats, exact):
        """The float64 bound on every channel that the specification says it covers."""
        for channel, (half, f) in enumerate(zip(halves, floats)):
            if exact.nan[channel] or exact.pos_inf[channel] or exact.neg_inf[channel]:
                continue
            if not math.isfinite(f) or abs(f) > 65504:
                continue
            if self.srgb and channel < 3 and exact.negative[channel]:
                continue
            unorm8 = model.denominators(self.format, self.srgb)[channel] == 255
            if not model.within_bound(half, f, unorm8):
                self.bound_errors.append((self.format, self.srgb, channel, hex(half), f))

    def build(self):
        rng = self.rng
        kind = self.kind
        max_probes = 1 if kind in ("nearest", "bilinear", "special", "cube") and rng.random() < 0.7 \
            else rng.randrange(1, 17)
        lanes = []
        for lane in range(LANES):
            active = bool(self.id["lane_mask"] >> lane & 1)
            lanes.append({
                "active": active,
                "linear": int(kind != "nearest" and rng.random() < 0.8),
                "probes": rng.randrange(1, max_probes + 1) if active else 0,
                "blend": int(kind in ("trilinear", "special", "cube") and rng.random() < 0.6),
                "frac": rng.randrange(1, 256),
            })
            if self.directed:
                lanes[-1].update(self.directed["lane"])
        active_lanes = [l for l in lanes if l["active"]]
        quad_probes = max([l["probes"] for l in active_lanes], default=1)
        two_levels = any(l["blend"] for l in active_lanes)
        lanes_exact = [model.Lane() for _ in range(LANES)]
        lanes_float = [model.Lane64() for _ in range(LANES)]
        status = STATUS_OK
        xlate = 0
        fault_va = 0
        for probe in range(1, quad_probes + 1):
            for coarse in ([0, 1] if two_levels else [0]):
                p = self.base_pass()
                if kind == "errors" and rng.random() < 0.3:
                    p["status"] = rng.choice([STATUS_BUS_ERROR, STATUS_DATA_ERROR])
                    if status == STATUS_OK or (status == STATUS_DATA_ERROR and p["status"] == STATUS_BUS_ERROR):
                        status = p["status"]
                if kind == "errors" and rng.random() < 0.1:
                    p["xlate_fault"] = 1
                    p["status"] = STATUS_XLATE_FAULT
                    p["fault_va"] = rng.getrandbits(48)
                    if not xlate:
                        fault_va = p["fault_va"]
                    xlate = 1
                for lane, info in enumerate(lanes):
                    in_pass = info["active"] and probe <= info["probes"] and (not coarse or info["blend"])
                    if not in_pass:
                        continue
                    alpha = rng.randrange(256) if info["linear"] else 0
                    beta = rng.randrange(256) if info["linear"] else 0
                    if info["linear"] and rng.random() < 0.15:
                        alpha = 0
                    if self.fractions:
                        alpha, beta = self.fractions[(probe - 1, coarse)]
                    p["weight"][lane] = {"active": 1, "linear": info["linear"], "alpha": alpha, "beta": beta,
                                         "coarse": coarse, "blend": info["blend"], "level_frac": info["frac"],
                                         "probes": info["probes"]}
                    taps = 4 if info["linear"] else 1
                    placed = [self.place_texel(p, lane * 4 + j) for j in range(taps)]
                    texels = [values for values, _ in placed]
                    floats = [values for _, values in placed]
                    corner = None
                    if info["linear"] and kind == "cube" and rng.random() < 0.5:
                        corner = rng.randrange(4)
                        p["texel"][lane * 4 + corner]["corner"] = 1
                    level = 256
                    if info["blend"]:
                        level = info["frac"] if coarse else 256 - info["frac"]
                    lanes_exact[lane].add(texels, info["linear"], alpha, beta, level, corner)
                    lanes_float[lane].add(floats, info["linear"], alpha, beta, level, corner)
                self.passes.append(p)
        self.passes[-1]["last_pass"] = 1
        if xlate:
            status = STATUS_XLATE_FAULT
        if self.uses_border and self.samp_entry in self.bad_borders:
            upstream_data = any(p["status"] == STATUS_DATA_ERROR for p in self.passes)
            if status == STATUS_OK:
                status = STATUS_DATA_ERROR
            record = int(status == STATUS_DATA_ERROR and not upstream_data)
            self.border_error = (record, self.desc_entry, self.samp_entry, pack(QUAD_ID, self.id))
        data = 0
        denominators = model.denominators(self.format, self.srgb)
        for lane, info in enumerate(lanes):
            if not info["active"] or status != STATUS_OK:
                continue
            lanes_exact[lane].probes = info["probes"]
            lanes_float[lane].probes = info["probes"]
            halves = lanes_exact[lane].result(denominators)
            for channel, half in enumerate(halves):
                data |= half << (16 * (4 * lane + channel))
            self.check_bound(halves, lanes_float[lane].result(), lanes_exact[lane])
        self.expected = {"id": pack(QUAD_ID, self.id), "status": status, "xlate_fault": xlate,
                         "fault_va": fault_va, "data": data}


def start_clock(dut):
    """Reset is driven low before the first rising edge, because the port starts at a random
    value and the bound checkers are only disabled while it is low."""
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))


async def reset(dut, cycles=4):
    dut.in_valid.value = 0
    dut.out_ready.value = 0
    dut.border_valid.value = 0
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)


async def load_borders(dut, borders, written=None):
    for entry, color in enumerate(borders):
        if written is not None and entry not in written:
            continue
        dut.border_valid.value = 1
        dut.border_entry.value = entry
        dut.border_color.value = color
        await RisingEdge(dut.clk)
    dut.border_valid.value = 0


async def run(dut, seed, kinds, count, stall, bad_borders=frozenset(), directed=None, written=None,
              reset_cycles=4):
    rng = random.Random(seed)
    start_clock(dut)
    await reset(dut, reset_cycles)
    borders = [sum(random_half(rng, False) << (16 * c) for c in range(4)) for _ in range(ENTRIES)]
    await load_borders(dut, borders, written)
    for entry in bad_borders:
        word = dut.u_filter.u_unit.u_border_ram.mem[entry]
        word.value = int(word.value) ^ (1 << rng.randrange(65))
    if directed:
        quads = [Quad(rng, serial, borders, "directed", directed=case) for serial, case in enumerate(directed)]
    else:
        quads = [Quad(rng, serial, borders, rng.choice(kinds), bad_borders, written=written)
                 for serial in range(count)]
    bound_errors = [error for quad in quads for error in quad.bound_errors]
    assert not bound_errors, f"model outside the float64 bound: {bound_errors[:5]}"
    passes = [p for quad in quads for p in quad.passes]
    expected_unpins = [(q.desc_entry, q.samp_entry) for q in quads]

    async def drive():
        index = 0
        while index < len(passes):
            await RisingEdge(dut.clk)
            send = rng.random() >= stall
            dut.in_valid.value = int(send)
            if send:
                dut.in_data.value = pack_pass(passes[index])
            await ReadOnly()
            if send and dut.in_ready.value == 1:
                index += 1
        await RisingEdge(dut.clk)
        dut.in_valid.value = 0

    cocotb.start_soon(drive())
    results = []
    unpins = []
    border_errors = []
    timeout = 40 * len(passes) + 2000
    for _ in range(timeout):
        await RisingEdge(dut.clk)
        ready = rng.random() >= stall
        dut.out_ready.value = int(ready)
        await ReadOnly()
        if dut.border_error_valid.value == 1:
            border_errors.append((int(dut.border_error_record.value), int(dut.border_error_desc_entry.value),
                                  int(dut.border_error_samp_entry.value), int(dut.border_error_id.value)))
        if dut.unpin_valid.value == 1:
            unpins.append((int(dut.unpin_desc_entry.value), int(dut.unpin_samp_entry.value)))
        if dut.out_valid.value == 1 and ready:
            results.append(unpack_result(int(dut.out_data.value)))
        if len(results) == len(quads) and len(unpins) == len(expected_unpins):
            break
    assert len(results) == len(quads), f"{len(results)} results for {len(quads)} quads"
    mismatches = []
    for serial, (quad, got) in enumerate(zip(quads, results)):
        if got != quad.expected:
            mismatches.append((serial, quad.kind, quad.format, quad.srgb, got, quad.expected))
    for serial, kind, fmt, srgb_flag, got, want in mismatches[:5]:
        dut._log.error(f"quad {serial} {kind} format {fmt} srgb {srgb_flag}")
        for lane in range(LANES):
            g = [(got["data"] >> (16 * (4 * lane + c))) & 0xFFFF for c in range(4)]
            w = [(want["data"] >> (16 * (4 * lane + c))) & 0xFFFF for c in range(4)]
            if g != w:
                dut._log.error(f"  lane {lane} got {[hex(x) for x in g]} want {[hex(x) for x in w]}")
        for key in ("id", "status", "xlate_fault", "fault_va"):
            if got[key] != want[key]:
                dut._log.error(f"  {key} got {got[key]:#x} want {want[key]:#x}")
    assert not mismatches, f"{len(mismatches)} of {len(quads)} quads differ"
    assert unpins == expected_unpins, "unpin sequence differs"
    expected_border_errors = [q.border_error for q in quads if q.border_error]
    assert border_errors == expected_border_errors, "border parity reports differ"
    if bad_borders:
        assert expected_border_errors, "no quad met a bad border colour"


@cocotb.test()
async def nearest_formats(dut):
    """Nearest single-probe quads over every uncompressed format."""
    await run(dut, 101, ["nearest"], 300, 0.0)


@cocotb.test()
async def bilinear_border(dut):
    """Bilinear quads with border texels and zero weights, under stalls."""
    await run(dut, 202, ["bilinear"], 300, 0.3)


@cocotb.test()
async def trilinear_anisotropic(dut):
    """Blended levels and up to 16 probes per lane."""
    await run(dut, 303, ["trilinear", "bilinear"], 200, 0.2)


@cocotb.test()
async def special_values(dut):
    """Infinities, NaNs and denormals in FP16 and FP32 texels."""
    await run(dut, 404, ["special"], 300, 0.1)


@cocotb.test()
async def status_and_null(dut):
    """Null quads, bus and data errors and translation faults mixed with good quads."""
    await run(dut, 505, ["null", "errors", "bilinear"], 300, 0.3)


@cocotb.test()
async def cube_corners(dut):
    """Linear footprints with one texel off both edges of a cube face."""
    await run(dut, 606, ["cube"], 300, 0.2)


@cocotb.test()
async def border_parity(dut):
    """Flipped bits in the border copy turn the quads that use them into DATA_ERROR."""
    await run(dut, 707, ["bilinear", "errors", "null"], 300, 0.2, frozenset(range(0, 64, 3)))


@cocotb.test()
async def unwritten_border_entries(dut):
    """Only even sampler entries get a border colour after reset. Null quads, error quads and
    quads without border texels name odd entries too, and read no border word that nothing wrote."""
    await run(dut, 1010, ["null", "errors", "bilinear", "nearest"], 200, 0.2, written=frozenset(range(0, ENTRIES, 2)))


@cocotb.test()
async def one_cycle_reset(dut):
    """The shortest reset, one sampled edge, then quads of every kind."""
    await run(dut, 1111, ["nearest", "bilinear", "null", "errors"], 100, 0.2, reset_cycles=1)


# Design review DR-19: both break a rounded weight, and float64 gives the expected codes
DR19_TRILINEAR = {
    "format": model.FMT_RGBA16F,
    "lane": {"active": True, "linear": 1, "probes": 1, "blend": 1, "frac": 1},
    "fractions": {(0, 0): (37, 201), (0, 1): (1, 1)},
    "texel_bits": [0x3400_3400_3400_3400] * 16
    + [0x7400_7400_7400_7400 if j == 3 else 0x3400_3400_3400_3400 for _ in range(4) for j in range(4)],
    "expect": [0x3404] * 4,
}
DR19_CANCEL = {
    "format": model.FMT_R32F,
    "lane": {"active": True, "linear": 1, "probes": 1, "blend": 0, "frac": 1},
    "fractions": {(0, 0): (128, 0)},
    "texel_bits": [0x3F80_0000, 0xBF7F_F7F0] * 8,
    "expect": [0x0408, 0x0000, 0x0000, 0x3C00],
}


@cocotb.test()
async def review_rounded_weights(dut):
    """An FP16 texel of weight 2^-24 beside 0.25, and R32F cancellation at alpha one half."""
    cases = [DR19_TRILINEAR, DR19_CANCEL]
    rng = random.Random(808)
    for case in cases:
        quad = Quad(rng, 0, [0] * ENTRIES, "directed", directed=case)
        for lane in range(LANES):
            got = [(quad.expected["data"] >> (16 * (4 * lane + c))) & 0xFFFF for c in range(4)]
            assert got == case["expect"], f"model gives {[hex(x) for x in got]}"
    await run(dut, 808, [], 0, 0.0, directed=cases * 4)


@cocotb.test()
async def pass_per_clock(dut):
    """Single-pass quads sent on every cycle leave one per cycle, and the depth is logged."""
    rng = random.Random(909)
    start_clock(dut)
    await reset(dut)
    borders = [sum(random_half(rng, False) << (16 * c) for c in range(4)) for _ in range(ENTRIES)]
    await load_borders(dut, borders)
    quads = [Quad(rng, serial, borders, "bilinear") for serial in range(64)]
    quads = [quad for quad in quads if len(quad.passes) == 1]
    dut.out_ready.value = 1
    sent_at = []
    received = []
    cycle = 0
    index = 0
    while len(received) < len(quads):
        await RisingEdge(dut.clk)
        cycle += 1
        dut.in_valid.value = int(index < len(quads))
        if index < len(quads):
            dut.in_data.value = pack_pass(quads[index].passes[0])
        await ReadOnly()
        if index < len(quads) and dut.in_ready.value == 1:
            sent_at.append(cycle)
            index += 1
        if dut.out_valid.value == 1:
            received.append((cycle, unpack_result(int(dut.out_data.value))))
        assert cycle < 1000, "results stopped"
    assert sent_at == list(range(sent_at[0], sent_at[0] + len(quads))), "input stalled"
    cycles = [at for at, _ in received]
    assert cycles == list(range(cycles[0], cycles[0] + len(quads))), "results not one per cycle"
    assert [got for _, got in received] == [quad.expected for quad in quads], "results differ"
    dut._log.info(f"decode and filter: {cycles[0] - sent_at[0]} cycles from input to result")
