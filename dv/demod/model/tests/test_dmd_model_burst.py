import numpy as np
import pytest

from gr_dmd_model import (BITS_PER_SYMBOL, CONFIG_ERROR, DETECTED, MISSED, MODULATIONS, QPSK,
                          RECOMMENDED_LOOPS, PlanEntry, channel_samples, demodulate_burst,
                          example_settings, ideal_soft, matched_filter, noise_db_for, noise_only,
                          pack_beats, random_burst, status_timing)
from gr_dmd_model.records import AcqResponse

START = 1200


def burst_case(seed, modulation, data_symbols, esn0_db, half_window=8, **offsets):
    rng = np.random.default_rng(seed)
    settings = example_settings(rng, threshold=1152, **RECOMMENDED_LOOPS)
    timing = offsets.pop("timing", rng.uniform(-2 * half_window + 0.5, 2 * half_window - 0.5))
    burst = random_burst(rng, START, modulation=modulation, preamble=settings.preamble(0),
                         data_symbols=data_symbols, timing=timing, **offsets)
    length = START + 2 * (32 + data_symbols) + 4 * half_window + 100
    samples = channel_samples(length, burst, rng, esn0_db=esn0_db)
    entry = PlanEntry(start=START, half_window=half_window, preamble=0, modulation=modulation,
                      data_symbols=data_symbols, llr_scale=32, tag=0x5A)
    return settings, burst, samples, entry


@pytest.mark.parametrize("seed", range(4))
def test_clean_qpsk_burst_has_no_bit_errors(seed):
    settings, burst, samples, entry = burst_case(seed, QPSK, 424, 20.0)
    result = demodulate_burst(samples, entry, settings)
    assert result.result == DETECTED and result.symbols == 424
    assert result.soft.size == 848
    assert np.array_equal((result.soft > 0).astype(int), burst.bits)
    assert abs(result.timing / 256 - burst.timing) < 0.25
    assert abs(result.freq / 65536 - burst.freq) < 0.002


@pytest.mark.parametrize("modulation", MODULATIONS)
def test_every_modulation_at_its_limits(modulation):
    settings, burst, samples, entry = burst_case(
        10 + modulation, modulation, 1024, 25.0, half_window=16, timing=31.3, freq=-0.02,
        ppm=100.0, power_db=-24.0)
    result = demodulate_burst(samples, entry, settings)
    assert result.result == DETECTED
    assert result.soft.size == 1024 * BITS_PER_SYMBOL[modulation]
    assert np.array_equal((result.soft > 0).astype(int), burst.bits)


def test_soft_values_close_to_the_ideal_receiver():
    settings, burst, samples, entry = burst_case(20, QPSK, 1000, 6.0, freq=0.012, ppm=-60.0)
    result = demodulate_burst(samples, entry, settings)
    ideal = ideal_soft(samples, burst, entry.llr_scale)
    assert result.result == DETECTED
    model_errors = ((result.soft > 0).astype(int) != burst.bits).sum()
    ideal_errors = ((ideal > 0).astype(int) != burst.bits).sum()
    assert ideal_errors > 0 and model_errors <= 1.6 * ideal_errors + 5
    assert np.corrcoef(result.soft, ideal)[0, 1] > 0.9


def test_noise_only_is_missed():
    rng = np.random.default_rng(30)
    settings = example_settings(rng, threshold=1152, **RECOMMENDED_LOOPS)
    samples = noise_only(START + 400, noise_db_for(1.0, -6.0), rng)
    entry = PlanEntry(start=START, half_window=8, preamble=0, data_symbols=32)
    result = demodulate_burst(samples, entry, settings)
    assert result.result == MISSED and result.symbols == 0 and result.soft.size == 0
    assert result.metric > 0
    assert (result.timing, result.freq, result.amplitude, result.phase) == (0, 0, 0, 0)


@pytest.mark.parametrize("change", [dict(half_window=17), dict(data_symbols=31),
                                    dict(data_symbols=8193), dict(modulation=3),
                                    dict(carrier=2)])
def test_illegal_entries(change):
    settings, _, samples, _ = burst_case(40, QPSK, 64, 20.0)
    settings = settings.copy(carrier_enable=0b11)
    fields = dict(start=START, half_window=8, preamble=0, data_symbols=64)
    fields.update(change)
    assert demodulate_burst(samples, PlanEntry(**fields), settings).result == CONFIG_ERROR
    bad_preamble = settings.copy(preamble_segments=[1, 4, 4, 4])
    entry = PlanEntry(start=START, half_window=8, preamble=0, data_symbols=64)
    assert demodulate_burst(samples, entry, bad_preamble).result == CONFIG_ERROR


def test_status_timing_field():
    response = AcqResponse(detected=True, position=99, fraction=0x8000)
    assert status_timing(response, 100) == -128
    response = AcqResponse(detected=True, position=(5 - 20) & 0xFFFFFFFF, fraction=0x00FF)
    assert status_timing(response, 5) == -20 * 256
    response = AcqResponse(detected=True, position=2, fraction=0x01FF)
    assert status_timing(response, 0xFFFFFFFF) == 3 * 256 + 1


def test_beats_of_a_burst():
    settings, burst, samples, entry = burst_case(50, 1, 35, 30.0)
    result = demodulate_burst(samples, entry, settings)
    lanes, keep = pack_beats(result.soft)
    assert lanes.shape == (14, 8) and keep[-1] == 0x01
    assert lanes.reshape(-1)[:105].tolist() == result.soft.tolist()


def test_indices_wrap_at_two_to_the_32():
    settings, burst, samples, entry = burst_case(60, QPSK, 64, 20.0)
    plain = demodulate_burst(samples, entry, settings)
    filtered = matched_filter(samples, settings.mf_coef, settings.mf_shift)
    base = (1 << 32) - 1000
    moved = PlanEntry(**dict(vars(entry), start=(entry.start + base) & 0xFFFFFFFF))
    wrapped = demodulate_burst(None, moved, settings, filtered=filtered, base=base)
    assert wrapped.result == plain.result == DETECTED
    assert np.array_equal(wrapped.soft, plain.soft)
    assert (wrapped.timing, wrapped.freq, wrapped.phase, wrapped.metric) == \
        (plain.timing, plain.freq, plain.phase, plain.metric)
    assert wrapped.acq.position == (plain.acq.position + base) & 0xFFFFFFFF
