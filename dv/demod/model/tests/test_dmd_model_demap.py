import itertools

import numpy as np
import pytest

from gr_dmd_model import (BITS_PER_SYMBOL, MODULATIONS, PSK8, QAM16, QPSK, beat_tdata,
                          constellation, map_bits, max_log_metrics, pack_beats, soft_values)

# The constellations as the specification lists them, built independently of the model
PSK8_POINTS = [(334, 139), (139, 334), (-139, 334), (-334, 139),
               (-334, -139), (-139, -334), (139, -334), (334, -139)]


def spec_point(modulation, bits):
    if modulation == QPSK:
        return (256 * (1 - 2 * bits[0]), 256 * (1 - 2 * bits[1]))
    if modulation == PSK8:
        label = 4 * bits[0] + 2 * bits[1] + bits[2]
        position = next(k for k in range(8) if k ^ (k >> 1) == label)
        return PSK8_POINTS[position]
    def level(sign, outer):
        return (1 - 2 * sign) * (342 if outer else 114)
    return (level(bits[0], bits[2]), level(bits[1], bits[3]))


def brute_soft(y, modulation, scale):
    m = BITS_PER_SYMBOL[modulation]
    labels = list(itertools.product((0, 1), repeat=m))
    out = []
    for b in range(m):
        best = [None, None]
        for bits in labels:
            s = spec_point(modulation, bits)
            d = (y[0] - s[0]) ** 2 + (y[1] - s[1]) ** 2
            if best[bits[b]] is None or d < best[bits[b]]:
                best[bits[b]] = d
        metric = best[0] - best[1]
        value = (metric * scale + (1 << 15)) >> 16
        out.append(min(max(value, -128), 127))
    return out


@pytest.mark.parametrize("modulation", MODULATIONS)
def test_constellation_matches_spec(modulation):
    points, bits = constellation(modulation)
    for point, label in zip(points.tolist(), bits.tolist()):
        assert tuple(point) == spec_point(modulation, label)
    energy = {QPSK: 131072, PSK8: 130877, QAM16: 129960}[modulation]
    assert (points ** 2).sum(axis=1).mean() == energy


@pytest.mark.parametrize("modulation", MODULATIONS)
def test_soft_against_brute_force(modulation):
    rng = np.random.default_rng(10 + modulation)
    y = np.concatenate([rng.integers(-2048, 2048, (150, 2)), rng.integers(-400, 400, (150, 2)),
                        [[-2048, -2048], [2047, 2047], [0, 0], [-2048, 2047]]])
    scales = rng.integers(0, 256, len(y))
    scales[:4] = [0, 1, 255, 16]
    m = BITS_PER_SYMBOL[modulation]
    for row, scale in zip(y, scales):
        got = soft_values(row[None, :], modulation, int(scale)).tolist()
        assert got == brute_soft(row.tolist(), modulation, int(scale)), (row, scale)
        assert len(got) == m


def test_metric_fits_26_bits():
    corners = np.array([[-2048, -2048], [2047, -2048], [-2048, 2047], [2047, 2047]])
    for modulation in MODULATIONS:
        assert np.abs(max_log_metrics(corners, modulation)).max() < 1 << 25


def test_qpsk_small_signal_rule():
    y = np.array([[8, -12], [-100, 40]])
    assert soft_values(y, QPSK, 16).tolist() == [-2, 3, 25, -10]


@pytest.mark.parametrize("modulation", MODULATIONS)
def test_noiseless_signs_recover_bits(modulation):
    rng = np.random.default_rng(modulation)
    bits = rng.integers(0, 2, 60 * BITS_PER_SYMBOL[modulation])
    soft = soft_values(map_bits(bits, modulation), modulation, 16)
    assert np.array_equal((soft > 0).astype(int), bits)
    assert np.all(soft != 0)


@pytest.mark.parametrize("count", [1, 7, 8, 9, 64, 66])
def test_beat_packing(count):
    values = (np.arange(count) % 255) - 127
    lanes, keep = pack_beats(values)
    assert lanes.shape == (-(-count // 8), 8)
    assert lanes.reshape(-1)[:count].tolist() == values.tolist()
    assert not lanes.reshape(-1)[count:].any()
    assert all(k == 0xFF for k in keep[:-1])
    assert keep[-1] == (0xFF if count % 8 == 0 else (1 << (count % 8)) - 1)
    word = beat_tdata(lanes[0])
    assert (word & 0xFF) == (values[0] & 0xFF)
    if count > 1:
        assert (word >> 8) & 0xFF == values[1] & 0xFF
