import numpy as np

from .acq import acquire, noise_floor_run
from .demap import soft_values
from .fixed import wrap
from .mf import MF_DELAY, matched_filter
from .records import CONFIG_ERROR, DETECTED, MISSED, SEGMENT_LEN, AcqRequest, BurstResult
from .track import TrackStart, track

INDEX_MASK = (1 << 32) - 1


def entry_legal(entry, settings, carriers=16):
    """The push-time legality rules of a plan entry against the settings."""
    segments = int(settings.preamble_segments[entry.preamble])
    return (0 <= entry.carrier < carriers
            and (int(settings.carrier_enable) >> entry.carrier) & 1 == 1
            and 0 <= entry.half_window <= 16
            and 32 <= entry.data_symbols <= 8192
            and entry.modulation in (0, 1, 2)
            and 2 <= segments <= 8)


def region(entry, settings):
    """(first, last) filtered indices of the burst's region, c - 2H - 4 .. c + 2H + 2P + 3."""
    c = int(entry.start) + MF_DELAY
    h = int(entry.half_window)
    p = SEGMENT_LEN * int(settings.preamble_segments[entry.preamble])
    return c - 2 * h - 4, c + 2 * h + 2 * p + 3


def extent(entry, settings):
    """(first, last) filtered indices of the burst's extent, which the noise floor leaves out."""
    first, last = region(entry, settings)
    return first, last + 2 * int(entry.data_symbols)


def status_timing(response, centre):
    """Status timing field: floor((2^16 (position - c) + fraction) / 2^8), signed 16 bits."""
    difference = wrap((int(response.position) - int(centre)) & INDEX_MASK, 32)
    return wrap(((difference << 16) + int(response.fraction)) >> 8, 16)


def demodulate_burst(samples, entry, settings, noise_floor=None, filtered=None, base=0,
                     check_legal=True):
    """A whole burst of one carrier: matched filter, acquisition, tracking and demapper.

    samples: the carrier's input samples from index 0, (n, 2); or filtered: its filtered
    samples, filtered[i] being filtered index base + i. entry: PlanEntry. settings: Settings.
    noise_floor: the carrier's floor when the request is taken; None averages every filtered
    sample before the burst's region, starting from a floor of zero, as a carrier with no
    other burst would. Every sample of the burst is assumed to reach the tracker in time
    (no LATE, OVERRUN or abort). Returns a BurstResult with the status fields and the soft
    values.
    """
    if check_legal and not entry_legal(entry, settings):
        return BurstResult(result=CONFIG_ERROR, symbols=0)
    if filtered is None:
        filtered = matched_filter(samples, settings.mf_coef, settings.mf_shift)
    centre = int(entry.start) + MF_DELAY
    if noise_floor is None:
        first = (region(entry, settings)[0] - base) & INDEX_MASK
        noise_floor = noise_floor_run(filtered[:first], np.ones(first, dtype=bool),
                                      settings.noise_shift)
    request = AcqRequest.from_entry(entry, settings)
    response = acquire(filtered, request, settings, noise_floor, base=base)
    if not response.detected:
        return BurstResult(result=MISSED, symbols=0, metric=response.metric, acq=response)

    start = TrackStart.from_response(response, entry, settings)
    tracked = track(filtered, start, settings, base=base)
    soft = soft_values(tracked.symbols, entry.modulation, entry.llr_scale)
    result = DETECTED if tracked.end is None else tracked.end
    return BurstResult(result=result, symbols=len(tracked.symbols),
                       timing=status_timing(response, centre), freq=response.freq,
                       amplitude=response.amplitude, phase=response.phase,
                       metric=response.metric, soft=soft, acq=response, track=tracked)

