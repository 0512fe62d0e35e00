"""BC7 blocks for stimulus, each field placed where the BC7 block layout of its mode puts it."""
import random

from model.bc7 import MODES, TEXELS, index_widths


class BitWriter:
    def __init__(self):
        self.value = 0
        self.position = 0

    def write(self, field: int, width: int):
        if not 0 <= field < (1 << width):
            raise ValueError(f"{field} does not fit in {width} bits")
        self.value |= field << self.position
        self.position += width


def _pbit_count(info):
    return 2 * info.subsets * info.endpoint_pbits + info.subsets * info.shared_pbits


def _random_indices(rng, widths):
    return [rng.getrandbits(width) for width in widths]


def build(mode, *, partition=0, rotation=0, index_selection=0, colors=None, alphas=None, pbits=None, indices=None,
          alpha_indices=None, rng=None) -> bytes:
    """One block of the given mode.

    colors[subset][endpoint] is the (R, G, B) of stored field values, alphas[subset][endpoint] the stored
    alpha, pbits the P-bits in block order (two per subset, or one shared per subset), indices the 16
    primary indices and alpha_indices the 16 secondary indices of modes 4 and 5, n = 4 * y + x. An
    anchor texel's index must have its top bit clear. Fields not given are drawn from rng.
    """
    rng = rng or random.Random()
    info = MODES[mode]
    pbit_count = _pbit_count(info)
    if colors is None:
        colors = [[[rng.getrandbits(info.color_bits) for _ in range(3)] for _ in range(2)]
                  for _ in range(info.subsets)]
    if alphas is None:
        alphas = [[rng.getrandbits(info.alpha_bits) for _ in range(2)] for _ in range(info.subsets)]
    if pbits is None:
        pbits = [rng.getrandbits(1) for _ in range(pbit_count)]
    widths = index_widths(mode, partition, info.index_bits)
    if indices is None:
        indices = _random_indices(rng, widths)
    widths2 = index_widths(mode, partition, info.index2_bits) if info.index2_bits else []
    if alpha_indices is None and info.index2_bits:
        alpha_indices = _random_indices(rng, widths2)

    if len(colors) != info.subsets or len(alphas) != info.subsets or len(pbits) != pbit_count:
        raise ValueError(f"mode {mode} has {info.subsets} subsets and {pbit_count} P-bits")
    if len(indices) != TEXELS or (info.index2_bits and len(alpha_indices) != TEXELS):
        raise ValueError("16 indices per index set")

    writer = BitWriter()
    writer.write(1 << mode, mode + 1)
    writer.write(partition, info.partition_bits)
    writer.write(rotation, info.rotation_bits)
    writer.write(index_selection, info.index_selection_bits)
    for channel in range(3):
        for subset in range(info.subsets):
            for endpoint in range(2):
                writer.write(colors[subset][endpoint][channel], info.color_bits)
    for subset in range(info.subsets):
        for endpoint in range(2):
            writer.write(alphas[subset][endpoint], info.alpha_bits)
    for pbit in pbits:
        writer.write(pbit, 1)
    for index, width in zip(indices, widths):
        writer.write(index, width)
    for index, width in zip(alpha_indices or [], widths2):
        writer.write(index, width)
    assert writer.position == 128, (mode, writer.position)
    return writer.value.to_bytes(16, "little")


def random_block_of(mode, rng) -> bytes:
    info = MODES[mode]
    return build(mode, partition=rng.getrandbits(info.partition_bits), rotation=rng.getrandbits(info.rotation_bits),
                 index_selection=rng.getrandbits(info.index_selection_bits), rng=rng)


def random_block(rng) -> bytes:
    return random_block_of(rng.randrange(len(MODES)), rng)


def reserved_block(rng) -> bytes:
    return bytes([0]) + rng.randbytes(15)


def _extreme(mode, partition, value, rng):
    """Every endpoint field and P-bit all zeros (value 0) or all ones (value 1)."""
    info = MODES[mode]
    color = (1 << info.color_bits) - 1 if value else 0
    alpha = (1 << info.alpha_bits) - 1 if value else 0
    pbit_count = _pbit_count(info)
    return build(mode, partition=partition, colors=[[[color] * 3] * 2] * info.subsets,
                 alphas=[[alpha] * 2] * info.subsets, pbits=[value] * pbit_count, rng=rng)


def _ramp(mode, rng, rotation=0, index_selection=0):
    """Endpoint 0 all zeros and endpoint 1 all ones, with the indices counting up, so every weight shows."""
    info = MODES[mode]
    partition = rng.getrandbits(info.partition_bits)
    ones = (1 << info.color_bits) - 1
    alpha = (1 << info.alpha_bits) - 1
    pbit_count = _pbit_count(info)
    if info.endpoint_pbits:
        pbits = [0, 1] * info.subsets
    else:
        pbits = [rng.getrandbits(1) for _ in range(pbit_count)]

    def counting(bits, down=False):
        widths = index_widths(mode, partition, bits)
        return [(TEXELS - 1 - n if down else n) % (1 << width) for n, width in enumerate(widths)]

    return build(mode, partition=partition, rotation=rotation, index_selection=index_selection,
                 colors=[[[0] * 3, [ones] * 3]] * info.subsets, alphas=[[0, alpha]] * info.subsets, pbits=pbits,
                 indices=counting(info.index_bits),
                 alpha_indices=counting(info.index2_bits, down=True) if info.index2_bits else None, rng=rng)


def directed(rng) -> list[tuple[str, bytes]]:
    cases = []
    for mode, info in enumerate(MODES):
        cases.append((f"mode{mode}", random_block_of(mode, rng)))
        cases.append((f"mode{mode}_zero", _extreme(mode, 0, 0, rng)))
        cases.append((f"mode{mode}_max", _extreme(mode, rng.getrandbits(info.partition_bits), 1, rng)))
        cases.append((f"mode{mode}_ramp", _ramp(mode, rng)))
        if info.partition_bits:
            for partition in range(1 << info.partition_bits):
                cases.append((f"mode{mode}_partition{partition}", build(mode, partition=partition, rng=rng)))
        if info.rotation_bits:
            for rotation in range(1 << info.rotation_bits):
                for selection in range(1 << info.index_selection_bits):
                    name = f"mode{mode}_rotation{rotation}_selection{selection}"
                    cases.append((name, build(mode, rotation=rotation, index_selection=selection, rng=rng)))
                    cases.append((name + "_ramp", _ramp(mode, rng, rotation, selection)))
    cases.append(("reserved_zero", bytes(16)))
    cases.append(("reserved_ones", bytes([0]) + bytes([0xFF] * 15)))
    cases.append(("reserved", reserved_block(rng)))
    return cases
