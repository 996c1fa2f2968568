import cocotb
import numpy as np
import pytest

import dmd_lib
from dmd_lib import (ABORTED, CONFIG_ERROR, DETECTED, LATE, MISSED, OVERRUN, RATE_ERROR_RESULT,
                     DemodTb, Scene, merge_schedule, regs, scene_settings, tm, results_of)


async def start(dut, seed, watchdog=120_000):
    build = cocotb.plusargs.get("build", "c16")
    tb = DemodTb(dut, build, seed=seed, watchdog_cycles=watchdog)
    await tb.reset()
    return tb


def entry_fields(carrier, start, tag, half_window=8, preamble=0, modulation=0,
                 data_symbols=64, llr_scale=16):
    return {"start": start, "carrier": carrier, "half_window": half_window,
            "preamble": preamble, "modulation": modulation, "data_symbols": data_symbols,
            "llr_scale": llr_scale, "tag": tag}



async def irq_level(tb):
    await tb.cycles(2)
    return int(tb.dut.irq_o.value)


@cocotb.test()
async def refused_push(dut):
    """A push to a full queue fails, counts and flags; queued entries abort in push order."""
    tb = await start(dut, seed=201)
    cfg = tb.cfg
    await tb.configure(scene_settings(tb.rng))
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_PUSH_REFUSED)
    carriers = sorted({0, cfg.carriers - 1})
    tag = 0
    for carrier in carriers:
        for k in range(cfg.plan_depth):
            await tb.push_fields(entry_fields(carrier, 10_000 + 1_000 * k, tag), True)
            tag += 1
        low, high = tb.model.plan_level_bounds(carrier, dmd_lib.cycles_now())
        assert low == high == cfg.plan_depth
        level = regs.plan_level(await tb.read(regs.PLAN_LEVEL0), await tb.read(regs.PLAN_LEVEL1),
                                carrier)
        assert level == cfg.plan_depth, f"PLAN_LEVEL of carrier {carrier}: {level}"
        assert await irq_level(tb) == 0, "irq_o high before a refusal"
        await tb.push_fields(entry_fields(carrier, 15_000, tag), False)
        tag += 1
        await tb.read_check(regs.IRQ_STATUS, regs.IRQ_PUSH_REFUSED, "IRQ_STATUS after a refusal")
        assert await irq_level(tb) == 1, "irq_o low with PUSH_REFUSED enabled"
        await tb.write(regs.IRQ_STATUS, regs.IRQ_PUSH_REFUSED)
        await tb.read_check(regs.IRQ_STATUS, 0, "IRQ_STATUS after clearing PUSH_REFUSED")
        assert await irq_level(tb) == 0, "irq_o high after PUSH_REFUSED was cleared"
    await tb.read_check(regs.CNT_REFUSED, len(carriers), "CNT_REFUSED")

    # a push with a partial strobe fails and is neither taken nor refused
    await tb.write(regs.PLAN_PUSH, 0, strb=0x7, expect_error=True)
    await tb.read_check(regs.CNT_REFUSED, len(carriers), "CNT_REFUSED after a bad strobe")

    # carriers past the build's carriers fail at once, from a queue of their own
    if cfg.carriers < regs.MAX_CARRIERS:
        for k in range(cfg.plan_depth + 2):
            await tb.push_fields(entry_fields(cfg.carriers + k % 3, 1_000, 100 + k), True)
            await tb.cycles(2 * tm.HEAD_LATENCY)

    # disabling the carriers aborts every queued entry, in push order
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_STATUS_READY)
    await tb.write(regs.CARRIER_EN, 0)
    await tb.drain(limit=20_000)
    assert await irq_level(tb) == 0, "irq_o high with the status FIFO empty"
    errors = tb.scoreboard()
    for carrier in carriers:
        assert results_of(tb, carrier) == [ABORTED] * cfg.plan_depth, results_of(tb, carrier)
    await tb.check_counters()
    await tb.write(regs.cnt_result(ABORTED), 0)
    await tb.read_check(regs.cnt_result(ABORTED), 0, "CNT_ABORTED after a write")
    await tb.write(regs.CNT_REFUSED, 0)
    await tb.read_check(regs.CNT_REFUSED, 0, "CNT_REFUSED after a write")
    tb.fail_on(errors)


