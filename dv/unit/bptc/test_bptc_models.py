"""Model decoders against independent decoders, on known, forced and random blocks."""
import random

import cocotb

import bc6h_second as second
from model import bc6h as model
from tmu_env import bc6h_blocks

RANDOM_BLOCKS = 25_000
MODE_CODES = (0, 1, 2, 6, 10, 14, 18, 22, 26, 30, 3, 7, 11, 15)
RESERVED_CODES = (19, 23, 27, 31)
TWO_REGION_CODES = MODE_CODES[:10]
SHAPES = 32
NEG_INF = 0xFC00


def to_block(word):
    return word.to_bytes(16, "little")


def header_end(code):
    return 82 if code in TWO_REGION_CODES else 65


def endpoint_end(code):
    return 77 if code in TWO_REGION_CODES else 65


def mode_width(code):
    return 2 if code < 2 else 5


def put(word, start, width, value):
    mask = ((1 << width) - 1) << start
    return (word & ~mask) | ((value << start) & mask)


def put_field(word, code, name, value):
    """Writes one endpoint field through the second decoder's layout of the mode."""
    for position, (field, bit) in enumerate(second.ROUTES[code]):
        if field == name:
            word = put(word, position, 1, (value >> bit) & 1)
    return word


def field_width(code, name):
    return sum(1 for field, _ in second.ROUTES[code] if field == name)


# Hand-made blocks
#
# Each block is put together field by field from the layout tables, and its
# texels were worked out on paper with the unquantization, interpolation and
# final scaling rules. Texels not listed take the value given for "rest".

# Mode 11 (code 00011), unsigned, 10-bit endpoints. r0 = 0, g0 = 1023, b0 = 512,
# r1 = 1023, g1 = 0, b1 = 1 unquantize to 0, 0xFFFF, 32800 and 0xFFFF, 0, 96.
# Texel 5 has index 15 (weight 64), texel 10 index 7 (weight 30), the rest 0.
# Texel 10 R: (0 * 34 + 65535 * 30 + 32) >> 6 = 30720, 30720 * 31 >> 6 = 0x3A20.
HAND_UNTRANSFORMED = (
    0b00011 | 0x3FF << 15 | 0x200 << 25 | 0x3FF << 35 | 0x001 << 55 | 0xF << (68 + 4 * 4) | 0x7 << (68 + 4 * 9),
    False,
    {"rest": (0x0000, 0x7BFF, 0x3E0F), 5: (0x7BFF, 0x0000, 0x002E), 10: (0x3A20, 0x41DF, 0x210E)},
)

# Mode 1 (code 00), unsigned, shape 17 (region 1 is texels 1, 2, 3 and 7, anchor
# texel 2). Base r0 = 100, g0 = 1023, b0 = 5 with 5-bit deltas r1 +5, g1 -1,
# b1 -16, r2 +15, g2 +1, b2 -15, r3 -1, g3 -16, b3 +1. Wrapped at 10 bits the
# endpoints are r 100 105 115 99, g 1023 1022 0 1007, b 5 1013 1014 6, which
# unquantize to 64x + 32 (0xFFFF for 1023). Indices: texel 0 is 3, texel 1 is 7,
# texel 2 (anchor, two bits) is 2, texel 4 is 5, texel 7 is 4, the rest 0.
HAND_TRANSFORMED = (
    0b00
    | 0 << 2 | 1 << 3 | 0 << 4                      # g2[4], b2[4], b3[4]
    | 100 << 5 | 0x3FF << 15 | 5 << 25              # r0, g0, b0
    | 0x05 << 35 | 1 << 40 | 0x1 << 41              # r1, g3[4], g2[3:0]
    | 0x1F << 45 | 1 << 50 | 0x0 << 51              # g1, b3[0], g3[3:0]
    | 0x10 << 55 | 0 << 60 | 0x1 << 61              # b1, b3[1], b2[3:0]
    | 0x0F << 65 | 0 << 70 | 0x1F << 71 | 0 << 76   # r2, b3[2], r3, b3[3]
    | 17 << 77                                      # shape
    | 3 << 82 | 7 << 84 | 2 << 87 | 0 << 89 | 5 << 92 | 4 << 101,
    False,
    {
        "rest": (0x0C2B, 0x7BFF, 0x00AA),
        0: (0x0C6C, 0x7BEC, 0x3429),
        1: (0x0C0C, 0x7A00, 0x00C9),
        2: (0x0D71, 0x2250, 0x5885),
        3: (0x0DFC, 0x0000, 0x7AD9),
        4: (0x0C9A, 0x7BDE, 0x5866),
        7: (0x0CDD, 0x4688, 0x3448),
    },
)

