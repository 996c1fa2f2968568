import time

import numpy as np
import pytest

from gr_ldpc_model import (EMPTY, INVALID, VALID, Code, Encoder, check_layer, config_error,
                           decode, noiseless_soft, random_code, reference_code, scaled_magnitude)


def hard(x):
    return 1 if x < 0 else 0


def sat(x):
    return min(max(x, -511), 511)


def literal_decode(code, soft, iterations, early_stop, scale, offset):
    """Row by row transcription of the layered min-sum steps, in plain integers."""
    z = code.z
    soft = list(soft)
    app = [[0] * z for _ in range(code.nb)]
    for j in range(code.p, code.nb):
        for t in range(z):
            app[j][t] = -soft[(j - code.p) * z + t]
    messages = [[0] * z for _ in code.entries]
    writes = []
    run = 0
    ok = False
    for run in range(1, iterations + 1):
        parity_fail = False
        changed = False
        for l, layer in enumerate(code.layers):
            for r in range(z):
                read, q = [], []
                min1, idx, min2, sign = 63, 0, 63, 0
                for k, e in enumerate(layer):
                    column, shift, _ = code.entries[e]
                    a = app[column][(r + shift) % z]
                    value = sat(a - messages[e][r])
                    m = min(abs(value), 63)
                    if m < min1:
                        min2, min1, idx = min1, m, k
                    elif m < min2:
                        min2 = m
                    sign ^= hard(value)
                    read.append(a)
                    q.append(value)
                parity = 0
                for a in read:
                    parity ^= hard(a)
                parity_fail |= parity == 1
                for k, e in enumerate(layer):
                    column, shift, _ = code.entries[e]
                    mag = min2 if k == idx else min1
                    mag = max(((mag * scale) >> 4) - offset, 0)
                    new = -mag if sign ^ hard(q[k]) else mag
                    written = sat(q[k] + new)
                    changed |= hard(written) != hard(read[k])
                    messages[e][r] = new
                    app[column][(r + shift) % z] = written
            for e in layer:
                column = code.entries[e][0]
                writes.append((run, l, column, list(app[column])))
        ok = not parity_fail and not changed
        if early_stop and ok:
            break
    bits = [hard(app[j][t]) for j in range(code.kb) for t in range(z)]
    return bits, run, ok, early_stop and ok and run < iterations, writes


@pytest.mark.parametrize("seed", range(6))
def test_against_literal_transcription(seed):
    rng = np.random.default_rng(seed)
    for _ in range(6):
        code = random_code(rng, lanes=int(rng.choice([8, 13, 96])))
        if code.n > 600:
            code = random_code(rng, lanes=8)
        word = Encoder(code).random_codeword(rng)
        noise = rng.normal(0, rng.choice([20, 60, 120]), code.sent)
        soft = np.clip(np.round(noiseless_soft(code, word, 40) + noise), -128, 127).astype(int)
        iterations = int(rng.integers(1, 6))
        early_stop = bool(rng.integers(2))
        scale = int(rng.integers(1, 17))
        offset = int(rng.choice([0, int(rng.integers(16))]))
        result = decode(code, soft, iterations, early_stop, scale, offset, trace=True)
        bits, run, ok, stopped, writes = literal_decode(code, soft, iterations, early_stop, scale,
                                                        offset)
        assert result.bits.tolist() == bits
        assert (result.iterations, result.parity_ok, result.early_stop) == (run, ok, stopped)
        assert len(result.trace) == len(writes)
        for mine, theirs in zip(result.trace, writes):
            assert mine[:3] == theirs[:3] and mine[3].tolist() == theirs[3]


