"""BC6H block decoder, after the Khronos Data Format Specification, BPTC section, subsection BC6H."""
import re
from dataclasses import dataclass

from .bc7 import ANCHOR_2, PARTITIONS_2, WEIGHTS

BLOCK_BYTES = 16
TEXELS = 16


@dataclass(frozen=True)
class Mode:
    code: int  # value of the mode field, 2 or 5 bits
    transformed: bool
    partition_bits: int
    endpoint_bits: int
    delta_bits: tuple  # stored width of R, G, B of endpoints 1 to 3
    layout: str

    @property
    def regions(self):
        return 2 if self.partition_bits else 1

    @property
    def index_bits(self):
        return 3 if self.partition_bits else 4

    @property
    def index_start(self):
        return 82 if self.partition_bits else 65


# Block descriptions, LSB first. v[a:b] moves the next block bits into v[b], v[b+1] and on
# towards v[a], so v[10:15] is a reversed field whose first bit lands in v[15].
MODES = [
    Mode(0, True, 5, 10, (5, 5, 5),
         "m[1:0] g2[4] b2[4] b3[4] r0[9:0] g0[9:0] b0[9:0] r1[4:0] g3[4] g2[3:0] g1[4:0] b3[0]"
         " g3[3:0] b1[4:0] b3[1] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]"),
    Mode(1, True, 5, 7, (6, 6, 6),
         "m[1:0] g2[5] g3[4] g3[5] r0[6:0] b3[0] b3[1] b2[4] g0[6:0] b2[5] b3[2] g2[4] b0[6:0]"
         " b3[3] b3[5] b3[4] r1[5:0] g2[3:0] g1[5:0] g3[3:0] b1[5:0] b2[3:0] r2[5:0] r3[5:0]"
         " d[4:0]"),
    Mode(2, True, 5, 11, (5, 4, 4),
         "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[4:0] r0[10] g2[3:0] g1[3:0] g0[10] b3[0] g3[3:0]"
         " b1[3:0] b0[10] b3[1] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]"),
    Mode(6, True, 5, 11, (4, 5, 4),
         "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[3:0] r0[10] g3[4] g2[3:0] g1[4:0] g0[10] g3[3:0]"
         " b1[3:0] b0[10] b3[1] b2[3:0] r2[3:0] b3[0] b3[2] r3[3:0] g2[4] b3[3] d[4:0]"),
    Mode(10, True, 5, 11, (4, 4, 5),
         "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[3:0] r0[10] b2[4] g2[3:0] g1[3:0] g0[10] b3[0]"
         " g3[3:0] b1[4:0] b0[10] b2[3:0] r2[3:0] b3[1] b3[2] r3[3:0] b3[4] b3[3] d[4:0]"),
    Mode(14, True, 5, 9, (5, 5, 5),
         "m[4:0] r0[8:0] b2[4] g0[8:0] g2[4] b0[8:0] b3[4] r1[4:0] g3[4] g2[3:0] g1[4:0] b3[0]"
         " g3[3:0] b1[4:0] b3[1] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]"),
    Mode(18, True, 5, 8, (6, 5, 5),
         "m[4:0] r0[7:0] g3[4] b2[4] g0[7:0] b3[2] g2[4] b0[7:0] b3[3] b3[4] r1[5:0] g2[3:0]"
         " g1[4:0] b3[0] g3[3:0] b1[4:0] b3[1] b2[3:0] r2[5:0] r3[5:0] d[4:0]"),
    Mode(22, True, 5, 8, (5, 6, 5),
         "m[4:0] r0[7:0] b3[0] b2[4] g0[7:0] g2[5] g2[4] b0[7:0] g3[5] b3[4] r1[4:0] g3[4]"
         " g2[3:0] g1[5:0] g3[3:0] b1[4:0] b3[1] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]"),
    Mode(26, True, 5, 8, (5, 5, 6),
         "m[4:0] r0[7:0] b3[1] b2[4] g0[7:0] b2[5] g2[4] b0[7:0] b3[5] b3[4] r1[4:0] g3[4]"
         " g2[3:0] g1[4:0] b3[0] g3[3:0] b1[5:0] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]"),
    Mode(30, False, 5, 6, (6, 6, 6),
         "m[4:0] r0[5:0] g3[4] b3[0] b3[1] b2[4] g0[5:0] g2[5] b2[5] b3[2] g2[4] b0[5:0] g3[5]"
         " b3[3] b3[5] b3[4] r1[5:0] g2[3:0] g1[5:0] g3[3:0] b1[5:0] b2[3:0] r2[5:0] r3[5:0]"
         " d[4:0]"),
    Mode(3, False, 0, 10, (10, 10, 10),
         "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[9:0] g1[9:0] b1[9:0]"),
    Mode(7, True, 0, 11, (9, 9, 9),
         "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[8:0] r0[10] g1[8:0] g0[10] b1[8:0] b0[10]"),
    Mode(11, True, 0, 12, (8, 8, 8),
         "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[7:0] r0[10:11] g1[7:0] g0[10:11] b1[7:0] b0[10:11]"),
    Mode(15, True, 0, 16, (4, 4, 4),
         "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[3:0] r0[10:15] g1[3:0] g0[10:15] b1[3:0] b0[10:15]"),
]

