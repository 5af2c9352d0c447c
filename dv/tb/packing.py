"""Packing of the package's structs and packed arrays for unit benches.

cfg_t is packed most significant field first, as chx_pkg declares it; a packed array holds element 0 in
its least significant bits."""

# cfg_t fields and widths, most significant first
CFG_FIELDS = [
    ("loop_latency", 7),
    ("eps_constant_mode", 1),
    ("eps_shift", 4),
    ("eps_const", 13),
    ("hi_shift", 4),
    ("age_threshold", 12),
    ("boost_add", 13),
    ("voq_limit", 12),
    ("degrade_threshold", 11),
    ("clear_threshold", 11),
    ("fence_on_degrade", 1),
]

# Register reset values of the configuration (register description)
CFG_RESET = {
    "loop_latency": 8,
    "eps_constant_mode": 0,
    "eps_shift": 8,
    "eps_const": 1,
    "hi_shift": 1,
    "age_threshold": 256,
    "boost_add": 1024,
    "voq_limit": 4095,
    "degrade_threshold": 64,
    "clear_threshold": 8,
    "fence_on_degrade": 0,
}


def pack_cfg(values):
    """Pack a cfg_t value from a dict of fields; fields not given take their reset values."""
    merged = dict(CFG_RESET)
    merged.update(values)
    packed = 0
    for name, width in CFG_FIELDS:
        value = merged[name]
        assert 0 <= value < (1 << width), f"cfg field {name} = {value} does not fit {width} bits"
        packed = (packed << width) | value
    return packed


def pack_array(elements, width):
    """Pack elements into a packed array, element 0 in the least significant bits."""
    packed = 0
    for index, element in enumerate(elements):
        assert 0 <= element < (1 << width), f"element {index} = {element:#x} does not fit {width} bits"
        packed |= element << (width * index)
    return packed


def unpack_array(packed, count, width):
    """Split a packed array into `count` elements of `width` bits, element 0 first."""
    mask = (1 << width) - 1
    return [(packed >> (width * index)) & mask for index in range(count)]
