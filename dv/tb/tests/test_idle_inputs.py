"""Random data on every idle input and on masked lanes, under mixed traffic, errors and a replayed park."""
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge

from model.fp import f32_to_f16_bits
from model.sample import SAMPLE_LOD
from model.texture import (
    ADDR_BORDER,
    ADDR_CLAMP,
    ADDR_MIRROR,
    ADDR_WRAP,
    MIP_LINEAR,
    MIP_NEAREST,
    MIP_NONE,
    RGBA8,
    VIEW_2D,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
    Descriptor,
    Sampler,
)
from model.tmu import DESC_ERROR, FAULT_XLATE, XLATE_FAULT, Record
from tmu_env.env import (
    CNT_BUS_ERROR,
    CNT_DESC_ERROR,
    CNT_XLATE_FAULT,
    ID_VALUE,
    REG_COUNTER_IRQ_ENABLE,
    REG_FAULTQ_STATUS,
    REG_ID,
    REG_INVALIDATE,
    REG_IRQ_ENABLE,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_PERF_QUADS,
    REG_PERF_RBEATS,
    REG_STATUS,
    err_count,
    park_info,
    start_env,
)
from tmu_env.memory import RESP_DECERR, RESP_SLVERR
from tmu_env.mmu import PAGE_4K, PAGE_64K
from tmu_env.stimulus import ALL_OPS, beat, random_descriptor, random_quad, warp

TRAFFIC = dict(
    latency=30,
    jitter=150,
    interleave=True,
    arready_chance=0.7,
    walk_latency=20,
    walk_jitter=80,
    mmu_ready_chance=0.7,
    pause_chance=0.25,
    buffer_depth=6,
    credit_chance=0.4,
    watchdog_cycles=20000,
)
ERR_COUNTERS = 14
# Sizes of the random textures
CUBE_SIZES = (1, 2, 4, 8, 16, 24)
HEIGHTS = (1, 2, 7, 16, 33, 64)
PARK_REPLAY = 1
WARPS = 128
MASKS = (0xF, 0xF, 0xF, 0x0, 0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0x9, 0xB, 0xE)

# Texture and sampler tables of the error test
GOOD_TEXTURES = 10
FAULT_TEXTURE = GOOD_TEXTURES
BAD_FETCH_DESCS = (12, 13)
DESC_COUNT = 14
FAULT_SAMPLER = 7
FAULT_WARP_ID = 63


def run_seed(offset):
    return int(cocotb.RANDOM_SEED) * 13 + offset




