"""BLER of the fixed-point model against floating-point CA-SCL, both at L = 8.

Run as a script (python3 dv/model/lmt_model/bler.py) or through make bler.
The SNR is Es/N0 per QPSK symbol on AWGN. Both decoders see the same noise.
The script with --retry reports instead the gain of the bit-flip retry at
L = 1 and L = 8 and the false-alarm rate of the downlink search mix.
"""

import argparse
import sys
from pathlib import Path

import numpy as np
from scipy import stats

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from lmt_model import channel, construct, decoder, encode, float_scl, ratemat  # noqa: E402

TARGET_BLER = 1e-2
LOSS_LIMIT_DB = 0.3
LIST_SIZE = 8
RNTI = 0x4A21
CHUNK = 1000
STEP_DB = 0.25
RETRY_FLIPS = 8
RETRY_LIST_SIZES = (1, 8)

# the 36-candidate search mix at K = 64: (E, candidates) per aggregation level
SEARCH_MIX = [(108, 8), (216, 10), (432, 10), (864, 6), (1728, 2)]
SEARCH_MIX_K = 64

# (name, link, K, E, CRC length, ilv, starting Es/N0 in dB)
POINTS = [
    ("K=64 E=432 puncturing", "dl", 64, 432, 24, False, -4.5),
    ("K=140 E=240 shortening", "dl", 140, 240, 24, False, 2.5),
    ("K=120 E=1600 repetition", "ul", 120, 1600, 11, True, -7.5),
]


def float_recover(code, llr, ilv):
    """Rate recovery in floating point: sums, 0 for punctured, a large LLR for shortened."""
    if ilv:
        received = np.empty_like(llr)
        received[:, encode.coded_bit_interleaver(code.e_size)] = llr
    else:
        received = llr
    frames = llr.shape[0]
    d = np.zeros((frames, code.n_size))
    jmap = code.jmap
    if code.mode == construct.REPETITION:
        for start in range(0, code.e_size, code.n_size):
            chunk = received[:, start : start + code.n_size]
            d[:, jmap[: chunk.shape[1]]] += chunk
    elif code.mode == construct.PUNCTURING:
        d[:, jmap[code.n_size - code.e_size :]] = received
    else:
        d[:, jmap[: code.e_size]] = received
        d[:, jmap[code.e_size :]] = 1e3
    return d


def simulate(point, snr_db, frames, seed, scale, leaves="special"):
    """Block errors of the fixed-point and the float decoder at one SNR."""
    name, link, k_size, e_size, crc_length, ilv, _ = point
    code = construct.build(link, k_size, e_size, crc_length)
    mask = RNTI if link == "dl" else 0
    generator = np.random.default_rng([seed, int(round(snr_db * 100)) & 0xFFFF, k_size, e_size])
    errors_fixed = 0
    errors_float = 0
    for start in range(0, frames, CHUNK):
        count = min(CHUNK, frames - start)
        payload = channel.random_payloads(generator, count, code.a_size)
        if link == "dl":
            bits, _ = encode.dci_encode(payload, RNTI, e_size)
        else:
            bits, _ = encode.uci_encode(payload, e_size, crc_length, ilv)
        llr = channel.awgn_llr(generator, bits, snr_db)

        fixed = decoder.decode(code, ratemat.recover(code, channel.quantize(llr, scale), ilv), LIST_SIZE,
                               leaves, early_stop=False, mask=mask)
        bad = (fixed.status != decoder.CRC_OK) | (fixed.payload != payload).any(axis=1)
        errors_fixed += int(bad.sum())

        decoded, ok = float_scl.decode(code, float_recover(code, llr, ilv), LIST_SIZE, mask)
        errors_float += int((~ok | (decoded != payload).any(axis=1)).sum())
    return errors_fixed / frames, errors_float / frames


def crossing(curve, frames):
    """SNR where log BLER crosses the target, by linear interpolation."""
    floor = 0.5 / frames
    ordered = sorted(curve.items())
    for (snr_low, bler_low), (snr_high, bler_high) in zip(ordered, ordered[1:]):
        if bler_low >= TARGET_BLER > bler_high:
            low = np.log10(max(bler_low, floor))
            high = np.log10(max(bler_high, floor))
            return snr_low + (np.log10(TARGET_BLER) - low) / (high - low) * (snr_high - snr_low)
    return None


