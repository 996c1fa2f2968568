import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Timer

from common.runner import ROOT, read_flist, run

RTL_SOURCES = [
    "rtl/gr_ctc_pkg.sv",
    "rtl/gr_acs_r2x2.sv",
    "rtl/gr_acs_array.sv",
    "rtl/gr_tb_unit.sv",
    "rtl/gr_tb_pair.sv",
]
TB_SOURCES = ["dv/units/tb/tb_acs.sv"]

NUM_STATES = 8
METRIC_BITS = 14
METRIC_MOD = 1 << METRIC_BITS
GAMMA_BITS = 11
GAMMA_MIN = -(1 << (GAMMA_BITS - 1))
GAMMA_MAX = (1 << (GAMMA_BITS - 1)) - 1
SOFT_MIN = -128
SOFT_MAX = 127
EXT_MIN = -512
EXT_MAX = 511

# CODE (default taps of the specification)

FEEDBACK = (1, 0, 1)      # f1 f2 f3
INPUT_B = (1, 1)          # b2 b3
PARITY_Y = (1, 0, 1, 1)   # y0 y1 y2 y3
PARITY_W = (1, 0, 0, 1)   # w0 w1 w2 w3

# Transition table of the specification, (next state, Y, W) by state and z
SPEC_TRANSITIONS = [
    [(0, 0, 0), (7, 1, 1), (4, 1, 1), (3, 0, 0)],
    [(4, 0, 0), (3, 1, 1), (0, 1, 1), (7, 0, 0)],
    [(1, 1, 0), (6, 0, 1), (5, 0, 1), (2, 1, 0)],
    [(5, 1, 0), (2, 0, 1), (1, 0, 1), (6, 1, 0)],
    [(6, 1, 1), (1, 0, 0), (2, 0, 0), (5, 1, 1)],
    [(2, 1, 1), (5, 0, 0), (6, 0, 0), (1, 1, 1)],
    [(7, 0, 1), (0, 1, 0), (3, 1, 0), (4, 0, 1)],
    [(3, 0, 1), (4, 1, 0), (7, 1, 0), (0, 0, 1)],
]

# Correction table of the specification, (first n, last n, value)
SPEC_LUT = [(0, 0, 6), (1, 2, 5), (3, 4, 4), (5, 8, 3), (9, 12, 2), (13, 21, 1), (22, 8192, 0)]


def transition(state, z):
    s1, s2, s3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
    a, b = z >> 1, z & 1
    u = a ^ b ^ (FEEDBACK[0] & s1) ^ (FEEDBACK[1] & s2) ^ (FEEDBACK[2] & s3)
    taps = (u, s1, s2, s3)
    y = sum(tap & weight for tap, weight in zip(taps, PARITY_Y)) & 1
    w = sum(tap & weight for tap, weight in zip(taps, PARITY_W)) & 1
    next_state = (u << 2) | ((s1 ^ (INPUT_B[0] & b)) << 1) | (s2 ^ (INPUT_B[1] & b))
    return next_state, y, w


NEXT = [[transition(s, z)[0] for z in range(4)] for s in range(NUM_STATES)]
PARITY = [[(transition(s, z)[1] << 1) | transition(s, z)[2] for z in range(4)]
          for s in range(NUM_STATES)]
PREV = [[next(s for s in range(NUM_STATES) if NEXT[s][z] == target) for z in range(4)]
        for target in range(NUM_STATES)]
TB_STATE = next(t for t in range(1, NUM_STATES) if not set(NEXT[t]) & set(NEXT[0]))


def lut(n):
    return math.floor(8 * math.log(1 + math.exp(-n / 8)) + 0.5)


# MODEL (algorithm specification: state metrics, correction table, ACS, traceback)


def wrap(value):
    return value % METRIC_MOD


def diff(x, y):
    value = (x - y) % METRIC_MOD
    return value - METRIC_MOD if value >= METRIC_MOD // 2 else value


def correction(d, log_map):
    return lut(abs(d)) if log_map else 0


def max_star(x, y, log_map):
    d = diff(x, y)
    return wrap((x if d >= 0 else y) + correction(d, log_map)), d


def acs(cand, log_map):
    a, d0 = max_star(cand[0], cand[1], log_map)
    b, d1 = max_star(cand[2], cand[3], log_map)
    result, d2 = max_star(a, b, log_map)
    return result, (d0, d1, d2)


