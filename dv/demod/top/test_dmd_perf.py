import cocotb
import pytest

import dmd_lib
from dmd_lib import DemodTb, Scene, scene_settings

# Targets of the specification's budgets
LATENCY_ALONE = 400
LATENCY_LOADED = 1_000

PREAMBLE_32 = (4, 4, 4, 4)


def latency_summary(board):
    values = [latency for _, latency in board.latencies()]
    assert values, "no burst with a measured latency"
    return {"bursts": len(values), "max_cycles": max(values), "min_cycles": min(values),
            "mean_cycles": round(sum(values) / len(values), 1)}


@cocotb.test()
async def throughput(dut):
    """Every carrier at its aggregate share, back-to-back 256-symbol bursts, no back-pressure."""
    build = cocotb.plusargs.get("build", "c16")
    tb = DemodTb(dut, build, seed=401, watchdog_cycles=250_000)
    await tb.reset()
    carriers = tb.cfg.carriers
    period = max(8.0, float(carriers))  # 16 carriers at 4 Msample/s, or 8 Msample/s each
    scene = Scene(tb, scene_settings(tb.rng, preamble_segments=PREAMBLE_32),
                  {carrier: period for carrier in range(carriers)})
    scene.phases = {carrier: float(carrier) for carrier in range(carriers)}
    bursts = 4
    spacing = 2 * (32 + 224 + 8)  # preamble, data and an 8-symbol guard
    for carrier in range(carriers):
        for k in range(bursts):
            scene.add(carrier, 600 + k * spacing, half_window=8, preamble=0,
                      modulation=(carrier + k) % 3, data_symbols=224,
                      timing=tb.rng.uniform(-3.0, 3.0))
    await scene.setup()
    tb.start_polling()
    scene.build(dmd_lib.cycles_now() + 16)
    await tb.run_plans()
    board = await tb.finish(defer=True)
    results = board.results()
    summary = latency_summary(board)
    summary.update({"carriers": carriers, "sample_period_cycles": period,
                    "bursts": results, "input_ready_low_cycles": len(tb.ready_low),
                    "mismatches": len(tb.deferred)})
    tb.record(f"throughput_{build}", summary)
    tb.raise_deferred()
    expected = {"DETECTED": carriers * bursts}
    assert results == expected, f"results {results}, target every burst DETECTED"
    assert summary["max_cycles"] <= LATENCY_LOADED, (
        f"latency under load {summary['max_cycles']} cycles, target {LATENCY_LOADED}")


@cocotb.test()
async def latency(dut):
    """One carrier at 8 Msample/s, a 256-symbol burst with a 32-symbol preamble."""
    build = cocotb.plusargs.get("build", "c16")
    tb = DemodTb(dut, build, seed=402, watchdog_cycles=60_000)
    await tb.reset()
    scene = Scene(tb, scene_settings(tb.rng, preamble_segments=PREAMBLE_32), {0: 8.0})
    plan = scene.add(0, 400, half_window=8, preamble=0, modulation=0, data_symbols=224)
    for modulation in (1, 2):
        plan = scene.add(0, scene.next_start(plan) + 100, half_window=8, preamble=0,
                         modulation=modulation, data_symbols=224)
    await scene.setup()
    tb.start_polling()
    scene.build(dmd_lib.cycles_now() + 16)
    await tb.run_plans()
    board = await tb.finish(defer=True)
    summary = latency_summary(board)
    summary["mismatches"] = len(tb.deferred)
    tb.record(f"latency_{build}", summary)
    tb.raise_deferred()
    assert board.results() == {"DETECTED": 3}, board.results()
    assert summary["max_cycles"] <= LATENCY_ALONE, (
        f"latency {summary['max_cycles']} cycles, target {LATENCY_ALONE}")


# PYTEST

@pytest.mark.parametrize("build", ["c16", "c2"])
@pytest.mark.parametrize("testcase", ["throughput", "latency"])
def test_dmd_perf(build, testcase):
    dmd_lib.run(build, "test_dmd_perf", testcase)
    figures = dmd_lib.measurements(build).get(f"{testcase}_{build}")
    assert figures is not None, f"no {testcase} figures recorded"
    print(f"MEASUREMENT {testcase}_{build}: {figures}")
