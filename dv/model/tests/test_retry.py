from collections import Counter

import numpy as np
import pytest

from lmt_model import channel, construct, decoder, encode, ratemat

import scalar_scl

RNTI = 0x4A21
RESULT_ROWS = decoder.RESULT_ROWS


def noisy(link, k_size, e_size, crc_length, frames, seed, snr_db):
    generator = np.random.default_rng(seed)
    code = construct.build(link, k_size, e_size, crc_length)
    payload = channel.random_payloads(generator, frames, code.a_size)
    if link == "dl":
        bits, _ = encode.dci_encode(payload, RNTI, e_size)
    else:
        bits, _ = encode.uci_encode(payload, e_size, crc_length)
    llr = channel.quantize(channel.awgn_llr(generator, bits, snr_db))
    return code, ratemat.recover(code, llr), RNTI if link == "dl" else 0


def noise_only(link, k_size, e_size, crc_length, frames, seed):
    generator = np.random.default_rng(seed)
    code = construct.build(link, k_size, e_size, crc_length)
    llr = channel.quantize(channel.noise_llr(generator, (frames, e_size)))
    return code, ratemat.recover(code, llr), RNTI if link == "dl" else 0


def fork_entries(trace):
    return [entry for entry in trace if entry["fork"] is not None]


def rows(trace, frame):
    """One frame's trace, as a list of entries with that frame's rows."""
    return [{name: value[frame] if isinstance(value, np.ndarray) else value for name, value in entry.items()}
            for entry in trace]


def same_entry(first, second):
    assert first.keys() == second.keys()
    for name, value in first.items():
        if isinstance(value, np.ndarray):
            if not np.array_equal(value, second[name]):
                return False
        elif value != second[name]:
            return False
    return True


# flips = 0 and the first attempt

@pytest.mark.parametrize("early_stop", [False, True])
@pytest.mark.parametrize("leaves", ["bit", "special"])
def test_flips_zero_is_attempt_zero(leaves, early_stop):
    for link, k_size, e_size, crc_length, snr_db in (("dl", 64, 216, 24, -2.0), ("ul", 40, 70, 11, -1.0)):
        if link == "ul" and early_stop:
            continue
        code, d, mask = noisy(link, k_size, e_size, crc_length, 24, 11, snr_db)
        outcomes = Counter()
        for list_size in (1, 2, 4, 8):
            context = (link, list_size)
            plain = decoder.decode(code, d, list_size, leaves, early_stop, mask, trace=True, debug=True)
            retried = decoder.decode(code, d, list_size, leaves, early_stop, mask, trace=True, debug=True, flips=8)
            assert (plain.attempt == 0).all() and plain.attempt_traces == [plain.trace], context
            assert plain.flip_list == retried.flip_list, context

            # a frame decided by its first decode reports exactly what flips = 0 reports
            first = retried.attempt == 0
            outcomes.update(retried.attempt.clip(0, 1).tolist())
            for name in RESULT_ROWS:
                assert np.array_equal(getattr(plain, name)[first], getattr(retried, name)[first]), (name,) + context
            assert (plain.status[~first] != decoder.CRC_OK).all(), context
            assert len(retried.attempt_traces) == retried.attempt.max() + 1, context
            for entry, reference in zip(retried.attempt_traces[0], plain.trace):
                assert same_entry(entry, reference), context
            for frame in np.nonzero(first)[0]:
                for entry, reference in zip(rows(retried.trace, frame), rows(plain.trace, frame)):
                    assert same_entry(entry, reference), context
        assert outcomes[0] and outcomes[1], (link, outcomes)


