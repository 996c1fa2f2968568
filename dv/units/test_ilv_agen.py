import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import run
from test_job_setup import (
    N_MAX, PERIOD, SETUP_SOURCES, SUB_WINDOW, Context, arp, first_sub, random_legal,
    window_shape)

AGEN_SOURCES = [*SETUP_SOURCES, "rtl/gr_ilv_agen.sv"]

# (windows, encoder present)
BUILDS = {"w1": (1, True), "w8": (8, True), "w16": (16, False)}

WORKED_EXAMPLE = Context(n=24, p0=5, p1=2, p2=0, p3=2)


# REFERENCE

def read_order(length):
    """Local indices of a window in backward-pass order: sub-windows ascending, each descending."""
    order = []
    start = 0
    size = first_sub(length)
    while start < length:
        order += range(start + size - 1, start - 1, -1)
        start += size
        size = SUB_WINDOW
    return order


def expected_windows(ctx, interleaved):
    """(bank, offset) stream of every window, pi(j) computed directly from its definition."""
    length, count, last = window_shape(ctx.n, ctx.windows)
    streams = []
    for w in range(count):
        order = read_order(last if w == count - 1 else length)
        if interleaved:
            streams.append([divmod(arp(ctx, w * length + k), length) for k in order])
        else:
            streams.append([(w, k) for k in order])
    return streams


# TESTBENCH

def unpack(value, width, count):
    return [(value >> (width * i)) & ((1 << width) - 1) for i in range(count)]


