"""Transmitter side: DCI and UCI encoding on py3gpp's primitives and tables."""

import math

import numpy as np
from py3gpp import nrCRCEncode, nrPolarEncode, nrRateMatchPolar
from py3gpp.helper import generate_5g_ranking, polar_precode_interleave
from py3gpp.nrRateMatchPolar import subblock_interleaving

N_MAX_LOG = {"dl": 9, "ul": 10}


def mother_length(k_size, e_size, n_max_log):
    """N by the text of 38.212 section 5.3.1, in floating point."""
    if e_size <= (9 / 8) * 2 ** (math.ceil(math.log2(e_size)) - 1) and k_size / e_size < 9 / 16:
        n1 = math.ceil(math.log2(e_size)) - 1
    else:
        n1 = math.ceil(math.log2(e_size))
    n2 = math.ceil(math.log2(k_size / (1 / 8)))
    return 2 ** max(min(n1, n2, n_max_log), 5)


def frozen_set(k_size, e_size, n_size):
    """Q_F^N by the Q_F,tmp procedure of 38.212 section 5.3.1.2 (n_PC = 0)."""
    jmap = subblock_interleaving(np.arange(n_size))
    q_f_tmp = set()
    if e_size < n_size:
        if k_size / e_size <= 7 / 16:
            for n in range(n_size - e_size):
                q_f_tmp.add(int(jmap[n]))
            if e_size >= 3 * n_size / 4:
                q_f_tmp |= set(range(math.ceil(3 * n_size / 4 - e_size / 2)))
            else:
                q_f_tmp |= set(range(math.ceil(9 * n_size / 16 - e_size / 4)))
        else:
            for n in range(e_size, n_size):
                q_f_tmp.add(int(jmap[n]))

    # Q_0^(N-1) in ascending reliability
    ordered, _ = generate_5g_ranking(0, n_size, sort=False)
    q_i_tmp = [int(q) for q in ordered if int(q) not in q_f_tmp]
    q_i = set(q_i_tmp[len(q_i_tmp) - k_size :])
    return sorted(set(range(n_size)) - q_i)


def polar_transform(u):
    """x = u G_N over the last axis, mod 2."""
    x = np.array(u, dtype=np.uint8, copy=True)
    n_size = x.shape[-1]
    half = 1
    while half < n_size:
        shaped = x.reshape(x.shape[:-1] + (n_size // (2 * half), 2, half))
        shaped[..., 0, :] ^= shaped[..., 1, :]
        half *= 2
    return x


def coded_bit_interleaver(e_size):
    """Source index of every output bit of 38.212 section 5.4.1.3: f[k] = e[perm[k]]."""
    t_size = 0
    while t_size * (t_size + 1) // 2 < e_size:
        t_size += 1
    table = -np.ones((t_size, t_size), dtype=np.int64)
    k = 0
    for i in range(t_size):
        for j in range(t_size - i):
            if k < e_size:
                table[i, j] = k
            k += 1
    perm = []
    for j in range(t_size):
        for i in range(t_size - j):
            if table[i, j] >= 0:
                perm.append(table[i, j])
    return np.array(perm, dtype=np.int64)


def rate_match(x, k_size, e_size, ilv=False):
    """Sub-block interleaving, bit selection and optional coded-bit interleaving."""
    x = np.atleast_2d(x)
    n_size = x.shape[-1]
    jmap = subblock_interleaving(np.arange(n_size))
    y = x[:, jmap]
    if e_size >= n_size:
        e = y[:, np.arange(e_size) % n_size]
    elif 16 * k_size <= 7 * e_size:
        e = y[:, n_size - e_size :]
    else:
        e = y[:, :e_size]
    if ilv:
        e = e[:, coded_bit_interleaver(e_size)]
    return e


def _encode(c_bits, e_size, n_max_log, crc_interleave, ilv):
    frames, k_size = c_bits.shape
    n_size = mother_length(k_size, e_size, n_max_log)
    frozen = frozen_set(k_size, e_size, n_size)
    info = np.setdiff1d(np.arange(n_size), frozen)
    u = np.zeros((frames, n_size), dtype=np.uint8)
    if crc_interleave:
        u[:, info] = c_bits[:, polar_precode_interleave(k_size)]
    else:
        u[:, info] = c_bits
    x = polar_transform(u)
    return rate_match(x, k_size, e_size, ilv), u


def dci_encode(payload, rnti, e_size):
    """DCI of 38.212 section 7.3: coded bits [frames, E] and the u-vectors."""
    payload = np.atleast_2d(np.asarray(payload, dtype=np.uint8))
    ones = np.ones(24, dtype=np.int64)
    c_bits = np.stack([
        nrCRCEncode(np.concatenate([ones, row.astype(np.int64)]), "24C", rnti & 0xFFFF)[24:, 0]
        for row in payload
    ]).astype(np.uint8)
    return _encode(c_bits, e_size, N_MAX_LOG["dl"], True, False)


def uci_encode(payload, e_size, crc_length, ilv=False):
    """UCI of 38.212 section 6.3.1 without parity-check bits or segmentation."""
    payload = np.atleast_2d(np.asarray(payload, dtype=np.uint8))
    c_bits = np.stack([
        nrCRCEncode(row.astype(np.int64), str(crc_length))[:, 0] for row in payload
    ]).astype(np.uint8)
    return _encode(c_bits, e_size, N_MAX_LOG["ul"], False, ilv)


def py3gpp_repetition_encode(c_bits, e_size, n_max_log, crc_interleave):
    """py3gpp's own chain, valid only when N = 2^nmax and E >= N."""
    k_size = len(c_bits)
    x = nrPolarEncode(np.asarray(c_bits, dtype=np.int64), e_size, nmax=n_max_log, iil=crc_interleave)
    return nrRateMatchPolar(x, k_size, e_size, False)
