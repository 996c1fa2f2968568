import cocotb
from cocotb.triggers import RisingEdge

import tb_lib
from tb_lib import Job, Scoreboard, Tb, cycles_now, make_ctx, model

RATE_HALF = dict(mask=tb_lib.RATE_HALF_MASK[0], mask_len=tb_lib.RATE_HALF_MASK[1])
SWEEP_LIMIT = 400  # offsets before the second job must have started
SWEEP_PAST_START = 4  # offsets swept after the second job was seen to start
LEAD_CYCLES = 12  # the sweep starts about this many cycles before the first job's last write


async def wait_exchange_writes(tb, count, limit=20_000):
    """Return at the edge where the count-th exchange write has been seen."""
    start = cycles_now()
    while len(tb.obs.events) < count:
        await RisingEdge(tb.dut.clk_i)
        assert cycles_now() - start <= limit, (
            f"{len(tb.obs.events)} of {count} exchange writes after {limit} cycles")


async def wait_popped(tb, count, limit=20_000):
    start = cycles_now()
    while len(tb.statuses) < count:
        await tb.cycles(16)
        await tb.pop_statuses()
        assert cycles_now() - start <= limit, (
            f"{len(tb.statuses)} of {count} statuses after {limit} cycles")


async def abort_sweep(dut, windows, seed):
    """Aborts one cycle apart, from late in one job's last half into the first half of the
    job loaded behind it, so that one of them falls in the cycle in which that half starts.

    The first job is decoded or dropped depending on whether its decoding had ended, so the
    outcome switches once along the sweep. The job behind is always dropped.
    """
    tb = Tb(dut, seed=seed, windows=windows, watchdog_cycles=200_000)
    # Statuses are popped only after each abort, so that no poll delays the abort write.
    await tb.start(poll=False)

    first_ctx = make_ctx(48, 0, tb.rng, iterations=2, windows=windows)
    second_ctx = make_ctx(40, 0, tb.rng, iterations=2, windows=windows, **RATE_HALF)
    reference = tb.make_job(dict(first_ctx, tag=tb.new_tag()))
    reference.seq = 0
    tb.model.fill(reference)
    second_burst = tb.make_job(second_ctx).burst
    first_writes = reference.halves * reference.n
    sync_writes = first_writes - LEAD_CYCLES * tb.model.setup(first_ctx).win_eff
    assert reference.halves == 4, f"first job runs {reference.halves} halves"
    assert sync_writes > reference.n, "the sweep would start in the first half"
    assert tb.model.setup(second_ctx).legal, "second job rejected"

    outcomes = []
    offset = 0
    past_start = 0
    while past_start < SWEEP_PAST_START:
        first = Job(ctx=dict(first_ctx, tag=tb.new_tag()), burst=reference.burst)
        second = Job(ctx=dict(second_ctx, tag=tb.new_tag()), burst=second_burst)
        for job in (first, second):
            await tb.push(job)
            tb.send_burst(job)

        await wait_exchange_writes(tb, sync_writes)
        for _ in range(offset):
            await RisingEdge(dut.clk_i)
        second_started = int(dut.obs_half.value) == 0 or len(tb.obs.events) > first_writes
        await tb.abort()

        await wait_popped(tb, len(tb.jobs))
        decoded = not model.unpack_status(tb.statuses[0])["aborted"]
        outcomes.append(decoded)
        if decoded:
            tb.model.fill_like(first, reference)
        else:
            tb.model.dropped(first, aborted=1)
        tb.model.dropped(second, aborted=1)
        await tb.drain()
        scoreboard = Scoreboard(tb)
        if decoded:
            scoreboard.check_exchange([first], tb.obs.events[:first_writes])
        errors = scoreboard.errors
        assert not errors, f"abort at offset {offset}: {errors[0]}"
        tb.check(exchange=False)
        tb.forget()

        past_start += second_started
        offset += 1
        assert offset <= SWEEP_LIMIT, f"second job not started {SWEEP_LIMIT} cycles after the first"

    switch = outcomes.index(True) if True in outcomes else len(outcomes)
    assert 0 < switch < len(outcomes), f"the sweep never straddled the first job's end: {outcomes}"
    assert all(outcomes[switch:]), f"decoded and ABORTED outcomes interleave: {outcomes}"
    tb.log.info("%d aborts, the first job decoded from offset %d", len(outcomes), switch)

    tb.start_polling()
    after = tb.make_job(make_ctx(52, tb.new_tag(), tb.rng, iterations=2, windows=windows))
    await tb.run_jobs([after])
    await tb.drain()
    tb.check()


@cocotb.test()
async def abort_sweep_w1(dut):
    await abort_sweep(dut, 1, seed=961)


@cocotb.test()
async def abort_sweep_w8(dut):
    await abort_sweep(dut, 8, seed=962)


# PYTEST

def test_abort_sweep_w1():
    tb_lib.run_top("w1", "test_top_abort", "abort_sweep_w1")


def test_abort_sweep_w8():
    tb_lib.run_top("w8", "test_top_abort", "abort_sweep_w8")
