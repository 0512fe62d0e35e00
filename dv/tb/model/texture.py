"""Descriptors, samplers, the texture memory layout and texel formats."""
import math
from dataclasses import dataclass
from functools import lru_cache

from . import bc6h, bc7, tables
from .fp import bits_to_f32, f16_bits_to_float, ftz

# Formats
RGBA8 = 0
RGB10A2 = 1
RG16F = 2
RGBA16F = 3
R32F = 4
BC1 = 5
BC2 = 6
BC3 = 7
BC4 = 8
BC5 = 9
BC6H_UF16 = 10
BC6H_SF16 = 11
BC7 = 12
FORMAT_NAMES = [
    "RGBA8", "RGB10A2", "RG16F", "RGBA16F", "R32F", "BC1", "BC2", "BC3", "BC4", "BC5", "BC6H_UF16", "BC6H_SF16", "BC7",
]
LAST_FORMAT = BC7
BC_FORMATS = (BC1, BC2, BC3, BC4, BC5, BC6H_UF16, BC6H_SF16, BC7)
BC6H_FORMATS = (BC6H_UF16, BC6H_SF16)
BPTC_FORMATS = (BC6H_UF16, BC6H_SF16, BC7)
# Blocks of 16 bytes, tiled as 4x2 blocks to a line
WIDE_BLOCK_FORMATS = (BC2, BC3, BC5, BC6H_UF16, BC6H_SF16, BC7)
# Formats whose channels enter the filter as 8-bit UNORM codes
UNORM8_FORMATS = (RGBA8, BC1, BC2, BC3, BC4, BC5, BC7)
SRGB_FORMATS = (RGBA8, BC1, BC2, BC3, BC7)

# Views
VIEW_2D = 0
VIEW_2D_ARRAY = 1
VIEW_CUBE = 2

# Sampler fields
MIP_NONE = 0
MIP_NEAREST = 1
MIP_LINEAR = 2
ADDR_WRAP = 0
ADDR_MIRROR = 1
ADDR_CLAMP = 2
ADDR_BORDER = 3

LINE_BYTES = 128


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


@dataclass
class Descriptor:
    base: int = 0
    fmt: int = RGBA8
    srgb: int = 0
    view: int = VIEW_2D
    valid: int = 1
    width: int = 1
    height: int = 1
    layers: int = 1
    levels: int = 1
    reserved: int = 0

    def encode(self):
        word = self.base & ((1 << 48) - 1)
        word |= (self.fmt & 0xF) << 48
        word |= (self.srgb & 1) << 52
        word |= (self.view & 3) << 53
        word |= (self.valid & 1) << 55
        word |= ((self.width - 1) & 0x3FFF) << 56
        word |= ((self.height - 1) & 0x3FFF) << 70
        word |= ((self.layers - 1) & 0x7FF) << 84
        word |= ((self.levels - 1) & 0xF) << 95
        word |= (self.reserved & ((1 << 157) - 1)) << 99
        return word

    def to_bytes(self):
        return self.encode().to_bytes(32, "little")

    @classmethod
    def decode(cls, word):
        return cls(
            base=field(word, 0, 48),
            fmt=field(word, 48, 4),
            srgb=field(word, 52, 1),
            view=field(word, 53, 2),
            valid=field(word, 55, 1),
            width=field(word, 56, 14) + 1,
            height=field(word, 70, 14) + 1,
            layers=field(word, 84, 11) + 1,
            levels=field(word, 95, 4) + 1,
            reserved=field(word, 99, 157),
        )

    def is_valid(self):
        if not self.valid or self.reserved:
            return False
        if self.fmt > LAST_FORMAT:
            return False
        if self.srgb and self.fmt not in SRGB_FORMATS:
            return False
        if self.view > VIEW_CUBE:
            return False
        if self.base & 0x7F:
            return False
        if self.levels > max(self.width, self.height).bit_length():
            return False
        if self.view == VIEW_2D and self.layers != 1:
            return False
        if self.view == VIEW_CUBE and (self.width != self.height or self.layers != 6):
            return False
        return True


