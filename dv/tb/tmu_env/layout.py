"""Places descriptor and sampler tables and textures in the L2 model and maps their pages."""
import random

from model.texture import R32F, RG16F, RGBA16F, Descriptor, Sampler, element_address, level_offsets

from .mmu import PAGE_4K, PAGE_64K

DESC_BASE = 0x00_8000_0000
SAMP_BASE = 0x00_8400_0000
TEXTURE_PA = 0x01_0000_0000
TEXTURE_VA = 0x0000_4000_0000


class Layout:
    """Allocates texture VAs and PAs and writes the tables the TMU reads."""

    def __init__(self, memory, mmu, seed=5, desc_base=DESC_BASE, samp_base=SAMP_BASE):
        self.memory = memory
        self.mmu = mmu
        self.rng = random.Random(seed)
        self.desc_base = desc_base
        self.samp_base = samp_base
        self.next_va = TEXTURE_VA
        self.next_pa = TEXTURE_PA
        self.textures = {}

    # Tables

    def write_descriptor(self, index, desc):
        data = desc.to_bytes() if isinstance(desc, Descriptor) else int(desc).to_bytes(32, "little")
        self.memory.write(self.desc_base + 32 * index, data)

    def write_sampler(self, index, samp):
        data = samp.to_bytes() if isinstance(samp, Sampler) else int(samp).to_bytes(16, "little")
        self.memory.write(self.samp_base + 16 * index, data)

    # Texture placement

    def _take(self, size, align):
        va = (self.next_va + align - 1) // align * align
        pa = (self.next_pa + align - 1) // align * align
        self.next_va = va + size + align
        self.next_pa = pa + size + align
        return va, pa

    def map_pages(self, va, size, page=PAGE_4K, scatter=False):
        """Maps [va, va + size) to fresh physical pages, scattered when asked."""
        step = 4096 if page == PAGE_4K else 65536
        start = va // step * step
        end = (va + size + step - 1) // step * step
        count = (end - start) // step
        _, pa = self._take(count * step, 65536)
        frames = list(range(count))
        if scatter:
            self.rng.shuffle(frames)
        for index in range(count):
            frame_pa = pa + frames[index] * step
            (self.mmu.map_4k if page == PAGE_4K else self.mmu.map_64k)(start + index * step, frame_pa)

    def write_va(self, va, data):
        offset = 0
        while offset < len(data):
            chunk = min(len(data) - offset, 4096 - ((va + offset) & 0xFFF))
            pa = self.mmu.translate(va + offset)
            assert pa is not None, f"VA {va + offset:#x} is not mapped"
            self.memory.write(pa, bytes(data[offset : offset + chunk]))
            offset += chunk

    def place_texture(self, desc, page=PAGE_4K, scatter=False, data=None, finite=True, texel=None):
        """Gives desc a base VA, maps its pages and fills every layer and level.

        data is the whole texture image in memory order, texel(layer, level, x, y) an
        alternative that returns one element's word, otherwise the bytes are random.
        """
        _, stride = level_offsets(desc)
        size = stride * desc.layers
        align = 65536 if page == PAGE_64K else 4096
        va, _ = self._take(size, align)
        # start some textures inside a page so that levels straddle page boundaries
        va += self.rng.randrange(0, min(align, 4096), 128)
        desc.base = va
        self.map_pages(va, size, page, scatter)
        if texel is not None:
            image = bytearray(size)
            for layer in range(desc.layers):
                for level in range(desc.levels):
                    width = max(1, desc.width >> level)
                    height = max(1, desc.height >> level)
                    for y in range(height):
                        for x in range(width):
                            element_va, length = element_address(desc, layer, level, x, y)
                            offset = element_va - va
                            image[offset : offset + length] = texel(layer, level, x, y).to_bytes(length, "little")
            data = image
        if data is None:
            data = random_image(self.rng, desc.fmt, size, finite)
        self.write_va(va, data)
        return desc


def random_image(rng, fmt, size, finite=True):
    data = bytearray(rng.getrandbits(8 * size).to_bytes(size, "little"))
    if finite and fmt in (RG16F, RGBA16F):
        for offset in range(1, size, 2):
            data[offset] = (data[offset] & 0x83) | (rng.randint(8, 18) << 2)
    elif finite and fmt == R32F:
        for offset in range(3, size, 4):
            data[offset] = (data[offset] & 0x80) | rng.randint(0x38, 0x41)
    return data

