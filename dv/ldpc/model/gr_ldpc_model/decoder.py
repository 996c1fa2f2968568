from dataclasses import dataclass, field

import numpy as np

from .codes import LANES, VALID, check

APP_LIMIT = 511
MAG_LIMIT = 63
MAX_ITERATIONS = 32
MAX_SCALE = 16
MAX_OFFSET = 15


@dataclass
class DecodeResult:
    """bits: the K decoded information bits (uint8, 1 for a one). iterations: iterations run.
    parity_ok, early_stop: the status flags. app: the a-posteriori values A (nb, Z) after
    the last iteration. trace: with trace=True, (iteration, layer, column, values) for every
    write-back, iterations from 1, layers from 0, entries in table order, values the Z new
    A of the column in natural order (int array)."""

    bits: np.ndarray
    iterations: int
    parity_ok: bool
    early_stop: bool
    app: np.ndarray
    trace: list = field(default_factory=list)


def config_error(slot_state, iterations, scale):
    """True when setup rejects a job: its slot not VALID, an iteration limit of 0 or above
    32, or a scale of 0 or above 16."""
    return (slot_state != VALID or not 1 <= iterations <= MAX_ITERATIONS
            or not 1 <= scale <= MAX_SCALE)


def sat(x):
    return np.minimum(np.maximum(x, -APP_LIMIT), APP_LIMIT)


def _sat_in_place(x):
    np.maximum(x, -APP_LIMIT, out=x)
    return np.minimum(x, APP_LIMIT, out=x)


def initial_app(code, soft):
    """A before the first iteration, (nb, Z) int32.

    soft: the frame's (nb - p) Z soft values in stream order, or all N values, of which the
    first p Z (punctured) are ignored.
    """
    soft = np.asarray(soft, dtype=np.int32)
    if soft.size == code.n:
        soft = soft[code.p * code.z:]
    if soft.size != code.sent:
        raise ValueError(f"{soft.size} soft values for a code that sends {code.sent}")
    if soft.min(initial=0) < -128 or soft.max(initial=0) > 127:
        raise ValueError("soft values outside -128 .. 127")
    app = np.zeros((code.nb, code.z), dtype=np.int32)
    app[code.p:] = -soft.reshape(code.nb - code.p, code.z)
    return app


def _layer_plan(code):
    rows = np.arange(code.z)
    plan = []
    for layer in code.layers:
        columns = np.array([code.entries[e][0] for e in layer])
        shifts = np.array([code.entries[e][1] for e in layer])
        positions = columns[:, None] * code.z + (rows[None, :] + shifts[:, None]) % code.z
        plan.append((slice(layer[0], layer[-1] + 1), columns, positions))
    return plan


def scaled_magnitude(mag, scale, offset):
    """mag' of the algorithm specification, for any int array mag."""
    return np.maximum(((np.asarray(mag) * scale) >> 4) - offset, 0)


def check_layer(q, scale, offset):
    """New messages of one layer from its Q values (entries, rows), as the check-node lanes
    compute them: min1, min2 and the first position of min1, sign product, scale, offset."""
    rows = np.arange(q.shape[1])
    m = np.minimum(np.abs(q), MAG_LIMIT)
    position = m.argmin(axis=0)
    min1 = m[position, rows]
    m[position, rows] = MAG_LIMIT
    min2 = m.min(axis=0)

    new = np.empty_like(q)
    new[:] = scaled_magnitude(min1, scale, offset)
    new[position, rows] = scaled_magnitude(min2, scale, offset)

    negative = q < 0
    flip = negative ^ np.logical_xor.reduce(negative, axis=0)
    np.negative(new, out=new, where=flip)
    return new


def decode(code, soft, iterations, early_stop, scale, offset, trace=False):
    """Bit-exact layered min-sum of the algorithm specification.

    code: a legal Code. soft: see initial_app. iterations: the limit, 1 .. 32. early_stop:
    the job's early-stop bit. scale: 1 .. 16 sixteenths. offset: 0 .. 15. Returns a
    DecodeResult.
    """
    if not 1 <= iterations <= MAX_ITERATIONS:
        raise ValueError(f"iteration limit {iterations}")
    if not 1 <= scale <= MAX_SCALE or not 0 <= offset <= MAX_OFFSET:
        raise ValueError(f"scale {scale} or offset {offset} out of range")
    state, rule = check(*code.descriptor(), code.entries, lanes=max(LANES, code.z))
    if state != VALID:
        raise ValueError(f"the code breaks rule {rule}")

    app = initial_app(code, soft)
    flat = app.reshape(-1)
    messages = np.zeros((len(code.entries), code.z), dtype=np.int32)
    plan = _layer_plan(code)
    writes = []
    passed = False
    run = 0

    for run in range(1, iterations + 1):
        passed = True
        testing = early_stop or run == iterations
        for layer_index, (entries, columns, positions) in enumerate(plan):
            # read phase
            read = flat[positions]
            q = _sat_in_place(read - messages[entries])

            # write phase
            new = check_layer(q, scale, offset)
            written = _sat_in_place(q + new)
            messages[entries] = new
            flat[positions] = written

            # stop test
            if testing and passed:
                read_negative = read < 0
                if (np.logical_xor.reduce(read_negative, axis=0).any()
                        or ((written < 0) != read_negative).any()):
                    passed = False

            if trace:
                for column in columns:
                    writes.append((run, layer_index, int(column), app[column].copy()))
        if early_stop and passed:
            break

    bits = (app[:code.kb] < 0).astype(np.uint8).reshape(-1)
    return DecodeResult(bits=bits, iterations=run, parity_ok=passed,
                        early_stop=bool(early_stop and passed and run < iterations),
                        app=app, trace=writes)
