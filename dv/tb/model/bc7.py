"""BC7 block decoder, from the Khronos Data Format Specification, BPTC compressed texture image formats, BC7."""
from typing import NamedTuple


class Mode(NamedTuple):
    subsets: int
    partition_bits: int
    rotation_bits: int
    index_selection_bits: int
    color_bits: int
    alpha_bits: int
    endpoint_pbits: int
    shared_pbits: int
    index_bits: int
    index2_bits: int


# Mode-dependent BPTC parameters
MODES = [
    Mode(3, 4, 0, 0, 4, 0, 1, 0, 3, 0),
    Mode(2, 6, 0, 0, 6, 0, 0, 1, 3, 0),
    Mode(3, 6, 0, 0, 5, 0, 0, 0, 2, 0),
    Mode(2, 6, 0, 0, 7, 0, 1, 0, 2, 0),
    Mode(1, 0, 2, 1, 5, 6, 0, 0, 2, 3),
    Mode(1, 0, 2, 0, 7, 8, 0, 0, 2, 2),
    Mode(1, 0, 0, 0, 7, 7, 1, 0, 4, 0),
    Mode(2, 6, 0, 0, 5, 5, 1, 0, 2, 0),
]

WEIGHTS = {
    2: [0, 21, 43, 64],
    3: [0, 9, 18, 27, 37, 46, 55, 64],
    4: [0, 4, 9, 13, 17, 21, 26, 30, 34, 38, 43, 47, 51, 55, 60, 64],
}

# Subset of texel n = 4 * y + x, one string per partition number
PARTITIONS_2 = [
    "0011001100110011", "0001000100010001", "0111011101110111", "0001001100110111",
    "0000000100010011", "0011011101111111", "0001001101111111", "0000000100110111",
    "0000000000010011", "0011011111111111", "0000000101111111", "0000000000010111",
    "0001011111111111", "0000000011111111", "0000111111111111", "0000000000001111",
    "0000100011101111", "0111000100000000", "0000000010001110", "0111001100010000",
    "0011000100000000", "0000100011001110", "0000000010001100", "0111001100110001",
    "0011000100010000", "0000100010001100", "0110011001100110", "0011011001101100",
    "0001011111101000", "0000111111110000", "0111000110001110", "0011100110011100",
    "0101010101010101", "0000111100001111", "0101101001011010", "0011001111001100",
    "0011110000111100", "0101010110101010", "0110100101101001", "0101101010100101",
    "0111001111001110", "0001001111001000", "0011001001001100", "0011101111011100",
    "0110100110010110", "0011110011000011", "0110011010011001", "0000011001100000",
    "0100111001000000", "0010011100100000", "0000001001110010", "0000010011100100",
    "0110110010010011", "0011011011001001", "0110001110011100", "0011100111000110",
    "0110110011001001", "0110001100111001", "0111111010000001", "0001100011100111",
    "0000111100110011", "0011001111110000", "0010001011101110", "0100010001110111",
]

PARTITIONS_3 = [
    "0011001102212222", "0001001122112221", "0000200122112211", "0222002200110111",
    "0000000011221122", "0011001100220022", "0022002211111111", "0011001122112211",
    "0000000011112222", "0000111111112222", "0000111122222222", "0012001200120012",
    "0112011201120112", "0122012201220122", "0011011211221222", "0011200122002220",
    "0001001101121122", "0111001120012200", "0000112211221122", "0022002200221111",
    "0111011102220222", "0001000122212221", "0000001101220122", "0000110022102210",
    "0122012200110000", "0012001211222222", "0110122112210110", "0000011012211221",
    "0022110211020022", "0110011020022222", "0011012201220011", "0000200022112221",
    "0000000211221222", "0222002200120011", "0011001200220222", "0120012001200120",
    "0000111122220000", "0120120120120120", "0120201212010120", "0011220011220011",
    "0011112222000011", "0101010122222222", "0000000021212121", "0022112200221122",
    "0022001100220011", "0220122102201221", "0101222222220101", "0000212121212121",
    "0101010101012222", "0222011102220111", "0002111200021112", "0000211221122112",
    "0222011101110222", "0002111211120002", "0110011001102222", "0000000021122112",
    "0110011022222222", "0022001100110022", "0022112211220022", "0000000000002112",
    "0002000100020001", "0222122202221222", "0101222222222222", "0111201122012220",
]

