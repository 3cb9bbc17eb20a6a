# CRC of the information block

import numpy as np

POLY_DEFAULT = {16: 0x1021, 24: 0x864CFB, 32: 0x04C11DB7}


def crc_register(bits, length, poly):
    """Run the CRC register over bits (frames x n) from all ones and return the final register per frame."""
    bits = np.atleast_2d(np.asarray(bits, dtype=np.int64))
    mask = (1 << length) - 1
    poly = poly & mask
    reg = np.full(bits.shape[0], mask, dtype=np.int64)
    for i in range(bits.shape[1]):
        feedback = bits[:, i] ^ ((reg >> (length - 1)) & 1)
        reg = ((reg << 1) & mask) ^ (feedback * poly)
    return reg


def crc_field(reg, length):
    """Return the CRC bits of a register, most significant bit first (frames x length)."""
    reg = np.atleast_1d(np.asarray(reg, dtype=np.int64))
    shifts = np.arange(length - 1, -1, -1)
    return ((reg[:, None] >> shifts[None, :]) & 1).astype(np.uint8)


def crc_append(data, length, poly):
    """Append the CRC field to data bits (frames x (K - L)) and return the K-bit blocks."""
    data = np.atleast_2d(np.asarray(data, dtype=np.uint8))
    if length == 0:
        return data.copy()
    return np.concatenate([data, crc_field(crc_register(data, length, poly), length)], axis=1)


def crc_pass(block, length, poly):
    """Return per frame whether a K-bit block passes its check (always True without CRC)."""
    block = np.atleast_2d(block)
    if length == 0:
        return np.ones(block.shape[0], dtype=bool)
    return crc_register(block, length, poly) == 0


def xtime(reg, length, poly):
    mask = (1 << length) - 1
    top = (reg >> (length - 1)) & 1
    return ((reg << 1) & mask) ^ (poly & mask if top else 0)


def crc_cols(length, poly):
    """Return the 64 column values of the word-wide CRC, index k for data bit k."""
    cols = [0] * 64
    cols[63] = poly & ((1 << length) - 1)
    for k in range(63, 0, -1):
        cols[k - 1] = xtime(cols[k], length, poly)
    return cols


def crc_word(reg, word, cols, length):
    """Advance a register by one 64-bit word (bit 0 first) with the column form."""
    result = 0
    for k in range(64):
        bit = (word >> k) & 1
        if k < length:
            bit ^= (reg >> (length - 1 - k)) & 1
        if bit:
            result ^= cols[k]
    return result


def crc_register_words(bits, length, poly):
    """Column-form register over a bit sequence of one frame, a bitwise tail for the last partial word."""
    bits = np.asarray(bits, dtype=np.uint8).ravel()
    cols = crc_cols(length, poly)
    reg = (1 << length) - 1
    full = len(bits) // 64
    for w in range(full):
        chunk = bits[64 * w:64 * (w + 1)]
        word = int(np.sum(chunk.astype(np.uint64) << np.arange(64, dtype=np.uint64)))
        reg = crc_word(reg, word, cols, length)
    tail = bits[64 * full:]
    if len(tail):
        mask = (1 << length) - 1
        for b in tail:
            feedback = int(b) ^ ((reg >> (length - 1)) & 1)
            reg = ((reg << 1) & mask) ^ (poly & mask if feedback else 0)
    return reg


def pack_words(bits):
    """Pack bits (frames x n) into 64-bit words, bit i at bit i mod 64 of word i div 64."""
    bits = np.atleast_2d(np.asarray(bits, dtype=np.uint64))
    frames, count = bits.shape
    words = (count + 63) // 64
    padded = np.zeros((frames, words * 64), dtype=np.uint64)
    padded[:, :count] = bits
    padded = padded.reshape(frames, words, 64)
    return np.bitwise_or.reduce(padded << np.arange(64, dtype=np.uint64), axis=2)
