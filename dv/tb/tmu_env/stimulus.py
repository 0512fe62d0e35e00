"""Request beats and warps for the top-level tests."""
import math

from model.sample import SAMPLE, SAMPLE_BIAS, SAMPLE_GRAD, SAMPLE_LOD
from model.texture import (
    BC6H_SF16,
    BC7,
    SRGB_FORMATS,
    VIEW_2D_ARRAY,
    VIEW_CUBE,
    Descriptor,
    element_address,
    level_offsets,
)

from . import bc6h_blocks, bc7_blocks
from .shader import Beat

ZERO_GRAD = [[0.0] * 6 for _ in range(4)]


def beat(warp_id, number, op, desc=0, samp=0, mask=0xF, s=None, t=None, r=None, lod=None, grad=None):
    return Beat(
        warp_id=warp_id,
        beat=number,
        op=op,
        desc_index=desc,
        samp_index=samp,
        lane_mask=mask,
        s=list(s if s is not None else [0.0] * 4),
        t=list(t if t is not None else [0.0] * 4),
        r=list(r if r is not None else [0.0] * 4),
        lod=list(lod if lod is not None else [0.0] * 4),
        grad=[list(g) for g in (grad if grad is not None else ZERO_GRAD)],
    )


def warp(warp_id, quads):
    """Eight beats from eight dicts of beat() keywords (a missing quad is an empty beat)."""
    quads = list(quads) + [dict(op=SAMPLE_LOD, mask=0)] * (8 - len(quads))
    return [beat(warp_id, number, **quad) for number, quad in enumerate(quads)]


def quad_at(x, y, dx=(0.0, 0.0), dy=(0.0, 0.0)):
    """s and t of the four lanes of a quad at (x, y) with steps dx and dy per pixel."""
    s = [x, x + dx[0], x + dy[0], x + dx[0] + dy[0]]
    t = [y, y + dx[1], y + dy[1], y + dx[1] + dy[1]]
    return s, t


def random_quad(rng, op, scale_log2=(-8.0, 0.0), anisotropy_log2=(0.0, 4.0), span=(-1.5, 2.5), layers=1, lod=(-2.0, 8.0)):
    """A quad at a random place, rotated, scaled and stretched, for any op."""
    x0, y0 = rng.uniform(*span), rng.uniform(*span)
    scale = 2.0 ** rng.uniform(*scale_log2)
    stretch = 2.0 ** rng.uniform(*anisotropy_log2)
    angle = rng.uniform(0, 2 * math.pi)
    dx = (scale * stretch * math.cos(angle), scale * stretch * math.sin(angle))
    dy = (-scale * math.sin(angle), scale * math.cos(angle))
    s, t = quad_at(x0, y0, dx, dy)
    r = [rng.uniform(-0.6, layers - 0.4) for _ in range(4)]
    quad = dict(op=op, s=s, t=t, r=r)
    if op in (SAMPLE_LOD, SAMPLE_BIAS):
        quad["lod"] = [rng.uniform(*lod) for _ in range(4)]
    if op == SAMPLE_GRAD:
        quad["grad"] = [
            [dx[0] * rng.uniform(0.5, 2), dx[1], 0.0, dy[0], dy[1] * rng.uniform(0.5, 2), 0.0] for _ in range(4)
        ]
    return quad


ALL_OPS = (SAMPLE, SAMPLE_BIAS, SAMPLE_LOD, SAMPLE_GRAD)


def warps_of(quads, first_warp_id=0, warp_ids=None):
    """Splits a list of beat() keyword dicts into warps of eight beats."""
    out = []
    for start in range(0, len(quads), 8):
        number = start // 8
        warp_id = warp_ids[number % len(warp_ids)] if warp_ids else (first_warp_id + number) % 64
        out.append(warp(warp_id, quads[start : start + 8]))
    return out


async def run_quads(env, quads, first_warp_id=0, limit=200000):
    """Sends the quads as warps, waits for every result and checks them."""
    env.send_quads(quads, first_warp_id)
    await env.wait_done(limit)
    env.check()


def random_descriptor(rng, fmt, view, cube_sizes, heights):
    """A texture of the given format and view with random size, layers, levels and sRGB flag."""
    if view == VIEW_CUBE:
        width = height = rng.choice(cube_sizes)
        layers = 6
    else:
        width = rng.choice([1, 3, 8, 16, 31, 64, 100])
        height = rng.choice(heights)
        layers = rng.randint(2, 5) if view == VIEW_2D_ARRAY else 1
    levels = rng.randint(1, max(width, height).bit_length())
    srgb = int(fmt in SRGB_FORMATS and rng.random() < 0.4)
    return Descriptor(fmt=fmt, srgb=srgb, view=view, width=width, height=height, layers=layers, levels=levels)


# BC6H and BC7 textures


def random_bptc_block(rng, fmt):
    if fmt == BC7:
        return bc7_blocks.random_block(rng)
    return bc6h_blocks.random_block(rng, fmt == BC6H_SF16)


def bptc_image(rng, desc):
    """Every block of every layer and level of a BC6H or BC7 texture, random from the block builders."""
    _, stride = level_offsets(desc)
    return b"".join(random_bptc_block(rng, desc.fmt) for _ in range(stride * desc.layers // 16))


def fill_bptc(env, desc, rng):
    """Writes random builder blocks over a placed texture."""
    env.layout.write_va(desc.base, bptc_image(rng, desc))


def write_block(env, desc, block, bx, by, layer=0, level=0):
    va, _ = element_address(desc, layer, level, 4 * bx, 4 * by)
    env.layout.write_va(va, block)


def block_texel_quads(desc, bx, by, level=0):
    """Four quads whose lanes sit on the centres of the 16 texels of one block, lane k on texel 4 * quad + k."""
    width = max(1, desc.width >> level)
    height = max(1, desc.height >> level)
    quads = []
    for row in range(4):
        s = [(4 * bx + column + 0.5) / width for column in range(4)]
        t = [(4 * by + row + 0.5) / height] * 4
        quads.append(dict(op=SAMPLE_LOD, s=s, t=t, lod=[float(level)] * 4))
    return quads


def block_bilinear_quad(desc, bx, by, rng):
    """A bilinear quad with every footprint inside one block, at random weights."""
    s, t = [], []
    for _ in range(4):
        s.append((4 * bx + 0.5 + rng.uniform(0, 3)) / desc.width)
        t.append((4 * by + 0.5 + rng.uniform(0, 3)) / desc.height)
    return dict(op=SAMPLE_LOD, s=s, t=t, lod=[0.0] * 4)
