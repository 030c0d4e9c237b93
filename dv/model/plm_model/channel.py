# Line channel impairments on a bit stream

import numpy as np

from . import frame


def words_to_stream(words):
    return np.concatenate([frame.int_to_bits(word, frame.W) for word in words])


def stream_to_words(bits):
    """Cut a bit stream into whole line words, dropping a partial tail."""
    count = bits.size // frame.W
    packed = np.packbits(bits[:count * frame.W].reshape(count, frame.W), axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


def random_flips(bits, ber, seed):
    """Invert every bit with probability ber. Returns the new stream and the flipped positions."""
    rng = np.random.default_rng(seed)
    positions = np.nonzero(rng.random(bits.size) < ber)[0]
    out = bits.copy()
    out[positions] ^= 1
    return out, positions


def burst(bits, start, length, seed=None):
    """Invert a run of bits, or randomise it when a seed is given."""
    out = bits.copy()
    if seed is None:
        out[start:start + length] ^= 1
    else:
        rng = np.random.default_rng(seed)
        out[start:start + length] = rng.integers(0, 2, min(length, bits.size - start), dtype=out.dtype)
    return out


def drop_bit(bits, position):
    return np.delete(bits, position)


def insert_bit(bits, position, value=0):
    return np.insert(bits, position, value)
