import cocotb
import numpy as np
import pytest

import dmd_lib
from dmd_lib import (ABORTED, DETECTED, LATE, OVERRUN, RATE_ERROR_RESULT, DemodTb, Scene,
                     merge_schedule, noise_floor_run, regs, scene_settings, results_of)


async def start(dut, seed, watchdog):
    build = cocotb.plusargs.get("build", "c16")
    tb = DemodTb(dut, build, seed=seed, watchdog_cycles=watchdog)
    await tb.reset()
    return tb



# D1: superframe starts, windows across them, late entries and the counter's wrap

@cocotb.test()
async def d1_superframes(dut):
    """Entries around superframe markers, one window across a marker and a late entry."""
    tb = await start(dut, seed=501, watchdog=200_000)
    carriers = list(range(min(tb.cfg.carriers, 2)))
    frame = 1_200  # samples of a superframe
    scene = Scene(tb, scene_settings(tb.rng), {carrier: 8.0 for carrier in carriers})
    scene.phases = {carrier: 4.0 * carrier for carrier in carriers}
    for carrier in carriers:
        for n in range(1, 4):
            scene.marker(carrier, n * frame + 3 * carrier)
        # last slot of superframe 1 and slot 0 of superframe 2, whose window opens soon after
        # the marker
        last_slot = scene.add(carrier, frame - 560, data_symbols=200, modulation=carrier)
        first_slot = scene.add(carrier, frame + 2 * 8 + 30, data_symbols=100)
        # a window of +-16 symbols across the next marker
        across = scene.add(carrier, 2 * frame + 3 * carrier - 12, half_window=16,
                           data_symbols=150, modulation=2, timing=-20.0)
        assert across.region[0] < 2 * frame + 3 * carrier < across.region[1]
        # pushed after its window opened
        late = scene.add(carrier, scene.next_start(across), deadline=None)
        late.push_at = late.region[0] + 6
        scene.add(carrier, 3 * frame + 100, data_symbols=64)
        del last_slot, first_slot
    await scene.setup()
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_SUPERFRAME)
    tb.start_polling()
    cycles = scene.build(dmd_lib.cycles_now() + 16)
    pusher = cocotb.start_soon(tb.run_plans())
    # software reads the latched index after each marker
    for n in range(1, 4):
        await tb.until(max(int(cycles[c][n * frame + 3 * c]) for c in carriers) + 48)
        for carrier in carriers:
            await tb.read_check(regs.SF_COUNT + 4 * carrier, n * frame + 3 * carrier,
                                f"SF_COUNT {carrier} after marker {n}")
        await tb.read_check(regs.SF_FLAGS, (1 << len(carriers)) - 1, "SF_FLAGS")
        await tb.write(regs.SF_FLAGS, 0xFFFF)
    await pusher
    await tb.finish()
    for carrier in carriers:
        codes = results_of(tb, carrier)
        assert codes == [DETECTED, DETECTED, DETECTED, LATE, DETECTED], codes


@cocotb.test()
async def d1_counter_wrap(dut):
    """Entries across the wrap of a 16-bit counter, with a marker after it."""
    tb = await start(dut, seed=502, watchdog=900_000)
    assert tb.cfg.counter_width == 16, "the wrap test runs on the small build"
    wrap = 1 << 16
    scene = Scene(tb, scene_settings(tb.rng), {0: 8.0})
    scene.marker(0, 3_000)
    scene.marker(0, wrap + 700)
    # the window straddles the wrap, then an entry after it, then a late one; software pushes
    # each entry less than half the counter's range ahead of its start
    across = scene.add(0, wrap - 20, data_symbols=120, lead=2_000)
    after = scene.add(0, scene.next_start(across), data_symbols=64, modulation=1, lead=2_000)
    late = scene.add(0, scene.next_start(after), deadline=None)
    late.push_at = late.region[0] + 30
    scene.add(0, scene.next_start(late), data_symbols=40, modulation=2, lead=2_000)
    await scene.setup()
    tb.start_polling(interval=512)
    scene.build(dmd_lib.cycles_now() + 16)
    for plan in scene.plans[0]:
        plan.start &= wrap - 1  # software writes the counter's own width
    await tb.run_plans(interval=64)
    await tb.finish()
    assert results_of(tb, 0) == [DETECTED, DETECTED, LATE, DETECTED], results_of(tb, 0)


