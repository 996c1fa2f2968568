import cocotb

import gw_lib
from gw_lib import ARID_INPUT, AWID_OUTPUT, CLOCK_HZ, GwTb, dma, model
from tb_lib import RATE_HALF_MASK, make_ctx

WINDOWS = 16
RATE_HALF = dict(mask=RATE_HALF_MASK[0], mask_len=RATE_HALF_MASK[1])


async def measured_memory(tb):
    """Reads answered 32 cycles after AR, B 8 cycles after WLAST, no stalls on any channel."""
    await tb.start()
    tb.mem.set_read_latency(fixed=32)
    tb.mem.set_write_latency(fixed=8)
    tb.mem.set_stalls(0)


def last_output_beat(tb, job):
    """The W beat that carries the job's last decoded bit."""
    addr = dma.output_beats(job.desc.out_addr, job.expect.out_bytes)[-1][0]
    beats = [beat for beat in tb.mem.w_log[tb.since["w"]:]
             if beat.id == AWID_OUTPUT and beat.addr == addr]
    assert len(beats) == 1, f"{len(beats)} W beats at {addr:#x}, the job's last output beat"
    return beats[0]


def last_input_beat(tb, job):
    addr = job.expect.read_beats[-1]
    beats = [beat for beat in tb.mem.r_log[tb.since["r"]:]
             if beat.id == ARID_INPUT and beat.addr == addr]
    assert len(beats) == 1, f"{len(beats)} R beats at {addr:#x}, the job's last input beat"
    return beats[0]


@cocotb.test()
async def throughput(dut):
    """Steady-state job interval at N = 2048, six iterations, W_job = 16, rate 1/2."""
    tb = GwTb(dut, seed=2201, windows=WINDOWS, watchdog_cycles=60_000)
    await measured_memory(tb)
    await tb.setup_ring(16)

    ctx = make_ctx(2048, 0, tb.rng, iterations=6, scale=12, log_map=1, windows=WINDOWS,
                   early_stop=0, crc_mode=0, **RATE_HALF)
    setup = model.job_setup(ctx, tb.build)
    assert setup.legal and setup.win_eff * setup.win_len == setup.n, "not contention-free"
    first = tb.make_job(ctx, "noisy", sigma=0.8)
    jobs = [first] + [tb.job_like(first) for _ in range(5)]
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.check()

    ends = [last_output_beat(tb, job).cycle for job in jobs]
    intervals = [later - earlier for earlier, later in zip(ends, ends[1:])]
    interval = max(intervals[2:])
    mbit_s = 2 * ctx["n"] / (interval / CLOCK_HZ) / 1e6
    tb.record("throughput_gateway", {
        "n": ctx["n"], "iterations": 6, "windows": WINDOWS, "job_interval_cycles": intervals,
        "steady_interval_cycles": interval, "mbit_s_at_64_mhz": round(mbit_s, 2),
        "target_cycles": gw_lib.GATEWAY_JOB_CYCLES})
    print(f"gateway throughput: {interval} cycles a job, {mbit_s:.1f} Mbit/s at 64 MHz "
          f"(intervals {intervals})")
    assert interval <= gw_lib.GATEWAY_JOB_CYCLES, (
        f"{interval} cycles a job ({mbit_s:.1f} Mbit/s), target at most "
        f"{gw_lib.GATEWAY_JOB_CYCLES} cycles ({gw_lib.GATEWAY_MBIT_S} Mbit/s)")


@cocotb.test()
async def latency(dut):
    """N = 48, eight iterations, CRC stop test never passing, block idle at the start."""
    tb = GwTb(dut, seed=2202, windows=WINDOWS, watchdog_cycles=60_000)
    await measured_memory(tb)
    await tb.setup_ring(4)

    results = {}
    for name, kind in (("no_stop", "random"), ("clean", "saturated")):
        ctx = make_ctx(48, 0, tb.rng, iterations=8, scale=12, log_map=1, crc_mode=1,
                       early_stop=1, windows=WINDOWS, **RATE_HALF)
        job = tb.make_job(ctx, kind)
        await tb.wait_state(lambda fields: fields["dma_idle"] and not any(
            fields[key] for key in ("loading", "decoding", "output")), what="idle")
        await tb.run_jobs([job])
        await tb.drain()
        tb.check()
        cycles = last_output_beat(tb, job).cycle - last_input_beat(tb, job).cycle
        results[name] = {"cycles": cycles, "halves": job.halves}
        tb.forget()
    tb.record("latency_gateway", dict(results, limit_cycles=gw_lib.LATENCY_CYCLES))
    worst = results["no_stop"]
    print(f"gateway latency: {worst['cycles']} cycles over {worst['halves']} halves "
          f"(clean job {results['clean']['cycles']} cycles)")
    assert worst["halves"] == 16, f"latency job stopped early: {worst}"
    assert worst["cycles"] <= gw_lib.LATENCY_CYCLES, (
        f"{worst['cycles']} cycles from the last input beat to the last output beat, "
        f"limit {gw_lib.LATENCY_CYCLES}")


# PYTEST

def test_throughput():
    gw_lib.run_gw("test_gw_perf", "throughput")


def test_latency():
    gw_lib.run_gw("test_gw_perf", "latency")
