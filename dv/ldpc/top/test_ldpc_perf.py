import json

import cocotb
import pytest

import ldpc_lib
from ldpc_lib import CLOCK_HZ, LdpcTb, codes

# Targets of the requirements
THROUGHPUT_MBIT_S = 90.0
LATENCY_CYCLES = 2000

ITERATIONS = 8
JOBS = 10
# Two frames share the core and finish close together, so the rate is taken over whole pairs,
# leaving out the first pair, which finds the core empty, and the last, which has no successor.
STEADY = slice(1, JOBS - 2)


@cocotb.test()
async def throughput(dut):
    """Rate-1/2 reference code at Z = 96, eight iterations, back-to-back, no back-pressure."""
    tb = LdpcTb(dut, seed=701, watchdog_cycles=100_000)
    await tb.start()
    code = await tb.load_code(0, codes.reference_code("1/2"))
    jobs = [tb.make_job(0, "noisy", ebn0_db=2.0, iterations=ITERATIONS) for _ in range(JOBS)]
    await tb.run_jobs(jobs, ahead=JOBS)
    await tb.drain()
    tb.check()

    ends = [frame[-1].cycle for frame in tb.sink.frames]
    steady = ends[STEADY]
    interval = (steady[-1] - steady[0]) / (len(steady) - 1)
    mbit_s = code.k * CLOCK_HZ / interval / 1e6
    ldpc_lib.record("throughput", {"mbit_s": round(mbit_s, 1), "cycles_a_frame": interval,
                                   "frame_ends": ends, "k": code.k, "iterations": ITERATIONS,
                                   "target_mbit_s": THROUGHPUT_MBIT_S})
    tb.log.info("ldpc throughput: %.1f Mbit/s (%.1f cycles a frame)", mbit_s, interval)
    assert mbit_s >= THROUGHPUT_MBIT_S, (
        f"throughput {mbit_s:.1f} Mbit/s ({interval:.1f} cycles a frame), target "
        f"{THROUGHPUT_MBIT_S}")


@cocotb.test()
async def latency(dut):
    """Rate-1/2 reference code, eight iterations, the job alone: last input to last output."""
    tb = LdpcTb(dut, seed=702, watchdog_cycles=50_000)
    await tb.start()
    await tb.load_code(0, codes.reference_code("1/2"))
    figures = []
    for kind in ("noisy", "random"):
        await tb.wait_state(lambda fields: not any(fields.values()), what="idle")
        job = tb.make_job(0, kind, ebn0_db=2.0, iterations=ITERATIONS)
        await tb.run_jobs([job])
        await tb.drain()
        tb.check()
        last_in = tb.source.taken[-1][0]
        last_out = tb.sink.frames[-1][-1].cycle
        figures.append(last_out - last_in)
        tb.forget()
    cycles = max(figures)
    ldpc_lib.record("latency", {"cycles": cycles, "runs": figures, "iterations": ITERATIONS,
                                "limit_cycles": LATENCY_CYCLES})
    tb.log.info("ldpc latency: %d cycles", cycles)
    assert cycles <= LATENCY_CYCLES, f"latency {cycles} cycles, target {LATENCY_CYCLES}"


# PYTEST

@pytest.mark.parametrize("testcase", ["throughput", "latency"])
def test_ldpc_perf(testcase):
    path = ldpc_lib.measurement_path(testcase)
    path.unlink(missing_ok=True)
    try:
        ldpc_lib.run("test_ldpc_perf", testcase)
    finally:
        figures = json.loads(path.read_text()) if path.exists() else None
        if testcase == "throughput" and figures:
            print(f"ldpc throughput: {figures['mbit_s']} Mbit/s "
                  f"({figures['cycles_a_frame']} cycles a frame)")
        elif figures:
            print(f"ldpc latency: {figures['cycles']} cycles")
    assert figures is not None, f"no {testcase} figures recorded"
