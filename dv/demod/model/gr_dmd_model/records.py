from dataclasses import dataclass, field, fields

import numpy as np

from .channel import mf_coefficients

PREAMBLES = 4
PREAMBLE_MAX = 64
SEGMENT_LEN = 8

# Result codes of a status
DETECTED, MISSED, LATE, CONFIG_ERROR, OVERRUN, RATE_ERROR, ABORTED = range(7)
RESULT_NAMES = ("DETECTED", "MISSED", "LATE", "CONFIG_ERROR", "OVERRUN", "RATE_ERROR", "ABORTED")


@dataclass
class Settings:
    """Run-time settings of the registers (settings_t), at their reset values by default.

    preamble_symbols[i][k] is the 2-bit code of symbol k of preamble i (bit 0 the I sign,
    bit 1 the Q sign, 0 meaning +1); preamble_segments[i] is PRE_LEN of preamble i.
    """

    carrier_enable: int = 0
    mf_shift: int = 6
    mf_coef: list = field(default_factory=lambda: [0] * 17)
    preamble_symbols: list = field(default_factory=lambda: [[0] * PREAMBLE_MAX] * PREAMBLES)
    preamble_segments: list = field(default_factory=lambda: [0] * PREAMBLES)
    threshold: int = 0
    noise_shift: int = 8
    noise_hold: int = 0
    timing_kp: int = 3
    timing_ki: int = 13
    phase_kp: int = 8
    phase_ki: int = 15
    phase_limit: int = 0
    phase_soft: int = 0

    def preamble(self, index):
        """Codes of preamble index, 8 x PRE_LEN of them."""
        count = SEGMENT_LEN * int(self.preamble_segments[index])
        return np.asarray(self.preamble_symbols[index][:count], dtype=np.int64)

    def copy(self, **changes):
        values = {f.name: getattr(self, f.name) for f in fields(self)}
        values.update(changes)
        return Settings(**values)


def example_settings(rng=None, preamble_segments=(4, 2, 6, 8), **changes):
    """Settings with the RRC filter, random preambles and every carrier enabled."""
    rng = np.random.default_rng(0) if rng is None else rng
    symbols = [rng.integers(0, 4, PREAMBLE_MAX).tolist() for _ in range(PREAMBLES)]
    settings = Settings(carrier_enable=0xFFFF, mf_coef=mf_coefficients().tolist(),
                        preamble_symbols=symbols, preamble_segments=list(preamble_segments))
    return settings.copy(**changes)


@dataclass
class PlanEntry:
    """A plan entry (plan_entry_t)."""

    start: int
    carrier: int = 0
    half_window: int = 8
    preamble: int = 0
    modulation: int = 0
    data_symbols: int = 256
    llr_scale: int = 16
    tag: int = 0


@dataclass
class AcqRequest:
    """An acquisition request (acq_req_t). centre = start + 16, the filtered index."""

    centre: int
    half_window: int
    preamble: int
    segments: int
    carrier: int = 0
    slot: int = 0

    @classmethod
    def from_entry(cls, entry, settings, slot=0):
        return cls(centre=int(entry.start) + 16, half_window=int(entry.half_window),
                   preamble=int(entry.preamble),
                   segments=int(settings.preamble_segments[entry.preamble]),
                   carrier=int(entry.carrier), slot=slot)


@dataclass
class AcqResponse:
    """An acquisition result (acq_rsp_t), fields as unsigned or signed integers of their width."""

    detected: bool
    position: int = 0
    fraction: int = 0
    freq: int = 0
    phase: int = 0
    gain: int = 0
    amplitude: int = 0
    metric: int = 0
    carrier: int = 0
    slot: int = 0


@dataclass
class TrackResult:
    """The tracker's output for one burst.

    symbols: (n, 2) int64 data symbols delivered (yI, yQ). end: None when the burst ran to
    its last data symbol, otherwise the result code of its early end.
    """

    symbols: np.ndarray
    end: int = None


@dataclass
class BurstResult:
    """Outcome of one burst: the status fields and the soft values in order."""

    result: int
    symbols: int
    timing: int = 0
    freq: int = 0
    amplitude: int = 0
    phase: int = 0
    metric: int = 0
    soft: np.ndarray = field(default_factory=lambda: np.zeros(0, dtype=np.int64))
    acq: AcqResponse = None
    track: TrackResult = None
