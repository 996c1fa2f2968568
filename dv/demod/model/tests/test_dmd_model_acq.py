import itertools
import math

import numpy as np
import pytest

from gr_dmd_model import (AcqRequest, channel_samples, example_settings, matched_filter,
                          mf_gain, random_burst)
from gr_dmd_model.acq import (COS_TABLE, CORDIC_TABLE, RSQRT_TABLE, SEGMENT_AMPLITUDE,
                              SEGMENT_GAIN, SIN_TABLE, SQRT_TABLE, acquire, amplitude_base,
                              amplitude_gain, energies, frequency, interpolated_correlations,
                              interpolation_weight, magnitude, metrics, neighbour_products,
                              noise_floor_run, noise_floor_update, phase, segment_correlations,
                              timing_offset, vector_angle)


def test_tables_follow_their_formulas():
    assert list(CORDIC_TABLE) == [round(2 ** 24 * math.atan(2 ** -i) / (2 * math.pi))
                                  for i in range(15)]
    for k in range(256):
        assert COS_TABLE[k] == math.floor(16384 * math.cos(2 * math.pi * k / 256) + 0.5)
        assert SIN_TABLE[k] == math.floor(16384 * math.sin(2 * math.pi * k / 256) + 0.5)
    for i in range(64, 257):
        assert SQRT_TABLE[i] == round(256 * math.sqrt(i))
        assert RSQRT_TABLE[i] == round(2 ** 18 / math.sqrt(i))
    for g in range(2, 9):
        assert SEGMENT_AMPLITUDE[g] == round(2 ** 16 / math.sqrt(g))
        assert SEGMENT_GAIN[g] == round(2 ** 14 * math.sqrt(g))


def test_cordic_angle():
    rng = np.random.default_rng(1)
    for _ in range(300):
        magnitude = 2.0 ** rng.uniform(0, 40)
        angle = rng.uniform(0, 1)
        x = round(magnitude * math.cos(2 * math.pi * angle))
        y = round(magnitude * math.sin(2 * math.pi * angle))
        if x == 0 and y == 0:
            continue
        exact = (math.atan2(y, x) / (2 * math.pi)) % 1.0
        error = (vector_angle(x, y) / 2 ** 24 - exact + 0.5) % 1.0 - 0.5
        # a few LSBs of the 22-bit vector dominate for tiny vectors
        assert abs(error) < (2e-5 if magnitude > 1000 else 0.02)
    assert vector_angle(0, 0) == 0
    assert vector_angle(-7, 0) == vector_angle(7, 0) + 2 ** 23


