import math

import numpy as np

from .records import SEGMENT_LEN, AcqResponse

INDEX_MASK = (1 << 32) - 1
CORR_SHIFT = 5  # bits the metric drops from each rail of C_g
ANGLE_BITS = 24
CORDIC_WIDTH = 22
CORDIC_STAGES = 15

CORDIC_TABLE = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
                2608, 1304, 652, 326, 163)

COS_TABLE_QUARTER = (
    16384, 16379, 16364, 16340, 16305, 16261, 16207, 16143, 16069, 15986, 15893, 15791, 15679,
    15557, 15426, 15286, 15137, 14978, 14811, 14635, 14449, 14256, 14053, 13842, 13623, 13395,
    13160, 12916, 12665, 12406, 12140, 11866, 11585, 11297, 11003, 10702, 10394, 10080, 9760,
    9434, 9102, 8765, 8423, 8076, 7723, 7366, 7005, 6639, 6270, 5897, 5520, 5139,
    4756, 4370, 3981, 3590, 3196, 2801, 2404, 2006, 1606, 1205, 804, 402, 0)

# RG[G] = round(2^16 / sqrt(G)) and SG[G] = round(2^14 sqrt(G)) for G = 2 .. 8
SEGMENT_AMPLITUDE = {2: 46341, 3: 37837, 4: 32768, 5: 29309, 6: 26755, 7: 24770, 8: 23170}
SEGMENT_GAIN = {2: 23170, 3: 28378, 4: 32768, 5: 36636, 6: 40132, 7: 43348, 8: 46341}

GAIN_MAX = 65535


def _cos_table():
    table = [0] * 256
    for k in range(65):
        table[k] = COS_TABLE_QUARTER[k]
        table[(256 - k) % 256] = COS_TABLE_QUARTER[k]
        table[128 - k] = -COS_TABLE_QUARTER[k]
        table[128 + k] = -COS_TABLE_QUARTER[k]
    return tuple(table)


COS_TABLE = _cos_table()
SIN_TABLE = tuple(COS_TABLE[(k - 64) % 256] for k in range(256))