def samplers(rng):
    """Nearest, bilinear, trilinear and anisotropic samplers over every address mode."""
    filters = [
        (0, 0, MIP_NONE, 1),
        (1, 1, MIP_NONE, 1),
        (1, 1, MIP_NEAREST, 1),
        (1, 1, MIP_LINEAR, 1),
        (1, 1, MIP_LINEAR, 4),
        (1, 0, MIP_NEAREST, 8),
        (1, 1, MIP_LINEAR, 16),
        (0, 0, MIP_NONE, 1),
    ]
    modes = [ADDR_WRAP, ADDR_MIRROR, ADDR_CLAMP, ADDR_BORDER]
    out = []
    for index, (mag, minify, mip, aniso) in enumerate(filters):
        min_lod = rng.choice([0, 0, 0, 64, 300])
        out.append(
            Sampler(
                mag_linear=mag,
                min_linear=minify,
                mip_mode=mip,
                address_u=modes[index % 4],
                address_v=modes[(index + 1 + index // 4) % 4],
                address_w=rng.choice(modes),
                max_aniso=aniso,
                lod_bias=rng.choice([0, 0, -256, 100, 512]),
                min_lod=min_lod,
                max_lod=rng.choice([min_lod, min_lod + 200, 3840]),
                border=tuple(f32_to_f16_bits(rng.uniform(-2, 2)) for _ in range(4)),
            )
        )
    return out


def place_textures(env, rng, count):
    """count textures over every format, with 2D, array and cube views on both page sizes."""
    formats = list(range(13))
    rng.shuffle(formats)
    views = [VIEW_2D, VIEW_2D_ARRAY, VIEW_CUBE] * ((count + 2) // 3)
    rng.shuffle(views)
    textures = []
    for index in range(count):
        desc = random_descriptor(rng, formats[index % len(formats)], views[index], CUBE_SIZES, HEIGHTS)
        page = PAGE_64K if index % 2 else PAGE_4K
        env.layout.place_texture(desc, page=page, scatter=rng.random() < 0.6)
        env.layout.write_descriptor(index, desc)
        textures.append(desc)
    return textures


def random_warp(rng, textures, warp_id, extra_descs=()):
    quads = []
    for _ in range(8):
        index = rng.randrange(len(textures))
        desc = textures[index]
        quad = random_quad(
            rng,
            rng.choice(ALL_OPS),
            scale_log2=(-9.0, 1.0),
            anisotropy_log2=(0.0, 4.0),
            span=(-1.0, 1.0) if desc.view == VIEW_CUBE else (-1.5, 2.5),
            layers=desc.layers,
        )
        if desc.view == VIEW_CUBE:
            quad["r"] = [rng.choice([-1, 1]) * rng.uniform(0.2, 1.2)] * 4
        if extra_descs and rng.random() < 0.15:
            index = rng.choice(extra_descs)
        quad.update(desc=index, samp=rng.randrange(8), mask=rng.choice(MASKS))
        quads.append(quad)
    return warp(warp_id, quads)


class IdleWatch:
    """Counts the idle cycles of each port and how often their data changed, from the pins.

    It makes sure the noise reached the block, so that a run without it cannot pass for one
    with it. APB also needs PENABLE low in every cycle with PSEL low.
    """

    PORTS = {
        "request": ("req_valid", ("req_op", "req_desc_index", "req_lane_mask", "req_coord_s", "req_lod", "req_grad")),
        "read data": ("m_axi_rvalid", ("m_axi_rid", "m_axi_rdata", "m_axi_rresp", "m_axi_rlast")),
        "walk response": ("mmu_rsp_valid", ("mmu_rsp_id", "mmu_rsp_ppn", "mmu_rsp_page_size", "mmu_rsp_fault")),
        "apb": ("psel", ("paddr", "pwdata", "pwrite")),
    }

    def __init__(self, dut):
        self.dut = dut
        self.idle = dict.fromkeys(self.PORTS, 0)
        self.changed = dict.fromkeys(self.PORTS, 0)
        self.last = dict.fromkeys(self.PORTS)
        self.masked_lanes = 0
        self.penable_errors = 0
        cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if dut.rst_n.value != 1:
                continue
            for port, (valid, fields) in self.PORTS.items():
                if getattr(dut, valid).value == 1:
                    continue
                values = tuple(int(getattr(dut, name).value) for name in fields)
                self.idle[port] += 1
                self.changed[port] += int(values != self.last[port])
                self.last[port] = values
            if dut.psel.value == 0 and dut.penable.value == 1:
                self.penable_errors += 1
            if dut.req_valid.value == 1:
                self.masked_lanes += 4 - bin(int(dut.req_lane_mask.value)).count("1")

    def check(self):
        summary = {port: f"{self.changed[port]}/{self.idle[port]}" for port in self.PORTS}
        self.dut._log.info(f"idle cycles with new data per port {summary}, {self.masked_lanes} masked lanes")
        for port in self.PORTS:
            assert self.idle[port] > 200, f"{port}: only {self.idle[port]} idle cycles"
            assert self.changed[port] >= 0.9 * self.idle[port], f"{port}: idle data changed in {summary[port]} cycles"
        assert self.masked_lanes > 100, f"only {self.masked_lanes} masked lanes"
        assert not self.penable_errors, f"PENABLE high without PSEL in {self.penable_errors} cycles"


class Software:
    """Register reads and writes between the quads, as a driver would make them."""

    def __init__(self, env, rng, invalidates=False, drain=False):
        self.env = env
        self.rng = rng
        self.invalidates = invalidates
        self.drain = drain
        self.running = True
        self.records = []
        self.errors = []
        self.accesses = 0
        self.quads_seen = 0
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        rng = self.rng
        while self.running:
            await ClockCycles(env.dut.clk, rng.randint(10, 250))
            if not self.running:
                break
            self.accesses += 1
            action = rng.randrange(6)
            if action == 0:
                value = await env.read(REG_ID)
                if value != ID_VALUE:
                    self.errors.append(f"ID read {value:#x}")
            elif action == 1:
                value = rng.getrandbits(32)
                await env.write(REG_IRQ_ENABLE, value)
                back = await env.read(REG_IRQ_ENABLE)
                if back != value & 3:
                    self.errors.append(f"IRQ_ENABLE {back:#x} after writing {value:#x}")
            elif action == 2:
                value = rng.getrandbits(32)
                await env.write(REG_COUNTER_IRQ_ENABLE, value)
                back = await env.read(REG_COUNTER_IRQ_ENABLE)
                if back != value & 0x3FFF:
                    self.errors.append(f"COUNTER_IRQ_ENABLE {back:#x} after writing {value:#x}")
            elif action == 3:
                quads = await env.read(REG_PERF_QUADS)
                if quads < self.quads_seen:
                    self.errors.append(f"PERF_QUADS fell from {self.quads_seen} to {quads}")
                self.quads_seen = quads
            elif action == 4:
                await env.read(REG_STATUS)
                await env.read(err_count(rng.randrange(ERR_COUNTERS)))
            elif self.invalidates:
                await env.write(REG_INVALIDATE, rng.choice([1, 2, 4, 7]))
            elif self.drain:
                self.records += await env.drain_faults()
            else:
                await env.read(REG_PARK_VALID)

    async def stop(self):
        self.running = False
        await ClockCycles(self.env.dut.clk, 300)
        # A drain can outlast the wait, and its records count only once it has returned
        await self.task
        assert not self.errors, f"register accesses: {self.errors[:4]}"


async def counters(env):
    return [await env.read(err_count(n)) for n in range(ERR_COUNTERS)]


def record_key(record):
    return (record.warp_id, record.beat, record.type, record.desc_index)


def compare_records(env, seen, expected):
    """Records read from the queue against the expected ones, as a set, because warps may pass each other."""
    env.compare_records(sorted(seen, key=record_key), sorted(expected, key=record_key))


async def check_counts(env, expected):
    counts = await counters(env)
    wanted = [expected.get(n, 0) for n in range(ERR_COUNTERS)]
    assert counts == wanted, f"error counters {counts}, expected {wanted}"
    quads = await env.read(REG_PERF_QUADS)
    assert quads == len(env.monitor.results), f"PERF_QUADS {quads}, {len(env.monitor.results)} results"
    beats = await env.read(REG_PERF_RBEATS)
    assert beats == env.memory.r_beats, f"PERF_RBEATS {beats}, {env.memory.r_beats} R beats taken"


@cocotb.test()
async def test_idle_noise_traffic(dut):
    """Every format, filter, address mode and view with random data on every idle input and masked lane."""
    seed = run_seed(1)
    rng = random.Random(seed)
    env = await start_env(dut, seed=seed, idle_noise=seed, **TRAFFIC)
    watch = IdleWatch(dut)
    textures = place_textures(env, rng, 12)
    for index, samp in enumerate(samplers(rng)):
        env.layout.write_sampler(index, samp)
    await env.set_counts(len(textures), 8)
    software = Software(env, random.Random(seed + 1), invalidates=True)
    for number in range(WARPS):
        env.send_warp(random_warp(rng, textures, rng.randrange(64)))
        if number % 16 == 15:
            await env.wait_done(limit=400000)
    await env.wait_done(limit=400000)
    await software.stop()
    env.check()
    await env.finish()
    await check_counts(env, {})
    assert (await env.read(REG_FAULTQ_STATUS)) == 0
    watch.check()
    dut._log.info(
        f"{env.scoreboard.checked} results, status counts {dict(env.scoreboard.by_status)},"
        f" {software.accesses} register accesses, {len(env.memory.ar_log)} AR, {len(env.mmu.walk_log)} walks"
    )


def fault_warp(rng, desc, fault_beat):
    """SAMPLE_LOD beats in the mapped first rows, but beat fault_beat in the unmapped rows 56 to 63."""
    quads = []
    for number in range(8):
        if number == fault_beat:
            mask = rng.randint(1, 15)
            rows = (56.5 / 64, 63.5 / 64)
        else:
            mask = rng.choice(MASKS)
            rows = (0.5 / 64, 27.5 / 64)
        s = [rng.uniform(0.0, 1.0) for _ in range(4)]
        t = [rng.uniform(*rows) for _ in range(4)]
        quads.append(dict(op=SAMPLE_LOD, desc=FAULT_TEXTURE, samp=FAULT_SAMPLER, mask=mask, s=s, t=t))
    return warp(FAULT_WARP_ID, quads)


def unmap_lower_rows(env, desc):
    # rows 32 and up of a 64x64 RGBA8 texture start 8 KiB in; keep the page shared with row 31
    first = (desc.base + 8192 + 4095) // 4096
    saved = {vpn: entry for vpn, entry in env.mmu.pages.items() if first <= vpn <= (desc.base + 16383) >> 12}
    for vpn in saved:
        del env.mmu.pages[vpn]
    return saved


async def wait_parked(env, limit=40000):
    for _ in range(limit // 20):
        valid = await env.read(REG_PARK_VALID)
        if valid:
            return valid
        await ClockCycles(env.dut.clk, 20)
    raise AssertionError(f"no warp parked after {limit} cycles")


@cocotb.test()
async def test_idle_noise_errors(dut):
    """A failing descriptor fetch, then a translation fault parked and replayed, with idle noise and traffic."""
    seed = run_seed(2)
    rng = random.Random(seed)
    env = await start_env(dut, seed=seed, idle_noise=seed, **TRAFFIC)
    watch = IdleWatch(dut)
    textures = place_textures(env, rng, GOOD_TEXTURES)
    fault_desc = env.layout.place_texture(Descriptor(fmt=RGBA8, width=64, height=64), page=PAGE_4K)
    env.layout.write_descriptor(FAULT_TEXTURE, fault_desc)
    env.layout.write_descriptor(FAULT_TEXTURE + 1, fault_desc)
    for index in BAD_FETCH_DESCS:
        env.layout.write_descriptor(index, textures[index % GOOD_TEXTURES])
    for index, samp in enumerate(samplers(rng)[:FAULT_SAMPLER] + [Sampler()]):
        env.layout.write_sampler(index, samp)
    await env.set_counts(DESC_COUNT, 8)
    # descriptors 12 and 13 share one 64-byte block
    env.memory.add_error(env.layout.desc_base + 32 * BAD_FETCH_DESCS[0], 64, rng.choice([RESP_SLVERR, RESP_DECERR]))
    faulting_walks = []
    env.mmu.listeners.append(lambda walk, fault: faulting_walks.append(walk) if fault else None)
    software = Software(env, random.Random(seed + 1), drain=True)

    # Descriptor fetch errors among good quads, with the records read while they come
    for _ in range(48):
        env.send_warp(random_warp(rng, textures, rng.randrange(FAULT_WARP_ID), BAD_FETCH_DESCS))
    warp_id = rng.randrange(FAULT_WARP_ID)
    env.send_warp([beat(warp_id, number, SAMPLE_LOD, desc=BAD_FETCH_DESCS[number % 2]) for number in range(8)])
    await env.wait_done(limit=400000)
    await software.stop()
    env.check()
    assert env.scoreboard.by_status[DESC_ERROR] >= 8
    records = software.records + await env.drain_faults()
    compare_records(env, records, [e.record for e in env.scoreboard.records])
    records_before = len(env.scoreboard.records)
    software = Software(env, random.Random(seed + 2))

    # Translation fault, parked and replayed by software while other warps run
    saved = unmap_lower_rows(env, fault_desc)
    fault_beat = rng.randrange(8)
    beats = fault_warp(rng, fault_desc, fault_beat)
    for _ in range(rng.randint(0, 6)):
        env.send_warp(random_warp(rng, textures, rng.randrange(FAULT_WARP_ID)))
    env.send_warp(beats)
    for _ in range(16):
        env.send_warp(random_warp(rng, textures, rng.randrange(FAULT_WARP_ID)))
    valid = await wait_parked(env)
    slot = valid.bit_length() - 1
    assert valid == 1 << slot, f"PARK_VALID {valid:#x}, expected one parked warp"
    info = await env.read(park_info(slot))
    assert info >> 31 and (info >> 5) & 0x3F == FAULT_WARP_ID and (info >> 11) & 7 == fault_beat, f"PARK_INFO {info:#x}"
    prediction = env.model.predict(beats[fault_beat])
    assert prediction.status == XLATE_FAULT, f"the fault beat predicts status {prediction.status}"
    expected = Record(
        FAULT_XLATE,
        XLATE_FAULT,
        fault_beat,
        FAULT_WARP_ID,
        prediction.record.address,
        FAULT_TEXTURE,
        parked=True,
        candidates=prediction.record.candidates,
    )
    records = await env.drain_faults()
    env.compare_records(records, [expected])
    assert records[0].park_slot == slot, f"record park slot {records[0].park_slot}, PARK_VALID {valid:#x}"
    address = await env.read_park_address(slot)
    assert address in expected.candidates, f"PARK_ADDR {address:#x}"
    env.mmu.pages.update(saved)
    await env.write(REG_PARK_CMD, slot | (PARK_REPLAY << 4))
    for _ in range(32):
        env.send_warp(random_warp(rng, textures, rng.randrange(FAULT_WARP_ID)))
    await env.wait_done(limit=400000)
    await software.stop()
    env.check()
    await env.finish()
    assert len(env.scoreboard.records) == records_before, "results after the park expected fault records"
    assert (await env.read(REG_PARK_VALID)) == 0
    assert (await env.read(REG_FAULTQ_STATUS)) == 0
    bus_errors = len(env.memory.failed_bursts(line_fills=False))
    await check_counts(
        env,
        {
            CNT_BUS_ERROR: bus_errors,
            CNT_XLATE_FAULT: len(faulting_walks),
            CNT_DESC_ERROR: env.scoreboard.by_status[DESC_ERROR],
        },
    )
    watch.check()
    dut._log.info(
        f"{env.scoreboard.checked} results, status counts {dict(env.scoreboard.by_status)},"
        f" {bus_errors} failed table fetches, {len(faulting_walks)} faulting walks, {software.accesses} register accesses"
    )
