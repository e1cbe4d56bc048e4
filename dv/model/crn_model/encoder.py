# Dual-diagonal encoder, CRC-32 and rate matching

import zlib
import numpy as np

from .code import CRC_BITS


def bits_to_bytes(bits):
    """Position b goes to bit b mod 8 of byte b div 8."""
    return np.packbits(np.asarray(bits, dtype=np.uint8), bitorder="little").tobytes()


def bytes_to_bits(data, count=None):
    bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")
    return bits if count is None else bits[:count]


def crc32_bits(bits):
    """zlib CRC-32 of a bit string whose length is a multiple of 8, as 32 bits."""
    value = zlib.crc32(bits_to_bytes(bits)) & 0xFFFFFFFF
    return bytes_to_bits(value.to_bytes(4, "little"))


def rotate(column, shift):
    """Circulant product: lane i of the result is lane (i + shift) mod Z of the column."""
    return np.roll(column, -shift, axis=-1)


def information_bits(code, payload):
    """K information positions: payload, CRC when enabled, shortened zeros."""
    payload = np.asarray(payload, dtype=np.uint8)
    assert payload.shape[-1] == code.payload_bits
    info = np.zeros(payload.shape[:-1] + (code.k,), dtype=np.uint8)
    info[..., :code.payload_bits] = payload
    if code.crc:
        flat = payload.reshape(-1, code.payload_bits)
        crcs = np.array([crc32_bits(row) for row in flat]).reshape(payload.shape[:-1] + (CRC_BITS,))
        info[..., code.payload_bits:code.payload_bits + CRC_BITS] = crcs
    return info


def encode_info(code, info):
    """Codeword of N bits from K information bits (leading axes are frames)."""
    info = np.asarray(info, dtype=np.uint8)
    lead = info.shape[:-1]
    z, kb, mb = code.z, code.kb, code.mb
    columns = info.reshape(lead + (kb, z))

    # Row sums over information columns
    lam = np.zeros(lead + (mb, z), dtype=np.uint8)
    for row, layer in enumerate(code.layers):
        for column, shift in layer:
            if column < kb:
                lam[..., row, :] ^= rotate(columns[..., column, :], shift)

    # Parity chain
    r, x = code.dual_diagonal()
    parity = np.zeros(lead + (mb, z), dtype=np.uint8)
    parity[..., 0, :] = np.bitwise_xor.reduce(lam, axis=-2)
    rotated = rotate(parity[..., 0, :], x)
    parity[..., 1, :] = lam[..., 0, :] ^ rotated
    for i in range(1, mb - 1):
        parity[..., i + 1, :] = lam[..., i, :] ^ parity[..., i, :]
        if i == r:
            parity[..., i + 1, :] ^= parity[..., 0, :]
    last_row = lam[..., mb - 1, :] ^ rotated ^ parity[..., mb - 1, :]
    assert not last_row.any(), "last parity row does not close"
    return np.concatenate([info, parity.reshape(lead + (mb * z,))], axis=-1)


def encode(code, payload):
    return encode_info(code, information_bits(code, payload))


def transmitted_mask(code):
    """True at codeword positions that are sent (not shortened, not punctured)."""
    mask = np.ones(code.n, dtype=bool)
    mask[code.k - code.s:code.k] = False
    mask[code.n - code.p:] = False
    return mask


def rate_match(code, codeword):
    return np.asarray(codeword)[..., transmitted_mask(code)]


def to_beats(bits, width=64):
    """Bits to stream beats (ints), bit 0 of the first beat first, last beat zero-padded."""
    bits = np.asarray(bits, dtype=np.uint8)
    count = -(-len(bits) // width)
    padded = np.zeros(count * width, dtype=np.uint8)
    padded[:len(bits)] = bits
    return [int.from_bytes(bits_to_bytes(padded[i * width:(i + 1) * width]), "little")
            for i in range(count)]


def from_beats(beats, count, width=64):
    data = b"".join(int(beat).to_bytes(width // 8, "little") for beat in beats)
    return bytes_to_bits(data, count)


def egress_beats(code, payload):
    """TDATA words of one encode job."""
    return to_beats(rate_match(code, encode(code, payload)))


def syndrome(code, codeword):
    """Unsatisfied check count of a hard codeword, by circulant rotation."""
    z = code.z
    columns = np.asarray(codeword, dtype=np.uint8).reshape(code.nb, z)
    total = 0
    for layer in code.layers:
        row = np.zeros(z, dtype=np.uint8)
        for column, shift in layer:
            row ^= rotate(columns[column], shift)
        total += int(row.sum())
    return total