def test_trace_is_the_last_attempt():
    code, d, mask = noisy("dl", 40, 108, 24, 16, 5, -3.0)
    result = decoder.decode(code, d, 4, "special", True, mask, trace=True, flips=8)
    assert len(set(result.attempt.tolist())) > 2
    for frame, attempt in enumerate(result.attempt.tolist()):
        # attempt_traces[t] holds the frames with attempt >= t, in frame order
        ran = np.nonzero(result.attempt >= attempt)[0]
        position = int(np.nonzero(ran == frame)[0][0])
        expected = rows(result.attempt_traces[attempt], position)
        for entry, reference in zip(rows(result.trace, frame), expected):
            assert same_entry(entry, reference), (frame, attempt)


def test_flips_range():
    code, d, mask = noisy("ul", 40, 70, 11, 1, 1, 0.0)
    for flips in (-1, 9):
        with pytest.raises(ValueError):
            decoder.decode(code, d, 1, flips=flips)


# candidate list

def insert_all(candidates, frames=1):
    gaps = np.full((frames, decoder.FLIP_ENTRIES), decoder.NO_GAP, dtype=np.int64)
    steps = np.zeros((frames, decoder.FLIP_ENTRIES), dtype=np.int64)
    for step, gap in enumerate(candidates):
        gaps, steps = decoder._insert(gaps, steps, np.array([gap]), step)
    count = int((gaps[0] < decoder.NO_GAP).sum())
    return list(zip(gaps[0, :count].tolist(), steps[0, :count].tolist()))


def test_list_keeps_earlier_step_first_on_equal_gaps():
    assert insert_all([5, 3, 5, 3, 5]) == [(3, 1), (3, 3), (5, 0), (5, 2), (5, 4)]
    assert insert_all([0] * 10) == [(0, step) for step in range(8)]


def test_full_list_drops_or_loses_its_last_entry():
    gaps = [10, 20, 30, 40, 50, 60, 70, 80]
    assert insert_all(gaps) == [(gap, step) for step, gap in enumerate(gaps)]
    # past entry 7, and equal to entry 7, the new candidate is dropped
    assert insert_all(gaps + [90]) == insert_all(gaps)
    assert insert_all(gaps + [80]) == insert_all(gaps)
    # below entry 7 it goes in and entry 7 falls off
    assert insert_all(gaps + [79]) == [(gap, step) for step, gap in enumerate(gaps[:7])] + [(79, 8)]
    assert insert_all(gaps + [0]) == [(0, 8)] + [(gap, step) for step, gap in enumerate(gaps[:7])]


def test_list_is_the_eight_smallest_pairs():
    generator = np.random.default_rng(4)
    for _ in range(200):
        gaps = generator.integers(0, 12, size=int(generator.integers(0, 30))).tolist()
        assert insert_all(gaps) == sorted((gap, step) for step, gap in enumerate(gaps))[:8]


def test_no_gap_records_nothing():
    assert insert_all([decoder.NO_GAP, 4, decoder.NO_GAP]) == [(4, 1)]


# gap of one fork step

def step_gap(kept_pm, alt_pm, valid):
    list_size = len(kept_pm)
    state = decoder._State(1, list_size, 1)
    state.valid = np.array([valid], dtype=bool)
    _, _, ranked = decoder._select(state, np.array([kept_pm]), np.array([alt_pm]), True)
    return int(decoder._step_gap(ranked, list_size)[0])


def test_step_gap_rules():
    # every kept child ranks first (a = L), so the best discarded child is alt[0]
    assert step_gap([0, 2, 4, 6], [9, 11, 13, 15], [True] * 4) == 9 - 6
    # a mixed split: ranks 0 to 3 are 0, 1, 2, 4 and rank 4 is kept 6
    assert step_gap([0, 2, 6, 8], [1, 4, 20, 30], [True] * 4) == 6 - 4
    # equal PMs give a gap of 0
    assert step_gap([0, 5], [5, 7], [True, True]) == 0
    # 2p <= L records nothing
    assert step_gap([0, 0, 0, 0], [3, 0, 0, 0], [True, False, False, False]) == decoder.NO_GAP
    assert step_gap([0, 2, 0, 0], [3, 5, 0, 0], [True, True, False, False]) == decoder.NO_GAP
    # three parents at L = 4: six children, rank 4 valid
    assert step_gap([10, 20, 30, 0], [15, 25, 35, 0], [True, True, True, False]) == 30 - 25
    # L = 1: alternative minus kept, unless the alternative is saturated
    assert step_gap([40], [47], [True]) == 7
    assert step_gap([1000], [1023], [True]) == decoder.NO_GAP
    assert step_gap([1023], [1023], [True]) == decoder.NO_GAP