@dataclass
class Sampler:
    mag_linear: int = 0
    min_linear: int = 0
    mip_mode: int = MIP_NONE
    address_u: int = ADDR_WRAP
    address_v: int = ADDR_WRAP
    address_w: int = ADDR_WRAP
    max_aniso: int = 1
    valid: int = 1
    lod_bias: int = 0
    min_lod: int = 0
    max_lod: int = 15 * 256
    reserved: int = 0
    border: tuple = (0, 0, 0, 0)

    def encode(self):
        word = self.mag_linear & 1
        word |= (self.min_linear & 1) << 1
        word |= (self.mip_mode & 3) << 2
        word |= (self.address_u & 3) << 4
        word |= (self.address_v & 3) << 6
        word |= (self.address_w & 3) << 8
        word |= (self.max_aniso & 0x1F) << 10
        word |= (self.valid & 1) << 15
        word |= (self.lod_bias & 0xFFFF) << 16
        word |= (self.min_lod & 0xFFF) << 32
        word |= (self.max_lod & 0xFFF) << 44
        word |= (self.reserved & 0xFF) << 56
        for channel, value in enumerate(self.border):
            word |= (value & 0xFFFF) << (64 + 16 * channel)
        return word

    def to_bytes(self):
        return self.encode().to_bytes(16, "little")

    @classmethod
    def decode(cls, word):
        bias = field(word, 16, 16)
        if bias & 0x8000:
            bias -= 0x10000
        return cls(
            mag_linear=field(word, 0, 1),
            min_linear=field(word, 1, 1),
            mip_mode=field(word, 2, 2),
            address_u=field(word, 4, 2),
            address_v=field(word, 6, 2),
            address_w=field(word, 8, 2),
            max_aniso=field(word, 10, 5),
            valid=field(word, 15, 1),
            lod_bias=bias,
            min_lod=field(word, 32, 12),
            max_lod=field(word, 44, 12),
            reserved=field(word, 56, 8),
            border=tuple(field(word, 64 + 16 * c, 16) for c in range(4)),
        )

    def is_valid(self):
        return bool(
            self.valid
            and self.mip_mode != 3
            and 1 <= self.max_aniso <= 16
            and self.min_lod <= self.max_lod
            and not self.reserved
        )


# Memory layout

def tile_shape(fmt):
    """Tile width and height in texels, or in blocks for BC formats."""
    if fmt == RGBA16F:
        return 4, 4
    if fmt in (BC1, BC4):
        return 4, 4
    if fmt in WIDE_BLOCK_FORMATS:
        return 4, 2
    return 8, 4


def element_bytes(fmt):
    if fmt == RGBA16F or fmt in (BC1, BC4):
        return 8
    if fmt in WIDE_BLOCK_FORMATS:
        return 16
    return 4


def level_size(desc, level):
    return max(1, desc.width >> level), max(1, desc.height >> level)


def level_tiles(desc, level):
    width, height = level_size(desc, level)
    if desc.fmt in BC_FORMATS:
        width, height = (width + 3) // 4, (height + 3) // 4
    tile_w, tile_h = tile_shape(desc.fmt)
    return (width + tile_w - 1) // tile_w, (height + tile_h - 1) // tile_h


def level_offsets(desc):
    """Byte offsets of every level, and the layer stride."""
    offsets = []
    offset = 0
    for level in range(desc.levels):
        offsets.append(offset)
        tiles_x, tiles_y = level_tiles(desc, level)
        offset += LINE_BYTES * tiles_x * tiles_y
    return offsets, offset


