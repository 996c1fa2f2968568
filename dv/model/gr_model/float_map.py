import numpy as np

from .trellis import DEFAULT_CODE


def _logsumexp(x, axis):
    peak = x.max(axis=axis, keepdims=True)
    return np.squeeze(peak, axis) + np.log(np.exp(x - peak).sum(axis=axis))


def _swap_fields(values, swap):
    """Exchange the z = 01 and z = 10 fields at swapped positions of (F, N, 3) values."""
    out = values.copy()
    out[:, swap, 0] = values[:, swap, 1]
    out[:, swap, 1] = values[:, swap, 0]
    return out


def _forward(gamma_fwd, prev_state, start):
    frames, n = gamma_fwd.shape[:2]
    alpha = np.empty((frames, n + 1, 8))
    alpha[:, 0] = start
    for k in range(n):
        step = _logsumexp(alpha[:, k][:, prev_state] + gamma_fwd[:, k], -1)
        alpha[:, k + 1] = step - step.max(axis=1, keepdims=True)
    return alpha


def _backward(gamma, next_state, end):
    frames, n = gamma.shape[:2]
    beta = np.empty((frames, n + 1, 8))
    beta[:, n] = end
    for k in range(n - 1, -1, -1):
        step = _logsumexp(beta[:, k + 1][:, next_state] + gamma[:, k], -1)
        beta[:, k] = step - step.max(axis=1, keepdims=True)
    return beta


def float_decode(llr, pi, swap, iterations, code=DEFAULT_CODE, scale=1.0, preruns=1):
    """Full-block circular log-MAP turbo decoder on channel LLRs (F, N, 6) in nats.

    Each recursion runs preruns passes over the whole block from the vector the last half of
    the same constituent decoder ended with, then the pass that is used. Returns the decoded
    bits (F, 2N) of the last half.
    """
    llr = np.asarray(llr, dtype=np.float64)
    if llr.ndim == 2:
        llr = llr[None]
    frames, n = llr.shape[:2]
    next_state, prev_state = code.next_state, code.prev_state
    parity_y = code.parity_y.astype(np.float64)
    parity_w = code.parity_w.astype(np.float64)
    exchange = np.zeros((frames, n, 3))
    alpha_store = [np.zeros((frames, 8)), np.zeros((frames, 8))]
    beta_store = [np.zeros((frames, 8)), np.zeros((frames, 8))]
    decision = np.zeros((frames, n), dtype=np.int64)

    for half in range(2 * iterations):
        interleaved = half % 2 == 1
        decoder = half % 2
        order = pi if interleaved else np.arange(n)
        apr = exchange[:, order]
        half_swap = swap if interleaved else np.zeros(n, dtype=bool)
        apr = _swap_fields(apr, half_swap)
        zero = np.zeros((frames, n, 1))
        apr4 = np.concatenate([zero, apr], axis=-1)
        if interleaved:
            intrinsic = np.zeros_like(apr4)
            soft_y, soft_w = llr[..., 4], llr[..., 5]
        else:
            soft_a, soft_b = llr[..., 0:1], llr[..., 1:2]
            intrinsic = np.concatenate([zero, soft_b, soft_a, soft_a + soft_b], axis=-1)
            soft_y, soft_w = llr[..., 2], llr[..., 3]
        gamma = ((apr4 + intrinsic)[:, :, None, :]
                 + parity_y[None, None] * soft_y[:, :, None, None]
                 + parity_w[None, None] * soft_w[:, :, None, None])
        gamma_fwd = gamma[:, :, prev_state, np.arange(4)[None, :]]

        # circular recursions
        start = alpha_store[decoder]
        for _ in range(preruns):
            start = _forward(gamma_fwd, prev_state, start)[:, n]
        alpha = _forward(gamma_fwd, prev_state, start)
        alpha_store[decoder] = alpha[:, n]
        end = beta_store[decoder]
        for _ in range(preruns):
            end = _backward(gamma, next_state, end)[:, 0]
        beta = _backward(gamma, next_state, end)
        beta_store[decoder] = beta[:, 0]

        # a-posteriori values and extrinsic
        terms = alpha[:, :n, :, None] + gamma + beta[:, 1:][:, :, next_state]
        total = _logsumexp(terms, 2)
        apo = total[..., 1:] - total[..., :1]
        extrinsic = apo - apr4[..., 1:] - intrinsic[..., 1:]
        written = scale * extrinsic + intrinsic[..., 1:]
        choice = np.argmax(np.concatenate([np.zeros((frames, n, 1)), apo], axis=-1), axis=-1)
        choice = np.where(half_swap[None, :], ((choice & 1) << 1) | (choice >> 1), choice)
        exchange[:, order] = _swap_fields(written, half_swap)
        decision[:, order] = choice

    bits = np.empty((frames, 2 * n), dtype=np.uint8)
    bits[:, 0::2] = decision >> 1
    bits[:, 1::2] = decision & 1
    return bits
