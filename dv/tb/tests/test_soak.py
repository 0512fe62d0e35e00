"""Long runs that mix every op, view, fault and software action at once under the scoreboard."""
import random
import time
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.fp import f32_to_f16_bits
from model.sample import SAMPLE, SAMPLE_LOD
from model.texture import (
    BC1,
    RG16F,
    RGBA8,
    RGBA16F,
    VIEW_2D,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
    Descriptor,
    Sampler,
    element_address,
    level_offsets,
)
from model.tmu import BUS_ERROR, DESC_ERROR, FAULT_LINE_BUS, FAULT_XLATE, OK, XLATE_FAULT, Record
from tmu_env.env import (
    REG_CTRL,
    REG_FAULTQ_POP,
    REG_FAULTQ_STATUS,
    REG_INVALIDATE,
    REG_PARK_CMD,
    REG_PARK_VALID,
    REG_PERF_QUADS,
    REG_PERF_RBEATS,
    err_count,
    park_info,
    start_env,
)
from tmu_env.inject import (
    CNT_DATA_DBE,
    CNT_DATA_SBE,
    CNT_DESC_PARITY,
    CNT_FIFO_DBE,
    CNT_META_ERROR,
    CNT_REFETCH,
    CNT_REQ_DBE,
    CNT_STATE_PARITY,
    CNT_TAG_PARITY,
    CNT_TLB_PARITY,
    DATA_BITS,
    LINES_PER_TAG_BANK,
    DataStore,
    count_snapshot,
    flip_state_parity,
    flip_tag_parity,
    tag_banks,
)
from tmu_env.memory import RESP_DECERR, RESP_OKAY, RESP_SLVERR
from tmu_env.mmu import PAGE_4K, PAGE_64K
from tmu_env.registers import CNT_BUS_ERROR, CNT_DESC_ERROR, CNT_FAULTQ_OVERFLOW, CNT_XLATE_FAULT
from tmu_env.stimulus import ALL_OPS, random_descriptor, random_quad, warp

PARK_REPLAY = 1
PARK_CANCEL = 2
INV_TEXEL_CACHE = 1
INV_DESC_CACHE = 2
INV_TLB = 4
ERR_COUNTERS = 14
# run length, sized for a few minutes of wall clock with line coverage on a loaded machine
PHASE_WARPS = 24
MIXED_PHASES = 3
PRESSURE_PHASES = 2
RESETS = 1
FORMATS = tuple(range(13))

# Descriptor table: good textures first, then the special ones
GOOD_TEXTURES = 14
FAULT_TEXTURES = (GOOD_TEXTURES, GOOD_TEXTURES + 1, GOOD_TEXTURES + 2)
ERROR_LINES_TEXTURE = GOOD_TEXTURES + 3
INVALID_DESCS = (GOOD_TEXTURES + 4, GOOD_TEXTURES + 5)
# two 64-byte blocks of two descriptors each, one SLVERR and one DECERR
BUS_ERROR_DESCS = (GOOD_TEXTURES + 6, GOOD_TEXTURES + 7, GOOD_TEXTURES + 8, GOOD_TEXTURES + 9)
DESC_COUNT = GOOD_TEXTURES + 10
GOOD_SAMPLERS = 12
# one 64-byte block of four samplers with DECERR, then an invalid one
BUS_ERROR_SAMPS = (12, 13, 14, 15)
INVALID_SAMP = 16
SAMP_COUNT = 17

# Memory and shader settings that each phase draws from
PHASE_SETTINGS = dict(
    latency=(10, 30, 80, 150),
    jitter=(0, 40, 120),
    interleave=(True, True, False),
    arready_chance=(0.5, 0.8, 1.0),
    walk_latency=(10, 30, 80),
    walk_jitter=(0, 30, 100),
    mmu_ready_chance=(0.6, 1.0),
)
CREDIT_CHANCES = (0.05, 0.2, 0.5, 1.0, 1.0)
# Sizes of the random textures
CUBE_SIZES = (1, 4, 8, 16, 24)
HEIGHTS = (1, 4, 7, 16, 33, 64)




def random_sampler(rng, aniso):
    min_lod = rng.choice([0, 0, 0, 64, 300])
    return Sampler(
        mag_linear=int(rng.random() < 0.7),
        min_linear=int(rng.random() < 0.7),
        mip_mode=rng.choice([0, 1, 2, 2]),
        address_u=rng.randint(0, 3),
        address_v=rng.randint(0, 3),
        max_aniso=aniso,
        lod_bias=rng.choice([0, 0, -256, 100, 512]),
        min_lod=min_lod,
        max_lod=rng.choice([min_lod, min_lod + 200, 3840]),
        border=tuple(f32_to_f16_bits(rng.uniform(-2, 2)) for _ in range(4)),
    )


def texture_size(desc):
    _, stride = level_offsets(desc)
    return stride * desc.layers


def region_of(vpn, page):
    """The 4 KiB page numbers that one translation covers."""
    if page == PAGE_64K:
        first = vpn & ~0xF
        return tuple(range(first, first + 16))
    return (vpn,)


