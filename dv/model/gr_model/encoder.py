import numpy as np

from .interleaver import arp_permutation
from .trellis import DEFAULT_CODE

VALUES_PER_COUPLE = 6


def bits_to_couples(bits):
    """(..., 2N) bits to (..., N) symbols z = 2 A + B."""
    bits = np.asarray(bits, dtype=np.int64)
    return 2 * bits[..., 0::2] + bits[..., 1::2]


def couples_to_bits(z):
    z = np.asarray(z, dtype=np.int64)
    bits = np.empty(z.shape[:-1] + (2 * z.shape[-1],), dtype=np.uint8)
    bits[..., 0::2] = z >> 1
    bits[..., 1::2] = z & 1
    return bits


def swap_symbol(z):
    """Exchange x1 and x2 of a symbol (01 <-> 10)."""
    return ((z & 1) << 1) | (z >> 1)


# CONSTITUENT ENCODER

def run_encoder(z, start, code=DEFAULT_CODE):
    """Encode symbols (F, N) from start states (F,); returns final state and parities (F, N, 2)."""
    z = np.asarray(z, dtype=np.int64)
    state = np.broadcast_to(np.asarray(start, dtype=np.int64), z.shape[:1]).copy()
    parity = np.zeros(z.shape + (2,), dtype=np.uint8)
    for k in range(z.shape[1]):
        parity[:, k, 0] = code.parity_y[state, z[:, k]]
        parity[:, k, 1] = code.parity_w[state, z[:, k]]
        state = code.next_state[state, z[:, k]]
    return state, parity


def circular_encode(z, code=DEFAULT_CODE):
    """Two-pass circular encoding; returns circulation state (F,) and parities (F, N, 2)."""
    z = np.atleast_2d(np.asarray(z, dtype=np.int64))
    n = z.shape[1]
    residue = n % code.period
    if residue == 0:
        raise ValueError(f"N = {n} is a multiple of the code period {code.period}")
    final, _ = run_encoder(z, 0, code)
    lookup = np.array(code.circulation_table[residue], dtype=np.int64)
    circ = lookup[final]
    end, parity = run_encoder(z, circ, code)
    if not np.array_equal(end, circ):
        raise AssertionError("circular encoder did not return to its circulation state")
    return circ, parity


def mother_codeword(bits, perm, code=DEFAULT_CODE):
    """Codeword (F, N, 6) in transmission order A, B, Y1, W1, Y2, W2 from data bits (F, 2N)."""
    bits = np.atleast_2d(np.asarray(bits, dtype=np.uint8))
    pi, swap = perm
    z = bits_to_couples(bits)
    _, parity1 = circular_encode(z, code)
    z2 = z[:, pi]
    z2 = np.where(swap[None, :], swap_symbol(z2), z2)
    _, parity2 = circular_encode(z2, code)
    word = np.empty(z.shape + (VALUES_PER_COUPLE,), dtype=np.uint8)
    word[..., 0] = z >> 1
    word[..., 1] = z & 1
    word[..., 2:4] = parity1
    word[..., 4:6] = parity2
    return word


def encode_job(bits, n, p0, p1, p2, p3, code=DEFAULT_CODE):
    return mother_codeword(bits, arp_permutation(n, p0, p1, p2, p3), code)


# PUNCTURING

def mask_bits(mask, mask_len):
    return np.array([(mask >> i) & 1 for i in range(mask_len)], dtype=bool)


def sent_positions(n, mask, mask_len):
    """Mother-codeword positions p = 6k + i that are sent, in increasing order."""
    p = np.arange(VALUES_PER_COUPLE * n)
    return p[mask_bits(mask, mask_len)[p % mask_len]]


def soft_count(n, mask, mask_len):
    """K = floor(6N / M) popcount(mask) + popcount(mask[(6N mod M)-1:0])."""
    total = VALUES_PER_COUPLE * n
    full = mask & ((1 << mask_len) - 1)
    rest = mask & ((1 << (total % mask_len)) - 1)
    return (total // mask_len) * bin(full).count("1") + bin(rest).count("1")


def puncture(codeword, mask, mask_len):
    """(F, N, 6) codeword to (F, K) sent values."""
    codeword = np.asarray(codeword)
    flat = codeword.reshape(codeword.shape[0], -1)
    return flat[:, sent_positions(codeword.shape[1], mask, mask_len)]


def depuncture(soft, n, mask, mask_len):
    """(F, K) soft values to (F, N, 6) int8 with zeros at punctured positions."""
    soft = np.atleast_2d(np.asarray(soft))
    positions = sent_positions(n, mask, mask_len)
    if soft.shape[1] != positions.size:
        raise ValueError(f"expected {positions.size} soft values, got {soft.shape[1]}")
    flat = np.zeros((soft.shape[0], VALUES_PER_COUPLE * n), dtype=soft.dtype)
    flat[:, positions] = soft
    return flat.reshape(soft.shape[0], n, VALUES_PER_COUPLE)
