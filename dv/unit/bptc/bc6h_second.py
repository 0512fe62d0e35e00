"""Second BC6H decoder, written from the BPTC section (BC6H) of the Khronos Data Format Specification."""
import re

# Block layouts by mode code, in the specification's notation: fields are read from bit 0 upwards and
# v[a:b] puts its first bit into v[b] and walks towards v[a]. The specification's table leaves out
# b3[3] at the end of modes 0 and 2 and the partition field d[4:0] of every two-region mode. We place
# them as the Direct3D 11 layout does, so every two-region header ends at bit 82.
LAYOUTS = {
    0: "m[1:0] g2[4] b2[4] b3[4] r0[9:0] g0[9:0] b0[9:0] r1[4:0] g3[4] g2[3:0] g1[4:0] b3[0] g3[3:0] "
       "b1[4:0] b3[1] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]",
    1: "m[1:0] g2[5] g3[4] g3[5] r0[6:0] b3[0] b3[1] b2[4] g0[6:0] b2[5] b3[2] g2[4] b0[6:0] b3[3] b3[5] "
       "b3[4] r1[5:0] g2[3:0] g1[5:0] g3[3:0] b1[5:0] b2[3:0] r2[5:0] r3[5:0] d[4:0]",
    2: "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[4:0] r0[10] g2[3:0] g1[3:0] g0[10] b3[0] g3[3:0] b1[3:0] b0[10] "
       "b3[1] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]",
    6: "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[3:0] r0[10] g3[4] g2[3:0] g1[4:0] g0[10] g3[3:0] b1[3:0] b0[10] "
       "b3[1] b2[3:0] r2[3:0] b3[0] b3[2] r3[3:0] g2[4] b3[3] d[4:0]",
    10: "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[3:0] r0[10] b2[4] g2[3:0] g1[3:0] g0[10] b3[0] g3[3:0] b1[4:0] "
        "b0[10] b2[3:0] r2[3:0] b3[1] b3[2] r3[3:0] b3[4] b3[3] d[4:0]",
    14: "m[4:0] r0[8:0] b2[4] g0[8:0] g2[4] b0[8:0] b3[4] r1[4:0] g3[4] g2[3:0] g1[4:0] b3[0] g3[3:0] "
        "b1[4:0] b3[1] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]",
    18: "m[4:0] r0[7:0] g3[4] b2[4] g0[7:0] b3[2] g2[4] b0[7:0] b3[3] b3[4] r1[5:0] g2[3:0] g1[4:0] b3[0] "
        "g3[3:0] b1[4:0] b3[1] b2[3:0] r2[5:0] r3[5:0] d[4:0]",
    22: "m[4:0] r0[7:0] b3[0] b2[4] g0[7:0] g2[5] g2[4] b0[7:0] g3[5] b3[4] r1[4:0] g3[4] g2[3:0] g1[5:0] "
        "g3[3:0] b1[4:0] b3[1] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]",
    26: "m[4:0] r0[7:0] b3[1] b2[4] g0[7:0] b2[5] g2[4] b0[7:0] b3[5] b3[4] r1[4:0] g3[4] g2[3:0] g1[4:0] "
        "b3[0] g3[3:0] b1[5:0] b2[3:0] r2[4:0] b3[2] r3[4:0] b3[3] d[4:0]",
    30: "m[4:0] r0[5:0] g3[4] b3[0] b3[1] b2[4] g0[5:0] g2[5] b2[5] b3[2] g2[4] b0[5:0] g3[5] b3[3] b3[5] "
        "b3[4] r1[5:0] g2[3:0] g1[5:0] g3[3:0] b1[5:0] b2[3:0] r2[5:0] r3[5:0] d[4:0]",
    3: "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[9:0] g1[9:0] b1[9:0]",
    7: "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[8:0] r0[10] g1[8:0] g0[10] b1[8:0] b0[10]",
    11: "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[7:0] r0[10:11] g1[7:0] g0[10:11] b1[7:0] b0[10:11]",
    15: "m[4:0] r0[9:0] g0[9:0] b0[9:0] r1[3:0] r0[10:15] g1[3:0] g0[10:15] b1[3:0] b0[10:15]",
}

# Mode code: transformed endpoints, endpoint bits, delta bits (R, G, B)
PARAMETERS = {
    0: (True, 10, (5, 5, 5)),
    1: (True, 7, (6, 6, 6)),
    2: (True, 11, (5, 4, 4)),
    6: (True, 11, (4, 5, 4)),
    10: (True, 11, (4, 4, 5)),
    14: (True, 9, (5, 5, 5)),
    18: (True, 8, (6, 5, 5)),
    22: (True, 8, (5, 6, 5)),
    26: (True, 8, (5, 5, 6)),
    30: (False, 6, (6, 6, 6)),
    3: (False, 10, (10, 10, 10)),
    7: (True, 11, (9, 9, 9)),
    11: (True, 12, (8, 8, 8)),
    15: (True, 16, (4, 4, 4)),
}
RESERVED = (19, 23, 27, 31)

