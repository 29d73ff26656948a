import numpy as np
import pytest

from lmt_model import channel, construct, decoder, encode, ratemat

import scalar_scl

CASES = [("dl", 40, 108, 24, -1.0), ("dl", 64, 216, 24, -1.0), ("ul", 40, 70, 11, 0.0), ("ul", 18, 40, 6, 1.0)]


@pytest.mark.parametrize("link,k_size,e_size,crc_length,snr_db", CASES)
def test_vectorized_decoder_matches_scalar_reference(link, k_size, e_size, crc_length, snr_db):
    generator = np.random.default_rng(k_size * 7 + e_size)
    code = construct.build(link, k_size, e_size, crc_length)
    payload = channel.random_payloads(generator, 4, code.a_size)
    mask = 0x4A21 if link == "dl" else 0
    if link == "dl":
        bits, _ = encode.dci_encode(payload, mask, e_size)
    else:
        bits, _ = encode.uci_encode(payload, e_size, crc_length)
    llr = channel.quantize(channel.awgn_llr(generator, bits, snr_db))
    weak = channel.quantize(channel.awgn_llr(generator, bits[:3], snr_db - 3.0))

    # add a noise-only frame, where paths fail at several checks before the last one
    noise = channel.quantize(channel.noise_llr(generator, (1, e_size)))
    d = ratemat.recover(code, np.concatenate([llr, weak, noise]))
    attempts = []
    for list_size in (1, 2, 4, 8):
        for leaves in ("bit", "special"):
            for early_stop in ((False, True) if link == "dl" else (False,)):
                attempts += check_against_scalar(code, d, list_size, leaves, early_stop, mask)
    # retries that pass and retries that run out must both occur
    assert any(0 < attempt for attempt, status in attempts if status == decoder.CRC_OK), attempts
    assert any(0 < attempt for attempt, status in attempts if status != decoder.CRC_OK), attempts


def check_against_scalar(code, d, list_size, leaves, early_stop, mask):
    # one scalar run with eight flips holds the outcome of every smaller flips value
    expected_runs = [scalar_scl.decode(code, frame.tolist(), list_size, leaves, early_stop, mask, 8)["attempts"]
                     for frame in d]
    for flips in (0, 1, 2, 8):
        result = decoder.decode(code, d, list_size, leaves, early_stop, mask, flips=flips)
        for frame, attempts in enumerate(expected_runs):
            expected = attempts[min(flips, len(attempts) - 1)]
            context = (list_size, leaves, early_stop, flips, frame)
            assert result.flip_list[frame] == expected["flip_list"], context
            assert result.attempt[frame] == expected["attempt"], context
            assert result.status[frame] == expected["status"], context
            if expected["status"] == decoder.EARLY_TERMINATED:
                assert result.stop_bit[frame] == expected["stop_bit"], context
                continue
            assert result.stop_bit[frame] == -1, context
            valid = result.valid[frame]
            assert result.pm[frame][valid].tolist() == expected["pm"], context
            assert result.failed[frame][valid].tolist() == expected["failed"], context
            if expected["status"] == decoder.CRC_OK:
                assert result.u[frame].tolist() == expected["u"], context
                assert result.pm_gap[frame] == expected["pm_gap"], context
    return [(attempts[-1]["attempt"], attempts[-1]["status"]) for attempts in expected_runs]
