"""Fixed-point rate recovery into N internal LLRs."""

import numpy as np

from . import construct, encode

LLR_INTERNAL_MAX = 127
CHANNEL_MAX = 31


def saturate_channel(llr_bytes):
    """Channel bytes as two's complement, saturated to [-31, 31]."""
    values = np.asarray(llr_bytes).astype(np.int64)
    values = np.where(values > 127, values - 256, values)
    return np.clip(values, -CHANNEL_MAX, CHANNEL_MAX).astype(np.int16)


def recover(code, llr, ilv=False):
    """Channel LLRs [frames, E] (or [E]) to internal LLRs d [frames, N].

    Repeated LLRs of a position are combined in ascending order of their index
    in e, or in descending order with the coded-bit interleaver (ilv).
    """
    llr = saturate_channel(np.atleast_2d(llr))
    frames, e_size = llr.shape
    if e_size != code.e_size:
        raise ValueError("LLR count differs from E")
    if ilv:
        received = np.empty_like(llr)
        received[:, encode.coded_bit_interleaver(e_size)] = llr
    else:
        received = llr

    n_size = code.n_size
    jmap = code.jmap
    d = np.zeros((frames, n_size), dtype=np.int16)
    if code.mode == construct.REPETITION:
        # Copies are added with a saturation after every addition, so the order
        # matters. The uplink interleaver's rows complete from the last copy to
        # the first, and the rule follows the hardware there.
        starts = list(range(0, e_size, n_size))
        if ilv:
            starts.reverse()
        written = np.zeros(n_size, dtype=bool)
        for start in starts:
            chunk = received[:, start : start + n_size]
            target = jmap[: chunk.shape[1]]
            total = np.clip(d[:, target] + chunk, -LLR_INTERNAL_MAX, LLR_INTERNAL_MAX)
            d[:, target] = np.where(written[target], total, chunk)
            written[target] = True
    elif code.mode == construct.PUNCTURING:
        d[:, jmap[n_size - e_size :]] = received
    else:
        d[:, jmap[:e_size]] = received
        d[:, jmap[e_size:]] = LLR_INTERNAL_MAX
    return d
