import numpy as np
import pytest
from py3gpp.helper import generate_5g_ranking

from lmt_model import construct, crc, encode, tables


def sweep():
    cases = []
    for e_size in list(range(18, 36, 3)) + list(range(36, 600, 11)) + [108, 216, 432, 864, 1728, 240, 1600, 1060, 8192]:
        for k_size in (12, 18, 20, 25, 36, 40, 64, 80, 100, 120, 140, 164, 200, 370, 512, 1023):
            if k_size <= e_size:
                cases.append((k_size, e_size))
    return cases


def test_reliability_table_matches_ranking():
    for n_size in (32, 64, 128, 256, 512, 1024):
        ordered, _ = generate_5g_ranking(0, n_size, sort=False)
        assert np.array_equal(tables.reliability_order(n_size), ordered)


@pytest.mark.parametrize("link", ["dl", "ul"])
def test_frozen_sets_follow_38212_text(link):
    seen_lengths = set()
    seen_modes = set()
    for k_size, e_size in sweep():
        if link == "dl" and not 36 <= k_size <= 164:
            continue
        if link == "ul" and not 18 <= k_size <= 1023:
            continue
        n_size = encode.mother_length(k_size, e_size, encode.N_MAX_LOG[link])
        if n_size < k_size:
            continue
        code = construct.build(link, k_size, e_size, 24 if link == "dl" else 11)
        assert code.n_size == n_size, (k_size, e_size)
        expected = encode.frozen_set(k_size, e_size, n_size)
        assert np.array_equal(np.nonzero(code.frozen)[0], expected), (k_size, e_size)
        seen_lengths.add(n_size)
        seen_modes.add(code.mode)
    assert seen_modes == {construct.PUNCTURING, construct.SHORTENING, construct.REPETITION}
    expected_lengths = {64, 128, 256, 512} if link == "dl" else {32, 64, 128, 256, 512, 1024}
    assert seen_lengths == expected_lengths


def test_puncturing_prefix_k80_e216():
    code = construct.build("dl", 80, 216)
    assert code.n_size == 256 and code.mode == construct.PUNCTURING
    assert code.forced[:84].all()
    assert code.frozen[:84].all()
    assert 83 in encode.frozen_set(80, 216, 256)


def test_unpunctured_info_set_is_plain_ranking():
    for k_size, n_size in ((64, 512), (120, 1024), (40, 64)):
        code = construct.build("dl" if n_size <= 512 else "ul", k_size, n_size + 100, 24 if n_size <= 512 else 11)
        if code.n_size != n_size:
            continue
        _, info = generate_5g_ranking(k_size, n_size)
        assert np.array_equal(code.info_positions, info)


def test_payload_map_and_columns_follow_encoder():
    generator = np.random.default_rng(3)
    for link, k_size, e_size, crc_length in (("dl", 64, 432, 24), ("dl", 140, 240, 24), ("ul", 120, 1600, 11),
                                            ("ul", 18, 60, 6)):
        code = construct.build(link, k_size, e_size, crc_length)
        payload = generator.integers(0, 2, (4, code.a_size)).astype(np.uint8)
        if link == "dl":
            _, u = encode.dci_encode(payload, 0x1234, e_size)
            mask = 0x1234
        else:
            _, u = encode.uci_encode(payload, e_size, crc_length)
            mask = 0
        assert np.array_equal(u[:, code.payload_map], payload)
        bits = u[:, code.info_positions]
        syndrome = np.full(4, code.init_syndrome)
        for rank in range(k_size):
            syndrome ^= np.where(bits[:, rank] == 1, code.columns[rank], 0)
        assert (syndrome == mask).all()


@pytest.mark.parametrize("link,k_size,e_size,crc_length", [("dl", 64, 432, 24), ("ul", 120, 1600, 11),
                                                           ("ul", 18, 60, 6)])
def test_check_positions(link, k_size, e_size, crc_length):
    code = construct.build(link, k_size, e_size, crc_length)
    for m, position in enumerate(code.check_position):
        bit = 1 << (crc_length - 1 - m)
        assert code.columns[position] & bit
        assert not any(column & bit for column in code.columns[position + 1 :])
        assert code.final_mask[position] & bit
    assert np.bitwise_or.reduce(code.final_mask) == (1 << crc_length) - 1


def test_uplink_columns():
    for k_size, e_size, crc_length in ((120, 1600, 11), (18, 60, 6)):
        code = construct.build("ul", k_size, e_size, crc_length)
        assert code.init_syndrome == 0
        assert code.columns.tolist() == crc.inverse_columns(k_size, crc_length)
    assert construct.build("ul", 18, 60, 6).columns[:3].tolist() == [0x01, 0x30, 0x18]


@pytest.mark.parametrize("k_size,e_size", [(64, 432), (140, 240), (36, 1728), (164, 180)])
def test_leaf_schedule_rules(k_size, e_size):
    code = construct.build("dl", k_size, e_size)
    for leaves in ("bit", "special"):
        schedule = code.schedule(leaves)
        position = 0
        for cls, first, size in schedule:
            assert first == position and first % size == 0
            node = code.frozen[first : first + size]
            if leaves == "bit":
                assert size == 1
            if cls == construct.R0:
                assert node.all()
            elif cls == construct.R1:
                assert not node.any() and 2 <= size <= 32
            elif cls == construct.REP:
                assert node[:-1].all() and not node[-1] and 2 <= size <= 32
            elif cls == construct.SPC:
                assert node[0] and not node[1:].any() and 4 <= size <= 32
            else:
                assert cls == construct.BIT and size == 1 and not node[0]
            position += size
        assert position == code.n_size
