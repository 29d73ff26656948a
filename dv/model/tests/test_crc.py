import numpy as np
import pytest
from py3gpp import nrCRCEncode

from lmt_model import construct, crc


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


def multiply_mod(a, b, length):
    """a times b mod g, bit i the coefficient of x^i."""
    poly = crc.polynomial(length)
    product = 0
    for i in range(b.bit_length()):
        if (b >> i) & 1:
            product ^= a << i
    for i in range(product.bit_length() - 1, length - 1, -1):
        if (product >> i) & 1:
            product ^= poly << (i - length)
    return product


def test_inverse_columns_example():
    assert crc.inverse_columns(3, 6) == [0x01, 0x30, 0x18]


@pytest.mark.parametrize("length", [6, 11, 24])
def test_inverse_columns_invert_powers_of_x(length):
    columns = crc.inverse_columns(1100, length)
    assert all(isinstance(column, int) for column in columns)
    for j, column in enumerate(columns):
        assert 0 <= column < 1 << length
        assert multiply_mod(column, 1 << j, length) == 1, j


@pytest.mark.parametrize("k_size,e_size,crc_length", [(18, 60, 6), (25, 100, 6), (31, 64, 11), (120, 1600, 11),
                                                      (370, 1600, 11), (1023, 1087, 11)])
def test_uplink_syndrome_zero_with_crc_register(k_size, e_size, crc_length):
    code = construct.build("ul", k_size, e_size, crc_length)
    a_size = k_size - crc_length
    scale = crc.inverse_columns(k_size, crc_length)[k_size - 1]
    generator = np.random.default_rng(k_size * 16 + crc_length)
    zero = {True: 0, False: 0}

    for trial in range(60):
        payload = generator.integers(0, 2, a_size).astype(np.uint8)
        c_bits = np.concatenate([payload, crc.crc_bits(payload[None, :], crc_length)[0]])

        # no errors, random errors, and errors that are a multiple of g
        if trial % 3 == 1:
            flips = generator.choice(k_size, int(generator.integers(1, 4)), replace=False)
            c_bits[flips] ^= 1
        elif trial % 3 == 2:
            shift = int(generator.integers(0, k_size - crc_length))
            error = crc.polynomial(crc_length) << shift
            c_bits ^= np.array([(error >> (k_size - 1 - j)) & 1 for j in range(k_size)], dtype=np.uint8)

        register = crc.crc_register(c_bits[:a_size], crc_length) ^ crc.bits_to_int(c_bits[a_size:])
        decided = c_bits[code.crc_order]
        syndrome = code.init_syndrome
        for rank in np.nonzero(decided)[0]:
            syndrome ^= int(code.columns[rank])
        assert syndrome == multiply_mod(register, scale, crc_length)
        assert (syndrome == 0) == (register == 0)
        zero[register == 0] += 1

    assert zero[True] >= 40 and zero[False] >= 10