# Mode 12 (code 00111), signed, 11-bit base and 9-bit deltas. r0 = -1000,
# g0 = -1024, b0 = 300 and deltas -200, +255, -256 give r1 = -1200, which wraps
# to +848, g1 = -769 and b1 = 44. Unquantized: r -32016 27152, g -32767 -24624,
# b 9616 1424. Texel 1 has index 15, texel 2 index 8 (weight 34), texel 3 index 1
# (weight 4). Texel 2 R: (-32016 * 30 + 27152 * 34 + 32) >> 6 = -583, which
# scales to 0x8000 | (583 * 31 >> 5) = 0x8234.
HAND_SIGNED = (
    0b00111 | 0x018 << 5 | 0x12C << 25 | 0x138 << 35 | 1 << 44 | 0x0FF << 45 | 1 << 54 | 0x100 << 55
    | 15 << 68 | 8 << 72 | 1 << 76,
    True,
    {
        "rest": (0xF927, 0xFBFF, 0x2463),
        1: (0x66BF, 0xDD2E, 0x0563),
        2: (0x8234, 0xEBA0, 0x13EB),
        3: (0xEB29, 0xFA11, 0x2273),
    },
)

# Mode 14 (code 01111), signed, 16-bit base stored with reversed high bits.
# r0 = -32768 with delta 0, g0 = -32768 with delta +1, b0 = 0x1234 with delta -1.
# Texel 1 has index 7 (weight 30), texel 2 index 8 (weight 34), texel 3 index 15.
# G is -Inf below weight 32 and -32767 (0xFBFF) from there on.
HAND_NEG_INF = (
    0b01111 | 1 << 39 | 1 << 49 | 1 << 45 | 0x234 << 25 | 1 << 62 | 0xF << 55 | 7 << 68 | 8 << 72 | 15 << 76,
    True,
    {
        "rest": (0xFC00, 0xFC00, 0x11A2),
        2: (0xFC00, 0xFBFF, 0x11A1),
        3: (0xFC00, 0xFBFF, 0x11A1),
    },
)

# Mode 14, signed, every base -1 and every delta 0, so each texel interpolates to
# -1. The final scaling gives a magnitude of 31 >> 5 = 0 and takes the sign
# after that, so the result is +0.0 (0x0000), not -0.0, as the interface
# specification's BC7 and BC6H subsection requires.
HAND_MINUS_ONE = (
    0b01111 | 0x3FF << 5 | 0x3FF << 15 | 0x3FF << 25 | 0x3F << 39 | 0x3F << 49 | 0x3F << 59,
    True,
    {"rest": (0x0000, 0x0000, 0x0000)},
)

HAND_BLOCKS = {
    "untransformed one-region": HAND_UNTRANSFORMED,
    "transformed two-region": HAND_TRANSFORMED,
    "signed negative endpoints": HAND_SIGNED,
    "signed 16-bit -Inf": HAND_NEG_INF,
    "signed value of -1": HAND_MINUS_ONE,
}


def hand_expected(texels):
    return [texels.get(n, texels["rest"]) for n in range(16)]


# Field-forcing generator