# Anchor texel of the second subset of two-subset partitions
ANCHOR_2 = [
    15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15,
    15, 2, 8, 2, 2, 8, 8, 15, 2, 8, 2, 2, 8, 8, 2, 2,
    15, 15, 6, 8, 2, 8, 15, 15, 2, 8, 2, 2, 2, 15, 15, 6,
    6, 2, 6, 8, 15, 15, 2, 2, 15, 15, 15, 15, 15, 2, 2, 15,
]

# Anchor texels of the second and third subsets of three-subset partitions
ANCHOR_3_SECOND = [
    3, 3, 15, 15, 8, 3, 15, 15, 8, 8, 6, 6, 6, 5, 3, 3,
    3, 3, 8, 15, 3, 3, 6, 10, 5, 8, 8, 6, 8, 5, 15, 15,
    8, 15, 3, 5, 6, 10, 8, 15, 15, 3, 15, 5, 15, 15, 15, 15,
    3, 15, 5, 5, 5, 8, 5, 10, 5, 10, 8, 13, 15, 12, 3, 3,
]
ANCHOR_3_THIRD = [
    15, 8, 8, 3, 15, 15, 3, 8, 15, 15, 15, 15, 15, 15, 15, 8,
    15, 8, 15, 3, 15, 8, 15, 8, 3, 15, 6, 10, 15, 15, 10, 8,
    15, 3, 15, 10, 10, 8, 9, 10, 6, 15, 8, 15, 3, 6, 6, 8,
    15, 3, 15, 15, 15, 15, 15, 15, 15, 15, 15, 15, 3, 15, 15, 8,
]

TEXELS = 16


def mode_of(block: bytes):
    """Mode number, or None for the reserved first byte of zero."""
    first = block[0]
    if first == 0:
        return None
    return (first & -first).bit_length() - 1


def subset_of(mode: int, partition: int, n: int) -> int:
    subsets = MODES[mode].subsets
    if subsets == 1:
        return 0
    table = PARTITIONS_2 if subsets == 2 else PARTITIONS_3
    return int(table[partition][n])


def anchors(mode: int, partition: int) -> list[int]:
    """Anchor texel of each subset, whose index is stored one bit short."""
    subsets = MODES[mode].subsets
    if subsets == 1:
        return [0]
    if subsets == 2:
        return [0, ANCHOR_2[partition]]
    return [0, ANCHOR_3_SECOND[partition], ANCHOR_3_THIRD[partition]]


def index_widths(mode: int, partition: int, bits: int) -> list[int]:
    anchor_texels = anchors(mode, partition)
    return [bits - 1 if n in anchor_texels else bits for n in range(TEXELS)]


class BitReader:
    def __init__(self, block: bytes):
        self.value = int.from_bytes(block, "little")
        self.position = 0

    def read(self, width: int) -> int:
        field = (self.value >> self.position) & ((1 << width) - 1)
        self.position += width
        return field


def expand(value: int, width: int) -> int:
    """Places a width-bit value in the top of a byte and repeats its top bits below it."""
    byte = value << (8 - width)
    return byte | (byte >> width)


def interpolate(e0: int, e1: int, weight: int) -> int:
    return ((64 - weight) * e0 + weight * e1 + 32) >> 6


