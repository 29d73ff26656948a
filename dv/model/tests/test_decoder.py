from collections import Counter

import numpy as np
import pytest
from py3gpp import nrPolarDecode, nrRateRecoverPolar

from lmt_model import channel, construct, decoder, encode, float_scl, ratemat

RNTI = 0x4A21

# (link, K, E, CRC length): every mode on both links
CODES = [
    ("dl", 64, 432, 24),
    ("dl", 80, 216, 24),
    ("dl", 140, 240, 24),
    ("dl", 40, 108, 24),
    ("dl", 164, 1728, 24),
    ("ul", 120, 1600, 11),
    ("ul", 370, 1060, 11),
    ("ul", 40, 70, 11),
    ("ul", 18, 60, 6),
    ("ul", 25, 25, 6),
    ("ul", 32, 32, 11),   # the root is one R1 leaf
    ("ul", 31, 32, 11),   # the root is one SPC leaf
]


def transmit(link, k_size, e_size, crc_length, frames, seed, snr_db=None, ilv=False):
    generator = np.random.default_rng(seed)
    code = construct.build(link, k_size, e_size, crc_length)
    payload = channel.random_payloads(generator, frames, code.a_size)
    if link == "dl":
        bits, u = encode.dci_encode(payload, RNTI, e_size)
    else:
        bits, u = encode.uci_encode(payload, e_size, crc_length, ilv)
    if snr_db is None:
        llr = channel.ideal_llr(bits)
    else:
        llr = channel.quantize(channel.awgn_llr(generator, bits, snr_db))
    return code, payload, u, llr


@pytest.mark.parametrize("link,n_log,k_size,e_size", [("dl", 9, 64, 864), ("ul", 10, 120, 1600)])
def test_l1_matches_py3gpp_sc_decoder(link, n_log, k_size, e_size):
    crc_length = 24 if link == "dl" else 11
    code, payload, u, llr = transmit(link, k_size, e_size, crc_length, 3, 21, snr_db=2.0)
    assert code.n_size == 1 << n_log and code.mode == construct.REPETITION
    result = decoder.decode(code, ratemat.recover(code, llr), 1, "bit", mask=RNTI if link == "dl" else 0)
    for frame in range(3):
        recovered = nrRateRecoverPolar(llr[frame].astype(float), k_size, code.n_size, discardRepetition=False)
        reference = nrPolarDecode(recovered, k_size, e_size, 1, nmax=n_log, iil=(link == "dl"), CRClen=crc_length)
        assert np.array_equal(reference[: code.a_size], payload[frame])
        assert np.array_equal(result.payload[frame], payload[frame])
    assert (result.status == decoder.CRC_OK).all()


@pytest.mark.parametrize("link,k_size,e_size,crc_length", CODES)
def test_noise_free_decode_every_mode(link, k_size, e_size, crc_length):
    ilv = link == "ul" and k_size % 2 == 0
    code, payload, u, llr = transmit(link, k_size, e_size, crc_length, 4, k_size + e_size, ilv=ilv)
    d = ratemat.recover(code, llr, ilv=ilv)
    mask = RNTI if link == "dl" else 0
    for list_size in (1, 2, 4, 8):
        for leaves in ("bit", "special"):
            result = decoder.decode(code, d, list_size, leaves, early_stop=(link == "dl"), mask=mask, debug=True)
            assert (result.status == decoder.CRC_OK).all(), (list_size, leaves)
            assert np.array_equal(result.payload, payload)
            assert np.array_equal(result.u, u)


@pytest.mark.parametrize("link,k_size,e_size,crc_length,snr_db", [
    ("dl", 64, 432, 24, 0.0), ("dl", 140, 240, 24, 5.0), ("ul", 120, 1600, 11, -3.0), ("ul", 18, 60, 6, 2.0)])
def test_high_snr_decode(link, k_size, e_size, crc_length, snr_db):
    code, payload, u, llr = transmit(link, k_size, e_size, crc_length, 16, 7, snr_db=snr_db)
    d = ratemat.recover(code, llr)
    for list_size in (1, 8):
        for leaves in ("bit", "special"):
            result = decoder.decode(code, d, list_size, leaves, mask=RNTI if link == "dl" else 0)
            assert np.array_equal(result.payload, payload), (list_size, leaves)


@pytest.mark.parametrize("leaves", ["bit", "special"])
@pytest.mark.parametrize("early_stop", [False, True])
def test_list_invariants_under_noise(leaves, early_stop):
    # low SNR keeps the list contested, so selections, ties and failed checks all occur
    for link, k_size, e_size, crc_length, snr_db in (("dl", 64, 216, 24, -1.0), ("ul", 40, 70, 11, 0.0)):
        code, payload, u, llr = transmit(link, k_size, e_size, crc_length, 24, 3, snr_db=snr_db)
        d = ratemat.recover(code, llr)
        for list_size in (2, 4, 8):
            decoder.decode(code, d, list_size, leaves, early_stop=early_stop and link == "dl",
                           mask=RNTI if link == "dl" else 0, debug=True)