@cocotb.test()
async def config_errors(dut):
    """Every kind of illegal entry, mixed with legal ones, completes in push order."""
    tb = await start(dut, seed=202, watchdog=200_000)
    cfg = tb.cfg
    # preambles 2 and 3 have illegal lengths
    settings = scene_settings(tb.rng, preamble_segments=(4, 8, 1, 9))
    carrier = 0
    period = 8.0
    scene = Scene(tb, settings, {0: period, 1: 16.0} if cfg.carriers > 1 else {0: period})
    illegal = [
        {"half_window": 17}, {"half_window": 31}, {"data_symbols": 31},
        {"data_symbols": 8193}, {"data_symbols": 0}, {"modulation": 3},
        {"preamble": 2}, {"preamble": 3},
    ]
    position = 400
    for k, change in enumerate(illegal):
        legal = scene.add(carrier, position, data_symbols=48 + k, modulation=k % 3,
                          half_window=k % 17)
        bad = scene.add(carrier, legal.start + 1, send=False, deadline=None,
                        push_at=legal.push_at, **{"data_symbols": 32, **change})
        position = scene.next_start(legal)
        del bad
    # a disabled carrier and, on the small build, a carrier past the build's carriers
    disabled = 1 if cfg.carriers > 1 else None
    if disabled is not None:
        scene.add(disabled, 500, send=False, deadline=None)
    if cfg.carriers < regs.MAX_CARRIERS:
        scene.plans.setdefault(cfg.carriers, [])
        scene.plans[cfg.carriers].append(dmd_lib.Plan(carrier=cfg.carriers, start=600, tag=9,
                                                      push_at=0))
    await scene.setup(enable=1)
    tb.start_polling()
    scene.build(dmd_lib.cycles_now() + 16)
    await tb.run_plans()
    await tb.finish()
    codes = results_of(tb, carrier)
    assert codes.count(CONFIG_ERROR) == len(illegal), codes
    if disabled is not None:
        assert results_of(tb, disabled) == [CONFIG_ERROR]


@cocotb.test()
async def late_entries(dut):
    """Entries pushed after their region opened, or long after, complete as LATE."""
    tb = await start(dut, seed=203, watchdog=150_000)
    cfg = tb.cfg
    settings = scene_settings(tb.rng)
    periods = {carrier: 8.0 * min(cfg.carriers, 2) for carrier in range(min(cfg.carriers, 2))}
    scene = Scene(tb, settings, periods)
    scene.phases = {carrier: float(carrier) for carrier in periods}
    for carrier in periods:
        first = scene.add(carrier, 500, data_symbols=100)
        # pushed 10 samples after its region opened
        late = scene.add(carrier, scene.next_start(first), deadline=None)
        late.push_at = late.region[0] + 10
        # a region long gone, then a normal entry after it
        gone = scene.add(carrier, 200, send=False, deadline=None)
        gone.push_at = late.push_at + 4
        after = scene.add(carrier, scene.next_start(late) + 200, data_symbols=80)
        after.push_at = max(after.push_at, gone.push_at + 4)
    await scene.setup()
    tb.start_polling()
    scene.build(dmd_lib.cycles_now() + 16)
    await tb.run_plans()
    await tb.finish()
    for carrier in periods:
        codes = results_of(tb, carrier)
        assert codes[1:3] == [LATE, LATE], codes


