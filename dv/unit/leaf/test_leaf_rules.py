"""The leaf rules that the unit testbench expects, replayed against every fork step of the model."""

import sys
from pathlib import Path

import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "model"))

from leaf_rules import CLASS_NAMES, PM_MAX, bits_word, leaf_step, reduce_leaf  # noqa: E402
from lmt_model import channel, construct, decoder, encode, ratemat  # noqa: E402

# (link, K, E, CRC length, SNR in dB): codes with every special class, near their decoding threshold
CODES = [
    ("ul", 120, 1600, 11, -4.0),
    ("ul", 370, 1060, 11, 1.0),
    ("ul", 512, 1060, 11, 2.0),
    ("dl", 64, 432, 24, -1.0),
    ("dl", 140, 240, 24, 2.0),
    ("ul", 25, 32, 6, 1.0),
]


def fork_steps(monkeypatch, code, llr, list_size):
    """Parent PMs, leaf LLRs, both words and both child PMs of every fork step of the model."""
    steps = []
    select = decoder._select
    reorder = decoder._State.reorder

    def capture_select(state, kept_pm, alt_pm, debug, *worst):
        steps.append({"pm": state.pm.copy(), "valid": state.valid.copy(),
                      "kept_pm": np.array(kept_pm), "alt_pm": np.array(alt_pm)})
        return select(state, kept_pm, alt_pm, debug, *worst)

    def capture_reorder(state, parent, stage, extra):
        if len(extra) == 5 and steps and "alpha" not in steps[-1]:
            kept_word, alt_word, alpha, _, _ = extra
            steps[-1].update(kept_word=np.array(kept_word), alt_word=np.array(alt_word), alpha=np.array(alpha))
        return reorder(state, parent, stage, extra)

    monkeypatch.setattr(decoder, "_select", capture_select)
    monkeypatch.setattr(decoder._State, "reorder", capture_reorder)
    result = decoder.decode(code, llr, list_size, "special", trace=True)
    forks = [entry for entry in result.trace if entry["fork"] is not None]
    assert len(forks) == len(steps)
    return list(zip(forks, steps))


@pytest.mark.parametrize("link,k_size,e_size,crc_length,snr_db", CODES)
def test_rules_match_model(monkeypatch, link, k_size, e_size, crc_length, snr_db):
    generator = np.random.default_rng(k_size * 7 + e_size)
    code = construct.build(link, k_size, e_size, crc_length)
    frames = 12
    payload = channel.random_payloads(generator, frames, code.a_size)
    if link == "dl":
        bits, _ = encode.dci_encode(payload, 0x4A21, e_size)
    else:
        bits, _ = encode.uci_encode(payload, e_size, crc_length, False)
    llr = ratemat.recover(code, channel.quantize(channel.awgn_llr(generator, bits, snr_db)))

    seen = set()
    for fork, step in fork_steps(monkeypatch, code, llr, 8):
        cls, size, number = CLASS_NAMES.index(fork["class"]), fork["size"], fork["fork"]
        for frame in range(frames):
            for position in range(8):
                if not step["valid"][frame, position]:
                    continue
                alpha = [int(value) for value in step["alpha"][frame, position]]
                word = bits_word(step["kept_word"][frame, position])
                want = leaf_step(cls, size, number, reduce_leaf(alpha), word)
                where = f"{CLASS_NAMES[cls]} leaf of {size} at bit {fork['first']}, step {number}, " \
                        f"frame {frame}, position {position}"
                pm = int(step["pm"][frame, position])
                assert want["kept_word"] == word, where
                assert want["alt_word"] == bits_word(step["alt_word"][frame, position]), where
                assert min(PM_MAX, pm + want["kept_add"]) == step["kept_pm"][frame, position], where
                assert min(PM_MAX, pm + want["alt_add"]) == step["alt_pm"][frame, position], where
                seen.add((cls, number))
    assert seen, "no fork step replayed"
