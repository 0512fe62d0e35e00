"""Packed layouts of the abt_pkg structs the cache bench drives and reads."""

# A layout is a list of (name, kind) from the most significant field down. A kind
# is a width, a nested layout, or (kind, count) for a packed array whose
# element count - 1 sits at the top.

PASS_MARK = [("first_sub", 1), ("last_sub", 1), ("last_pass", 1), ("null_pass", 1)]
QUAD_TAG = [("slot", 5), ("beat", 3)]
QUAD_ID = [("tag", QUAD_TAG), ("warp_id", 6), ("lane_mask", 4), ("desc_index", 16)]
LANE_WEIGHT = [("active", 1), ("linear", 1), ("alpha", 8), ("beta", 8), ("coarse", 1),
               ("blend", 1), ("level_frac", 8), ("probes", 5)]
PASS_INFO = [("id", QUAD_ID), ("status", 3), ("desc_entry", 6), ("samp_entry", 6),
             ("format", 4), ("srgb", 1), ("weight", (LANE_WEIGHT, 4))]
TEXEL_REF = [("valid", 1), ("border", 1), ("corner", 1), ("line", 2), ("bank", 3),
             ("word", 1), ("half", 1), ("block_texel", 4)]
SUBPASS = [("mark", PASS_MARK), ("info", PASS_INFO), ("line_valid", 4),
           ("line_va", (41, 4)), ("texel", (TEXEL_REF, 16))]
PASS_RAW = [("mark", PASS_MARK), ("info", PASS_INFO), ("xlate_fault", 1), ("fault_va", 48),
            ("texel", (TEXEL_REF, 16)), ("raw", (128, 16))]
FAULT_REC = [("kind", 3), ("id", QUAD_ID), ("status", 3), ("parked", 1), ("park_slot", 4),
             ("address", 48)]

STATUS_OK, STATUS_DESC_ERROR, STATUS_BUS_ERROR, STATUS_XLATE_FAULT, STATUS_DATA_ERROR = range(5)
LINE_INVALID, LINE_PENDING, LINE_READY, LINE_ERROR = range(4)
FAULT_DATA = 7

CNT_DATA_SBE = 0
CNT_DATA_DBE = 1
CNT_TAG_PARITY = 2
CNT_STATE_PARITY = 3
CNT_FIFO_DBE = 6
CNT_BUS_ERROR = 8
CNT_XLATE_FAULT = 9
CNT_REFETCH = 12
CNT_META_ERROR = 13
PERF_HITS = 2
PERF_MISSES = 3
ERR_COUNTERS = 14
PERF_COUNTERS = 5
# Every unit reports a count per counter and cycle, EVENT_W bits each
EVENT_W = 5


def width(kind):
    if isinstance(kind, int):
        return kind
    if isinstance(kind, tuple):
        return width(kind[0]) * kind[1]
    return sum(width(sub) for _, sub in kind)


def blank(kind):
    if isinstance(kind, int):
        return 0
    if isinstance(kind, tuple):
        return [blank(kind[0]) for _ in range(kind[1])]
    return {name: blank(sub) for name, sub in kind}


def pack(kind, value):
    if isinstance(kind, int):
        assert 0 <= value < (1 << kind), (value, kind)
        return value
    if isinstance(kind, tuple):
        sub, count = kind
        packed = 0
        for index in reversed(range(count)):
            packed = (packed << width(sub)) | pack(sub, value[index])
        return packed
    packed = 0
    for name, sub in kind:
        packed = (packed << width(sub)) | pack(sub, value[name])
    return packed


def unpack(kind, packed):
    if isinstance(kind, int):
        return packed & ((1 << kind) - 1)
    if isinstance(kind, tuple):
        sub, count = kind
        step = width(sub)
        return [unpack(sub, packed >> (step * index)) for index in range(count)]
    value = {}
    shift = width(kind)
    for name, sub in kind:
        shift -= width(sub)
        value[name] = unpack(sub, packed >> shift)
    return value


def set_hash(line_va):
    """Set index of a line: the XOR fold of its 41-bit address into two bits."""
    folded = 0
    while line_va:
        folded ^= line_va & 3
        line_va >>= 2
    return folded
