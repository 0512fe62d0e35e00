"""Descriptor cache bench: lookups, fetches, prefetches, validation, level tables, fault records, the invalidate
and metadata errors."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

DESC_BASE = 0x12_3456_0000
SAMP_BASE = 0x08_0000_4000
STATUS_OK, STATUS_DESC_ERROR = 0, 1
FAULT_DESC_INDEX, FAULT_DESC_INVALID, FAULT_DESC_BUS, FAULT_SAMP_INDEX, FAULT_SAMP_INVALID = range(5)
DESC_FETCHES = 16
DESC_ARIDS = {0xC0 + k for k in range(DESC_FETCHES)}
SAMP_ARIDS = {0xD0 + k for k in range(DESC_FETCHES)}
EVENT_W = 5
CNT_DESC_PARITY, CNT_BUS_ERROR, CNT_DESC_ERROR, CNT_META_ERROR = 5, 8, 10, 13
TAG_W = {"desc": 16, "samp": 12}
PIN_CODE_W = 17


def event_count(word, counter):
    return (word >> (EVENT_W * counter)) & ((1 << EVENT_W) - 1)
LANE_REQ_W = 10 * 32
ID_W = 5 + 3 + 6 + 4 + 16
REQ_W = ID_W + 4 + 16 + 12 + 1 + 3 + 4 * LANE_REQ_W
FAULT_FIELDS = [3, ID_W, 3, 1, 4, 48]


def fields_to_int(fields):
    word = 0
    for value, width in fields:
        assert 0 <= value < (1 << width), (value, width)
        word = (word << width) | value
    return word


def split(word, widths):
    """Unpacks MSB-first fields from an integer of the summed width."""
    values = []
    for width in reversed(widths):
        values.append(word & ((1 << width) - 1))
        word >>= width
    return list(reversed(values))


def tile_shape(fmt):
    if fmt == 3:
        return 2, 2
    if fmt in (5, 8):
        return 4, 4
    if fmt in (6, 7, 9, 10, 11, 12):
        return 4, 3
    return 3, 2


def level_table(desc):
    width, height = desc["width_m1"] + 1, desc["height_m1"] + 1
    tile_w, tile_h = tile_shape(desc["format"])
    offsets = [0] * 15
    running = 0
    for level in range(desc["levels_m1"] + 1):
        level_w = max(1, width >> level)
        level_h = max(1, height >> level)
        tiles_x = -(-level_w // (1 << tile_w))
        tiles_y = -(-level_h // (1 << tile_h))
        offsets[level] = running
        running += tiles_x * tiles_y
    return offsets, running


def random_descriptor(rng):
    fmt = rng.randrange(13)
    view = rng.randrange(3)
    if view == 2:
        width = height = rng.choice([1, 2, 16, 100, 1024, 16384])
        layers = 6
    else:
        width = rng.choice([1, 3, 20, 255, 1000, 4096, 16384, rng.randrange(1, 16385)])
        height = rng.choice([1, 7, 10, 256, 999, 16384, rng.randrange(1, 16385)])
        layers = 1 if view == 0 else rng.randrange(1, 2049)
    max_levels = max(width, height).bit_length()
    desc = {"base": rng.getrandbits(41) << 7, "format": fmt,
            "srgb": int(fmt in (0, 5, 6, 7, 12) and rng.random() < 0.5), "view": view, "valid": 1,
            "width_m1": width - 1, "height_m1": height - 1, "layers_m1": layers - 1,
            "levels_m1": rng.randrange(min(max_levels, 15)), "reserved": 0}
    good = True
    if rng.random() < 0.25:
        good = False
        flaw = rng.randrange(9)
        if flaw == 0:
            desc["valid"] = 0
        elif flaw == 1:
            desc["reserved"] = 1 << rng.randrange(157)
        elif flaw == 2:
            desc["format"] = rng.randrange(13, 16)
        elif flaw == 3:
            desc["format"] = rng.choice([1, 2, 3, 4, 8, 9, 10, 11])
            desc["srgb"] = 1
        elif flaw == 4:
            desc["view"] = 3
        elif flaw == 5:
            desc["base"] |= 1 << rng.randrange(7)
        elif flaw == 6 and max_levels < 15:
            desc["levels_m1"] = rng.randrange(max_levels, 16)
        elif flaw == 7:
            desc["view"] = 0
            desc["layers_m1"] = rng.randrange(1, 2048)
        elif flaw == 8:
            desc["view"] = 2
            desc["width_m1"], desc["height_m1"], desc["layers_m1"] = 15, 31, 5
        else:
            good = True
    return desc, good


def pack_descriptor(d):
    return fields_to_int([(d["reserved"], 157), (d["levels_m1"], 4), (d["layers_m1"], 11), (d["height_m1"], 14),
                          (d["width_m1"], 14), (d["valid"], 1), (d["view"], 2), (d["srgb"], 1), (d["format"], 4),
                          (d["base"], 48)])


SAMP_FIELDS = [("border", 64), ("reserved", 8), ("max_lod", 12), ("min_lod", 12), ("lod_bias", 16), ("valid", 1),
               ("max_aniso", 5), ("address_w", 2), ("address_v", 2), ("address_u", 2), ("mip_mode", 2),
               ("min_linear", 1), ("mag_linear", 1)]


def random_sampler(rng):
    lo, hi = sorted([rng.randrange(4096), rng.randrange(4096)])
    samp = {"border": rng.getrandbits(64), "reserved": 0, "max_lod": hi, "min_lod": lo,
            "lod_bias": rng.getrandbits(16), "valid": 1, "max_aniso": rng.randrange(1, 17),
            "address_w": rng.randrange(4), "address_v": rng.randrange(4), "address_u": rng.randrange(4),
            "mip_mode": rng.randrange(3), "min_linear": rng.randrange(2), "mag_linear": rng.randrange(2)}
    good = True
    if rng.random() < 0.25:
        good = False
        flaw = rng.randrange(5)
        if flaw == 0:
            samp["valid"] = 0
        elif flaw == 1:
            samp["mip_mode"] = 3
        elif flaw == 2:
            samp["max_aniso"] = rng.choice([0, 17, 31])
        elif flaw == 3 and lo != hi:
            samp["min_lod"], samp["max_lod"] = hi, lo
        elif flaw == 4:
            samp["reserved"] = 1 << rng.randrange(8)
        else:
            good = True
    return samp, good


def pack_sampler(s):
    return fields_to_int([(s[name], width) for name, width in SAMP_FIELDS])


def samp_state(s):
    return fields_to_int([(s["mag_linear"], 1), (s["min_linear"], 1), (s["mip_mode"], 2), (s["address_u"], 2),
                          (s["address_v"], 2), (s["max_aniso"], 5), (s["lod_bias"], 16), (s["min_lod"], 12),
                          (s["max_lod"], 12)])


def tex_word(d):
    offsets, stride = level_table(d)
    level_bits = 0
    for level, offset in enumerate(offsets):
        level_bits |= offset << (26 * level)
    return fields_to_int([(level_bits, 390), (stride, 26), (d["base"] >> 7, 41), (d["format"], 4), (d["srgb"], 1),
                          (d["view"], 2), (d["width_m1"], 14), (d["height_m1"], 14), (d["layers_m1"], 11),
                          (d["levels_m1"], 4)])


class Tables:
    def __init__(self, rng, desc_count, samp_count, bad_share=12):
        self.memory = {}
        self.descs = [random_descriptor(rng) for _ in range(desc_count)]
        self.samps = [random_sampler(rng) for _ in range(samp_count)]
        self.bad_blocks = set()
        for index, (desc, _) in enumerate(self.descs):
            self.write(DESC_BASE + 32 * index, pack_descriptor(desc), 32)
        for index, (samp, _) in enumerate(self.samps):
            self.write(SAMP_BASE + 16 * index, pack_sampler(samp), 16)
        for index in rng.sample(range(desc_count), desc_count // bad_share):
            self.bad_blocks.add((DESC_BASE + 32 * index) >> 6)
        for index in rng.sample(range(samp_count), samp_count // bad_share):
            self.bad_blocks.add((SAMP_BASE + 16 * index) >> 6)

    def write(self, address, value, size):
        for byte in range(size):
            self.memory[address + byte] = (value >> (8 * byte)) & 0xFF

    def block(self, address):
        return sum(self.memory.get(address + byte, 0) << (8 * byte) for byte in range(64))


def expected_output(tables, quad, desc_count, samp_count):
    """Returns (status, null, tex, samp, fault) for one request, where fault is (kind, address) or None."""
    if quad["null"] or quad["mask"] == 0:
        return STATUS_OK if not quad["null"] else quad["status"], True, 0, 0, None
    if quad["op"] > 3:
        return STATUS_DESC_ERROR, True, 0, 0, (FAULT_DESC_INVALID, 0)
    if quad["desc"] >= desc_count:
        return STATUS_DESC_ERROR, True, 0, 0, (FAULT_DESC_INDEX, quad["desc"])
    if quad["samp"] >= samp_count:
        return STATUS_DESC_ERROR, True, 0, 0, (FAULT_SAMP_INDEX, quad["samp"])
    desc_pa = DESC_BASE + 32 * quad["desc"]
    samp_pa = SAMP_BASE + 16 * quad["samp"]
    desc, desc_good = tables.descs[quad["desc"]]
    if desc_pa >> 6 in tables.bad_blocks:
        return STATUS_DESC_ERROR, True, 0, 0, (FAULT_DESC_BUS, desc_pa)
    if not desc_good:
        return STATUS_DESC_ERROR, True, 0, 0, (FAULT_DESC_INVALID, desc_pa)
    samp, samp_good = tables.samps[quad["samp"]]
    if samp_pa >> 6 in tables.bad_blocks or not samp_good:
        return STATUS_DESC_ERROR, True, 0, 0, (FAULT_SAMP_INVALID, samp_pa)
    return STATUS_OK, False, tex_word(desc), samp_state(samp), None


def pack_request(quad):
    quad_id = fields_to_int([(quad["slot"], 5), (quad["beat"], 3), (quad["warp"], 6), (quad["mask"], 4),
                             (quad["desc"], 16)])
    return fields_to_int([(quad_id, ID_W), (quad["op"], 4), (quad["desc"], 16), (quad["samp"], 12),
                          (int(quad["null"]), 1), (quad["status"], 3), (quad["lanes"], 4 * LANE_REQ_W)])


async def run(dut, seed, count, desc_count, samp_count, index_range, hold_limit, flips=False, border_errors=False,
              inval_at=None, latency=(2, 20), bad_share=12, inval_every=None, stats=None, hints=None,
              stray_hints=0.0, meta_flips=None, rewrite_at=None, quads_at=None, cycles=None, configure_after=None):
    """Runs count quads through the cache and checks every result and record against the tables.

    hints: prefetch hints run up to this many quads ahead of the quad offered at the input.
    stray_hints: share of cycles with a hint for random indices, some out of range, whose quads never come.
    meta_flips: "tag" flips tag, valid and parity bits; "pin" puts single and double errors into pin words.
    rewrite_at: at this quad, hints start fetches, the tables are rewritten and the cache is invalidated
    while those fetches are in flight; later quads must see the new tables.
    configure_after: the bases and counts keep their reset value of zero for this many cycles after reset,
    while only hints come, and are then written bases first as software does before it sets CTRL.ENABLE.
    """
    rng = random.Random(seed)
    tables = Tables(rng, desc_count, samp_count, bad_share)
    new_tables = None
    stats = {} if stats is None else stats
    stats.update(desc_peak=0, samp_peak=0, overtakes=0, invalidates=0, hints=0, meta_flips=0, double_flips=0,
                 parity_events=0, meta_events=0, bus_events=0)
    for name in ("in_valid", "out_ready", "ar_ready", "r_valid", "unpin_valid", "desc_inval_go", "fault_ready",
                 "border_error_valid", "border_error_record", "pf_valid"):
        getattr(dut, name).value = 0
    configured = configure_after is None
    dut.desc_base.value = DESC_BASE if configured else 0
    dut.samp_base.value = SAMP_BASE if configured else 0
    dut.desc_count.value = desc_count if configured else 0
    dut.samp_count.value = samp_count if configured else 0
    dut.rst_n.value = 0
    dut.clk.value = 0
    # Reset and a low clock come before the clock starts, so that its first edge rises and sees reset
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1

    quads = quads_at(rng) if quads_at else []
    for serial in range(count - len(quads)):
        quads.append({"slot": serial % 32, "beat": serial % 8, "warp": rng.randrange(64),
                      "mask": rng.choice([0, 1, 15, 15, 15, 7]), "op": rng.choice([0, 1, 2, 3] * 10 + [7]),
                      "desc": rng.randrange(index_range[0]), "samp": rng.randrange(index_range[1]),
                      "null": rng.random() < 0.05, "status": 0, "lanes": rng.getrandbits(4 * LANE_REQ_W)})
        if quads[-1]["null"]:
            quads[-1]["status"] = rng.choice([0, 3])
    count = len(quads)
    expected = [expected_output(tables, q, desc_count, samp_count) for q in quads]
    if rewrite_at is not None:
        new_tables = Tables(random.Random(seed + 1), desc_count, samp_count, bad_share)
        new_tables.bad_blocks = tables.bad_blocks
        expected[rewrite_at:] = [expected_output(new_tables, q, desc_count, samp_count) for q in quads[rewrite_at:]]
    outstanding = []
    borders = {}
    fetches = []
    border_records = []
    results = []
    faults = []
    state = {"done": False, "pause": False, "sent": 0, "tables": tables, "pending": [], "configured": configured}

    async def configure():
        """Writes the bases and then the counts, an APB write every few cycles, as the registers take them."""
        for _ in range(configure_after):
            await RisingEdge(dut.clk)
        for handle, value in ((dut.desc_base, DESC_BASE), (dut.samp_base, SAMP_BASE),
                              (dut.desc_count, desc_count), (dut.samp_count, samp_count)):
            handle.value = value
            for _ in range(rng.randrange(3, 40)):
                await RisingEdge(dut.clk)
        state["configured"] = True

    async def invalidate_when_quiet(before_go=None):
        """Acts as the registers do: issue stops, the block drains, go, and issue waits for done."""
        state["pause"] = True
        while len(results) < state["sent"] or outstanding:
            await RisingEdge(dut.clk)
        if before_go:
            await before_go()
        dut.desc_inval_go.value = 1
        await RisingEdge(dut.clk)
        dut.desc_inval_go.value = 0
        stats["invalidates"] += 1
        for _ in range(3000):
            await ReadOnly()
            if dut.desc_inval_done.value == 1:
                break
            await RisingEdge(dut.clk)
        else:
            raise AssertionError("descriptor invalidate never answered done")
        assert not state["pending"], f"done with {len(state['pending'])} fetches in flight"
        await RisingEdge(dut.clk)
        state["pause"] = False

    async def drive():
        index = 0
        while index < len(quads):
            await RisingEdge(dut.clk)
            if state["pause"] or not state["configured"]:
                dut.in_valid.value = 0
                continue
            if index == inval_at and not stats["invalidates"]:
                dut.in_valid.value = 0
                cocotb.start_soon(invalidate_when_quiet())
                await RisingEdge(dut.clk)
                continue
            if index == rewrite_at and not stats["invalidates"]:
                dut.in_valid.value = 0
                cocotb.start_soon(invalidate_when_quiet(rewrite))
                await RisingEdge(dut.clk)
                continue
            send = rng.random() < 0.8
            dut.in_valid.value = int(send)
            if send:
                dut.in_data.value = pack_request(quads[index])
            await ReadOnly()
            if send and dut.in_ready.value == 1:
                index += 1
                state["sent"] = index
        await RisingEdge(dut.clk)
        dut.in_valid.value = 0

    async def rewrite():
        """Starts fetches of the old tables, then rewrites the tables under them."""
        state["rewriting"] = True
        targets = [(rng.randrange(desc_count), rng.randrange(samp_count)) for _ in range(24)]
        for desc, samp in targets:
            dut.pf_valid.value = 1
            dut.pf_desc_index.value = desc
            dut.pf_samp_index.value = samp
            await RisingEdge(dut.clk)
        dut.pf_valid.value = 0
        for _ in range(8):
            await RisingEdge(dut.clk)
        stats["rewrite_in_flight"] = len(state["pending"])
        state["tables"] = new_tables
        state["rewriting"] = False

    async def hinter():
        """Sends one hint per quad with work, in order and up to hints quads ahead of the input, as the front end
        does for the beats it accepts, and stray hints for beats whose quads never come."""
        ahead = 0
        while not state["done"]:
            await RisingEdge(dut.clk)
            if state.get("rewriting"):
                continue
            dut.pf_valid.value = 0
            if stray_hints and rng.random() < stray_hints:
                dut.pf_valid.value = 1
                dut.pf_desc_index.value = rng.randrange(min(index_range[0] + 8, 1 << 16))
                dut.pf_samp_index.value = rng.randrange(min(index_range[1] + 8, 1 << 12))
                stats["hints"] += 1
                continue
            if hints is None or rng.random() > 0.7:
                continue
            ahead = max(ahead, state["sent"])
            while ahead < len(quads) and (not quads[ahead]["mask"] or quads[ahead]["null"]):
                ahead += 1
            if ahead < min(len(quads), state["sent"] + hints + 1):
                dut.pf_valid.value = 1
                dut.pf_desc_index.value = quads[ahead]["desc"]
                dut.pf_samp_index.value = quads[ahead]["samp"]
                stats["hints"] += 1
                ahead += 1

    async def memory():
        """Returns fetches of different IDs in any order once their latency has passed. A block is read when
        its AR is accepted, so a rewrite after that is not seen by the fetch."""
        pending = state["pending"]
        while not state["done"]:
            await RisingEdge(dut.clk)
            dut.ar_ready.value = int(rng.random() < 0.7)
            # Between its beats the read data bus carries other traffic
            dut.r_valid.value = 0
            dut.r_data.value = rng.getrandbits(512)
            dut.r_id.value = rng.randrange(0x80)
            due = [item for item in pending if item[0] <= 0]
            if due:
                item = rng.choice(due)
                if item is not pending[0]:
                    stats["overtakes"] += 1
                pending.remove(item)
                _, arid, address, data, bad = item
                dut.r_valid.value = 1
                dut.r_id.value = arid
                dut.r_data.value = data
                dut.r_resp.value = 2 if bad else 0
                dut.r_last.value = 1
            for item in pending:
                item[0] -= 1
            await ReadOnly()
            # With both counts zero every hint is out of range, and nothing may count an error
            if not state["configured"]:
                assert dut.ar_valid.value == 0, "fetch before the counts were written"
                assert int(dut.err_event.value) == 0, f"event {int(dut.err_event.value):#x} before the first quad"
            if dut.ar_valid.value == 1 and dut.ar_ready.value == 1:
                arid = int(dut.ar_id.value)
                address = int(dut.ar_addr.value)
                assert int(dut.ar_len.value) == 0
                assert arid in DESC_ARIDS | SAMP_ARIDS, f"AR id {arid:#x} outside the descriptor client's IDs"
                assert all(item[1] != arid for item in pending), f"AR id {arid:#x} reused while outstanding"
                fetches.append(address)
                current = state["tables"]
                pending.append([rng.randrange(*latency), arid, address, current.block(address),
                                address >> 6 in current.bad_blocks])
                stats["desc_peak"] = max(stats["desc_peak"], sum(1 for item in pending if item[1] in DESC_ARIDS))
                stats["samp_peak"] = max(stats["samp_peak"], sum(1 for item in pending if item[1] in SAMP_ARIDS))
            if dut.border_valid.value == 1:
                borders[int(dut.border_entry.value)] = int(dut.border_color.value)
            word = int(dut.err_event.value)
            stats["parity_events"] += event_count(word, CNT_DESC_PARITY)
            stats["meta_events"] += event_count(word, CNT_META_ERROR)
            stats["bus_events"] += event_count(word, CNT_BUS_ERROR)

    async def unpinner():
        while not state["done"]:
            await RisingEdge(dut.clk)
            release = outstanding and (len(outstanding) > hold_limit or rng.random() < 0.3)
            dut.unpin_valid.value = int(bool(release))
            dut.border_error_valid.value = 0
            if release:
                desc_entry, samp_entry, quad_id, border, real = outstanding.pop(0)
                # A pinned entry is never refilled, so its border colour is still the quad's
                if real:
                    assert borders.get(samp_entry) == border, f"sampler entry {samp_entry} replaced while pinned"
                dut.unpin_desc_entry.value = desc_entry
                dut.unpin_samp_entry.value = samp_entry
                # The filter reports a bad border colour in the cycle it unpins the quad
                if border_errors and real and rng.random() < 0.1:
                    record = rng.randrange(2)
                    dut.border_error_valid.value = 1
                    dut.border_error_record.value = record
                    dut.border_error_desc_entry.value = desc_entry
                    dut.border_error_samp_entry.value = samp_entry
                    dut.border_error_id.value = quad_id
                    if record:
                        border_records.append([7, quad_id, 4, 0, 0, 0])

    parity_events = []

    async def upsets():
        """Flips one stored bit now and then; every hit on it must refetch and still be right."""
        rams = [(dut.u_dsc.u_unit.u_desc_ram, 92), (dut.u_dsc.u_unit.u_level_ram, 417), (dut.u_dsc.u_unit.u_samp_ram, 54)]
        meta = dut.u_dsc.u_unit.u_meta
        entries = len(meta.desc_valid_q)
        flipped = set()
        while not state["done"]:
            await RisingEdge(dut.clk)
            if event_count(int(dut.err_event.value), CNT_DESC_PARITY):
                parity_events.append(1)
            # Parity sees one flip per word, so every word is hit at most once
            if flips and rng.random() < 0.02:
                which, entry = rng.randrange(3), rng.randrange(entries)
                if (which, entry) not in flipped:
                    flipped.add((which, entry))
                    ram, width = rams[which]
                    word = ram.mem[entry]
                    word.value = int(word.value) ^ (1 << rng.randrange(width))
            if meta_flips and not state.get("quiet") and rng.random() < 0.03:
                # Flip after the edge, so that the flops hold their new values
                await Timer(1, unit="ns")
                kind = rng.choice(["desc", "samp"])
                if meta_flips == "tag":
                    entry = rng.randrange(entries)
                    part = rng.choice(["tag", "tag", "valid", "parity"])
                    if part == "tag":
                        handle = getattr(meta, f"{kind}_tag_q")[entry]
                        handle.value = int(handle.value) ^ (1 << rng.randrange(TAG_W[kind]))
                    else:
                        handle = getattr(meta, f"{kind}_{part}_q")
                        handle.value = int(handle.value) ^ (1 << entry)
                    stats["meta_flips"] += 1
                elif outstanding:
                    # Errors go into counts that are in use
                    desc_entry, samp_entry = outstanding[rng.randrange(len(outstanding))][:2]
                    entry = desc_entry if kind == "desc" else samp_entry
                    lost = int(getattr(meta, f"{kind}_lost").value) >> entry & 1
                    handle = getattr(meta, f"{kind}_pin_q")[entry]
                    bits = rng.sample(range(PIN_CODE_W), 2 if rng.random() < 0.5 and not lost else 1)
                    # One write with every flipped bit, because a read does not see a write of the same step
                    handle.value = int(handle.value) ^ sum(1 << bit for bit in bits)
                    stats["meta_flips"] += 1
                    stats["double_flips"] += len(bits) == 2

    inval_done_seen = []

    async def invalidator():
        """Invalidates every so often while fetches, prefetches among them, are in flight."""
        while not state["done"]:
            for _ in range(rng.randrange(inval_every // 2, inval_every * 2)):
                await RisingEdge(dut.clk)
            if not state["done"] and not state["pause"]:
                await invalidate_when_quiet()
                inval_done_seen.append(1)

    if inval_every:
        cocotb.start_soon(invalidator())
    if not configured:
        cocotb.start_soon(configure())
    cocotb.start_soon(drive())
    cocotb.start_soon(memory())
    cocotb.start_soon(unpinner())
    cocotb.start_soon(upsets())
    cocotb.start_soon(hinter())
    for _ in range(cycles or count * 60 + 5000 + (configure_after or 0)):
        await RisingEdge(dut.clk)
        ready = rng.random() < 0.8
        fault_ready = rng.random() < 0.7
        dut.out_ready.value = int(ready)
        dut.fault_ready.value = int(fault_ready)
        await ReadOnly()
        if dut.fault_valid.value == 1 and fault_ready:
            faults.append(split(int(dut.fault_data.value), FAULT_FIELDS))
        if dut.out_valid.value == 1 and ready:
            word = int(dut.out_data.value)
            req, desc_entry, samp_entry, tex, samp = split(word, [REQ_W, 6, 6,
                                                                  390 + 26 + 41 + 4 + 1 + 2 + 14 + 14 + 11 + 4, 53])
            serial = len(results)
            status, null, want_tex, want_samp, _ = expected[serial]
            quad = quads[serial]
            req_fields = split(req, [ID_W, 4, 16, 12, 1, 3, 4 * LANE_REQ_W])
            assert req_fields[0] == (pack_request(quad) >> (REQ_W - ID_W)), f"quad {serial} id"
            assert req_fields[1:4] == [quad["op"], quad["desc"], quad["samp"]], f"quad {serial} indices"
            assert req_fields[6] == quad["lanes"], f"quad {serial} lanes"
            assert (req_fields[4], req_fields[5]) == (int(null), status), \
                f"quad {serial} null {req_fields[4]} status {req_fields[5]}, want {int(null)} {status}"
            assert tex == want_tex, f"quad {serial} texture {tex:#x} want {want_tex:#x}"
            assert samp == want_samp, f"quad {serial} sampler {samp:#x} want {want_samp:#x}"
            # Every quad holds its entries until the filter lets go, entry 0 for a quad without any
            border = None
            if not null:
                source = new_tables if rewrite_at is not None and serial >= rewrite_at else tables
                sampler, _ = source.samps[quad["samp"]]
                border = sampler["border"]
                assert borders.get(samp_entry) == border, f"quad {serial} border colour"
            else:
                assert (desc_entry, samp_entry) == (0, 0), f"quad {serial} entries of a null quad"
            outstanding.append((desc_entry, samp_entry, pack_request(quad) >> (REQ_W - ID_W), border, not null))
            results.append(word)
        if len(results) == count and len(faults) == sum(1 for e in expected if e[4]) + len(border_records) \
                and not outstanding and not state["pause"]:
            break
    # No more flips, and the last ones are counted before the end
    state["quiet"] = True
    for _ in range(4):
        await RisingEdge(dut.clk)
    state["done"] = True
    await RisingEdge(dut.clk)
    good = sum(1 for e in expected if e[4] is None and not e[1])
    dut._log.info(f"{good} quads with entries, {len(faults)} fault records, {len(fetches)} fetches, "
                  f"{len(parity_events)} parity refetches, {stats}")
    if flips:
        assert parity_events, "no parity error was hit"
    assert len(results) == count, f"{len(results)} of {count} quads left"
    want_faults = [(serial, e[4]) for serial, e in enumerate(expected) if e[4]]
    assert [f for f in faults if f[0] == 7] == border_records, "border fault records differ"
    faults = [f for f in faults if f[0] != 7]
    assert len(faults) == len(want_faults), f"{len(faults)} records, want {len(want_faults)}"
    for (serial, (kind, address)), got in zip(want_faults, faults):
        quad = quads[serial]
        quad_id = pack_request(quad) >> (REQ_W - ID_W)
        assert got == [kind, quad_id, STATUS_DESC_ERROR, 0, 0, address], \
            f"fault of quad {serial}: {got} want kind {kind} address {address:#x}"
    if inval_at is not None or rewrite_at is not None:
        assert stats["invalidates"], "invalidate never issued"
    # Once no quad holds a pin, no count is left unreadable
    assert int(dut.u_dsc.u_unit.u_meta.desc_lost.value) == 0 and int(dut.u_dsc.u_unit.u_meta.samp_lost.value) == 0
    return fetches


@cocotb.test()
async def hits_and_fills(dut):
    """Few indices: mostly hits after the first fetch of each entry."""
    fetches = await run(dut, 11, 600, 40, 30, (44, 32), 20)
    assert len(fetches) <= 40 + 30 + 8


@cocotb.test()
async def invalidate(dut):
    """An invalidate in the middle makes every entry fetch again."""
    fetches = await run(dut, 55, 600, 20, 10, (20, 10), 20, inval_at=300)
    assert len(fetches) > 20 + 10


@cocotb.test()
async def replacement_under_pins(dut):
    """More indices than entries, with many quads holding their entries."""
    await run(dut, 22, 800, 300, 200, (300, 200), 70)


@cocotb.test()
async def parity_refetch(dut):
    """Stored bits flip at random; hits on them refetch and return the right state."""
    await run(dut, 33, 800, 50, 40, (50, 40), 10, flips=True)


@cocotb.test()
async def border_faults(dut):
    """Border parity reports from the filter drop the sampler entry and make DATA records."""
    fetches = await run(dut, 44, 600, 40, 30, (40, 30), 10, border_errors=True)
    assert len(fetches) > 40 + 30


@cocotb.test()
async def overlapped_fetches(dut):
    """Long latency and many cold indices: several descriptor and sampler fetches are in flight and return out of
    order, and every quad still sees its own entries in order."""
    stats = {}
    await run(dut, 66, 500, 200, 120, (200, 120), 30, latency=(60, 160), bad_share=1000, stats=stats, hints=6)
    assert stats["desc_peak"] > 1 and stats["samp_peak"] > 1, stats
    assert stats["overtakes"] > 0, stats


@cocotb.test()
async def lookahead_errors(dut):
    """Failed and rejected fetches started by hints for quads behind the waiting one are reported with the quad
    that uses them."""
    stats = {}
    await run(dut, 77, 500, 120, 80, (130, 88), 30, latency=(40, 120), bad_share=3, stats=stats, hints=6)
    assert stats["desc_peak"] > 1 and stats["samp_peak"] > 1, stats


@cocotb.test()
async def invalidate_during_fetches(dut):
    """Invalidates while fetches for hints and quads are in flight: done waits for them, their data is dropped,
    and the quads fetch again."""
    stats = {}
    await run(dut, 88, 500, 60, 40, (60, 40), 20, latency=(30, 90), inval_every=800, stats=stats, hints=12,
              stray_hints=0.02)
    assert stats["invalidates"] > 3 and stats["desc_peak"] > 1, stats


@cocotb.test()
async def prefetch_ahead(dut):
    """Hints run well ahead of the quads with a long latency: up to 16 fetches of each kind are in flight, failed
    prefetches make no record, and each failing index is recorded once per quad that uses it. Every quad of a
    failed prefetch fetches again at the lookup, so this run is slow."""
    stats = {}
    fetches = await run(dut, 99, 400, 200, 150, (200, 150), 30, latency=(150, 260), bad_share=10, stats=stats,
                        hints=40, stray_hints=0.01, cycles=400 * 200)
    assert stats["desc_peak"] > 4 and stats["samp_peak"] > 4, stats
    assert stats["bus_events"] > 0, stats
    dut._log.info(f"{len(fetches)} fetches for {stats['hints']} hints")


@cocotb.test()
async def prefetch_masked_and_failed(dut):
    """Stray hints for indices whose quads never come, many of them failing or out of range: no record and no
    entry comes of them, and the quads that do come still see exactly their own records."""
    stats = {}
    await run(dut, 101, 400, 60, 50, (64, 54), 20, latency=(20, 80), bad_share=2, stats=stats, stray_hints=0.6)
    assert stats["hints"] > 100, stats


@cocotb.test()
async def rewrite_during_prefetch(dut):
    """Prefetches read the old tables, the tables are rewritten and the cache invalidated while they are in
    flight; every later quad sees the new tables."""
    stats = {}
    await run(dut, 111, 500, 150, 120, (150, 120), 20, latency=(60, 120), stats=stats, rewrite_at=250, hints=8)
    assert stats.get("rewrite_in_flight", 0) > 0, stats


@cocotb.test()
async def tag_parity(dut):
    """Tag, valid and parity bits flip at random: a bad entry never hits, results stay right, and every flip
    counts DESC_PARITY exactly once."""
    stats = {}
    await run(dut, 122, 600, 50, 40, (50, 40), 20, stats=stats, meta_flips="tag", hints=6)
    assert stats["meta_flips"] > 5, stats
    assert stats["parity_events"] == stats["meta_flips"], stats


@cocotb.test()
async def pin_errors(dut):
    """Single and double errors in pin counts in use: single errors are repaired silently, every double error
    counts META_ERROR once and keeps its entry until no quad holds a pin, and results stay right."""
    stats = {}
    await run(dut, 133, 800, 120, 100, (120, 100), 40, stats=stats, meta_flips="pin", hints=6)
    assert stats["double_flips"] > 2, stats
    assert stats["meta_events"] == stats["double_flips"], stats


@cocotb.test()
async def many_metadata_errors_in_one_cycle(dut):
    """Every bad tag entry and every newly unreadable pin count of one cycle is counted, even past what one
    cycle's event field holds: 70 tag parity errors count DESC_PARITY 70 times and 40 double errors in pin
    words count META_ERROR 40 times."""
    for name in ("in_valid", "out_ready", "ar_ready", "r_valid", "unpin_valid", "desc_inval_go", "fault_ready",
                 "border_error_valid", "border_error_record", "pf_valid"):
        getattr(dut, name).value = 0
    dut.desc_base.value = DESC_BASE
    dut.samp_base.value = SAMP_BASE
    dut.desc_count.value = 64
    dut.samp_count.value = 64
    dut.rst_n.value = 0
    dut.clk.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
    for _ in range(4):
        await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk)
    totals = {CNT_DESC_PARITY: 0, CNT_META_ERROR: 0}

    async def count_events(cycles):
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            word = int(dut.err_event.value)
            for counter in totals:
                totals[counter] += event_count(word, counter)

    # Parity bits of 40 descriptor and 30 sampler entries flip in one cycle
    await Timer(1, unit="ns")
    meta = dut.u_dsc.u_unit.u_meta
    meta.desc_parity_q.value = int(meta.desc_parity_q.value) ^ ((1 << 40) - 1)
    meta.samp_parity_q.value = int(meta.samp_parity_q.value) ^ ((1 << 30) - 1)
    await count_events(20)
    assert totals[CNT_DESC_PARITY] == 70, f"DESC_PARITY counted {totals[CNT_DESC_PARITY]} of 70 bad entries"

    # Two check bits of 40 pin words flip in one cycle; the cache holds no pin, so every word is then zeroed
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    for entry in range(40):
        word = int(meta.desc_pin_q[entry].value)
        meta.desc_pin_q[entry].value = word ^ (0b11 << 9)
    await count_events(20)
    assert totals[CNT_META_ERROR] == 40, f"META_ERROR counted {totals[CNT_META_ERROR]} of 40 unreadable counts"


@cocotb.test()
async def block_enable_sequence(dut):
    """The bases and counts start at zero after reset, as in the block, and hints come before they are written:
    no fetch starts and no error counts until both counts are set. The first quads then meet payload RAM words,
    level sums and pin words that this simulation has not loaded before, and every result must be right."""
    stats = {}
    fetches = await run(dut, 144, 300, 40, 30, (44, 34), 20, stats=stats, hints=6, stray_hints=0.1,
                        configure_after=300)
    assert stats["hints"] > 30, stats
    assert len(fetches) >= 40, f"{len(fetches)} fetches"
