"""Transaction-level model of one request beat: status, result data and fault record."""
from dataclasses import dataclass, field

from .fp import clean_input, to_bits
from .sample import LaneSampler, Texel, border_texel, quad_geometry
from .texture import BPTC_FORMATS, Descriptor, Sampler, convert_texel, element_address

# Status codes
OK = 0
DESC_ERROR = 1
BUS_ERROR = 2
XLATE_FAULT = 3
DATA_ERROR = 4

# Fault types
FAULT_DESC_INDEX = 0
FAULT_DESC_INVALID = 1
FAULT_DESC_BUS = 2
FAULT_SAMP_INDEX = 3
FAULT_SAMP_INVALID = 4
FAULT_LINE_BUS = 5
FAULT_XLATE = 6
FAULT_DATA = 7

LINE_MASK = ~0x7F


class MemoryView:
    """What the model needs from the system: physical reads, bus errors and translation."""

    def read(self, pa, length):
        raise NotImplementedError

    def bus_error(self, pa):
        """True when a burst starting at pa ends in SLVERR or DECERR."""
        raise NotImplementedError

    def translate(self, va):
        """PA of va, or None when the walk faults."""
        raise NotImplementedError


class SparseMemory(MemoryView):
    """Pure-Python memory with an identity-free page map, for use without a simulator."""

    def __init__(self):
        self.bytes = {}
        self.pages = {}
        self.errors = []

    def write(self, pa, data):
        for offset, value in enumerate(data):
            self.bytes[pa + offset] = value

    def read(self, pa, length):
        return bytes(self.bytes.get(pa + offset, 0) for offset in range(length))

    def map(self, va, pa, size):
        for offset in range(0, size, 4096):
            self.pages[(va + offset) >> 12] = (pa + offset) >> 12

    def bus_error(self, pa):
        return any(low <= pa < high for low, high in self.errors)

    def translate(self, va):
        page = self.pages.get(va >> 12)
        return None if page is None else (page << 12) | (va & 0xFFF)


@dataclass
class Registers:
    desc_base: int = 0
    desc_count: int = 0
    samp_base: int = 0
    samp_count: int = 0


@dataclass
class Record:
    type: int
    status: int
    beat: int
    warp_id: int
    address: int
    desc_index: int
    parked: bool = False
    # every line that could be named when more than one line failed
    candidates: tuple = ()


@dataclass
class Prediction:
    status: int
    data: int
    record: Record = None
    lanes: list = field(default_factory=list)
    lines: list = field(default_factory=list)
    desc: Descriptor = None
    samp: Sampler = None
    # (probe, coarse, lane, tap, ...) -> (line VA, byte offset in the line, bytes) of every texel read
    texels: dict = field(default_factory=dict)
    # (probe, coarse, lane, tap, ...) -> (block, texel index) of every BC6H or BC7 texel read
    blocks: dict = field(default_factory=dict)


def _beat_field(beat, name, default=0):
    return getattr(beat, name, default)


