from dataclasses import dataclass

import numpy as np

from .crc import CRC_NONE, crc_ones, crc_register
from .encoder import swap_symbol
from .job import sub_window_lengths
from .trellis import DEFAULT_CODE, NUM_STATES

METRIC_BITS = 14
METRIC_MASK = (1 << METRIC_BITS) - 1
METRIC_HALF = 1 << (METRIC_BITS - 1)
BOUNDARY_BITS = 12
EXT_BITS = 10
EXT_MASK = (1 << EXT_BITS) - 1

# round(8 ln(1 + exp(-n / 8))) for n = 0 .. 21, zero above
LUT_VALUES = (6, 5, 5, 4, 4, 3, 3, 3, 3, 2, 2, 2, 2, 1, 1, 1, 1, 1, 1, 1, 1, 1)
LUT_INDEX_LIMIT = 32
LUT_LOG_MAP = np.zeros(LUT_INDEX_LIMIT + 1, dtype=np.int64)
LUT_LOG_MAP[:len(LUT_VALUES)] = LUT_VALUES
LUT_MAX_LOG = np.zeros(LUT_INDEX_LIMIT + 1, dtype=np.int64)


class TracebackMismatch(AssertionError):
    pass


def lut_table(log_map):
    return LUT_LOG_MAP if log_map else LUT_MAX_LOG