def forced_blocks(rng, signed):
    """Labelled blocks with the mode, shape, endpoint and index fields forced."""
    blocks = []

    def add(label, word):
        blocks.append((label, to_block(word)))

    def with_mode(code, word):
        return put(word, 0, mode_width(code), code)

    # Every mode and reserved code over random fields
    for code in MODE_CODES + RESERVED_CODES:
        for _ in range(40):
            add(f"code {code} random", with_mode(code, rng.getrandbits(128)))

    # Every shape of every two-region mode
    for code in TWO_REGION_CODES:
        for shape in range(SHAPES):
            for _ in range(4):
                add(f"code {code} shape {shape}", put(with_mode(code, rng.getrandbits(128)), 77, 5, shape))

    # Whole endpoint area at zero and at ones, every shape for two-region modes
    for code in MODE_CODES:
        first = mode_width(code)
        last = endpoint_end(code)
        shapes = range(SHAPES) if code in TWO_REGION_CODES else [None]
        for fill in (0, 1):
            for shape in shapes:
                for _ in range(2):
                    word = put(rng.getrandbits(128), first, last - first, -fill)
                    if shape is not None:
                        word = put(word, 77, 5, shape)
                    add(f"code {code} endpoints all {fill} shape {shape}", with_mode(code, word))
            for indices in (0, 1):
                word = put(rng.getrandbits(128), first, last - first, -fill)
                word = put(word, header_end(code), 128 - header_end(code), -indices)
                add(f"code {code} endpoints all {fill}, indices all {indices}", with_mode(code, word))

    # One endpoint field at a time
    for code in MODE_CODES:
        names = sorted({field for field, _ in second.ROUTES[code] if field not in ("m", "d")})
        for name in names:
            width = field_width(code, name)
            for value, tag in ((-1, "ones"), (0, "zero"), (1 << (width - 1), "top bit"), (1, "one")):
                add(f"code {code} {name} {tag}", put_field(with_mode(code, rng.getrandbits(128)), code, name, value))
                rest = put(rng.getrandbits(128), 0, endpoint_end(code), 0)
                add(f"code {code} {name} {tag}, rest zero", put_field(with_mode(code, rest), code, name, value))

    # Most negative base with small and full deltas
    for code in MODE_CODES:
        ends = 4 if code in TWO_REGION_CODES else 2
        for delta, tag in ((0, "0"), (1, "+1"), (-1, "-1"), (None, "random")):
            word = with_mode(code, rng.getrandbits(128))
            for letter in "rgb":
                width = field_width(code, f"{letter}0")
                word = put_field(word, code, f"{letter}0", 1 << (width - 1))
                for end in range(1, ends):
                    if delta is not None:
                        word = put_field(word, code, f"{letter}{end}", delta)
            add(f"code {code} base most negative, deltas {tag}", word)

    # Indices all zero and all ones
    for code in MODE_CODES:
        start = header_end(code)
        for fill in (0, 1):
            for _ in range(4):
                word = put(rng.getrandbits(128), start, 128 - start, -fill)
                add(f"code {code} indices all {fill}", with_mode(code, word))

    return blocks


FULL_COVERAGE = {(code, None) for code in MODE_CODES[10:] + RESERVED_CODES} | {
    (code, shape) for code in TWO_REGION_CODES for shape in range(SHAPES)}


def forced_coverage(blocks):
    """Mode codes and shapes that the blocks carry."""
    seen = set()
    for _, block in blocks:
        word = int.from_bytes(block, "little")
        code = word & 0x3 if word & 0x3 < 2 else word & 0x1F
        seen.add((code, (word >> 77) & 0x1F if code in TWO_REGION_CODES else None))
    return seen


def neg_inf_expected(delta):
    """Texels of the mode 14 block with every base -32768, deltas 0 or +1 and indices 0 to 15."""
    texels = []
    for n in range(16):
        # Indices 0 to 7 have weights below 32
        if delta == 0 or n < 8:
            texels.append((NEG_INF,) * 3)
        else:
            texels.append((0xFBFF,) * 3)
    return texels


def neg_inf_block(delta):
    word = 15
    for letter in "rgb":
        word = put_field(word, 15, f"{letter}0", 0x8000)
        word = put_field(word, 15, f"{letter}1", delta)
    for n in range(1, 16):
        word = put(word, 68 + 4 * (n - 1), 4, n)
    return to_block(word)


def fp16_legal(value, signed):
    """No NaN, no +Inf, and -Inf or a sign only for BC6H_SF16."""
    if not signed:
        return value < 0x7C00
    return value == NEG_INF or (value & 0x7FFF) < 0x7C00


def compare(label, block, signed, mismatches, texels=False):
    want = second.decode_block(block, signed)
    got = [tuple(texel) for texel in model.decode_block(block, signed)]
    if texels:
        got_texels = [tuple(model.decode_texel(block, n, signed)) for n in range(16)]
        if got_texels != got:
            mismatches.append((label, block, signed, "decode_texel", want, got_texels))
            return
    bad = [value for texel in want + got for value in texel if not fp16_legal(value, signed)]
    if got != want or bad:
        mismatches.append((label, block, signed, "decode_block", want, got))