def test_special_leaf_fork_steps():
    code, payload, u, llr = transmit("ul", 120, 1600, 11, 32, 4, snr_db=-9.5)
    result = decoder.decode(code, ratemat.recover(code, llr), 8, "special", trace=True, debug=True)
    forks = Counter(step["leaf"] for step in result.trace if step["fork"] is not None)
    expected = {construct.R0: 0, construct.BIT: 1, construct.REP: 1, construct.SPC: 2, construct.R1: 2}
    schedule = code.schedule("special")
    assert any(cls == construct.SPC for cls, _, _ in schedule)
    for index, (cls, first, size) in enumerate(schedule):
        assert forks[index] == expected[cls], (cls, first, size)

    # the SPC parity bit is a frozen u bit, so every winner has zeros there, CRC match or not
    assert (result.status != decoder.CRC_OK).any()
    assert not result.u[:, code.frozen].any()


def test_saturated_ties_are_deterministic():
    code = construct.build("dl", 64, 432)
    llr = np.full((2, 432), 31, np.int16)
    llr[:, ::3] = -31
    d = ratemat.recover(code, llr)
    first = decoder.decode(code, d, 8, "bit", mask=RNTI, debug=True)
    second = decoder.decode(code, d[::-1].copy(), 8, "bit", mask=RNTI, debug=True)
    assert np.array_equal(first.u, second.u[::-1])
    assert np.array_equal(first.pm, second.pm[::-1])


def test_l1_trace_renormalizes_to_zero():
    code, payload, u, llr = transmit("dl", 64, 432, 24, 2, 5, snr_db=1.0)
    result = decoder.decode(code, ratemat.recover(code, llr), 1, "bit", mask=RNTI, trace=True)
    forks = [step for step in result.trace if step["fork"] is not None]
    assert len(forks) == 64
    for step in forks:
        assert (step["pm"] == 0).all() and (step["parent"] == 0).all() and (step["kind"] == 0).all()
    assert (result.pm_gap == decoder.PM_MAX).all()


def test_wrong_rnti():
    code, payload, u, llr = transmit("dl", 64, 432, 24, 8, 6)
    d = ratemat.recover(code, llr)
    stopped = decoder.decode(code, d, 8, "special", early_stop=True, mask=RNTI ^ 0x0100)
    assert (stopped.status == decoder.EARLY_TERMINATED).all()
    checked = decoder.decode(code, d, 8, "special", early_stop=False, mask=RNTI ^ 0x0100)
    assert (checked.status == decoder.CRC_FAIL).all() and (checked.pm_gap == 0).all()


@pytest.mark.parametrize("k_size,e_size,snr_db", [(40, 108, -1.0), (64, 216, -2.0), (140, 240, 4.0), (64, 864, -6.0)])
def test_early_stop_changes_only_failed_jobs(k_size, e_size, snr_db):
    code, payload, u, llr = transmit("dl", k_size, e_size, 24, 8, k_size + e_size, snr_db=snr_db)
    generator = np.random.default_rng(e_size)
    noise = channel.quantize(channel.noise_llr(generator, (2, e_size)))
    bits, _ = encode.dci_encode(payload[:2], RNTI ^ 0x8001, e_size)
    llr = np.concatenate([llr, channel.quantize(channel.awgn_llr(generator, bits, snr_db + 4.0)), noise])
    d = ratemat.recover(code, llr)
    statuses = Counter()
    for list_size in (1, 2, 4, 8):
        for leaves in ("bit", "special"):
            stopped = decoder.decode(code, d, list_size, leaves, early_stop=True, mask=RNTI, trace=True, debug=True)
            checked = decoder.decode(code, d, list_size, leaves, early_stop=False, mask=RNTI, trace=True)
            context = (list_size, leaves)
            terminated = stopped.status == decoder.EARLY_TERMINATED
            statuses.update(checked.status.tolist())
            statuses.update(stopped.status[terminated].tolist())

            # every CRC failure is caught by some check, so the two sets coincide
            assert (terminated == (checked.status == decoder.CRC_FAIL)).all(), context
            assert not stopped.payload[terminated].any() and not stopped.pm_gap[terminated].any(), context
            assert ((stopped.stop_bit >= 0) == terminated).all(), context
            live = ~terminated
            for name in ("status", "payload", "pm_gap", "u"):
                assert np.array_equal(getattr(stopped, name)[live], getattr(checked, name)[live]), (name,) + context

            # same list up to the stop, and a list that never shrinks
            assert len(stopped.trace) == len(checked.trace)
            last_step = np.where(terminated, stopped.stop_bit, code.n_size)
            count = np.ones(len(d), dtype=int)
            for entry, reference in zip(stopped.trace, checked.trace):
                before = entry["first"] <= last_step
                for name in ("pm", "valid", "parent", "kind"):
                    if name in entry:
                        assert np.array_equal(entry[name][before], reference[name][before]), (name,) + context
                valid_count = entry["valid"].sum(axis=1)
                assert (valid_count >= count).all(), context
                count = valid_count
                assert not (entry["failed"] & ~entry["valid"]).any(), context
    assert statuses[decoder.CRC_OK] and statuses[decoder.CRC_FAIL] and statuses[decoder.EARLY_TERMINATED], statuses


def test_float_reference_agrees_at_high_snr():
    code, payload, u, llr = transmit("dl", 64, 432, 24, 16, 9, snr_db=1.0)
    float_llr = ratemat.recover(code, llr).astype(float)
    for f in ("exact", "minsum"):
        decoded, ok = float_scl.decode(code, float_llr, 8, RNTI, f=f)
        assert ok.all() and np.array_equal(decoded, payload)
