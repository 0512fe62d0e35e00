"""Parity on descriptor-cache tags and valid bits, and SECDED on its pin counts, injected under traffic."""
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.texture import RGBA8, Descriptor, Sampler
from tmu_env.env import start_env
from tmu_env.inject import CNT_DESC_PARITY, CNT_META_ERROR, clear_counters, counters, flip, handle_int, texel_quad
from tmu_env.stimulus import warp

INVALIDATE_DESC_CACHE = 2
ENTRIES = 64
DESCRIPTORS = 80
SAMPLERS = 80
KINDS = ("desc", "samp")


def meta(dut):
    """The descriptor cache's metadata instance, or a failure naming what is missing."""
    try:
        unit = dut.u_dsc.u_meta
        for kind in KINDS:
            for name in ("tag_q", "valid_q", "parity_q", "pin_q"):
                getattr(unit, f"{kind}_{name}")
    except AttributeError as error:
        raise AssertionError(f"descriptor cache metadata storage not found ({error})") from None
    return unit


def storage(dut, kind, name):
    return getattr(meta(dut), f"{kind}_{name}")


def valid_bits(dut, kind):
    return handle_int(storage(dut, kind, "valid_q")) or 0


def entry_of(dut, kind, index):
    """The valid entry whose tag is index, or None."""
    valid = valid_bits(dut, kind)
    tags = storage(dut, kind, "tag_q")
    for entry in range(ENTRIES):
        if (valid >> entry) & 1 and handle_int(tags[entry]) == index:
            return entry
    return None


async def meta_env(dut, seed, **options):
    """Small RGBA8 textures and nearest samplers of different LOD bias, more of each than the cache holds."""
    rng = random.Random(seed)
    textures = [Descriptor(fmt=RGBA8, width=8, height=8) for _ in range(DESCRIPTORS)]
    samplers = [Sampler(lod_bias=rng.randint(-256, 256)) for _ in range(SAMPLERS)]
    env = await start_env(dut, textures, samplers, seed=seed, **options)
    return env, textures


def traffic(rng, textures, warp_ids, descriptors, samplers):
    """Warps whose beats each take a descriptor and a sampler from the given lists."""
    warps = []
    for warp_id in warp_ids:
        quads = []
        for _ in range(8):
            desc_index = rng.choice(descriptors)
            quad = texel_quad(textures[desc_index], rng.randrange(8), rng.randrange(8))
            quads.append(quad | dict(desc=desc_index, samp=rng.choice(samplers)))
        warps.append(warp(warp_id % 64, quads))
    return warps


async def send_all(env, warps, limit=200000):
    for beats in warps:
        env.send_warp(beats)
    await env.wait_done(limit)
    env.check()


async def wait_entry(env, kind, index, limit=4000):
    for _ in range(limit):
        entry = entry_of(env.dut, kind, index)
        if entry is not None:
            return entry
        await RisingEdge(env.dut.clk)
    raise AssertionError(f"no valid {kind} entry holds index {index}")


@cocotb.test()
async def test_tag_bit_flip(dut):
    """A tag bit flipped under traffic, so that the tag names another index in use, forces a miss and is counted."""
    env, textures = await meta_env(dut, 701)
    meta(dut)
    rng = random.Random(701)
    for kind, index, neighbour in (("desc", 5, 4), ("samp", 9, 8)):
        await send_all(env, traffic(rng, textures, range(8), list(range(16)), list(range(16))))
        await clear_counters(env, CNT_DESC_PARITY, CNT_META_ERROR)
        # keep the other index out of the cache, so that only the flipped tag could give it a hit
        descriptors = [d for d in range(20) if kind != "desc" or d != neighbour]
        samplers = [s for s in range(20) if kind != "samp" or s != neighbour]
        for beats in traffic(rng, textures, range(8, 16), descriptors, samplers):
            env.send_warp(beats)
        await ClockCycles(dut.clk, 60)
        entry = await wait_entry(env, kind, index)
        flip(storage(dut, kind, "tag_q")[entry], [0], "desc_parity")
        flipped = env.clock.now
        dut._log.info(f"{kind} entry {entry}: tag {index} turned into {neighbour} at cycle {flipped}")
        later = traffic(rng, textures, range(16, 24), [index, neighbour, 1, 2], [index, neighbour, 1, 2])
        await send_all(env, later)
        parity, meta_errors = await counters(env, CNT_DESC_PARITY, CNT_META_ERROR)
        dut._log.info(f"{kind}: DESC_PARITY {parity}, META_ERROR {meta_errors}")
        assert parity == 1, f"DESC_PARITY {parity}, expected one entry found with bad parity"
        assert meta_errors == 0, f"META_ERROR {meta_errors} for a tag parity error"


