import hashlib
import math

import numpy as np
import pytest

from gr_dmd_model import (MODULATIONS, PSK8, QAM16, QPSK, RECOMMENDED_LOOPS, TrackStart,
                          channel_samples, constellation, example_settings, map_bits,
                          matched_filter, mf_gain, random_burst, track, visit_schedule)
from gr_dmd_model import regs
from gr_dmd_model.track import (SINE, WEIGHTS, decision, phase_shifts, round_pow2,
                                soft_reference)


def lagrange(u):
    return (-u * (u - 1) * (u - 2) / 6, (u + 1) * (u - 1) * (u - 2) / 2,
            -(u + 1) * u * (u - 2) / 2, (u + 1) * u * (u - 1) / 6)


def test_tables():
    assert len(WEIGHTS) == 129 and WEIGHTS[0] == (0, 16384, 0, 0)
    assert WEIGHTS[128] == (0, 0, 16384, 0)
    for j, row in enumerate(WEIGHTS):
        exact = [16384 * w for w in lagrange(j / 128)]
        assert all(abs(got - value) <= 0.5 for got, value in zip(row, exact))
        assert abs(sum(row) - 16384) <= 2
    for a in range(1024):
        assert abs(SINE[a] - 4096 * math.sin(2 * math.pi * a / 1024)) <= 0.5


def test_round_pow2():
    assert round_pow2(5, 1) == 3 and round_pow2(-5, 1) == -2 and round_pow2(-6, 2) == -1
    assert round_pow2(7, 0) == 7 and round_pow2(7, -3) == 56


@pytest.mark.parametrize("modulation", MODULATIONS)
def test_decisions_are_nearest_points(modulation):
    rng = np.random.default_rng(modulation)
    points, _ = constellation(modulation)
    for y in rng.integers(-700, 700, (400, 2)):
        distance = ((points - y) ** 2).sum(axis=1)
        if np.sort(distance)[1] == distance.min():
            continue
        assert decision(int(y[0]), int(y[1]), modulation) == tuple(points[distance.argmin()])


def start_for(burst, settings, shift, modulation, data_symbols, **changes):
    """The start an ideal acquisition would give: exact timing, frequency, phase and gain."""
    amplitude = 1024 * 10 ** (burst.power_db / 20) / math.sqrt(2) * mf_gain(settings.mf_coef,
                                                                           shift)
    position = burst.start + 16 + burst.timing
    fields = dict(position=int(math.floor(position)),
                  fraction=int((position % 1) * 65536),
                  freq=int(round(burst.freq * 65536)) & 0xFFFF,
                  phase=int(round(burst.phase * 65536)) & 0xFFFF,
                  gain=int(round(2 ** 20 / amplitude)), preamble=0, segments=4,
                  modulation=modulation, data_symbols=data_symbols)
    fields.update(changes)
    return TrackStart(**fields)


@pytest.mark.parametrize("modulation", MODULATIONS)
def test_noiseless_burst_lands_on_the_points(modulation):
    rng = np.random.default_rng(20 + modulation)
    settings = example_settings(rng, **RECOMMENDED_LOOPS)
    burst = random_burst(rng, 100, modulation=modulation, preamble=settings.preamble(0),
                         data_symbols=300, freq=0.0, phase=0.0, ppm=0.0, timing=0.3,
                         power_db=-6.0)
    filtered = matched_filter(channel_samples(800, burst, rng), settings.mf_coef, 6)
    trace = {}
    result = track(filtered, start_for(burst, settings, 6, modulation, 300), settings,
                   trace=trace)
    assert result.symbols.shape == (300, 2) and result.end is None
    error = result.symbols - map_bits(burst.bits, modulation)
    # cubic interpolation at two samples a symbol and the timing loop's jitter leave a floor
    # near 27 dB
    assert 10 * np.log10(131072 / (error ** 2).sum(axis=1).mean()) > 24
    assert np.abs(error).max() < 48
    assert not any(trace["carry"])
    assert trace["n"][:3] == [116, 118, 120]