def report(dut, mismatches, limit=20):
    for label, block, signed, function, want, got in mismatches[:limit]:
        kind = "SF16" if signed else "UF16"
        dut._log.error(f"{label}: block {block.hex()} {kind} {function}")
        for n in range(16):
            if want[n] != got[n]:
                dut._log.error(f"  texel {n} second {[hex(v) for v in want[n]]} model {[hex(v) for v in got[n]]}")


@cocotb.test()
async def bc6h_second_hand_blocks(dut):
    """The second decoder and the model on blocks worked out by hand."""
    failures = []
    for name, (word, signed, texels) in HAND_BLOCKS.items():
        expected = hand_expected(texels)
        for decoder_name, decoder in (("second", second), ("model", model)):
            seen = [tuple(texel) for texel in decoder.decode_block(to_block(word), signed)]
            for n in range(16):
                if seen[n] != expected[n]:
                    failures.append(f"{name} {decoder_name} texel {n}: expected "
                                    f"{[hex(v) for v in expected[n]]} seen {[hex(v) for v in seen[n]]}")
    for failure in failures:
        dut._log.error(failure)
    assert not failures, f"{len(failures)} hand-made texels differ"


@cocotb.test()
async def bc6h_model_against_second(dut):
    """Model BC6H decoder against the second decoder, bit for bit."""
    rng = random.Random(cocotb.RANDOM_SEED)
    mismatches = []
    counts = {}

    for signed in (False, True):
        for _ in range(RANDOM_BLOCKS):
            compare("random", to_block(rng.getrandbits(128)), signed, mismatches)
        counts["random", signed] = RANDOM_BLOCKS

        forced = forced_blocks(rng, signed)
        assert forced_coverage(forced) == FULL_COVERAGE, "forced blocks miss a mode or shape"
        for label, block in forced:
            compare(label, block, signed, mismatches, texels=True)
        counts["forced", signed] = len(forced)

        built = bc6h_blocks.directed(rng, signed)
        for label, block in built:
            compare(f"builder {label}", block, signed, mismatches, texels=True)
        counts["builder directed", signed] = len(built)

    # Reserved codes decode to zero in both
    for code in RESERVED_CODES:
        for signed in (False, True):
            block = to_block(put(rng.getrandbits(128), 0, 5, code))
            for name, decoder in (("second", second), ("model", model)):
                texels = [tuple(texel) for texel in decoder.decode_block(block, signed)]
                if texels != [(0, 0, 0)] * 16:
                    mismatches.append((f"reserved code {code} ({name})", block, signed, "decode_block",
                                       [(0, 0, 0)] * 16, texels))

    # The builder's two -Inf blocks, signed: both decoders agree and give -Inf
    neg_inf = bc6h_blocks.neg_inf_blocks()
    assert len(neg_inf) == 2, f"{len(neg_inf)} -Inf blocks from the builder"
    for label, block in neg_inf:
        compare(f"builder {label}", block, True, mismatches, texels=True)
        for name, decoder in (("second", second), ("model", model)):
            values = [value for texel in decoder.decode_block(block, True) for value in texel]
            if NEG_INF not in values:
                mismatches.append((f"builder {label} gives no -Inf ({name})", block, True, "decode_block",
                                   [(NEG_INF,) * 3] * 16, [tuple(t) for t in decoder.decode_block(block, True)]))

    # Our own -Inf blocks with known texels
    for delta in (0, 1):
        block = neg_inf_block(delta)
        expected = neg_inf_expected(delta)
        for name, decoder in (("second", second), ("model", model)):
            texels = [tuple(texel) for texel in decoder.decode_block(block, True)]
            if texels != expected:
                mismatches.append((f"-Inf with delta {delta} ({name})", block, True, "decode_block", expected, texels))

    for (kind, signed), number in counts.items():
        dut._log.info(f"{kind} blocks, {'SF16' if signed else 'UF16'}: {number}")
    report(dut, mismatches)
    assert not mismatches, f"{len(mismatches)} blocks differ between the model and the second decoder"
