import numpy as np
from py3gpp import nrCRCEncode, nrPolarEncode, nrRateMatchPolar

from lmt_model import construct, encode


def test_polar_transform_matches_py3gpp():
    generator = np.random.default_rng(11)
    for n_log in (9, 10):
        payload = generator.integers(0, 2, 100)
        reference = nrPolarEncode(payload, 1 << n_log, nmax=n_log, iil=False)
        code = construct.build("ul", 100, 1 << n_log, 11) if n_log == 10 else None
        u = np.zeros(1 << n_log, np.uint8)
        from py3gpp.helper import generate_5g_ranking
        _, info = generate_5g_ranking(100, 1 << n_log)
        u[info] = payload
        assert np.array_equal(encode.polar_transform(u[None])[0], reference)
        if code is not None:
            assert np.array_equal(code.info_positions, info)


def test_repetition_rate_match_matches_py3gpp():
    generator = np.random.default_rng(12)
    for n_size, e_size in ((512, 512), (512, 864), (1024, 1600), (64, 200)):
        x = generator.integers(0, 2, n_size)
        assert np.array_equal(encode.rate_match(x[None], 40, e_size)[0], nrRateMatchPolar(x, 40, e_size))


def test_dci_chain_matches_py3gpp_at_full_length():
    generator = np.random.default_rng(13)
    payload = generator.integers(0, 2, (3, 40)).astype(np.uint8)
    bits, _ = encode.dci_encode(payload, 0x4A21, 864)
    for row, coded in zip(payload, bits):
        c_bits = nrCRCEncode(np.concatenate([np.ones(24, int), row]), "24C", 0x4A21)[24:, 0]
        assert np.array_equal(coded, encode.py3gpp_repetition_encode(c_bits, 864, 9, True))


def test_uci_chain_matches_py3gpp_at_full_length():
    generator = np.random.default_rng(14)
    payload = generator.integers(0, 2, (2, 109)).astype(np.uint8)
    bits, _ = encode.uci_encode(payload, 1600, 11)
    for row, coded in zip(payload, bits):
        c_bits = nrCRCEncode(row.astype(int), "11")[:, 0]
        assert np.array_equal(coded, encode.py3gpp_repetition_encode(c_bits, 1600, 10, False))


def test_coded_bit_interleaver():
    # E = 10 fills a triangle of side 4, read by columns
    assert encode.coded_bit_interleaver(10).tolist() == [0, 4, 7, 9, 1, 5, 8, 2, 6, 3]
    for e_size in (1, 2, 7, 100, 1600, 8192):
        assert sorted(encode.coded_bit_interleaver(e_size).tolist()) == list(range(e_size))
