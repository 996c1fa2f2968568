import numpy as np

CRC_NONE = 0
CRC_16 = 1
CRC_32 = 2

CRC_POLY = {CRC_16: (16, 0x1021), CRC_32: (32, 0x04C11DB7)}


def crc_width(mode):
    return CRC_POLY[mode][0] if mode in CRC_POLY else 0


def crc_ones(mode):
    return (1 << crc_width(mode)) - 1


def crc_register(bits, mode, start=None):
    """Shift bits (..., n) through the CRC register, MSB first; start defaults to all ones."""
    width, poly = CRC_POLY[mode]
    mask = (1 << width) - 1
    bits = np.asarray(bits, dtype=np.int64)
    shape = bits.shape[:-1]
    if start is None:
        start = mask
    reg = np.broadcast_to(np.asarray(start, dtype=np.int64), shape).copy()
    for index in range(bits.shape[-1]):
        feedback = bits[..., index] ^ ((reg >> (width - 1)) & 1)
        reg = ((reg << 1) & mask) ^ (feedback * poly)
    return reg


def crc_check(bits, mode):
    """True where the whole block checks (register zero after all bits, all-ones start)."""
    return crc_register(bits, mode) == 0


def crc_append(data_bits, mode):
    """Append R[c-1] .. R[0] of the register over the data, so the block checks."""
    width = crc_width(mode)
    data_bits = np.asarray(data_bits, dtype=np.uint8)
    reg = crc_register(data_bits, mode)
    tail = np.stack([(reg >> (width - 1 - i)) & 1 for i in range(width)], axis=-1)
    return np.concatenate([data_bits, tail.astype(np.uint8)], axis=-1)


def x_power_mod(power, mode):
    """x^power mod G, the factor of the job record."""
    width, poly = CRC_POLY[mode]
    mask = (1 << width) - 1
    reg = 1
    for _ in range(power):
        top = (reg >> (width - 1)) & 1
        reg = ((reg << 1) & mask) ^ (poly if top else 0)
    return reg


def mul_mod(value, factor, mode):
    """value(x) factor(x) mod G, vectorized over value."""
    width, poly = CRC_POLY[mode]
    mask = (1 << width) - 1
    value = np.asarray(value, dtype=np.int64)
    acc = np.zeros_like(value)
    for bit in range(width - 1, -1, -1):
        top = (acc >> (width - 1)) & 1
        acc = ((acc << 1) & mask) ^ (top * poly)
        if (factor >> bit) & 1:
            acc = acc ^ value
    return acc


def crc_fold(remainders, window_lengths, mode):
    """Fold per-window remainders (..., W_eff); window 0 must have started at all ones."""
    remainders = np.asarray(remainders, dtype=np.int64)
    result = remainders[..., 0].copy()
    for window in range(1, remainders.shape[-1]):
        factor = x_power_mod(2 * window_lengths[window], mode)
        result = mul_mod(result, factor, mode) ^ remainders[..., window]
    return result
