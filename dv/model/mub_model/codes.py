# ==============================================================================
# codes.py : Golay pair, SFD, codesets and scrambler sequence
# ==============================================================================

import functools

import numpy as np

# ------------------------------------------------------------------------------
# Golay pair
# ------------------------------------------------------------------------------
GOLAY_LENGTH = 512
GOLAY_DELAYS = (1, 8, 2, 32, 4, 64, 16, 128, 256)
GOLAY_WEIGHTS = (+1, +1, -1, +1, -1, +1, +1, -1, +1)


@functools.lru_cache(maxsize=None)
def _golay_stages():
    a = np.zeros(GOLAY_LENGTH, dtype=np.int64)
    b = np.zeros(GOLAY_LENGTH, dtype=np.int64)
    a[0] = 1
    b[0] = 1
    stages = [(a.copy(), b.copy())]

    for delay, weight in zip(GOLAY_DELAYS, GOLAY_WEIGHTS):
        shifted = np.zeros_like(b)
        shifted[delay:] = b[:GOLAY_LENGTH - delay]
        a, b = a + weight * shifted, a - weight * shifted
        stages.append((a.copy(), b.copy()))

    return tuple(stages)


def golay_stage(stage):
    """Return (a, b) after the given number of construction stages (0 to 9)."""
    a, b = _golay_stages()[stage]
    return a.copy(), b.copy()


def golay_pair():
    """Return the preamble pair (a, b) as int arrays of +1 and -1."""
    return golay_stage(len(GOLAY_DELAYS))


# ------------------------------------------------------------------------------
# Pair signs and SFD
# ------------------------------------------------------------------------------
SFD_SIGNS = (-1, +1, -1, +1, +1, -1, -1, -1)
SFD_PAIRS = len(SFD_SIGNS)


def pair_sign(k, n_rep):
    """Whole-pair sign of pair k (1 in the preamble, the SFD pattern after)."""
    if k < n_rep:
        return 1
    return SFD_SIGNS[k - n_rep]


def pair_chips(k, n_rep):
    """Chips of pair k, alternation and SFD sign included."""
    a, b = golay_pair()
    alternation = 1 if k % 2 == 0 else -1
    return pair_sign(k, n_rep) * np.concatenate([a, alternation * b])


def preamble_chips(n_rep):
    """Chips of the preamble and SFD, N_rep + 8 pairs."""
    return np.concatenate([pair_chips(k, n_rep) for k in range(n_rep + SFD_PAIRS)])


# ------------------------------------------------------------------------------
# Complete complementary codeset
# ------------------------------------------------------------------------------
CCDM_SIZE = 96
CCC_SETS = 8
CCC_CHIPS = 8


def reverse3(value):
    return ((value & 1) << 2) | (value & 2) | ((value >> 2) & 1)


def popcount(value):
    return bin(value).count("1")


def ccc_sequence(set_index, sequence_index):
    code = reverse3(set_index ^ sequence_index)
    return np.array([(-1) ** popcount(r & code) for r in range(CCC_CHIPS)],
                    dtype=np.int64)


def spreading_sequence(set_index):
    """Interleaved 96-chip sequence s_m, zero from chip 64 on."""
    sequence = np.zeros(CCDM_SIZE, dtype=np.int64)
    for j in range(CCC_SETS):
        sequence[j:CCC_SETS * CCC_CHIPS:CCC_SETS] = ccc_sequence(set_index, j)
    return sequence


@functools.lru_cache(maxsize=None)
def _codeset_matrix():
    sequences = [spreading_sequence(m) for m in range(CCC_SETS)]
    matrix = np.zeros((CCDM_SIZE, CCDM_SIZE), dtype=np.int64)
    for i in range(CCDM_SIZE):
        matrix[:, i] = np.roll(sequences[i % CCC_SETS], CCC_CHIPS * (i // CCC_SETS))
    matrix.setflags(write=False)
    return matrix


def codeset_matrix():
    """The 96 x 96 matrix C, C[n][i] = s_(i mod 8)[(n - 8 floor(i/8)) mod 96]."""
    return _codeset_matrix()


# ------------------------------------------------------------------------------
# MCIDS Hadamard codeset
# ------------------------------------------------------------------------------
MCIDS_SIZE = 16


@functools.lru_cache(maxsize=None)
def _hadamard():
    matrix = np.array([[(-1) ** popcount(j & m) for m in range(MCIDS_SIZE)]
                       for j in range(MCIDS_SIZE)], dtype=np.int64)
    matrix.setflags(write=False)
    return matrix


def hadamard():
    """B[j][m] = (-1)^popcount(j AND m)."""
    return _hadamard()


# ------------------------------------------------------------------------------
# Scrambler
# ------------------------------------------------------------------------------
SCRAMBLER_INIT = (1,) * 13 + (0, 0)
_scrambler_cache = np.array(SCRAMBLER_INIT, dtype=np.uint8)


def scrambler_sequence(length):
    """First length values of x (1 + D^14 + D^15)."""
    global _scrambler_cache
    if length > len(_scrambler_cache):
        grown = np.zeros(max(length, 2 * len(_scrambler_cache)), dtype=np.uint8)
        grown[:len(_scrambler_cache)] = _scrambler_cache
        for n in range(len(_scrambler_cache), len(grown)):
            grown[n] = grown[n - 14] ^ grown[n - 15]
        _scrambler_cache = grown
    return _scrambler_cache[:length].copy()
