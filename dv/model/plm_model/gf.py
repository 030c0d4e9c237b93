# GF(2^10) arithmetic and the component decoder

import numpy as np

M = 10
FIELD_POLY = 0x409
ORDER = (1 << M) - 1
CW_LEN = 960
SYN_POWERS = (1, 3, 5, 7)

CODE_T3 = 0
CODE_T4 = 1
T_OF_CODE = {CODE_T3: 3, CODE_T4: 4}

DEC_CLEAN = 0
DEC_CORRECTED = 1
DEC_FAILED = 2


def _build_tables():
    exp = np.zeros(2 * ORDER + 1, dtype=np.int64)
    log = np.zeros(ORDER + 1, dtype=np.int64)
    value = 1
    for power in range(ORDER):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value & (1 << M):
            value ^= FIELD_POLY
    exp[ORDER:2 * ORDER] = exp[:ORDER]
    exp[2 * ORDER] = exp[0]
    return exp, log


EXP, LOG = _build_tables()


def alpha_pow(exponent):
    return int(EXP[exponent % ORDER])


def gf_mul(lhs, rhs):
    lhs = np.asarray(lhs, dtype=np.int64)
    rhs = np.asarray(rhs, dtype=np.int64)
    product = EXP[LOG[lhs] + LOG[rhs]]
    return np.where((lhs == 0) | (rhs == 0), 0, product)


def gf_inv(value):
    value = np.asarray(value, dtype=np.int64)
    return np.where(value == 0, 0, EXP[(ORDER - LOG[value]) % ORDER])


def gf_square(value):
    return gf_mul(value, value)


# Per-position syndromes, position p has degree 959 - p
DEGREES = CW_LEN - 1 - np.arange(CW_LEN)
POS_SYN = np.stack([EXP[(power * DEGREES) % ORDER] for power in SYN_POWERS], axis=1)

# Byte lookup: entry [j][v] is the packed S1..S7 of byte v at positions 8j to 8j+7
_PACKED_SYN = POS_SYN[:, 0] | POS_SYN[:, 1] << M | POS_SYN[:, 2] << 2 * M | POS_SYN[:, 3] << 3 * M
_BYTE_VALUES = np.arange(256)
_SYN_BYTES = np.zeros((CW_LEN // 8, 256), dtype=np.int64)
for _bit in range(8):
    _SYN_BYTES ^= np.where((_BYTE_VALUES >> _bit & 1)[None, :], _PACKED_SYN[_bit::8][:, None], 0)
_FIELD_MASK = (1 << M) - 1


def syndromes(bits):
    """S1, S3, S5, S7 of 960-bit codewords given as a (..., 960) array of 0/1."""
    bits = np.asarray(bits, dtype=np.uint8)
    flat = np.packbits(bits.reshape(-1, CW_LEN), axis=1, bitorder="little")
    packed = np.bitwise_xor.reduce(_SYN_BYTES[np.arange(CW_LEN // 8)[None, :], flat], axis=1)
    unpacked = np.stack([packed >> (M * index) & _FIELD_MASK for index in range(4)], axis=1)
    return unpacked.reshape(bits.shape[:-1] + (4,))


def syndromes_of_positions(positions):
    syn = np.zeros(4, dtype=np.int64)
    for position in positions:
        syn ^= POS_SYN[position]
    return syn


def syndrome_zero(syn, code):
    """True where the syndromes the code checks are all zero."""
    syn = np.asarray(syn)
    used = 3 if code == CODE_T3 else 4
    return np.all(syn[..., :used] == 0, axis=-1)


def _berlekamp_massey(syn, t):
    count = syn.shape[0]
    length = 2 * t + 1

    # Expand to S1..S2t with the even ones by squaring
    full = np.zeros((count, 2 * t + 1), dtype=np.int64)
    for index in range(1, 2 * t + 1):
        if index % 2:
            full[:, index] = syn[:, (index - 1) // 2]
        else:
            full[:, index] = gf_square(full[:, index // 2])

    locator = np.zeros((count, length), dtype=np.int64)
    locator[:, 0] = 1
    previous = locator.copy()
    degree = np.zeros(count, dtype=np.int64)
    shift = np.ones(count, dtype=np.int64)
    last_discrepancy = np.ones(count, dtype=np.int64)
    rows = np.arange(count)[:, None]
    columns = np.arange(length)[None, :]

    for step in range(2 * t):
        discrepancy = full[:, step + 1].copy()
        for index in range(1, step + 1):
            discrepancy ^= gf_mul(locator[:, index], full[:, step + 1 - index])
        nonzero = discrepancy != 0

        # Shift the previous locator by the per-word distance
        source = columns - shift[:, None]
        shifted = np.where(source >= 0, previous[rows, np.clip(source, 0, length - 1)], 0)
        scale = gf_mul(discrepancy, gf_inv(last_discrepancy))
        candidate = locator ^ gf_mul(scale[:, None], shifted)

        grow = nonzero & (2 * degree <= step)
        previous = np.where(grow[:, None], locator, previous)
        last_discrepancy = np.where(grow, discrepancy, last_discrepancy)
        degree = np.where(grow, step + 1 - degree, degree)
        shift = np.where(grow, 1, shift + 1)
        locator = np.where(nonzero[:, None], candidate, locator)

    return locator, degree


# Exponents of alpha^(-d*i) for the degrees of positions 0..959
_INV_EXPONENTS = (-np.outer(np.arange(5), DEGREES)) % ORDER


def decode(syn, code, chunk=2048):
    """Bounded-distance decode of codewords given by their syndromes.

    Returns (status, positions) with positions padded by -1 to four columns.
    """
    syn = np.asarray(syn, dtype=np.int64).reshape(-1, 4)
    t = T_OF_CODE[code]
    count = syn.shape[0]
    status = np.full(count, DEC_FAILED, dtype=np.int64)
    positions = np.full((count, 4), -1, dtype=np.int64)

    clean = syndrome_zero(syn, code)
    status[clean] = DEC_CLEAN
    todo = np.nonzero(~clean)[0]

    for start in range(0, todo.size, chunk):
        index = todo[start:start + chunk]
        locator, degree = _berlekamp_massey(syn[index, :t], t)
        usable = (degree <= t) & (degree > 0)
        index, locator, degree = index[usable], locator[usable], degree[usable]

        # Evaluate the locator at the inverse of every real position
        value = np.zeros((index.size, CW_LEN), dtype=np.int64)
        for power in range(t + 1):
            coefficient = locator[:, power]
            term = EXP[LOG[coefficient][:, None] + _INV_EXPONENTS[power][None, :]]
            value ^= np.where((coefficient != 0)[:, None], term, 0)
        roots = value == 0

        # Accept only when every root is a distinct real position
        good = roots.sum(axis=1) == degree
        used = 3 if t == 3 else 4
        for offset in np.nonzero(good)[0]:
            found = np.nonzero(roots[offset])[0]
            word = index[offset]
            if not np.array_equal(syndromes_of_positions(found)[:used], syn[word, :used]):
                raise AssertionError("locator roots do not reproduce the syndromes")
            positions[word, :found.size] = found
            status[word] = DEC_CORRECTED

    return status, positions
