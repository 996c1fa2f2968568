import math
import random
from dataclasses import dataclass, replace
from functools import lru_cache

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import run

N_MAX = 4096
SUB_WINDOW = 32
SETUP_LIMIT = 64
CRC_GENERATORS = {1: (16, 0x1021), 2: (32, 0x04C11DB7)}

SETUP_SOURCES = [
    "rtl/gr_ctc_pkg.sv",
    "rtl/gr_seq_divider.sv",
    "rtl/gr_seq_mulmod.sv",
    "rtl/gr_seq_gcd.sv",
    "rtl/gr_crc_power.sv",
    "rtl/gr_bo_add.sv",
    "rtl/gr_bo_convert.sv",
    "rtl/gr_setup_legality.sv",
    "rtl/gr_setup_ilv.sv",
    "rtl/gr_setup_crc.sv",
    "rtl/gr_job_setup.sv",
]

# (windows, encoder present)
BUILDS = {"w1": (1, True), "w8": (8, True), "w16": (16, False)}


# REFERENCE MODEL

# Default taps of the constituent code: f1 f2 f3, b2 b3
FEEDBACK = (1, 0, 1)
B_TAPS = (1, 1)


def next_state(state, a, b):
    s1, s2, s3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
    u = a ^ b ^ (FEEDBACK[0] & s1) ^ (FEEDBACK[1] & s2) ^ (FEEDBACK[2] & s3)
    return (u << 2) | ((s1 ^ (B_TAPS[0] & b)) << 1) | (s2 ^ (B_TAPS[1] & b))


def code_period():
    states = list(range(8))
    for period in range(1, 64):
        states = [next_state(s, 0, 0) for s in states]
        if states == list(range(8)):
            return period
    raise AssertionError("state map with zero input is singular")


PERIOD = code_period()


@dataclass
class Context:
    n: int = 48
    p0: int = 7
    p1: int = 0
    p2: int = 0
    p3: int = 0
    mask: int = 0x3F
    mask_len: int = 6
    iterations: int = 6
    scale: int = 16
    windows: int = 1
    log_map: int = 1
    crc_mode: int = 0
    early_stop: int = 0
    reencode: int = 0
    tag: int = 0