@pytest.mark.parametrize("ppm", [-100.0, 100.0])
def test_clock_offset_slips(ppm):
    rng = np.random.default_rng(30)
    settings = example_settings(rng, **RECOMMENDED_LOOPS)
    data_symbols = 8192
    burst = random_burst(rng, 200, modulation=QPSK, preamble=settings.preamble(0),
                         data_symbols=data_symbols, freq=0.015, phase=0.7, ppm=ppm, timing=0.45,
                         power_db=-10.0)
    length = 200 + 2 * (32 + data_symbols) + 300
    filtered = matched_filter(channel_samples(length, burst, rng, esn0_db=25), settings.mf_coef, 6)
    trace = {}
    result = track(filtered, start_for(burst, settings, 6, QPSK, data_symbols), settings,
                   trace=trace)
    soft_bits = np.concatenate([(result.symbols[:, 0] < 0), (result.symbols[:, 1] < 0)])
    bits = burst.bits.reshape(-1, 2)
    assert np.array_equal(soft_bits, np.concatenate([bits[:, 0], bits[:, 1]]))
    carries = np.array(trace["carry"])
    assert set(carries.tolist()) <= {-1, 0, 1}
    drift = 2 * (32 + data_symbols) * (1 / (1 + 1e-6 * ppm) - 1)
    assert abs(carries.sum() - drift) < 1.0 and carries.any()
    # the last symbol's interpolation point is on its true centre
    last = trace["n"][-1] + trace["mu"][-1] / 2 ** 24
    true = burst.start + 16 + burst.timing + burst.spacing * (32 + data_symbols - 1)
    assert abs(last - true) < 0.15


