import random

import cocotb
import pytest
from cocotb.triggers import RisingEdge, Timer

import dmd_lib
from dmd_lib import (DETECTED, OVERRUN, PERIOD_PS, DemodTb, Scene, cycles_now, regs,
                     scene_settings, results_of)

SWEEP_SEEDS = {"a": range(1, 13), "b": range(13, 25), "c": range(25, 37)}
HOLD_RANGE = (3_000, 6_000)  # cycles of output hold, around the shortest that overruns
HOLD_SWEEP = 12  # cycles swept either side of it


async def start(dut, seed, watchdog):
    tb = DemodTb(dut, "c2", seed=seed, watchdog_cycles=watchdog)
    await tb.reset()
    return tb



def random_scene(tb, rng):
    """Two carriers at random rates and phases, each with a few random bursts."""
    periods = {carrier: float(rng.choice([8, 8, 8, 9, 10, 12])) for carrier in (0, 1)}
    scene = Scene(tb, scene_settings(rng), periods, rng=rng)
    scene.phases = {carrier: rng.uniform(0.0, 8.0) for carrier in periods}
    for carrier in periods:
        position = rng.randrange(120, 400)
        for _ in range(rng.randrange(1, 4)):
            plan = scene.add(carrier, position, half_window=rng.randrange(0, 9),
                             preamble=rng.randrange(4), modulation=rng.randrange(3),
                             data_symbols=rng.randrange(32, 200), lead=rng.choice([None, 40]))
            position = scene.next_start(plan, guard_symbols=rng.randrange(2, 12))
    return scene


def reset_point(scene, rng):
    """A cycle inside the traffic: in a search, in tracking or near a burst's end."""
    carrier = rng.choice(sorted(scene.plans))
    plan = rng.choice(scene.plans[carrier])
    cycles = scene.cycles[carrier]
    kind = rng.choice(["search", "search", "track", "end"])
    if kind == "search":
        index = min(plan.region[1] | 1, len(cycles) - 1)
        return int(cycles[index]) + rng.randrange(0, 160), kind
    last = plan.start + 2 * (plan.preamble_symbols + plan.data_symbols)
    if kind == "track":
        index = rng.randrange(plan.region[1], last)
    else:
        index = last + rng.randrange(-4, 8)
    return int(cycles[min(index, len(cycles) - 1)]) + rng.randrange(0, 12), kind


async def reset_anywhere(tb, rng, cycles):
    """Reset asserted at a random time within the cycle, at times in the step of a rising edge."""
    tb.in_reset = True
    tb.apb.in_reset = True
    if rng.random() < 0.25:
        await RisingEdge(tb.dut.clk_i)
    else:
        await Timer(rng.randrange(1, PERIOD_PS), "ps")
    tb.dut.rst_ni.value = 0
    await tb.reset(cycles=cycles)


async def quiet_reset(tb, pusher, rng):
    """Reset once no APB access is under way, so none completes after it."""
    tb.polling = False
    async with tb.pop_lock:
        async with tb.apb.lock:
            pusher.cancel()
            when = cycles_now()
            await reset_anywhere(tb, rng, rng.randrange(1, 4))
    return when


# RESET IN TRAFFIC

async def reset_sweep(dut, group):
    """Reset at random points of random traffic, over many seeds; the last run is scored."""
    seeds = SWEEP_SEEDS[group]
    tb = await start(dut, seed=900, watchdog=3_000_000)
    for seed in seeds:
        rng = random.Random(seed)
        scene = random_scene(tb, rng)
        await scene.setup()
        if rng.random() < 0.5:
            tb.set_backpressure(rng.uniform(0.2, 0.8), random.Random(seed))
        tb.start_polling()
        scene.build(cycles_now() + 8)
        pusher = cocotb.start_soon(tb.run_plans())
        cycle, kind = reset_point(scene, rng)
        dut._log.info("ring sweep: seed %d, reset at cycle %d (%s), periods %s, plans %s", seed,
                      cycle, kind, scene.periods,
                      {c: [(p.start, p.half_window, p.segments, p.data_symbols, p.modulation)
                           for p in plans] for c, plans in scene.plans.items()})
        await tb.until(cycle)
        when = await quiet_reset(tb, pusher, rng)
        dut._log.info("ring sweep: seed %d reset at cycle %d", seed, when)
        fields = await tb.state()
        assert fields == {"status_level": 0, "out_level": 0, "acq_busy": 0, "acq_queue": 0}, (
            f"seed {seed}: STATE after the reset {fields}")

    # traffic after the last reset runs to the end and is scored
    rng = random.Random(seeds[-1] + 1000)
    scene = random_scene(tb, rng)
    await scene.setup()
    tb.start_polling()
    scene.build(cycles_now() + 8)
    await tb.run_plans()
    await tb.finish()


