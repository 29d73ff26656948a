import numpy as np
import pytest

from lmt_model import channel, construct, decoder, encode, job, ratemat, retry_cases, search

RNTI = 0x4A21
K_SIZE = 64


def coded(payload, e_size, rnti=RNTI):
    bits, _ = encode.dci_encode(payload[None, :], rnti, e_size)
    return channel.ideal_llr(bits[0])


def packet_with(spans, length):
    """Noise-free LLRs for each (offset, E, payload); zeros elsewhere."""
    llr = np.zeros(length, np.int16)
    for offset, e_size, payload, rnti in spans:
        llr[offset : offset + e_size] = coded(payload, e_size, rnti)
    return llr


def payloads(count, seed=1):
    generator = np.random.default_rng(seed)
    return channel.random_payloads(generator, count, K_SIZE - 24)


def test_dispatch_order_ties_by_index():
    cands = [search.Candidate(216, 0), search.Candidate(108, 108), search.Candidate(108, 0), search.Candidate(216, 216)]
    descriptor = search.SearchDescriptor(tag=1, rnti=RNTI, k_size=K_SIZE, candidates=cands)
    assert descriptor.dispatch_order() == [2, 0, 1, 3]


def test_hits_in_dispatch_order_with_duplicates():
    data = payloads(3)
    # candidates 0 and 2 share one span and so decode to the same DCI
    cands = [search.Candidate(432, 432), search.Candidate(216, 0), search.Candidate(432, 432), search.Candidate(108, 216)]
    llr = packet_with([(432, 432, data[0], RNTI), (0, 216, data[1], RNTI), (216, 108, data[2], RNTI)], 864)
    descriptor = search.SearchDescriptor(tag=7, rnti=RNTI, k_size=K_SIZE, candidates=cands,
                                         config=search.Config(list_size=8, early_stop=True))
    records = search.run(descriptor, llr, features=search.Features(), leaves="special", debug=True)
    hits, summary = records[:-1], records[-1]
    assert [hit.candidate for hit in hits] == [1, 3, 0, 2]
    assert np.array_equal(hits[0].payload, data[1]) and np.array_equal(hits[2].payload, data[0])
    assert [hit.dup for hit in hits] == [False, False, False, True]
    assert hits[3].dup_candidate == 0
    assert (summary.candidates, summary.decoded, summary.hits, summary.duplicates) == (4, 4, 4, 1)
    assert (summary.invalid, summary.span_errors, summary.early_terminated) == (0, 0, 0)


def test_current_features_check_duplicates():
    data = payloads(1)
    cands = [search.Candidate(216, 0), search.Candidate(216, 0)]
    llr = packet_with([(0, 216, data[0], RNTI)], 216)
    descriptor = search.SearchDescriptor(tag=2, rnti=RNTI, k_size=K_SIZE, candidates=cands)
    records = search.run(descriptor, llr)
    assert [record.dup for record in records[:-1]] == [False, True]
    assert records[-1].hits == 2 and records[-1].duplicates == 1


def test_dup_table_holds_eight_hits():
    data = payloads(1)
    cands = [search.Candidate(108, 0)] * 10
    llr = packet_with([(0, 108, data[0], RNTI)], 112)
    descriptor = search.SearchDescriptor(tag=3, rnti=RNTI, k_size=K_SIZE, candidates=cands)
    records = search.run(descriptor, llr, features=search.Features())
    hits = records[:-1]
    assert [hit.dup for hit in hits] == [False] + [True] * 7 + [False, False]
    assert [hit.dup_unchecked for hit in hits] == [False] * 8 + [True, True]
    assert records[-1].duplicates == 7


def test_summary_counts_errors():
    data = payloads(2)
    cands = [
        search.Candidate(216, 0),        # hit
        search.Candidate(60, 300),       # E < K: invalid
        search.Candidate(216, 8000),     # past the buffer: invalid
        search.Candidate(432, 216),      # past the packet: span error
        search.Candidate(216, 216),      # other RNTI: CRC fail, no hit
    ]
    llr = packet_with([(0, 216, data[0], RNTI), (216, 216, data[1], 0x1111)], 512)
    descriptor = search.SearchDescriptor(tag=4, rnti=RNTI, k_size=K_SIZE, candidates=cands)
    decodes = []
    records = search.run(descriptor, llr, decodes=decodes)
    summary = records[-1]
    assert [index for index, _ in decodes] == [0, 4]
    assert [hit.candidate for hit in records[:-1]] == [0]
    assert (summary.candidates, summary.decoded, summary.hits) == (5, 2, 1)
    assert (summary.invalid, summary.span_errors, summary.early_terminated) == (2, 1, 0)
    assert not summary.overflow and not summary.header_invalid