def gamma(table, state, z):
    return table[z][PARITY[state][z]]


def backward_step(beta, table, log_map):
    metrics, diffs = [], []
    for s in range(NUM_STATES):
        cand = [wrap(beta[NEXT[s][z]] + gamma(table, s, z)) for z in range(4)]
        metric, d = acs(cand, log_map)
        metrics.append(metric)
        diffs.append(d)
    return metrics, diffs


def forward_step(alpha, table, log_map):
    metrics, diffs = [], []
    for s in range(NUM_STATES):
        cand = [wrap(alpha[PREV[s][z]] + gamma(table, PREV[s][z], z)) for z in range(4)]
        metric, d = acs(cand, log_map)
        metrics.append(metric)
        diffs.append(d)
    return metrics, diffs


def traceback(o, d, gammas, log_map):
    d0, d1, d2 = d
    if d2 >= 0:
        a = o - correction(d2, log_map)
        b = a - d2
    else:
        b = o - correction(d2, log_map)
        a = b + d2
    m = [0] * 4
    if d0 >= 0:
        m[0] = a - correction(d0, log_map)
        m[1] = m[0] - d0
    else:
        m[1] = a - correction(d0, log_map)
        m[0] = m[1] + d0
    if d1 >= 0:
        m[2] = b - correction(d1, log_map)
        m[3] = m[2] - d1
    else:
        m[3] = b - correction(d1, log_map)
        m[2] = m[3] + d1
    sums = [wrap(value) for value in m]
    return [wrap(m[z] - gammas[z]) for z in range(4)], sums


def traceback_pair(metrics, diffs, table, log_map):
    rebuilt = [None] * NUM_STATES
    sums = []
    for unit, state in enumerate((0, TB_STATE)):
        gammas = [gamma(table, state, z) for z in range(4)]
        successors, unit_sums = traceback(metrics[unit], diffs[unit], gammas, log_map)
        for z in range(4):
            rebuilt[NEXT[state][z]] = successors[z]
        sums.append(unit_sums)
    return rebuilt, sums


def branch_table(soft_a, soft_b, soft_y, soft_w, apr):
    """Natural-half branch metrics by z and {y, w}."""
    table = []
    for z in range(4):
        x1, x2 = z >> 1, z & 1
        row = []
        for yw in range(4):
            y, w = yw >> 1, yw & 1
            row.append(apr[z] + x1 * soft_a + x2 * soft_b + y * soft_y + w * soft_w)
        table.append(row)
    return table


# PORT PACKING


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << width) - 1)) << (index * width)
    return word


def unpack(word, count, width, signed=False):
    mask = (1 << width) - 1
    values = [(word >> (index * width)) & mask for index in range(count)]
    if signed:
        values = [value - (1 << width) if value >> (width - 1) else value for value in values]
    return values


def flatten(rows):
    return [value for row in rows for value in row]