def test_visit_schedule_covers_every_symbol():
    rng = np.random.default_rng(40)
    n = 1001 + np.cumsum(2 + rng.choice([-1, 0, 0, 0, 0, 1], 400))
    n = np.concatenate([[1001], n])
    visits = visit_schedule(n)
    read = set()
    symbol = 0
    for word, k in visits:
        if word is not None:
            assert word not in read
            read.add(word)
        if k is not None:
            assert k == symbol
            needed = {(int(n[k]) + i) // 2 for i in range(-2, 3)}
            assert needed <= read
            symbol += 1
    assert symbol == len(n)
    assert visits[0] == ((1001 - 2) // 2, None) and visits[1][1] is None


def test_a_loop_shift_of_zero_is_exact():
    rng = np.random.default_rng(50)
    settings = example_settings(rng, timing_kp=31, timing_ki=31, phase_kp=0, phase_ki=31)
    filtered = rng.integers(-300, 300, (200, 2))
    start = TrackStart(position=50, fraction=0, freq=0, phase=0, gain=4096, preamble=0,
                       segments=2, modulation=QPSK, data_symbols=40)
    trace = {}
    track(filtered, start, settings, trace=trace)
    # with KP_P = 0 the phase moves by the new frequency plus 256 e_P a symbol
    steps = np.diff(trace["phi"]) - np.array(trace["freq"][1:]) - 256 * np.array(
        trace["e_phase"][:-1])
    assert not (steps % (1 << 24)).any()


def test_phase_loop_schedule():
    assert phase_shifts(0, 8, 15) == (6, 11)
    assert phase_shifts(2, 8, 15) == (6, 11)
    assert phase_shifts(31, 8, 15) == (7, 11)
    assert phase_shifts(62, 8, 15) == (7, 11)
    assert phase_shifts(63, 8, 15) == (8, 13)
    assert phase_shifts(126, 8, 15) == (8, 13)
    assert phase_shifts(127, 8, 15) == (8, 15)
    assert phase_shifts(5000, 8, 15) == (8, 15)
    assert phase_shifts(3, 4, 9) == (4, 9)
    assert phase_shifts(2 ** 20, 20, 30) == (20, 30)


def test_track_burst_kinds_and_state():
    from gr_dmd_model import track_burst
    rng = np.random.default_rng(60)
    settings = example_settings(rng, **RECOMMENDED_LOOPS)
    filtered = rng.integers(-300, 300, (300, 2))
    start = TrackStart(position=60, fraction=1234, freq=100, phase=40000, gain=4096,
                       preamble=1, segments=2, modulation=PSK8, data_symbols=50)
    symbols, state = track_burst(filtered, start, settings)
    assert [kind for kind, _, _ in symbols] == [0] * 49 + [1]
    plain = track(filtered, start, settings).symbols
    assert [(y_i, y_q) for _, y_i, y_q in symbols] == [tuple(row) for row in plain.tolist()]
    assert len(state["n"]) == 66 and state["n"][0] == 60 and state["mu"][0] == 1234 << 8
    assert state["phi"][0] == 40000 << 8 and state["freq"][0] == 100 << 8


# PHASE_LOOP LIMIT AND SOFT

def noisy_track(modulation, esn0_db=8.0, data_symbols=400, **loops):
    """A noisy burst tracked from a slightly wrong start, with its trace."""
    rng = np.random.default_rng(70 + modulation)
    settings = example_settings(rng, timing_kp=3, timing_ki=13, phase_kp=8, phase_ki=15,
                                **loops)
    burst = random_burst(rng, 100, modulation=modulation, preamble=settings.preamble(0),
                         data_symbols=data_symbols, power_db=-8.0)
    filtered = matched_filter(channel_samples(1100, burst, rng, esn0_db=esn0_db),
                              settings.mf_coef, 6)
    start = TrackStart(position=116, fraction=int(rng.integers(0, 65536)),
                       freq=int(rng.integers(-300, 300)) & 0xFFFF,
                       phase=int(rng.integers(0, 65536)), gain=int(rng.integers(3000, 6000)),
                       preamble=0, segments=4, modulation=modulation,
                       data_symbols=data_symbols)
    trace = {}
    result = track(filtered, start, settings, trace=trace)
    return result, trace


def test_loop_fields_at_zero_keep_the_loop():
    """Output and state of three bursts, digested, as the loop gave them before LIMIT and SOFT."""
    digest = hashlib.sha256()
    for modulation in MODULATIONS:
        result, trace = noisy_track(modulation, esn0_db=6.0 + 4 * modulation,
                                    phase_limit=0, phase_soft=0)
        digest.update(result.symbols.astype(np.int64).tobytes())
        for name in sorted(trace):
            digest.update(np.array(trace[name], dtype=np.int64).tobytes())
    assert digest.hexdigest() == ("bc8c9ce249b147efdef1d2a3b40baee0"
                                  "fbe17ad659534efbd89e796f35808c80")


def test_soft_reference_rule():
    assert soft_reference(100, 4) == 200 and soft_reference(-100, 4) == -200
    assert soft_reference(200, 4) == 256 and soft_reference(-2047, 7) == -256
    assert soft_reference(1, 1) == 1 and soft_reference(-1, 1) == 0
    assert soft_reference(-129, 1) == -64 and soft_reference(129, 3) == 194
    assert soft_reference(0, 5) == 0


@pytest.mark.parametrize("slope", [1, 4, 7])
def test_soft_qpsk_error(slope):
    result, trace = noisy_track(QPSK, esn0_db=3.0, phase_soft=slope)
    hard, hard_trace = noisy_track(QPSK, esn0_db=3.0)
    # the preamble is untouched, the data errors follow the soft rule
    assert trace["e_phase"][:32] == hard_trace["e_phase"][:32]
    for k, (y_i, y_q) in enumerate(result.symbols.tolist()):
        expected = y_q * soft_reference(y_i, slope) - y_i * soft_reference(y_q, slope)
        assert trace["e_phase"][32 + k] == expected
    assert not np.array_equal(result.symbols, hard.symbols)


def test_limit_of_8psk_error():
    result, trace = noisy_track(PSK8, esn0_db=10.0, phase_limit=40)
    for k, (y_i, y_q) in enumerate(result.symbols.tolist()):
        ref_i, ref_q = decision(y_i, y_q, PSK8)
        expected = max(-10240, min(10240, y_q * ref_i - y_i * ref_q))
        assert trace["e_phase"][32 + k] == expected
    assert max(abs(e) for e in trace["e_phase"][32:]) == 10240
    _, free = noisy_track(PSK8, esn0_db=10.0)
    assert trace["e_phase"][:32] == free["e_phase"][:32]
    assert max(abs(e) for e in free["e_phase"][:32]) > 10240


@pytest.mark.parametrize("modulation,loops", [(QPSK, dict(phase_limit=255)),
                                              (PSK8, dict(phase_soft=7)),
                                              (QAM16, dict(phase_soft=7, phase_limit=1))])
def test_fields_of_other_modulations_change_nothing(modulation, loops):
    result, trace = noisy_track(modulation, esn0_db=9.0, **loops)
    plain, plain_trace = noisy_track(modulation, esn0_db=9.0)
    assert np.array_equal(result.symbols, plain.symbols) and trace == plain_trace


def test_phase_loop_register_fields():
    model = regs.RegisterModel(regs.FULL)
    assert model.read(regs.PHASE_LOOP) == (0x0F08, False)
    assert model.loop_shifts()["phase_limit"] == 0 and model.loop_shifts()["phase_soft"] == 0
    model.write(regs.PHASE_LOOP, 0xFFFFFFFF)
    assert model.read(regs.PHASE_LOOP) == (0x07FF1F1F, False)
    model.write(regs.PHASE_LOOP, (4 << 24) | (96 << 16) | (15 << 8) | 8)
    assert model.loop_shifts() == dict(timing_kp=3, timing_ki=13, phase_kp=8, phase_ki=15,
                                       phase_limit=96, phase_soft=4)
    assert {k: v for k, v in model.loop_shifts().items() if k.startswith("phase_")} == {
        k: v for k, v in RECOMMENDED_LOOPS.items() if k.startswith("phase_")}