def arp_offsets(n, p1, p2, p3):
    return [0, n // 2 + p1, p2, n // 2 + p3]


def arp(ctx, j):
    """pi(j) = (P0 j + Q(j mod 4) + 1) mod N."""
    q = arp_offsets(ctx.n, ctx.p1, ctx.p2, ctx.p3)
    return (ctx.p0 * j + q[j % 4] + 1) % ctx.n


def window_shape(n, windows):
    length = 4 * math.ceil(n / (4 * windows))
    count = math.ceil(n / length)
    return length, count, n - (count - 1) * length


def first_sub(length):
    count = math.ceil(length / SUB_WINDOW)
    return length - SUB_WINDOW * (count - 1)


def popcount(value):
    return bin(value).count("1")


@lru_cache(maxsize=None)
def x_power(exponent, mode):
    """x^exponent mod G, one shift at a time."""
    if mode not in CRC_GENERATORS:
        return 0
    degree, generator = CRC_GENERATORS[mode]
    value = 1
    for _ in range(exponent):
        value <<= 1
        if value >> degree:
            value ^= (1 << degree) | generator
    return value


def errors_of(ctx, windows, has_encoder):
    """Every legality rule that the context breaks."""
    n = ctx.n
    errors = []
    if not 16 <= n <= N_MAX:
        errors.append("n_range")
    if n % 4:
        errors.append("n_multiple")
    if n % PERIOD == 0:
        errors.append("n_period")
    if not 1 <= ctx.p0 < n:
        errors.append("p0_range")
    elif math.gcd(ctx.p0, n) != 1:
        errors.append("p0_coprime")
    if any(p >= n for p in (ctx.p1, ctx.p2, ctx.p3)):
        errors.append("p_range")
    if n > 0 and n % 4 == 0:
        q = arp_offsets(n, ctx.p1, ctx.p2, ctx.p3)
        residues = {((ctx.p0 * r + q[r] + 1) % n) % 4 for r in range(4)}
        if len(residues) != 4:
            errors.append("residues")
    if not 1 <= ctx.iterations <= 16:
        errors.append("iterations")
    if not 1 <= ctx.scale <= 16:
        errors.append("scale")
    if not 1 <= ctx.mask_len <= 32:
        errors.append("mask_len")
    windows_ok = 1 <= ctx.windows <= windows
    if not windows_ok:
        errors.append("windows")
    if ctx.crc_mode == 3:
        errors.append("crc_mode")
    if ctx.reencode and not has_encoder:
        errors.append("reencode")
    if windows_ok and n > 0 and window_shape(n, ctx.windows)[0] > N_MAX // windows:
        errors.append("window_length")
    return errors


def expected_record(ctx, windows, has_encoder):
    """Every field of the job record that setup derives, or None for a rejected job."""
    if errors_of(ctx, windows, has_encoder):
        return None
    n, p0 = ctx.n, ctx.p0
    length, count, last = window_shape(n, ctx.windows)
    lengths = [length] * (count - 1) + [last]

    def bank_offset(value):
        assert 0 <= value < n
        return divmod(value, length)

    starts = [bank_offset(p0 * (w * length + first_sub(lengths[w]) - 1) % n) for w in range(count)]
    starts += [(0, 0)] * (16 - count)
    mask = ctx.mask & ((1 << ctx.mask_len) - 1)
    soft = (6 * n // ctx.mask_len) * popcount(mask) + popcount(mask & ((1 << (6 * n % ctx.mask_len)) - 1))
    return {
        "win_len": length,
        "last_len": last,
        "win_eff": count,
        "first_sub": first_sub(length),
        "first_last": first_sub(last),
        "soft_count": soft,
        "win_start": starts,
        "q_offset": [bank_offset((q + 1) % n) for q in arp_offsets(n, ctx.p1, ctx.p2, ctx.p3)],
        "step_down": bank_offset((n - p0) % n),
        "step_sub": bank_offset(32 * p0 % n),
        "crc_full": x_power(2 * length, ctx.crc_mode),
        "crc_last": x_power(2 * last, ctx.crc_mode),
    }


def reference_self_check():
    """The reference agrees with the worked example and the code facts of the specification."""
    assert PERIOD == 7
    example = Context(n=24, p0=5, p1=2, p2=0, p3=2)
    assert [arp(example, j) for j in range(24)] == [
        1, 20, 11, 6, 21, 16, 7, 2, 17, 12, 3, 22, 13, 8, 23, 18, 9, 4, 19, 14, 5, 0, 15, 10]
    # the mask 0x4C7 of length 12 sends three values a couple
    assert expected_record(Context(n=48, mask=0x4C7, mask_len=12), 8, True)["soft_count"] == 144
    assert expected_record(Context(n=44, mask=0x1, mask_len=5), 8, True)["soft_count"] == 53
    # the residue rule holds exactly when pi is a permutation
    rng = random.Random(7)
    for _ in range(300):
        n = 4 * rng.randint(4, 40)
        ctx = Context(n=n, p0=rng.randrange(1, n, 2), p1=rng.randrange(n), p2=rng.randrange(n),
                      p3=rng.randrange(n))
        if math.gcd(ctx.p0, n) != 1:
            continue
        permutation = len({arp(ctx, j) for j in range(n)}) == n
        assert permutation == ("residues" not in errors_of(ctx, 8, True))


# CONTEXTS

def random_permutation_fields(rng, n):
    """P0 coprime with N and offsets that satisfy the residue rule."""
    while True:
        p0 = rng.randrange(1, n)
        if math.gcd(p0, n) != 1:
            continue
        p1, p2, p3 = (rng.randrange(n) for _ in range(3))
        q = arp_offsets(n, p1, p2, p3)
        if len({(p0 * r + q[r] + 1) % 4 for r in range(4)}) == 4:
            return p0, p1, p2, p3


LEGAL_LENGTHS = [n for n in range(16, N_MAX + 1, 4) if n % PERIOD]


def legal_lengths():
    return LEGAL_LENGTHS


def random_legal(rng, windows, has_encoder, n=None, windows_job=None):
    while True:
        n_job = n if n is not None else rng.choice(legal_lengths())
        w_job = windows_job if windows_job is not None else rng.randint(1, windows)
        p0, p1, p2, p3 = random_permutation_fields(rng, n_job)
        mask_len = rng.randint(1, 32)
        ctx = Context(
            n=n_job, p0=p0, p1=p1, p2=p2, p3=p3,
            mask=rng.getrandbits(32), mask_len=mask_len,
            iterations=rng.randint(1, 16), scale=rng.randint(1, 16), windows=w_job,
            log_map=rng.randint(0, 1), crc_mode=rng.randint(0, 2), early_stop=rng.randint(0, 1),
            reencode=rng.randint(0, 1) if has_encoder else 0, tag=rng.getrandbits(8))
        errors = errors_of(ctx, windows, has_encoder)
        if not errors:
            return ctx
        assert errors == ["window_length"], f"random fields broke {errors}"
        assert n is None or windows_job is None, f"no legal job at N = {n}, W_job = {w_job}"


def random_any(rng, windows, has_encoder):
    """A context with every field drawn over its whole register range."""
    return Context(
        n=rng.choice([rng.getrandbits(13), 4 * rng.randint(0, 1030), rng.randint(0, 64)]),
        p0=rng.getrandbits(12), p1=rng.getrandbits(12), p2=rng.getrandbits(12), p3=rng.getrandbits(12),
        mask=rng.getrandbits(32), mask_len=rng.getrandbits(6), iterations=rng.getrandbits(5),
        scale=rng.getrandbits(5), windows=rng.getrandbits(5), log_map=rng.getrandbits(1),
        crc_mode=rng.getrandbits(2), early_stop=rng.getrandbits(1), reencode=rng.getrandbits(1),
        tag=rng.getrandbits(8))


def corner_contexts(rng, windows, has_encoder):
    """Every legality rule on both sides of its boundary."""
    depth = N_MAX // windows
    base = random_legal(rng, windows, has_encoder, n=48, windows_job=1)
    cases = []

    def add(**changes):
        cases.append(replace(base, **changes))

    for n in (12, 14, 16, 18, 20, 4092, 4096, 4100, 4097, 8188, 0, 28, 56, 4095, 35, 21):
        w_job = max(1, min(windows, math.ceil(n / depth))) if n else 1
        if 16 <= n <= N_MAX and n % 4 == 0 and n % PERIOD:
            cases.append(random_legal(rng, windows, has_encoder, n=n, windows_job=w_job))
        else:
            add(n=n, windows=w_job)
    # every residue of N modulo the code period
    for residue in range(PERIOD):
        n = next(m for m in range(200, 400, 4) if m % PERIOD == residue)
        if residue:
            cases.append(random_legal(rng, windows, has_encoder, n=n))
        else:
            add(n=n)
    # P0
    add(p0=0)
    add(p0=48)
    add(p0=4095)
    add(p0=47, p1=0, p2=0, p3=0)
    add(p0=3)   # shares 3 with 48
    add(p0=2)
    add(p0=1, p1=0, p2=0, p3=0)
    add(n=52, p0=13, p1=0, p2=0, p3=0)  # shares 13 with 52
    add(n=52, p0=39, p1=0, p2=0, p3=0)
    add(n=4096 if windows <= 16 else 48, p0=4095, p1=0, p2=0, p3=0, windows=windows)
    # offsets at N - 1 and N
    for name in ("p1", "p2", "p3"):
        add(**{name: 47, "p0": 1, "p1": 0, "p2": 0, "p3": 0})
        add(**{name: 48})
        add(**{name: 4095})
    # residue rule: every pair made to collide once
    add(p0=1, p1=2, p2=0, p3=0)
    add(p0=1, p1=0, p2=2, p3=0)
    add(p0=1, p1=0, p2=0, p3=2)
    add(p0=5, p1=2, p2=0, p3=2)  # the worked example offsets at N = 48
    # fields
    for value in (0, 1, 16, 17, 31):
        add(iterations=value)
        add(scale=value)
    for value in (0, 1, 6, 32, 33, 63):
        add(mask_len=value)
    for value in (0, 1, windows, windows + 1, 31):
        add(windows=value)
    for value in range(4):
        add(crc_mode=value)
    add(reencode=1)
    add(mask=0, mask_len=7)
    add(mask=0xFFFFFFFF, mask_len=32)
    add(mask=0xFFFFFFFF, mask_len=1)
    # window length against the bank depth
    if windows > 1:
        cases.append(random_legal(rng, windows, has_encoder, n=4096, windows_job=windows))
        add(n=4096, p0=1, p1=0, p2=0, p3=0, windows=windows - 1)
        add(n=4096, p0=1, p1=0, p2=0, p3=0, windows=1)
        n = depth + 4 if (depth + 4) % PERIOD else depth + 8
        add(n=n, p0=1, p1=0, p2=0, p3=0, windows=1)
        add(n=depth if depth % PERIOD else depth - 4, p0=1, p1=0, p2=0, p3=0, windows=1)
    for w_job in range(1, windows + 1):
        lengths = [n for n in (16, 20, 24, 424) if window_shape(n, w_job)[0] <= depth]
        cases.append(random_legal(rng, windows, has_encoder, n=rng.choice(lengths), windows_job=w_job))
    # the worked example itself
    cases.append(replace(base, n=24, p0=5, p1=2, p2=0, p3=2, windows=1))
    return cases


# TESTBENCH

CTX_FIELDS = ("n", "p0", "p1", "p2", "p3", "mask", "mask_len", "iterations", "scale", "windows",
              "log_map", "crc_mode", "early_stop", "reencode", "tag")


def unpack(value, width, count):
    return [(value >> (width * i)) & ((1 << width) - 1) for i in range(count)]


class Env:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.windows = int(dut.WINDOWS.value)
        self.has_encoder = bool(int(dut.HAS_ENCODER.value))
        self.cycle = 0
        self.releases = []   # (cycle, tag)
        self.records = []    # (cycle, record)
        self.accepts = []    # (cycle, ctx packed, seq, ctx, aborted)

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.abort_i.value = 0
        dut.ctx_valid_i.value = 0
        dut.ctx_aborted_i.value = 0
        dut.job_ready_i.value = 0
        dut.seq_i.value = 0
        for name in CTX_FIELDS:
            getattr(dut, f"{name}_i").value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1

    def drive_ctx(self, ctx, seq, aborted=False):
        dut = self.dut
        for name in CTX_FIELDS:
            getattr(dut, f"{name}_i").value = getattr(ctx, name)
        dut.seq_i.value = seq
        dut.ctx_aborted_i.value = int(aborted)
        dut.ctx_valid_i.value = 1

    def read_record(self):
        dut = self.dut
        value = {name: int(getattr(dut, f"{name}_o").value) for name in (
            "win_len", "last_len", "win_eff", "first_sub", "first_last", "soft_count")}
        banks = unpack(int(dut.win_start_bank_o.value), 4, 16)
        offsets = unpack(int(dut.win_start_offset_o.value), 12, 16)
        value["win_start"] = list(zip(banks, offsets))
        banks = unpack(int(dut.q_offset_bank_o.value), 4, 4)
        offsets = unpack(int(dut.q_offset_offset_o.value), 12, 4)
        value["q_offset"] = list(zip(banks, offsets))
        value["step_down"] = (int(dut.step_down_bank_o.value), int(dut.step_down_offset_o.value))
        value["step_sub"] = (int(dut.step_sub_bank_o.value), int(dut.step_sub_offset_o.value))
        value["crc_full"] = int(dut.crc_full_o.value)
        value["crc_last"] = int(dut.crc_last_o.value)
        value["ctx"] = int(dut.job_ctx_o.value)
        value["seq"] = int(dut.job_seq_o.value)
        value["config_error"] = int(dut.job_config_error_o.value)
        value["aborted"] = int(dut.job_aborted_o.value)
        value["other_flags"] = int(dut.job_other_flags_o.value)
        value["empty"] = int(dut.job_empty_o.value)
        value["in_buf"] = int(dut.job_in_buf_o.value)
        return value

    async def run(self, items, ready_prob=1.0, gap_prob=0.0, abort_at=(), limit=None):
        """Push items (ctx, seq, queue-aborted) in order and collect every record."""
        dut = self.dut
        pending = list(items)
        wanted = len(pending)
        got = 0
        arrival = None
        limit = limit or 200 * (wanted + 1)
        aborts = set(abort_at)
        start = self.cycle
        while got < wanted:
            assert self.cycle - start < limit, "setup hung"
            offer = bool(pending) and self.rng.random() >= gap_prob
            if offer:
                self.drive_ctx(*pending[0])
            else:
                dut.ctx_valid_i.value = 0
            ready = self.rng.random() < ready_prob
            dut.job_ready_i.value = int(ready)
            dut.abort_i.value = int((self.cycle - start) in aborts)
            await ReadOnly()
            if int(dut.tag_release_o.value):
                self.releases.append((self.cycle, int(dut.tag_release_tag_o.value)))
            if offer and int(dut.ctx_ready_o.value):
                ctx, seq, aborted = pending.pop(0)
                self.accepts.append((self.cycle, int(dut.ctx_o.value), seq, ctx, aborted,
                                     bool(int(dut.abort_i.value))))
                assert arrival is None, "a second context accepted before the record left"
                arrival = self.cycle
            if int(dut.job_valid_o.value):
                if arrival is not None:
                    waited = self.cycle - arrival
                    assert waited <= SETUP_LIMIT, f"record after {waited} cycles"
                    self.accepts[-1] = (*self.accepts[-1], waited)
                    arrival = None
                if ready:
                    self.records.append((self.cycle, self.read_record()))
                    got += 1
            await RisingEdge(dut.clk_i)
            self.cycle += 1
        dut.ctx_valid_i.value = 0
        dut.job_ready_i.value = 0
        dut.abort_i.value = 0
        return self.records[-wanted:]

    def check(self, ctx, seq, record, packed, aborted=False):
        """Compare one record with the reference."""
        assert record["ctx"] == packed, "context not passed through"
        assert record["seq"] == seq, f"seq {record['seq']}, expected {seq}"
        assert record["other_flags"] == 0 and record["in_buf"] == 0
        if aborted:
            assert record["empty"] and record["aborted"], f"{ctx}: not marked aborted"
            return
        expected = expected_record(ctx, self.windows, self.has_encoder)
        if expected is None:
            errors = errors_of(ctx, self.windows, self.has_encoder)
            assert record["empty"] and record["config_error"] and not record["aborted"], \
                f"{ctx} breaks {errors} but was not rejected"
            return
        assert not record["empty"] and not record["config_error"] and not record["aborted"], \
            f"{ctx} is legal but was rejected"
        for key, value in expected.items():
            assert record[key] == value, f"{ctx}: {key} = {record[key]}, expected {value}"


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    env = Env(dut, random.Random(seed))
    await env.reset()
    await RisingEdge(dut.clk_i)
    return env


async def check_batch(env, contexts, **kwargs):
    first_seq = len(env.accepts)
    items = [(ctx, (first_seq + i) % 256, False) for i, ctx in enumerate(contexts)]
    records = await env.run(items, **kwargs)
    accepted = env.accepts[-len(items):]
    for (_, packed, seq, ctx, _, _, *_), (_, record) in zip(accepted, records):
        env.check(ctx, seq, record, packed)
    rejected = [ctx.tag for ctx in contexts if expected_record(ctx, env.windows, env.has_encoder) is None]
    return records, rejected


@cocotb.test()
async def reference_matches_specification(dut):
    """The test's own reference reproduces the worked example and the code period."""
    reference_self_check()
    await start(dut, 1)


@cocotb.test()
async def corner_contexts_one_at_a_time(dut):
    """Every rule at its boundaries, each context alone with the loader always ready."""
    env = await start(dut, 11)
    cases = corner_contexts(env.rng, env.windows, env.has_encoder)
    for ctx in cases:
        releases_before = len(env.releases)
        _, rejected = await check_batch(env, [ctx])
        await ClockCycles(dut.clk_i, 2)
        env.cycle += 2
        released = env.releases[releases_before:]
        if rejected:
            assert [tag for _, tag in released] == [ctx.tag], f"{ctx}: releases {released}"
        else:
            assert not released, f"{ctx}: legal job released its tag"
    legal = sum(expected_record(c, env.windows, env.has_encoder) is not None for c in cases)
    assert 0 < legal < len(cases)
    worst = max(a[-1] for a in env.accepts)
    dut._log.info("%d corner contexts, %d legal, slowest record after %d cycles",
                  len(cases), legal, worst)


@cocotb.test()
async def random_contexts_back_to_back(dut):
    """Random legal and random raw contexts, back to back with loader backpressure."""
    env = await start(dut, 23)
    rng = env.rng
    contexts = []
    for _ in range(120):
        contexts.append(random_legal(rng, env.windows, env.has_encoder))
        contexts.append(random_any(rng, env.windows, env.has_encoder))
    for w_job in range(1, env.windows + 1):
        for n in (16, 4096, rng.choice(legal_lengths())):
            if 4 * math.ceil(n / (4 * w_job)) <= N_MAX // env.windows:
                contexts.append(random_legal(rng, env.windows, env.has_encoder, n=n, windows_job=w_job))
    await check_batch(env, contexts, ready_prob=0.6, gap_prob=0.3)
    waits = [a[-1] for a in env.accepts]
    dut._log.info("%d contexts, record after %d to %d cycles", len(contexts), min(waits), max(waits))


@cocotb.test()
async def records_keep_push_order(dut):
    """Sequence numbers pass through and no record overtakes another under heavy backpressure."""
    env = await start(dut, 31)
    contexts = [random_legal(env.rng, env.windows, env.has_encoder) if i % 3 else
                random_any(env.rng, env.windows, env.has_encoder) for i in range(40)]
    records, _ = await check_batch(env, contexts, ready_prob=0.1)
    seqs = [record["seq"] for _, record in records]
    assert seqs == [(i + env.accepts[-len(contexts)][2]) % 256 for i in range(len(contexts))]


@cocotb.test()
async def abort_at_every_stage(dut):
    """An abort empties the job in setup or in the output register and releases its tag once."""
    env = await start(dut, 41)
    rng = env.rng
    for delay in list(range(70)) + [rng.randint(0, 80) for _ in range(10)]:
        ctx = random_legal(rng, env.windows, env.has_encoder)
        releases_before = len(env.releases)
        record = await abort_run(env, ctx, delay % 256, delay)
        env.check(ctx, delay % 256, record, env.accepts[-1][1], aborted=True)
        released = env.releases[releases_before:]
        assert [tag for _, tag in released] == [ctx.tag], f"abort after {delay}: {released}"


async def abort_run(env, ctx, seq, delay):
    """Accept ctx, pulse abort delay cycles later with the loader not ready, then take the record."""
    dut = env.dut
    env.drive_ctx(ctx, seq)
    dut.job_ready_i.value = 0
    await ReadOnly()
    assert int(dut.ctx_ready_o.value), "setup not idle"
    env.accepts.append((env.cycle, int(dut.ctx_o.value), seq, ctx, False, False, 0))
    await RisingEdge(dut.clk_i)
    env.cycle += 1
    dut.ctx_valid_i.value = 0
    for step in range(delay + 80):
        dut.abort_i.value = int(step == delay)
        dut.job_ready_i.value = int(step > delay + 2)
        await ReadOnly()
        if int(dut.tag_release_o.value):
            env.releases.append((env.cycle, int(dut.tag_release_tag_o.value)))
        if int(dut.job_valid_o.value) and int(dut.job_ready_i.value):
            record = env.read_record()
            await RisingEdge(dut.clk_i)
            env.cycle += 1
            dut.job_ready_i.value = 0
            dut.abort_i.value = 0
            # a release may follow the abort by one cycle
            await ReadOnly()
            if int(dut.tag_release_o.value):
                env.releases.append((env.cycle, int(dut.tag_release_tag_o.value)))
            await RisingEdge(dut.clk_i)
            env.cycle += 1
            return record
        await RisingEdge(dut.clk_i)
        env.cycle += 1
    raise AssertionError("no record after the abort")


@cocotb.test()
async def queue_dropped_and_rejected_jobs(dut):
    """Entries marked by the queue leave at once as aborted, without a release; a rejected
    record in the output register stays rejected through an abort."""
    env = await start(dut, 53)
    rng = env.rng
    items = []
    for i in range(30):
        ctx = random_legal(rng, env.windows, env.has_encoder) if i % 2 else \
            random_any(rng, env.windows, env.has_encoder)
        items.append((ctx, i, rng.random() < 0.5))
    releases_before = len(env.releases)
    records = await env.run(items, ready_prob=0.7)
    expected_releases = []
    for (_, packed, seq, ctx, aborted, _, waited), (_, record) in zip(env.accepts[-len(items):], records):
        env.check(ctx, seq, record, packed, aborted=aborted)
        if aborted:
            assert waited <= 2, f"queue-dropped entry took {waited} cycles"
        elif expected_record(ctx, env.windows, env.has_encoder) is None:
            expected_releases.append(ctx.tag)
    assert [tag for _, tag in env.releases[releases_before:]] == expected_releases

    # an abort while a rejected record waits changes nothing
    bad = replace(random_legal(rng, env.windows, env.has_encoder), iterations=0)
    releases_before = len(env.releases)
    record = await abort_run(env, bad, 99, 30)
    env.check(bad, 99, record, env.accepts[-1][1])
    assert [tag for _, tag in env.releases[releases_before:]] == [bad.tag]


@cocotb.test()
async def reset_in_mid_setup(dut):
    """A reset in mid-setup leaves nothing behind, and a context offered in the first cycle
    after reset is set up correctly."""
    env = await start(dut, 67)
    rng = env.rng
    for delay in (0, 1, 5, 13, 20, 35, 50, 70):
        ctx = random_legal(rng, env.windows, env.has_encoder)
        env.drive_ctx(ctx, 1)
        dut.job_ready_i.value = 0
        await RisingEdge(dut.clk_i)
        dut.ctx_valid_i.value = 0
        await ClockCycles(dut.clk_i, delay)
        dut.rst_ni.value = 0
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert not int(dut.job_valid_o.value), "record valid in reset"
        assert not int(dut.tag_release_o.value), "tag released in reset"
        await RisingEdge(dut.clk_i)
        next_ctx = random_legal(rng, env.windows, env.has_encoder)
        env.drive_ctx(next_ctx, 2)
        dut.rst_ni.value = 1
        env.cycle = 0
        env.accepts.clear()
        records = await env.run([(next_ctx, 2, False)])
        assert env.accepts[-1][0] == 0, "context in the first cycle after reset not accepted"
        env.check(next_ctx, 2, records[-1][1], env.accepts[-1][1])


# PYTEST

@pytest.mark.parametrize("build", sorted(BUILDS))
def test_job_setup(build):
    windows, has_encoder = BUILDS[build]
    run(f"setup_{build}", "tb_setup", "test_job_setup",
        sources=[*SETUP_SOURCES, "dv/units/tb/tb_setup.sv"], flist=None,
        parameters={"WINDOWS": windows, "HAS_ENCODER": int(has_encoder)}, seed=1)
