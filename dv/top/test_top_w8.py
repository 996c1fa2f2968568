import cocotb

import tb_lib
from tb_lib import Tb, latency, make_ctx, model, throughput

WINDOWS = 8


@cocotb.test()
async def window_legality(dut):
    """N = 4096 needs every window of the build; a small job decodes over six windows."""
    tb = Tb(dut, seed=1101, windows=8, watchdog_cycles=100_000)
    await tb.start()

    jobs = []
    for windows in (8, 7, 1):
        ctx = make_ctx(4096, tb.new_tag(), tb.rng, iterations=1, windows=windows, mask=0,
                       mask_len=32)
        job = tb.make_job(ctx)
        job.note = f"W_job = {windows}"
        jobs.append(job)
    small = make_ctx(48, tb.new_tag(), tb.rng, iterations=3, windows=8,
                     mask=tb_lib.RATE_HALF_MASK[0], mask_len=tb_lib.RATE_HALF_MASK[1])
    assert tb.model.setup(small).win_eff == 6
    jobs.append(tb.make_job(small, "noisy"))
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.check()

    rejected = [model.unpack_status(word)["config_error"] for word in tb.statuses[:3]]
    assert rejected == [0, 1, 1], f"CONFIG_ERROR of W_job = 8, 7, 1 at N = 4096: {rejected}"


@cocotb.test()
async def latency_w8(dut):
    """Latency of the eight-window build against the requirement."""
    tb = Tb(dut, seed=1102, windows=8, watchdog_cycles=100_000)
    results = await latency(tb)
    worst = results["no_stop"]
    assert worst["halves"] == 16, f"latency job stopped early: {worst}"
    assert worst["cycles"] <= tb_lib.LATENCY_CYCLES, (
        f"{worst['cycles']} cycles from last input to last output, limit {tb_lib.LATENCY_CYCLES}")


@cocotb.test()
async def throughput_w8(dut):
    """Steady-state job interval of the eight-window build against the payload target."""
    tb = Tb(dut, seed=1103, windows=WINDOWS, watchdog_cycles=60_000)
    mbit_s = await throughput(tb, jobs_count=5, steady_from=2)
    assert mbit_s >= tb_lib.PAYLOAD_MBIT_S, (
        f"{mbit_s:.1f} Mbit/s at 64 MHz, target {tb_lib.PAYLOAD_MBIT_S} Mbit/s")


def contended(setup):
    return setup.win_eff * setup.win_len != setup.n


def random_window_count(rng, n):
    """W_job from 1 to 8 whose window fits a bank."""
    counts = [windows for windows in range(1, WINDOWS + 1)
              if 4 * -(-n // (4 * windows)) <= model.job.N_MAX // WINDOWS]
    return rng.choice(counts)


def random_w8_ctx(tb, n, windows, iterations, log_map, **fields):
    rng = tb.rng
    mask, mask_len = tb_lib.random_mask(rng)
    ctx = make_ctx(n, tb.new_tag(), rng, windows=windows, mask=mask, mask_len=mask_len,
                   iterations=iterations, scale=rng.randint(1, 16), log_map=log_map,
                   crc_mode=rng.randint(0, 2), early_stop=rng.randint(0, 1),
                   reencode=rng.randint(0, 1))
    ctx.update(fields)
    return ctx


SWITCHED = ("n", "p0", "mask", "iterations", "log_map")


@cocotb.test()
async def random_jobs_w8(dut):
    """Contended and contention-free jobs back to back, exchange words checked every half."""
    tb = Tb(dut, seed=1104, windows=WINDOWS, watchdog_cycles=150_000)
    await tb.start()
    tb.set_input_gaps(0.3)
    tb.set_output_backpressure(0.3)
    rng = tb.rng

    # fixed contended cases first, then random window counts
    contexts = [
        random_w8_ctx(tb, 424, 8, 3, 1, mask=tb_lib.RATE_HALF_MASK[0],
                      mask_len=tb_lib.RATE_HALF_MASK[1]),
        random_w8_ctx(tb, 100, 7, 4, 0),
    ]
    residues = [3, 4, 5, 6, 1, 2]
    for index, residue in enumerate(residues):
        while True:
            top = 1200 if index == 2 else 400
            n = rng.choice([n for n in range(16, top + 1, 4) if n % 7 == residue])
            ctx = random_w8_ctx(tb, n, random_window_count(rng, n),
                                rng.randint(1, 2 if n > 600 else 4), (index + 1) % 2)
            if all(ctx[key] != contexts[-1][key] for key in SWITCHED):
                break
        contexts.append(ctx)
    contexts.append(random_w8_ctx(tb, 2036, 8, 1, 1))
    contexts.append(random_w8_ctx(tb, 320, 4, 2, 0))

    jobs = []
    for ctx in contexts:
        job = tb.make_job(ctx, "random" if rng.random() < 0.2 else "noisy")
        setup = tb.model.setup(ctx)
        assert setup.legal, f"illegal context drawn: {tb_lib.describe_ctx(ctx)}"
        job.note = (f"W_job {ctx['windows']}, L {setup.win_len}, W_eff {setup.win_eff}"
                    + (", contended" if contended(setup) else ""))
        jobs.append(job)

    await tb.run_jobs(jobs, ahead=4, push_gap=(0, 30))
    await tb.drain()
    tb.check()

    setups = [tb.model.setup(job.ctx) for job in tb.jobs]
    reached = {
        "N = 424 over 8 windows": any(s.n == 424 and s.ctx["windows"] == 8 for s in setups),
        "N = 100 over 7 windows": any(s.n == 100 and s.ctx["windows"] == 7 for s in setups),
        "four contended jobs": sum(contended(s) for s in setups) >= 4,
        "a contention-free job": any(not contended(s) for s in setups),
        "a job below 8 windows": any(s.win_eff < WINDOWS for s in setups),
        "every N mod 7 residue": {s.n % 7 for s in setups} == set(range(1, 7)),
        "both algorithms": {s.ctx["log_map"] for s in setups} == {0, 1},
    }
    missed = [name for name, hit in reached.items() if not hit]
    assert not missed, f"job set misses: {', '.join(missed)}"


# PYTEST

def test_window_legality():
    tb_lib.run_top("w8", "test_top_w8", "window_legality")


def test_latency_w8():
    tb_lib.run_top("w8", "test_top_w8", "latency_w8")


def test_throughput_w8():
    tb_lib.run_top("w8", "test_top_w8", "throughput_w8")


def test_random_jobs_w8():
    tb_lib.run_top("w8", "test_top_w8", "random_jobs_w8")
