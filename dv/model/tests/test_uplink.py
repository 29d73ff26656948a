import numpy as np
import pytest

from lmt_model import channel, crc, encode, job as model_job, ratemat, retry_cases, uplink
from test_crc import multiply_mod


def job(k_size, e_size, crc_length=11, **fields):
    return uplink.UlDescriptor(k_size=k_size, e_size=e_size, crc_length=crc_length, **fields)


@pytest.mark.parametrize("descriptor,status", [
    (job(17, 40, 6), uplink.STATUS_INVALID),          # A = 11
    (job(18, 40, 6), None),                           # A = 12
    (job(25, 40, 6), None),                           # A = 19
    (job(26, 40, 6), uplink.STATUS_INVALID),          # A = 20 with CRC-6
    (job(30, 40, 11), uplink.STATUS_INVALID),         # A = 19 with CRC-11
    (job(31, 40, 11), None),                          # A = 20
    (job(40, 39, 11), uplink.STATUS_INVALID),         # E < K
    (job(40, 8192, 11), None),
    (job(40, 8193, 11), uplink.STATUS_INVALID),
    (job(40, 100, 7), uplink.STATUS_INVALID),
    (job(370, 1088, 11), None),                       # A = 359
    (job(371, 1087, 11), None),                       # A = 360
    (job(371, 1088, 11), uplink.STATUS_SEGMENTED),
    (job(1023, 1087, 11), None),                      # A = 1012
    (job(40, 100, 11, llr_address=4), uplink.STATUS_INVALID),
    (job(40, 100, 11, flips=8), None),
    (job(40, 100, 11, flips=9), uplink.STATUS_INVALID),
    (job(40, 100, 11, flips=15), uplink.STATUS_INVALID),
    (job(371, 1088, 11, flips=9), uplink.STATUS_INVALID),
])
def test_descriptor_checks(descriptor, status):
    assert uplink.check(descriptor) == status


@pytest.mark.parametrize("k_size,e_size,crc_length,ilv,list_size", [
    (120, 1600, 11, True, 4), (370, 1600, 11, False, 8), (512, 1060, 11, False, 1), (18, 50, 6, True, 2)])
