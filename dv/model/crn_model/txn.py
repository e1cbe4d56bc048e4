# Transaction-level receive path and unload

import dataclasses
import numpy as np

from .code import CRC_BITS
from .decoder import decode
from .encoder import (bits_to_bytes, bytes_to_bits, crc32_bits, egress_beats, from_beats,
                      transmitted_mask)

# Completion status codes
STATUS_CODES = {
    "OK": 0,
    "DECODE_FAIL": 1,
    "CRC_ERROR": 2,
    "LENGTH_ERROR": 3,
    "BAD_DESCRIPTOR": 4,
    "CODE_INVALID": 5,
    "CODE_ECC_ERROR": 6,
    "DMA_READ_ERROR": 7,
    "DMA_WRITE_ERROR": 8,
    "REPEAT_FAULT": 9,
    "NO_CORE": 10,
    "ABORTED": 11,
    "UNSUPPORTED": 12,
    "CORE_FAULT": 13,
    "ECC_ERROR": 14,
}
STATUS_OK = "OK"
STATUS_DECODE_FAIL = "DECODE_FAIL"
STATUS_CRC_ERROR = "CRC_ERROR"
STATUS_LENGTH_ERROR = "LENGTH_ERROR"

OUTPUT_ALIGN_BYTES = 32
BEAT_BITS = 64