@cocotb.test()
async def missed(dut):
    """Windows with noise only complete as MISSED with the highest metric."""
    tb = await start(dut, seed=204, watchdog=120_000)
    cfg = tb.cfg
    settings = scene_settings(tb.rng)
    periods = {carrier: 8.0 * min(cfg.carriers, 4) for carrier in range(min(cfg.carriers, 4))}
    scene = Scene(tb, settings, periods)
    scene.phases = {carrier: float(carrier) for carrier in periods}
    for carrier in periods:
        plan = scene.add(carrier, 300, send=False, half_window=16, preamble=3)
        plan = scene.add(carrier, scene.next_start(plan), data_symbols=64)
        plan = scene.add(carrier, scene.next_start(plan), send=False, half_window=0)
        scene.add(carrier, scene.next_start(plan), data_symbols=40, modulation=2)
    await scene.setup()
    tb.start_polling()
    scene.build(dmd_lib.cycles_now() + 16)
    await tb.run_plans()
    await tb.finish()
    for carrier in periods:
        codes = results_of(tb, carrier)
        assert codes[0] == MISSED and codes[2] == MISSED, codes


@cocotb.test()
async def overrun(dut):
    """Output held back past the ring: bursts end as OVERRUN, closed when they had beats."""
    tb = await start(dut, seed=205, watchdog=200_000)
    cfg = tb.cfg
    settings = scene_settings(tb.rng)
    periods = {0: 8.0}
    if cfg.carriers > 1:
        periods[1] = 16.0
    scene = Scene(tb, settings, periods)
    scene.phases = {0: 0.0, 1: 3.0}
    # carrier 0: a long burst, held back in its middle, and a burst after it
    long_burst = scene.add(0, 400, data_symbols=3000, modulation=0)
    hold_from = long_burst.start + 2 * (long_burst.preamble_symbols + 200)
    hold_samples = 2400
    scene.add(0, scene.next_start(long_burst), data_symbols=64, modulation=1)
    if 1 in periods:
        # carrier 1: a burst that starts inside the hold, so none of its beats can enter
        inside = scene.add(1, (hold_from + 100) // 2, data_symbols=600, modulation=2)
        scene.add(1, scene.next_start(inside), data_symbols=50)
    await scene.setup()
    tb.start_polling()
    cycles = scene.build(dmd_lib.cycles_now() + 16)
    pusher = cocotb.start_soon(tb.run_plans())
    await tb.until(int(cycles[0][hold_from]))
    assert tb.beats, "no beat left before the hold"
    tb.hold_output(True)
    await tb.until(int(cycles[0][hold_from + hold_samples]))
    tb.hold_output(False)
    await pusher
    await tb.finish()
    codes = results_of(tb, 0)
    assert codes == [OVERRUN, DETECTED], codes
    if 1 in periods:
        assert results_of(tb, 1)[0] == OVERRUN, results_of(tb, 1)


@cocotb.test()
async def rate_error(dut):
    """Two samples of a carrier 7 cycles apart end its bursts; other carriers go on."""
    tb = await start(dut, seed=206, watchdog=150_000)
    cfg = tb.cfg
    settings = scene_settings(tb.rng)
    periods = {0: 8.0}
    if cfg.carriers > 1:
        periods[1] = 16.0
    scene = Scene(tb, settings, periods)
    scene.phases = {0: 0.0, 1: 4.0}
    first = scene.add(0, 400, data_symbols=600, modulation=1)
    second = scene.add(0, scene.next_start(first), data_symbols=64, push_at=0)
    scene.add(0, scene.next_start(second), data_symbols=64, push_at=0)
    if 1 in periods:
        plan = scene.add(1, 200, data_symbols=300, modulation=2)
        scene.add(1, scene.next_start(plan), data_symbols=200)
    await scene.setup()
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_RATE_ERROR)
    tb.start_polling()
    cycles = scene.build(dmd_lib.cycles_now() + 16)
    # a sample of carrier 0 7 cycles after the previous one, inside its first burst's data
    bad = first.start + 2 * (first.preamble_symbols + 300)
    moved = int(cycles[0][bad - 1]) + 7
    tb.move_sample(int(cycles[0][bad]), moved)
    pusher = cocotb.start_soon(tb.run_plans())
    await tb.until(moved + 64)
    await tb.read_check(regs.RATE_ERROR, tb.model.rate_error_bits(dmd_lib.cycles_now()),
                        "RATE_ERROR after the close samples")
    assert await irq_level(tb) == 1, "irq_o low with RATE_ERROR enabled"
    flags = await tb.read(regs.IRQ_STATUS)
    assert flags & regs.IRQ_RATE_ERROR, f"IRQ_STATUS {flags:#x} without RATE_ERROR"
    # a disable while the bit is set changes no result
    await tb.write(regs.CARRIER_EN, cfg.carrier_mask & ~1)
    await pusher
    await tb.finish()
    assert results_of(tb, 0) == [RATE_ERROR_RESULT] * 3, results_of(tb, 0)
    if 1 in periods:
        assert results_of(tb, 1) == [DETECTED, DETECTED], results_of(tb, 1)
    # the bit is sticky until written with one
    assert tb.model.rate_error_bits(dmd_lib.cycles_now()) == 1
    await tb.read_check(regs.RATE_ERROR, 1, "RATE_ERROR before clearing")
    await tb.write(regs.RATE_ERROR, 1)
    await tb.read_check(regs.RATE_ERROR, tb.model.rate_error_bits(dmd_lib.cycles_now()),
                        "RATE_ERROR after clearing")


