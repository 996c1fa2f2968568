from dataclasses import dataclass

import numpy as np

from .demap import BITS_PER_SYMBOL, QPSK, map_bits, soft_values
from .fixed import sat
from .mf import COEF_WIDTH, MF_BASE_SHIFT, MF_COEFS, MF_DELAY, mf_taps

ROLLOFF = 0.25
SPAN = 16  # symbols of the transmit pulse, as many as the 33 filter taps cover
FULL_SCALE = 1024.0  # input LSBs of the rms magnitude of a 0 dB burst
SYMBOL_SCALE = float(np.sqrt(131072.0))  # magnitude of a QPSK point at the tracker's scale
SAMPLE_LIMIT = 2048  # filtered rail range
INPUT_WIDTH = 16


@dataclass
class Burst:
    """One burst as the terminal sends it and the channel changes it.

    start: input index of the first preamble symbol's centre as planned (the plan entry's
    start). timing: offset in samples of the actual centre from start (any real number, so a
    whole-sample part moves the burst within its search window). freq: carrier offset in
    cycles a symbol (a fraction of the symbol rate). phase: carrier phase in cycles at the
    first preamble symbol's centre. ppm: offset of the terminal's symbol clock, so symbol k
    is centred 2k / (1 + ppm 1e-6) samples after symbol 0. power_db: rms magnitude of the
    burst relative to the full scale, in dB. preamble: QPSK codes (bit 0 the I sign, bit 1
    the Q sign, 0 meaning +1). bits: the coded bits, m a data symbol, b0 first.
    """

    start: int
    preamble: np.ndarray
    modulation: int
    bits: np.ndarray
    timing: float = 0.0
    freq: float = 0.0
    phase: float = 0.0
    ppm: float = 0.0
    power_db: float = 0.0

    @property
    def preamble_length(self):
        return len(self.preamble)

    @property
    def data_symbols(self):
        return len(self.bits) // BITS_PER_SYMBOL[int(self.modulation)]

    @property
    def centre(self):
        return self.start + self.timing

    @property
    def spacing(self):
        """Samples between two symbol centres of the terminal."""
        return 2.0 / (1.0 + 1e-6 * self.ppm)


def rrc(t, rolloff=ROLLOFF):
    """Root-raised-cosine pulse of unit energy, t in symbols."""
    t = np.asarray(t, dtype=np.float64)
    beta = rolloff
    out = np.empty_like(t)
    centre = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1.0 / (4.0 * beta)) < 1e-9
    regular = ~(centre | edge)
    tr = t[regular]
    out[regular] = ((np.sin(np.pi * tr * (1 - beta))
                     + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta)))
                    / (np.pi * tr * (1 - (4 * beta * tr) ** 2)))
    out[centre] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return out


# SYMBOLS

def preamble_points(codes):
    """Integer QPSK points (P, 2) of preamble codes."""
    codes = np.asarray(codes, dtype=np.int64)
    return np.stack([256 * (1 - 2 * (codes & 1)), 256 * (1 - 2 * ((codes >> 1) & 1))], axis=1)


def burst_points(burst):
    """Integer points (P + D, 2) of the burst at the tracker's scale, preamble first."""
    data = map_bits(burst.bits, burst.modulation) if len(burst.bits) else np.zeros((0, 2), np.int64)
    return np.concatenate([preamble_points(burst.preamble), data]).astype(np.int64)


def burst_symbols(burst):
    """Complex symbols of the burst, QPSK at unit energy."""
    points = burst_points(burst)
    return (points[:, 0] + 1j * points[:, 1]) / SYMBOL_SCALE