def group(values, size):
    return [values[index:index + size] for index in range(0, len(values), size)]


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.checks = 0

    async def apply(self, metrics, table, log_map):
        dut = self.dut
        dut.metric_i.value = pack(metrics, METRIC_BITS)
        dut.gamma_i.value = pack(flatten(table), GAMMA_BITS)
        dut.log_map_i.value = int(log_map)
        await Timer(1, unit="ns")
        bwd = unpack(int(dut.bwd_metric_o.value), NUM_STATES, METRIC_BITS)
        bwd_diff = group(unpack(int(dut.bwd_diff_o.value), 3 * NUM_STATES, METRIC_BITS, True), 3)
        fwd = unpack(int(dut.fwd_metric_o.value), NUM_STATES, METRIC_BITS)
        fwd_diff = group(unpack(int(dut.fwd_diff_o.value), 3 * NUM_STATES, METRIC_BITS, True), 3)
        return bwd, bwd_diff, fwd, fwd_diff

    async def traceback(self, metrics, diffs):
        dut = self.dut
        dut.tb_metric_i.value = pack(metrics, METRIC_BITS)
        dut.tb_diff_i.value = pack(flatten(diffs), METRIC_BITS)
        await Timer(1, unit="ns")
        rebuilt = unpack(int(dut.tb_metric_o.value), NUM_STATES, METRIC_BITS)
        sums = group(unpack(int(dut.tb_sum_o.value), 8, METRIC_BITS), 4)
        return rebuilt, sums

    async def step(self, metrics, table, log_map, context=""):
        """One backward and one forward step, then the traceback of the backward step."""
        bwd, bwd_diff, fwd, fwd_diff = await self.apply(metrics, table, log_map)
        exp_bwd, exp_bwd_diff = backward_step(metrics, table, log_map)
        exp_fwd, exp_fwd_diff = forward_step(metrics, table, log_map)
        where = f"{context} metrics {metrics} gamma {table} log_map {log_map}"
        assert bwd == exp_bwd, f"backward metrics {bwd}, expected {exp_bwd}; {where}"
        assert bwd_diff == [list(d) for d in exp_bwd_diff], \
            f"backward differences {bwd_diff}, expected {exp_bwd_diff}; {where}"
        assert fwd == exp_fwd, f"forward metrics {fwd}, expected {exp_fwd}; {where}"
        assert fwd_diff == [list(d) for d in exp_fwd_diff], \
            f"forward differences {fwd_diff}, expected {exp_fwd_diff}; {where}"

        # Traceback of the step the design computed must return its input vector
        tb_in = [bwd[0], bwd[TB_STATE]]
        tb_diff = [bwd_diff[0], bwd_diff[TB_STATE]]
        rebuilt, sums = await self.traceback(tb_in, tb_diff)
        exp_sums = [[wrap(metrics[NEXT[state][z]] + gamma(table, state, z)) for z in range(4)]
                    for state in (0, TB_STATE)]
        assert rebuilt == list(metrics), f"traceback rebuilt {rebuilt}; {where}"
        assert sums == exp_sums, f"traceback sums {sums}, expected {exp_sums}; {where}"
        self.checks += 1
        return bwd, fwd


async def start(dut):
    # The clock only releases the assertion gate.
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 2)


def random_table(rng, low=GAMMA_MIN, high=GAMMA_MAX):
    return [[rng.randint(low, high) for _ in range(4)] for _ in range(4)]


# TESTS


@cocotb.test()
async def code_and_table(dut):
    """The model's code and correction table agree with the specification's tables."""
    for state in range(NUM_STATES):
        for z in range(4):
            assert transition(state, z) == SPEC_TRANSITIONS[state][z], f"state {state} z {z}"
    for first, last, value in SPEC_LUT:
        for n in range(first, last + 1):
            assert lut(n) == value, f"lut({n}) = {lut(n)}, expected {value}"
    assert TB_STATE == 2
    await Timer(1, unit="ns")


@cocotb.test()
async def random_steps(dut):
    """Uniform metrics and branch metrics over the whole 14-bit and 11-bit ranges."""
    await start(dut)
    bench = Bench(dut)
    rng = random.Random(11)
    for index in range(3000):
        metrics = [rng.randrange(METRIC_MOD) for _ in range(NUM_STATES)]
        await bench.step(metrics, random_table(rng), rng.random() < 0.7, f"random {index}")
    assert bench.checks == 3000


@cocotb.test()
async def bounded_steps(dut):
    """Vectors within the modulo bound, placed anywhere on the 14-bit circle."""
    await start(dut)
    bench = Bench(dut)
    rng = random.Random(12)
    span = 5642
    for index in range(2000):
        base = rng.randrange(METRIC_MOD)
        offsets = [rng.randint(0, span) for _ in range(NUM_STATES)]
        offsets[rng.randrange(NUM_STATES)] = rng.choice((0, span))
        metrics = [wrap(base + offset) for offset in offsets]
        await bench.step(metrics, random_table(rng, -1024, 1019), rng.random() < 0.7,
                         f"bounded {index}")


@cocotb.test()
async def table_edges(dut):
    """Differences at the edges of the correction table and of the modulo range."""
    await start(dut)
    bench = Bench(dut)
    rng = random.Random(13)
    edges = [0, 1, 2, 3, 4, 5, 8, 9, 12, 13, 21, 22, 23, 31, 32, 33, 63, 64, 4095,
             8179, 8185, 8190, 8191, 8192]
    offsets = sorted({sign * edge for edge in edges for sign in (1, -1)})
    gamma_edges = [GAMMA_MIN, -1023, -1, 0, 1, 6, 1019, GAMMA_MAX]
    for index in range(4000):
        base = rng.choice([0, 1, 8191, 8192, 16383, 16377, rng.randrange(METRIC_MOD)])
        metrics = [wrap(base + rng.choice(offsets + [0] * 8)) for _ in range(NUM_STATES)]
        if rng.random() < 0.5:
            table = [[rng.choice(gamma_edges) for _ in range(4)] for _ in range(4)]
        else:
            level = rng.choice(gamma_edges)
            table = [[level + rng.choice((0, 0, 1, -1, 6, -6)) for _ in range(4)]
                     for _ in range(4)]
            table = [[min(max(value, GAMMA_MIN), GAMMA_MAX) for value in row] for row in table]
        await bench.step(metrics, table, rng.random() < 0.8, f"edges {index}")

    # Every metric and every branch metric equal: all differences are zero
    for log_map in (0, 1):
        for level in (0, 8191, 8192, 16383):
            await bench.step([level] * NUM_STATES, [[GAMMA_MIN] * 4] * 4, log_map, "ties")