def test_early_termination_and_gap_filter():
    data = payloads(2)
    cands = [search.Candidate(216, 0), search.Candidate(216, 216)]
    llr = packet_with([(0, 216, data[0], RNTI), (216, 216, data[1], 0x1111)], 432)
    strict = search.Config(list_size=8, early_stop=True, pm_gap_min=1023)
    descriptor = search.SearchDescriptor(tag=5, rnti=RNTI, k_size=K_SIZE, candidates=cands, config=strict)
    records = search.run(descriptor, llr, features=search.Features(), leaves="special")
    summary = records[-1]
    assert summary.early_terminated == 1 and summary.decoded == 2
    gap = search.run(descriptor, llr, features=search.Features(), leaves="bit")
    assert all(hit.pm_gap >= 1023 for hit in gap[:-1])


def mix_candidates():
    """The 36-candidate search mix, each aggregation level placed from 0 as in one CORESET."""
    candidates = []
    for level, count in ((1, 8), (2, 10), (4, 10), (8, 6), (16, 2)):
        candidates += [search.Candidate(108 * level, slot * 108 * level) for slot in range(count)]
    return candidates


def test_noise_only_search_mix_has_no_hit():
    # The false-alarm rate of CA-SCL is about L x 2^-24 a candidate, so this seed should give no hit
    # (one in about 58,000 searches would).
    cands = mix_candidates()
    generator = np.random.default_rng(36)
    length = max(cand.llr_offset + cand.e_size for cand in cands)
    llr = channel.quantize(channel.noise_llr(generator, length))
    config = search.Config(list_size=8, early_stop=True, pm_gap_min=0)
    descriptor = search.SearchDescriptor(tag=8, rnti=RNTI, k_size=K_SIZE, candidates=cands, config=config)
    summary = search.run(descriptor, llr, features=search.Features())[-1]
    assert (summary.decoded, summary.hits, summary.early_terminated) == (36, 0, 36)

    # every candidate stops well before its last information bit on average
    info_fraction = []
    for e_size in sorted({cand.e_size for cand in cands}):
        code = job.code_for("dl", K_SIZE, e_size, search.CRC_LENGTH)
        spans = [llr[cand.llr_offset : cand.llr_offset + e_size] for cand in cands if cand.e_size == e_size]
        result = decoder.decode(code, ratemat.recover(code, np.array(spans)), 8, "bit", early_stop=True,
                                mask=RNTI)
        assert (result.status == decoder.EARLY_TERMINATED).all()
        decided = np.cumsum(~code.frozen)
        info_fraction += (decided[result.stop_bit] / K_SIZE).tolist()
    assert np.mean(info_fraction) < 0.8, np.mean(info_fraction)


def test_header_overflow_and_missing():
    cands = [search.Candidate(108, 0)]
    bad = search.SearchDescriptor(tag=6, rnti=RNTI, k_size=35, candidates=cands)
    records = search.run(bad, np.zeros(8 * 1025, np.int16))
    assert len(records) == 1 and records[0].header_invalid and records[0].overflow and records[0].decoded == 0
    good = search.SearchDescriptor(tag=6, rnti=RNTI, k_size=K_SIZE, candidates=[search.Candidate(108, 8084)])
    records = search.run(good, np.zeros(8 * 1100, np.int16))
    assert records[-1].overflow and records[-1].decoded == 1 and records[-1].span_errors == 0
    records = search.run(good, np.zeros(8191, np.int16))
    assert not records[-1].overflow and records[-1].span_errors == 1
    missing = search.run(good, None)
    assert len(missing) == 1 and missing[0].missing and missing[0].decoded == 0
    zero = search.SearchDescriptor(tag=6, rnti=RNTI, k_size=K_SIZE, candidates=[])
    assert search.run(zero, np.zeros(8, np.int16))[0].header_invalid


def test_record_words():
    payload = np.zeros(40, np.uint8)
    payload[[0, 31, 32, 39]] = 1
    hit = search.HitRecord(tag=0xA5, candidate=17, k_size=64, pm_gap=37, payload=payload,
                           dup=True, dup_candidate=3, cycles=611)
    words = hit.to_words()
    assert words[0] == (1 << 31) | (1 << 29) | (0xA5 << 16) | (3 << 8) | 17
    assert words[1] == 64 | (37 << 16) and words[2] == 611
    assert words[3] == 0x80000001 and words[4] == 0x81 and words[5:] == [0, 0, 0]
    summary = search.SummaryRecord(tag=1, candidates=36, hits=2, invalid=1, span_errors=3, decoded=32,
                                   early_terminated=30, duplicates=1, overflow=True)
    words = summary.to_words()
    assert words[0] == 0xC0010004 and words[1] == 36 | (2 << 8) | (1 << 16) | (3 << 24)
    assert words[3] == 32 | (30 << 8) | (1 << 16) and len(words) == 8
    assert search.Config.from_word(search.Config(8, True, 24).to_word()) == search.Config(8, True, 24)


