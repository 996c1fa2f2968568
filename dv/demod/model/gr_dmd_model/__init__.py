"""Bit-exact DSP model and floating-point channel model of the TDMA burst demodulator.

Samples of one carrier are int arrays of shape (n, 2) with columns I and Q, indexed from
the carrier's first sample after reset (input index 0). Filtered samples are the same
shape, indexed by filtered index (the matched filter's output n for input n). Integers are
exact (int64 or Python int).

Matched filter (mf)
    matched_filter(samples, coefs, mf_shift) -> filtered (n, 2)
    mf_taps(coefs) -> the 33 taps

Demapper (demap)
    soft_values(symbols, modulation, llr_scale) -> soft values in symbol and bit order
    max_log_metrics(symbols, modulation) -> D_b, shape (n, m)
    constellation(modulation), map_bits(bits, modulation)
    pack_beats(values) -> (lanes (beats, 8), keep (beats,)), beat_tdata(lanes) -> int
    QPSK, PSK8, QAM16 = 0, 1, 2; BITS_PER_SYMBOL

Acquisition (acq), from the algorithm specification's Acquisition section
    acquire(filtered, request, settings, noise_floor, base=0, trace=None) -> AcqResponse
    (acq_rsp_t fields); request is an AcqRequest(centre, half_window, preamble, segments)
    or AcqRequest.from_entry(entry, settings)
    noise_floor_update(floor, sample, noise_shift) -> the floor after one filtered sample
    noise_floor_run(filtered, outside, noise_shift, floor=0, hold=None, trace=False)
    vector_angle(X, Y) -> the CORDIC angle in 2^-24 cycle

Tracking (track), from the algorithm specification's Tracking section
    track(filtered, start, settings, base=0, symbols=None, trace=None) -> TrackResult with
    the data symbols y (D, 2); start is a TrackStart (trk_start_t fields) or
    TrackStart.from_response(acq_response, entry, settings)
    track_burst(filtered, start, settings, base=0) -> ([(kind, yI, yQ)], per-symbol state)
    visit_schedule(n_list) -> ring word read and symbol produced by each visit
    RECOMMENDED_LOOPS: the recommended TIMING_LOOP and PHASE_LOOP shifts as Settings fields

Whole burst (burst)
    demodulate_burst(samples, entry, settings, noise_floor=None, filtered=None, base=0)
    -> BurstResult: status fields (result, symbols, timing, freq, amplitude, phase, metric),
    soft values, and the acquisition and tracker results. With noise_floor None the floor
    averages every filtered sample ahead of the burst's region from zero.
    entry_legal(entry, settings), region(entry, settings), extent(entry, settings),
    status_timing(acq_response, centre)

Records (records)
    Settings (settings_t), example_settings(), PlanEntry (plan_entry_t), AcqRequest
    (acq_req_t, AcqRequest.from_entry), AcqResponse (acq_rsp_t), TrackResult, BurstResult,
    result codes DETECTED .. ABORTED

Channel model (channel), floating point
    Burst(start, preamble, modulation, bits, timing, freq, phase, ppm, power_db)
    random_burst(rng, start, ...) with offsets drawn over the specification's ranges
    channel_samples(length, bursts, rng, noise_db=None, esn0_db=None) -> int16 (length, 2)
    noise_only(length, noise_db, rng), noise_db_for(esn0_db, power_db)
    filtered_noise_power(coefs, mf_shift, noise_db), settled_floor(coefs, mf_shift, noise_db):
    the noise floor that the averaging converges to
    mf_coefficients() -> MF_COEF c[0] .. c[16]; recommended_mf_shift(coefs, power_db_max)
    ideal_symbols(samples, burst), ideal_soft(samples, burst, llr_scale): the perfectly
    synchronized receiver of the accuracy comparison
"""

from .channel import (FULL_SCALE, ROLLOFF, SPAN, SYMBOL_SCALE, Burst, burst_points,
                      burst_symbols, channel_samples, filtered_noise_power, ideal_points,
                      ideal_soft, ideal_symbols, mf_coefficients, mf_gain, noise, noise_db_for,
                      noise_only, preamble_points, quantize, random_burst, recommended_mf_shift,
                      rrc, settled_floor, shape)
from .demap import (BITS_PER_SYMBOL, MODULATIONS, PSK8, QAM16, QPSK, beat_tdata, constellation,
                    map_bits, max_log_metrics, pack_beats, soft_values)
from .fixed import round_shift, sat, unsigned, wrap
from .mf import MF_DELAY, matched_filter, mf_taps, ring_words
from .records import (ABORTED, CONFIG_ERROR, DETECTED, LATE, MISSED, OVERRUN, RATE_ERROR,
                      RESULT_NAMES, AcqRequest, AcqResponse, BurstResult, PlanEntry, Settings,
                      TrackResult, example_settings)
from .acq import acquire, noise_floor_run, noise_floor_update, vector_angle
from .track import RECOMMENDED_LOOPS, TrackStart, track, track_burst, visit_schedule
from .burst import demodulate_burst, entry_legal, extent, region, status_timing
