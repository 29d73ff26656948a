"""Downlink search stimulus: DCI codewords over AWGN placed in a CORESET packet."""

from dataclasses import dataclass, field

import numpy as np
from lmt_model import channel, construct, encode
from lmt_model.search import Candidate, Config, SearchDescriptor

AGGREGATION_E = 108
LLR_BUFFER = 8192


@dataclass
class Transmission:
    """One DCI sent on a candidate's span; rnti None sends noise only."""
    candidate: int
    rnti: int = None
    snr_db: float = None
    payload: np.ndarray = None


@dataclass
class SearchCase:
    descriptor: SearchDescriptor
    llrs: list
    beats: int = None
    transmissions: list = field(default_factory=list)

    def packet_llrs(self):
        """The LLRs as the stream delivers them, padded to whole beats."""
        beats = -(-len(self.llrs) // 8) if self.beats is None else self.beats
        padded = list(self.llrs) + [0] * max(0, 8 * beats - len(self.llrs))
        return padded[: 8 * beats]


def clean_transmissions(case, min_snr_db=6.0):
    """Transmissions to the search's RNTI at high SNR that no later one overwrote, all inside the packet."""
    descriptor = case.descriptor
    packet_length = len(case.packet_llrs())
    clean = []
    for position, item in enumerate(case.transmissions):
        cand = descriptor.candidates[item.candidate]
        start, end = cand.llr_offset, cand.llr_offset + cand.e_size
        if item.rnti != descriptor.rnti or (item.snr_db is not None and item.snr_db < min_snr_db):
            continue
        if item.candidate >= descriptor.count or not descriptor.candidate_valid(item.candidate) or end > packet_length:
            continue
        overwritten = False
        for later in case.transmissions[position + 1:]:
            other = descriptor.candidates[later.candidate]
            if other.llr_offset < end and start < other.llr_offset + other.e_size:
                overwritten = True
        if not overwritten:
            clean.append(item)
    return clean


def codeword_llrs(generator, k_size, e_size, rnti, snr_db=None, payload=None):
    """Channel LLR bytes of one DCI; snr_db None gives noise-free +-31."""
    if payload is None:
        payload = channel.random_payloads(generator, 1, k_size - 24)[0]
    bits, _ = encode.dci_encode(payload, rnti, e_size)
    if snr_db is None:
        llr = channel.ideal_llr(bits)[0]
    else:
        llr = channel.quantize(channel.awgn_llr(generator, bits, snr_db))[0]
    return [int(value) for value in llr], np.asarray(payload, dtype=np.uint8)


def noise_llrs(generator, count, snr_db=0.0):
    bits = generator.integers(0, 2, size=count)
    return [int(value) for value in channel.quantize(channel.awgn_llr(generator, bits, snr_db))]


def make_search(generator, tag, rnti, k_size, spans, transmissions, length=None, config=None,
                background_snr=0.0, candidate_count=None, beats=None):
    """spans: (E, offset) per candidate; transmissions are written in order, so a later one wins on overlap."""
    candidates = [Candidate(e_size=e_size, llr_offset=offset) for e_size, offset in spans]
    if length is None:
        ends = [c.llr_offset + c.e_size for c in candidates if c.llr_offset + c.e_size <= LLR_BUFFER]
        length = max(ends) if ends else 8
    llrs = noise_llrs(generator, length, background_snr)
    sent = []
    for item in transmissions:
        cand = candidates[item.candidate]
        if item.rnti is None:
            values = noise_llrs(generator, cand.e_size, background_snr)
        else:
            values, payload = codeword_llrs(generator, k_size, cand.e_size, item.rnti, item.snr_db, item.payload)
            item.payload = payload
        end = min(cand.llr_offset + cand.e_size, length)
        llrs[cand.llr_offset:end] = values[: end - cand.llr_offset]
        sent.append(item)
    descriptor = SearchDescriptor(tag=tag, rnti=rnti, k_size=k_size, candidates=candidates,
                                  config=config or Config(), candidate_count=candidate_count)
    return SearchCase(descriptor=descriptor, llrs=llrs, beats=beats, transmissions=sent)


def aggregation_spans(levels, base=0, overlap=False):
    """Candidate spans at aggregation levels, back to back, or aligned per level from base as in a CORESET."""
    spans = []
    used = {}
    offset = base
    for level in levels:
        e_size = AGGREGATION_E * level
        if overlap:
            slot = used.get(level, 0)
            used[level] = slot + 1
            spans.append((e_size, base + slot * e_size))
        else:
            spans.append((e_size, offset))
            offset += e_size
    return spans


def mother_length(k_size, e_size):
    return 1 << construct.mother_length_log(k_size, e_size, construct.N_MAX_LOG["dl"])


def mode(k_size, e_size):
    return construct.rate_matching_mode(k_size, e_size, mother_length(k_size, e_size))


def codes_by_length_and_mode(k_sizes=range(36, 165), e_sizes=range(36, 1800)):
    """The first (K, E) found for every reachable (N, mode), plus E = N - 1 and N + 1."""
    found = {}
    for k_size in k_sizes:
        for e_size in e_sizes:
            if e_size < k_size:
                continue
            key = (mother_length(k_size, e_size), mode(k_size, e_size))
            found.setdefault(key, (k_size, e_size))
    return found