def test_packet_beats_to_llrs():
    beats = [0x0102_0304_05FF_E0_20, 0x7F80_0000_0000_0001]
    llr = search.packet_to_llrs(beats)
    assert llr[:8].tolist() == [0x20, -32, -1, 5, 4, 3, 2, 1]
    assert llr[8:].tolist() == [1, 0, 0, 0, 0, 0, -128, 127]


def test_config_and_hit_record_carry_retries():
    config = search.Config(list_size=4, early_stop=True, pm_gap_min=24, flips=8)
    assert config.to_word() == 2 | (1 << 4) | (8 << 8) | (24 << 16)
    assert search.Config.from_word(config.to_word()) == config
    assert search.Config.from_word(0xF00).flips == 15 and search.Config().flips == 0
    hit = search.HitRecord(tag=1, candidate=2, k_size=64, pm_gap=1023, payload=np.zeros(40, np.uint8), attempt=7)
    assert hit.to_words()[1] == 64 | (1023 << 16) | (7 << 28)


@pytest.mark.parametrize("flips", [9, 15])
def test_flips_past_eight_make_the_header_invalid(flips):
    data = payloads(1)
    llr = packet_with([(0, 216, data[0], RNTI)], 216)
    descriptor = search.SearchDescriptor(tag=9, rnti=RNTI, k_size=K_SIZE, candidates=[search.Candidate(216, 0)],
                                         config=search.Config(list_size=8, flips=flips))
    decodes = []
    records = search.run(descriptor, llr, decodes=decodes)
    assert len(records) == 1 and records[0].header_invalid and records[0].decoded == 0 and not decodes
    missing = search.run(descriptor, None)
    assert len(missing) == 1 and missing[0].header_invalid and missing[0].missing
    descriptor.config.flips = 8
    assert search.run(descriptor, llr)[-1].hits == 1


def test_retried_candidates():
    # a candidate that passes only at its first retry, one that never passes, and a clean one
    first = retry_cases.find("dl", K_SIZE, 216, 24, 8, True, 8, retry_cases.FIRST_RETRY, -1.0, correct=True)
    never = retry_cases.find("dl", K_SIZE, 216, 24, 8, True, 8, retry_cases.NEVER, -1.0)
    data = payloads(1)
    llr = np.concatenate([first.llr, never.llr, coded(data[0], 216)])
    cands = [search.Candidate(216, 0), search.Candidate(216, 216), search.Candidate(216, 432)]
    results = {}
    for flips in (0, 1, 8):
        descriptor = search.SearchDescriptor(tag=10, rnti=RNTI, k_size=K_SIZE, candidates=cands,
                                             config=search.Config(list_size=8, early_stop=True, flips=flips))
        decodes = []
        results[flips] = (search.run(descriptor, llr, leaves="special", decodes=decodes), decodes)

    records, decodes = results[0]
    assert [hit.candidate for hit in records[:-1]] == [2] and records[-1].early_terminated == 2
    assert [result.attempt for _, result in decodes] == [0, 0, 0]
    for flips in (1, 8):
        records, decodes = results[flips]
        hits, summary = records[:-1], records[-1]
        assert [hit.candidate for hit in hits] == [0, 2]
        assert np.array_equal(hits[0].payload, first.payload)
        assert [hit.attempt for hit in hits] == [1, 0]
        assert hits[0].to_words()[1] >> 28 == 1
        assert (summary.decoded, summary.hits, summary.early_terminated) == (3, 2, 1)
        assert [result.attempt for _, result in decodes] == [1, min(flips, len(never.result.decode.flip_list[0])), 0]


def test_gap_below_the_minimum_is_not_retried():
    # a CRC match at attempt 0 with a small PM gap: no hit, and no retry either
    generator = np.random.default_rng(12)
    for draw in range(400):
        data = payloads(1, seed=draw)
        bits, _ = encode.dci_encode(data, RNTI, 216)
        llr = channel.quantize(channel.awgn_llr(generator, bits[0], 0.0))
        plain = job.run("dl", K_SIZE, 216, 24, llr, list_size=8, mask=RNTI, leaves="special")
        if plain.status == decoder.CRC_OK and plain.pm_gap < 1023:
            break
    else:
        pytest.fail("no CRC match with another valid path")
    config = search.Config(list_size=8, pm_gap_min=plain.pm_gap + 1, flips=8)
    descriptor = search.SearchDescriptor(tag=11, rnti=RNTI, k_size=K_SIZE, candidates=[search.Candidate(216, 0)],
                                         config=config)
    decodes = []
    records = search.run(descriptor, llr, leaves="special", decodes=decodes)
    assert records[-1].hits == 0 and records[-1].decoded == 1
    assert decodes[0][1].attempt == 0 and decodes[0][1].status == decoder.CRC_OK
