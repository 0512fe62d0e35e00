"""Bit layout of the abt_pkg payloads that the LOD bench drives and reads."""

# A field is (name, width) or (name, layout) or (name, layout, count) for a packed array;
# the first field of a packed struct is its most significant part.
QUAD_ID = [("slot", 5), ("beat", 3), ("warp_id", 6), ("lane_mask", 4), ("desc_index", 16)]
LANE_REQ = [("s", 32), ("t", 32), ("r", 32), ("lod", 32), ("grad", 32, 6)]
QUAD_REQ = [("id", QUAD_ID), ("op", 4), ("desc_index", 16), ("samp_index", 12),
            ("null_quad", 1), ("status", 3), ("lane", LANE_REQ, 4)]
TEX = [("level_offset", 26, 15), ("layer_stride", 26), ("base_line", 41), ("format", 4),
       ("srgb", 1), ("view", 2), ("width_m1", 14), ("height_m1", 14), ("layers_m1", 11),
       ("levels_m1", 4)]
SAMP = [("mag_linear", 1), ("min_linear", 1), ("mip_mode", 2), ("address_u", 2),
        ("address_v", 2), ("max_aniso", 5), ("lod_bias", 16), ("min_lod", 12), ("max_lod", 12)]
QUAD_DSC = [("req", QUAD_REQ), ("desc_entry", 6), ("samp_entry", 6), ("tex", TEX), ("samp", SAMP)]
LANE_FACE = [("s", 32), ("t", 32), ("dsdx", 32), ("dtdx", 32), ("dsdy", 32), ("dtdy", 32),
             ("lod", 32), ("layer", 11)]
QUAD_FACE = [("id", QUAD_ID), ("op", 4), ("null_quad", 1), ("status", 3), ("desc_entry", 6),
             ("samp_entry", 6), ("tex", TEX), ("samp", SAMP), ("lane", LANE_FACE, 4)]
LANE_LOD = [("active", 1), ("s", 32), ("t", 32), ("layer", 11), ("linear", 1), ("level", 4),
            ("blend", 1), ("level_frac", 8), ("probes", 5), ("probe_ds", 32), ("probe_dt", 32)]
QUAD_LOD = [("id", QUAD_ID), ("null_quad", 1), ("status", 3), ("desc_entry", 6), ("samp_entry", 6),
            ("tex", TEX), ("samp", SAMP), ("max_probes", 5), ("lane", LANE_LOD, 4)]


def width(layout):
    if isinstance(layout, int):
        return layout
    total = 0
    for field in layout:
        count = field[2] if len(field) > 2 else 1
        total += width(field[1]) * count
    return total


def pack(layout, value):
    """Dict (or int for a plain field) to an integer; missing fields are zero."""
    if isinstance(layout, int):
        return int(value or 0) & ((1 << layout) - 1)
    result = 0
    for field in layout:
        name, sub = field[0], field[1]
        item = value.get(name) if value else None
        if len(field) > 2:
            items = list(item) if item is not None else [None] * field[2]
            # element count - 1 is the most significant
            for element in reversed(items):
                result = (result << width(sub)) | pack(sub, element)
        else:
            result = (result << width(sub)) | pack(sub, item)
    return result


def unpack(layout, bits):
    if isinstance(layout, int):
        return bits & ((1 << layout) - 1)
    result = {}
    position = width(layout)
    for field in layout:
        name, sub = field[0], field[1]
        size = width(sub)
        if len(field) > 2:
            elements = [None] * field[2]
            for index in reversed(range(field[2])):
                position -= size
                elements[index] = unpack(sub, bits >> position)
            result[name] = elements
        else:
            position -= size
            result[name] = unpack(sub, bits >> position)
    return result