# D2: bursts that end in the reverse of their push order

@cocotb.test()
async def d2_end_order(dut):
    """Aligned bursts whose ends reverse their push order: statuses follow the TLAST beats."""
    tb = await start(dut, seed=503, watchdog=150_000)
    carriers = list(range(min(tb.cfg.carriers, 4)))
    period = 8.0 * len(carriers)
    scene = Scene(tb, scene_settings(tb.rng), {carrier: period for carrier in carriers})
    scene.phases = {carrier: float(carrier) for carrier in carriers}
    for round_ in range(2):
        for carrier in carriers:
            scene.add(carrier, 400 + 1_400 * round_, data_symbols=400 - 90 * carrier,
                      modulation=(carrier + round_) % 3, timing=0.3,
                      push_at=max(0, 300 + 1_400 * round_ - 100))
    await scene.setup()
    tb.start_polling()
    scene.build(dmd_lib.cycles_now() + 16)
    await tb.run_plans()
    board = await tb.finish()
    tlast_carriers = [beat.tid for _, beat in tb.beats if beat.last]
    expected = list(reversed(carriers)) * 2
    assert tlast_carriers == expected, f"TLAST order {tlast_carriers}, expected {expected}"
    status_carriers = [regs.unpack_status(words)["carrier"] for _, words in tb.statuses]
    assert status_carriers == expected, f"status order {status_carriers}"
    assert board.results() == {"DETECTED": 2 * len(carriers)}


# D3: the fast carrier's request last behind every other carrier's

@cocotb.test()
async def d3_rate_mix(dut):
    """One carrier at 8 Msample/s behind the others at 3.6, largest preamble and window."""
    tb = await start(dut, seed=504, watchdog=250_000)
    carriers = tb.cfg.carriers
    slow = 64.0 / 3.6
    periods = {0: 8.0, **{carrier: slow for carrier in range(1, carriers)}}
    phases = {carrier: float(carrier) for carrier in range(carriers)}
    settings = scene_settings(tb.rng, preamble_segments=(8, 8, 8, 8))
    first_cycle = dmd_lib.cycles_now() + 1_500  # after the configuration writes
    lengths = {carrier: int(60_000 / period) for carrier, period in periods.items()}
    cycles = merge_schedule({c: (periods[c], phases[c], lengths[c]) for c in periods},
                            first_cycle)
    scene = Scene(tb, settings, periods)
    scene.phases = phases
    for round_ in range(2):
        # every region ends near one cycle, the fast carrier's a little later
        target = first_cycle + 8_000 + 24_000 * round_
        for carrier in range(carriers):
            delay = 48 if carrier == 0 else 0
            index = int(np.searchsorted(cycles[carrier], target + delay))
            planned = index - (dmd_lib.dsp.MF_DELAY + 2 * 16 + 2 * 64 + 3)
            scene.add(carrier, planned, half_window=16, preamble=round_ % 4, data_symbols=200,
                      modulation=carrier % 3, timing=tb.rng.uniform(-30, 30))
    await scene.setup()
    tb.start_polling()
    scene.build(first_cycle, lengths=lengths)
    await tb.run_plans()
    board = await tb.finish()
    results = board.results()
    tb.record(f"d3_rate_mix_{tb.cfg.carriers}", {"results": results})
    assert results == {"DETECTED": 2 * carriers}, f"results {results}"


# D4: the noise floor estimate and its override