@cocotb.test()
async def carrier_disable(dut):
    """A carrier disabled in mid-burst aborts its burst and queue; it works again once enabled."""
    tb = await start(dut, seed=207, watchdog=200_000)
    cfg = tb.cfg
    settings = scene_settings(tb.rng)
    periods = {0: 8.0}
    if cfg.carriers > 1:
        periods[1] = 16.0
    scene = Scene(tb, settings, periods)
    scene.phases = {0: 0.0, 1: 4.0}
    first = scene.add(0, 400, data_symbols=800, modulation=2)
    queued = [scene.add(0, scene.next_start(first), data_symbols=64, push_at=0)]
    queued.append(scene.add(0, scene.next_start(queued[0]), data_symbols=64, push_at=0))
    again = scene.add(0, scene.next_start(queued[1]) + 1500, data_symbols=100, modulation=1,
                      lead=64)
    if 1 in periods:
        plan = scene.add(1, 300, data_symbols=500)
        scene.add(1, scene.next_start(plan), data_symbols=300, modulation=1)
    await scene.setup()
    tb.start_polling()
    cycles = scene.build(dmd_lib.cycles_now() + 16)
    pusher = cocotb.start_soon(tb.run_plans())
    middle = first.start + 2 * (first.preamble_symbols + 400)
    await tb.until(int(cycles[0][middle]))
    assert any(beat.tid == 0 for _, beat in tb.beats), "carrier 0 has no beat before the disable"
    await tb.write(regs.CARRIER_EN, cfg.carrier_mask & ~1)
    # a push after the disable is illegal
    late_push = entry_fields(0, again.start - 900, 77)
    await tb.push_fields(late_push, True)
    await tb.cycles(200)
    await tb.write(regs.CARRIER_EN, cfg.carrier_mask)
    await pusher
    await tb.finish()
    codes = results_of(tb, 0)
    assert codes == [ABORTED, ABORTED, ABORTED, CONFIG_ERROR, DETECTED], codes