MODE_BY_CODE = {mode.code: mode for mode in MODES}
RESERVED_CODES = (0b10011, 0b10111, 0b11011, 0b11111)

# BC6H uses the first 32 two-subset shapes of BC7, with the same anchors and weights
PARTITIONS = [[int(region) for region in shape] for shape in PARTITIONS_2[:32]]
ANCHORS = ANCHOR_2[:32]

_FIELD = re.compile(r"([a-z]\d?)\[(\d+)(?::(\d+))?\]")


def parse_layout(layout):
    """List of (name, bit) in block order, one entry per block bit."""
    bits = []
    for name, high, low in _FIELD.findall(layout):
        high = int(high)
        low = high if low == "" else int(low)
        step = 1 if high >= low else -1
        bits.extend((name, bit) for bit in range(low, high + step, step))
    return bits


LAYOUT_BITS = {mode.code: parse_layout(mode.layout) for mode in MODES}


def mode_code(word):
    if word & 0b10 == 0:
        return word & 0b11
    return word & 0b11111


def sign_extend(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def read_fields(mode, word):
    """Field values named as in the block description (m, d, r0 .. b3), unsigned."""
    fields = {}
    for position, (name, bit) in enumerate(LAYOUT_BITS[mode.code]):
        fields[name] = fields.get(name, 0) | (((word >> position) & 1) << bit)
    return fields


def endpoints(mode, fields, signed):
    """Endpoints e0 to e3 (e0, e1 only for one region) as (r, g, b) after the transform."""
    count = 2 * mode.regions
    points = []
    for channel, name in enumerate("rgb"):
        values = [fields.get(f"{name}{i}", 0) for i in range(count)]
        width = mode.endpoint_bits
        if signed:
            values[0] = sign_extend(values[0], width)
        if signed or mode.transformed:
            delta = mode.delta_bits[channel]
            values[1:] = [sign_extend(value, delta) for value in values[1:]]
        if mode.transformed:
            # The wrapped sum is an endpoint of EPB bits, which the signed format reads as two's
            # complement, so it is sign-extended once more.
            mask = (1 << width) - 1
            values[1:] = [(values[0] + value) & mask for value in values[1:]]
            if signed:
                values[1:] = [sign_extend(value, width) for value in values[1:]]
        points.append(values)
    return [tuple(points[channel][i] for channel in range(3)) for i in range(count)]


def unquantize(value, bits, signed):
    if not signed:
        if bits >= 15:
            return value
        if value == 0:
            return 0
        if value == (1 << bits) - 1:
            return 0xFFFF
        return ((value << 15) + 0x4000) >> (bits - 1)

    if bits >= 16:
        return value
    negative = value < 0
    value = abs(value)
    if value == 0:
        result = 0
    elif value >= (1 << (bits - 1)) - 1:
        result = 0x7FFF
    else:
        result = ((value << 15) + 0x4000) >> (bits - 1)
    return -result if negative else result


def interpolate(low, high, weight):
    # Python's >> floors, as the arithmetic shift of the Direct3D decoder does
    return ((64 - weight) * low + weight * high + 32) >> 6


def finish(value, signed):
    """Final scaling of an interpolated value to FP16 bits."""
    if not signed:
        return (value * 31) >> 6
    if value < 0:
        # A magnitude that scales to zero keeps no sign, so -1 gives +0.0
        magnitude = ((-value) * 31) >> 5
        return magnitude | 0x8000 if magnitude else 0
    return (value * 31) >> 5


def texel_indices(mode, partition, word):
    anchors = {0} if mode.regions == 1 else {0, ANCHORS[partition]}
    position = mode.index_start
    indices = []
    for n in range(TEXELS):
        width = mode.index_bits - (1 if n in anchors else 0)
        indices.append((word >> position) & ((1 << width) - 1))
        position += width
    assert position == 128
    return indices


def decode_block(block: bytes, signed: bool) -> list:
    if len(block) != BLOCK_BYTES:
        raise ValueError(f"a BC6H block is {BLOCK_BYTES} bytes, not {len(block)}")
    word = int.from_bytes(block, "little")
    code = mode_code(word)
    if code not in MODE_BY_CODE:
        return [(0, 0, 0)] * TEXELS

    mode = MODE_BY_CODE[code]
    fields = read_fields(mode, word)
    partition = fields.get("d", 0)
    points = endpoints(mode, fields, signed)
    points = [tuple(unquantize(value, mode.endpoint_bits, signed) for value in point) for point in points]
    indices = texel_indices(mode, partition, word)
    weights = WEIGHTS[mode.index_bits]

    texels = []
    for n in range(TEXELS):
        region = PARTITIONS[partition][n] if mode.regions == 2 else 0
        low, high = points[2 * region], points[2 * region + 1]
        weight = weights[indices[n]]
        texels.append(tuple(finish(interpolate(low[c], high[c], weight), signed) for c in range(3)))
    return texels


def decode_texel(block: bytes, n: int, signed: bool) -> tuple:
    return decode_block(block, signed)[n]