def random_burst(rng, start, modulation=QPSK, preamble_length=32, data_symbols=256, timing=None,
                 freq=None, phase=None, ppm=None, power_db=None, preamble=None):
    """A burst with random bits, and random offsets over the specification's ranges where None."""
    m = BITS_PER_SYMBOL[int(modulation)]
    return Burst(
        start=int(start),
        preamble=(rng.integers(0, 4, preamble_length) if preamble is None
                  else np.asarray(preamble, dtype=np.int64)),
        modulation=int(modulation),
        bits=rng.integers(0, 2, m * data_symbols),
        timing=float(rng.uniform(-0.5, 0.5)) if timing is None else float(timing),
        freq=float(rng.uniform(-0.02, 0.02)) if freq is None else float(freq),
        phase=float(rng.uniform(0, 1)) if phase is None else float(phase),
        ppm=float(rng.uniform(-100, 100)) if ppm is None else float(ppm),
        power_db=float(rng.uniform(-24, 0)) if power_db is None else float(power_db))


# SHAPING AND CHANNEL

def _pulse_grid(centres, spacing, span, length):
    """Sample indices (k, j) around each centre within the pulse span, and the pulse's values."""
    half = 0.5 * span * spacing
    first = np.ceil(centres - half).astype(np.int64)
    width = int(np.ceil(2 * half)) + 2
    index = first[:, None] + np.arange(width)[None, :]
    t = (index - centres[:, None]) / spacing
    weight = np.where(np.abs(t) <= 0.5 * span, rrc(t), 0.0)
    valid = (index >= 0) & (index < length)
    return index, np.where(valid, weight, 0.0), valid


def _rotation(burst, index):
    return np.exp(2j * np.pi * (burst.phase + burst.freq * (index - burst.centre) / 2.0))


def shape(burst, length, span=SPAN, full_scale=FULL_SCALE):
    """Noiseless complex samples of the burst (input LSBs), length samples from index 0."""
    symbols = burst_symbols(burst)
    centres = burst.centre + burst.spacing * np.arange(len(symbols))
    index, weight, valid = _pulse_grid(centres, burst.spacing, span, length)
    out = np.zeros(length, dtype=np.complex128)
    np.add.at(out, index[valid], (symbols[:, None] * weight)[valid])
    n = np.arange(length)
    amplitude = full_scale * 10 ** (burst.power_db / 20.0)
    return amplitude * out * _rotation(burst, n)


def noise_db_for(esn0_db, power_db):
    """Noise power relative to the full scale for a burst of power_db at Es/N0 esn0_db.

    At two samples a symbol, Es/N0 = 2 x (signal power) / (complex noise power a sample).
    """
    return power_db - esn0_db + 10 * np.log10(2.0)


def quantize(signal):
    """Complex float samples to int16 (n, 2) with columns I and Q, rounded and clipped."""
    iq = np.stack([signal.real, signal.imag], axis=1)
    return sat(np.rint(iq).astype(np.int64), INPUT_WIDTH).astype(np.int16)


def noise(length, noise_db, rng, full_scale=FULL_SCALE):
    """Complex white Gaussian noise (float, input LSBs), power relative to the full scale."""
    sigma = full_scale * 10 ** (noise_db / 20.0) / np.sqrt(2.0)
    return sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))


def noise_only(length, noise_db, rng, full_scale=FULL_SCALE):
    """Quantized noise-only samples, int16 (length, 2)."""
    return quantize(noise(length, noise_db, rng, full_scale))


def channel_samples(length, bursts, rng, noise_db=None, esn0_db=None, span=SPAN,
                    full_scale=FULL_SCALE, return_float=False):
    """Input samples of one carrier from index 0: bursts plus noise, int16 (length, 2).

    Give noise_db (power relative to full scale, None for no noise) or esn0_db (the noise
    level then follows the first burst's power). With return_float the unquantized complex
    signal is returned as well.
    """
    if isinstance(bursts, Burst):
        bursts = [bursts]
    if esn0_db is not None:
        noise_db = noise_db_for(esn0_db, bursts[0].power_db)
    signal = np.zeros(length, dtype=np.complex128)
    for burst in bursts:
        signal += shape(burst, length, span, full_scale)
    if noise_db is not None:
        signal += noise(length, noise_db, rng, full_scale)
    samples = quantize(signal)
    return (samples, signal) if return_float else samples


# MATCHED FILTER SETTINGS

