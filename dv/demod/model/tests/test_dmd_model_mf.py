import numpy as np
import pytest

from gr_dmd_model import matched_filter, mf_coefficients, mf_taps, ring_words


def reference_filter(x, coefs, mf_shift):
    """The specification's formula term by term, in Python integers."""
    taps = [coefs[k] if k <= 16 else coefs[32 - k] for k in range(33)]
    shift = 10 + mf_shift
    out = []
    for n in range(len(x)):
        acc = sum(taps[k] * int(x[n - k]) for k in range(33) if n - k >= 0)
        value = (acc + (1 << (shift - 1))) >> shift
        out.append(min(max(value, -2048), 2047))
    return np.array(out)


@pytest.mark.parametrize("mf_shift", [0, 6, 15])
def test_mf_against_formula(mf_shift):
    rng = np.random.default_rng(mf_shift)
    coefs = rng.integers(-32768, 32768, 17)
    x = rng.integers(-32768, 32768, (300, 2))
    x[:8] = [[32767, -32768]] * 8
    y = matched_filter(x, coefs, mf_shift)
    for rail in range(2):
        assert np.array_equal(y[:, rail], reference_filter(x[:, rail], coefs, mf_shift))


def test_mf_against_convolve():
    rng = np.random.default_rng(7)
    coefs = mf_coefficients()
    x = rng.integers(-3000, 3000, (500, 2))
    y = matched_filter(x, coefs, 6)
    acc = np.convolve(x[:, 0].astype(float), mf_taps(coefs).astype(float))[:500]
    expect = np.clip(np.floor(acc / 2 ** 16 + 0.5), -2048, 2047)
    assert np.array_equal(y[:, 0], expect)


def test_mf_register_values_and_symmetry():
    coefs = np.arange(17) * 1000 - 8000
    taps = mf_taps(coefs & 0xFFFF)
    assert taps[:17].tolist() == coefs.tolist()
    assert np.array_equal(taps, taps[::-1])
    assert taps.size == 33


def test_mf_impulse_and_halves():
    coefs = np.zeros(17, dtype=np.int64)
    coefs[16] = 1 << 10
    x = np.zeros((40, 2), dtype=np.int64)
    x[3] = [5, -5]
    y = matched_filter(x, coefs, 1)
    # 5 / 2 rounds to 3 and -5 / 2 to -2: halves go up
    assert y[19].tolist() == [3, -2]
    assert np.count_nonzero(y) == 2
    coefs[16], coefs[0] = 0, 1 << 10
    y = matched_filter(x, coefs, 0)
    assert y[3].tolist() == [5, -5] and y[35].tolist() == [5, -5]


def test_ring_words():
    filtered = np.arange(20).reshape(10, 2)
    words = ring_words(filtered)
    assert words.shape == (5, 2, 2)
    assert words[2, 0].tolist() == [8, 9] and words[2, 1].tolist() == [10, 11]