def element_address(desc, layer, level, x, y):
    """VA of the texel (x, y), or of the block holding it for BC, and its byte count."""
    offsets, stride = level_offsets(desc)
    if desc.fmt in BC_FORMATS:
        x, y = x >> 2, y >> 2
    tile_w, tile_h = tile_shape(desc.fmt)
    tiles_x, _ = level_tiles(desc, level)
    tile = (y // tile_h) * tiles_x + (x // tile_w)
    size = element_bytes(desc.fmt)
    inner = size * ((y % tile_h) * tile_w + (x % tile_w))
    va = (desc.base + layer * stride + offsets[level] + LINE_BYTES * tile + inner) & ((1 << 48) - 1)
    return va, size


# Texel formats

def _bc1_palette(block, force_four):
    c0 = block & 0xFFFF
    c1 = (block >> 16) & 0xFFFF

    def expand(colour):
        r5 = colour >> 11
        g6 = (colour >> 5) & 0x3F
        b5 = colour & 0x1F
        return ((r5 << 3) | (r5 >> 2), (g6 << 2) | (g6 >> 4), (b5 << 3) | (b5 >> 2))

    e0 = expand(c0)
    e1 = expand(c1)
    if c0 > c1 or force_four:
        p2 = tuple((2 * a + b + 1) // 3 for a, b in zip(e0, e1))
        p3 = tuple((a + 2 * b + 1) // 3 for a, b in zip(e0, e1))
        return [e0 + (255,), e1 + (255,), p2 + (255,), p3 + (255,)]
    p2 = tuple((a + b + 1) // 2 for a, b in zip(e0, e1))
    return [e0 + (255,), e1 + (255,), p2 + (255,), (0, 0, 0, 0)]


def _bc1_texel(block, n, force_four):
    palette = _bc1_palette(block, force_four)
    return palette[(block >> (32 + 2 * n)) & 3]


def _alpha_texel(block, n):
    a0 = block & 0xFF
    a1 = (block >> 8) & 0xFF
    index = (block >> (16 + 3 * n)) & 7
    if index == 0:
        return a0
    if index == 1:
        return a1
    if a0 > a1:
        return ((8 - index) * a0 + (index - 1) * a1 + 3) // 7
    if index <= 5:
        return ((6 - index) * a0 + (index - 1) * a1 + 2) // 5
    return 0 if index == 6 else 255


@lru_cache(maxsize=1 << 16)
def decode_bptc(fmt, block, n):
    """Texel n of a BC6H or BC7 block: four 8-bit codes for BC7, three FP16 bit patterns for BC6H."""
    data = block.to_bytes(16, "little")
    if fmt == BC7:
        return tuple(bc7.decode_texel(data, n))
    return tuple(bc6h.decode_texel(data, n, fmt == BC6H_SF16))


# Subset count and partition bits of the BC7 modes
BC7_SUBSETS = (3, 2, 3, 2, 1, 1, 1, 2)
BC7_PARTITION_BITS = (4, 6, 6, 6, 0, 0, 0, 6)
# Mode field values of the BC6H modes 1 to 14 (19, 23, 27 and 31 are reserved)
BC6H_MODE_FIELDS = (0, 1, 2, 6, 10, 14, 18, 22, 26, 30, 3, 7, 11, 15)


@dataclass(frozen=True)
class Bc7Header:
    mode: int = None
    partition: int = 0
    rotation: int = 0
    index_selection: int = 0

    @property
    def subsets(self):
        return None if self.mode is None else BC7_SUBSETS[self.mode]


def bc7_header(block):
    """Mode, partition, rotation and index selection of a BC7 block, with mode None when reserved."""
    if block & 0xFF == 0:
        return Bc7Header()
    mode = ((block & 0xFF) & -(block & 0xFF)).bit_length() - 1
    fields = block >> (mode + 1)
    if mode in (4, 5):
        return Bc7Header(mode, rotation=fields & 3, index_selection=(fields >> 2) & 1 if mode == 4 else 0)
    return Bc7Header(mode, partition=fields & ((1 << BC7_PARTITION_BITS[mode]) - 1))


def bc6h_mode(block):
    """BC6H mode 1 to 14 of a block, or None for a reserved mode."""
    code = block & 3 if block & 3 < 2 else block & 0x1F
    return BC6H_MODE_FIELDS.index(code) + 1 if code in BC6H_MODE_FIELDS else None


def decode_bc(fmt, block, n):
    """8-bit RGBA of texel n of a BC block, with absent channels as None."""
    if fmt == BC7:
        return decode_bptc(fmt, block, n)
    if fmt == BC1:
        return _bc1_texel(block, n, False)
    if fmt == BC2:
        r, g, b, _ = _bc1_texel(block >> 64, n, True)
        return (r, g, b, ((block >> (4 * n)) & 0xF) * 17)
    if fmt == BC3:
        r, g, b, _ = _bc1_texel(block >> 64, n, True)
        return (r, g, b, _alpha_texel(block & ((1 << 64) - 1), n))
    if fmt == BC4:
        return (_alpha_texel(block, n), None, None, None)
    return (_alpha_texel(block & ((1 << 64) - 1), n), _alpha_texel(block >> 64, n), None, None)


R32F_LIMIT = 2.0**16


def channel_denominators(fmt, srgb):
    """D of the R, G, B and A channels: UNORM channels enter as codes and are divided at the end."""
    if fmt in UNORM8_FORMATS:
        return (1, 1, 1, 255) if srgb else (255, 255, 255, 255)
    if fmt == RGB10A2:
        return (1023, 1023, 1023, 3)
    return (1, 1, 1, 1)


def _fill(channels, missing=(0.0, 0.0, 0.0, 1.0)):
    return tuple(missing[c] if channels[c] is None else channels[c] for c in range(4))


def _r32f(bits):
    value = bits_to_f32(bits)
    if value != value:
        return value
    value = ftz(value)
    if abs(value) >= R32F_LIMIT:
        return math.copysign(math.inf, value)
    return value


def convert_texel(fmt, srgb, raw, x, y, exact=False):
    """Four channel values of one texel, from the little-endian word of its element.

    These are the values x that the filter weighs: UNORM codes, sRGB table entries
    and float values. With exact set they are the values of the float64 path instead:
    UNORM quotients, the sRGB function, and R32F values without the infinity limit.
    """
    if fmt in BC6H_FORMATS:
        # FP16 values are exact, so both paths take them as they are
        rgb = decode_bptc(fmt, raw, 4 * (y & 3) + (x & 3))
        return tuple(f16_bits_to_float(bits) for bits in rgb) + (1.0,)
    if fmt in BC_FORMATS:
        codes = decode_bc(fmt, raw, 4 * (y & 3) + (x & 3))
        return _fill(unorm8_channels(codes, srgb, exact), (0.0, 0.0, 0.0, 1.0) if exact else (0.0, 0.0, 0.0, 255.0))
    if fmt == RGBA8:
        codes = tuple((raw >> (8 * c)) & 0xFF for c in range(4))
        return unorm8_channels(codes, srgb, exact)
    if fmt == RGB10A2:
        codes = ((raw & 0x3FF), (raw >> 10) & 0x3FF, (raw >> 20) & 0x3FF, (raw >> 30) & 3)
        if exact:
            return (codes[0] / 1023, codes[1] / 1023, codes[2] / 1023, codes[3] / 3)
        return tuple(float(code) for code in codes)
    if fmt == RG16F:
        return _fill((f16_bits_to_float(raw), f16_bits_to_float(raw >> 16), None, None))
    if fmt == RGBA16F:
        return tuple(f16_bits_to_float(raw >> (16 * c)) for c in range(4))
    if fmt == R32F:
        value = ftz(bits_to_f32(raw & 0xFFFFFFFF)) if exact else _r32f(raw)
        return _fill((value, None, None, None))
    raise ValueError(f"format {fmt}")


def unorm8_channels(codes, srgb, exact):
    out = []
    for channel, code in enumerate(codes):
        if code is None:
            out.append(None)
        elif srgb and channel < 3:
            out.append(tables.srgb_linear(code / 255) if exact else tables.SRGB[code])
        else:
            out.append(code / 255 if exact else float(code))
    return tuple(out)


def encode_rgba8(r, g, b, a):
    return (r & 0xFF) | ((g & 0xFF) << 8) | ((b & 0xFF) << 16) | ((a & 0xFF) << 24)
