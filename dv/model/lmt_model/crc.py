"""CRC polynomials of 38.212 section 5.1 and their linear algebra."""

import numpy as np

# generator exponents, highest first
POLYNOMIALS = {
    6: (6, 5, 0),
    11: (11, 10, 9, 5, 0),
    24: (24, 23, 21, 20, 17, 15, 13, 12, 8, 4, 2, 1, 0),
}


def polynomial(length):
    return sum(1 << exponent for exponent in POLYNOMIALS[length])


def crc_register(bits, length, init=0):
    """Shift register over a bit sequence; p[0] is bit length-1 of the result."""
    poly = polynomial(length)
    top = 1 << (length - 1)
    register = init
    for bit in bits:
        feedback = (1 if register & top else 0) ^ int(bit)
        register = (register << 1) & ((1 << length) - 1)
        if feedback:
            register ^= poly & ((1 << length) - 1)
    return register


def int_to_bits(value, length):
    return np.array([(value >> (length - 1 - m)) & 1 for m in range(length)], dtype=np.uint8)


def bits_to_int(bits):
    value = 0
    for bit in bits:
        value = (value << 1) | int(bit)
    return value


def columns(message_length, length):
    """CRC of each unit message e_j, as integers in p order (p[0] is the MSB)."""
    mask = (1 << length) - 1
    poly = polynomial(length) & mask
    top = 1 << (length - 1)

    # e_j leaves poly in the register, then shifts through the zeros after it
    register = poly
    tail = [register]
    for _ in range(message_length - 1):
        register = ((register << 1) & mask) ^ (poly if register & top else 0)
        tail.append(register)
    return np.array(tail[::-1], dtype=np.int64)


def inverse_columns(count, length):
    """x^-j mod g for j = 0..count-1, with bit i the coefficient of x^i."""
    poly = polynomial(length)

    # g has a constant term, so x^-1 mod g is (g + 1) / x
    column = 1
    result = []
    for _ in range(count):
        result.append(column)
        column = (column ^ poly) >> 1 if column & 1 else column >> 1
    return result


def leading_ones_init(message_length, length=24):
    """Affine part of the downlink CRC: 24 ones, then message_length zeros."""
    return crc_register(np.concatenate([np.ones(24, np.uint8), np.zeros(message_length, np.uint8)]), length)


def crc_bits(messages, length, prefix_ones=0):
    """CRC bits p[0..length-1] of every row of messages [frames, A]."""
    messages = np.atleast_2d(np.asarray(messages, dtype=np.int64))
    cols = columns(messages.shape[1], length)
    matrix = ((cols[:, None] >> (length - 1 - np.arange(length))[None, :]) & 1).astype(np.int64)
    parity = (messages @ matrix) & 1
    if prefix_ones:
        init = crc_register(np.concatenate([np.ones(prefix_ones, np.uint8),
                                            np.zeros(messages.shape[1], np.uint8)]), length)
        parity ^= int_to_bits(init, length)[None, :]
    return parity.astype(np.uint8)
