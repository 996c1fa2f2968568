import cocotb
import pytest

import dmd_lib
from dmd_lib import DemodTb, Scene, random_rates, scene_settings

# Preamble lengths of the two settings cover every segment count from 2 to 8.
PREAMBLE_SETS = ((2, 3, 5, 8), (4, 6, 7, 8))


def random_burst_fields(rng, long_data=False):
    data = rng.choice((32, 33, 47, 64, 100, 128, 200, 255, 256, 400, 511))
    if long_data:
        data = rng.choice((1024, 2047, 8192))
    half_window = rng.choice((0, 1, 4, 8, 15, 16, rng.randint(0, 16)))
    edge = rng.random() < 0.3
    timing = None
    if edge and half_window > 0:
        timing = rng.choice((-1, 1)) * (2 * half_window - 1 + rng.uniform(-0.4, 0.4))
    return {
        "half_window": half_window,
        "preamble": rng.randrange(4),
        "modulation": rng.randrange(3),
        "data_symbols": data,
        "llr_scale": rng.choice((0, 1, 16, 24, 64, 200, 255, rng.randrange(256))),
        "freq": rng.choice((-0.02, 0.02, rng.uniform(-0.02, 0.02))),
        "ppm": rng.choice((-100.0, 100.0, rng.uniform(-100, 100))),
        "timing": timing,
    }


def random_scene(tb, rng, carriers, cycles, preambles, long_bursts=0, aggregate=1.0):
    """Bursts back to back with random gaps on a random set of carriers at random rates."""
    settings = scene_settings(rng, preamble_segments=preambles)
    active = sorted(rng.sample(range(tb.cfg.carriers), carriers))
    rates = random_rates(rng, carriers, aggregate)
    periods = {carrier: rates[k] for k, carrier in enumerate(active)}
    scene = Scene(tb, settings, periods, rng=rng)
    scene.phases = {carrier: rng.uniform(0, periods[carrier]) for carrier in active}
    longs = set(rng.sample(active, min(long_bursts, len(active))))
    for carrier in active:
        budget = int(cycles / periods[carrier])
        previous = None
        while True:
            fields = random_burst_fields(rng, long_data=(carrier in longs and previous is None))
            timing = fields.pop("timing")
            freq = fields.pop("freq")
            ppm = fields.pop("ppm")
            if previous is None:
                start = 150 + rng.randrange(200) + 2 * fields["half_window"]
            else:
                start = scene.next_start(previous, half_window=fields["half_window"]) + \
                    rng.choice((0, 0, 8, 40, 200))
            plan = scene.add(carrier, start, timing=timing, freq=freq, ppm=ppm, **fields)
            if scene.burst_end(plan) > budget:
                scene.plans[carrier].pop()
                break
            previous = plan
    return scene


async def run_random(dut, seed, carriers, cycles, preambles, busy=0.0, long_bursts=0):
    build = cocotb.plusargs.get("build", "c16")
    tb = DemodTb(dut, build, seed=seed, watchdog_cycles=int(cycles * 2.5) + 60_000)
    await tb.reset()
    carriers = min(carriers, tb.cfg.carriers)
    scene = random_scene(tb, tb.rng, carriers, cycles, preambles, long_bursts)
    await scene.setup()
    tb.set_backpressure(busy)
    tb.start_polling()
    scene.build(dmd_lib.cycles_now() + 16)
    await tb.run_plans()
    board = await tb.finish()
    results = board.results()
    tb.log.info("random plans, seed %d, %d carriers: %s", seed, carriers, results)
    # the plan keeps every outcome clear of the design's latencies, so each has one prediction
    unclear = [entry.describe() for entry in tb.model.entries
               if entry.accepted and len(entry.outcomes) != 1]
    assert not unclear, f"entries with more than one predicted outcome: {unclear[:4]}"
    return tb, board


@cocotb.test()
async def random_all(dut):
    """Every carrier of the build, random rates up to the aggregate limit."""
    await run_random(dut, seed=101, carriers=16, cycles=60_000, preambles=PREAMBLE_SETS[0])


@cocotb.test()
async def random_some(dut):
    """A random subset of carriers, the other preamble lengths."""
    seed = 102
    carriers = 1 + dmd_lib.random.Random(seed).randrange(16)
    await run_random(dut, seed=seed, carriers=carriers, cycles=60_000,
                     preambles=PREAMBLE_SETS[1])


@cocotb.test()
async def random_backpressure(dut):
    """Random plans with the output held back in half of the cycles."""
    await run_random(dut, seed=103, carriers=16, cycles=50_000, preambles=PREAMBLE_SETS[0],
                     busy=0.5)


@cocotb.test()
async def random_long(dut):
    """A burst of 8,192 data symbols on a carrier at the fastest rate, among shorter ones."""
    await run_random(dut, seed=104, carriers=1, cycles=140_000, preambles=PREAMBLE_SETS[1],
                     long_bursts=1)


# PYTEST

@pytest.mark.parametrize("testcase", ["random_all", "random_some", "random_backpressure"])
def test_dmd_plans_full(testcase):
    dmd_lib.run("c16", "test_dmd_plans", testcase)


@pytest.mark.parametrize("testcase", ["random_all", "random_backpressure", "random_long"])
def test_dmd_plans_small(testcase):
    dmd_lib.run("c2", "test_dmd_plans", testcase)


# The one-carrier build has its own arbitration branches.
@pytest.mark.parametrize("testcase", ["random_all", "random_backpressure"])
def test_dmd_plans_single(testcase):
    dmd_lib.run("c1", "test_dmd_plans", testcase)
