"""BC6H stimulus blocks: random, built field by field, reserved and directed."""
from model.bc6h import ANCHORS, LAYOUT_BITS, MODES, RESERVED_CODES, TEXELS

# Modes are numbered 1 to 14 in the order of the block mode table (Direct3D numbering), so
# mode 1 has the 2-bit field 00 and mode 14 the 5-bit field 01111.
MODE_NUMBERS = range(1, len(MODES) + 1)
TWO_REGION_MODES = [number for number in MODE_NUMBERS if MODES[number - 1].regions == 2]
WIDE_MODE = 14


def mode_of(number):
    if number not in MODE_NUMBERS:
        raise ValueError(f"BC6H mode {number} is not in 1..{len(MODES)}")
    return MODES[number - 1]


def field_widths(number):
    """Stored width of R, G, B for each endpoint e0 to e3 of a mode."""
    mode = mode_of(number)
    return [(mode.endpoint_bits,) * 3] + [mode.delta_bits] * (2 * mode.regions - 1)


def anchor_texels(number, partition):
    mode = mode_of(number)
    return (0,) if mode.regions == 1 else (0, ANCHORS[partition])


def random_indices(rng, number, partition=0):
    mode = mode_of(number)
    anchors = anchor_texels(number, partition)
    return [rng.getrandbits(mode.index_bits - (n in anchors)) for n in range(TEXELS)]


def random_endpoints(rng, number):
    return [tuple(rng.getrandbits(width) for width in widths) for widths in field_widths(number)]


def build(mode, *, partition=0, endpoints=None, indices=None, rng=None):
    """Block of mode 1..14 from its quantized endpoint fields and texel indices.

    endpoints holds (r, g, b) of e0 to e3 (e0 and e1 for one region) as stored in the block,
    so the deltas of a transformed mode may be given as negative numbers. An index of an
    anchor texel must have its top bit clear.
    """
    spec = mode_of(mode)
    regions = spec.regions
    if regions == 1 and partition != 0:
        raise ValueError(f"BC6H mode {mode} has one region and no partition")
    if not 0 <= partition < 32:
        raise ValueError(f"BC6H partition {partition} is not in 0..31")
    if endpoints is None:
        endpoints = random_endpoints(rng, mode)
    if indices is None:
        indices = random_indices(rng, mode, partition)
    if len(endpoints) != 2 * regions or len(indices) != TEXELS:
        raise ValueError("BC6H endpoints or indices of the wrong length")

    fields = {"m": spec.code, "d": partition}
    for i, (point, widths) in enumerate(zip(endpoints, field_widths(mode))):
        for name, value, width in zip("rgb", point, widths):
            fields[f"{name}{i}"] = value & ((1 << width) - 1)

    word = 0
    for position, (name, bit) in enumerate(LAYOUT_BITS[spec.code]):
        word |= ((fields[name] >> bit) & 1) << position

    position = spec.index_start
    anchors = anchor_texels(mode, partition)
    for n, index in enumerate(indices):
        width = spec.index_bits - (n in anchors)
        if not 0 <= index < (1 << width):
            raise ValueError(f"index {index} of texel {n} does not fit {width} bits")
        word |= index << position
        position += width
    return word.to_bytes(16, "little")


def _extreme_values(width, signed):
    """Field patterns at the ends of the range: zero, all ones, then largest and most negative."""
    values = [0, (1 << width) - 1]
    if signed:
        values += [(1 << (width - 1)) - 1, 1 << (width - 1)]
    return values


def random_block(rng, signed):
    """Any mode, random fields, and in a quarter of the blocks endpoints at the range ends."""
    mode = rng.choice(MODE_NUMBERS)
    partition = rng.randrange(32) if mode_of(mode).regions == 2 else 0
    endpoints = None
    if rng.random() < 0.25:
        endpoints = [tuple(rng.choice(_extreme_values(width, signed)) for width in widths)
                     for widths in field_widths(mode)]
    return build(mode, partition=partition, endpoints=endpoints, rng=rng)


def reserved_block(rng, code):
    if code not in RESERVED_CODES:
        raise ValueError(f"BC6H mode field {code:05b} is not reserved")
    return ((rng.getrandbits(123) << 5) | code).to_bytes(16, "little")


def neg_inf_blocks():
    """The two -Inf cases of BC6H_SF16, in the 16-bit mode with all three channels alike.

    Texel n takes index n, so texels 0 to 7 have weights below 32. In the second block
    texels 8 to 15 decode to -32767 (0xFBFF), just past the -Inf case.
    """
    indices = list(range(TEXELS))
    most_negative = -32768
    same = build(WIDE_MODE, endpoints=[(most_negative,) * 3, (0,) * 3], indices=indices)
    next_one = build(WIDE_MODE, endpoints=[(most_negative,) * 3, (1,) * 3], indices=indices)
    return [("-32768 to -32768", same), ("-32768 to -32767", next_one)]


def _ramp(number, partition):
    mode = mode_of(number)
    anchors = anchor_texels(number, partition)
    return [n % (1 << (mode.index_bits - (n in anchors))) for n in range(TEXELS)]


def directed(rng, signed):
    blocks = []

    # every mode, random fields
    for mode in MODE_NUMBERS:
        for count in range(4):
            partition = rng.randrange(32) if mode_of(mode).regions == 2 else 0
            blocks.append((f"mode {mode} random {count}", build(mode, partition=partition, rng=rng)))

    # every partition shape of every two-region mode
    for mode in TWO_REGION_MODES:
        for partition in range(32):
            blocks.append((f"mode {mode} partition {partition}", build(mode, partition=partition, rng=rng)))

    # endpoint fields at the ends of their range, indices over the whole range
    names = ["zero", "ones", "largest", "most negative"]
    for mode in MODE_NUMBERS:
        spec = mode_of(mode)
        partition = rng.randrange(32) if spec.regions == 2 else 0
        indices = _ramp(mode, partition)
        widths = field_widths(mode)
        for base, base_name in zip(_extreme_values(spec.endpoint_bits, signed), names):
            for kind, kind_name in enumerate(names):
                others = [tuple(_extreme_values(width, True)[kind] for width in channel_widths)
                          for channel_widths in widths[1:]]
                points = [(base,) * 3] + others
                label = f"mode {mode} e0 {base_name} others {kind_name}"
                blocks.append((label, build(mode, partition=partition, endpoints=points, indices=indices)))

    # reserved mode fields
    for code in RESERVED_CODES:
        for count in range(2):
            blocks.append((f"reserved {code:05b} {count}", reserved_block(rng, code)))

    return blocks