def test_check_layer_by_hand():
    # ties keep the first position, 200 saturates to 63 in magnitude
    q = np.array([[5], [-3], [3], [200]])
    assert check_layer(q, 16, 0)[:, 0].tolist() == [-3, 3, -3, -3]
    # (3 x 12) >> 4 = 2, minus offset 1
    assert check_layer(q, 12, 1)[:, 0].tolist() == [-1, 1, -1, -1]
    # the offset clamps at zero
    assert check_layer(q, 12, 5)[:, 0].tolist() == [0, 0, 0, 0]

    q = np.array([[-10], [4], [7]])
    assert check_layer(q, 16, 0)[:, 0].tolist() == [4, -7, -4]
    # (4 x 13) >> 4 = 3, (7 x 13) >> 4 = 5
    assert check_layer(q, 13, 0)[:, 0].tolist() == [3, -5, -3]
    # every magnitude 63 leaves min1 and min2 at their start
    q = np.array([[-300], [511], [-64]])
    assert check_layer(q, 16, 0)[:, 0].tolist() == [-63, 63, -63]


def test_scaled_magnitude():
    mag = np.arange(64)
    assert np.array_equal(scaled_magnitude(mag, 16, 0), mag)
    assert scaled_magnitude(63, 1, 0) == 3
    assert scaled_magnitude(63, 16, 15) == 48
    assert scaled_magnitude(15, 1, 0) == 0
    assert scaled_magnitude(63, 12, 0) == 47


def test_one_layer_by_hand():
    code = Code(1, 3, 1, 0, [(0, 0, False), (1, 0, False), (2, 0, True)])
    # L0 = 20, -30, 128; first pass R = -30, 20, -20 and A = -10, -10, 108; the second
    # pass reads a codeword and changes nothing
    result = decode(code, [-20, 30, -128], 8, True, 16, 0, trace=True)
    assert result.app[:, 0].tolist() == [-10, -10, 108]
    assert result.bits.tolist() == [1, 1]
    assert (result.iterations, result.parity_ok, result.early_stop) == (2, True, True)
    assert [(i, l, c, v.tolist()) for i, l, c, v in result.trace] == [
        (1, 0, 0, [-10]), (1, 0, 1, [-10]), (1, 0, 2, [108]),
        (2, 0, 0, [-10]), (2, 0, 1, [-10]), (2, 0, 2, [108])]

    result = decode(code, [-20, 30, -128], 1, True, 16, 0)
    assert (result.iterations, result.parity_ok, result.early_stop) == (1, False, False)
    # the test passes at the limit, which is not an early stop
    result = decode(code, [-20, 30, -128], 2, True, 16, 0)
    assert (result.iterations, result.parity_ok, result.early_stop) == (2, True, False)


@pytest.mark.parametrize("soft, start", [(-128, 128), (127, -127)])
def test_saturation_by_hand(soft, start):
    # column 0 in all 16 layers gains 63 a layer and stops at 511
    entries = [e for j in range(1, 17) for e in ((0, 0, False), (j, 0, True))]
    code = Code(1, 17, 16, 0, entries)
    result = decode(code, [soft] * 17, 2, False, 16, 0, trace=True)
    sign = 1 if start > 0 else -1
    column0 = [v[0] for i, l, c, v in result.trace if c == 0]
    expected = [min(abs(start) + 63 * k, 511) for k in range(1, 17)] + [511] * 16
    assert column0 == [sign * x for x in expected]
    assert result.app[1:, 0].tolist() == [sign * (abs(start) + 63)] * 16
    assert result.parity_ok


def test_punctured_column_by_hand():
    code = Code(2, 4, 2, 1, [(0, 0, False), (1, 1, False), (2, 0, True),
                             (0, 1, False), (3, 0, True)])
    soft = [-50, -50, 40, -40, -60, -60]
    result = decode(code, soft, 1, False, 16, 0, trace=True)
    # layer 0 reads column 0 as zero, so it takes min2 = 40 and the other two get 0
    assert [(c, v.tolist()) for _, _, c, v in result.trace] == [
        (0, [-40, 40]), (1, [50, 50]), (2, [-40, 40]), (0, [20, 100]), (3, [100, 20])]
    assert not result.parity_ok
    assert decode(code, [0, 0] + soft, 1, False, 16, 0).app.tolist() == result.app.tolist()