def measure(point, frames, seed, scale, leaves="special", log=print):
    curves = ({}, {})
    snr = point[-1]
    lowest = highest = snr
    for _ in range(40):
        fixed, floating = simulate(point, snr, frames, seed, scale, leaves)
        curves[0][snr], curves[1][snr] = fixed, floating
        log(f"  {point[0]}: Es/N0 {snr:+.2f} dB  BLER fixed {fixed:.4f}  float {floating:.4f}")
        if all(crossing(curve, frames) is not None for curve in curves):
            break
        if max(fixed, floating) >= TARGET_BLER and min(curves[0][highest], curves[1][highest]) >= TARGET_BLER:
            highest += STEP_DB
            snr = highest
        elif min(curves[0][lowest], curves[1][lowest]) < TARGET_BLER:
            lowest -= STEP_DB
            snr = lowest
        else:
            highest += STEP_DB
            snr = highest
    return crossing(curves[0], frames), crossing(curves[1], frames), curves


def run(frames=10000, seed=1, scale=channel.DEFAULT_SCALE, leaves="special", points=POINTS, log=print):
    """Loss of every point in dB; None where a crossing was not found."""
    losses = {}
    log(f"{frames} frames a point, L = {LIST_SIZE}, {leaves} leaves, LLR scale {scale}, target BLER {TARGET_BLER}")
    for point in points:
        snr_fixed, snr_float, _ = measure(point, frames, seed, scale, leaves, log)
        loss = None if snr_fixed is None or snr_float is None else snr_fixed - snr_float
        losses[point[0]] = loss
        if loss is None:
            log(f"{point[0]}: no crossing found")
        else:
            log(f"{point[0]}: fixed {snr_fixed:+.2f} dB, float {snr_float:+.2f} dB, loss {loss:+.2f} dB")
    return losses


def transmit(point, snr_db, frames, generator):
    """The code, payloads and float channel LLRs of one chunk of frames."""
    _, link, k_size, e_size, crc_length, ilv, _ = point
    code = construct.build(link, k_size, e_size, crc_length)
    payload = channel.random_payloads(generator, frames, code.a_size)
    if link == "dl":
        bits, _ = encode.dci_encode(payload, RNTI, e_size)
    else:
        bits, _ = encode.uci_encode(payload, e_size, crc_length, ilv)
    return code, payload, channel.awgn_llr(generator, bits, snr_db)


def simulate_retry(point, snr_db, frames, seed, scale, list_size, flips=RETRY_FLIPS, leaves="special"):
    """Block errors of the fixed-point decoder without and with retries, on the same noise.

    A frame decided at attempt 0 has the result that flips = 0 gives, so one decode answers both.
    """
    link, ilv = point[1], point[5]
    mask = RNTI if link == "dl" else 0
    generator = np.random.default_rng([seed, int(round(snr_db * 100)) & 0xFFFF, point[2], point[3], list_size])
    errors_plain = 0
    errors_retry = 0
    for start in range(0, frames, CHUNK):
        count = min(CHUNK, frames - start)
        code, payload, llr = transmit(point, snr_db, count, generator)
        result = decoder.decode(code, ratemat.recover(code, channel.quantize(llr, scale), ilv), list_size, leaves,
                                early_stop=False, mask=mask, flips=flips)
        bad = (result.status != decoder.CRC_OK) | (result.payload != payload).any(axis=1)
        errors_retry += int(bad.sum())
        errors_plain += int((bad | (result.attempt > 0)).sum())
    return errors_plain / frames, errors_retry / frames


def measure_retry(point, frames, seed, scale, list_size, flips=RETRY_FLIPS, leaves="special", log=print):
    """Crossings of BLER 1e-2 without and with retries, and both curves."""
    curves = ({}, {})
    snr = point[-1] + (2.0 if list_size == 1 else 0.0)
    lowest = highest = snr
    for _ in range(40):
        plain, retry = simulate_retry(point, snr, frames, seed, scale, list_size, flips, leaves)
        curves[0][snr], curves[1][snr] = plain, retry
        log(f"  {point[0]} L = {list_size}: Es/N0 {snr:+.2f} dB  BLER flips 0 {plain:.4f}  flips {flips} {retry:.4f}")
        if all(crossing(curve, frames) is not None for curve in curves):
            break
        # flips never raises the BLER, so the flips = 0 curve bounds the walk from above
        if plain >= TARGET_BLER and curves[0][highest] >= TARGET_BLER:
            highest += STEP_DB
            snr = highest
        elif curves[1][lowest] < TARGET_BLER:
            lowest -= STEP_DB
            snr = lowest
        else:
            highest += STEP_DB
            snr = highest
    return crossing(curves[0], frames), crossing(curves[1], frames), curves