class TmuModel:
    def __init__(self, memory, registers=None):
        self.memory = memory
        self.regs = registers or Registers()

    def fetch_descriptor(self, index):
        pa = (self.regs.desc_base + 32 * index) & ((1 << 40) - 1)
        block = pa & ~0x3F
        if self.memory.bus_error(block):
            return pa, None, True
        raw = int.from_bytes(self.memory.read(pa, 32), "little")
        return pa, Descriptor.decode(raw), False

    def fetch_sampler(self, index):
        pa = (self.regs.samp_base + 16 * index) & ((1 << 40) - 1)
        block = pa & ~0x3F
        if self.memory.bus_error(block):
            return pa, None, True
        raw = int.from_bytes(self.memory.read(pa, 16), "little")
        return pa, Sampler.decode(raw), False

    def predict(self, beat):
        """Expected result of one request beat (a shader Beat or anything with its fields)."""
        mask = _beat_field(beat, "lane_mask")
        op = _beat_field(beat, "op")
        desc_index = _beat_field(beat, "desc_index")
        samp_index = _beat_field(beat, "samp_index")
        warp_id = _beat_field(beat, "warp_id")
        number = _beat_field(beat, "beat")

        def error(kind, address, status=DESC_ERROR, candidates=()):
            record = Record(kind, status, number, warp_id, address, desc_index, candidates=candidates)
            return Prediction(status, 0, record)

        if mask == 0:
            return Prediction(OK, 0)
        if op > 3:
            return error(FAULT_DESC_INVALID, 0)
        if desc_index >= self.regs.desc_count:
            return error(FAULT_DESC_INDEX, desc_index)
        if samp_index >= self.regs.samp_count:
            return error(FAULT_SAMP_INDEX, samp_index)
        desc_pa, desc, bad = self.fetch_descriptor(desc_index)
        if bad:
            return error(FAULT_DESC_BUS, desc_pa)
        if not desc.is_valid():
            return error(FAULT_DESC_INVALID, desc_pa)
        samp_pa, samp, bad = self.fetch_sampler(samp_index)
        if bad or not samp.is_valid():
            return error(FAULT_SAMP_INVALID, samp_pa)

        s = [clean_input(to_bits(v)) for v in beat.s]
        t = [clean_input(to_bits(v)) for v in beat.t]
        r = [clean_input(to_bits(v)) for v in _beat_field(beat, "r", [0] * 4)]
        lod = [clean_input(to_bits(v)) for v in _beat_field(beat, "lod", [0] * 4)]
        grad_in = _beat_field(beat, "grad", [[0] * 6 for _ in range(4)])
        grad = [[clean_input(to_bits(v)) for v in lane] for lane in grad_in]

        touched = {}
        texels = {}
        blocks = {}

        def fetch(layer, level, x, y, key):
            va, size = element_address(desc, layer, level, x, y)
            touched[key] = va & LINE_MASK & ((1 << 48) - 1)
            texels[key] = (touched[key], va & ~LINE_MASK, size)
            pa = self.memory.translate(va)
            if pa is None:
                return Texel((0.0,) * 4, (0.0,) * 4)
            raw = int.from_bytes(self.memory.read(pa, size), "little")
            if desc.fmt in BPTC_FORMATS:
                blocks[key] = (raw, 4 * (y & 3) + (x & 3))
            value = convert_texel(desc.fmt, desc.srgb, raw, x, y)
            exact = convert_texel(desc.fmt, desc.srgb, raw, x, y, exact=True)
            return Texel(value, exact)

        sampler = LaneSampler(desc, samp, fetch, border_texel(samp))
        geometry = quad_geometry(op, desc, s, t, r, grad)
        lanes = []
        data = 0
        for lane in range(4):
            if not (mask >> lane) & 1:
                lanes.append(None)
                continue
            result = sampler.sample(op, geometry[lane], lod[lane], lane)
            lanes.append(result)
            for channel, bits in enumerate(result.fp16):
                data |= bits << (64 * lane + 16 * channel)

        lines = []
        for key in sorted(touched):
            if touched[key] not in lines:
                lines.append(touched[key])
        faulted = [va for va in lines if self.memory.translate(va) is None]
        if faulted:
            prediction = error(FAULT_XLATE, faulted[0], XLATE_FAULT, tuple(faulted))
            prediction.lines = lines
            return prediction
        failed = [va for va in lines if self.memory.bus_error(self.memory.translate(va))]
        if failed:
            prediction = error(FAULT_LINE_BUS, failed[0], BUS_ERROR, tuple(failed))
            prediction.lines = lines
            return prediction
        return Prediction(OK, data, None, lanes, lines, desc, samp, texels, blocks)


# Counter expectations


def pass_lines(prediction):
    """The distinct lines of every pass in pass order, each in texel order."""
    passes = {}
    for key in sorted(prediction.texels):
        line = prediction.texels[key][0]
        lines = passes.setdefault(key[:2], [])
        if line not in lines:
            lines.append(line)
    return [passes[key] for key in sorted(passes)]


def pass_words(prediction):
    """The data-store words (line VA, bank, word) that every pass reads, in pass order."""
    passes = {}
    for key in sorted(prediction.texels):
        line, offset, size = prediction.texels[key]
        words = passes.setdefault(key[:2], set())
        for byte in range(offset, offset + size, 8):
            words.add((line, byte >> 4, (byte >> 3) & 1))
    return [passes[key] for key in sorted(passes)]


class CacheCounters:
    """PERF_HITS, PERF_MISSES and DATA_SBE of a run of quads on a cache that evicts nothing.

    Every pass looks each of its lines up once, which holds when no pass splits a line
    over two sub-passes. A word with a single-bit error counts once for every pass
    that reads its bank row.
    """

    def __init__(self, resident=()):
        self.resident = set(resident)
        self.corrected = set()
        self.hits = 0
        self.misses = 0
        self.single_bit = 0

    def run(self, prediction):
        for lines in pass_lines(prediction):
            for line in lines:
                if line in self.resident:
                    self.hits += 1
                else:
                    self.misses += 1
                    self.resident.add(line)
        # The data store reads and checks both words of every bank row a pass uses
        for words in pass_words(prediction):
            rows = {(line, bank, word) for line, bank, _ in words for word in (0, 1)}
            self.single_bit += len(rows & self.corrected)
