"""BC6H texel decoder against the BC6H model, streaming and under stalls of its stage enables."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import bc6h
from tmu_env import bc6h_blocks

STAGES = 3
TEXELS = 16
REPORTED = 8


class Texel:
    def __init__(self, label, block, n, signed):
        self.label = label
        self.block = block
        self.n = n
        self.signed = signed
        self.expected = bc6h.decode_texel(block, n, signed)

    def describe(self):
        sign = "SF16" if self.signed else "UF16"
        return f"{self.label}, {sign} block {self.block.hex()} texel {self.n}"


def texels_of(blocks, signed):
    return [Texel(label, block, n, signed) for label, block in blocks for n in range(TEXELS)]


def channels(word):
    return tuple((word >> (16 * c)) & 0xFFFF for c in range(3))


def streaming(rng, held, offering):
    return [1] * STAGES


def random_bits(rng, held, offering):
    """Every stage enabled on its own, so registers also load from empty or overwritten ones."""
    return [int(rng.random() < 0.6) for _ in range(STAGES)]


def back_pressure(rng, held, offering):
    """Enables of a pipeline with valid bits and a consumer that takes the output at random.

    A stage is valid while its texel has not moved on, that is while the next register does
    not hold the same texel.
    """
    valid = [held[s] is not None and held[s] is not held[s + 1] for s in range(STAGES - 1)]
    enable = [0] * STAGES
    free = rng.random() < 0.6 or held[-1] is None
    enable[-1] = int(valid[-1] and free)
    for stage in range(STAGES - 2, 0, -1):
        enable[stage] = int(valid[stage - 1] and (not valid[stage] or enable[stage + 1]))
    enable[0] = int(offering and rng.random() < 0.7 and (not valid[0] or enable[1]))
    return enable


def pack(enable):
    return sum(bit << stage for stage, bit in enumerate(enable))


async def run(dut, texels, seed, enables=streaming, every=True):
    """Sends the texels in order and checks every one that reaches the last register.

    held mirrors the decoder registers: stage s loads stage s-1 (the inputs for s = 0) at
    every edge where enable[s] is high, and None stands for a register without a known texel.
    """
    rng = random.Random(seed)
    assert len(dut.enable) == STAGES, f"{len(dut.enable)} stage enables, not {STAGES}"
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.enable.value = 0
    dut.block.value = 0
    dut.texel.value = 0
    dut.is_signed.value = 0

    held = [None] * STAGES
    checked = set()
    mismatches = {}
    sent = 0
    offered = None
    applied = [0] * STAGES
    limit = 20 * len(texels) + 100
    for _ in range(limit):
        await RisingEdge(dut.clk)
        held = [offered if applied[0] else held[0]] + [
            held[s - 1] if applied[s] else held[s] for s in range(1, STAGES)]
        if applied[0] and offered is not None:
            sent += 1

        offered = texels[sent] if sent < len(texels) else None
        if offered is not None:
            dut.block.value = int.from_bytes(offered.block, "little")
            dut.texel.value = offered.n
            dut.is_signed.value = int(offered.signed)
        else:
            dut.block.value = rng.getrandbits(128)
            dut.texel.value = rng.randrange(TEXELS)
            dut.is_signed.value = rng.randrange(2)
        applied = enables(rng, held, offered is not None)
        dut.enable.value = pack(applied)

        await ReadOnly()
        last = held[-1]
        if last is not None:
            seen = channels(int(dut.rgb.value))
            if seen != last.expected:
                mismatches.setdefault(id(last), (last, seen))
            checked.add(id(last))
        if sent == len(texels) and all(texel is None or texel is held[-1] for texel in held[:-1]):
            break

    for texel, seen in list(mismatches.values())[:REPORTED]:
        expected = " ".join(f"{value:04x}" for value in texel.expected)
        got = " ".join(f"{value:04x}" for value in seen)
        dut._log.error(f"{texel.describe()}: expected {expected}, seen {got}")
    assert sent == len(texels), f"{sent} of {len(texels)} texels sent in {limit} cycles"
    if every:
        assert len(checked) == len(texels), f"{len(checked)} of {len(texels)} texels reached the output"
    else:
        assert checked, "no texel reached the output"
    assert not mismatches, f"{len(mismatches)} of {len(checked)} texels differ"
    dut._log.info(f"{len(checked)} texels checked")


def directed_group(signed, prefix):
    rng = random.Random(0xB6 + signed)
    return [(label, block) for label, block in bc6h_blocks.directed(rng, signed) if label.startswith(prefix)]


@cocotb.test()
async def bc6h_every_mode(dut):
    """Random fields in each of the 14 modes, unsigned then signed."""
    texels = []
    for signed in (False, True):
        blocks = [(label, block) for label, block in directed_group(signed, "mode ") if " random " in label]
        texels += texels_of(blocks, signed)
    await run(dut, texels, 1)


@cocotb.test()
async def bc6h_partition_shapes(dut):
    """Each of the 32 shapes in each two-region mode, unsigned then signed."""
    texels = []
    for signed in (False, True):
        blocks = [(label, block) for label, block in directed_group(signed, "mode ") if " partition " in label]
        texels += texels_of(blocks, signed)
    await run(dut, texels, 2)


@cocotb.test()
async def bc6h_extreme_endpoints(dut):
    """Base endpoint and deltas or other endpoints at zero, all ones, largest and most negative."""
    texels = []
    for signed in (False, True):
        blocks = [(label, block) for label, block in directed_group(signed, "mode ") if " e0 " in label]
        texels += texels_of(blocks, signed)
    await run(dut, texels, 3)


@cocotb.test()
async def bc6h_transformed_untransformed(dut):
    """Every mode with and without the endpoint transform, read with both signednesses."""
    rng = random.Random(4)
    texels = []
    for mode in bc6h_blocks.MODE_NUMBERS:
        kind = "transformed" if bc6h_blocks.mode_of(mode).transformed else "untransformed"
        for count in range(6):
            partition = rng.randrange(32) if bc6h_blocks.mode_of(mode).regions == 2 else 0
            block = bc6h_blocks.build(mode, partition=partition, rng=rng)
            for signed in (False, True):
                texels += texels_of([(f"mode {mode} {kind} {count}", block)], signed)
    await run(dut, texels, 4)


@cocotb.test()
async def bc6h_negative_infinity(dut):
    """The two -Inf blocks of BC6H_SF16, and the same blocks read as BC6H_UF16."""
    blocks = bc6h_blocks.neg_inf_blocks()
    texels = texels_of(blocks, True)
    infinite = [texel for texel in texels if texel.expected == (0xFC00,) * 3]
    assert len(infinite) == 16 + 8, f"the model gives -Inf for {len(infinite)} texels, not 24"
    await run(dut, texels + texels_of(blocks, False), 5)


@cocotb.test()
async def bc6h_reserved_modes(dut):
    """The four reserved mode fields with random remaining bits give +0.0 in every channel."""
    rng = random.Random(6)
    texels = []
    for code in bc6h.RESERVED_CODES:
        for count in range(4):
            block = bc6h_blocks.reserved_block(rng, code)
            for signed in (False, True):
                texels += texels_of([(f"reserved {code:05b} {count}", block)], signed)
    assert all(texel.expected == (0, 0, 0) for texel in texels)
    await run(dut, texels, 6)


def random_texels(seed, count):
    """Random blocks and texels, signedness chosen per texel."""
    rng = random.Random(seed)
    texels = []
    while len(texels) < count:
        signed = rng.random() < 0.5
        block = bc6h_blocks.random_block(rng, signed)
        if rng.random() < 0.1:
            code = rng.choice(bc6h.RESERVED_CODES)
            block = bc6h_blocks.reserved_block(rng, code)
        for _ in range(rng.randint(1, 4)):
            texels.append(Texel("random", block, rng.randrange(TEXELS), rng.random() < 0.5))
    return texels


@cocotb.test()
async def bc6h_random_streaming(dut):
    """Random blocks with every stage enabled on every cycle."""
    await run(dut, random_texels(7, 6000), 7)


@cocotb.test()
async def bc6h_random_back_pressure(dut):
    """Random blocks under the enables of a pipeline stalled at random from its output."""
    await run(dut, random_texels(8, 4000), 8, enables=back_pressure)


@cocotb.test()
async def bc6h_random_stage_enables(dut):
    """Random blocks under independent random stage enables, so some texels are overwritten
    before they reach the output and registers also load from a stage that holds none."""
    await run(dut, random_texels(9, 4000), 9, enables=random_bits, every=False)
