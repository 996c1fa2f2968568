from math import gcd

import numpy as np


def arp_offsets(n, p1, p2, p3):
    return (0, n // 2 + p1, p2, n // 2 + p3)


def permutation_errors(n, p0, p1, p2, p3):
    """Names of the permutation rules that (N, P0..P3) break; empty when legal."""
    errors = []
    if not 1 <= p0 < n or gcd(p0, n) != 1:
        errors.append("p0")
    if not all(0 <= p < n for p in (p1, p2, p3)):
        errors.append("p_range")
    offsets = arp_offsets(n, p1, p2, p3)
    residues = {(p0 * r + offsets[r] + 1) % 4 for r in range(4)}
    if len(residues) != 4:
        errors.append("p_residues")
    return errors


def permutation_legal(n, p0, p1, p2, p3):
    return n % 4 == 0 and n > 0 and not permutation_errors(n, p0, p1, p2, p3)


def arp_residues(n, p0, p1, p2, p3):
    offsets = arp_offsets(n, p1, p2, p3)
    return tuple((p0 * r + offsets[r] + 1) % 4 for r in range(4))


def arp_permutation(n, p0, p1, p2, p3):
    """pi(j) for j = 0 .. N-1 and the swap flag of each interleaved position."""
    offsets = np.array(arp_offsets(n, p1, p2, p3), dtype=np.int64)
    j = np.arange(n, dtype=np.int64)
    pi = (p0 * j + offsets[j % 4] + 1) % n
    swap = (j % 2) == 0
    return pi, swap