@cocotb.test()
async def reset_sweep_a(dut):
    """Reset in traffic, first group of seeds."""
    await reset_sweep(dut, "a")


@cocotb.test()
async def reset_sweep_b(dut):
    """Reset in traffic, second group of seeds."""
    await reset_sweep(dut, "b")


@cocotb.test()
async def reset_sweep_c(dut):
    """Reset in traffic, third group of seeds."""
    await reset_sweep(dut, "c")


# THE RING'S WRITE POSITION

@cocotb.test()
async def reader_at_writer(dut):
    """Regions that end at the newest sample and trackers that follow the writer closely."""
    tb = await start(dut, seed=901, watchdog=1_500_000)
    rng = random.Random(901)
    for period, phase in ((8.0, 1.0), (9.0, 4.0), (10.0, 7.0), (11.0, 2.0), (8.0, 7.0)):
        scene = Scene(tb, scene_settings(rng), {0: 8.0, 1: period}, rng=rng)
        scene.phases = {0: 0.0, 1: phase}
        for carrier in (0, 1):
            position = 120 + 5 * carrier
            for k in range(3):
                # H = 0 and the smallest preamble start tracking soonest after the region,
                # and both parities of the region's last sample are used
                plan = scene.add(carrier, position + (k % 2), half_window=0, preamble=0,
                                 modulation=k % 3, data_symbols=rng.randrange(150, 400),
                                 timing=rng.uniform(-0.5, 0.5))
                position = scene.next_start(plan, guard_symbols=2, half_window=0)
        await scene.setup()
        tb.start_polling()
        scene.build(cycles_now() + 8)
        await tb.run_plans()
        await tb.finish()
        assert set(results_of(tb)) == {DETECTED}, results_of(tb)
        await tb.stop_polling()
        await tb.reset()


@cocotb.test()
async def overrun_threshold(dut):
    """Output holds whose release falls at every cycle around the ring's overrun threshold."""
    tb = await start(dut, seed=902, watchdog=3_000_000)
    rng = random.Random(902)
    scene = Scene(tb, scene_settings(rng), {0: 8.0}, rng=rng)
    bursts = 40
    plans = []
    position = 150
    for _ in range(bursts):
        plan = scene.add(0, position, half_window=0, preamble=0, modulation=2, data_symbols=420,
                         timing=rng.uniform(-0.5, 0.5), lead=60)
        plans.append(plan)
        position = scene.next_start(plan, guard_symbols=8, half_window=0) + 200
    await scene.setup()
    tb.start_polling()
    cycles = scene.build(cycles_now() + 8)
    pusher = cocotb.start_soon(tb.run_plans())

    # the shortest hold that overruns, to one cycle, then every release around it
    low, high = HOLD_RANGE
    sweep = None
    outcomes = {}
    for plan in plans:
        if sweep is None and high - low > 1:
            hold = (low + high) // 2
        else:
            if sweep is None:
                threshold = high
                sweep = [threshold + offset for offset in range(-HOLD_SWEEP, HOLD_SWEEP + 1)
                         if threshold + offset not in outcomes]
            if not sweep:
                break
            hold = sweep.pop(0)
        begin = int(cycles[0][plan.start + 2 * (plan.preamble_symbols + 40)])
        await tb.until(begin)
        tb.hold_output(True)
        await tb.until(begin + hold)
        tb.hold_output(False)
        # a held burst that survives drains its backlog at the tracker's spare rate
        result = []
        for _ in range(200):
            await tb.cycles(128)
            await tb.pop_statuses()
            result = [regs.unpack_status(words)["result"] for _, words in tb.statuses
                      if regs.unpack_status(words)["tag"] == plan.tag]
            if result:
                break
        assert len(result) == 1, f"burst tag {plan.tag}: statuses {result}"
        result = result[0]
        outcomes[hold] = result
        if sweep is None:
            if result == OVERRUN:
                high = hold
            else:
                low = hold
    await pusher
    await tb.finish()
    dut._log.info("overrun threshold: a hold of %d cycles overruns, one cycle less does not; "
                  "outcomes %s", threshold, sorted(outcomes.items()))
    assert any(r == OVERRUN for r in outcomes.values()) and any(
        r == DETECTED for r in outcomes.values()), f"the sweep missed the threshold: {outcomes}"
    assert all(hold in outcomes for hold in range(threshold - HOLD_SWEEP,
                                                  threshold + HOLD_SWEEP + 1)), (
        f"holds left out of the sweep: {sorted(outcomes)}")


# PYTEST

# Each group also starts the simulator from its own random initial state.
@pytest.mark.parametrize("testcase,seed", [("reset_sweep_a", 1), ("reset_sweep_b", 2),
                                           ("reset_sweep_c", 3), ("reader_at_writer", 1),
                                           ("overrun_threshold", 1)])
def test_dmd_ring(testcase, seed):
    dmd_lib.run("c2", "test_dmd_ring", testcase, seed=seed)
