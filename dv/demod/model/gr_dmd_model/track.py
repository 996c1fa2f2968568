from dataclasses import dataclass
from fractions import Fraction
import math

import numpy as np

from .demap import PSK8, QAM16, QPSK
from .records import SEGMENT_LEN, TrackResult

INDEX_MASK = (1 << 32) - 1
MU_BITS = 24
PHASE_BITS = 24
WEIGHT_ROWS = 129
NCO_ENTRIES = 1024

RECOMMENDED_LOOPS = dict(timing_kp=3, timing_ki=13, phase_kp=8, phase_ki=15, phase_limit=96,
                         phase_soft=4)


def round_pow2(x, s):
    """round(x / 2^s) with halves up, and x 2^(-s) exactly for s <= 0."""
    return (x + (1 << (s - 1))) >> s if s > 0 else x << -s


def _sat(x, width):
    high = (1 << (width - 1)) - 1
    return high if x > high else (-high - 1 if x < -high - 1 else x)


def _round_half_up(value):
    return math.floor(value + Fraction(1, 2))


def _weights():
    rows = []
    for j in range(WEIGHT_ROWS):
        u = Fraction(j, 128)
        scale = 1 << 14
        rows.append((
            _round_half_up(-scale * u * (u - 1) * (u - 2) / 6),
            _round_half_up(scale * (u + 1) * (u - 1) * (u - 2) / 2),
            _round_half_up(-scale * (u + 1) * u * (u - 2) / 2),
            _round_half_up(scale * (u + 1) * u * (u - 1) / 6)))
    return tuple(rows)