def saturate(value, bits):
    return np.clip(value, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


def sign_extend(value, bits):
    value = np.asarray(value, dtype=np.int64) & ((1 << bits) - 1)
    return (value ^ (1 << (bits - 1))) - (1 << (bits - 1))


# EXCHANGE WORD

def pack_word(v01, v10, v11, dec):
    word = ((np.asarray(v01, dtype=np.int64) & EXT_MASK)
            | ((np.asarray(v10, dtype=np.int64) & EXT_MASK) << EXT_BITS)
            | ((np.asarray(v11, dtype=np.int64) & EXT_MASK) << (2 * EXT_BITS))
            | ((np.asarray(dec, dtype=np.int64) & 3) << 30))
    return word.astype(np.uint32)


def unpack_word(word):
    """Fields v01, v10, v11 (signed) and dec = 2 x1 + x2 of exchange words."""
    word = np.asarray(word, dtype=np.int64)
    return (sign_extend(word, EXT_BITS), sign_extend(word >> EXT_BITS, EXT_BITS),
            sign_extend(word >> (2 * EXT_BITS), EXT_BITS), (word >> 30) & 3)


# METRIC ARITHMETIC

class Arith:
    """Metric arithmetic modulo 2^14, or on exact integers when wide is set."""

    def __init__(self, wide=False):
        self.wide = wide

    def wrap(self, value):
        return value if self.wide else value & METRIC_MASK

    def diff(self, x, y):
        if self.wide:
            return x - y
        return ((x - y + METRIC_HALF) & METRIC_MASK) - METRIC_HALF

    def max_star(self, x, y, lut):
        delta = self.diff(x, y)
        pick = np.where(delta >= 0, x, y)
        return self.wrap(pick + lut[np.minimum(np.abs(delta), LUT_INDEX_LIMIT)]), delta

    def acs(self, cand, lut):
        """Radix-2x2 tree over candidates (..., 4); result and d0, d1, d2."""
        a, d0 = self.max_star(cand[..., 0], cand[..., 1], lut)
        b, d1 = self.max_star(cand[..., 2], cand[..., 3], lut)
        result, d2 = self.max_star(a, b, lut)
        return result, d0, d1, d2

    def unmax(self, value, delta, lut):
        """Invert one max* step: the pair (x, y) with max*(x, y) = value and d(x, y) = delta."""
        top = self.wrap(value - lut[np.minimum(np.abs(delta), LUT_INDEX_LIMIT)])
        x = np.where(delta >= 0, top, self.wrap(top + delta))
        y = np.where(delta >= 0, self.wrap(top - delta), top)
        return x, y

    def traceback(self, value, d0, d1, d2, lut):
        """Sums m(z) (..., 4) rebuilt from a state's metric and its stored differences."""
        a, b = self.unmax(value, d2, lut)
        m0, m1 = self.unmax(a, d0, lut)
        m2, m3 = self.unmax(b, d1, lut)
        return np.stack([m0, m1, m2, m3], axis=-1)


def exact_max_star(x, y, log_map):
    table = LUT_LOG_MAP if log_map else LUT_MAX_LOG
    return np.maximum(x, y) + table[np.minimum(np.abs(x - y), 22)]


def llr_tree(terms, log_map):
    """Fixed max* tree over the state axis (-2) of terms (..., 8, 4)."""
    level = terms
    while level.shape[-2] > 1:
        level = exact_max_star(level[..., 0::2, :], level[..., 1::2, :], log_map)
    return level[..., 0, :]


def normalize_boundary(vector, arith):
    """Stored form sat12(d(x(s), x(0)))."""
    return saturate(arith.diff(vector, vector[..., :1]), BOUNDARY_BITS)


# WINDOW

@dataclass
class WindowResult:
    words: np.ndarray          # (F, L_w) uint32 written, window order, natural orientation
    decisions: np.ndarray      # (F, L_w, 2) {x1, x2}, natural orientation
    mismatch: np.ndarray       # (F,) bool
    crc: np.ndarray            # (F,) remainder, natural half only (zero otherwise)
    alpha_end: np.ndarray      # (F, 8) stored form
    beta_start: np.ndarray     # (F, 8) stored form
    beta_sub_start: np.ndarray  # (F, S, 8) stored form, sub-window 0 first
    alpha: np.ndarray          # (F, L_w, 8) alpha[k], 14-bit
    beta_bwd: np.ndarray       # (F, L_w, 8) beta[k+1] of the backward recursion
    beta_tb: np.ndarray        # (F, L_w, 8) beta[k+1] rebuilt by the traceback
    beta_cur: np.ndarray       # (F, L_w, 8) beta[k]
    diff_metrics: np.ndarray   # (F, L_w, 6) d0 d1 d2 of state 0, then of state t
    tb_sums: np.ndarray        # (F, L_w, 2, 4) m(z) of states 0 and t
    apo: np.ndarray            # (F, L_w, 3) apo(01), apo(10), apo(11), half orientation
    extrinsic: np.ndarray      # (F, L_w, 3) e(z) before scaling, half orientation
    values: np.ndarray         # (F, L_w, 3) saturated values written, half orientation
    sub_lengths: list


def _init_vector(value, frames, arith, first_iter):
    if first_iter or value is None:
        return np.zeros((frames, NUM_STATES), dtype=np.int64)
    value = np.broadcast_to(np.asarray(value, dtype=np.int64), (frames, NUM_STATES))
    if np.any(saturate(value, BOUNDARY_BITS) != value):
        raise ValueError("boundary vectors are 12-bit signed values")
    return arith.wrap(value.copy())


def _track(stats, key, value):
    if stats is not None and np.size(value):
        stats[key] = max(stats.get(key, 0), int(np.max(value)))


def _span(vectors, arith):
    rel = arith.diff(vectors, vectors[..., :1])
    return rel.max(axis=-1) - rel.min(axis=-1)


def siso_window(soft, words, *, interleaved, first_half, first_iter, log_map, scale,
                crc_mode=CRC_NONE, crc_init_ones=False, swap=None, alpha_init=None,
                beta_edge_init=None, beta_sub_init=None, length=None,
                code=DEFAULT_CODE, wide=False, stats=None):
    """One SISO window for one half.

    soft: (F, L_w, 6) couples of the window's own positions (A, B, Y1, W1, Y2, W2).
    words: (F, L_w) exchange words as read, window order, before any swap.
    swap: (L_w,) swap flags; defaults to even positions in an interleaved half.
    beta_sub_init: (F, S-1, 8), entry s starts the backward recursion of sub-window s.
    """
    arith = Arith(wide)
    lut = lut_table(log_map)
    soft = np.asarray(soft, dtype=np.int64)
    frames, win_len = soft.shape[:2]
    if length is not None and length != win_len:
        raise ValueError("window length does not match the inputs")
    words = np.broadcast_to(np.asarray(words, dtype=np.int64), (frames, win_len))
    if swap is None:
        swap = (np.arange(win_len) % 2 == 0) if interleaved else np.zeros(win_len, dtype=bool)
    swap = np.asarray(swap, dtype=bool)[None, :]
    subs = sub_window_lengths(win_len)
    starts = np.concatenate([[0], np.cumsum(subs)[:-1]]).astype(int)
    next_state = code.next_state
    prev_state = code.prev_state
    tb_pair = np.array([0, code.tb_state])

    # A-PRIORI VALUES
    if first_half:
        words = np.zeros_like(words)
    v01, v10, v11, dec_read = unpack_word(words)
    v01, v10 = np.where(swap, v10, v01), np.where(swap, v01, v10)
    dec_read = np.where(swap, swap_symbol(dec_read), dec_read)
    zero = np.zeros_like(v01)
    apr = np.stack([zero, v01, v10, v11], axis=-1)

    # BRANCH METRICS
    if interleaved:
        intrinsic = np.zeros_like(apr)
        parity_y, parity_w = soft[..., 4], soft[..., 5]
    else:
        soft_a, soft_b = soft[..., 0], soft[..., 1]
        intrinsic = np.stack([zero, soft_b, soft_a, soft_a + soft_b], axis=-1)
        parity_y, parity_w = soft[..., 2], soft[..., 3]
    gamma = ((apr + intrinsic)[:, :, None, :]
             + code.parity_y[None, None] * parity_y[:, :, None, None]
             + code.parity_w[None, None] * parity_w[:, :, None, None])
    gamma_mod = arith.wrap(gamma)
    if stats is not None:
        spread = gamma.reshape(frames, win_len, -1)
        _track(stats, "gamma_spread", spread.max(axis=-1) - spread.min(axis=-1))
        _track(stats, "gamma_abs", np.abs(gamma))

    # STARTING VECTORS
    alpha0 = _init_vector(alpha_init, frames, arith, first_iter)
    beta_inits = []
    for sub in range(len(subs) - 1):
        value = None if beta_sub_init is None else np.asarray(beta_sub_init)[..., sub, :]
        beta_inits.append(_init_vector(value, frames, arith, first_iter))
    beta_inits.append(_init_vector(beta_edge_init, frames, arith, first_iter))

    # BACKWARD RECURSION
    beta_next = np.empty((frames, win_len, NUM_STATES), dtype=np.int64)
    beta_cur = np.empty_like(beta_next)
    deltas = np.empty((frames, win_len, 3, NUM_STATES), dtype=np.int64)
    for sub, (start, sub_len) in enumerate(zip(starts, subs)):
        beta = beta_inits[sub]
        for i in range(start + sub_len - 1, start - 1, -1):
            beta_next[:, i] = beta
            beta, d0, d1, d2 = arith.acs(arith.wrap(beta[:, next_state] + gamma_mod[:, i]), lut)
            beta_cur[:, i] = beta
            deltas[:, i, 0], deltas[:, i, 1], deltas[:, i, 2] = d0, d1, d2
    _track(stats, "acs_diff", np.abs(deltas))

    # FORWARD RECURSION
    gamma_fwd = gamma_mod[:, :, prev_state, np.arange(4)[None, :]]
    alpha = np.empty_like(beta_next)
    state = alpha0
    for i in range(win_len):
        alpha[:, i] = state
        state, d0, d1, d2 = arith.acs(arith.wrap(state[:, prev_state] + gamma_fwd[:, i]), lut)
        if stats is not None:
            _track(stats, "acs_diff", np.abs(np.stack([d0, d1, d2])))
    alpha_end = state

    # TRACEBACK
    beta_tb = np.empty_like(beta_next)
    tb_sums = np.empty((frames, win_len, 2, 4), dtype=np.int64)
    pair_deltas = deltas[..., tb_pair]
    for start, sub_len in zip(starts, subs):
        pair = beta_cur[:, start][:, tb_pair]
        for i in range(start, start + sub_len):
            sums = arith.traceback(pair, pair_deltas[:, i, 0], pair_deltas[:, i, 1],
                                   pair_deltas[:, i, 2], lut)
            rebuilt = np.empty((frames, NUM_STATES), dtype=np.int64)
            rebuilt[:, next_state[tb_pair]] = arith.wrap(sums - gamma_mod[:, i, tb_pair, :])
            beta_tb[:, i] = rebuilt
            tb_sums[:, i] = sums
            pair = rebuilt[:, tb_pair]
    if not np.array_equal(beta_tb, beta_next):
        bad = np.argwhere(beta_tb != beta_next)[0]
        raise TracebackMismatch(f"traceback beta differs at frame {bad[0]}, couple {bad[1]}")

    # A-POSTERIORI VALUES
    alpha_rel = arith.diff(alpha, alpha[..., :1])
    beta_rel = arith.diff(beta_tb, beta_tb[..., :1])
    terms = alpha_rel[..., :, None] + gamma + beta_rel[..., next_state]
    total = llr_tree(terms, log_map)
    apo = total[..., 1:] - total[..., :1]
    if stats is not None:
        all_metrics = np.concatenate([alpha, alpha_end[:, None], beta_cur, beta_next], axis=1)
        _track(stats, "span", _span(all_metrics, arith))
        _track(stats, "llr_alpha", np.abs(alpha_rel))
        _track(stats, "llr_beta", np.abs(beta_rel))
        _track(stats, "llr_term", np.abs(terms))
        _track(stats, "tb_sum", np.abs(arith.diff(tb_sums, beta_tb[:, :, None, None, 0])))
        _track(stats, "apo", np.abs(apo))

    # DECISION AND MISMATCH
    decision = np.argmax(np.concatenate([np.zeros_like(apo[..., :1]), apo], axis=-1), axis=-1)
    mismatch = np.any(decision != dec_read, axis=1)

    # EXTRINSIC
    extrinsic = apo - apr[..., 1:]
    if not interleaved:
        extrinsic = extrinsic - intrinsic[..., 1:]
    scaled = np.floor_divide(scale * extrinsic + 8, 16)
    if not interleaved:
        scaled = scaled + intrinsic[..., 1:]
    _track(stats, "ext_unsat", np.abs(scaled))
    values = saturate(scaled, EXT_BITS)

    # WRITE BACK IN NATURAL ORIENTATION
    out01 = np.where(swap, values[..., 1], values[..., 0])
    out10 = np.where(swap, values[..., 0], values[..., 1])
    dec_nat = np.where(swap, swap_symbol(decision), decision)
    words_out = pack_word(out01, out10, values[..., 2], dec_nat)
    decisions = np.stack([dec_nat >> 1, dec_nat & 1], axis=-1).astype(np.uint8)

    # WINDOW CRC
    crc = np.zeros(frames, dtype=np.int64)
    if crc_mode != CRC_NONE and not interleaved:
        crc = crc_register(decisions.reshape(frames, -1), crc_mode,
                           crc_ones(crc_mode) if crc_init_ones else 0)

    # BOUNDARY VALUES
    sub_start = np.stack([normalize_boundary(beta_cur[:, s], arith) for s in starts], axis=1)
    diff_metrics = np.concatenate([deltas[..., 0], deltas[..., code.tb_state]], axis=-1)

    return WindowResult(
        words=words_out, decisions=decisions, mismatch=mismatch, crc=crc,
        alpha_end=normalize_boundary(alpha_end, arith), beta_start=sub_start[:, 0],
        beta_sub_start=sub_start, alpha=alpha, beta_bwd=beta_next, beta_tb=beta_tb,
        beta_cur=beta_cur, diff_metrics=diff_metrics, tb_sums=tb_sums, apo=apo,
        extrinsic=extrinsic, values=values, sub_lengths=subs)
