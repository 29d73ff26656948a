"""AWGN channel, LLR quantization and random payloads.

SNR is Es/N0 per QPSK symbol. QPSK is two BPSK rails with Es/2 each, so every
rail sees noise variance N0/Es relative to unit amplitude. For plain BPSK the
same SNR means Es/N0 per real symbol. Channel LLRs are quantized as
llr_q = clip(round(scale * llr), -31, 31). The default scale of 4 puts one LLR
step at 0.25. At the low-rate operating points (Es/N0 near -7 dB) the LLR
spread is then still several steps wide, and at the high-rate ones (near
+3 dB) no more than a few percent of the LLRs clip.
"""

import numpy as np

LLR_MAX = 31
DEFAULT_SCALE = 4.0


def rng(seed):
    return np.random.default_rng(seed)


def random_payloads(generator, frames, a_size):
    return generator.integers(0, 2, size=(frames, a_size), dtype=np.uint8)


def noise_variance(snr_db, modulation="qpsk"):
    """Per-rail noise variance for unit amplitude at Es/N0 = snr_db."""
    es_n0 = 10.0 ** (snr_db / 10.0)
    return 1.0 / es_n0 if modulation == "qpsk" else 1.0 / (2.0 * es_n0)


def ebn0_to_esn0(ebn0_db, a_size, e_size, modulation="qpsk"):
    """Es/N0 for an Eb/N0 per payload bit, with E coded bits per codeword."""
    bits_per_symbol = 2 if modulation == "qpsk" else 1
    return ebn0_db + 10.0 * np.log10(bits_per_symbol * a_size / e_size)


def awgn_llr(generator, bits, snr_db, modulation="qpsk"):
    """Float LLRs, positive for bit 0, of coded bits sent as 1 - 2b."""
    variance = noise_variance(snr_db, modulation)
    symbols = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    received = symbols + generator.normal(0.0, np.sqrt(variance), size=symbols.shape)
    return 2.0 * received / variance


def noise_llr(generator, shape, snr_db=0.0, modulation="qpsk"):
    """Float LLRs of noise alone, as received where nothing was sent."""
    variance = noise_variance(snr_db, modulation)
    return 2.0 * generator.normal(0.0, np.sqrt(variance), size=shape) / variance


def quantize(llr, scale=DEFAULT_SCALE):
    return np.clip(np.round(scale * llr), -LLR_MAX, LLR_MAX).astype(np.int16)


def ideal_llr(bits, magnitude=LLR_MAX):
    """Noise-free channel LLRs of the given bits."""
    return (magnitude * (1 - 2 * np.asarray(bits, dtype=np.int16))).astype(np.int16)
