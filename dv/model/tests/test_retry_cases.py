import numpy as np
import pytest

from lmt_model import decoder, job, retry_cases

# (link, K, E, CRC length, L, early_stop, Es/N0 in dB)
POINTS = [
    ("dl", 64, 216, 24, 8, True, -1.0),
    ("dl", 64, 216, 24, 1, False, 1.0),
    ("ul", 40, 70, 11, 2, False, 1.0),
    ("ul", 120, 400, 11, 8, False, -3.0),
]


@pytest.mark.parametrize("outcome", retry_cases.OUTCOMES)
@pytest.mark.parametrize("point", POINTS, ids=[f"{p[0]}_{p[1]}_{p[2]}_l{p[4]}" for p in POINTS])
def test_finder_outcomes(point, outcome):
    link, k_size, e_size, crc_length, list_size, early_stop, snr_db = point
    case = retry_cases.find(link, k_size, e_size, crc_length, list_size, early_stop, 8, outcome, snr_db,
                            correct=True, trace=True)
    result = case.result
    assert len(case.llr) == e_size and np.abs(case.llr).max() <= 31
    if outcome == retry_cases.NEVER:
        assert result.status != decoder.CRC_OK
        assert result.attempt == min(8, len(result.decode.flip_list[0]))
    else:
        assert case.correct and result.status == decoder.CRC_OK
        assert result.attempt == 1 if outcome == retry_cases.FIRST_RETRY else result.attempt >= 2
    assert len(result.decode.attempt_traces) == result.attempt + 1

    # the same draw again, and a first attempt that fails
    again = retry_cases.find(link, k_size, e_size, crc_length, list_size, early_stop, 8, outcome, snr_db,
                             correct=True)
    assert again.draw == case.draw and np.array_equal(again.llr, case.llr)
    plain = job.run(link, k_size, e_size, crc_length, case.llr, list_size=list_size,
                    early_stop=early_stop and link == "dl", mask=retry_cases.RNTI if link == "dl" else 0,
                    leaves="special")
    assert plain.status != decoder.CRC_OK and plain.attempt == 0


def test_finder_limits():
    with pytest.raises(ValueError):
        retry_cases.find("ul", 40, 70, 11, 2, False, 1, retry_cases.LATER_RETRY, 1.0)
    with pytest.raises(ValueError):
        retry_cases.find("ul", 40, 70, 11, 2, False, 8, "sometimes", 1.0)
    # the N = 32 R1 root has no candidates at L = 4, so no retry ever runs
    with pytest.raises(LookupError):
        retry_cases.find("ul", 32, 32, 11, 4, False, 8, retry_cases.FIRST_RETRY, 2.0, limit=512)