def test_decode_and_words(k_size, e_size, crc_length, ilv, list_size):
    generator = np.random.default_rng(k_size)
    payload = channel.random_payloads(generator, 1, k_size - crc_length)
    bits, _ = encode.uci_encode(payload, e_size, crc_length, ilv)
    llr = channel.quantize(channel.awgn_llr(generator, bits[0], 3.0))
    descriptor = job(k_size, e_size, crc_length, ilv=ilv, list_size=list_size, user_tag=0xBEEF)
    assert uplink.UlDescriptor.from_words(descriptor.to_words()) == descriptor

    result = uplink.run(descriptor, llr)
    assert result.status == uplink.STATUS_OK
    assert np.array_equal(result.payload, payload[0])
    words = result.to_words()
    assert len(words) == 1 + -(-(k_size - crc_length) // 64)
    assert (words[0] >> 48) & 0x3FF == k_size - crc_length
    assert result.status_word(5, 0xBEEF) == 1 | (5 << 16) | (0xBEEF << 48)


def test_status_codes():
    codes = {name: value for name, value in vars(uplink).items() if name.startswith("STATUS_")}
    assert sorted(codes.values()) == [0x00, 0x01, 0x10, 0x11, 0x20], codes


def test_crc_failure_and_errors():
    generator = np.random.default_rng(2)
    llr = generator.integers(-31, 32, 200)
    result = uplink.run(job(60, 200), llr)
    assert result.status == uplink.STATUS_CRC_FAIL and result.pm_gap == 0
    assert len(result.to_words()) == 2
    decodes = []
    error = uplink.run(job(60, 200), llr, read_error=True, decodes=decodes)
    assert error.status == uplink.STATUS_READ_ERROR and error.to_words() == [0x20]
    assert uplink.run(job(60, 20), llr, decodes=decodes).to_words() == [0x10]
    assert not decodes
    uplink.run(job(60, 200), llr, decodes=decodes)
    assert len(decodes) == 1 and decodes[0].status == 1


@pytest.mark.parametrize("k_size,e_size,crc_length,list_size", [(120, 240, 11, 8), (18, 40, 6, 8), (370, 800, 11, 1)])
def test_winner_syndrome_scales_crc_register(k_size, e_size, crc_length, list_size):
    generator = np.random.default_rng(k_size + list_size)
    scale = crc.inverse_columns(k_size, crc_length)[k_size - 1]
    statuses = set()
    for snr in (-2.0, 0.0, 4.0):
        payload = channel.random_payloads(generator, 1, k_size - crc_length)
        bits, _ = encode.uci_encode(payload, e_size, crc_length)
        llr = channel.quantize(channel.awgn_llr(generator, bits[0], snr))
        decodes = []
        result = uplink.run(job(k_size, e_size, crc_length, list_size=list_size), llr, decodes=decodes)
        statuses.add(result.status)

        code = decodes[0].code
        c_bits = decodes[0].decode.u[0, code.info_positions]
        a_size = k_size - crc_length
        register = crc.crc_register(c_bits[:a_size], crc_length) ^ crc.bits_to_int(c_bits[a_size:])
        syndrome = int(decodes[0].decode.syndrome[0])
        assert syndrome == multiply_mod(register, scale, crc_length)
        assert (result.status == uplink.STATUS_OK) == (register == 0)
    assert statuses == {uplink.STATUS_OK, uplink.STATUS_CRC_FAIL}


def combine_reference(code, received, descending):
    """Scalar rate recovery of a repetition code from the de-interleaved e."""
    copies = [[] for _ in range(code.n_size)]
    for t, value in enumerate(received):
        copies[code.jmap[t % code.n_size]].append(int(value))
    d = []
    for values in copies:
        if descending:
            values = values[::-1]
        total = values[0]
        for value in values[1:]:
            total = max(-127, min(127, total + value))
        d.append(total)
    return np.array(d)


def test_interleaved_repetition_order():
    code = model_job.code_for("ul", 64, 3000, 11)
    assert code.n_size == 512 and code.mode == "repetition"

    # +31 five times, then -31 as the last copy of each position with six
    received = np.full(3000, 31)
    received[5 * 512 :] = -31
    six = code.jmap[: 3000 - 5 * 512]
    assert len(six) == 440
    transmitted = received[encode.coded_bit_interleaver(3000)]

    d = ratemat.recover(code, transmitted, ilv=True)[0]
    assert (d[six] == 124).all()
    assert (np.delete(d, six) == 127).all()
    plain = ratemat.recover(code, received, ilv=False)[0]
    assert (plain[six] == 96).all()


@pytest.mark.parametrize("e_size", [3000, 1600, 1100, 8192])
def test_repetition_order_random(e_size):
    code = model_job.code_for("ul", 64, e_size, 11)
    assert code.mode == "repetition"
    generator = np.random.default_rng(e_size)
    received = generator.choice([-31, -30, 29, 30, 31, 5, -7], size=e_size)
    transmitted = received[encode.coded_bit_interleaver(e_size)]
    assert np.array_equal(ratemat.recover(code, transmitted, ilv=True)[0],
                          combine_reference(code, received, descending=True))
    assert np.array_equal(ratemat.recover(code, received, ilv=False)[0],
                          combine_reference(code, received, descending=False))


def test_descriptor_and_result_carry_retries():
    descriptor = job(120, 1600, 11, ilv=True, list_size=8, user_tag=0x1234, flips=8)
    words = descriptor.to_words()
    assert (words[0] >> 44) & 0xF == 8 and (words[0] >> 40) & 0x3 == 3 and words[0] >> 48 == 0x1234
    assert uplink.UlDescriptor.from_words(words) == descriptor
    assert uplink.UlDescriptor.from_words([words[0] | (0xF << 44)] + words[1:]).flips == 15
    result = uplink.UlResult(status=uplink.STATUS_OK, a_size=109, pm_gap=5, payload=np.zeros(109, np.uint8),
                             attempt=6)
    assert result.to_words()[0] >> 60 == 6 and (result.to_words()[0] >> 48) & 0x3FF == 109


def test_retried_jobs():
    first = retry_cases.find("ul", 40, 70, 11, 2, False, 8, retry_cases.FIRST_RETRY, 1.0, correct=True)
    never = retry_cases.find("ul", 40, 70, 11, 2, False, 8, retry_cases.NEVER, 1.0)
    for flips in (0, 1, 8):
        result = uplink.run(job(40, 70, 11, list_size=2, flips=flips), first.llr, leaves="special")
        expected = (uplink.STATUS_CRC_FAIL, 0) if flips == 0 else (uplink.STATUS_OK, 1)
        assert (result.status, result.attempt) == expected, flips
        assert result.to_words()[0] >> 60 == result.attempt
        failed = uplink.run(job(40, 70, 11, list_size=2, flips=flips), never.llr, leaves="special")
        assert failed.status == uplink.STATUS_CRC_FAIL and failed.attempt == min(flips, never.result.attempt)
    assert np.array_equal(result.payload, first.payload)

    # a job that is not decoded reports attempt 0
    invalid = uplink.run(job(40, 70, 11, list_size=2, flips=9), first.llr)
    assert (invalid.status, invalid.attempt, invalid.to_words()) == (uplink.STATUS_INVALID, 0, [0x10])
    error = uplink.run(job(40, 70, 11, flips=8), first.llr, read_error=True)
    assert error.attempt == 0 and error.to_words() == [0x20]