@cocotb.test()
async def superframe(dut):
    """Markers latch SF_COUNT and SF_FLAGS in mid-burst and change nothing else."""
    tb = await start(dut, seed=208, watchdog=150_000)
    cfg = tb.cfg
    settings = scene_settings(tb.rng)
    carriers = list(range(min(cfg.carriers, 4)))
    scene = Scene(tb, settings, {carrier: 8.0 * len(carriers) for carrier in carriers})
    scene.phases = {carrier: float(carrier) for carrier in carriers}
    for carrier in carriers:
        plan = scene.add(carrier, 300 + 11 * carrier, data_symbols=200, modulation=carrier % 3)
        # one marker in the window, one in the data
        scene.marker(carrier, plan.start + dmd_lib.dsp.MF_DELAY - 3)
        scene.marker(carrier, plan.start + 2 * plan.preamble_symbols + 100 + carrier)
        scene.add(carrier, scene.next_start(plan), data_symbols=64)
    await scene.setup()
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_SUPERFRAME)
    tb.start_polling()
    cycles = scene.build(dmd_lib.cycles_now() + 16)
    if cfg.carriers < regs.MAX_CARRIERS:
        # a marker of a carrier past the build's carriers is discarded with its sample
        tb.inject(int(cycles[0][20]) + 5, cfg.carriers, 5, 5, marker=True)
    pusher = cocotb.start_soon(tb.run_plans())
    first_marker = min(int(cycles[c][scene.markers[c][0]]) for c in carriers)
    await tb.until(first_marker - 4)
    await tb.read_check(regs.SF_FLAGS, 0, "SF_FLAGS before the first marker")
    await pusher
    await tb.until(scene.end_cycle() + 32)
    mask = (1 << len(carriers)) - 1
    await tb.read_check(regs.SF_FLAGS, mask, "SF_FLAGS after the markers")
    assert await irq_level(tb) == 1, "irq_o low with SUPERFRAME enabled"
    for carrier in carriers:
        await tb.read_check(regs.SF_COUNT + 4 * carrier, scene.markers[carrier][-1],
                            f"SF_COUNT {carrier}")
    await tb.write(regs.SF_FLAGS, mask)
    await tb.write(regs.IRQ_STATUS, regs.IRQ_SUPERFRAME)
    await tb.read_check(regs.SF_FLAGS, 0, "SF_FLAGS after clearing")
    await tb.finish()
    assert all(code == DETECTED for code in results_of(tb)), results_of(tb)


@cocotb.test()
async def status_full(dut):
    """A full status FIFO holds the next TLAST beat and status until software pops one."""
    tb = await start(dut, seed=209, watchdog=200_000)
    cfg = tb.cfg
    settings = scene_settings(tb.rng)
    carriers = [0, 1] if cfg.carriers > 1 else [0]
    scene = Scene(tb, settings, {carrier: 16.0 for carrier in carriers})
    scene.phases = {carrier: 8.0 * carrier for carrier in carriers}
    found = [scene.add(carriers[0], 600, data_symbols=100)]
    found.append(scene.add(carriers[-1], 700 if len(carriers) > 1 else
                           scene.next_start(found[0]), data_symbols=120, modulation=1))
    await scene.setup()
    cycles = scene.build(dmd_lib.cycles_now() + 16)

    # the block's own statuses (LATE here) fill all entries but one
    own = cfg.status_depth - 1
    tag = 128
    for k in range(own):
        carrier = carriers[k % len(carriers)]
        while True:
            now = dmd_lib.cycles_now()
            count = tb.model.counter_at(carrier, now)
            done = tb.model.surely_done(now)
            waiting = [entry for entry in tb.model.taken(carrier)
                       if entry.index >= tb.model.popped[carrier] and id(entry) not in done]
            if len(waiting) < cfg.plan_depth:
                break
            await tb.cycles(16)
        await tb.push_fields(entry_fields(carrier, count - 700, tag), True)
        tag += 1
    await tb.cycles(64)
    fields = await tb.state()
    assert fields["status_level"] == own, f"status FIFO level {fields['status_level']}"

    # the first burst's TLAST takes the last entry, and a LATE entry behind it waits
    await tb.run_plans()
    await tb.push_fields(entry_fields(carriers[0], 100, tag), True)
    end = max(int(cycles[plan.carrier][scene.burst_end(plan)]) for plan in found) + 2_000
    await tb.until(end)
    fields = await tb.state()
    assert fields["status_level"] == cfg.status_depth, f"status FIFO level {fields}"
    tlasts = [beat for _, beat in tb.beats if beat.last]
    assert len(tlasts) == 1, f"{len(tlasts)} TLAST beats with the status FIFO full"
    held = [beat for _, beat in tb.beats if beat.tid == found[1].carrier
            and beat.user & 0xFF == found[1].tag]
    assert held, "the second burst sent no beat before its TLAST"

    # one pop lets the held TLAST beat and its status through
    await tb.pop_statuses(limit=1)
    await tb.cycles(200)
    tlasts = [beat for _, beat in tb.beats if beat.last]
    assert len(tlasts) == 2, "TLAST beat still held after a pop"
    fields = await tb.state()
    assert fields["status_level"] == cfg.status_depth, f"status FIFO level {fields}"
    tb.start_polling()
    await tb.finish()


