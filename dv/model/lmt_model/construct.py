"""Code construction: N, mode, frozen set, leaf schedule and CRC tables."""

from dataclasses import dataclass, field

import numpy as np

from . import crc, tables

N_MIN_LOG = 5
N_MAX_LOG = {"dl": 9, "ul": 10}

REPETITION = "repetition"
PUNCTURING = "puncturing"
SHORTENING = "shortening"

R0, R1, REP, SPC, BIT = "R0", "R1", "REP", "SPC", "BIT"
SPECIAL_MAX = 32


def ceil_div(a, b):
    return -((-a) // b)


def ceil_log2(value):
    return int(value - 1).bit_length()


def mother_length_log(k_size, e_size, n_max_log):
    """n of 38.212 section 5.3.1 with R_min = 1/8."""
    n_e = ceil_log2(e_size)
    if 8 * e_size <= 9 * (1 << (n_e - 1)) and 16 * k_size < 9 * e_size:
        n1 = n_e - 1
    else:
        n1 = n_e
    n2 = ceil_log2(8 * k_size)
    return max(min(n1, n2, n_max_log), N_MIN_LOG)


def rate_matching_mode(k_size, e_size, n_size):
    if e_size >= n_size:
        return REPETITION
    if 16 * k_size <= 7 * e_size:
        return PUNCTURING
    return SHORTENING


def forced_frozen(k_size, e_size, n_size):
    """Mask of the positions that rate matching freezes."""
    mode = rate_matching_mode(k_size, e_size, n_size)
    jmap = tables.subblock_map(n_size)
    mask = np.zeros(n_size, dtype=bool)
    if mode == PUNCTURING:
        mask[jmap[: n_size - e_size]] = True
        if 4 * e_size >= 3 * n_size:
            prefix = ceil_div(3 * n_size - 2 * e_size, 4)
        else:
            prefix = ceil_div(9 * n_size - 4 * e_size, 16)
        mask[: max(prefix, 0)] = True
    elif mode == SHORTENING:
        mask[jmap[e_size:]] = True
    return mask


def leaf_schedule(frozen, leaves="special"):
    """Leaves in decoding order as (class, first bit, size)."""
    schedule = []
    if leaves == "bit":
        for index, is_frozen in enumerate(frozen):
            schedule.append((R0 if is_frozen else BIT, index, 1))
        return schedule

    def visit(start, size):
        node = frozen[start : start + size]
        if node.all():
            schedule.append((R0, start, size))
        elif size == 1:
            schedule.append((BIT, start, 1))
        elif size <= SPECIAL_MAX and not node.any():
            schedule.append((R1, start, size))
        elif size <= SPECIAL_MAX and node[:-1].all() and not node[-1]:
            schedule.append((REP, start, size))
        elif 4 <= size <= SPECIAL_MAX and node[0] and not node[1:].any():
            schedule.append((SPC, start, size))
        else:
            visit(start, size // 2)
            visit(start + size // 2, size // 2)

    visit(0, len(frozen))
    return schedule


@dataclass
class Code:
    link: str
    k_size: int
    e_size: int
    crc_length: int
    n_size: int = 0
    n_log: int = 0
    mode: str = ""
    jmap: np.ndarray = None
    forced: np.ndarray = None
    frozen: np.ndarray = None
    info_positions: np.ndarray = None
    crc_order: np.ndarray = None
    payload_map: np.ndarray = None
    columns: np.ndarray = None
    init_syndrome: int = 0
    check_position: np.ndarray = None
    final_mask: np.ndarray = None
    schedules: dict = field(default_factory=dict)

    @property
    def a_size(self):
        return self.k_size - self.crc_length

    def schedule(self, leaves):
        if leaves not in self.schedules:
            self.schedules[leaves] = leaf_schedule(self.frozen, leaves)
        return self.schedules[leaves]


def build(link, k_size, e_size, crc_length=None):
    """Construct the code of one job. link is "dl" or "ul"."""
    if crc_length is None:
        crc_length = 24 if link == "dl" else (11 if k_size - 11 >= 20 else 6)
    code = Code(link=link, k_size=k_size, e_size=e_size, crc_length=crc_length)
    code.n_log = mother_length_log(k_size, e_size, N_MAX_LOG[link])
    code.n_size = 1 << code.n_log
    code.mode = rate_matching_mode(k_size, e_size, code.n_size)
    code.jmap = tables.subblock_map(code.n_size)
    code.forced = forced_frozen(k_size, e_size, code.n_size)

    # information set: K most reliable positions that are not forced frozen
    order = tables.reliability_order(code.n_size)
    allowed = order[~code.forced[order]]
    if len(allowed) < k_size:
        raise ValueError("not enough unfrozen positions")
    code.info_positions = np.sort(allowed[len(allowed) - k_size :])
    code.frozen = np.ones(code.n_size, dtype=bool)
    code.frozen[code.info_positions] = False

    # c index carried by each information bit in decoding order
    if link == "dl":
        code.crc_order = tables.crc_interleaver(k_size)
    else:
        code.crc_order = np.arange(k_size)
    inverse = np.empty(k_size, dtype=np.int64)
    inverse[code.crc_order] = np.arange(k_size)
    code.payload_map = code.info_positions[inverse[: code.a_size]]

    # syndrome columns in decoding order
    a_size = code.a_size
    if link == "dl":
        c_columns = np.concatenate([
            crc.columns(a_size, crc_length),
            1 << (crc_length - 1 - np.arange(crc_length)),
        ]).astype(np.int64)
        code.columns = c_columns[code.crc_order]
        code.init_syndrome = crc.leading_ones_init(a_size, crc_length)
    else:
        # the uplink keeps x^-(K-1) times the CRC register, so rank j takes x^-j
        code.columns = np.array(crc.inverse_columns(k_size, crc_length), dtype=np.int64)
        code.init_syndrome = 0

    # syndrome bit m is final after the last information bit whose column has it
    code.check_position = np.full(crc_length, -1, dtype=np.int64)
    for index, column in enumerate(code.columns):
        for m in range(crc_length):
            if (column >> (crc_length - 1 - m)) & 1:
                code.check_position[m] = index
    code.final_mask = np.zeros(k_size, dtype=np.int64)
    for m, index in enumerate(code.check_position):
        code.final_mask[index] |= 1 << (crc_length - 1 - m)
    return code


def rnti_mask(rnti, crc_length=24):
    """Syndrome mask in p order: RNTI bit 15 lines up with p[8]."""
    return (rnti & 0xFFFF) if crc_length == 24 else 0
