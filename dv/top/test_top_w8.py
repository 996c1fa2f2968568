import cocotb

import tb_lib
from tb_lib import Tb, latency, make_ctx, model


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


# PYTEST

def test_window_legality():
    tb_lib.run_top("w8", "test_top_w8", "window_legality")


def test_latency_w8():
    tb_lib.run_top("w8", "test_top_w8", "latency_w8")