def beat_count(code):
    return -(-code.e // BEAT_BITS)


def derate(code, data_beats, user_beats):
    """Line frame beats (TDATA, TUSER erasure flags) to n_b x Z hard and erase arrays.

    Shortened positions become hard 0 not erased, punctured positions hard 0 erased.
    Raises ValueError when the beat count is not ceil(E/64).
    """
    if len(data_beats) != beat_count(code) or len(user_beats) != len(data_beats):
        raise ValueError("frame length")
    mask = transmitted_mask(code)
    hard = np.zeros(code.n, dtype=np.uint8)
    erase = np.zeros(code.n, dtype=np.uint8)
    hard[mask] = from_beats(data_beats, code.e)
    erase[mask] = from_beats(user_beats, code.e)
    erase[code.n - code.p:] = 1
    return hard.reshape(code.nb, code.z), erase.reshape(code.nb, code.z)


def arq_merge(first_hard, first_erase, retry_hard, retry_erase):
    """Merge a retransmission with the saved first copy, position by position.

    Both erased gives erased with the retransmission's hard bit.
    """
    first_hard = np.asarray(first_hard, dtype=np.uint8)
    retry_hard = np.asarray(retry_hard, dtype=np.uint8)
    first_erase = np.asarray(first_erase, dtype=bool)
    retry_erase = np.asarray(retry_erase, dtype=bool)
    hard = np.where(retry_erase & ~first_erase, first_hard, retry_hard).astype(np.uint8)
    disagree = ~first_erase & ~retry_erase & (first_hard != retry_hard)
    erase = (first_erase & retry_erase) | disagree
    return hard, erase.astype(np.uint8)


def column_words(hard, erase, lanes=256):
    """Column-word memory image: per column, 32 bytes of hard bits then 32 of erasure flags."""
    nb, z = hard.shape
    image = bytearray()
    for column in range(nb):
        for plane in (hard, erase):
            word = np.zeros(lanes, dtype=np.uint8)
            word[:z] = plane[column]
            image += bits_to_bytes(word)
    return bytes(image)


def from_column_words(image, nb, z, lanes=256):
    data = np.unpackbits(np.frombuffer(image, dtype=np.uint8), bitorder="little")
    data = data.reshape(nb, 2, lanes)
    return data[:, 0, :z].copy(), data[:, 1, :z].copy()


def output_bits(code, bits, whole):
    """Decoded output: K-S information bits, or the whole codeword."""
    flat = np.asarray(bits, dtype=np.uint8).reshape(-1)
    return flat if whole else flat[:code.k - code.s]


def pack_output(bits):
    """Bit b at bit b mod 8 of byte b div 8, zero-padded to a 32-byte multiple."""
    data = bits_to_bytes(bits) if len(bits) else b""
    pad = (-len(data)) % OUTPUT_ALIGN_BYTES
    return data + bytes(pad)


def crc_matches(code, bits):
    """CRC result of a decoded frame; None when the code has no CRC."""
    if not code.crc:
        return None
    flat = np.asarray(bits, dtype=np.uint8).reshape(-1)
    field = code.payload_bits
    return bool(np.array_equal(crc32_bits(flat[:field]), flat[field:field + CRC_BITS]))


def corrected_bits(code, bits, hard, erase):
    """Transmitted, non-erased positions where the output differs from the received bit."""
    mask = transmitted_mask(code) & ~np.asarray(erase, dtype=bool).reshape(-1)
    differ = np.asarray(bits).reshape(-1) != np.asarray(hard).reshape(-1)
    return int((mask & differ).sum())


def erased_transmitted(code, erase):
    """Erased positions among the transmitted ones."""
    return int((transmitted_mask(code) & np.asarray(erase, dtype=bool).reshape(-1)).sum())


@dataclasses.dataclass
class Completion:
    """Decode-dependent completion fields and the expected output buffer."""
    status: str
    iterations: int
    converged: bool
    unsatisfied: int
    crc_ok: object
    corrected: int
    output: bytes
    erased: int = 0
    bits: object = dataclasses.field(default=None, compare=False, repr=False)


@dataclasses.dataclass
class Descriptor:
    code_id: int = 0
    max_iter: int = 10
    et_en: bool = False
    whole: bool = False
    save: bool = False
    combine: bool = False
    tdest: int = 0
    tag: int = 0
    addr_out: int = 0
    addr_in: int = 0
    addr_save: int = 0
    reserved: int = 0


def pack_descriptor(desc):
    """32-byte descriptor image."""
    word = (desc.code_id & 0xF) | ((desc.max_iter & 0xFF) << 4) | (int(desc.et_en) << 12)
    word |= (int(desc.whole) << 13) | (int(desc.save) << 14) | (int(desc.combine) << 15)
    word |= ((desc.tdest & 7) << 16) | ((desc.reserved & 0x1FFF) << 19)
    return (word.to_bytes(4, "little") + (desc.tag & 0xFFFFFFFF).to_bytes(4, "little")
            + desc.addr_out.to_bytes(8, "little") + desc.addr_in.to_bytes(8, "little")
            + desc.addr_save.to_bytes(8, "little"))


def unpack_descriptor(data):
    word = int.from_bytes(data[0:4], "little")
    return Descriptor(code_id=word & 0xF, max_iter=(word >> 4) & 0xFF, et_en=bool(word >> 12 & 1),
                      whole=bool(word >> 13 & 1), save=bool(word >> 14 & 1),
                      combine=bool(word >> 15 & 1), tdest=(word >> 16) & 7,
                      reserved=(word >> 19) & 0x1FFF, tag=int.from_bytes(data[4:8], "little"),
                      addr_out=int.from_bytes(data[8:16], "little"),
                      addr_in=int.from_bytes(data[16:24], "little"),
                      addr_save=int.from_bytes(data[24:32], "little"))


@dataclasses.dataclass
class CompletionEntry:
    """Every field of a 32-byte completion entry."""
    status: int = 0
    iterations: int = 0
    code_id: int = 0
    generation: int = 0
    converged: bool = False
    crc_checked: bool = False
    crc_ok: bool = False
    phase: int = 0
    tag: int = 0
    index: int = 0
    ring: int = 0
    core: int = 0
    retried: bool = False
    unsatisfied: int = 0
    corrected: int = 0
    erased: int = 0
    bytes_out: int = 0


def pack_completion(entry):
    word0 = (entry.status & 0xFF) | ((entry.iterations & 0xFF) << 8)
    word0 |= ((entry.code_id & 0xF) << 16) | ((entry.generation & 0xFF) << 20)
    word0 |= (int(entry.converged) << 28) | (int(entry.crc_checked) << 29)
    word0 |= (int(entry.crc_ok) << 30) | ((entry.phase & 1) << 31)
    word2 = (entry.index & 0xFFFF) | ((entry.ring & 7) << 16) | ((entry.core & 3) << 19)
    word2 |= int(entry.retried) << 21
    words = [word0, entry.tag, word2, entry.unsatisfied & 0xFFFF, entry.corrected, entry.erased,
             entry.bytes_out, 0]
    return b"".join((word & 0xFFFFFFFF).to_bytes(4, "little") for word in words)


def unpack_completion(data):
    words = [int.from_bytes(data[4 * i:4 * i + 4], "little") for i in range(8)]
    return CompletionEntry(status=words[0] & 0xFF, iterations=(words[0] >> 8) & 0xFF,
                           code_id=(words[0] >> 16) & 0xF, generation=(words[0] >> 20) & 0xFF,
                           converged=bool(words[0] >> 28 & 1),
                           crc_checked=bool(words[0] >> 29 & 1),
                           crc_ok=bool(words[0] >> 30 & 1), phase=words[0] >> 31,
                           tag=words[1], index=words[2] & 0xFFFF, ring=(words[2] >> 16) & 7,
                           core=(words[2] >> 19) & 3, retried=bool(words[2] >> 21 & 1),
                           unsatisfied=words[3] & 0xFFFF, corrected=words[4], erased=words[5],
                           bytes_out=words[6])


def completion_entry(completion, desc, code_id=0, generation=0, index=0, ring=0, phase=1):
    """Expected entry for a decoded job; core and retried are not predicted and stay 0."""
    decoded = completion.status in (STATUS_OK, STATUS_DECODE_FAIL, STATUS_CRC_ERROR)
    return CompletionEntry(status=STATUS_CODES[completion.status],
                           iterations=completion.iterations, code_id=code_id,
                           generation=generation, converged=completion.converged,
                           crc_checked=decoded and completion.crc_ok is not None,
                           crc_ok=bool(completion.crc_ok), phase=phase, tag=desc.tag,
                           index=index, ring=ring, unsatisfied=completion.unsatisfied,
                           corrected=completion.corrected, erased=completion.erased,
                           bytes_out=len(completion.output))


def expected_decode(code, hard, erase, max_iter, et_en, whole=False):
    """Expected completion fields and output buffer of one decode job."""
    result = decode(code, hard, erase, max_iter, et_en, keep_decisions=False)
    crc_ok = crc_matches(code, result.final_bits)
    if not result.converged:
        status = STATUS_DECODE_FAIL
    elif crc_ok is False:
        status = STATUS_CRC_ERROR
    else:
        status = STATUS_OK
    return Completion(status=status, iterations=result.iterations, converged=result.converged,
                      unsatisfied=result.last_unsatisfied, crc_ok=crc_ok,
                      corrected=corrected_bits(code, result.final_bits, hard, erase),
                      output=pack_output(output_bits(code, result.final_bits, whole)),
                      erased=erased_transmitted(code, erase), bits=result.final_bits)


# Channel store parity error found by the unload
#
# Interface specification, Faults and recovery: the unload reads the channel store for
# the counts of the completion entry. A parity error found there marks the
# lanes of its 64-bit slice as erased; they count as erased positions, not
# as corrected bits, and the status and output are unchanged. A slice holds
# the hard bit and erasure flag of SLICE_LANES lanes of one column, as the
# save_fault test of the verification plan takes it.
SLICE_LANES = 32


def slice_lanes(code, index):
    """Lanes below Z of channel store slice index of a column."""
    return [lane for lane in range(index * SLICE_LANES, (index + 1) * SLICE_LANES)
            if lane < code.z]


def unload_slice_counts(code, completion, hard, erase, column, lanes):
    """Corrected and erased counts once the unload has erased lanes of a column.

    completion is the decode's Completion (its bits are the decoded codeword),
    hard and erase the channel copy as loaded (n_b x Z). Returns the pair
    (corrected, erased) of the completion entry.
    """
    after = np.array(erase, dtype=np.uint8).reshape(code.nb, code.z).copy()
    after[column, [lane for lane in lanes if lane < code.z]] = 1
    return (corrected_bits(code, completion.bits, hard, after),
            erased_transmitted(code, after))


def expected_line_decode(code, data_beats, user_beats, max_iter, et_en, whole=False,
                         first_copy=None):
    """Line frame to completion; first_copy is (hard, erase) for an ARQ combine."""
    try:
        hard, erase = derate(code, data_beats, user_beats)
    except ValueError:
        return Completion(status=STATUS_LENGTH_ERROR, iterations=0, converged=False,
                          unsatisfied=0, crc_ok=None, corrected=0, output=b"")
    if first_copy is not None:
        hard, erase = arq_merge(first_copy[0], first_copy[1], hard, erase)
    return expected_decode(code, hard, erase, max_iter, et_en, whole)


def expected_memory_decode(code, image, max_iter, et_en, whole=False, lanes=256):
    """RX_MEM job from its column-word image in memory."""
    hard, erase = from_column_words(image, code.nb, code.z, lanes)
    return expected_decode(code, hard, erase, max_iter, et_en, whole)


def expected_encode(code, data):
    """Egress TDATA words of a TX job whose payload buffer holds data (bytes)."""
    return egress_beats(code, bytes_to_bits(data, code.payload_bits))