SQRT_TABLE = {i: (math.isqrt((1 << 18) * i) + 1) >> 1 for i in range(64, 257)}
RSQRT_TABLE = {i: (math.isqrt((1 << 38) // i) + 1) >> 1 for i in range(64, 257)}


# ANGLES

def vector_angle(x_in, y_in):
    """vec(X, Y): the CORDIC angle of an integer vector in 2^-24 cycle, 0 .. 2^24 - 1."""
    x_in, y_in = int(x_in), int(y_in)
    if x_in == 0 and y_in == 0:
        return 0
    z = 0
    if x_in < 0:
        x_in, y_in = -x_in, -y_in
        z = 1 << (ANGLE_BITS - 1)
    b = max(abs(x_in), abs(y_in)).bit_length()
    if b > CORDIC_WIDTH:
        x, y = x_in >> (b - CORDIC_WIDTH), y_in >> (b - CORDIC_WIDTH)
    else:
        x, y = x_in << (CORDIC_WIDTH - b), y_in << (CORDIC_WIDTH - b)
    for i in range(CORDIC_STAGES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_TABLE[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_TABLE[i]
    return z % (1 << ANGLE_BITS)


def signed_angle(angle):
    """An angle of 24 bits read as signed, -2^23 .. 2^23 - 1."""
    return angle - (1 << ANGLE_BITS) if angle >= 1 << (ANGLE_BITS - 1) else angle


# CORRELATION

def preamble_rails(codes):
    """aI, aQ of preamble codes (bit 0 the I sign, bit 1 the Q sign, a clear bit +1)."""
    codes = np.asarray(codes, dtype=np.int64)
    return 1 - 2 * (codes & 1), 1 - 2 * ((codes >> 1) & 1)


def segment_correlations(filtered, centre, half_window, codes, base=0):
    """C_g(t) for t = -2H - 1 .. 2H + 1: arrays CI, CQ of shape (4H + 3, G), int64.

    filtered[i] is filtered sample base + i; indices are modulo 2^32.
    """
    x = np.asarray(filtered, dtype=np.int64)
    a_i, a_q = preamble_rails(codes)
    p_count = len(a_i)
    segments = p_count // SEGMENT_LEN
    offsets = np.arange(-2 * half_window - 1, 2 * half_window + 2)
    first = (int(centre) - int(base)) & INDEX_MASK
    index = first + offsets[:, None] + 2 * np.arange(p_count)[None, :]
    if index.min() < 0 or index.max() >= x.shape[0]:
        raise IndexError("the search region is not inside the filtered samples given")
    x_i, x_q = x[index, 0], x[index, 1]
    t_i = a_i * x_i + a_q * x_q
    t_q = a_i * x_q - a_q * x_i
    c_i = t_i.reshape(len(offsets), segments, SEGMENT_LEN).sum(axis=2)
    c_q = t_q.reshape(len(offsets), segments, SEGMENT_LEN).sum(axis=2)
    return c_i, c_q


def rounded_correlations(c_i, c_q):
    """B_g(t) = (C_g(t) + 2^(S-1)) >> S on each rail, S = CORR_SHIFT."""
    half = (1 << CORR_SHIFT) >> 1
    return (np.asarray(c_i) + half) >> CORR_SHIFT, (np.asarray(c_q) + half) >> CORR_SHIFT


def energies(c_i, c_q):
    """E(t) = sum over segments of BI^2 + BQ^2, scaled by 2^(2S)."""
    b_i, b_q = rounded_correlations(c_i, c_q)
    return (b_i * b_i + b_q * b_q).sum(axis=1) << (2 * CORR_SHIFT)


def neighbour_products(c_i, c_q):
    """(ZI, ZQ) of each offset: the sum of C_(g+1) conj(C_g) over neighbouring segments."""
    z_i = (c_i[:, 1:] * c_i[:, :-1] + c_q[:, 1:] * c_q[:, :-1]).sum(axis=1)
    z_q = (c_q[:, 1:] * c_i[:, :-1] - c_i[:, 1:] * c_q[:, :-1]).sum(axis=1)
    return z_i, z_q


def magnitude(z_i, z_q):
    """Y = max(U, U - (U >> 3) + (W >> 1)), U and W the larger and smaller of |ZI| and |ZQ|."""
    a, b = np.abs(z_i), np.abs(z_q)
    u, w = np.maximum(a, b), np.minimum(a, b)
    return np.maximum(u, u - (u >> 3) + (w >> 1))


def metrics(c_i, c_q):
    """M(t) = (E(t) + 2 Y(t) x 2^(2S)) >> 3, Y from the neighbour products of the B_g."""
    y = magnitude(*neighbour_products(*rounded_correlations(c_i, c_q)))
    return (energies(c_i, c_q) + (y << (2 * CORR_SHIFT + 1))) >> 3


# ESTIMATES

def timing_offset(m_minus, m_peak, m_plus):
    """d in 2^-16 sample from the parabola through the metrics around the peak.

    At a window edge the neighbour beyond the window can exceed the peak (D <= |n|), and
    then the estimate moves half a sample towards it.
    """
    n = int(m_plus) - int(m_minus)
    d = 2 * int(m_peak) - int(m_minus) - int(m_plus)
    if n == 0:
        return 0
    q = 1 << 15 if d <= abs(n) else (abs(n) << 15) // d
    return q if n > 0 else -q


def interpolation_weight(m_minus, m_peak, m_plus):
    """(m, side): C'_g lies m / 16 of a sample from the peak towards offset T + side.

    m = min(8, floor((16 |n| + D) / (2 D))), close to 16 |d| / 2^16 rounded. A neighbour
    beyond the window above the peak (D <= 0) gives m = 8. With n = 0, m = 0 and side is +1.
    """
    n = int(m_plus) - int(m_minus)
    d = 2 * int(m_peak) - int(m_minus) - int(m_plus)
    if n == 0:
        return 0, 1
    side = 1 if n > 0 else -1
    if d <= 0:
        return 8, side
    return min(8, (16 * abs(n) + d) // (2 * d)), side


def interpolated_correlations(c_i, c_q, c_i_side, c_q_side, weight):
    """C'_g = ((16 - m) C_g(T) + m C_g(T + side) + 8) >> 4 for each segment and rail."""
    def blend(here, there):
        return [((16 - weight) * int(a) + weight * int(b) + 8) >> 4 for a, b in zip(here, there)]
    return blend(c_i, c_i_side), blend(c_q, c_q_side)


def frequency(c_i, c_q):
    """(freq, r): freq in 2^-16 cycle a symbol and r the signed angle of R, from the C'_g."""
    c_i = [int(v) for v in c_i]
    c_q = [int(v) for v in c_q]
    r_i = sum(c_i[g + 1] * c_i[g] + c_q[g + 1] * c_q[g] for g in range(len(c_i) - 1))
    r_q = sum(c_q[g + 1] * c_i[g] - c_i[g + 1] * c_q[g] for g in range(len(c_i) - 1))
    r = signed_angle(vector_angle(r_i, r_q))
    return (r + (1 << 10)) >> 11, r


def phase(c_i, c_q, r):
    """Phase at symbol 0 in 2^-16 cycle from the segment correlations C'_g."""
    s_i = s_q = 0
    for g, (ci, cq) in enumerate(zip(c_i, c_q)):
        k = ((g * r + (1 << 15)) >> 16) % 256
        ci, cq = int(ci), int(cq)
        s_i += ci * COS_TABLE[k] + cq * SIN_TABLE[k]
        s_q += cq * COS_TABLE[k] - ci * SIN_TABLE[k]
    s = vector_angle(s_i, s_q)
    return ((16 * s - 7 * r + (1 << 11)) >> 12) % (1 << 16)


def amplitude_base(e_peak, d):
    """V = E0 + floor(E0 |d| / 2^17), E0 = E(T) >> 2 scaled up for the timing offset."""
    return int(e_peak) + ((int(e_peak) * abs(int(d))) >> 17)


def amplitude_gain(v, segments):
    """(amplitude, gain) from V through the normalization and the tables."""
    v = int(v)
    b = v.bit_length()
    e = b - 8 if b % 2 == 0 else b - 7
    i = (v + (1 << (e - 1))) >> e if e > 0 else v << (-e)
    h = e // 2
    amplitude = (SQRT_TABLE[i] * SEGMENT_AMPLITUDE[segments] + (1 << (26 - h))) >> (27 - h)
    gain = min(GAIN_MAX, (RSQRT_TABLE[i] * SEGMENT_GAIN[segments] + (1 << (8 + h))) >> (9 + h))
    return amplitude, gain


# ENGINE

def detect(m_peak, threshold, noise_floor, preamble_length):
    """M0 x 2^17 > R x N x P."""
    return int(m_peak) << 17 > int(threshold) * int(noise_floor) * int(preamble_length)


def acquire(filtered, request, settings, noise_floor, base=0, trace=None):
    """The acquisition engine's result for one request (acq_rsp_t fields).

    filtered: the carrier's filtered samples (n, 2), filtered[i] being filtered index base + i,
    covering at least c - 2H - 1 .. c + 2H + 2P - 1. request: AcqRequest (centre c = start + 16,
    half_window, preamble, segments). settings: Settings (preamble table, THRESHOLD).
    noise_floor: the carrier's floor N when the request is taken. trace: an optional dict that
    receives the metrics, energies and correlations, and for a detected burst d, r, the
    interpolation weight and side, the C'_g (c_i_est, c_q_est) and V.
    """
    segments = int(request.segments)
    codes = settings.preamble_symbols[request.preamble][:SEGMENT_LEN * segments]
    h = int(request.half_window)
    c_i, c_q = segment_correlations(filtered, request.centre, h, codes, base)
    m = metrics(c_i, c_q)
    e = energies(c_i, c_q)
    inner = m[1:-1]
    peak = int(np.argmax(inner)) + 1  # argmax returns the first of equal values
    t_peak = peak - 2 * h - 1
    m0 = int(m[peak])
    if trace is not None:
        trace.update(metrics=m, energies=e, c_i=c_i, c_q=c_q, peak_offset=t_peak)
    detected = detect(m0, settings.threshold, noise_floor, SEGMENT_LEN * segments)
    if not detected:
        return AcqResponse(detected=False, metric=m0, carrier=request.carrier, slot=request.slot)

    d = timing_offset(m[peak - 1], m0, m[peak + 1])
    total = ((int(request.centre) + t_peak) << 16) + d

    # frequency and phase at the estimated timing
    weight, side = interpolation_weight(m[peak - 1], m0, m[peak + 1])
    c_i_est, c_q_est = interpolated_correlations(c_i[peak], c_q[peak], c_i[peak + side],
                                                 c_q[peak + side], weight)
    freq, r = frequency(c_i_est, c_q_est)
    phase_est = phase(c_i_est, c_q_est, r)

    v = amplitude_base(int(e[peak]) >> 2, d)
    amplitude, gain = amplitude_gain(v, segments)
    if trace is not None:
        trace.update(d=d, r=r, weight=weight, side=side, c_i_est=c_i_est, c_q_est=c_q_est,
                     v=v)
    return AcqResponse(detected=True, position=(total >> 16) & INDEX_MASK,
                       fraction=total & 0xFFFF, freq=freq, phase=phase_est, gain=gain,
                       amplitude=amplitude, metric=m0, carrier=request.carrier,
                       slot=request.slot)


# NOISE FLOOR

def noise_floor_update(floor, sample, noise_shift):
    """One averaging step: N + ((256 u - N) >> NOISE_SHIFT), u the sample's power."""
    u = int(sample[0]) ** 2 + int(sample[1]) ** 2
    return int(floor) + (((u << 8) - int(floor)) >> int(noise_shift))


def noise_floor_run(filtered, outside, noise_shift, floor=0, hold=None, trace=False):
    """The floor after averaging every filtered sample whose outside flag is set.

    hold: optional per-sample NOISE_HOLD flags. With trace, the floor after each sample
    is returned as an array instead.
    """
    power = (np.asarray(filtered, dtype=np.int64) ** 2).sum(axis=1) << 8
    outside = np.asarray(outside, dtype=bool)
    if hold is not None:
        outside = outside & ~np.asarray(hold, dtype=bool)
    floor = int(floor)
    shift = int(noise_shift)
    history = np.empty(len(power), dtype=np.int64) if trace else None
    for n, (p, use) in enumerate(zip(power.tolist(), outside.tolist())):
        if use:
            floor += (p - floor) >> shift
        if trace:
            history[n] = floor
    return history if trace else floor