def test_saturated_best_discarded_records_nothing():
    # rank 7 at 1,020 and ranks 8 to 15 saturated
    kept = [0, 100, 200, 300, 400, 500, 600, 1020]
    assert step_gap(kept, [1023] * 8, [True] * 8) == decoder.NO_GAP
    assert step_gap(kept, [1022] + [1023] * 7, [True] * 8) == 2


@pytest.mark.parametrize("list_size", [1, 8])
def test_saturated_children_in_a_decode(list_size):
    # full-scale random LLRs on a long repetition code drive the discarded PMs to 1,023
    code = construct.build("dl", 36, 1728, 24)
    generator = np.random.default_rng(3)
    llr = np.where(generator.random((3, 1728)) < 0.5, 31, -31).astype(np.int16)
    d = ratemat.recover(code, llr)
    flips = 8 if list_size == 1 else 1
    result = decoder.decode(code, d, list_size, "special", False, RNTI, flips=flips)
    for frame in range(len(d)):
        expected = scalar_scl.decode(code, d[frame].tolist(), list_size, "special", False, RNTI, flips)
        assert expected["saturated"], frame
        assert not {step for _, step in result.flip_list[frame]} & set(expected["saturated"]), frame
        assert result.flip_list[frame] == expected["flip_list"], frame
        assert result.attempt[frame] == expected["attempt"], frame
        assert result.status[frame] == expected["status"], frame
        assert result.pm[frame][result.valid[frame]].tolist() == expected["pm"], frame


# retry step

def brute_force_worst(kept_pm, alt_pm, valid):
    """List positions 0 to L - 1 of a retry step: the L worst valid children, ascending key."""
    list_size = len(kept_pm)
    children = [(pm, kind, position) for kind, pms in enumerate((kept_pm, alt_pm))
                for position, pm in enumerate(pms) if valid[position]]
    chosen = sorted(children)[-list_size:] if len(children) > list_size else sorted(children)
    best = chosen[0][0]
    return [(pm - best, kind, position) for pm, kind, position in chosen]


def retry_select(kept_pm, alt_pm, valid):
    list_size = len(kept_pm)
    state = decoder._State(1, list_size, 1)
    state.valid = np.array([valid], dtype=bool)
    parent, kind, _ = decoder._select(state, np.array([kept_pm]), np.array([alt_pm]), True, np.array([True]))
    count = int(state.valid[0].sum())
    assert state.valid[0, :count].all() and not state.valid[0, count:].any()
    return [(int(state.pm[0, i]), int(kind[0, i]), int(parent[0, i])) for i in range(count)]


def test_retry_select_with_missing_parents():
    # three parents at L = 4: the worst four of six are 25, 30, 35 and 20, none of them invalid
    assert retry_select([10, 20, 30, 0], [15, 25, 35, 0], [True, True, True, False]) == \
        [(0, 0, 1), (5, 1, 1), (10, 0, 2), (15, 1, 2)]
    # L = 1: the alternative child with PM 0
    assert retry_select([12], [30], [True]) == [(0, 1, 0)]


