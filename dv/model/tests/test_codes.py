# ==============================================================================
# test_codes.py : Golay pair, SFD, codesets and scrambler
# ==============================================================================

import numpy as np
import pytest

from mub_model import codes


# ------------------------------------------------------------------------------
# Golay pair
# ------------------------------------------------------------------------------
def test_golay_chips_are_binary():
    a, b = codes.golay_pair()
    assert len(a) == 512 and len(b) == 512
    assert set(np.unique(a)) == {-1, 1}
    assert set(np.unique(b)) == {-1, 1}
    assert not np.array_equal(a, b)


def test_golay_summed_autocorrelation_is_delta():
    a, b = codes.golay_pair()
    summed = np.correlate(a, a, "full") + np.correlate(b, b, "full")
    expected = np.zeros(2 * 512 - 1, dtype=np.int64)
    expected[511] = 1024
    assert np.array_equal(summed, expected)


def test_golay_a_is_concatenation_of_stage_eight():
    a, _ = codes.golay_pair()
    a8, b8 = codes.golay_stage(8)
    assert np.array_equal(a[:256], a8[:256])
    assert np.array_equal(a[256:], b8[:256])


def test_golay_first_stage_values():
    # Stage 1 (D = 1, W = +1) gives a = [1, 1], b = [1, -1]
    a1, b1 = codes.golay_stage(1)
    assert list(a1[:2]) == [1, 1] and list(b1[:2]) == [1, -1]
    assert not a1[2:].any() and not b1[2:].any()


def recursive_pair(delays, weights):
    """Plain-list construction, with sequences zero outside their support."""
    a = {0: 1}
    b = {0: 1}
    for delay, weight in zip(delays, weights):
        support = set(a) | {n + delay for n in b}
        a, b = ({n: a.get(n, 0) + weight * b.get(n - delay, 0) for n in support},
                {n: a.get(n, 0) - weight * b.get(n - delay, 0) for n in support})
    return [a[n] for n in range(512)], [b[n] for n in range(512)]


def test_golay_matches_seed_table():
    delays = (1, 8, 2, 32, 4, 64, 16, 128, 256)
    weights = (+1, +1, -1, +1, -1, +1, +1, -1, +1)
    a, b = codes.golay_pair()
    expected_a, expected_b = recursive_pair(delays, weights)
    assert list(a) == expected_a
    assert list(b) == expected_b

    # Another delay order gives another pair, so the seed is really used
    other_a, _ = recursive_pair((8, 1) + delays[2:], weights)
    assert other_a != expected_a


# ------------------------------------------------------------------------------
# Pair alternation and SFD
# ------------------------------------------------------------------------------
def test_pair_alternation_and_sfd_signs():
    a, b = codes.golay_pair()
    n_rep = 16
    for k in range(n_rep + 8):
        chips = codes.pair_chips(k, n_rep)
        sign = 1 if k < n_rep else codes.SFD_SIGNS[k - n_rep]
        alternation = (-1) ** k
        assert np.array_equal(chips[:512], sign * a)
        assert np.array_equal(chips[512:], sign * alternation * b)


def test_sfd_pattern_correlation():
    pattern = np.array([-1, 1, -1, 1, 1, -1, -1, -1])
    assert tuple(pattern) == codes.SFD_SIGNS
    assert int(pattern @ pattern) == 8
    for preamble_pairs in range(1, 8):
        window = np.concatenate([np.ones(preamble_pairs, dtype=np.int64),
                                 pattern[:8 - preamble_pairs]])
        assert abs(int(pattern @ window)) <= 2, preamble_pairs


def test_sfd_pattern_from_model_pair_signs():
    n_rep = 20
    signs = np.array([codes.pair_sign(k, n_rep) for k in range(n_rep + 8)])
    pattern = signs[n_rep:]
    scores = [int(pattern @ signs[start:start + 8]) for start in range(n_rep + 1)]
    assert scores[-1] == 8
    assert max(abs(score) for score in scores[:-1]) <= 2


# ------------------------------------------------------------------------------
# CCDM codeset
# ------------------------------------------------------------------------------
def doubling_codeset():
    """c^(K+1)_(2m+u, 2j+v) = [c^(K)_(m,j), (-1)^(u+v) c^(K)_(m,j)] from [1]."""
    sets = {(0, 0): np.array([1])}
    for _ in range(3):
        grown = {}
        for (m, j), sequence in sets.items():
            for u in (0, 1):
                for v in (0, 1):
                    grown[(2 * m + u, 2 * j + v)] = np.concatenate(
                        [sequence, (-1) ** (u + v) * sequence])
        sets = grown
    return sets


def test_codeset_closed_form_matches_doubling():
    sets = doubling_codeset()
    for m in range(8):
        for j in range(8):
            assert np.array_equal(codes.ccc_sequence(m, j), sets[(m, j)]), (m, j)


def test_codeset_sets_are_complementary():
    for m in range(8):
        summed = sum(np.correlate(codes.ccc_sequence(m, j), codes.ccc_sequence(m, j), "full")
                     for j in range(8))
        expected = np.zeros(15, dtype=np.int64)
        expected[7] = 64
        assert np.array_equal(summed, expected), m
        for other in range(8):
            if other != m:
                cross = sum(np.correlate(codes.ccc_sequence(m, j),
                                         codes.ccc_sequence(other, j), "full")
                            for j in range(8))
                assert not cross.any(), (m, other)


def test_codeset_matrix_orthogonal():
    matrix = codes.codeset_matrix()
    assert matrix.shape == (96, 96)
    assert np.array_equal(matrix.T @ matrix, 64 * np.eye(96, dtype=np.int64))


def test_codeset_matrix_structure():
    matrix = codes.codeset_matrix()
    assert set(np.unique(matrix)) == {-1, 0, 1}
    assert np.all(np.count_nonzero(matrix, axis=0) == 64)
    assert np.all(np.count_nonzero(matrix, axis=1) == 64)
    sets = doubling_codeset()
    for i in (0, 7, 8, 45, 95):
        m, shift = i % 8, 8 * (i // 8)
        column = np.zeros(96, dtype=np.int64)
        for r in range(8):
            for j in range(8):
                column[(8 * r + j + shift) % 96] = sets[(m, j)][r]
        assert np.array_equal(matrix[:, i], column), i


# ------------------------------------------------------------------------------
# MCIDS codeset and scrambler
# ------------------------------------------------------------------------------
def test_hadamard_is_sylvester():
    sylvester = np.array([[1]])
    while len(sylvester) < 16:
        sylvester = np.block([[sylvester, sylvester], [sylvester, -sylvester]])
    assert np.array_equal(codes.hadamard(), sylvester)


def test_scrambler_first_40_values():
    expected = "1111111111111000000000000001000000000000"
    assert "".join(str(x) for x in codes.scrambler_sequence(40)) == expected


@pytest.mark.parametrize("length", [15, 100, 20000])
def test_scrambler_recursion(length):
    x = codes.scrambler_sequence(length).astype(int)
    assert list(x[:15]) == [1] * 13 + [0, 0]
    for n in range(15, length):
        assert x[n] == x[n - 14] ^ x[n - 15]


def test_scrambler_period():
    # 1 + D^14 + D^15 is primitive: period 2^15 - 1 = 7 * 31 * 151
    period = 32767
    x = codes.scrambler_sequence(period + 15)
    assert np.array_equal(x[period:period + 15], x[:15])
    for divisor in (7, 31, 151):
        shorter = period // divisor
        assert not np.array_equal(x[shorter:shorter + 15], x[:15])
