"""Floating-point CA-SCL reference for BLER.

Plain bit-by-bit SCL: exact f(a, b) = 2 atanh(tanh(a/2) tanh(b/2)) by default
(f="minsum" selects the approximation), exact path metric
ln(1 + exp(-(1 - 2u) llr)) and a full sort of the 2L children.
"""

import numpy as np

from .decoder import gather


def f_exact(a, b):
    return (np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))
            + np.log1p(np.exp(-np.abs(a + b))) - np.log1p(np.exp(-np.abs(a - b))))


def f_minsum(a, b):
    return np.sign(a) * np.sign(b) * np.minimum(np.abs(a), np.abs(b))


def penalty(llr, bit):
    return np.logaddexp(0.0, -(1.0 - 2.0 * bit) * llr)


def decode(code, llr, list_size=8, mask=0, f="exact"):
    """CA-SCL on float LLRs d [frames, N]; returns (payload, crc_ok)."""
    f_node = f_exact if f == "exact" else f_minsum
    d = np.atleast_2d(np.asarray(llr, dtype=np.float64))
    frames, n_size = d.shape
    n_log = code.n_log
    info_rank = np.cumsum(~code.frozen) - 1
    target = np.broadcast_to(np.asarray(mask, dtype=np.int64), (frames,))[:, None]

    pm = np.full((frames, list_size), np.inf)
    pm[:, 0] = 0.0
    alpha = [None] * n_log
    beta_left = [None] * n_log
    u = np.zeros((frames, list_size, n_size), dtype=np.uint8)
    syndrome = np.full((frames, list_size), code.init_syndrome, dtype=np.int64)

    for index in range(n_size):
        top = n_log - 1 if index == 0 else min((index & -index).bit_length() - 1, n_log - 1)
        for t in range(top, -1, -1):
            parent = d[:, None, :] if t + 1 == n_log else alpha[t + 1]
            half = 1 << t
            if (index >> t) & 1:
                sign = 1.0 - 2.0 * beta_left[t]
                value = parent[..., half:] + sign * parent[..., :half]
            else:
                value = f_node(parent[..., :half], parent[..., half:])
            alpha[t] = np.broadcast_to(value, (frames, list_size, half)).copy()
        leaf = alpha[0][..., 0]

        if code.frozen[index]:
            pm = pm + penalty(leaf, 0)
            bit = np.zeros((frames, list_size), dtype=np.uint8)
        else:
            metrics = np.concatenate([pm + penalty(leaf, 0), pm + penalty(leaf, 1)], axis=1)
            order = np.argsort(metrics, axis=1, kind="stable")[:, :list_size]
            parent_index = order % list_size
            bit = (order // list_size).astype(np.uint8)
            pm = np.take_along_axis(metrics, order, axis=1)
            for t in range(n_log):
                if alpha[t] is not None:
                    alpha[t] = gather(alpha[t], parent_index)
                if beta_left[t] is not None:
                    beta_left[t] = gather(beta_left[t], parent_index)
            u = gather(u, parent_index)
            syndrome = np.take_along_axis(syndrome, parent_index, 1)
            syndrome ^= np.where(bit == 1, code.columns[info_rank[index]], 0)
        u[..., index] = bit

        beta = bit[..., None]
        t = 0
        while t < n_log and (index >> t) & 1:
            beta = np.concatenate([beta_left[t] ^ beta, beta], axis=-1)
            t += 1
        if t < n_log:
            beta_left[t] = beta

    match = (syndrome == target) & np.isfinite(pm)
    key = np.where(match, pm, np.inf)
    winner = np.argmin(key, axis=1)
    rows = np.arange(frames)
    payload = u[rows, winner][:, code.payload_map]
    return payload, match.any(axis=1)
