import numpy as np


def round_shift(x, s):
    """round(x / 2^s) with halves rounded up, for s >= 1; x >> s for s = 0."""
    if isinstance(x, np.ndarray):
        x = x.astype(np.int64)
        return (x + (1 << (s - 1))) >> s if s > 0 else x
    return (int(x) + (1 << (s - 1))) >> s if s > 0 else int(x)


def sat(x, width):
    """Clip to the two's complement range of width bits."""
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, low, high).astype(np.int64)
    return min(max(int(x), low), high)


def wrap(x, width):
    """Two's complement value of the low width bits."""
    mask = (1 << width) - 1
    half = 1 << (width - 1)
    if isinstance(x, np.ndarray):
        x = x.astype(np.int64) & mask
        return np.where(x >= half, x - (1 << width), x)
    x = int(x) & mask
    return x - (1 << width) if x >= half else x


def unsigned(x, width):
    """Low width bits as an unsigned value."""
    if isinstance(x, np.ndarray):
        return x.astype(np.int64) & ((1 << width) - 1)
    return int(x) & ((1 << width) - 1)


def as_iq(samples):
    """Integer (n, 2) array of (I, Q) from an (n, 2) array or a complex array of integers."""
    samples = np.asarray(samples)
    if np.iscomplexobj(samples):
        return np.stack([np.rint(samples.real), np.rint(samples.imag)], axis=-1).astype(np.int64)
    if samples.ndim != 2 or samples.shape[1] != 2:
        raise ValueError("samples must be (n, 2) with columns I and Q, or complex")
    return samples.astype(np.int64)