# Two-region shapes 0 to 31, bit n set where texel n lies in region 1
SHAPES = (
    0xCCCC, 0x8888, 0xEEEE, 0xECC8, 0xC880, 0xFEEC, 0xFEC8, 0xEC80,
    0xC800, 0xFFEC, 0xFE80, 0xE800, 0xFFE8, 0xFF00, 0xFFF0, 0xF000,
    0xF710, 0x008E, 0x7100, 0x08CE, 0x008C, 0x7310, 0x3100, 0x8CCE,
    0x088C, 0x3110, 0x6666, 0x366C, 0x17E8, 0x0FF0, 0x718E, 0x399C,
)
SECOND_ANCHOR = (
    15, 15, 15, 15, 15, 15, 15, 15,
    15, 15, 15, 15, 15, 15, 15, 15,
    15, 2, 8, 2, 2, 8, 8, 15,
    2, 8, 2, 2, 8, 8, 2, 2,
)
WEIGHTS = {
    3: (0, 9, 18, 27, 37, 46, 55, 64),
    4: (0, 4, 9, 13, 17, 21, 26, 30, 34, 38, 43, 47, 51, 55, 60, 64),
}
FIELD = re.compile(r"([a-z]\d?)\[(\d+)(?::(\d+))?\]")


def _routes(layout):
    """One (field, bit) per block bit of the header, in block order."""
    routes = []
    for name, first, last in FIELD.findall(layout):
        high = int(first)
        low = int(last) if last else high
        step = 1 if high >= low else -1
        routes += [(name, bit) for bit in range(low, high + step, step)]
    return routes


ROUTES = {code: _routes(layout) for code, layout in LAYOUTS.items()}

# Layout checks: every field bit once, field widths as the mode table gives them
for _code, _routes_of_mode in ROUTES.items():
    _transformed, _endpoint_bits, _delta_bits = PARAMETERS[_code]
    _regions = 2 if ("d", 0) in _routes_of_mode else 1
    _expected = {("m", bit) for bit in range(5 if _code > 1 else 2)}
    _expected |= {("d", bit) for bit in range(5 if _regions == 2 else 0)}
    for _channel, _letter in enumerate("rgb"):
        _expected |= {(f"{_letter}0", bit) for bit in range(_endpoint_bits)}
        for _end in range(1, 2 * _regions):
            _expected |= {(f"{_letter}{_end}", bit) for bit in range(_delta_bits[_channel])}
    assert sorted(_routes_of_mode) == sorted(_expected), _code
    assert len(_routes_of_mode) + 16 * (4 if _regions == 1 else 3) - _regions == 128, _code
for _shape, _anchor in zip(SHAPES, SECOND_ANCHOR):
    assert (_shape >> _anchor) & 1 and not _shape & 1


def _signed(value, width):
    return value - (1 << width) if (value >> (width - 1)) & 1 else value


def _unquantize(value, bits, signed):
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
    magnitude = abs(value)
    if magnitude == 0:
        result = 0
    elif magnitude >= (1 << (bits - 1)) - 1:
        result = 0x7FFF
    else:
        result = ((magnitude << 15) + 0x4000) >> (bits - 1)
    return -result if value < 0 else result


def _finish(value, signed):
    """Final scaling to FP16 bits."""
    if not signed:
        return (value * 31) >> 6
    if value < 0:
        magnitude = (-value * 31) >> 5
        return 0x8000 | magnitude if magnitude != 0 else 0x0000
    return (value * 31) >> 5


def decode_block(block: bytes, signed: bool) -> list:
    assert len(block) == 16
    word = int.from_bytes(block, "little")
    code = word & 0x3 if word & 0x3 < 2 else word & 0x1F
    if code in RESERVED:
        return [(0, 0, 0)] * 16

    # Header fields
    fields = {}
    for position, (name, bit) in enumerate(ROUTES[code]):
        fields[name] = fields.get(name, 0) | (((word >> position) & 1) << bit)
    assert fields["m"] == code
    header = len(ROUTES[code])
    regions = 2 if "d" in fields else 1
    transformed, endpoint_bits, delta_bits = PARAMETERS[code]

    # Endpoints as the block stores them, then sign extension and the transform
    endpoints = []
    for channel, letter in enumerate("rgb"):
        row = []
        for end in range(2 * regions):
            value = fields.get(f"{letter}{end}", 0)
            width = endpoint_bits if end == 0 else delta_bits[channel]
            if signed or (transformed and end > 0):
                value = _signed(value, width)
            if transformed and end > 0:
                value = (row[0] + value) & ((1 << endpoint_bits) - 1)
                # The wrapped sum is read back as a signed value for BC6H_SF16
                if signed:
                    value = _signed(value, endpoint_bits)
            row.append(value)
        endpoints.append([_unquantize(value, endpoint_bits, signed) for value in row])

    # Index widths per texel, anchors one bit short
    shape = SHAPES[fields["d"]] if regions == 2 else 0
    index_bits = 3 if regions == 2 else 4
    anchors = {0, SECOND_ANCHOR[fields["d"]]} if regions == 2 else {0}
    widths = [index_bits - (texel in anchors) for texel in range(16)]
    assert header + sum(widths) == 128

    texels = []
    position = header
    for texel in range(16):
        index = (word >> position) & ((1 << widths[texel]) - 1)
        position += widths[texel]
        weight = WEIGHTS[index_bits][index]
        region = (shape >> texel) & 1
        rgb = []
        for channel in range(3):
            low = endpoints[channel][2 * region]
            high = endpoints[channel][2 * region + 1]
            value = (low * (64 - weight) + high * weight + 32) >> 6
            rgb.append(_finish(value, signed))
        texels.append(tuple(rgb))
    return texels
