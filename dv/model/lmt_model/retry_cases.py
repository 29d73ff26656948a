"""Noisy codewords whose decode ends with a chosen bit-flip retry outcome."""

from dataclasses import dataclass

import numpy as np

from . import channel, decoder, encode, job, ratemat

RNTI = 0x4A21
BATCH = 256

# fails at attempt 0 and passes at attempt 1, passes at attempt 2 or later, never passes
FIRST_RETRY = "first_retry"
LATER_RETRY = "later_retry"
NEVER = "never"
OUTCOMES = (FIRST_RETRY, LATER_RETRY, NEVER)


@dataclass
class RetryCase:
    llr: np.ndarray
    payload: np.ndarray
    result: job.JobResult
    draw: int

    @property
    def correct(self):
        """The decode passed with the payload that was sent."""
        return self.result.status == decoder.CRC_OK and np.array_equal(self.result.payload, self.payload)


def matches(outcome, status, attempt):
    passed = status == decoder.CRC_OK
    if outcome == FIRST_RETRY:
        return passed & (attempt == 1)
    if outcome == LATER_RETRY:
        return passed & (attempt >= 2)
    if outcome == NEVER:
        return ~passed
    raise ValueError(f"outcome must be one of {OUTCOMES}")


def find(link, k_size, e_size, crc_length, list_size, early_stop, flips, outcome, snr_db, seed=1, rnti=RNTI,
         ilv=False, leaves="special", limit=20000, trace=False, correct=False):
    """First codeword, in draw order from a fixed seed, whose model decode has the outcome.

    Draws random payloads, encodes them for the link (downlink DCI to rnti, uplink UCI with ilv),
    sends them over AWGN at snr_db (Es/N0, QPSK) and quantizes the LLRs as the channel model does.
    outcome is "first_retry" (fails at attempt 0, passes at attempt 1), "later_retry" (passes at
    attempt 2 or later) or "never" (no attempt passes). Passing means a CRC match, and with correct
    set also the payload that was sent. The decode uses list_size, early_stop (downlink only) and flips. Returns a RetryCase with the E channel LLR bytes,
    the payload sent, the job.run result (with trace when asked) and the index of the draw. Raises
    LookupError when none of the first limit draws fits.
    """
    minimum = {FIRST_RETRY: 1, LATER_RETRY: 2, NEVER: 0}
    if outcome not in OUTCOMES:
        raise ValueError(f"outcome must be one of {OUTCOMES}")
    if flips < minimum[outcome]:
        raise ValueError(f"{outcome} needs flips of at least {minimum[outcome]}")
    early_stop = bool(early_stop) and link == "dl"
    mask = rnti & 0xFFFF if link == "dl" else 0
    code = job.code_for(link, k_size, e_size, crc_length)
    generator = np.random.default_rng([seed, k_size, e_size, list_size, int(round(snr_db * 100)) & 0xFFFF])
    for start in range(0, limit, BATCH):
        count = min(BATCH, limit - start)
        payload = channel.random_payloads(generator, count, code.a_size)
        if link == "dl":
            bits, _ = encode.dci_encode(payload, mask, e_size)
        else:
            bits, _ = encode.uci_encode(payload, e_size, crc_length, ilv)
        llr = channel.quantize(channel.awgn_llr(generator, bits, snr_db))
        result = decoder.decode(code, ratemat.recover(code, llr, ilv=ilv), list_size, leaves, early_stop, mask,
                                flips=flips)
        fits = matches(outcome, result.status, result.attempt)
        if correct and outcome != NEVER:
            fits &= (result.payload == payload).all(axis=1)
        hits = np.nonzero(fits)[0]
        if len(hits):
            frame = int(hits[0])
            decoded = job.run(link, k_size, e_size, crc_length, llr[frame], list_size=list_size,
                              early_stop=early_stop, mask=mask, leaves=leaves, ilv=ilv, trace=trace, flips=flips)
            return RetryCase(llr=llr[frame].copy(), payload=payload[frame].copy(), result=decoded, draw=start + frame)
    raise LookupError(f"no {outcome} case in {limit} draws of ({link}, K = {k_size}, E = {e_size}, L = {list_size}) "
                      f"at {snr_db} dB")
