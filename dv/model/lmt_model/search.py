"""Downlink blind-search model: descriptor and packet to the list of records."""

from dataclasses import dataclass, field
from typing import List, Optional

import numpy as np

from . import decoder, job

FLIPS_MAX = decoder.FLIPS_MAX

LLR_BUFFER = 8192
PACKET_BEATS = 1024
LLRS_PER_BEAT = 8
DUP_TABLE = 8
CRC_LENGTH = 24


@dataclass
class Features:
    """Switches for behaviour that the current release documents as not built."""
    cfg_applied: bool = True
    early_stop_applied: bool = True
    dup_check: bool = True

    @classmethod
    def current(cls):
        """List size, early termination and duplicate check as configured."""
        return cls(cfg_applied=True, early_stop_applied=True, dup_check=True)


@dataclass
class Config:
    list_size: int = 1
    early_stop: bool = False
    pm_gap_min: int = 0
    flips: int = 0

    def to_word(self):
        word = ((self.list_size.bit_length() - 1) & 0x3) | (int(self.early_stop) << 4) | ((self.flips & 0xF) << 8)
        return word | ((self.pm_gap_min & 0x3FF) << 16)

    @classmethod
    def from_word(cls, word):
        return cls(list_size=1 << (word & 0x3), early_stop=bool((word >> 4) & 1), pm_gap_min=(word >> 16) & 0x3FF,
                   flips=(word >> 8) & 0xF)


@dataclass
class Candidate:
    e_size: int
    llr_offset: int


@dataclass
class SearchDescriptor:
    tag: int
    rnti: int
    k_size: int
    candidates: List[Candidate]
    crc_length: int = CRC_LENGTH
    config: Config = field(default_factory=Config)
    candidate_count: Optional[int] = None

    @property
    def count(self):
        return len(self.candidates) if self.candidate_count is None else self.candidate_count

    def header_valid(self):
        return (self.crc_length == CRC_LENGTH and 36 <= self.k_size <= 164 and 1 <= self.count <= 64
                and self.config.flips <= FLIPS_MAX)

    def candidate_valid(self, index):
        cand = self.candidates[index]
        return self.k_size <= cand.e_size <= LLR_BUFFER and cand.llr_offset + cand.e_size <= LLR_BUFFER

    def dispatch_order(self):
        count = min(self.count, len(self.candidates))
        return sorted(range(count), key=lambda c: (self.candidates[c].llr_offset + self.candidates[c].e_size, c))


@dataclass
class HitRecord:
    tag: int
    candidate: int
    k_size: int
    pm_gap: int
    payload: np.ndarray
    dup: bool = False
    dup_candidate: int = 0
    dup_unchecked: bool = False
    cycles: int = 0
    attempt: int = 0

    def to_words(self):
        word0 = (1 << 31) | (int(self.dup) << 29) | (int(self.dup_unchecked) << 28)
        word0 |= ((self.tag & 0xFF) << 16) | ((self.dup_candidate & 0x3F) << 8) | (self.candidate & 0x3F)
        word1 = (self.k_size & 0x3FF) | ((self.pm_gap & 0x3FF) << 16) | ((self.attempt & 0xF) << 28)
        return [word0, word1, self.cycles & 0xFFFFFFFF] + job.pack_bits(self.payload, 32, 5)


@dataclass
class SummaryRecord:
    tag: int
    candidates: int
    hits: int = 0
    invalid: int = 0
    span_errors: int = 0
    decoded: int = 0
    early_terminated: int = 0
    duplicates: int = 0
    overflow: bool = False
    header_invalid: bool = False
    missing: bool = False
    cycles: int = 0

    def to_words(self):
        word0 = (1 << 31) | (1 << 30) | ((self.tag & 0xFF) << 16)
        word0 |= (int(self.missing) << 3) | (int(self.overflow) << 2) | (int(self.header_invalid) << 1)
        word1 = (self.candidates & 0x7F) | ((self.hits & 0x7F) << 8)
        word1 |= ((self.invalid & 0x7F) << 16) | ((self.span_errors & 0x7F) << 24)
        word3 = (self.decoded & 0x7F) | ((self.early_terminated & 0x7F) << 8) | ((self.duplicates & 0x7F) << 16)
        return [word0, word1, self.cycles & 0xFFFFFFFF, word3, 0, 0, 0, 0]


# every word except the cycle counts, which the model does not predict
RECORD_COMPARE_MASK = [0xFFFFFFFF, 0xFFFFFFFF, 0, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF, 0xFFFFFFFF]


def packet_to_llrs(beats):
    """Stream beats (64-bit tdata words) to signed LLR bytes, byte i of beat j is LLR 8j + i."""
    llrs = []
    for beat in beats:
        for i in range(LLRS_PER_BEAT):
            value = (int(beat) >> (8 * i)) & 0xFF
            llrs.append(value - 256 if value > 127 else value)
    return np.array(llrs, dtype=np.int16)


def run(descriptor, packet, features=None, leaves="bit", trace=False, debug=False, decodes=None):
    """Records of one search. packet holds the LLR bytes, or None when it never came.

    decodes, when a list, receives (candidate, JobResult) for every candidate decoded, in dispatch order.
    """
    features = Features.current() if features is None else features
    count = descriptor.count
    summary = SummaryRecord(tag=descriptor.tag, candidates=count)
    if packet is None:
        summary.missing = True
        if not descriptor.header_valid():
            summary.header_invalid = True
        else:
            summary.invalid = sum(not descriptor.candidate_valid(c) for c in range(count))
        return [summary]

    llr = np.asarray(packet, dtype=np.int64)
    if len(llr) > PACKET_BEATS * LLRS_PER_BEAT:
        summary.overflow = True
        llr = llr[: PACKET_BEATS * LLRS_PER_BEAT]
    if not descriptor.header_valid():
        summary.header_invalid = True
        return [summary]

    config = descriptor.config
    list_size = config.list_size if features.cfg_applied else 1
    flips = config.flips if features.cfg_applied else 0
    early_stop = config.early_stop if features.cfg_applied or features.early_stop_applied else False
    mask = descriptor.rnti & 0xFFFF

    records = []
    table = []
    for index in descriptor.dispatch_order():
        cand = descriptor.candidates[index]
        if not descriptor.candidate_valid(index):
            summary.invalid += 1
            continue
        end = cand.llr_offset + cand.e_size
        if end > len(llr):
            summary.span_errors += 1
            continue

        summary.decoded += 1
        result = job.run("dl", descriptor.k_size, cand.e_size, CRC_LENGTH, llr[cand.llr_offset : end],
                         list_size=list_size, early_stop=early_stop, mask=mask, leaves=leaves,
                         trace=trace, debug=debug, flips=flips)
        if decodes is not None:
            decodes.append((index, result))
        if result.status == decoder.EARLY_TERMINATED:
            summary.early_terminated += 1
            continue
        if result.status != decoder.CRC_OK or result.pm_gap < config.pm_gap_min:
            continue

        hit = HitRecord(tag=descriptor.tag, candidate=index, k_size=descriptor.k_size,
                        pm_gap=result.pm_gap, payload=result.payload, attempt=result.attempt)
        if features.dup_check:
            if len(table) < DUP_TABLE:
                for earlier_index, earlier_payload in table:
                    if np.array_equal(earlier_payload, hit.payload):
                        hit.dup = True
                        hit.dup_candidate = earlier_index
                        break
                table.append((index, hit.payload))
            else:
                hit.dup_unchecked = True
        summary.hits += 1
        summary.duplicates += int(hit.dup)
        records.append(hit)

    records.append(summary)
    return records
