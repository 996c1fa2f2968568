import dataclasses

import numpy as np
import pytest

from gr_dmd_model import (FULL_SCALE, MODULATIONS, SYMBOL_SCALE, burst_points,
                          filtered_noise_power, settled_floor,
                          channel_samples, ideal_points, ideal_soft, ideal_symbols, map_bits,
                          matched_filter, mf_coefficients, mf_gain, noise_db_for, noise_only,
                          random_burst, recommended_mf_shift, rrc)


def symbol_error_db(samples, burst):
    z, _ = ideal_points(samples, burst)
    points = burst_points(burst)[burst.preamble_length:] / SYMBOL_SCALE
    error = z - (points[:, 0] + 1j * points[:, 1])
    return 10 * np.log10(1.0 / np.mean(np.abs(error) ** 2))


def test_rrc_is_a_nyquist_root():
    t = np.arange(-64, 64.5, 0.5)
    pulse = rrc(t)
    assert abs((pulse ** 2).sum() / 2 - 1) < 1e-3
    # the pulse convolved with itself is zero at the other symbol centres
    full = np.convolve(pulse, pulse) / 2
    centre = len(full) // 2
    assert abs(full[centre] - 1) < 1e-3
    assert np.abs(full[centre + 2::2][:20]).max() < 2e-3


@pytest.mark.parametrize("power_db", [0.0, -12.0, -24.0])
def test_burst_power(power_db):
    rng = np.random.default_rng(1)
    burst = random_burst(rng, 100, data_symbols=2000, power_db=power_db)
    samples = channel_samples(4300, burst, rng)
    x = samples[150:4100].astype(float)
    measured = 10 * np.log10((x ** 2).sum(axis=1).mean() / FULL_SCALE ** 2)
    assert abs(measured - power_db) < 0.15
    assert not samples[:60].any()


def test_noise_only_power():
    rng = np.random.default_rng(2)
    samples = noise_only(20000, -10.0, rng).astype(float)
    measured = 10 * np.log10((samples ** 2).sum(axis=1).mean() / FULL_SCALE ** 2)
    assert abs(measured + 10) < 0.1
    assert abs(samples[:, 0].mean()) < 0.05 * samples[:, 0].std()


@pytest.mark.parametrize("esn0_db", [1.0, 8.0, 15.0])
def test_esn0_at_ideal_receiver(esn0_db):
    rng = np.random.default_rng(3)
    burst = random_burst(rng, 200, data_symbols=3000)
    samples = channel_samples(6500, burst, rng, esn0_db=esn0_db)
    assert abs(symbol_error_db(samples, burst) - esn0_db) < 0.25


@pytest.mark.parametrize("modulation", MODULATIONS)
def test_ideal_receiver_recovers_bits(modulation):
    rng = np.random.default_rng(4)
    burst = random_burst(rng, 80, modulation=modulation, data_symbols=500)
    samples = channel_samples(1200, burst, rng, esn0_db=30)
    assert symbol_error_db(samples, burst) > 27
    soft = ideal_soft(samples, burst, 16)
    assert np.array_equal((soft > 0).astype(int), burst.bits)
    exact = map_bits(burst.bits, modulation)
    assert np.abs(ideal_symbols(samples, burst) - exact).max() < 40


def test_offsets_are_applied():
    rng = np.random.default_rng(5)
    burst = random_burst(rng, 100, data_symbols=3000, freq=0.013, phase=0.3, ppm=100,
                         timing=0.4, power_db=-6)
    samples = channel_samples(6400, burst, rng)
    assert symbol_error_db(samples, burst) > 35

    # a receiver that ignores one offset sees its effect
    ignored = {"freq": 0.0, "phase": 0.0, "ppm": 0.0, "timing": 0.0}
    for name, value in ignored.items():
        assert symbol_error_db(samples, dataclasses.replace(burst, **{name: value})) < 20, name

    # the phase of the symbols turns by freq cycles a symbol
    wrong = dataclasses.replace(burst, freq=0.0, phase=0.0)
    z, _ = ideal_points(samples, wrong)
    points = burst_points(burst)[burst.preamble_length:]
    rotation = z * np.conj(points[:, 0] + 1j * points[:, 1])
    step = np.angle(np.sum(rotation[1:] * np.conj(rotation[:-1]))) / (2 * np.pi)
    assert abs(step - 0.013 * burst.spacing / 2) < 1e-4


def test_preamble_centre_on_the_filter_grid():
    rng = np.random.default_rng(6)
    burst = random_burst(rng, 300, data_symbols=64, freq=0.0, phase=0.0, ppm=0.0, timing=0.0,
                         power_db=0.0, preamble=np.zeros(32, dtype=np.int64))
    coefs = mf_coefficients()
    shift = recommended_mf_shift(coefs)
    y = matched_filter(channel_samples(600, burst, rng), coefs, shift)
    expected = FULL_SCALE / np.sqrt(2) * mf_gain(coefs, shift)
    centre = burst.start + 16
    assert abs(y[centre, 0] - expected) < 0.02 * expected
    assert abs(y[centre, 1] - expected) < 0.02 * expected
    assert 0 < expected <= 2048 / 3
    # the half-symbol points between equal preamble symbols stay high, the grid is 2 samples
    assert np.all(y[centre:centre + 62:2, 0] > 0.95 * expected)


def test_quantization_clips():
    rng = np.random.default_rng(7)
    burst = random_burst(rng, 50, data_symbols=100, power_db=40.0)
    samples = channel_samples(400, burst, rng)
    assert samples.dtype == np.int16
    assert samples.max() == 32767 and samples.min() == -32768


def test_noise_level_for_esn0():
    assert abs(noise_db_for(1.0, -10.0) - (-11.0 + 3.0103)) < 1e-3


def test_settled_floor_matches_the_average():
    rng = np.random.default_rng(8)
    coefs = mf_coefficients()
    samples = noise_only(40000, -20.0, rng)
    filtered = matched_filter(samples, coefs, 6)
    measured = (filtered[100:].astype(float) ** 2).sum(axis=1).mean()
    expected = filtered_noise_power(coefs, 6, -20.0)
    assert abs(measured / expected - 1) < 0.03
    assert abs(settled_floor(coefs, 6, -20.0) / (256 * expected) - 1) < 1e-3
