from dataclasses import dataclass, field

import numpy as np

from .crc import CRC_NONE, crc_check, crc_fold
from .job import PAYLOAD, JobSetup, job_setup
from .siso import siso_window
from .trellis import NUM_STATES


class IllegalJob(ValueError):
    pass


@dataclass
class HalfRecord:
    """What one half wrote, for the frames that ran it."""
    half: int
    ran: np.ndarray              # (F,) bool
    words: np.ndarray            # (F, N) uint32, natural index
    decisions: np.ndarray        # (F, N, 2)
    mismatch: np.ndarray         # (F, W_eff)
    crc: np.ndarray              # (F, W_eff), natural halves only
    crc_fold: np.ndarray         # (F,), natural halves with a CRC only
    alpha_end: np.ndarray        # (F, W_eff, 8)
    beta_start: np.ndarray       # (F, W_eff, 8)
    beta_sub_start: list         # per window (F, S_w, 8)


@dataclass
class DecodeResult:
    setup: JobSetup
    bits: np.ndarray             # (F, 2N) final decoded bits
    decisions: np.ndarray        # (F, N, 2)
    halves: np.ndarray           # (F,) halves run
    early_stop: np.ndarray       # (F,) bool
    crc_pass: np.ndarray         # (F,) bool
    halves_record: list = field(default_factory=list)

    def status_fields(self, frame=0):
        return {"halves": int(self.halves[frame]), "crc_pass": bool(self.crc_pass[frame]),
                "early_stop": bool(self.early_stop[frame])}


def _as_setup(job, build):
    setup = job if isinstance(job, JobSetup) else job_setup(job, build)
    if not setup.legal:
        raise IllegalJob(", ".join(setup.errors))
    return setup


def decode(soft, job, build=PAYLOAD, record=True, wide=False, stats=None):
    """Bit-exact decoding of depunctured couples soft (F, N, 6) for one job context or setup."""
    setup = _as_setup(job, build)
    ctx = setup.ctx
    code = setup.build.code
    soft = np.asarray(soft, dtype=np.int64)
    if soft.ndim == 2:
        soft = soft[None]
    frames, n = soft.shape[:2]
    if n != setup.n or soft.shape[2] != 6:
        raise ValueError(f"soft input must be (F, {setup.n}, 6)")
    crc_mode = ctx["crc_mode"]
    lengths, starts = setup.window_lengths, setup.window_starts
    win_eff = setup.win_eff
    natural_order = np.arange(n)

    memory = np.zeros((frames, n), dtype=np.uint32)
    decisions = np.zeros((frames, n, 2), dtype=np.uint8)
    final = np.zeros((frames, n, 2), dtype=np.uint8)
    halves = np.full(frames, setup.halves_max, dtype=np.int64)
    early = np.zeros(frames, dtype=bool)
    active = np.ones(frames, dtype=bool)
    boundary = [None, None]
    history = []

    for half in range(setup.halves_max):
        rows = np.flatnonzero(active)
        interleaved = half % 2 == 1
        order = setup.pi if interleaved else natural_order
        old = boundary[half % 2]
        alpha_end = np.zeros((rows.size, win_eff, NUM_STATES), dtype=np.int64)
        beta_start = np.zeros_like(alpha_end)
        sub_starts = []
        mismatch = np.zeros((rows.size, win_eff), dtype=bool)
        crc = np.zeros((rows.size, win_eff), dtype=np.int64)
        read = memory[rows]
        written = np.zeros_like(read)

        for w in range(win_eff):
            span = slice(starts[w], starts[w] + lengths[w])
            addresses = order[span]
            inits = {}
            if old is not None:
                inits = {
                    "alpha_init": old["alpha_end"][rows, (w - 1) % win_eff],
                    "beta_edge_init": old["beta_start"][rows, (w + 1) % win_eff],
                    "beta_sub_init": old["beta_sub_start"][w][rows, 1:],
                }
            result = siso_window(
                soft[rows, span], read[:, addresses],
                interleaved=interleaved, first_half=half == 0, first_iter=half < 2,
                log_map=ctx["log_map"], scale=ctx["scale"], crc_mode=crc_mode,
                crc_init_ones=w == 0, swap=setup.swap[span] if interleaved else None,
                code=code, wide=wide, stats=stats, **inits)
            written[:, addresses] = result.words
            decisions[rows[:, None], addresses[None, :]] = result.decisions
            alpha_end[:, w] = result.alpha_end
            beta_start[:, w] = result.beta_start
            sub_starts.append(result.beta_sub_start)
            mismatch[:, w] = result.mismatch
            crc[:, w] = result.crc

        memory[rows] = written
        if boundary[half % 2] is None:
            boundary[half % 2] = {
                "alpha_end": np.zeros((frames, win_eff, NUM_STATES), dtype=np.int64),
                "beta_start": np.zeros((frames, win_eff, NUM_STATES), dtype=np.int64),
                "beta_sub_start": [np.zeros((frames,) + s.shape[1:], dtype=np.int64)
                                   for s in sub_starts]}
        store = boundary[half % 2]
        store["alpha_end"][rows] = alpha_end
        store["beta_start"][rows] = beta_start
        for w, vectors in enumerate(sub_starts):
            store["beta_sub_start"][w][rows] = vectors

        # stop test after natural halves from the second iteration on
        folded = np.zeros(rows.size, dtype=np.int64)
        if crc_mode != CRC_NONE and not interleaved:
            folded = crc_fold(crc, lengths, crc_mode)
        if ctx["early_stop"] and not interleaved and half >= 2:
            passed = ~mismatch.any(axis=1)
            if crc_mode != CRC_NONE:
                passed &= folded == 0
            stopped = rows[passed]
            final[stopped] = decisions[stopped]
            halves[stopped] = half + 1
            early[stopped] = True
            active[stopped] = False

        if record:
            history.append(_half_record(half, frames, rows, written, decisions, mismatch, crc,
                                        folded, alpha_end, beta_start, sub_starts, n))
        if not active.any():
            break

    rows = np.flatnonzero(active)
    final[rows] = decisions[rows]
    bits = final.reshape(frames, 2 * n)
    crc_pass = np.zeros(frames, dtype=bool)
    if crc_mode != CRC_NONE:
        crc_pass = crc_check(bits, crc_mode)
    return DecodeResult(setup=setup, bits=bits, decisions=final, halves=halves,
                        early_stop=early, crc_pass=crc_pass, halves_record=history)


def _half_record(half, frames, rows, written, decisions, mismatch, crc, folded,
                 alpha_end, beta_start, sub_starts, n):
    def expand(values, shape_tail, dtype):
        full = np.zeros((frames,) + shape_tail, dtype=dtype)
        full[rows] = values
        return full

    ran = np.zeros(frames, dtype=bool)
    ran[rows] = True
    win_eff = mismatch.shape[1]
    return HalfRecord(
        half=half, ran=ran,
        words=expand(written, (n,), np.uint32),
        decisions=np.where(ran[:, None, None], decisions, 0).astype(np.uint8),
        mismatch=expand(mismatch, (win_eff,), bool),
        crc=expand(crc, (win_eff,), np.int64),
        crc_fold=expand(folded, (), np.int64),
        alpha_end=expand(alpha_end, alpha_end.shape[1:], np.int64),
        beta_start=expand(beta_start, beta_start.shape[1:], np.int64),
        beta_sub_start=[expand(s, s.shape[1:], np.int64) for s in sub_starts])