def test_correlation_against_complex_sum():
    rng = np.random.default_rng(2)
    settings = example_settings(rng)
    filtered = rng.integers(-2048, 2048, (400, 2))
    codes = settings.preamble(2)
    c_i, c_q = segment_correlations(filtered, 150, 5, codes)
    x = filtered[:, 0] + 1j * filtered[:, 1]
    a = (1 - 2 * (codes & 1)) + 1j * (1 - 2 * ((codes >> 1) & 1))
    for row, t in enumerate(range(-11, 12)):
        for g in range(len(codes) // 8):
            p = np.arange(8 * g, 8 * g + 8)
            value = np.sum(x[150 + t + 2 * p] * np.conj(a[p]))
            assert (c_i[row, g], c_q[row, g]) == (value.real, value.imag)
        segment = [np.sum(x[150 + t + 2 * np.arange(8 * g, 8 * g + 8)]
                          * np.conj(a[8 * g:8 * g + 8])) for g in range(len(codes) // 8)]
        # each rail rounded to the nearest multiple of 32, halves upwards
        rounded = [complex(math.floor(value.real / 32 + 0.5), math.floor(value.imag / 32 + 0.5))
                   for value in segment]
        energy = 1024 * int(round(sum(abs(value) ** 2 for value in rounded)))
        product = sum(rounded[g + 1] * np.conj(rounded[g]) for g in range(len(rounded) - 1))
        larger = int(round(max(abs(product.real), abs(product.imag))))
        smaller = int(round(min(abs(product.real), abs(product.imag))))
        approximate = max(larger, larger - larger // 8 + smaller // 2)
        assert energies(c_i, c_q)[row] == energy
        assert metrics(c_i, c_q)[row] == (energy + 2048 * approximate) // 8


def test_saturated_metric_range():
    settings = example_settings(preamble_segments=(8, 8, 8, 8))
    codes = settings.preamble(0)
    a_i = 1 - 2 * (codes & 1)
    a_q = 1 - 2 * ((codes >> 1) & 1)
    filtered = np.zeros((300, 2), dtype=np.int64)
    filtered[100:228:2, 0] = 2048 * a_i
    filtered[100:228:2, 1] = 2048 * a_q
    c_i, c_q = segment_correlations(filtered, 100, 0, codes)
    assert c_i[1].max() == 32768 and energies(c_i, c_q)[1] == 2 ** 33
    # E = 8 x 2^30 and |Z| = 7 x 2^30 in one phase give the largest metric, below 2^32
    assert metrics(c_i, c_q)[1] == 22 * 2 ** 27


def test_metric_bound_at_the_rails():
    rng = np.random.default_rng(21)
    for _ in range(200):
        rails = rng.integers(0, 2, (8, 2)) * 2 - 1
        turn = rng.integers(0, 4)
        c = 32768 * (rails[:, 0] + 1j * rails[:, 1]) / np.sqrt(2) * 1j ** turn
        c_i = np.rint(c.real)[None, :].astype(np.int64)
        c_q = np.rint(c.imag)[None, :].astype(np.int64)
        assert 0 <= metrics(c_i, c_q)[0] < 2 ** 32
    largest = np.full((1, 8), 32768, dtype=np.int64)
    assert metrics(largest, 0 * largest)[0] == metrics(0 * largest, largest)[0] == 22 * 2 ** 27


def test_magnitude_rule_and_error():
    assert magnitude(np.array([0]), np.array([0]))[0] == 0
    # U = 40, W = 30: max(40, 40 - 5 + 15) = 50
    assert magnitude(np.array([-30]), np.array([40]))[0] == 50
    # W small: U itself
    assert magnitude(np.array([800]), np.array([-100]))[0] == 800
    # both shifts round down: max(15, 15 - 1 + 1)
    assert magnitude(np.array([15]), np.array([3]))[0] == 15
    assert magnitude(np.array([9]), np.array([9]))[0] == 9 - 1 + 4
    rng = np.random.default_rng(22)
    angle = rng.uniform(0, 2 * np.pi, 20000)
    size = 2.0 ** rng.uniform(12, 33, 20000)
    z_i = np.rint(size * np.cos(angle)).astype(np.int64)
    z_q = np.rint(size * np.sin(angle)).astype(np.int64)
    ratio = magnitude(z_i, z_q) / np.hypot(z_i, z_q)
    assert ratio.min() > 0.969 and ratio.max() < 1.0081
    # the bounds with the floors of small values
    grid = np.arange(-200, 201)
    z_i, z_q = (values.ravel() for values in np.meshgrid(grid, grid))
    y = magnitude(z_i, z_q)
    size = np.hypot(z_i, z_q)
    assert np.all(y >= 0.970 * size - 1) and np.all(y <= 1.008 * size + 1)


def test_neighbour_products_of_one_segment_pair():
    c_i = np.array([[3, -5], [0, 7]])
    c_q = np.array([[4, 2], [1, 0]])
    z_i, z_q = neighbour_products(c_i, c_q)
    # (-5 + 2j) conj(3 + 4j) = -7 + 26j and 7 conj(1j) = -7j
    assert (z_i.tolist(), z_q.tolist()) == ([-7, 0], [26, -7])
    # a single segment has no neighbour
    z_i, z_q = neighbour_products(np.array([[9]]), np.array([[9]]))
    assert (z_i.tolist(), z_q.tolist()) == ([0], [0])


def test_small_detected_metric_has_energy():
    # Rails of -16 .. 15 round to zero and give M = 0, so a detected burst has a rounded rail
    # of at least 1 and E(T) >> 2 >= 256 for the amplitude
    for count in range(4):
        for places in itertools.combinations(range(16), count):
            for signs in itertools.product((-16, 15), repeat=count):
                rails = np.zeros(16, dtype=np.int64)
                rails[list(places)] = signs
                c_i, c_q = rails[None, :8], rails[None, 8:]
                assert energies(c_i, c_q)[0] == 0 and metrics(c_i, c_q)[0] == 0
    for value in (16, -17):
        c_i = np.array([[value, 0, 0, 0]])
        assert energies(c_i, 0 * c_i)[0] == 1024 and metrics(c_i, 0 * c_i)[0] == 128
    # E_r = 4 and Z_r = 3 with every rounded segment at 1
    assert metrics(np.array([[16, 40, 47, 16]]), np.zeros((1, 4), np.int64))[0] == 1280


def test_peak_prefers_segments_that_agree():
    # Two copies of the preamble on the even and the odd samples. The earlier one is stronger
    # but its third and fourth segments are inverted, so its neighbour products mostly cancel.
    settings = example_settings(threshold=0)
    codes = settings.preamble(0)
    rails = np.stack([1 - 2 * (codes & 1), 1 - 2 * ((codes >> 1) & 1)], axis=1)
    centre, h = 200, 8
    filtered = np.zeros((500, 2), dtype=np.int64)
    flip = np.repeat([1, 1, -1, -1], 8)[:, None]
    filtered[centre - 6:centre - 6 + 64:2] += 120 * flip * rails
    filtered[centre + 5:centre + 5 + 64:2] += 100 * rails
    request = AcqRequest(centre=centre, half_window=h, preamble=0, segments=4)
    trace = {}
    result = acquire(filtered, request, settings, noise_floor=1, trace=trace)
    assert int(np.argmax(trace["energies"][1:-1])) - 2 * h == -6
    assert trace["peak_offset"] == 5 and result.detected
    assert result.metric == trace["metrics"][5 + 2 * h + 1]


def test_timing_offset_example_and_rounding():
    assert timing_offset(10, 10, 10) == 0
    assert timing_offset(0, 100, 100) == 2 ** 15
    assert timing_offset(7, 20, 3) == -((4 << 15) // 30)
    # a neighbour beyond the window above the peak
    assert timing_offset(50, 40, 10) == -(1 << 15)
    assert timing_offset(10, 40, 90) == 1 << 15
    assert timing_offset(0, 0, 0) == 0 and timing_offset(5, 5, 5) == 0
    request = AcqRequest(centre=1000, half_window=0, preamble=0, segments=2)
    # T = 0 and d = -100 give position c - 1 and fraction 65,436
    total = ((request.centre + 0) << 16) - 100
    assert (total >> 16, total & 0xFFFF) == (999, 65436)


def test_edge_peak_moves_half_a_sample_out():
    settings = example_settings(threshold=0)
    codes = settings.preamble(0)
    filtered = np.zeros((500, 2), dtype=np.int64)
    # the preamble sits one sample beyond the window's end
    centre, h = 200, 4
    first = centre + 2 * h + 1
    rails = np.stack([1 - 2 * (codes & 1), 1 - 2 * ((codes >> 1) & 1)], axis=1)
    filtered[first:first + 64:2] = 300 * rails
    # the samples between the symbols carry half of each neighbour, like a shaped pulse
    filtered[first - 1:first + 63:2] += 150 * rails
    filtered[first + 1:first + 65:2] += 150 * rails
    request = AcqRequest(centre=centre, half_window=h, preamble=0, segments=4)
    trace = {}
    result = acquire(filtered, request, settings, noise_floor=1, trace=trace)
    assert trace["peak_offset"] == 2 * h
    assert result.position == centre + 2 * h and result.fraction == 1 << 15

    # D <= 0 here, so the correlations are the mean of the peak's and the outer neighbour's
    row = trace["peak_offset"] + 2 * h + 1
    m = trace["metrics"]
    assert 2 * m[row] - m[row - 1] - m[row + 1] <= 0
    assert (trace["weight"], trace["side"]) == (8, 1)
    for rail in ("c_i", "c_q"):
        here, there = trace[rail][row], trace[rail][row + 1]
        assert trace[rail + "_est"] == [(int(a) + int(b) + 1) >> 1 for a, b in zip(here, there)]
    e0 = trace["energies"][row] >> 2
    assert trace["v"] == e0 + (e0 >> 2)


def test_interpolation_weight():
    # no slope: the correlations at the peak itself
    assert interpolation_weight(10, 40, 10) == (0, 1)
    assert interpolation_weight(0, 0, 0)[0] == 0
    # m = min(8, floor((16 |n| + D) / (2 D)))
    assert interpolation_weight(30, 40, 34) == (min(8, (16 * 4 + 16) // 32), 1)
    assert interpolation_weight(34, 40, 30) == (2, -1)
    assert interpolation_weight(0, 100, 100) == (8, 1)
    assert interpolation_weight(100, 100, 0) == (8, -1)
    # D <= 0 at a window edge, and 0 < D <= |n|, both give 8
    assert interpolation_weight(50, 40, 10) == (8, -1)
    assert interpolation_weight(10, 40, 90) == (8, 1)
    assert interpolation_weight(10, 40, 70) == (8, 1)
    # m is 16 |d| / 2^16 rounded, wherever d is not truncated towards a half
    rng = np.random.default_rng(11)
    for _ in range(2000):
        m_peak = int(rng.integers(1, 1 << 31))
        m_minus, m_plus = (int(v) for v in rng.integers(0, m_peak + 1, 2))
        weight, side = interpolation_weight(m_minus, m_peak, m_plus)
        n = m_plus - m_minus
        denominator = 2 * m_peak - m_minus - m_plus
        if n == 0:
            assert weight == 0
            continue
        exact = 8 * abs(n) / denominator
        assert side == (1 if n > 0 else -1)
        if abs(exact - round(exact)) > 1e-6:
            assert weight == min(8, round(exact))
        d = timing_offset(m_minus, m_peak, m_plus)
        assert abs(weight - min(8, 16 * abs(d) / 2 ** 16)) <= 0.5 + 1e-3


def test_interpolated_correlations_ends_and_rounding():
    here = [100, -100, 32768, -32768, 7, -7, 0, 1]
    there = [-60, 61, 32768, -32768, 8, -8, 1, 0]
    # m = 0 keeps C_g(T)
    assert interpolated_correlations(here, here, there, there, 0) == (here, here)
    # m = 8 is the mean with the half rounded up
    mean = [20, -19, 32768, -32768, 8, -7, 1, 1]
    assert interpolated_correlations(here, there, there, here, 8) == (mean, mean)
    # the floor shift after adding 8: (12 x 100 + 4 x -60 + 8) >> 4 = 60
    c_i, c_q = interpolated_correlations([100], [-100], [-60], [60], 4)
    assert (c_i, c_q) == ([60], [-60])
    # (15 x -7 + 1 x -8 + 8) >> 4 = floor(-105 / 16) = -7
    assert interpolated_correlations([-7], [0], [-8], [0], 1) == ([-7], [0])
    # C' stays within 17 bits
    for weight in range(9):
        c_i, c_q = interpolated_correlations([32768, -32768], [-32768, 32768],
                                             [32768, -32768], [-32768, 32768], weight)
        assert max(map(abs, c_i + c_q)) <= 32768


def test_amplitude_base():
    # d = 0 keeps M0, |d| = 2^15 adds a quarter, both signs alike
    assert amplitude_base(123456, 0) == 123456
    assert amplitude_base(123456, 1 << 15) == 123456 + 30864
    assert amplitude_base(123457, -(1 << 15)) == 123457 + 30864
    assert amplitude_base(1, 1 << 15) == 1
    assert amplitude_base(1000, 131) == 1000 + (1000 * 131 >> 17)
    # the largest metric gives the largest V, still inside the tables
    assert amplitude_base(1 << 31, 1 << 15) == (1 << 31) + (1 << 29)
    amplitude, gain = amplitude_gain((1 << 31) + (1 << 29), 8)
    assert amplitude == (SQRT_TABLE[160] * SEGMENT_AMPLITUDE[8] + (1 << 14)) >> 15
    assert gain == min(65535, (RSQRT_TABLE[160] * SEGMENT_GAIN[8] + (1 << 20)) >> 21)
    assert amplitude_gain(1, 2) == ((SQRT_TABLE[64] * SEGMENT_AMPLITUDE[2] + (1 << 29)) >> 30,
                                    65535)


def test_estimates_use_the_interpolated_correlations():
    rng = np.random.default_rng(12)
    settings = example_settings(rng, threshold=0)
    found = set()
    for trial in range(40):
        segments = settings.preamble_segments[trial % 4]
        request = AcqRequest(centre=300, half_window=int(rng.integers(0, 9)),
                             preamble=trial % 4, segments=segments)
        filtered = rng.integers(-2048, 2048, (700, 2))
        trace = {}
        result = acquire(filtered, request, settings, noise_floor=0, trace=trace)
        row = trace["peak_offset"] + 2 * request.half_window + 1
        m = trace["metrics"]
        weight, side = interpolation_weight(m[row - 1], m[row], m[row + 1])
        found.add(weight)
        c_i, c_q = interpolated_correlations(trace["c_i"][row], trace["c_q"][row],
                                             trace["c_i"][row + side], trace["c_q"][row + side],
                                             weight)
        freq, r = frequency(c_i, c_q)
        assert (result.freq, result.phase) == (freq, phase(c_i, c_q, r))
        d = timing_offset(m[row - 1], m[row], m[row + 1])
        v = amplitude_base(trace["energies"][row] >> 2, d)
        assert (result.amplitude, result.gain) == amplitude_gain(v, segments)
        assert result.metric == m[row]
    assert len(found) >= 4


def test_earliest_of_equal_peaks_and_zero_region():
    settings = example_settings(threshold=256)
    filtered = np.zeros((600, 2), dtype=np.int64)
    request = AcqRequest(centre=300, half_window=16, preamble=0, segments=4)
    trace = {}
    result = acquire(filtered, request, settings, noise_floor=0, trace=trace)
    assert trace["peak_offset"] == -32 and not result.detected and result.metric == 0


@pytest.mark.parametrize("segments", [2, 4, 8])
def test_amplitude_gain_of_exact_metric(segments):
    for amplitude in (3, 16, 40, 256, 700, 2047):
        m0 = 64 * segments * amplitude ** 2
        got_amplitude, gain = amplitude_gain(m0, segments)
        assert abs(got_amplitude - amplitude) <= max(1, 0.004 * amplitude)
        assert gain == min(65535, gain)
        if amplitude >= 16:
            assert abs(gain - 2 ** 20 / amplitude) <= 0.004 * 2 ** 20 / amplitude + 1
        else:
            assert gain == 65535


def test_detection_compare_is_exact():
    settings = example_settings(threshold=1152)
    filtered = np.zeros((400, 2), dtype=np.int64)
    codes = settings.preamble(1)
    filtered[200:232:2, 0] = 10 * (1 - 2 * (codes & 1))
    filtered[200:232:2, 1] = 10 * (1 - 2 * ((codes >> 1) & 1))
    request = AcqRequest(centre=200, half_window=2, preamble=1, segments=2)
    m0 = acquire(filtered, request, settings, noise_floor=1 << 40).metric
    assert m0 == 64 * 2 * 100
    # M0 x 2^17 > R N P with P = 16
    boundary = (m0 << 17) // (1152 * 16)
    exact = (m0 << 17) % (1152 * 16) == 0
    assert acquire(filtered, request, settings, boundary - 1).detected
    assert acquire(filtered, request, settings, boundary).detected != exact
    assert not acquire(filtered, request, settings, boundary + 1).detected


@pytest.mark.parametrize("seed", range(6))
def test_estimates_on_a_clean_channel(seed):
    rng = np.random.default_rng(100 + seed)
    settings = example_settings(rng, threshold=1152)
    codes = settings.preamble(seed % 4)
    burst = random_burst(rng, 700, preamble=codes, data_symbols=40,
                         timing=rng.uniform(-15.5, 15.5), power_db=rng.uniform(-18, 0))
    filtered = matched_filter(channel_samples(1100, burst, rng, esn0_db=30), settings.mf_coef, 6)
    request = AcqRequest(centre=716, half_window=8, preamble=seed % 4,
                         segments=settings.preamble_segments[seed % 4])
    floor = noise_floor_run(filtered[:650], np.ones(650, bool), 6)
    result = acquire(filtered, request, settings, floor)
    assert result.detected
    assert abs(result.position + result.fraction / 65536 - 716 - burst.timing) < 0.15
    assert abs(result.freq / 65536 - burst.freq) < 0.0025
    phase_error = (result.phase / 65536 - burst.phase + 0.5) % 1 - 0.5
    assert abs(phase_error) < 0.03
    amplitude = 1024 * 10 ** (burst.power_db / 20) / math.sqrt(2) * mf_gain(settings.mf_coef, 6)
    assert 0.92 * amplitude < result.amplitude < 1.08 * amplitude


def test_half_sample_timing_estimates():
    # Half a sample off the peak the correlations at the integer peak gave a frequency
    # error of about 1.2e-3 cycle a symbol rms and an amplitude up to 13 % low.
    rng = np.random.default_rng(300)
    settings = example_settings(rng, threshold=1152, preamble_segments=(4, 4, 4, 4))
    freq_errors, amplitude_errors = [], []
    for trial in range(40):
        codes = settings.preamble(trial % 4)
        burst = random_burst(rng, 700, preamble=codes, data_symbols=40,
                             timing=int(rng.integers(-8, 8)) + 0.5, power_db=-6.0)
        samples = channel_samples(1100, burst, rng, esn0_db=60)
        filtered = matched_filter(samples, settings.mf_coef, 6)
        request = AcqRequest(centre=716, half_window=8, preamble=trial % 4, segments=4)
        floor = noise_floor_run(filtered[:650], np.ones(650, bool), 6)
        result = acquire(filtered, request, settings, floor)
        assert result.detected
        freq_errors.append(result.freq / 65536 - burst.freq)
        amplitude = 1024 * 10 ** (-6 / 20) / math.sqrt(2) * mf_gain(settings.mf_coef, 6)
        amplitude_errors.append(result.amplitude / amplitude - 1)
    assert np.std(freq_errors) < 6e-4 and np.max(np.abs(freq_errors)) < 2.5e-3
    assert np.max(np.abs(amplitude_errors)) < 0.07


def test_noise_floor_steps():
    assert noise_floor_update(0, (3, 4), 8) == (25 * 256) >> 8
    assert noise_floor_update(1000, (0, 0), 8) == 1000 + ((-1000) >> 8)
    assert noise_floor_update(1, (0, 0), 8) == 0
    samples = np.array([[3, 4], [0, 0], [30, 40], [1, 1]])
    floor = 0
    for sample, use in zip(samples, [True, False, True, True]):
        floor = noise_floor_update(floor, sample, 2) if use else floor
    assert noise_floor_run(samples, [True, False, True, True], 2) == floor
    assert noise_floor_run(samples, [True] * 4, 2, hold=[True] * 4, floor=77) == 77


def test_noise_floor_settles_on_sample_power():
    rng = np.random.default_rng(9)
    samples = np.rint(rng.normal(0, 100, (6000, 2))).astype(np.int64)
    floor = noise_floor_run(samples, np.ones(6000, bool), 8)
    assert abs(floor / 256 / 20000 - 1) < 0.25
