import numpy as np
import pytest
from py3gpp import nrCRCEncode

from lmt_model import crc


@pytest.mark.parametrize("length,name", [(6, "6"), (11, "11"), (24, "24C")])
@pytest.mark.parametrize("message_length", [1, 12, 19, 20, 64, 140, 500])
def test_crc_matches_py3gpp(length, name, message_length):
    generator = np.random.default_rng(message_length * 100 + length)
    for _ in range(4):
        message = generator.integers(0, 2, message_length)
        mask = int(generator.integers(0, 1 << 16)) if length == 24 else 0
        reference = nrCRCEncode(message, name, mask)[message_length:, 0]
        register = crc.crc_register(message, length) ^ mask
        assert np.array_equal(crc.int_to_bits(register, length), reference)
        by_matrix = crc.crc_bits(message[None, :], length)[0] ^ crc.int_to_bits(mask, length)
        assert np.array_equal(by_matrix, reference)


def test_downlink_leading_ones():
    generator = np.random.default_rng(5)
    message = generator.integers(0, 2, (3, 40))
    reference = np.stack([nrCRCEncode(np.concatenate([np.ones(24, int), row]), "24C")[64:, 0] for row in message])
    assert np.array_equal(crc.crc_bits(message, 24, prefix_ones=24), reference)


def test_columns_are_unit_message_crcs():
    for length in (6, 11, 24):
        columns = crc.columns(30, length)
        for j in (0, 7, 29):
            unit = np.zeros(30, int)
            unit[j] = 1
            assert columns[j] == crc.crc_register(unit, length)