@pytest.mark.parametrize("seed", range(3))
def test_noiseless_codeword_stops_after_one_iteration(seed):
    rng = np.random.default_rng(50 + seed)
    codes = [reference_code(rate) for rate in ("1/2", "5/6")]
    codes += [random_code(rng, p=0) for _ in range(10)]
    for code in codes:
        word = Encoder(code).random_codeword(rng)
        for magnitude in (int(rng.integers(1, 128)), 127):
            soft = noiseless_soft(code, word, magnitude)
            result = decode(code, soft, 8, True, int(rng.integers(1, 17)), 0)
            assert result.bits.tolist() == word[:code.k].tolist()
            assert (result.iterations, result.parity_ok, result.early_stop) == (1, True, True)


def test_punctured_codeword_is_recovered():
    rng = np.random.default_rng(60)
    for _ in range(10):
        code = random_code(rng, p=int(rng.integers(1, 4)), z=int(rng.integers(20, 97)),
                           nb=24, mb=8, degree=10)
        word = Encoder(code).random_codeword(rng)
        result = decode(code, noiseless_soft(code, word, 127), 16, True, 16, 0)
        assert result.parity_ok
        assert code.is_codeword((result.app < 0).astype(np.uint8).reshape(-1))


def test_saturated_and_zero_input():
    rng = np.random.default_rng(61)
    code = reference_code("1/2")
    for soft in (np.full(code.sent, -128), np.full(code.sent, 127), np.zeros(code.sent, int),
                 rng.choice([-128, 127], code.sent)):
        result = decode(code, soft, 4, False, 16, 0)
        assert np.abs(result.app).max() <= 511
        assert result.bits.size == code.k and result.iterations == 4
    assert decode(code, np.full(code.sent, -128), 4, True, 16, 0).iterations == 1
    zero = decode(code, np.zeros(code.sent, int), 4, True, 16, 0)
    assert zero.iterations == 1 and not zero.bits.any()


def test_trace_length_and_order():
    code = reference_code("2/3")
    rng = np.random.default_rng(62)
    soft = rng.integers(-128, 128, code.sent)
    result = decode(code, soft, 5, False, 12, 2, trace=True)
    assert len(result.trace) == 5 * len(code.entries)
    expected = [(i, l, code.entries[e][0]) for i in range(1, 6)
                for l, layer in enumerate(code.layers) for e in layer]
    assert [w[:3] for w in result.trace] == expected
    last = {}
    for _, _, column, values in result.trace:
        last[column] = values
    assert all(np.array_equal(last[c], result.app[c]) for c in range(code.nb))


def test_parameters_are_checked():
    code = reference_code("5/6")
    soft = np.zeros(code.sent, int)
    for iterations, scale, offset in ((0, 16, 0), (33, 16, 0), (8, 0, 0), (8, 17, 0), (8, 16, 16)):
        with pytest.raises(ValueError):
            decode(code, soft, iterations, False, scale, offset)
    with pytest.raises(ValueError):
        decode(code, soft[:-1], 8, False, 16, 0)
    broken = Code(code.z, code.nb, code.mb, code.p, code.entries[:-1])
    with pytest.raises(ValueError):
        decode(broken, soft, 8, False, 16, 0)


def test_decoder_speed():
    code = reference_code("1/2")
    soft = np.random.default_rng(63).integers(-40, 40, code.sent)
    times = []
    for _ in range(5):
        start = time.process_time()
        decode(code, soft, 8, False, 12, 1)
        times.append(time.process_time() - start)
    # CPU time, best of five, so that a loaded machine does not fail it
    assert min(times) < 0.05


def test_config_error():
    assert not config_error(VALID, 1, 1) and not config_error(VALID, 32, 16)
    assert config_error(VALID, 0, 16) and config_error(VALID, 33, 16)
    assert config_error(VALID, 8, 0) and config_error(VALID, 8, 17)
    assert config_error(EMPTY, 8, 16) and config_error(INVALID, 8, 16)