def mf_coefficients(rolloff=ROLLOFF):
    """MF_COEF values c[0] .. c[16] of the RRC matched filter, the centre tap at full scale."""
    t = (np.arange(MF_COEFS) - (MF_COEFS - 1)) / 2.0
    pulse = rrc(t, rolloff)
    scale = ((1 << (COEF_WIDTH - 1)) - 1) / pulse.max()
    return np.rint(scale * pulse).astype(np.int64)


def mf_gain(coefs, mf_shift):
    """Filtered LSBs a symbol of unit magnitude gives at its centre, per input LSB."""
    taps = mf_taps(coefs).astype(np.float64)
    pulse = rrc((np.arange(len(taps)) - MF_DELAY) / 2.0)
    return float(taps @ pulse) / 2 ** (MF_BASE_SHIFT + mf_shift)


def filtered_noise_power(coefs, mf_shift, noise_db, full_scale=FULL_SCALE):
    """Mean power xI^2 + xQ^2 of filtered white noise, in filtered LSBs squared.

    It includes the filter's rounding (1/12 a rail), which matters only for very weak noise.
    """
    taps = mf_taps(coefs).astype(np.float64)
    noise_power = (full_scale * 10 ** (noise_db / 20.0)) ** 2
    return noise_power * float(taps @ taps) / 4 ** (MF_BASE_SHIFT + mf_shift) + 2.0 / 12.0


def settled_floor(coefs, mf_shift, noise_db, full_scale=FULL_SCALE):
    """The noise floor register value (8 fraction bits) that an average converges to."""
    return int(round(256 * filtered_noise_power(coefs, mf_shift, noise_db, full_scale)))


def recommended_mf_shift(coefs, power_db_max=0.0, full_scale=FULL_SCALE):
    """Smallest MF_SHIFT that puts the strongest burst's QPSK point at most 2048 / 3 on a rail.

    This leaves room for the outer 16QAM points and for noise at low Es/N0.
    """
    rail = full_scale * 10 ** (power_db_max / 20.0) / np.sqrt(2.0)
    for shift in range(16):
        if rail * mf_gain(coefs, shift) <= SAMPLE_LIMIT / 3:
            return shift
    return 15


# IDEAL RECEIVER

def ideal_points(samples, burst, span=SPAN, full_scale=FULL_SCALE):
    """Demapper input of a perfectly synchronized receiver: the data symbols (D, 2).

    Each data symbol is the matched filter (the transmit pulse, stretched like it) of the
    derotated input samples at its exact centre, divided by the exact signal gain and
    returned as complex values at unit QPSK energy, with the gain in input LSBs.
    """
    x = np.asarray(samples, dtype=np.float64)
    x = x[:, 0] + 1j * x[:, 1]
    length = len(x)
    p = burst.preamble_length
    k = p + np.arange(burst.data_symbols)
    centres = burst.centre + burst.spacing * k
    index, weight, valid = _pulse_grid(centres, burst.spacing, span, length)
    received = x[np.clip(index, 0, length - 1)]
    derotated = np.where(valid, received * np.conj(_rotation(burst, index)), 0)
    amplitude = full_scale * 10 ** (burst.power_db / 20.0)
    gain = amplitude * (weight ** 2).sum(axis=1)
    z = (derotated * weight).sum(axis=1) / gain
    return z, gain


def ideal_symbols(samples, burst, span=SPAN, full_scale=FULL_SCALE):
    """Integer ideal symbols (D, 2) at the demapper's scale, rounded and saturated to 12 bits."""
    z, _ = ideal_points(samples, burst, span, full_scale)
    z = z * SYMBOL_SCALE
    return sat(np.stack([np.rint(z.real), np.rint(z.imag)], axis=1).astype(np.int64), 12)


def ideal_soft(samples, burst, llr_scale, span=SPAN, full_scale=FULL_SCALE):
    """Soft values of the ideal receiver for the burst's data symbols."""
    return soft_values(ideal_symbols(samples, burst, span, full_scale), burst.modulation, llr_scale)