@pytest.mark.parametrize("list_size", [1, 2, 4, 8])
def test_retry_select_keeps_the_worst_valid_children(list_size):
    generator = np.random.default_rng(list_size)
    for _ in range(300):
        kept = generator.integers(0, 40, size=list_size)
        alt = np.minimum(kept + generator.integers(0, 40, size=list_size), decoder.PM_MAX)
        if generator.random() < 0.2:
            kept = np.minimum(kept + 1000, decoder.PM_MAX)
            alt = np.full(list_size, decoder.PM_MAX)
        valid = [True] + (generator.random(list_size - 1) < 0.7).tolist()
        kept_list = [int(value) if ok else 0 for value, ok in zip(kept, valid)]
        alt_list = [int(value) if ok else 0 for value, ok in zip(alt, valid)]
        assert retry_select(kept_list, alt_list, valid) == brute_force_worst(kept_list, alt_list, valid)


class SelectLog:
    """Records every retry-step selection of the decoder, with its inputs and survivors."""

    def __init__(self, monkeypatch):
        self.calls = []
        original = decoder._select

        def logged(state, kept_pm, alt_pm, debug, worst=None):
            valid = state.valid.copy()
            parent, kind, ranked = original(state, kept_pm, alt_pm, debug, worst)
            if worst is not None and worst.any():
                self.calls.append((valid, kept_pm.copy(), alt_pm.copy(), worst.copy(), parent, kind, state.pm.copy(),
                                   state.valid.copy()))
            return parent, kind, ranked

        monkeypatch.setattr(decoder, "_select", logged)

    def check(self):
        for valid, kept_pm, alt_pm, worst, parent, kind, pm, survivors in self.calls:
            for frame in np.nonzero(worst)[0]:
                assert 2 * valid[frame].sum() > len(valid[frame])
                expected = brute_force_worst(kept_pm[frame].tolist(), alt_pm[frame].tolist(), valid[frame].tolist())
                got = [(int(pm[frame, i]), int(kind[frame, i]), int(parent[frame, i])) for i in range(len(expected))]
                assert survivors[frame].all() and got == expected
        return len(self.calls)


@pytest.mark.parametrize("list_size", [1, 2, 4, 8])
def test_retry_steps_in_decodes(list_size, monkeypatch):
    log = SelectLog(monkeypatch)
    classes = Counter()
    outcomes = Counter()
    for link, k_size, e_size, crc_length, snr_db, early_stop, leaves in (
            ("dl", 64, 216, 24, -2.5, True, "special"), ("dl", 140, 240, 24, 2.0, False, "special"),
            ("ul", 120, 400, 11, -4.0, False, "special"), ("ul", 18, 60, 6, 0.0, False, "special"),
            ("dl", 40, 108, 24, -1.0, False, "bit")):
        # a lower SNR at L = 1 keeps some retries passing and some failing
        code, d, mask = noisy(link, k_size, e_size, crc_length, 32, k_size, snr_db + (1.5 if list_size == 1 else 0.0))
        result = decoder.decode(code, d, list_size, leaves, early_stop, mask, trace=True, debug=True, flips=8)
        outcomes.update(zip(result.attempt.clip(0, 1).tolist(), result.status.tolist()))
        first = fork_entries(result.attempt_traces[0])
        for attempt in range(1, len(result.attempt_traces)):
            ran = np.nonzero(result.attempt >= attempt)[0]
            forks = fork_entries(result.attempt_traces[attempt])
            assert len(forks) == len(first)
            for position, frame in enumerate(ran):
                retry_step = result.flip_list[frame][attempt - 1][1]
                classes[forks[retry_step]["class"], forks[retry_step]["fork"]] += 1

                # the same decode up to the retry step, and another one there
                for step in range(retry_step):
                    for name in ("parent", "kind", "pm", "valid"):
                        assert np.array_equal(forks[step][name][position], first[step][name][frame])
                changed = forks[retry_step]
                assert not (np.array_equal(changed["parent"][position], first[retry_step]["parent"][frame])
                            and np.array_equal(changed["kind"][position], first[retry_step]["kind"][frame]))
                assert changed["valid"][position].all() and changed["pm"][position][0] == 0
                if list_size == 1:
                    assert changed["kind"][position][0] == 1
    assert outcomes[1, decoder.CRC_OK] and outcomes[1, decoder.CRC_FAIL] + outcomes[1, decoder.EARLY_TERMINATED], \
        outcomes
    assert log.check()
    # retry steps land in every kind of forking leaf, on both steps of SPC and R1 leaves
    expected = {(construct.BIT, 0), (construct.REP, 0), (construct.SPC, 0), (construct.SPC, 1), (construct.R1, 0),
                (construct.R1, 1)}
    assert expected <= set(classes), classes


