import numpy as np
import pytest

from gr_model import (CRC_16, CRC_32, DEFAULT_CODE, arp_permutation, crc_append, crc_check,
                      crc_fold, crc_register, depuncture, encode_job, mul_mod, puncture,
                      sent_positions, soft_count, x_power_mod)
from gr_model.encoder import bits_to_couples, run_encoder, swap_symbol


def ascii_bits(text):
    return np.array([(byte >> (7 - i)) & 1 for byte in text.encode() for i in range(8)],
                    dtype=np.uint8)


def test_crc_check_values():
    # all-ones start, MSB first, no final inversion: the CCITT-FALSE and MPEG-2 check values
    bits = ascii_bits("123456789")
    assert crc_register(bits, CRC_16) == 0x29B1
    assert crc_register(bits, CRC_32) == 0x0376E6E7


@pytest.mark.parametrize("mode", [CRC_16, CRC_32])
def test_crc_round_trip(mode):
    rng = np.random.default_rng(mode)
    width = 16 if mode == CRC_16 else 32
    data = rng.integers(0, 2, size=(50, 2 * 48 - width)).astype(np.uint8)
    block = crc_append(data, mode)
    assert block.shape == (50, 96)
    assert np.all(crc_check(block, mode))
    flipped = block.copy()
    flipped[np.arange(50), rng.integers(0, 96, 50)] ^= 1
    assert not np.any(crc_check(flipped, mode))


@pytest.mark.parametrize("mode", [CRC_16, CRC_32])
def test_all_zero_block_fails(mode):
    assert not crc_check(np.zeros(2 * 424, dtype=np.uint8), mode)


@pytest.mark.parametrize("mode", [CRC_16, CRC_32])
def test_fold_equals_block_crc(mode):
    rng = np.random.default_rng(11 + mode)
    for lengths in ([56] * 7 + [32], [512] * 8, [4, 4, 4, 4], [20]):
        bits = rng.integers(0, 2, size=(20, 2 * sum(lengths))).astype(np.uint8)
        edges = np.cumsum([0] + [2 * length for length in lengths])
        ones = (1 << (16 if mode == CRC_16 else 32)) - 1
        parts = np.stack([crc_register(bits[:, a:b], mode, ones if w == 0 else 0)
                          for w, (a, b) in enumerate(zip(edges[:-1], edges[1:]))], axis=1)
        assert np.array_equal(crc_fold(parts, lengths, mode), crc_register(bits, mode))


def test_x_power_and_multiply():
    for mode in (CRC_16, CRC_32):
        width = 16 if mode == CRC_16 else 32
        assert x_power_mod(width - 1, mode) == 1 << (width - 1)
        product = mul_mod(np.array([x_power_mod(37, mode)]), x_power_mod(100, mode), mode)
        assert product[0] == x_power_mod(137, mode)


def test_soft_count_formula():
    rng = np.random.default_rng(5)
    for _ in range(300):
        n = 4 * int(rng.integers(4, 1025))
        mask_len = int(rng.integers(1, 33))
        mask = int(rng.integers(0, 1 << 32))
        assert soft_count(n, mask, mask_len) == sent_positions(n, mask, mask_len).size
    assert soft_count(424, 0, 12) == 0


def test_rate_masks():
    assert soft_count(424, 0x5D7, 12) == 4 * 424   # A, B, Y1, Y2 every couple
    assert soft_count(424, 0x4C7, 12) == 3 * 424   # the example mask is rate 2/3
    assert soft_count(424, 0x3F, 6) == 6 * 424


def test_puncture_round_trip():
    rng = np.random.default_rng(9)
    n, mask, mask_len = 52, 0x1B5E3, 19
    codeword = rng.integers(0, 2, size=(4, n, 6))
    sent = puncture(codeword, mask, mask_len)
    assert sent.shape == (4, soft_count(n, mask, mask_len))
    soft = np.where(sent == 1, 100, -100).astype(np.int8)
    rebuilt = depuncture(soft, n, mask, mask_len)
    assert rebuilt.dtype == np.int8
    flat_mask = np.zeros(6 * n, dtype=bool)
    flat_mask[sent_positions(n, mask, mask_len)] = True
    flat = rebuilt.reshape(4, -1)
    assert np.all(flat[:, ~flat_mask] == 0)
    assert np.array_equal(flat[:, flat_mask] > 0, codeword.reshape(4, -1)[:, flat_mask] == 1)


def test_codeword_layout():
    rng = np.random.default_rng(3)
    n = 24
    bits = rng.integers(0, 2, size=(3, 2 * n)).astype(np.uint8)
    word = encode_job(bits, n, 5, 2, 0, 2)
    assert np.array_equal(word[..., 0], bits[:, 0::2])
    assert np.array_equal(word[..., 1], bits[:, 1::2])
    # the second encoder sees pi(j), swapped at even j
    pi, swap = arp_permutation(n, 5, 2, 0, 2)
    z2 = bits_to_couples(bits)[:, pi]
    z2 = np.where(swap, swap_symbol(z2), z2)
    start = np.array([DEFAULT_CODE.circulation_table[n % 7][s]
                      for s in run_encoder(z2, 0)[0]])
    end, parity = run_encoder(z2, start)
    assert np.array_equal(end, start)
    assert np.array_equal(word[..., 4:6], parity)
