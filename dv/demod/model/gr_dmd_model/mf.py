import numpy as np

from .fixed import as_iq, round_shift, sat, wrap

MF_COEFS = 17
MF_TAPS = 33
MF_DELAY = 16
MF_BASE_SHIFT = 10
SAMPLE_WIDTH = 12
COEF_WIDTH = 16


def mf_taps(coefs):
    """The 33 taps h[0] .. h[32] from c[0] .. c[16] (signed, or 16-bit register values)."""
    coefs = wrap(np.asarray(coefs, dtype=np.int64), COEF_WIDTH)
    if coefs.shape != (MF_COEFS,):
        raise ValueError(f"expected {MF_COEFS} coefficients")
    return np.concatenate([coefs, coefs[-2::-1]])


def matched_filter(samples, coefs, mf_shift):
    """Filtered samples of one carrier.

    samples: the carrier's input samples from index 0 (after reset), (n, 2) integers with
    columns I and Q (16-bit), or a complex array of integers. coefs: c[0] .. c[16].
    mf_shift: CTRL.MF_SHIFT (0 .. 15). Returns an int64 (n, 2) array: filtered sample n
    is sat_12(round(acc[n] / 2^(10 + MF_SHIFT))), centred on input n - 16.
    """
    x = as_iq(samples)
    taps = mf_taps(coefs)
    n = x.shape[0]
    out = np.empty((n, 2), dtype=np.int64)
    for rail in range(2):
        # integer convolution is exact: |acc| < 33 x 2^15 x 2^15
        acc = np.convolve(x[:, rail], taps)[:n]
        out[:, rail] = sat(round_shift(acc, MF_BASE_SHIFT + int(mf_shift)), SAMPLE_WIDTH)
    return out


def ring_words(filtered):
    """Ring words (even, odd) of a filtered sequence: word w holds samples 2w and 2w + 1."""
    filtered = np.asarray(filtered)
    words = filtered.shape[0] // 2
    return filtered[:2 * words].reshape(words, 2, 2)