# verdicts and limits

@pytest.mark.parametrize("list_size", [4, 8])
def test_r1_root_has_no_candidates(list_size):
    # the whole N = 32 tree is one R1 leaf, whose two fork steps keep every child at L >= 4
    code, d, mask = noise_only("ul", 32, 32, 11, 8, 2)
    assert code.schedule("special") == [(construct.R1, 0, 32)]
    plain = decoder.decode(code, d, list_size, "special", False, mask)
    retried = decoder.decode(code, d, list_size, "special", False, mask, flips=8)
    assert (plain.status == decoder.CRC_FAIL).any()
    assert retried.flip_list == [[] for _ in range(len(d))]
    assert (retried.attempt == 0).all()
    for name in RESULT_ROWS:
        assert np.array_equal(getattr(plain, name), getattr(retried, name)), name


@pytest.mark.parametrize("link,k_size,e_size,crc_length,list_size,entries", [
    ("ul", 32, 32, 11, 1, 2), ("ul", 32, 32, 11, 2, 1), ("ul", 31, 32, 11, 2, 1), ("ul", 31, 32, 11, 1, 2)])
def test_fewer_candidates_than_flips(link, k_size, e_size, crc_length, list_size, entries):
    code, d, mask = noise_only(link, k_size, e_size, crc_length, 16, 3)
    result = decoder.decode(code, d, list_size, "special", False, mask, flips=8)
    counts = Counter(len(candidates) for candidates in result.flip_list)
    assert set(counts) <= {entries, entries - 1} and counts[entries]
    failing = result.status != decoder.CRC_OK
    assert failing.any()
    for frame in np.nonzero(failing)[0]:
        # the job runs out of candidates before it runs out of flips
        assert result.attempt[frame] == len(result.flip_list[frame])
    for frame in range(len(d)):
        expected = scalar_scl.decode(code, d[frame].tolist(), list_size, "special", False, mask, 8)
        assert (result.attempt[frame], result.status[frame]) == (expected["attempt"], expected["status"])


def test_flips_limit_the_retries():
    code, d, mask = noise_only("dl", 40, 108, 24, 6, 8)
    for flips in range(9):
        result = decoder.decode(code, d, 2, "special", False, mask, flips=flips)
        assert all(len(candidates) == 8 for candidates in result.flip_list)
        assert (result.status == decoder.CRC_FAIL).all()
        assert (result.attempt == flips).all(), flips


def test_early_termination_is_a_failure():
    code, d, mask = noisy("dl", 64, 216, 24, 48, 9, -2.5)
    plain = decoder.decode(code, d, 8, "special", True, mask, trace=True)
    retried = decoder.decode(code, d, 8, "special", True, mask, flips=8)
    terminated = plain.status == decoder.EARLY_TERMINATED
    assert terminated.any() and not (plain.status == decoder.CRC_FAIL).any()
    assert (retried.attempt[terminated] > 0).all() and (retried.attempt[~terminated] == 0).all()
    assert (retried.status[retried.attempt > 0] == decoder.CRC_OK).any()

    # a stopped attempt 0 records nothing past the leaf that stopped it
    forks = fork_entries(plain.trace)
    for frame in np.nonzero(terminated)[0]:
        last = max(step for step, entry in enumerate(forks) if entry["first"] <= plain.stop_bit[frame])
        assert all(step <= last for _, step in retried.flip_list[frame])