@cocotb.test()
async def test_valid_bit_flip(dut):
    """A valid bit flipped under traffic: set on a stale entry of a rewritten table entry, and cleared on a live one."""
    env, textures = await meta_env(dut, 702)
    meta(dut)
    rng = random.Random(702)
    for kind in KINDS:
        await send_all(env, traffic(rng, textures, range(8), list(range(12)), list(range(12))))
        # the index in the highest entry, so that the few entries filled after the invalidate leave it alone
        held = {entry_of(dut, kind, index): index for index in range(12)}
        entry = max(e for e in held if e is not None)
        stale = held[entry]
        # the table entry now names another texture or sampler, and the cache is invalidated as software must
        if kind == "desc":
            replacement = Descriptor(fmt=RGBA8, width=8, height=8)
            env.layout.place_texture(replacement)
            textures[stale] = replacement
            env.layout.write_descriptor(stale, replacement)
        else:
            env.layout.write_sampler(stale, Sampler(lod_bias=rng.randint(300, 600), mag_linear=1, min_linear=1))
        await env.invalidate(INVALIDATE_DESC_CACHE)
        assert not (valid_bits(dut, kind) >> entry) & 1, f"{kind} entry {entry} still valid after the invalidate"
        await clear_counters(env, CNT_DESC_PARITY, CNT_META_ERROR)

        # traffic on other indices, then the stale entry comes back to life with bad parity
        for beats in traffic(rng, textures, range(8, 12), [20, 21, 22], [20, 21, 22]):
            env.send_warp(beats)
        await wait_entry(env, kind, 20)
        dut._log.info(f"{kind} entry {entry} holds stale index {stale}, valid bits {valid_bits(dut, kind):#x}")
        if handle_int(storage(dut, kind, "tag_q")[entry]) == stale and not (valid_bits(dut, kind) >> entry) & 1:
            flip(storage(dut, kind, "valid_q"), [entry])
            dut._log.info(f"{kind} entry {entry} with stale tag {stale} set valid at cycle {env.clock.now}")
        else:
            raise AssertionError(f"{kind} entry {entry} was reused before the flip, the case did not arise")
        await send_all(env, traffic(rng, textures, range(12, 20), [stale, 20, 21], [stale, 20, 21]))
        (set_parity,) = await counters(env, CNT_DESC_PARITY)

        # a live entry loses its valid bit while its index is in use
        busy = traffic(rng, textures, range(20, 28), [stale, 30, 31], [stale, 30, 31])
        for beats in busy:
            env.send_warp(beats)
        live = await wait_entry(env, kind, 30)
        flip(storage(dut, kind, "valid_q"), [live])
        dut._log.info(f"{kind} entry {live} with tag 30 cleared at cycle {env.clock.now}")
        await env.wait_done(200000)
        env.check()
        await send_all(env, traffic(rng, textures, range(28, 36), list(range(40)), list(range(40))))
        parity, meta_errors = await counters(env, CNT_DESC_PARITY, CNT_META_ERROR)
        dut._log.info(f"{kind}: DESC_PARITY {set_parity} after the stale entry, {parity} in all, META_ERROR {meta_errors}")
        assert set_parity == 1, f"DESC_PARITY {set_parity} for the valid bit set with bad parity, expected 1"
        assert parity == 2, f"DESC_PARITY {parity} after the valid bit cleared with bad parity, expected 2"
        assert meta_errors == 0, f"META_ERROR {meta_errors} for a valid parity error"


@cocotb.test()
async def test_pin_count_double_bit(dut):
    """A double-bit error in a pinned entry's pin count under traffic: results right, counted once, cleared when idle."""
    env, textures = await meta_env(dut, 703)
    meta(dut)
    rng = random.Random(703)
    for kind in KINDS:
        await send_all(env, traffic(rng, textures, range(4), list(range(8)), list(range(8))))
        await clear_counters(env, CNT_DESC_PARITY, CNT_META_ERROR)
        busy = traffic(rng, textures, range(4, 16), [6, 7], [6, 7])
        for beats in busy:
            env.send_warp(beats)
        await ClockCycles(dut.clk, 20)
        entry = await wait_entry(env, kind, 6)
        pins = storage(dut, kind, "pin_q")
        word = handle_int(pins[entry])
        flip(pins[entry], [0, 3])
        dut._log.info(f"{kind} entry {entry} pin word {word} given a double-bit error at cycle {env.clock.now}")
        # more distinct indices than entries, so the cache replaces entries while the bad count waits
        await ClockCycles(dut.clk, 10)
        for beats in traffic(rng, textures, range(16, 40), list(range(DESCRIPTORS)), list(range(SAMPLERS))):
            env.send_warp(beats)
        await env.wait_done(400000)
        env.check()
        (meta_errors,) = await counters(env, CNT_META_ERROR)
        # once idle, the entry is free again and every index can still be used
        await send_all(env, traffic(rng, textures, range(40, 56), list(range(DESCRIPTORS)), list(range(SAMPLERS))))
        words = [handle_int(pins[e]) for e in range(ENTRIES)]
        dut._log.info(f"{kind}: META_ERROR {meta_errors}, pin word now {words[entry]}")
        assert meta_errors == 1, f"META_ERROR {meta_errors}, expected one uncorrectable pin count"
        # with no quad in flight every pin count is zero again, the damaged one included
        assert len(set(words)) == 1, f"{kind} pin words differ when idle: {sorted(set(words))}"
