"""Uplink job model: descriptor and LLR bytes to the result record and status word."""

from dataclasses import dataclass

import numpy as np

from . import decoder, job

E_MAX = 8192
FLIPS_MAX = decoder.FLIPS_MAX

STATUS_OK = 0x00
STATUS_CRC_FAIL = 0x01
STATUS_INVALID = 0x10
STATUS_SEGMENTED = 0x11
STATUS_READ_ERROR = 0x20


@dataclass
class UlDescriptor:
    k_size: int
    e_size: int
    crc_length: int
    ilv: bool = False
    list_size: int = 1
    user_tag: int = 0
    llr_address: int = 0
    result_address: int = 0
    status_address: int = 0
    flips: int = 0

    @property
    def a_size(self):
        return self.k_size - self.crc_length

    def to_words(self):
        word0 = (self.k_size & 0x7FF) | ((self.e_size & 0x3FFF) << 16) | ((self.crc_length & 0xF) << 32)
        word0 |= (int(self.ilv) << 36) | (((self.list_size.bit_length() - 1) & 0x3) << 40) | ((self.flips & 0xF) << 44)
        word0 |= (self.user_tag & 0xFFFF) << 48
        return [word0, self.llr_address & 0xFFFFFFFF, self.result_address & 0xFFFFFFFF,
                self.status_address & 0xFFFFFFFF]

    @classmethod
    def from_words(cls, words):
        word0 = int(words[0])
        return cls(k_size=word0 & 0x7FF, e_size=(word0 >> 16) & 0x3FFF, crc_length=(word0 >> 32) & 0xF,
                   ilv=bool((word0 >> 36) & 1), list_size=1 << ((word0 >> 40) & 0x3), flips=(word0 >> 44) & 0xF,
                   user_tag=(word0 >> 48) & 0xFFFF, llr_address=int(words[1]) & 0xFFFFFFFF,
                   result_address=int(words[2]) & 0xFFFFFFFF, status_address=int(words[3]) & 0xFFFFFFFF)


@dataclass
class UlResult:
    status: int
    a_size: int = 0
    pm_gap: int = 0
    payload: np.ndarray = None
    cycles: int = 0
    attempt: int = 0

    @property
    def decoded(self):
        return self.status in (STATUS_OK, STATUS_CRC_FAIL)

    def to_words(self):
        """Result record as 64-bit words: word 0 alone unless the job was decoded."""
        word0 = (self.status & 0xFF) | ((self.pm_gap & 0x3FF) << 16) | ((self.cycles & 0xFFFF) << 32)
        word0 |= ((self.a_size & 0x3FF) << 48) | ((self.attempt & 0xF) << 60)
        if not self.decoded:
            return [word0]
        return [word0] + job.pack_bits(self.payload, 64, -(-self.a_size // 64))

    def status_word(self, ring_index, user_tag):
        return 1 | ((self.status & 0xFF) << 8) | ((ring_index & 0xFFFF) << 16) | ((user_tag & 0xFFFF) << 48)


# result word 0 without the cycle count
RESULT_WORD0_COMPARE_MASK = 0xFFFFFFFFFFFFFFFF & ~(0xFFFF << 32)


def check(descriptor):
    """Status code of the descriptor checks, or None when the job is decoded."""
    a_size = descriptor.a_size
    if descriptor.crc_length == 6:
        a_ok = 12 <= a_size <= 19
    elif descriptor.crc_length == 11:
        a_ok = 20 <= a_size
    else:
        a_ok = False
    if not a_ok or not descriptor.k_size <= descriptor.e_size <= E_MAX or descriptor.llr_address % 8 \
            or descriptor.flips > FLIPS_MAX:
        return STATUS_INVALID
    if a_size >= 1013 or (a_size >= 360 and descriptor.e_size >= 1088):
        return STATUS_SEGMENTED
    return None


def run(descriptor, llr, read_error=False, leaves="bit", trace=False, debug=False, decodes=None):
    """Result of one uplink job from its E LLR bytes. decodes, when a list, receives the JobResult of a decode."""
    status = check(descriptor)
    if status is not None:
        return UlResult(status=status)
    if read_error:
        return UlResult(status=STATUS_READ_ERROR)

    llr = np.asarray(llr, dtype=np.int64)[: descriptor.e_size]
    result = job.run("ul", descriptor.k_size, descriptor.e_size, descriptor.crc_length, llr,
                     list_size=descriptor.list_size, early_stop=False, mask=0, leaves=leaves,
                     ilv=descriptor.ilv, trace=trace, debug=debug, flips=descriptor.flips)
    if decodes is not None:
        decodes.append(result)
    status = STATUS_OK if result.status == decoder.CRC_OK else STATUS_CRC_FAIL
    return UlResult(status=status, a_size=descriptor.a_size, pm_gap=result.pm_gap, payload=result.payload,
                    attempt=result.attempt)