@cocotb.test()
async def traceback_any_input(dut):
    """The traceback pair on arbitrary metrics and stored differences."""
    await start(dut)
    rng = random.Random(14)
    for index in range(3000):
        metrics = [rng.randrange(METRIC_MOD) for _ in range(NUM_STATES)]
        table = random_table(rng)
        log_map = rng.random() < 0.7
        dut.metric_i.value = pack(metrics, METRIC_BITS)
        dut.gamma_i.value = pack(flatten(table), GAMMA_BITS)
        dut.log_map_i.value = int(log_map)
        tb_in = [rng.randrange(METRIC_MOD) for _ in range(2)]
        pick = rng.random()
        if pick < 0.4:
            tb_diff = [[rng.randrange(METRIC_MOD) - METRIC_MOD // 2 for _ in range(3)]
                       for _ in range(2)]
        else:
            tb_diff = [[rng.randint(-40, 40) for _ in range(3)] for _ in range(2)]
        dut.tb_metric_i.value = pack(tb_in, METRIC_BITS)
        dut.tb_diff_i.value = pack(flatten(tb_diff), METRIC_BITS)
        await Timer(1, unit="ns")
        rebuilt = unpack(int(dut.tb_metric_o.value), NUM_STATES, METRIC_BITS)
        sums = group(unpack(int(dut.tb_sum_o.value), 8, METRIC_BITS), 4)
        exp_rebuilt, exp_sums = traceback_pair(tb_in, tb_diff, table, log_map)
        where = f"tb {index}: {tb_in} {tb_diff} {table} {log_map}"
        assert rebuilt == exp_rebuilt, f"rebuilt {rebuilt}, expected {exp_rebuilt}; {where}"
        assert sums == exp_sums, f"sums {sums}, expected {exp_sums}; {where}"


async def run_recursion(bench, rng, couples, log_map, soft, start_vector, name):
    """Backward and forward recursions over a random block, every step checked."""
    beta = list(start_vector)
    alpha = list(start_vector)
    for couple in range(couples):
        values = [soft(rng) for _ in range(4)]
        apr = [0] + [rng.randint(EXT_MIN, EXT_MAX) for _ in range(3)]
        table = branch_table(*values, apr)
        beta, _ = await bench.step(beta, table, log_map, f"{name} couple {couple}")
        _, alpha = await bench.step(alpha, table, log_map, f"{name} couple {couple} forward")
    return beta, alpha


@cocotb.test()
async def recursions(dut):
    """Long recursions that wrap the metrics many times, both algorithms."""
    await start(dut)
    bench = Bench(dut)
    rng = random.Random(15)

    def noisy(rng):
        return max(SOFT_MIN, min(SOFT_MAX, int(rng.gauss(0, 60))))

    def saturated(rng):
        return rng.choice((SOFT_MIN, SOFT_MAX))

    def biased(rng):
        return rng.choice((SOFT_MAX, SOFT_MAX, SOFT_MAX, SOFT_MIN))

    zero = [0] * NUM_STATES
    for log_map in (1, 0):
        boundary = [wrap(rng.randint(-2048, 2047)) for _ in range(NUM_STATES)]
        boundary[0] = 0
        for name, soft in (("noisy", noisy), ("saturated", saturated), ("biased", biased)):
            for start_vector in (zero, boundary):
                await run_recursion(bench, rng, 150, log_map, soft, start_vector,
                                    f"{name} log_map {log_map}")


def test_acs():
    shipped = {str(path) for path in read_flist("rtl/payload.f")}
    sources = [path for path in RTL_SOURCES if str(ROOT / path) not in shipped]
    run("acs", "tb_acs", "test_acs", sources=[*sources, *TB_SOURCES], seed=1)