class Env:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.windows = int(dut.WINDOWS.value)
        self.has_encoder = bool(int(dut.HAS_ENCODER.value))

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("ctx_valid_i", "job_ready_i", "start_i", "abort_i", "interleaved_i", "ready_i",
                     "n_i", "p0_i", "p1_i", "p2_i", "p3_i", "windows_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    async def load_job(self, ctx):
        """Set the job up and hand its record to the address generators."""
        dut = self.dut
        dut.n_i.value = ctx.n
        dut.p0_i.value = ctx.p0
        dut.p1_i.value = ctx.p1
        dut.p2_i.value = ctx.p2
        dut.p3_i.value = ctx.p3
        dut.windows_i.value = ctx.windows
        dut.ctx_valid_i.value = 1
        await ReadOnly()
        assert int(dut.ctx_ready_o.value)
        await RisingEdge(dut.clk_i)
        dut.ctx_valid_i.value = 0
        dut.job_ready_i.value = 1
        for _ in range(100):
            await ReadOnly()
            if int(dut.job_valid_o.value):
                break
            await RisingEdge(dut.clk_i)
        else:
            raise AssertionError("no job record")
        await RisingEdge(dut.clk_i)
        dut.job_ready_i.value = 0
        await ReadOnly()
        assert not int(dut.job_empty_o.value), f"{ctx} rejected"
        length, count, last = window_shape(ctx.n, ctx.windows)
        assert (int(dut.win_len_o.value), int(dut.win_eff_o.value), int(dut.last_len_o.value)) == \
            (length, count, last)
        await RisingEdge(dut.clk_i)

    async def run_half(self, ctx, interleaved, ready_prob, abort_after=None):
        """Start every window, take addresses with random ready, check stream timing and content."""
        dut = self.dut
        expected = expected_windows(ctx, interleaved)
        count = len(expected)
        taken = [[] for _ in range(self.windows)]
        dut.interleaved_i.value = int(interleaved)
        dut.start_i.value = 1
        dut.ready_i.value = 0
        await RisingEdge(dut.clk_i)
        dut.start_i.value = 0
        cycle = 0
        limit = 4 * max(len(s) for s in expected) + 50
        idle_after = 0
        last_take = None
        while idle_after < 4:
            assert cycle < limit, "address stream hung"
            aborting = abort_after is not None and cycle == abort_after
            ready = [self.rng.random() < ready_prob for _ in range(self.windows)]
            dut.ready_i.value = sum(bit << w for w, bit in enumerate(ready))
            dut.abort_i.value = int(aborting)
            await ReadOnly()
            valid = int(dut.valid_o.value)
            banks = unpack(int(dut.bank_o.value), 4, 16)
            offsets = unpack(int(dut.offset_o.value), 12, 16)
            for w in range(self.windows):
                is_valid = (valid >> w) & 1
                remaining = len(expected[w]) - len(taken[w]) if w < count else 0
                if abort_after is None or cycle <= abort_after:
                    assert is_valid == (remaining > 0), \
                        f"window {w} cycle {cycle}: valid {is_valid} with {remaining} addresses left"
                else:
                    assert not is_valid, f"window {w} valid after abort"
                if is_valid and ready[w] and not aborting:
                    taken[w].append((banks[w], offsets[w]))
                    last_take = cycle
            assert (valid >> self.windows) == 0
            done = all(len(taken[w]) == len(expected[w]) for w in range(count))
            idle_after = idle_after + 1 if done or (abort_after is not None and cycle > abort_after) else 0
            await RisingEdge(dut.clk_i)
            dut.abort_i.value = 0
            cycle += 1
        dut.ready_i.value = 0
        if abort_after is not None:
            for w in range(count):
                assert taken[w] == expected[w][:len(taken[w])], f"window {w} before the abort"
            return None
        for w in range(count):
            assert taken[w] == expected[w], f"{ctx} window {w} interleaved {interleaved}: " \
                f"{taken[w][:8]}... expected {expected[w][:8]}..."
        length = window_shape(ctx.n, ctx.windows)[0]
        couples = sorted(bank * length + offset for stream in taken for bank, offset in stream)
        assert couples == list(range(ctx.n)), "addresses of the half are not a permutation"
        return last_take + 1

    async def job(self, ctx, ready_prob):
        await self.load_job(ctx)
        for interleaved in (False, True):
            await self.run_half(ctx, interleaved, ready_prob)


async def start(dut, seed):
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    env = Env(dut, random.Random(seed))
    await env.reset()
    return env


def fits(env, n, w_job):
    return window_shape(n, w_job)[0] <= N_MAX // env.windows


@cocotb.test()
async def worked_example(dut):
    """The specification's example at N = 24 over every window count the build allows."""
    env = await start(dut, 3)
    length, count, _ = window_shape(24, 1)
    assert [arp(WORKED_EXAMPLE, j) for j in range(24)][:4] == [1, 20, 11, 6]
    assert (length, count) == (24, 1)
    for w_job in range(1, env.windows + 1):
        ctx = Context(n=24, p0=5, p1=2, p2=0, p3=2, windows=w_job)
        await env.job(ctx, ready_prob=1.0)
        await env.job(ctx, ready_prob=0.5)


@cocotb.test()
async def no_bubble_with_ready_high(dut):
    """With ready always high every window gives one address a cycle from the cycle after start."""
    env = await start(dut, 5)
    for _ in range(6):
        ctx = random_legal(env.rng, env.windows, env.has_encoder,
                           n=env.rng.choice([n for n in (200, 424, 1000) if n % PERIOD]),
                           windows_job=env.windows)
        await env.load_job(ctx)
        for interleaved in (False, True):
            cycles = await env.run_half(ctx, interleaved, ready_prob=1.0)
            longest = max(len(s) for s in expected_windows(ctx, interleaved))
            assert cycles == longest, f"half took {cycles} cycles for {longest} addresses"


@cocotb.test()
async def random_jobs_random_ready(dut):
    """Random legal jobs of every shape, random ready gaps, both halves."""
    env = await start(dut, 7)
    rng = env.rng
    lengths = [16, 20, 36, 60, 64, 68, 96, 100, 132, 424]
    if env.windows == 1:
        lengths += [1000, 4096]
    jobs = 10 if env.windows == 1 else 24
    for index in range(jobs):
        w_job = rng.randint(1, env.windows)
        choices = [n for n in lengths if n % PERIOD and fits(env, n, w_job)]
        n = rng.choice(choices) if index % 2 else None
        if n is None:
            ctx = random_legal(rng, env.windows, env.has_encoder, windows_job=w_job)
            if ctx.n > 1200:
                ctx = random_legal(rng, env.windows, env.has_encoder, n=rng.choice(choices),
                                   windows_job=w_job)
        else:
            ctx = random_legal(rng, env.windows, env.has_encoder, n=n, windows_job=w_job)
        await env.job(ctx, ready_prob=rng.choice([0.3, 0.7, 0.95]))


@cocotb.test()
async def small_blocks_every_window_count(dut):
    """Every legal N up to 64 with every window count that fits."""
    env = await start(dut, 9)
    for n in range(16, 65, 4):
        if n % PERIOD == 0:
            continue
        for w_job in sorted({1, 2, 3, env.windows} & set(range(1, env.windows + 1))):
            if fits(env, n, w_job):
                ctx = random_legal(env.rng, env.windows, env.has_encoder, n=n, windows_job=w_job)
                await env.job(ctx, ready_prob=0.8)


@cocotb.test()
async def abort_and_restart(dut):
    """An abort stops every window at once, and the next start gives the whole stream again."""
    env = await start(dut, 13)
    for abort_after in (0, 1, 3, 17, 40):
        ctx = random_legal(env.rng, env.windows, env.has_encoder, n=424 if env.windows > 1 else 100,
                           windows_job=env.windows)
        await env.load_job(ctx)
        await env.run_half(ctx, True, ready_prob=0.7, abort_after=abort_after)
        await env.run_half(ctx, True, ready_prob=0.7)
        await env.run_half(ctx, False, ready_prob=0.7, abort_after=abort_after)
        await env.run_half(ctx, False, ready_prob=0.7)


# PYTEST

@pytest.mark.parametrize("build", sorted(BUILDS))
def test_ilv_agen(build):
    windows, has_encoder = BUILDS[build]
    run(f"agen_{build}", "tb_agen", "test_ilv_agen",
        sources=[*AGEN_SOURCES, "dv/units/tb/tb_agen.sv"], flist=None,
        parameters={"WINDOWS": windows, "HAS_ENCODER": int(has_encoder)}, seed=1)