# PYTEST

@cocotb.test()
async def disable_queued(dut):
    """A carrier disabled while its acquisition request waits behind others' searches."""
    tb = await start(dut, seed=210, watchdog=200_000)
    cfg = tb.cfg
    if cfg.carriers < 2:
        return
    # Carrier 1's region ends last. With three carriers its request waits in the queue behind
    # carrier 2's staged request while carrier 0's region is searched; with two it waits staged.
    order = [0, 2, 1] if cfg.carriers >= 3 else [0, 1]
    periods = {carrier: 8.0 for carrier in order}
    phases = {carrier: float(2 * carrier) for carrier in order}
    settings = scene_settings(tb.rng, preamble_segments=(8, 8, 8, 8))
    first_cycle = dmd_lib.cycles_now() + 1_500  # after the configuration writes
    lengths = {carrier: 6_000 for carrier in periods}
    cycles = merge_schedule({c: (periods[c], phases[c], lengths[c]) for c in periods},
                            first_cycle)
    scene = Scene(tb, settings, periods)
    scene.phases = phases
    target = first_cycle + 8_000
    region_tail = dmd_lib.dsp.MF_DELAY + 2 * 16 + 2 * 64 + 3
    plans = {}
    for rank, carrier in enumerate(order):
        index = int(np.searchsorted(cycles[carrier], target + 16 * rank))
        plans[carrier] = scene.add(carrier, index - region_tail, half_window=16,
                                   data_symbols=200, timing=tb.rng.uniform(-4, 4))
    # a later burst of carrier 1, pushed once the carrier is enabled again
    again = scene.add(1, scene.next_start(plans[1]) + 1_200, data_symbols=100, lead=200)
    await scene.setup()
    tb.start_polling()
    scene.build(first_cycle, lengths=lengths)
    pusher = cocotb.start_soon(tb.run_plans())
    region_end = plans[1].start + region_tail
    await tb.until(int(cycles[1][region_end]) + 24)
    await tb.write(regs.CARRIER_EN, cfg.carrier_mask & ~2)
    await tb.cycles(600)
    await tb.write(regs.CARRIER_EN, cfg.carrier_mask)
    await pusher
    await tb.finish()
    for carrier in order:
        expected = [ABORTED, DETECTED] if carrier == 1 else [DETECTED]
        assert results_of(tb, carrier) == expected, (carrier, results_of(tb, carrier))
    assert again.start > plans[1].start

CASES = ["refused_push", "config_errors", "late_entries", "missed", "overrun", "rate_error",
         "carrier_disable", "disable_queued", "superframe", "status_full"]


@pytest.mark.parametrize("build", ["c16", "c2"])
@pytest.mark.parametrize("testcase", CASES)
def test_dmd_errors(build, testcase):
    dmd_lib.run(build, "test_dmd_errors", testcase)