@cocotb.test()
async def d4_noise_floor(dut):
    """The averaged floor leaves burst extents out, holds on a write and resumes after."""
    tb = await start(dut, seed=505, watchdog=200_000)
    settings = scene_settings(tb.rng)
    carriers = list(range(min(tb.cfg.carriers, 2)))
    scene = Scene(tb, settings, {carrier: 8.0 for carrier in carriers})
    scene.phases = {carrier: 4.0 * carrier for carrier in carriers}
    plans = {carrier: scene.add(carrier, 2_000 + 50 * carrier, data_symbols=300,
                                modulation=carrier) for carrier in carriers}
    await scene.setup(hold_floors=False)
    tb.start_polling()
    cycles = scene.build(dmd_lib.cycles_now() + 16, lengths={c: 4_800 for c in carriers})
    pusher = cocotb.start_soon(tb.run_plans())

    def candidates(carrier, cycle, floor=0, first=0, outside=None):
        """Floors the register may read at the cycle: the last few samples may be in flight."""
        filtered = tb.model.filtered(carrier, tb.model.settings())
        mask = np.ones(len(filtered), dtype=bool) if outside is None else outside
        mask[:first] = False
        trace = noise_floor_run(filtered, mask, settings.noise_shift, floor=floor, trace=True)
        newest = tb.model.counter_at(carrier, cycle) - 1
        oldest = tb.model.counter_at(carrier, cycle - 40) - 1
        values = {int(trace[n]) for n in range(max(oldest, 0), newest + 1)}
        if oldest < first:
            values.add(int(floor))
        return values

    async def check_floor(carrier, **kwargs):
        record = await tb.apb.access(False, regs.NOISE_FLOOR + 4 * carrier)
        allowed = candidates(carrier, record.cycle, **kwargs)
        assert record.rdata in allowed, (
            f"NOISE_FLOOR {carrier} reads {record.rdata}, model allows {sorted(allowed)}")
        return record.rdata

    # noise only
    await tb.until(int(cycles[carriers[-1]][1_000]))
    for carrier in carriers:
        await check_floor(carrier)
    # inside the extent of a pending entry the floor stands still
    for carrier in carriers:
        plan = plans[carrier]
        await tb.until(int(cycles[carrier][plan.start + 300]))
        outside = np.ones(plan.start + 1_000, dtype=bool)
        outside[plan.region[0]:plan.extent_end + 1] = False
        await check_floor(carrier, outside=outside)
    await pusher

    # an override loads and holds the floor
    await tb.until(int(cycles[carriers[-1]][3_400]))
    for carrier in carriers:
        value = 5_000 + 1_000 * carrier
        await tb.write(regs.NOISE_FLOOR + 4 * carrier, value)
        await tb.read_check(regs.NOISE_FLOOR + 4 * carrier, value, f"NOISE_FLOOR {carrier}")
    await tb.read_check(regs.NOISE_HOLD, (1 << len(carriers)) - 1, "NOISE_HOLD")
    await tb.cycles(1_500)
    for carrier in carriers:
        await tb.read_check(regs.NOISE_FLOOR + 4 * carrier, 5_000 + 1_000 * carrier,
                            f"held NOISE_FLOOR {carrier}")

    # averaging resumes from the loaded value once the hold is cleared
    record = await tb.write(regs.NOISE_HOLD, 0)
    await tb.cycles(1_500)
    for carrier in carriers:
        first_options = range(tb.model.counter_at(carrier, record.cycle - 8),
                              tb.model.counter_at(carrier, record.cycle + 8) + 1)
        reply = await tb.apb.access(False, regs.NOISE_FLOOR + 4 * carrier)
        allowed = set()
        for first in first_options:
            allowed |= candidates(carrier, reply.cycle, floor=5_000 + 1_000 * carrier,
                                  first=first)
        assert reply.rdata in allowed, (
            f"NOISE_FLOOR {carrier} after the hold reads {reply.rdata}, model allows "
            f"{sorted(allowed)[:8]}")
    await tb.finish()


# D6: every started burst that ends early gets exactly one closing TLAST

