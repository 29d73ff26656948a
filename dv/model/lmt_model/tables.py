"""38.212 tables, read from py3gpp at import time."""

import numpy as np
from py3gpp import helper
from py3gpp.nrRateMatchPolar import subblock_interleaving

# Reliability sequence Q_0^(Nmax-1), least reliable first (Table 5.3.1.2-1)
RELIABILITY = np.asarray(helper.frozen_pos_table, dtype=np.int64)

# Sub-block interleaver pattern P(i) (Table 5.4.1.1-1)
SUBBLOCK_PATTERN = np.asarray(subblock_interleaving(np.arange(32)), dtype=np.int64)

# CRC interleaver pattern for K_IL_max = 164 (Table 5.3.1.1-1)
CRC_IL_MAX = 164
CRC_IL_PATTERN = np.asarray(helper.polar_precode_interleave(CRC_IL_MAX), dtype=np.int64)


def reliability_order(n_size):
    """Positions below n_size, least reliable first."""
    return RELIABILITY[RELIABILITY < n_size]


def subblock_map(n_size):
    """J(n) for a mother code of length n_size: y[n] = d[J(n)]."""
    n = np.arange(n_size)
    return SUBBLOCK_PATTERN[n * 32 // n_size] * (n_size // 32) + n % (n_size // 32)


def crc_interleaver(k_size):
    """Pi(k) of 38.212 section 5.3.1.1 for K bits: c'[k] = c[Pi(k)]."""
    if k_size > CRC_IL_MAX:
        raise ValueError("CRC interleaver needs K <= 164")
    shift = CRC_IL_MAX - k_size
    return CRC_IL_PATTERN[CRC_IL_PATTERN >= shift] - shift
