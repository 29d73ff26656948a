"""One decoder job: construction, rate recovery and decode of one codeword."""

from dataclasses import dataclass

import numpy as np

from . import construct, decoder, ratemat


@dataclass
class JobResult:
    status: int
    payload: np.ndarray
    pm_gap: int
    code: construct.Code
    decode: decoder.DecodeResult
    attempt: int = 0


_CODES = {}


def code_for(link, k_size, e_size, crc_length):
    key = (link, k_size, e_size, crc_length)
    if key not in _CODES:
        _CODES[key] = construct.build(link, k_size, e_size, crc_length)
    return _CODES[key]


def run(link, k_size, e_size, crc_length, llr, list_size=1, early_stop=False, mask=0,
        leaves="bit", ilv=False, trace=False, debug=False, flips=0):
    """Decode one codeword from its E channel LLR bytes, with up to flips retries."""
    code = code_for(link, k_size, e_size, crc_length)
    d = ratemat.recover(code, np.asarray(llr)[None, :], ilv=ilv)
    result = decoder.decode(code, d, list_size, leaves, early_stop, mask, trace=trace, debug=debug, flips=flips)
    return JobResult(status=int(result.status[0]), payload=result.payload[0].copy(),
                     pm_gap=int(result.pm_gap[0]), code=code, decode=result, attempt=int(result.attempt[0]))


def pack_bits(bits, word_bits, words):
    """a[i] at bit i mod word_bits of word i // word_bits."""
    packed = [0] * words
    for index, bit in enumerate(np.asarray(bits).tolist()):
        if bit:
            packed[index // word_bits] |= 1 << (index % word_bits)
    return packed