def record_matches(seen, want):
    if seen.valid != 1 or seen.reserved != 0:
        return False
    if want.type == FAULT_LINE_BUS and seen.warp_slot != 0:
        return False
    allowed = want.candidates or (want.address,)
    return (
        seen.type == want.type
        and seen.status == want.status
        and (seen.warp_id, seen.beat) == (want.warp_id, want.beat)
        and seen.desc_index == want.desc_index
        and seen.parked == int(want.parked)
        and seen.address in allowed
    )


class Soak:
    """One soak run: its world of textures, the traffic feeder and the agents that act while it runs."""

    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = name
        self.seed = seed
        self.rng = random.Random(seed)
        self.env = None
        self.tasks = []
        self.stopping = False
        self.warps_sent = 0
        # cancelled share of parked warps, and the software service interval in cycles
        self.cancel_chance = 0.3
        self.service_cycles = (100, 1500)
        self.pop_all_chance = 0.6
        self.state_flips = True
        self.texel_invalidates = True
        self.tally = dict(parks=0, replays=0, cancels=0, records=0, sbe=0, dbe=0, tag_flips=0, state_flips=0,
                          invalidates=0, flips_at_invalidate=0, checkpoints=0, overflowed=0, resets=0)
        self.dbe_lines = {}
        # mismatches of records and counters, reported together at the end so the run goes on
        self.findings = []
        self.wall = time.time()
        self.search_time = 0.0
        self.predict_time = 0.0
        self.aniso_seen = set()
        self.views_seen = set()
        self.page_sizes_walked = set()
        self.start_epoch()

    # World

    async def build(self, **options):
        rng = self.rng
        self.env = env = await start_env(self.dut, seed=self.seed, watchdog_cycles=30000, buffer_depth=6, **options)
        layout = env.layout
        self.textures = []
        # every format at least once, then views and page sizes at random
        formats = list(FORMATS) + [rng.choice(FORMATS) for _ in range(GOOD_TEXTURES - len(FORMATS))]
        views = [VIEW_2D, VIEW_2D_ARRAY, VIEW_CUBE] * 5
        rng.shuffle(views)
        self.page_of = {}
        for index in range(GOOD_TEXTURES):
            desc = random_descriptor(rng, formats[index], views[index], CUBE_SIZES, HEIGHTS)
            page = PAGE_64K if index % 3 == 0 else PAGE_4K
            layout.place_texture(desc, page=page, scatter=rng.random() < 0.5)
            self.note_pages(desc, page)
            self.textures.append(desc)

        # textures whose pages fault until software maps them
        self.fault_regions = {}
        for fmt, width, height, page in [(RGBA8, 128, 128, PAGE_4K), (RGBA16F, 128, 64, PAGE_64K), (BC1, 256, 256, PAGE_4K)]:
            desc = Descriptor(fmt=fmt, width=width, height=height, levels=4)
            layout.place_texture(desc, page=page)
            self.note_pages(desc, page)
            self.textures.append(desc)

        # a texture with some lines that end in SLVERR or DECERR
        desc = Descriptor(fmt=RGBA8, width=32, height=32, levels=3)
        layout.place_texture(desc)
        self.note_pages(desc, PAGE_4K)
        self.textures.append(desc)
        self.error_lines = set()
        for _ in range(6):
            level = rng.randrange(desc.levels)
            x, y = rng.randrange(max(1, 32 >> level)), rng.randrange(max(1, 32 >> level))
            va, _ = element_address(desc, 0, level, x, y)
            line = va & ~0x7F
            if line not in self.error_lines:
                self.error_lines.add(line)
                env.memory.add_error(env.mmu.translate(line), 128, rng.choice([RESP_SLVERR, RESP_DECERR]))

        good = self.textures[0]
        self.textures.append(Descriptor(fmt=RGBA8, width=8, height=8, valid=0, base=good.base))
        self.textures.append(Descriptor(fmt=RG16F, srgb=1, width=8, height=8, base=good.base))
        for _ in BUS_ERROR_DESCS:
            self.textures.append(good)
        for index, desc in enumerate(self.textures):
            layout.write_descriptor(index, desc)
        env.memory.add_error(layout.desc_base + 32 * BUS_ERROR_DESCS[0], 64, RESP_SLVERR)
        env.memory.add_error(layout.desc_base + 32 * BUS_ERROR_DESCS[2], 64, RESP_DECERR)

        # samplers with every anisotropy limit from 1 to 16 among them
        limits = [1, 2, 4, 8, 16, 16, 12, 3] + [rng.randint(1, 16) for _ in range(GOOD_SAMPLERS - 8)]
        self.samplers = [random_sampler(rng, aniso) for aniso in limits]
        self.samplers += [Sampler()] * len(BUS_ERROR_SAMPS) + [Sampler(max_aniso=0)]
        for index, samp in enumerate(self.samplers):
            layout.write_sampler(index, samp)
        env.memory.add_error(layout.samp_base + 16 * BUS_ERROR_SAMPS[0], 64, RESP_DECERR)
        await env.set_counts(DESC_COUNT, SAMP_COUNT)

        self.store = DataStore(self.dut)
        self.banks = len(tag_banks(self.dut))
        self.remaps = []
        self.recent_beats = deque(maxlen=64)
        # quads sent again so that they read a word just corrupted
        self.repeats = deque()
        env.scoreboard.alternates.append(self.before_remaps)
        env.scoreboard.checked_listeners.append(self.on_checked)
        env.mmu.listeners.append(self.on_walk)
        predict = env.model.predict

        def timed_predict(beat):
            started = time.time()
            try:
                return predict(beat)
            finally:
                self.predict_time += time.time() - started

        env.model.predict = timed_predict
        await self.arm_faults()
        return env

    def note_pages(self, desc, page):
        first = desc.base >> 12
        last = (desc.base + texture_size(desc) - 1) >> 12
        for vpn in range(first, last + 1):
            self.page_of[vpn] = page

    async def arm_faults(self, share=0.6):
        """Unmaps a share of the regions of the fault textures.

        It is called only while no quad is in flight. The TLB and the texel cache are
        cleared after it, so neither a cached translation nor a resident line of an
        unmapped page is left.
        """
        pages = self.env.mmu.pages
        for index in FAULT_TEXTURES:
            desc = self.textures[index]
            first = desc.base >> 12
            last = (desc.base + texture_size(desc) - 1) >> 12
            regions = sorted({region_of(vpn, self.page_of[vpn]) for vpn in range(first, last + 1)})
            for region in regions:
                if self.rng.random() < share and all(vpn in pages for vpn in region):
                    self.fault_regions[region] = {vpn: pages.pop(vpn) for vpn in region}
        await self.env.invalidate(INV_TLB | INV_TEXEL_CACHE, limit=20000)

    def map_region(self, va):
        """Maps the faulted region that holds va again, as software does before a REPLAY."""
        vpn = va >> 12
        for region, entries in list(self.fault_regions.items()):
            if vpn in region:
                self.env.mmu.pages.update(entries)
                del self.fault_regions[region]
                self.remaps.append((self.env.clock.now, set(region)))
                return True
        return False

    def before_remaps(self, beat, result, expected):
        """The prediction with every page mapped after the beat was accepted still unmapped.

        A walk answered before the mapping can still fault a quad that returns after it.
        """
        hidden = set()
        for cycle, region in self.remaps:
            if cycle >= beat.accepted_cycle:
                hidden |= region
        if not hidden:
            return None
        pages = self.env.mmu.pages
        saved = {vpn: pages.pop(vpn) for vpn in hidden if vpn in pages}
        try:
            return self.env.model.predict(beat)
        finally:
            pages.update(saved)

    # Quads

    def quad(self):
        rng = self.rng
        if self.repeats and rng.random() < 0.5:
            return self.repeats.popleft()
        roll = rng.random()
        desc_index, samp_index = rng.randrange(GOOD_TEXTURES), rng.randrange(GOOD_SAMPLERS)
        op = rng.choice(ALL_OPS)
        if roll < 0.10:
            desc_index = rng.choice(FAULT_TEXTURES)
        elif roll < 0.14:
            desc_index = ERROR_LINES_TEXTURE
        elif roll < 0.17:
            desc_index = rng.choice(INVALID_DESCS + BUS_ERROR_DESCS + (DESC_COUNT, DESC_COUNT + 7))
        elif roll < 0.19:
            samp_index = rng.choice(BUS_ERROR_SAMPS + (INVALID_SAMP, SAMP_COUNT, 0xFFF))
        elif roll < 0.20:
            op = rng.randint(4, 15)
        desc = self.textures[desc_index] if desc_index < len(self.textures) else self.textures[0]
        cube = desc.view == VIEW_CUBE
        quad = random_quad(
            rng,
            op if op < 4 else SAMPLE,
            scale_log2=(-9.0, 0.5),
            anisotropy_log2=(0.0, 4.0) if rng.random() < 0.5 else (0.0, 0.0),
            span=(-1.0, 1.0) if cube else (-1.5, 2.5),
            layers=desc.layers,
        )
        if cube:
            quad["r"] = [rng.choice([-1, 1]) * rng.uniform(0.2, 1.2)] * 4
        quad.update(op=op, desc=desc_index, samp=samp_index, mask=rng.choice([0xF] * 6 + [0x1, 0x6, 0xB, 0x0]))
        return quad

    def next_warp_id(self):
        # a few ids often, so that warps with one id queue behind each other
        return self.rng.randrange(8) if self.rng.random() < 0.3 else self.rng.randrange(64)

    # Listeners

    def on_checked(self, beat, result, expected):
        # the record names the first line that faulted then, which may be mapped by now
        if expected.status == XLATE_FAULT and expected.record is not None:
            other = self.before_remaps(beat, result, expected)
            if other is not None and other.record is not None:
                lines = (expected.record.candidates or (expected.record.address,)) + other.record.candidates
                expected.record.candidates = tuple(dict.fromkeys(lines))
        if result.status == OK and expected.desc is not None:
            self.views_seen.add(expected.desc.view)
            if expected.texels:
                self.recent_beats.append((beat, expected))
            if beat.op != SAMPLE_LOD:
                for lane in expected.lanes:
                    if lane is not None:
                        self.aniso_seen.add(lane.plan.count)

    def on_walk(self, walk, fault):
        self.walk_faults += int(fault != 0)
        if not fault and walk.vpn in self.env.mmu.pages:
            self.page_sizes_walked.add(self.env.mmu.pages[walk.vpn][1])

    def start_epoch(self):
        """Marks where the block's own state starts: at the first reset and at every reset after it."""
        env = self.env
        self.walk_faults = 0
        self.records_read = []
        self.parks = []
        self.optional = []
        self.commanded = {}
        self.injected = dict(sbe=0, dbe=0, tag=0, state=0)
        self.state_flip_log = []
        self.tag_flip_log = []
        self.overflow_seen = 0
        if env is None:
            return
        self.bus_epoch = len(env.memory.completed)
        self.epoch = dict(
            cycle=env.clock.now,
            completed=len(env.memory.completed),
            rbeats=env.memory.r_beats,
            results=len(env.monitor.results),
            records=len(env.scoreboard.records),
            desc_errors=env.scoreboard.by_status[DESC_ERROR],
        )

    # Agents

    def start_agents(self):
        self.stopping = False
        self.tasks = [
            cocotb.start_soon(self.progress()),
            cocotb.start_soon(self.service()),
            cocotb.start_soon(self.injector()),
            cocotb.start_soon(self.invalidator()),
            cocotb.start_soon(self.credit_wobbler()),
        ]

    async def stop_agents(self):
        self.stopping = True
        for task in self.tasks:
            await task
        self.tasks = []
        self.env.monitor.credit_chance = 1.0

    async def pause(self, low, high):
        """Waits a random number of cycles, returning early when the agents are stopped."""
        cycles = self.rng.randint(low, high)
        while cycles > 0 and not self.stopping:
            step = min(cycles, 50)
            await ClockCycles(self.dut.clk, step)
            cycles -= step

    async def feed(self, warps, ahead=3):
        env = self.env
        for _ in range(warps):
            while len(env.driver.queue) + env.driver.pending >= ahead:
                await RisingEdge(self.dut.clk)
            env.send_warp(warp(self.next_warp_id(), [self.quad() for _ in range(8)]))
            self.warps_sent += 1

    async def progress(self):
        env = self.env
        while not self.stopping:
            await self.pause(1000, 1000)
            self.dut._log.info(
                f"cycle {env.clock.now}: {self.warps_sent} warps sent, {env.scoreboard.checked} results,"
                f" {env.scoreboard.outstanding} beats in flight, {len(env.memory.pending)} bursts, {self.tally},"
                f" {time.time() - self.wall:.0f} s, {self.search_time:.1f} s searching, {self.predict_time:.1f} s predicting"
            )

    async def service(self):
        """Software: pops fault records and replays or cancels parked warps, at its own pace."""
        while not self.stopping:
            await self.pause(*self.service_cycles)
            if self.stopping:
                break
            await self.service_once(pop_all=self.rng.random() < self.pop_all_chance)

    async def service_once(self, pop_all=True):
        env = self.env
        count = (await env.read(REG_FAULTQ_STATUS)) & 0x7F
        take = count if pop_all else self.rng.randint(0, count)
        for _ in range(take):
            record = await env.read_fault()
            await env.pop_fault()
            assert record.valid, f"FAULTQ_STATUS showed {count} records, head {record}"
            self.records_read.append(record)
        valid = await env.read(REG_PARK_VALID)
        for slot in range(16):
            if valid >> slot & 1:
                await self.handle_park(slot)

    async def handle_park(self, slot):
        env = self.env
        info = await env.read(park_info(slot))
        address = await env.read_park_address(slot)
        key = (info, address)
        if not info >> 31 or self.commanded.get(slot) == key:
            return
        warp_slot, warp_id, resume = info & 0x1F, (info >> 5) & 0x3F, (info >> 11) & 7
        beat = self.parked_beat(warp_id, resume)
        assert beat is not None, f"park slot {slot} holds warp {warp_id} beat {resume}, which is not the next beat due"
        prediction = self.before_remaps(beat, None, None) or env.model.predict(beat)
        assert prediction.status == XLATE_FAULT, f"park slot {slot}: warp {warp_id} beat {resume} predicted {prediction.status}"
        candidates = prediction.record.candidates or (prediction.record.address,)
        assert address in candidates, f"PARK_ADDR {address:#x} of slot {slot}, expected one of {[hex(a) for a in candidates]}"
        self.parks.append(dict(slot=slot, warp_slot=warp_slot, record=Record(
            FAULT_XLATE, XLATE_FAULT, resume, warp_id, address, beat.desc_index, parked=True)))
        self.note_dropped(warp_id, beat)
        self.tally["parks"] += 1
        if self.rng.random() < self.cancel_chance:
            env.scoreboard.cancel(warp_id, resume)
            command = PARK_CANCEL
            self.tally["cancels"] += 1
        else:
            self.map_region(address)
            command = PARK_REPLAY
            self.tally["replays"] += 1
        self.commanded[slot] = key
        await env.write(REG_PARK_CMD, slot | (command << 4))

    def note_dropped(self, warp_id, parked):
        """Records that the later beats of a parked warp may have made at the descriptor cache.

        Such a beat can reach the descriptor cache before the park, make its record
        there and then be dropped at result return. It makes another record when it is
        issued again after a REPLAY, and returns XLATE_FAULT after a CANCEL.
        """
        queue = list(self.env.scoreboard.queues[warp_id])
        later = queue[queue.index(parked) + 1:]
        for beat in later:
            if beat.beat <= parked.beat:
                break
            prediction = self.env.model.predict(beat)
            if prediction.status == DESC_ERROR:
                self.optional.append(prediction.record)

    def parked_beat(self, warp_id, resume):
        """The beat a park names: the oldest outstanding beat of that warp id with that number."""
        self.env.scoreboard._take_sent()
        queue = self.env.scoreboard.queues[warp_id]
        for position, beat in enumerate(queue):
            if beat.beat == resume:
                return beat
            if position + 1 < len(queue) and queue[position + 1].beat <= beat.beat:
                return None
        return None

    async def injector(self):
        """Data-store and tag-stage errors on resident lines while traffic runs."""
        dut = self.dut
        while not self.stopping:
            await self.pause(150, 700)
            if self.stopping:
                break
            kind = self.rng.choice(["sbe", "sbe", "dbe", "tag"] + (["state"] if self.state_flips else []))
            if kind in ("sbe", "dbe"):
                if not self.recent_beats:
                    continue
                beat, prediction = self.rng.choice(self.recent_beats)
                va, offset, _ = self.rng.choice(list(prediction.texels.values()))
                pa = self.env.mmu.translate(va)
                # a third detection on one FIFO entry ends its quad in DATA_ERROR, so a line
                # takes a second double-bit error only long after its refetch
                if pa is None or (kind == "dbe" and self.env.clock.now - self.dbe_lines.get(va, -10**9) < 5000):
                    continue
                started = time.time()
                slots = self.store.line_slots(bytes(self.env.memory.read(pa, 128)))
                self.search_time += time.time() - started
                if not slots:
                    continue
                # the word that holds a texel the quad read, so that its repeat reads it again
                bank, word = offset >> 4, (offset >> 3) & 1
                first = self.rng.randrange(DATA_BITS)
                bits = [first] if kind == "sbe" else [first, (first + self.rng.randrange(1, DATA_BITS)) % DATA_BITS]
                for slot in slots:
                    self.store.corrupt(bank, slot, word, bits)
                if kind == "dbe":
                    self.dbe_lines[va] = self.env.clock.now
                self.repeats.append(dict(op=beat.op, desc=beat.desc_index, samp=beat.samp_index, mask=beat.lane_mask,
                                         s=beat.s, t=beat.t, r=beat.r, lod=beat.lod, grad=beat.grad))
                self.injected[kind] += 1
                self.tally[kind] += 1
            elif kind == "tag":
                bank, line = self.rng.randrange(self.banks), self.rng.randrange(LINES_PER_TAG_BANK)
                flip_tag_parity(dut, bank, line)
                self.tag_flip_log.append((self.env.clock.now, bank, line))
                self.injected["tag"] += 1
                self.tally["tag_flips"] += 1
            else:
                self.flip_state(self.rng.randrange(self.banks), self.rng.randrange(LINES_PER_TAG_BANK))

    def flip_state(self, bank, line):
        flip_state_parity(self.dut, bank, line)
        self.state_flip_log.append((self.env.clock.now, bank, line))
        self.injected["state"] += 1
        self.tally["state_flips"] += 1

    def flip_held_states(self, count):
        """Flips the state parity of up to count lines that some sub-pass holds, or of random lines when none is held."""
        words = count_snapshot(self.dut)
        values = list(words.values())
        idle = max(set(values), key=values.count)
        held = [key for key, value in words.items() if value != idle]
        if not held:
            held = [(self.rng.randrange(self.banks), self.rng.randrange(LINES_PER_TAG_BANK))]
        for bank, line in self.rng.sample(held, min(count, len(held))):
            self.flip_state(bank, line)

    async def invalidator(self):
        # the first invalidate of a phase comes early and clears the texel cache, so every phase has one
        first = True
        while not self.stopping:
            await self.pause(*((300, 1500) if first else (1000, 4000)))
            if self.stopping:
                break
            bits = self.rng.choice([INV_DESC_CACHE, INV_TLB, INV_DESC_CACHE | INV_TLB])
            if self.texel_invalidates and (first or self.rng.random() < 0.6):
                bits |= INV_TEXEL_CACHE
            first = False
            if bits & INV_TEXEL_CACHE and self.state_flips:
                # lines in use, PENDING ones among them, go bad while the tag stage waits for its clear point
                await self.env.write(REG_INVALIDATE, bits)
                await ClockCycles(self.dut.clk, self.rng.randint(0, 40))
                self.flip_held_states(self.rng.randint(1, 3))
                self.tally["flips_at_invalidate"] += 1
                await self.wait_invalidate(bits)
            else:
                await self.env.invalidate(bits, limit=20000)
            self.tally["invalidates"] += 1

    async def wait_invalidate(self, bits, limit=20000):
        for _ in range(limit):
            if not (await self.env.read(REG_INVALIDATE)) & bits:
                return
        raise AssertionError(f"INVALIDATE {bits:#x} still busy after {limit} reads")

    async def credit_wobbler(self):
        while not self.stopping:
            self.env.monitor.credit_chance = self.rng.choice(CREDIT_CHANCES)
            await self.pause(500, 3000)

    # Phases and checks

    def set_phase(self):
        """Draws memory, MMU and credit behaviour for the next phase."""
        env, rng = self.env, self.rng
        memory, mmu = env.memory, env.mmu
        memory.latency = rng.choice(PHASE_SETTINGS["latency"])
        memory.jitter = rng.choice(PHASE_SETTINGS["jitter"])
        memory.interleave = rng.choice(PHASE_SETTINGS["interleave"])
        memory.arready_chance = rng.choice(PHASE_SETTINGS["arready_chance"])
        mmu.latency = rng.choice(PHASE_SETTINGS["walk_latency"])
        mmu.jitter = rng.choice(PHASE_SETTINGS["walk_jitter"])
        mmu.req_ready_chance = rng.choice(PHASE_SETTINGS["mmu_ready_chance"])
        env.driver.pause_chance = rng.choice([0.0, 0.1, 0.3])

    async def phase(self, warps):
        self.dut._log.info(f"phase with {warps} warps at cycle {self.env.clock.now}, {time.time() - self.wall:.0f} s")
        self.set_phase()
        self.start_agents()
        await self.feed(warps)
        # software keeps up while the last warps drain
        pace = self.service_cycles
        self.service_cycles = (50, 300)
        await self.env.wait_done(limit=400000)
        self.service_cycles = pace
        await self.stop_agents()
        await self.checkpoint()

    async def checkpoint(self):
        """With no beat in flight: every record read and matched, parks resolved, counters compared."""
        env = self.env
        self.tally["checkpoints"] += 1
        env.check()
        for _ in range(20000):
            if not env.memory.pending:
                break
            await RisingEdge(self.dut.clk)
        await self.service_once()
        assert (await env.read(REG_PARK_VALID)) == 0, "a warp is still parked with every beat answered"
        status = await env.read(REG_FAULTQ_STATUS)
        assert status & 0x7F == 0, f"FAULTQ_STATUS {status:#x} after the queue was drained"
        counts = [await env.read(err_count(n)) for n in range(ERR_COUNTERS)]
        expected = self.expected_records()
        self.compare_records(expected, counts[CNT_FAULTQ_OVERFLOW] - self.overflow_seen)
        self.overflow_seen = counts[CNT_FAULTQ_OVERFLOW]
        self.compare_counters(counts)
        if status >> 8 & 1:
            self.tally["overflowed"] += 1
            await env.write(REG_FAULTQ_POP, 2)
        quads = await env.read(REG_PERF_QUADS)
        rbeats = await env.read(REG_PERF_RBEATS)
        results = len(env.monitor.results) - self.epoch["results"]
        beats = env.memory.r_beats - self.epoch["rbeats"]
        if (quads, rbeats) != (results & 0xFFFFFFFF, beats & 0xFFFFFFFF):
            self.findings.append(f"PERF_QUADS {quads} and PERF_RBEATS {rbeats}, {results} results and {beats} R beats")
        # the block is quiet here, so the fault pages can change
        await self.arm_faults(share=0.3)

    def expected_records(self):
        env, epoch = self.env, self.epoch
        expected = [entry.record for entry in env.scoreboard.records[epoch["records"]:]]
        for cycle, arid, addr, resp in env.memory.completed[epoch["completed"]:]:
            if resp != RESP_OKAY and arid <= 0x80:
                expected.append(Record(FAULT_LINE_BUS, BUS_ERROR, 0, 0, env.line_va(addr), 0))
        expected += [park["record"] for park in self.parks]
        return expected

    def compare_records(self, expected, overflow):
        """Records of one unit keep their order, records of different units may interleave.

        With an overflow the records read must be an ordered subset of each unit's.
        """
        read = self.records_read
        try:
            extra = self.match_records(read, expected, overflow)
            self.tally["records"] += len(read)
            self.tally["dropped_beat_records"] = self.tally.get("dropped_beat_records", 0) + extra
        except AssertionError as error:
            self.findings.append(f"checkpoint {self.tally['checkpoints']} at cycle {self.env.clock.now}: {error}")
            self.tally["records"] += len(read)
        self.records_read = []
        self.parks = []
        self.optional = []
        self.epoch["records"] = len(self.env.scoreboard.records)
        self.epoch["completed"] = len(self.env.memory.completed)

    def match_records(self, read, expected, overflow):
        def by_unit(records):
            counts = {}
            for record in records:
                unit = self.unit_of(record.type, record.parked)
                counts[unit] = counts.get(unit, 0) + 1
            return counts

        extra = 0
        dropped = overflow
        units = {}
        for record in expected:
            units.setdefault(self.unit_of(record.type, record.parked), []).append(record)
        for record in read:
            want = units.get(self.unit_of(record.type, record.parked), [])
            if record.parked:
                match = next((w for w in want if record_matches(record, w)), None)
                assert match is not None, f"parked record {record} matches no park seen: {want[:4]}"
                park = next(p for p in self.parks if p["record"] is match)
                assert (record.park_slot, record.warp_slot) == (park["slot"], park["warp_slot"]), (
                    f"parked record {record}, park slot {park['slot']} warp slot {park['warp_slot']}"
                )
                want.remove(match)
                continue
            if not (want and record_matches(record, want[0])):
                optional = next((o for o in self.optional if record_matches(record, o)), None)
                if optional is not None:
                    self.optional.remove(optional)
                    extra += 1
                    continue
            while want and not record_matches(record, want[0]) and overflow:
                want.pop(0)
                overflow -= 1
            assert want and record_matches(record, want[0]), (
                f"record {record}, expected next {want[:2]}; by unit {by_unit(read)} read and {by_unit(expected)} made"
            )
            want.pop(0)
        assert len(read) + dropped == len(expected) + extra, (
            f"{len(read)} records read and {dropped} dropped, {len(expected)} made and {extra} made by dropped beats,"
            f" by unit {by_unit(read)} read and {by_unit(expected)} made"
        )
        return extra

    @staticmethod
    def unit_of(kind, parked):
        if kind <= 4:
            return "descriptor cache"
        if kind == FAULT_LINE_BUS:
            return "fill engine"
        if kind == FAULT_XLATE:
            return "parked" if parked else "translation"
        return "data"

    def compare_counters(self, counts):
        env, epoch = self.env, self.epoch
        failed = sum(1 for _, _, _, resp in env.memory.completed[self.bus_epoch:] if resp != RESP_OKAY)
        expected = {
            CNT_BUS_ERROR: failed,
            CNT_XLATE_FAULT: self.walk_faults,
            CNT_DESC_ERROR: env.scoreboard.by_status[DESC_ERROR] - epoch["desc_errors"],
            CNT_TLB_PARITY: 0,
            CNT_DESC_PARITY: 0,
            CNT_FIFO_DBE: 0,
            CNT_REQ_DBE: 0,
            CNT_META_ERROR: 0,
        }
        if not self.injected["sbe"]:
            expected[CNT_DATA_SBE] = 0
        if not self.injected["dbe"]:
            expected[CNT_DATA_DBE] = 0
        if not self.injected["tag"] and not self.injected["state"]:
            expected[CNT_TAG_PARITY] = 0
            expected[CNT_STATE_PARITY] = 0
        wrong = {n: (counts[n], value) for n, value in expected.items() if counts[n] != value}
        where = f"checkpoint {self.tally['checkpoints']} at cycle {env.clock.now}"
        if wrong:
            self.findings.append(f"{where}: ERR_COUNT n: (read, expected) {wrong}")
        # a bad state is found at most once, because its refetch, a fill's end or a clear rewrites it
        if counts[CNT_STATE_PARITY] > self.injected["state"]:
            self.findings.append(
                f"{where}: STATE_PARITY {counts[CNT_STATE_PARITY]} for {self.injected['state']} state flips,"
                f" state flips at {self.state_flip_log}"
            )
        # a double-bit error or a bad state starts a refetch, and so does a translation-faulted line with a bad
        # tag, which closes with the data flag; every refetch AR was counted before it went out
        detections = counts[CNT_DATA_DBE] + counts[CNT_STATE_PARITY]
        refetches = counts[CNT_REFETCH]
        ars = [(cycle, hex(addr)) for cycle, arid, addr, _ in env.memory.ar_log if arid == 0x80 and cycle >= epoch["cycle"]]
        bound = detections + counts[CNT_TAG_PARITY]
        if not (len(ars) <= refetches <= bound and (refetches > 0 or detections == 0)):
            self.findings.append(
                f"{where}: REFETCH {refetches} for {counts[CNT_DATA_DBE]} DATA_DBE and"
                f" {counts[CNT_STATE_PARITY]} STATE_PARITY, refetch AR (cycle, PA) {ars}, state flips at {self.state_flip_log},"
                f" tag flips at {self.tag_flip_log}"
            )
        self.last_counts = counts

    async def reset_block(self):
        """A reset in mid-traffic, then the registers the software sets after every reset."""
        env = self.env
        await env.apb.wait()
        await env.reset(cycles=self.rng.randint(3, 10))
        self.tally["resets"] += 1
        self.start_epoch()
        assert (await env.read(REG_PARK_VALID)) == 0, "PARK_VALID after reset"
        assert (await env.read(REG_FAULTQ_STATUS)) == 0, "FAULTQ_STATUS after reset"
        assert (await env.read(REG_CTRL)) == 0, "CTRL after reset"
        counts = [await env.read(err_count(n)) for n in range(ERR_COUNTERS)]
        assert not any(counts), f"error counters after reset {counts}"
        await env.start_tables()
        await env.set_counts(DESC_COUNT, SAMP_COUNT)

    async def finish(self):
        env = self.env
        await env.finish()
        # the monitor has this read by the time the master returns it
        status = await env.read(REG_FAULTQ_STATUS)
        last = env.apb_agent.monitor.transfers[-1]
        assert (last.address, last.write, last.data) == (REG_FAULTQ_STATUS, False, status), (
            f"the APB monitor's last transfer is {last}, not the read just returned"
        )
        assert self.tally["parks"], "no warp was parked"
        results = env.scoreboard.checked
        faults = self.tally["records"]
        missing = [n for n in range(1, 17) if n not in self.aniso_seen]
        self.dut._log.info(
            f"{self.name}: seed {self.seed}, {self.tally}, injected {self.injected}, counters {self.last_counts},"
            f" status counts {dict(env.scoreboard.by_status)}, alternate predictions {env.scoreboard.alternates_taken},"
            f" N missing {missing}, views {sorted(self.views_seen)}, page sizes walked {sorted(self.page_sizes_walked)}"
        )
        print(f"METRIC {self.name} warps={self.warps_sent} results={results} faults={faults} seed={self.seed}")
        for finding in self.findings:
            self.dut._log.error(finding)
        assert not self.findings, f"{len(self.findings)} record or counter mismatches, first: {self.findings[0]}"


