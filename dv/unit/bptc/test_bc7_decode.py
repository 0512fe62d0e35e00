"""BC7 texel decoder against the BC7 model, and the model against Pillow's BC7 decoder."""
import random
import re
from collections import Counter

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from PIL import Image

from model import bc7
from tmu_env import bc7_blocks as blocks

TEXELS = 16
REPORTED = 20


def pillow_block(block):
    raw = Image.frombytes("RGBA", (4, 4), bytes(block), "bcn", 7).tobytes()
    return [tuple(raw[4 * n:4 * n + 4]) for n in range(TEXELS)]


def random_bytes(rng):
    return rng.randbytes(16)


def unpack_rgba(word):
    return tuple((word >> (8 * channel)) & 0xFF for channel in range(4))


class Bench:
    """Drives the decoder and follows each texel through the enabled stages."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.stages = len(dut.enable)
        self.pipeline = [None] * self.stages
        self.decoded = {}
        self.failures = []
        self.checked = 0

    async def start(self):
        self.dut.enable.value = 0
        self.dut.block.value = 0
        self.dut.texel.value = 0
        self.dut.is_signed.value = 0
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start(start_high=False))
        await RisingEdge(self.dut.clk)

    def expected(self, block, n):
        if block not in self.decoded:
            self.decoded[block] = bc7.decode_block(block)
        return self.decoded[block][n]

    async def run(self, stimulus, enables=None):
        """Sends (label, block, texel) items, one in each cycle whose enable[0] is set.

        enables, when given, returns the enable vector of each cycle. In the other cycles the
        block and texel ports carry random values, which the checks then follow as unknown
        texels. The stages are flushed with such values at the end.
        """
        full = (1 << self.stages) - 1
        items = iter(stimulus)
        item = next(items, None)
        pending = None
        while True:
            await RisingEdge(self.dut.clk)
            if pending is not None:
                self._advance(*pending)
            if item is None and all(slot is None for slot in self.pipeline):
                break
            enable = enables() if enables and item is not None else full
            if item is not None and enable & 1:
                label, block, texel = item
                entry = (label, block, texel, self.expected(block, texel))
                item = next(items, None)
            else:
                block, texel, entry = self.rng.randbytes(16), self.rng.randrange(TEXELS), None
            self.dut.enable.value = enable
            self.dut.block.value = int.from_bytes(block, "little")
            self.dut.texel.value = texel
            self.dut.is_signed.value = self.rng.getrandbits(1)
            pending = (enable, entry)
            await ReadOnly()
            self._check()
        await RisingEdge(self.dut.clk)
        self.dut.enable.value = 0

    def _advance(self, enable, entry):
        # A stage that is not loaded keeps its texel, even when the next stage has taken it
        for stage in reversed(range(1, self.stages)):
            if enable >> stage & 1:
                self.pipeline[stage] = self.pipeline[stage - 1]
        if enable & 1:
            self.pipeline[0] = entry

    def _check(self):
        entry = self.pipeline[-1]
        if entry is None:
            return
        label, block, texel, expected = entry
        seen = unpack_rgba(int(self.dut.rgba.value))
        self.checked += 1
        if seen != expected:
            self.failures.append((label, block, texel, expected, seen))

    def report(self, name):
        log = self.dut._log
        labels = sorted({failure[0] for failure in self.failures})
        for label, block, texel, expected, seen in self.failures[:REPORTED]:
            mode = bc7.mode_of(block)
            log.error("%s: block %s (mode %s) texel %d expected RGBA %s seen %s", label, block.hex(), mode, texel,
                      expected, seen)
        by_mode = Counter(bc7.mode_of(failure[1]) for failure in self.failures)
        log.info("%s: %d texel checks, %d mismatches, by mode %s", name, self.checked, len(self.failures),
                 dict(sorted(by_mode.items(), key=str)))
        if self.checked == 0:
            raise AssertionError("no texel reached the output")
        if self.failures:
            raise AssertionError(f"{len(self.failures)} mismatches in {len(labels)} cases: {', '.join(labels[:20])}")


def every_texel(cases):
    return [(label, block, n) for label, block in cases for n in range(TEXELS)]


async def directed_run(dut, select):
    rng = random.Random(f"bc7-{select.__name__}")
    bench = Bench(dut, rng)
    await bench.start()
    cases = [(label, block) for label, block in blocks.directed(rng) if select(label)]
    assert cases, "no directed case selected"
    await bench.run(every_texel(cases))
    bench.report(select.__name__)


def modes(label):
    return re.fullmatch(r"mode\d(_zero|_max|_ramp)?", label) is not None


def partitions(label):
    return "_partition" in label


def rotations(label):
    return "_rotation" in label


def reserved(label):
    return label.startswith("reserved")


@cocotb.test()
async def model_against_pillow(dut):
    """Pillow's BC7 decoder as the independent reference for the model.

    Pillow returns alpha 255 for a block whose first byte is zero. The Khronos Data Format
    Specification (BPTC, BC7) says a decoder returns 0 in every channel of such a block, and
    the interface specification asks for R = G = B = A = 0, so the model keeps zero and those
    blocks are checked against zero, not against Pillow.
    """
    rng = random.Random("bc7-pillow")
    log = dut._log

    # One known block: mode 6, endpoints 0 and 255 in every channel, indices 0..15
    known = blocks.build(6, colors=[[[0, 0, 0], [127, 127, 127]]], alphas=[[0, 127]], pbits=[0, 1],
                         indices=list(range(TEXELS)))
    weights = bc7.WEIGHTS[4]
    assert bc7.decode_block(known) == [((w * 255 + 32) >> 6,) * 4 for w in weights]
    assert bc7.decode_block(known) == pillow_block(known), "known block"

    compared = 0
    mismatches = []
    sources = [("random_block", blocks.random_block), ("random_bytes", random_bytes)]
    for name, source in sources:
        for _ in range(20000):
            block = source(rng)
            if bc7.mode_of(block) is None:
                continue
            compared += 1
            if bc7.decode_block(block) != pillow_block(block):
                mismatches.append((name, block))
    for label, block in blocks.directed(rng):
        if bc7.mode_of(block) is None:
            assert bc7.decode_block(block) == [(0, 0, 0, 0)] * TEXELS, label
            continue
        compared += 1
        if bc7.decode_block(block) != pillow_block(block):
            mismatches.append((label, block))
    for label, block in mismatches[:REPORTED]:
        log.error("%s: block %s model %s Pillow %s", label, block.hex(), bc7.decode_block(block), pillow_block(block))
    log.info("%d blocks compared with Pillow, %d differ", compared, len(mismatches))
    assert not mismatches


@cocotb.test()
async def builder_round_trip(dut):
    """Every field the builder places is read back from the same place by the model."""
    rng = random.Random("bc7-builder")

    # Worked example of the specification: mode 2, partition 6, texel (1, 2) in subset 1 with its
    # index at block bits 115 and 116
    indices = [0] * TEXELS
    indices[9] = 3
    example = blocks.build(2, partition=6, colors=[[[0] * 3] * 2] * 3, pbits=[], indices=indices)
    assert int.from_bytes(example, "little") == (1 << 2) | (6 << 3) | (3 << 115)
    assert bc7.subset_of(2, 6, 9) == 1

    for _ in range(5000):
        mode = rng.randrange(len(bc7.MODES))
        block = blocks.random_block_of(mode, rng)
        fields = bc7.parse(block)
        rebuilt = blocks.build(fields["mode"], partition=fields["partition"], rotation=fields["rotation"],
                               index_selection=fields["index_selection"], colors=fields["colors"],
                               alphas=fields["alphas"], pbits=fields["pbits"], indices=fields["indices"],
                               alpha_indices=fields["alpha_indices"])
        assert rebuilt == block, (mode, block.hex())
        assert bc7.mode_of(block) == mode


@cocotb.test()
async def every_mode(dut):
    await directed_run(dut, modes)


@cocotb.test()
async def every_partition(dut):
    await directed_run(dut, partitions)


@cocotb.test()
async def every_rotation_and_selection(dut):
    await directed_run(dut, rotations)


@cocotb.test()
async def reserved_mode(dut):
    await directed_run(dut, reserved)


@cocotb.test()
async def random_streaming(dut):
    rng = random.Random("bc7-streaming")
    bench = Bench(dut, rng)
    await bench.start()
    stimulus = []
    for index in range(8000):
        block = blocks.random_block(rng)
        for n in rng.sample(range(TEXELS), 4):
            stimulus.append((f"random{index}", block, n))
    await bench.run(stimulus)
    bench.report("random_streaming")


@cocotb.test()
async def random_stalls(dut):
    rng = random.Random("bc7-stalls")
    bench = Bench(dut, rng)
    await bench.start()
    stimulus = []
    for index in range(6000):
        block = blocks.random_block(rng) if index % 16 else blocks.reserved_block(rng)
        for n in rng.sample(range(TEXELS), 4):
            stimulus.append((f"random{index}", block, n))

    # Stretches of streaming, of single stages held and of everything held
    mode = {"kind": "stream", "left": 0}

    def enables():
        if mode["left"] == 0:
            mode["kind"] = rng.choice(["stream", "random", "random", "hold"])
            mode["left"] = rng.randint(1, 12)
        mode["left"] -= 1
        if mode["kind"] == "stream":
            return (1 << bench.stages) - 1
        if mode["kind"] == "hold":
            return 0
        return rng.getrandbits(bench.stages)

    await bench.run(stimulus, enables)
    bench.report("random_stalls")