def _sine():
    # exact at 0 and +-4,096, and no other entry is near a half
    table = []
    for a in range(NCO_ENTRIES):
        if a % 256 == 0:
            table.append((0, 4096, 0, -4096)[a // 256])
        else:
            table.append(math.floor(4096 * math.sin(2 * math.pi * a / NCO_ENTRIES) + 0.5))
    return tuple(table)


WEIGHTS = _weights()
SINE = _sine()


@dataclass
class TrackStart:
    """A tracker start (trk_start_t fields)."""

    position: int
    fraction: int
    freq: int
    phase: int
    gain: int
    preamble: int
    segments: int
    modulation: int
    llr_scale: int = 16
    tag: int = 0
    data_symbols: int = 32
    carrier: int = 0

    @classmethod
    def from_response(cls, response, entry, settings):
        return cls(position=int(response.position), fraction=int(response.fraction),
                   freq=int(response.freq), phase=int(response.phase), gain=int(response.gain),
                   preamble=int(entry.preamble),
                   segments=int(settings.preamble_segments[entry.preamble]),
                   modulation=int(entry.modulation), llr_scale=int(entry.llr_scale),
                   tag=int(entry.tag), data_symbols=int(entry.data_symbols),
                   carrier=int(entry.carrier))


def phase_shifts(k, kp_p, ki_p):
    """(kp_k, ki_k) of symbol k: L = floor(log2(k + 1)), min(KP_P, max(6, L + 2)) and
    min(KI_P, max(11, 2 L + 1))."""
    level = (k + 1).bit_length() - 1
    return min(kp_p, max(6, level + 2)), min(ki_p, max(11, 2 * level + 1))


def soft_reference(y, slope):
    """A QPSK rail's reference on the data with SOFT = slope: round(slope y / 2), limited to
    +-256."""
    return max(-256, min(256, (slope * y + 1) >> 1))


def decision(y_i, y_q, modulation):
    """The reference point of a data symbol: the nearest point by the specification's rules."""
    s_i = 1 if y_i >= 0 else -1
    s_q = 1 if y_q >= 0 else -1
    if modulation == QPSK:
        return 256 * s_i, 256 * s_q
    if modulation == PSK8:
        return (334 * s_i, 139 * s_q) if abs(y_i) >= abs(y_q) else (139 * s_i, 334 * s_q)
    if modulation == QAM16:
        return (s_i * (342 if abs(y_i) >= 228 else 114), s_q * (342 if abs(y_q) >= 228 else 114))
    raise ValueError(f"modulation {modulation}")


def track(filtered, start, settings, base=0, symbols=None, trace=None, initial=None, frozen=()):
    """The tracker's symbols of one burst, with every sample available in time.

    filtered: the carrier's filtered samples (n, 2), filtered[i] being filtered index
    base + i. start: TrackStart (the acquisition's position, fraction, freq, phase and gain,
    and the entry's preamble, segments, modulation and data_symbols). settings: Settings
    (preamble table, TIMING_LOOP and PHASE_LOOP shifts). symbols: stop after this many
    symbols k (preamble included) instead of P + D. trace: an optional dict that receives
    per-symbol lists n, mu, carry, phi, freq, e_timing and e_phase. initial: start states that
    replace the start's, by name (mu, integrator, phi, freq at their full width, gain), and
    frozen: loops ("timing", "phase") whose state is held, both for loss studies only.

    Returns a TrackResult with the data symbols y (D, 2) and end None.
    """
    x = np.asarray(filtered, dtype=np.int64)
    x_i = x[:, 0].tolist()
    x_q = x[:, 1].tolist()
    preamble_length = SEGMENT_LEN * int(start.segments)
    codes = [int(v) for v in settings.preamble_symbols[start.preamble][:preamble_length]]
    total = preamble_length + int(start.data_symbols) if symbols is None else int(symbols)
    modulation = int(start.modulation)
    gain = int(start.gain)
    kp_t, ki_t = int(settings.timing_kp), int(settings.timing_ki)
    kp_p, ki_p = int(settings.phase_kp), int(settings.phase_ki)
    limit = 256 * int(settings.phase_limit) if modulation == PSK8 else 0
    slope = int(settings.phase_soft) if modulation == QPSK else 0

    n = (int(start.position) - int(base)) & INDEX_MASK
    mu = int(start.fraction) << 8
    integrator = 0
    p_i = p_q = 0
    phi = int(start.phase) << 8
    freq = int(start.freq)
    freq = (freq - (1 << 16) if freq >= 1 << 15 else freq) << 8
    if initial:
        mu = initial.get("mu", mu)
        integrator = initial.get("integrator", integrator)
        phi = initial.get("phi", phi)
        freq = initial.get("freq", freq)
        gain = initial.get("gain", gain)

    scaled = {}
    out = []
    record = {name: [] for name in ("n", "mu", "carry", "phi", "freq", "e_timing", "e_phase")}
    for k in range(total):
        if n - 2 < 0 or n + 2 >= len(x_i):
            raise IndexError(f"symbol {k} needs filtered samples beyond those given")

        # interpolation
        j = (mu + (1 << 16)) >> 17
        if j not in scaled:
            scaled[j] = [round_pow2(w * gain, 12) for w in WEIGHTS[j]]
        v0, v1, v2, v3 = scaled[j]
        c_i = _sat(round_pow2(v0 * x_i[n - 1] + v1 * x_i[n] + v2 * x_i[n + 1]
                              + v3 * x_i[n + 2], 12), 16)
        c_q = _sat(round_pow2(v0 * x_q[n - 1] + v1 * x_q[n] + v2 * x_q[n + 1]
                              + v3 * x_q[n + 2], 12), 16)
        m_i = _sat(round_pow2(v0 * x_i[n - 2] + v1 * x_i[n - 1] + v2 * x_i[n]
                              + v3 * x_i[n + 1], 12), 16)
        m_q = _sat(round_pow2(v0 * x_q[n - 2] + v1 * x_q[n - 1] + v2 * x_q[n]
                              + v3 * x_q[n + 1], 12), 16)

        # derotation
        a = ((phi + (1 << 13)) >> 14) % NCO_ENTRIES
        sine, cosine = SINE[a], SINE[(a + 256) % NCO_ENTRIES]
        y_i = _sat(round_pow2(c_i * cosine + c_q * sine, 14), 12)
        y_q = _sat(round_pow2(c_q * cosine - c_i * sine, 14), 12)

        # reference point and phase error
        if k < preamble_length:
            code = codes[k]
            ref_i, ref_q = 256 * (1 - 2 * (code & 1)), 256 * (1 - 2 * ((code >> 1) & 1))
        else:
            if slope:
                ref_i, ref_q = soft_reference(y_i, slope), soft_reference(y_q, slope)
            else:
                ref_i, ref_q = decision(y_i, y_q, modulation)
            out.append((y_i, y_q))
        e_p = y_q * ref_i - y_i * ref_q

        # a wrong 8PSK decision turns the error by a whole sector, so it is limited on the data
        if limit and k >= preamble_length:
            e_p = max(-limit, min(limit, e_p))

        # timing loop
        e_t = m_i * (p_i - c_i) + m_q * (p_q - c_q) if k >= 1 else 0
        if "timing" in frozen:
            step = integrator
        else:
            integrator = _sat(integrator + round_pow2(e_t, ki_t), 16)
            step = _sat(integrator + round_pow2(e_t, kp_t), 24)
        s = mu + step
        carry = s >> MU_BITS

        if trace is not None:
            for name, value in (("n", n + base), ("mu", mu), ("carry", carry), ("phi", phi),
                                ("freq", freq), ("e_timing", e_t), ("e_phase", e_p)):
                record[name].append(value)

        mu = s - (carry << MU_BITS)
        n = n + 2 + carry
        p_i, p_q = c_i, c_q

        # phase loop, wide at the start and narrowing towards the register shifts
        kp_k, ki_k = phase_shifts(k, kp_p, ki_p)
        if "phase" in frozen:
            phi = (phi + freq) % (1 << PHASE_BITS)
        else:
            freq = _sat(freq + round_pow2(e_p << 8, ki_k), 24)
            phi = (phi + freq + round_pow2(e_p << 8, kp_k)) % (1 << PHASE_BITS)

    if trace is not None:
        trace.update(record)
    symbols_out = np.array(out, dtype=np.int64).reshape(-1, 2)
    return TrackResult(symbols=symbols_out, end=None)


def visit_schedule(positions, first_position=None):
    """Ring reads of the visits of one burst from its symbols' n_k (specification's d rule).

    Returns a list of (word, k): word is the ring word read (None when none) and k the
    symbol produced (None for a visit that only reads).
    """
    positions = [int(v) for v in positions]
    n0 = positions[0] if first_position is None else int(first_position)
    r = (n0 - 2) // 2
    visits = []
    for k, n in enumerate(positions):
        d = 2 * r - n
        while d <= 0:
            visits.append((r, None))
            r += 1
            d += 2
        if d <= 2:
            visits.append((r, k))
            r += 1
        else:
            visits.append((None, k))
    return visits


SYM_DATA, SYM_LAST, SYM_END = 0, 1, 2


def track_burst(filtered, start, settings, base=0):
    """The tracker's output of one burst as (kind, yI, yQ) tuples, with its per-symbol state.

    kind is SymData (0) or SymLast (1). The state is a dict of per-symbol lists (k = 0 ..
    P + D - 1) n, mu, phi, freq, carry, e_timing and e_phase, n being the filtered index
    n_k, so that a mismatch can be located.
    """
    state = {}
    result = track(filtered, start, settings, base=base, trace=state)
    symbols = [(SYM_DATA, int(y_i), int(y_q)) for y_i, y_q in result.symbols.tolist()]
    if symbols:
        symbols[-1] = (SYM_LAST,) + symbols[-1][1:]
    return symbols, state