def run_seed(offset):
    return int(cocotb.RANDOM_SEED) * 7 + offset


async def new_soak(dut, name, offset, **options):
    soak = Soak(dut, name, run_seed(offset))
    await soak.build(**options)
    soak.start_epoch()
    return soak


@cocotb.test()
async def test_soak_mixed(dut):
    """Every op, view and fault kind at once, with line state flips and texel cache invalidates in every phase."""
    soak = await new_soak(dut, "test_soak_mixed", 1)
    for _ in range(MIXED_PHASES):
        await soak.phase(PHASE_WARPS)
    await soak.finish()


@cocotb.test()
async def test_soak_fault_pressure(dut):
    """Slow software: the fault queue fills and overflows, park slots run out and faults go unparked."""
    soak = await new_soak(dut, "test_soak_fault_pressure", 2)
    soak.service_cycles = (800, 3000)
    soak.pop_all_chance = 0.2
    soak.cancel_chance = 0.4
    for _ in range(PRESSURE_PHASES):
        await soak.arm_faults(share=0.8)
        await soak.phase(PHASE_WARPS)
    await soak.finish()


@cocotb.test()
async def test_soak_reset(dut):
    """A reset with fills, walks, parked warps and records outstanding, then more checked traffic."""
    soak = await new_soak(dut, "test_soak_reset", 3)
    env = soak.env
    await soak.phase(PHASE_WARPS)
    for round_ in range(RESETS):
        # software falls behind, so parks and records pile up before the reset
        soak.set_phase()
        soak.service_cycles = (3000, 6000)
        soak.pop_all_chance = 0.0
        await soak.arm_faults(share=0.8)
        soak.start_agents()
        first = soak.warps_sent
        feeder = cocotb.start_soon(soak.feed(2 * PHASE_WARPS))
        parked = 0
        for step in range(300):
            await ClockCycles(dut.clk, 50)
            if step % 10 == 9:
                parked = bin(await env.read(REG_PARK_VALID)).count("1")
            enough = soak.warps_sent - first >= PHASE_WARPS // 2 and env.memory.outstanding >= 4
            if enough and env.scoreboard.outstanding and (parked or step > 100):
                break
        await soak.stop_agents()
        seen = dict(
            bursts=env.memory.outstanding,
            walks=len(env.mmu.pending),
            beats=env.scoreboard.outstanding,
            parked=bin(await env.read(REG_PARK_VALID)).count("1"),
            records=(await env.read(REG_FAULTQ_STATUS)) & 0x7F,
        )
        feeder.kill()
        dut._log.info(f"reset {round_} in mid-traffic with {seen}")
        assert seen["beats"], "no beat in flight at the reset"
        await soak.reset_block()
        soak.service_cycles = (100, 1500)
        soak.pop_all_chance = 0.6
        await soak.phase(PHASE_WARPS)
    await soak.finish()
