import numpy as np

from .fixed import as_iq, round_shift, sat

QPSK, PSK8, QAM16 = 0, 1, 2
MODULATIONS = (QPSK, PSK8, QAM16)
BITS_PER_SYMBOL = {QPSK: 2, PSK8: 3, QAM16: 4}

SOFT_WIDTH = 8
LANES = 8
LLR_SHIFT = 16

_PSK8_POSITIONS = np.array([(334, 139), (139, 334), (-139, 334), (-334, 139),
                            (-334, -139), (-139, -334), (139, -334), (334, -139)], dtype=np.int64)


def _build(modulation):
    m = BITS_PER_SYMBOL[modulation]
    labels = np.arange(1 << m)
    bits = (labels[:, None] >> (m - 1 - np.arange(m))[None, :]) & 1  # b0 is the label's MSB
    if modulation == QPSK:
        points = 256 * (1 - 2 * bits)
    elif modulation == PSK8:
        position = np.empty(8, dtype=np.int64)
        for k in range(8):
            position[k ^ (k >> 1)] = k
        points = _PSK8_POSITIONS[position]
    else:
        def level(sign, outer):
            return (1 - 2 * sign) * np.where(outer == 1, 342, 114)
        points = np.stack([level(bits[:, 0], bits[:, 2]), level(bits[:, 1], bits[:, 3])], axis=1)
    return points.astype(np.int64), bits.astype(np.int64)


_TABLES = {mod: _build(mod) for mod in MODULATIONS}


def constellation(modulation):
    """(points, bits): integer points (2^m, 2) at the symbol scale and their labels (2^m, m).

    Row L is label L = b0 b1 .. b(m-1) read as a binary number, b0 first.
    """
    points, bits = _TABLES[int(modulation)]
    return points.copy(), bits.copy()


def map_bits(bits, modulation):
    """Integer points (n, 2) of a vector of n x m bits, b0 of each symbol first."""
    m = BITS_PER_SYMBOL[int(modulation)]
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, m)
    labels = bits @ (1 << (m - 1 - np.arange(m)))
    return _TABLES[int(modulation)][0][labels]


def max_log_metrics(symbols, modulation):
    """D_b = min over b = 0 of |y - s|^2 minus min over b = 1, exact, shape (n, m)."""
    y = as_iq(symbols)
    points, bits = _TABLES[int(modulation)]
    distance = ((y[:, None, :] - points[None, :, :]) ** 2).sum(axis=2)
    m = bits.shape[1]
    metrics = np.empty((y.shape[0], m), dtype=np.int64)
    for b in range(m):
        zero = distance[:, bits[:, b] == 0].min(axis=1)
        one = distance[:, bits[:, b] == 1].min(axis=1)
        metrics[:, b] = zero - one
    return metrics


def soft_values(symbols, modulation, llr_scale):
    """Soft values of a symbol sequence in symbol order and bit order, int64 (n x m,).

    symbols: (n, 2) integer (yI, yQ) of the tracker (12 bits a rail). llr_scale: 0 .. 255 in
    sixteenths. v = sat_8(round(D x a / 2^16)), positive favouring a one.
    """
    metrics = max_log_metrics(symbols, modulation)
    return sat(round_shift(metrics * int(llr_scale), LLR_SHIFT), SOFT_WIDTH).reshape(-1)


def pack_beats(values):
    """Beats of a burst: (lanes (beats, 8) int64, keep (beats,) int) with value 8j + k in lane k.

    Every beat but the last has TKEEP 0xFF, the last marks its valid lanes from lane 0 up and
    its invalid lanes are zero.
    """
    values = np.asarray(values, dtype=np.int64).reshape(-1)
    beats = -(-values.size // LANES)
    lanes = np.zeros(beats * LANES, dtype=np.int64)
    lanes[:values.size] = values
    keep = np.full(beats, 0xFF, dtype=np.int64)
    if beats and values.size % LANES:
        keep[-1] = (1 << (values.size % LANES)) - 1
    return lanes.reshape(beats, LANES), keep


def beat_tdata(lanes):
    """64-bit TDATA of one beat, lane k in bits 8k + 7 .. 8k."""
    word = 0
    for k, value in enumerate(np.asarray(lanes).tolist()):
        word |= (int(value) & 0xFF) << (8 * k)
    return word