def run_retry(frames=10000, seed=1, scale=channel.DEFAULT_SCALE, leaves="special", points=POINTS,
              list_sizes=RETRY_LIST_SIZES, flips=RETRY_FLIPS, log=print):
    """Gain in dB of flips over no retry at BLER 1e-2, per (point name, list size); None where not measured."""
    gains = {}
    log(f"{frames} frames a point, flips {flips} against 0, {leaves} leaves, LLR scale {scale}, "
        f"target BLER {TARGET_BLER}")
    for point in points:
        for list_size in list_sizes:
            snr_plain, snr_retry, _ = measure_retry(point, frames, seed, scale, list_size, flips, leaves, log)
            gain = None if snr_plain is None or snr_retry is None else snr_plain - snr_retry
            gains[point[0], list_size] = gain
            if gain is None:
                log(f"{point[0]} L = {list_size}: no crossing found")
            else:
                log(f"{point[0]} L = {list_size}: flips 0 {snr_plain:+.2f} dB, flips {flips} {snr_retry:+.2f} dB, "
                    f"gain {gain:+.2f} dB")
    return gains


def false_alarms(searches, flips, list_size=8, early_stop=True, seed=1, scale=channel.DEFAULT_SCALE,
                 leaves="special", log=print):
    """Hits of the search mix on noise alone: (hits, candidates, decodes), pm_gap_min = 0.

    Every candidate gets its own noise, so the candidates of one E decode as one batch.
    """
    hits = candidates = decodes = 0
    generator = np.random.default_rng([seed, flips, list_size])
    for e_size, count in SEARCH_MIX:
        code = construct.build("dl", SEARCH_MIX_K, e_size, 24)
        for start in range(0, searches * count, CHUNK):
            frames = min(CHUNK, searches * count - start)
            llr = channel.quantize(channel.noise_llr(generator, (frames, e_size)), scale)
            result = decoder.decode(code, ratemat.recover(code, llr), list_size, leaves, early_stop, RNTI,
                                    flips=flips)
            hits += int((result.status == decoder.CRC_OK).sum())
            candidates += frames
            decodes += int((result.attempt + 1).sum())
    # one-sided 95 % Clopper-Pearson bound, since a rate near L x 2^-24 gives few hits or none
    bound = stats.beta.ppf(0.95, hits + 1, candidates - hits)
    log(f"search mix on noise, L = {list_size}, early_stop = {int(early_stop)}, flips {flips}: {hits} hits in "
        f"{candidates} candidates ({hits / candidates:.2e} a candidate, below {bound:.1e} at 95 %), "
        f"{decodes / candidates:.2f} decodes a candidate")
    return hits, candidates, decodes


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--frames", type=int, default=10000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--scale", type=float, default=channel.DEFAULT_SCALE)
    parser.add_argument("--leaves", choices=["special", "bit"], default="special")
    parser.add_argument("--retry", action="store_true", help="retry gain and search-mix false alarms instead")
    parser.add_argument("--searches", type=int, default=2000, help="noise-only search mixes with --retry")
    args = parser.parse_args(argv)
    if args.retry:
        gains = run_retry(args.frames, args.seed, args.scale, args.leaves)
        for flips in (0, RETRY_FLIPS):
            false_alarms(args.searches, flips, seed=args.seed, scale=args.scale, leaves=args.leaves)
        return 1 if any(gain is None for gain in gains.values()) else 0
    losses = run(args.frames, args.seed, args.scale, args.leaves)
    failed = [name for name, loss in losses.items() if loss is None or loss > LOSS_LIMIT_DB]
    for name in failed:
        print(f"FAIL {name}: loss above {LOSS_LIMIT_DB} dB or not measured")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