@cocotb.test()
async def d6_early_ends(dut):
    """Abort, RATE_ERROR and OVERRUN in mid-burst, each closed by one TLAST beat."""
    tb = await start(dut, seed=506, watchdog=300_000)
    cfg = tb.cfg
    settings = scene_settings(tb.rng)
    carriers = [0, 1] if cfg.carriers > 1 else [0]
    scene = Scene(tb, settings, {0: 8.0, 1: 16.0} if len(carriers) > 1 else {0: 8.0})
    scene.phases = {0: 0.0, 1: 4.0}
    aborted = scene.add(0, 300, data_symbols=500, modulation=1)
    overrun = scene.add(0, scene.next_start(aborted) + 300, data_symbols=1_600, lead=64)
    if len(carriers) > 1:
        rated = scene.add(1, 500, data_symbols=500, modulation=2)
    await scene.setup()
    tb.start_polling()
    cycles = scene.build(dmd_lib.cycles_now() + 16)
    if len(carriers) > 1:
        bad = rated.start + 2 * (rated.preamble_symbols + 250)
        # 7 cycles after the carrier's previous sample
        tb.move_sample(int(cycles[1][bad]), int(cycles[1][bad - 1]) + 7)
    pusher = cocotb.start_soon(tb.run_plans())

    await tb.until(int(cycles[0][aborted.start + 2 * (aborted.preamble_symbols + 300)]))
    await tb.write(regs.CARRIER_EN, cfg.carrier_mask & ~1)
    await tb.cycles(100)
    await tb.write(regs.CARRIER_EN, cfg.carrier_mask)

    hold_from = overrun.start + 2 * (overrun.preamble_symbols + 300)
    await tb.until(int(cycles[0][hold_from]))
    tb.hold_output(True)
    await tb.until(int(cycles[0][hold_from + 1_300]))
    tb.hold_output(False)
    await pusher
    await tb.finish()
    assert results_of(tb, 0) == [ABORTED, OVERRUN], results_of(tb, 0)
    if len(carriers) > 1:
        assert results_of(tb, 1) == [RATE_ERROR_RESULT], results_of(tb, 1)
    for carrier in carriers:
        starts = sum(1 for _, beat in tb.beats if beat.tid == carrier and beat.user & 0x100)
        lasts = sum(1 for _, beat in tb.beats if beat.tid == carrier and beat.last)
        assert starts == lasts > 0, f"carrier {carrier}: {starts} bursts, {lasts} TLAST beats"


# D7: the shortest bursts at the largest preamble and window, back to back at full load

@cocotb.test()
async def d7_shortest_bursts(dut):
    """Bursts of 64 preamble and 32 data symbols with +-16 windows on every carrier."""
    tb = await start(dut, seed=507, watchdog=250_000)
    carriers = tb.cfg.carriers
    period = max(8.0, float(carriers))
    scene = Scene(tb, scene_settings(tb.rng, preamble_segments=(8, 8, 8, 8)),
                  {carrier: period for carrier in range(carriers)})
    scene.phases = {carrier: float(carrier) for carrier in range(carriers)}
    for carrier in range(carriers):
        plan = scene.add(carrier, 300, half_window=16, preamble=carrier % 4, data_symbols=32,
                         modulation=carrier % 3, timing=tb.rng.uniform(-4, 4))
        for _ in range(7):
            plan = scene.add(carrier, scene.next_start(plan, guard_symbols=4, half_window=16),
                             half_window=16, preamble=carrier % 4, data_symbols=32,
                             modulation=tb.rng.randrange(3), timing=tb.rng.uniform(-4, 4))
    await scene.setup()
    tb.start_polling()
    scene.build(dmd_lib.cycles_now() + 16)
    await tb.run_plans()
    board = await tb.finish()
    results = board.results()
    tb.record(f"d7_shortest_{carriers}", {"results": results,
                                          "max_latency": max(v for _, v in board.latencies())})
    assert results == {"DETECTED": 8 * carriers}, f"results {results}"


# PYTEST

@pytest.mark.parametrize("build", ["c16", "c2"])
@pytest.mark.parametrize("testcase", ["d1_superframes", "d2_end_order", "d3_rate_mix",
                                      "d4_noise_floor", "d6_early_ends", "d7_shortest_bursts"])
def test_dmd_review(build, testcase):
    dmd_lib.run(build, "test_dmd_review", testcase)


def test_dmd_review_wrap():
    dmd_lib.run("c2", "test_dmd_review", "d1_counter_wrap")