def parse(block: bytes) -> dict:
    """Fields of a block that is not reserved, as stored."""
    mode = mode_of(block)
    info = MODES[mode]
    reader = BitReader(block)
    reader.read(mode + 1)
    partition = reader.read(info.partition_bits)
    rotation = reader.read(info.rotation_bits)
    index_selection = reader.read(info.index_selection_bits)

    # Colour is stored channel by channel, each subset's two endpoints together
    colors = [[[0, 0, 0] for _ in range(2)] for _ in range(info.subsets)]
    for channel in range(3):
        for subset in range(info.subsets):
            for endpoint in range(2):
                colors[subset][endpoint][channel] = reader.read(info.color_bits)
    alphas = [[reader.read(info.alpha_bits) for _ in range(2)] for _ in range(info.subsets)]

    pbit_count = 2 * info.subsets * info.endpoint_pbits + info.subsets * info.shared_pbits
    pbits = [reader.read(1) for _ in range(pbit_count)]

    widths = index_widths(mode, partition, info.index_bits)
    indices = [reader.read(width) for width in widths]
    alpha_indices = None
    if info.index2_bits:
        widths = index_widths(mode, partition, info.index2_bits)
        alpha_indices = [reader.read(width) for width in widths]
    assert reader.position == 128, (mode, reader.position)

    return {
        "mode": mode,
        "partition": partition,
        "rotation": rotation,
        "index_selection": index_selection,
        "colors": colors,
        "alphas": alphas,
        "pbits": pbits,
        "indices": indices,
        "alpha_indices": alpha_indices,
    }


def endpoints(fields: dict) -> list[list[tuple[int, int, int, int]]]:
    """8-bit RGBA of each subset's two endpoints."""
    info = MODES[fields["mode"]]
    result = []
    for subset in range(info.subsets):
        pair = []
        for endpoint in range(2):
            if info.endpoint_pbits:
                pbit = fields["pbits"][2 * subset + endpoint]
            elif info.shared_pbits:
                pbit = fields["pbits"][subset]
            else:
                pbit = None
            channels = list(fields["colors"][subset][endpoint])
            widths = [info.color_bits] * 3
            if info.alpha_bits:
                channels.append(fields["alphas"][subset][endpoint])
                widths.append(info.alpha_bits)
            # The P-bit goes below the stored bits of every channel, alpha included
            if pbit is not None:
                channels = [(value << 1) | pbit for value in channels]
                widths = [width + 1 for width in widths]
            values = [expand(value, width) for value, width in zip(channels, widths)]
            if not info.alpha_bits:
                values.append(255)
            pair.append(tuple(values))
        result.append(pair)
    return result


def decode_block(block: bytes) -> list[tuple[int, int, int, int]]:
    block = bytes(block)
    assert len(block) == 16
    mode = mode_of(block)
    if mode is None:
        return [(0, 0, 0, 0)] * TEXELS

    info = MODES[mode]
    fields = parse(block)
    ends = endpoints(fields)

    # Index selection 1 swaps the roles of the two index sets of mode 4
    color_indices, color_bits = fields["indices"], info.index_bits
    alpha_indices, alpha_bits = fields["indices"], info.index_bits
    if info.index2_bits:
        if fields["index_selection"]:
            color_indices, color_bits = fields["alpha_indices"], info.index2_bits
        else:
            alpha_indices, alpha_bits = fields["alpha_indices"], info.index2_bits

    texels = []
    for n in range(TEXELS):
        e0, e1 = ends[subset_of(mode, fields["partition"], n)]
        color_weight = WEIGHTS[color_bits][color_indices[n]]
        alpha_weight = WEIGHTS[alpha_bits][alpha_indices[n]]
        rgba = [interpolate(e0[c], e1[c], color_weight) for c in range(3)]
        rgba.append(interpolate(e0[3], e1[3], alpha_weight))
        rotation = fields["rotation"]
        if rotation:
            rgba[3], rgba[rotation - 1] = rgba[rotation - 1], rgba[3]
        texels.append(tuple(rgba))
    return texels


def decode_texel(block: bytes, n: int) -> tuple[int, int, int, int]:
    return decode_block(block)[n]
