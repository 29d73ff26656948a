"""Packed structs of lmt_pkg as Python dictionaries."""

# field name and width, most significant first, as declared in lmt_pkg
JOB = [
    ("id", 4), ("tag", 8), ("cand", 6), ("k", 10), ("e", 14), ("llr_base", 13),
    ("crc", 2), ("crc_ilv", 1), ("rnti", 16), ("list_log2", 2), ("early_stop", 1),
    ("pm_gap_min", 10), ("bit_ilv", 1), ("share_llr", 1), ("flips", 4),
]
CODE = [
    ("n_log2", 4), ("mode", 2), ("fill", 11), ("crc_init", 24), ("crc_mask", 24),
    ("a_len", 10),
]
PREP = [("job", JOB), ("code", CODE), ("tbl_half", 1), ("ch_half", 1), ("msg_half", 1)]

RM_REPEAT, RM_PUNCTURE, RM_SHORTEN = 0, 1, 2


def width(fields):
    return sum(width(kind) if isinstance(kind, list) else kind for _, kind in fields)


def pack(fields, values):
    word = 0
    for name, kind in fields:
        if isinstance(kind, list):
            word = (word << width(kind)) | pack(kind, values.get(name, {}))
        else:
            value = values.get(name, 0)
            assert 0 <= value < (1 << kind), f"{name}={value} does not fit in {kind} bits"
            word = (word << kind) | value
    return word


def unpack(fields, word):
    values = {}
    for name, kind in reversed(fields):
        if isinstance(kind, list):
            size = width(kind)
            values[name] = unpack(kind, word & ((1 << size) - 1))
        else:
            size = kind
            values[name] = word & ((1 << size) - 1)
        word >>= size
    return values


def lanes(word, count, size, signed=False):
    """Split a packed array into its elements, element 0 in the low bits."""
    out = []
    for lane in range(count):
        value = (word >> (lane * size)) & ((1 << size) - 1)
        if signed and value >> (size - 1):
            value -= 1 << size
        out.append(value)
    return out
