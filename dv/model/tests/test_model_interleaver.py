import itertools

import numpy as np

from gr_model import arp_permutation, arp_residues, permutation_legal
from gr_model.interleaver import arp_offsets

EXAMPLE_PI = [1, 20, 11, 6, 21, 16, 7, 2, 17, 12, 3, 22,
              13, 8, 23, 18, 9, 4, 19, 14, 5, 0, 15, 10]


def test_worked_example():
    assert arp_offsets(24, 2, 0, 2) == (0, 14, 0, 14)
    assert arp_residues(24, 5, 2, 0, 2) == (1, 0, 3, 2)
    pi, swap = arp_permutation(24, 5, 2, 0, 2)
    assert pi.tolist() == EXAMPLE_PI
    assert np.flatnonzero(swap).tolist() == list(range(0, 24, 2))
    assert permutation_legal(24, 5, 2, 0, 2)


def test_rule_matches_bijection_exhaustive():
    n = 16
    for p0, p1, p2, p3 in itertools.product(range(1, n), range(n), range(n), range(n)):
        pi, _ = arp_permutation(n, p0, p1, p2, p3)
        bijective = np.unique(pi).size == n
        if np.gcd(p0, n) == 1:
            assert permutation_legal(n, p0, p1, p2, p3) == bijective
        else:
            assert not permutation_legal(n, p0, p1, p2, p3)


def test_rule_matches_bijection_random():
    rng = np.random.default_rng(7)
    checked = 0
    for _ in range(3000):
        n = 4 * int(rng.integers(4, 1025))
        p0 = int(rng.integers(1, n))
        if np.gcd(p0, n) != 1:
            continue
        p1, p2, p3 = (int(v) for v in rng.integers(0, n, 3))
        pi, _ = arp_permutation(n, p0, p1, p2, p3)
        assert permutation_legal(n, p0, p1, p2, p3) == (np.unique(pi).size == n)
        checked += 1
    assert checked > 1000
