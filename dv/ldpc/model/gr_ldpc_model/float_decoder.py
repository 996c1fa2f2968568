from dataclasses import dataclass

import numpy as np

LLR_LIMIT = 40.0
PHI_FLOOR = 1e-12


@dataclass
class FloatResult:
    bits: np.ndarray
    iterations: int
    parity_ok: bool
    early_stop: bool
    app: np.ndarray


def phi(x):
    """-ln(tanh(x / 2)), its own inverse on x > 0."""
    x = np.maximum(x, PHI_FLOOR)
    return -np.log(np.tanh(x / 2))


def float_decode(code, llr, iterations, early_stop=False):
    """Layered sum-product in floating point, the bit-exact decoder's layer order and stop
    test. llr: ln(P(1) / P(0)) of the (nb - p) Z sent values, or of all N values."""
    llr = np.asarray(llr, dtype=float)
    if llr.size == code.n:
        llr = llr[code.p * code.z:]
    app = np.zeros((code.nb, code.z))
    app[code.p:] = -llr.reshape(code.nb - code.p, code.z)
    flat = app.reshape(-1)
    messages = np.zeros((len(code.entries), code.z))
    rows = np.arange(code.z)
    plan = []
    for layer in code.layers:
        columns = np.array([code.entries[e][0] for e in layer])
        shifts = np.array([code.entries[e][1] for e in layer])
        positions = columns[:, None] * code.z + (rows[None, :] + shifts[:, None]) % code.z
        plan.append((slice(layer[0], layer[-1] + 1), positions))

    passed = False
    run = 0
    for run in range(1, iterations + 1):
        passed = True
        for entries, positions in plan:
            read = flat[positions]
            q = read - messages[entries]

            # tanh rule in the phi form
            magnitude = phi(np.minimum(np.abs(q), LLR_LIMIT))
            total = magnitude.sum(axis=0)
            negative = q < 0
            flip = negative ^ np.logical_xor.reduce(negative, axis=0)
            new = phi(np.maximum(total - magnitude, PHI_FLOOR))
            new = np.where(flip, -new, new)

            written = q + new
            messages[entries] = new
            flat[positions] = written

            read_negative = read < 0
            if passed and (np.logical_xor.reduce(read_negative, axis=0).any()
                           or ((written < 0) != read_negative).any()):
                passed = False
        if early_stop and passed:
            break

    bits = (app[:code.kb] < 0).astype(np.uint8).reshape(-1)
    return FloatResult(bits, run, passed, bool(early_stop and passed and run < iterations), app)
