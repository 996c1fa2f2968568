import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

import dmd_lib
from dmd_lib import (ABORTED, CONFIG_ERROR, DETECTED, LATE, MISSED, RATE_ERROR_RESULT, DemodTb,
                     ReadyControl, Scene, access_at, cycles_now, model_push, regs,
                     scene_settings, results_of)
from gr_dmd_model import noise_floor_update

SHORT = {"half_window": 2, "preamble": 0, "data_symbols": 32, "esn0_db": 20.0}
LEAD = 6  # cycles from now to the first edge a timed access and a timed beat can both meet
POST_READS = range(1, 8)
STATUS_POST = 3  # cycles from a TLAST beat to the post of its status


async def start(dut, seed, watchdog=200_000):
    tb = DemodTb(dut, "c2", seed=seed, watchdog_cycles=watchdog)
    await tb.reset()
    return tb


def settings_of(tb):
    return scene_settings(tb.rng, preamble_segments=(2, 4, 6, 8))


def entry_fields(carrier, start, tag, half_window=2, preamble=0, modulation=0, data_symbols=32,
                 llr_scale=16):
    return {"start": start, "carrier": carrier, "half_window": half_window,
            "preamble": preamble, "modulation": modulation, "data_symbols": data_symbols,
            "llr_scale": llr_scale, "tag": tag}


async def write_entry(tb, fields):
    """PLAN_START, PLAN_CFG and PLAN_DATA of an entry, without the push."""
    await tb.write(regs.PLAN_START, fields["start"] & 0xFFFFFFFF)
    await tb.write(regs.PLAN_CFG, regs.plan_cfg_word(
        fields["carrier"], fields["half_window"], fields["preamble"], fields["modulation"],
        fields["tag"]))
    await tb.write(regs.PLAN_DATA, regs.plan_data_word(fields["data_symbols"],
                                                       fields["llr_scale"]))



def beat_at(tb, cycle):
    beats = [beat for when, beat in tb.beats if when == cycle]
    assert beats, f"no beat taken at cycle {cycle}"
    return beats[0]


def tlast_of(carrier, tag):
    return lambda beat: beat.last and beat.tid == carrier and beat.user & 0xFF == tag


async def read_status_words(tb):
    return tuple([await tb.read(regs.STATUS_0 + 4 * k) for k in range(regs.STATUS_WORDS)])


def first_true(flags, what):
    """The first offset whose flag is set, with every later flag set too."""
    offsets = sorted(flags)
    seen = [d for d in offsets if flags[d]]
    assert seen, f"{what}: never seen in offsets {offsets}"
    first = seen[0]
    late = [d for d in offsets if d > first and not flags[d]]
    assert not late, f"{what}: seen at offset {first} but not at {late}"
    assert first > offsets[0], f"{what}: already seen at the first offset {first}"
    return first


async def post_offset(tb, ready, plans):
    """Cycles from a TLAST beat to the cycle in which its status is posted, from STATE reads.

    Each plan of the list gives one read, at a growing offset from its TLAST beat.
    """
    seen = {}
    for offset, plan in zip(POST_READS, plans):
        await tb.pop_statuses()
        await ready.take_until(tlast_of(plan.carrier, plan.tag))
        tlast = cycles_now() + LEAD
        ready.take_at(tlast)
        record = await access_at(tb, tlast + offset, False, regs.STATE)
        seen[offset] = regs.state_fields(record.rdata)["status_level"] > 0
    await tb.pop_statuses()
    # a read shows the status from the cycle after the one in which it was posted
    return first_true(seen, "status after its TLAST beat") - 1


# PUSH AGAINST A COMPLETING ENTRY

@cocotb.test()
async def push_against_completion(dut):
    """A push to a full queue in the cycle its head's status is posted is refused."""
    tb = await start(dut, seed=701, watchdog=300_000)
    scene = Scene(tb, settings_of(tb), {0: 8.0}, noise_db=-25.0)
    plans = []
    position = 240
    for _ in range(len(POST_READS) + 1):
        plans.append(scene.add(0, position, **SHORT))
        position = scene.next_start(plans[-1]) + 60
    head = plans[-1]
    for k in range(3):
        scene.add(0, position + 6_000 + 1_000 * k, send=False, deadline=None)
    await scene.setup()
    ready = ReadyControl(tb)
    scene.build(cycles_now() + 16, lengths={0: scene.burst_end(head) + 400})
    pusher = cocotb.start_soon(tb.run_plans())
    posted = await post_offset(tb, ready, plans)
    assert posted == STATUS_POST, f"status posted {posted} cycles after its TLAST beat"
    await pusher
    await write_entry(tb, entry_fields(0, position + 12_000, 0x55))
    await ready.take_until(tlast_of(0, head.tag))
    level = regs.plan_level(await tb.read(regs.PLAN_LEVEL0), 0, 0)
    assert level == tb.cfg.plan_depth, f"PLAN_LEVEL of carrier 0 before the TLAST beat: {level}"

    # the head's status posted with a push, then a push at the next access
    tlast = cycles_now() + LEAD
    ready.take_at(tlast)
    refused = await access_at(tb, tlast + posted, True, regs.PLAN_PUSH)
    taken = await access_at(tb, tlast + posted + 2, True, regs.PLAN_PUSH)
    assert beat_at(tb, tlast).last, "the head's TLAST beat was not taken"
    assert refused.slverr, "push in the cycle the head's status was posted was taken"
    tb.refused += 1
    assert not taken.slverr, "push at the access after the head's status was posted was refused"
    model_push(tb, tlast + posted + 2, completed=[tb.model.taken(0)[len(plans) - 1]])
    ready.release()

    await tb.read_check(regs.CNT_REFUSED, 1, "CNT_REFUSED")
    flags = await tb.read(regs.IRQ_STATUS)
    assert flags & regs.IRQ_PUSH_REFUSED, f"IRQ_STATUS {flags:#x} without PUSH_REFUSED"
    level = regs.plan_level(await tb.read(regs.PLAN_LEVEL0), 0, 0)
    assert level == tb.cfg.plan_depth, f"PLAN_LEVEL of carrier 0: {level}"
    await tb.write(regs.CARRIER_EN, tb.cfg.carrier_mask & ~1)
    await tb.finish()
    assert results_of(tb, 0) == [DETECTED] * len(plans) + [ABORTED] * 4, results_of(tb, 0)


@cocotb.test()
async def status_at_tlast(dut):
    """The head keeps its place until its status is posted, three cycles after its TLAST beat."""
    tb = await start(dut, seed=711)
    scene = Scene(tb, settings_of(tb), {0: 8.0}, noise_db=-25.0)
    head = scene.add(0, 240, **SHORT)
    for k in range(3):
        scene.add(0, 6_000 + 1_000 * k, send=False, deadline=None)
    await scene.setup()
    ready = ReadyControl(tb)
    scene.build(cycles_now() + 16, lengths={0: scene.burst_end(head) + 400})
    await tb.run_plans()
    await write_entry(tb, entry_fields(0, 12_000, 0x56))
    await ready.take_until(tlast_of(0, head.tag))
    tlast = cycles_now() + LEAD
    ready.take_at(tlast)
    push = await access_at(tb, tlast + 1, True, regs.PLAN_PUSH)
    state = await access_at(tb, tlast + STATUS_POST + 1, False, regs.STATE)
    assert beat_at(tb, tlast).last
    ready.release()
    if not push.slverr:
        model_push(tb, tlast + 1, completed=[tb.model.taken(0)[0]])
    else:
        tb.refused += 1
    await tb.write(regs.CARRIER_EN, 0)
    await tb.finish()
    assert push.slverr, "push to the full queue in the cycle after the head's TLAST beat was taken"
    assert regs.state_fields(state.rdata)["status_level"] == 1, (
        "STATE in the cycle after the post does not count the burst's status")


# STATUS POSTED AGAINST A POP

@cocotb.test()
async def pop_against_post(dut):
    """A pop in the cycle a status is posted removes the older one, or fails on an empty FIFO."""
    tb = await start(dut, seed=702, watchdog=300_000)
    scene = Scene(tb, settings_of(tb), {0: 8.0, 1: 8.0}, noise_db=-25.0)
    scene.phases = {0: 0.0, 1: 4.0}
    plans = []
    position = 240
    for _ in range(len(POST_READS)):
        plans.append(scene.add(0, position, **SHORT))
        position = scene.next_start(plans[-1]) + 60
    first = scene.add(0, position, **SHORT)
    second = scene.add(1, position + 20, **SHORT)
    third = scene.add(0, scene.next_start(first) + 200, **SHORT)
    await scene.setup()
    ready = ReadyControl(tb)
    scene.build(cycles_now() + 16)
    pusher = cocotb.start_soon(tb.run_plans())
    posted = await post_offset(tb, ready, plans)

    # the first burst's status waits in the FIFO
    await ready.take_until(tlast_of(0, first.tag))
    ready.take_at(cycles_now() + 2)
    await tb.cycles(16)
    assert (await tb.state())["status_level"] == 1
    older = await read_status_words(tb)
    assert regs.unpack_status(older)["tag"] == first.tag

    # the second burst's status posted with a pop
    await ready.take_until(tlast_of(1, second.tag))
    tlast = cycles_now() + LEAD
    ready.take_at(tlast)
    pop = await access_at(tb, tlast + posted, True, regs.STATUS_POP)
    assert beat_at(tb, tlast).last
    assert not pop.slverr, "pop of a FIFO holding one status failed"
    tb.statuses.append((pop.cycle, older))
    tb.model.popped_status(0)
    level = (await tb.state())["status_level"]
    assert level == 1, f"status FIFO level {level} after a pop in the cycle of a post"
    words = await read_status_words(tb)
    assert regs.unpack_status(words)["tag"] == second.tag, regs.describe_status(words)
    await tb.pop_one()

    # the third burst's status posted with a pop of the empty FIFO
    await ready.take_until(tlast_of(0, third.tag))
    tlast = cycles_now() + LEAD
    ready.take_at(tlast)
    pop = await access_at(tb, tlast + posted, True, regs.STATUS_POP)
    assert beat_at(tb, tlast).last
    assert pop.slverr, "pop in the cycle the only status was posted did not fail"
    assert (await tb.state())["status_level"] == 1, "the status posted with a failed pop is gone"
    words = await read_status_words(tb)
    assert regs.unpack_status(words)["tag"] == third.tag, regs.describe_status(words)
    ready.release()
    await pusher
    tb.start_polling()
    await tb.finish()


# STICKY BITS

async def sticky_trial(tb, event, action, offset, keep_rate=False):
    """One event on carrier 0 at a known cycle and one access offset cycles from it.

    event: "rate" (a sample 7 cycles after the previous one) or "marker". action: a register
    to read at the offset, or ("clear", register, bits) to write. Returns the read value, or
    the register's value some cycles after the write.
    """
    now = cycles_now()
    event_cycle = now + 40
    value = tb.rng.randrange(-3000, 3000)
    if event == "rate":
        tb.inject(event_cycle - 7, 0, value, -value)
        tb.inject(event_cycle, 0, -value, value)
    else:
        tb.inject(event_cycle - 12, 0, value, value)
        tb.inject(event_cycle, 0, value, -value, marker=True)
    if action[0] == "clear":
        _, register, bits = action
        await access_at(tb, event_cycle + offset, True, register, bits)
        await tb.cycles(24)
        result = await tb.read(register)
    else:
        record = await access_at(tb, event_cycle + offset, False, action[1])
        result = record.rdata
    # clean slate for the next trial
    await tb.cycles(24)
    if not keep_rate:
        await tb.write(regs.RATE_ERROR, 0xFFFF)
    await tb.write(regs.SF_FLAGS, 0xFFFF)
    await tb.write(regs.IRQ_STATUS, regs.IRQ_BITS)
    return result, event_cycle


async def set_offset(tb, event, register, bit, keep_rate=False):
    """Cycles from the event's sample to the cycle in which the bit is set, from reads."""
    seen = {}
    for offset in range(-2, 14):
        value, _ = await sticky_trial(tb, event, ("read", register), offset, keep_rate)
        seen[offset] = bool(value & bit)
    # a read shows a bit from the cycle after the one in which it was set
    return first_true(seen, f"{event} in {register:#x}") - 1


@cocotb.test()
async def sticky_clear_against_set(dut):
    """RATE_ERROR, SF_FLAGS and IRQ_STATUS written with one in the cycle their bit is set."""
    tb = await start(dut, seed=703)
    await tb.configure(settings_of(tb))
    cases = [("rate", regs.RATE_ERROR, 1, False), ("marker", regs.SF_FLAGS, 1, False),
             ("rate", regs.IRQ_STATUS, regs.IRQ_RATE_ERROR, False),
             ("marker", regs.IRQ_STATUS, regs.IRQ_SUPERFRAME, False),
             # IRQ_STATUS is set by every event, also with the RATE_ERROR bit already set
             ("rate", regs.IRQ_STATUS, regs.IRQ_RATE_ERROR, True)]
    found = {}
    for event, register, bit, keep_rate in cases:
        if keep_rate:
            await sticky_trial(tb, "rate", ("read", regs.STATE), 0, keep_rate=True)
            await tb.read_check(regs.RATE_ERROR, 1, "RATE_ERROR kept set")
        setting = await set_offset(tb, event, register, bit, keep_rate)
        found[(event, register, keep_rate)] = setting
        outcome = {}
        for offset in range(setting - 2, setting + 3):
            value, _ = await sticky_trial(tb, event, ("clear", register, bit), offset, keep_rate)
            outcome[offset] = bool(value & bit)
        expected = {offset: offset <= setting for offset in outcome}
        assert outcome == expected, (
            f"{event} bit {bit:#x} of {register:#x} set {setting} cycles after the sample: "
            f"bit after a clear at each offset {outcome}, expected {expected}")
    dut._log.info("set offsets %s", found)

    # a marker on the sample that breaks the rate sets both, and latches its own index
    await tb.write(regs.RATE_ERROR, 0xFFFF)
    index = tb.model.sample_count(0)
    cycle = cycles_now() + 40
    tb.inject(cycle - 5, 0, 10, 10)
    tb.inject(cycle, 0, 20, 20, marker=True)
    await tb.cycles(60)
    await tb.read_check(regs.RATE_ERROR, 1, "RATE_ERROR")
    await tb.read_check(regs.SF_FLAGS, 1, "SF_FLAGS")
    await tb.read_check(regs.SF_COUNT, index + 1, "SF_COUNT")
    await tb.read_check(regs.SAMPLE_COUNT, index + 2, "SAMPLE_COUNT")
    tb.fail_on([])


# NOISE FLOOR WRITE AGAINST AVERAGING

async def floor_trial(tb, offset, loaded, written=None):
    """A sample of carrier 0 after the floor was loaded and released; returns (read, expected).

    Without written the floor is read offset cycles after the sample. With written, NOISE_FLOOR
    is written offset cycles after the sample and read well after.
    """
    await tb.write(regs.NOISE_FLOOR, loaded)
    await tb.write(regs.NOISE_HOLD, 0)
    event_cycle = cycles_now() + 48
    tb.inject(event_cycle, 0, tb.rng.randrange(1_000, 8_000), tb.rng.randrange(-8_000, -1_000))
    if written is None:
        record = await access_at(tb, event_cycle + offset, False, regs.NOISE_FLOOR)
        value = record.rdata
    else:
        await access_at(tb, event_cycle + offset, True, regs.NOISE_FLOOR, written)
        await tb.cycles(32)
        value = await tb.read(regs.NOISE_FLOOR)
        await tb.read_check(regs.NOISE_HOLD, 1, "NOISE_HOLD after a NOISE_FLOOR write")
    filtered = tb.model.filtered(0, tb.model.settings())
    averaged = noise_floor_update(loaded, filtered[len(filtered) - 1],
                                  tb.model.regs.noise_shift)
    await tb.cycles(16)
    return value, averaged


@cocotb.test()
async def noise_floor_write_against_average(dut):
    """A NOISE_FLOOR write in the cycle of an averaging step wins over it."""
    tb = await start(dut, seed=704)
    await tb.configure(settings_of(tb))
    loaded = 40_000
    averaged_at = {}
    for offset in range(0, 20):
        value, averaged = await floor_trial(tb, offset, loaded)
        assert averaged != loaded, "the trial sample leaves the floor unchanged"
        assert value in (loaded, averaged), (
            f"NOISE_FLOOR reads {value} {offset} cycles after the sample, expected {loaded} "
            f"or {averaged}")
        averaged_at[offset] = value == averaged
    step = first_true(averaged_at, "averaging of the sample") - 1
    dut._log.info("the sample is averaged %d cycles after it is taken", step)
    for offset in range(step - 3, step + 3):
        written = 70_000 + offset
        value, _ = await floor_trial(tb, offset, loaded, written)
        assert value == written, (
            f"NOISE_FLOOR written {offset} cycles after the sample (averaged at {step}) reads "
            f"{value}, expected the written {written}")
    tb.fail_on([])


# COUNTER WRITE AGAINST INCREMENT

@cocotb.test()
async def counter_write_against_increment(dut):
    """CNT_DETECTED written in the cycle a DETECTED status is posted reads zero afterwards."""
    tb = await start(dut, seed=705, watchdog=300_000)
    scene = Scene(tb, settings_of(tb), {0: 8.0}, noise_db=-25.0)
    plans = []
    position = 240
    for _ in range(len(POST_READS) + 5):
        plan = scene.add(0, position, **SHORT)
        position = scene.next_start(plan) + 60
        plans.append(plan)
    await scene.setup()
    ready = ReadyControl(tb)
    scene.build(cycles_now() + 16)
    pusher = cocotb.start_soon(tb.run_plans())
    counter = regs.cnt_result(DETECTED)

    async def trial(plan, offset, write):
        await tb.pop_statuses()
        await tb.write(counter, 0)
        await ready.take_until(tlast_of(plan.carrier, plan.tag))
        tlast = cycles_now() + LEAD + 3
        ready.take_at(tlast)
        record = await access_at(tb, tlast + offset, write, counter, 0)
        await tb.until(tlast + 1)
        assert beat_at(tb, tlast).last
        if not write:
            return record.rdata
        await tb.cycles(8)
        return await tb.read(counter)

    seen = {}
    for offset, plan in zip(POST_READS, plans):
        seen[offset] = await trial(plan, offset, False) == 1
    increment = first_true(seen, "CNT_DETECTED increment") - 1
    outcome = {}
    for offset, plan in zip(range(increment - 2, increment + 3), plans[len(POST_READS):]):
        outcome[offset] = await trial(plan, offset, True)
    expected = {offset: int(offset < increment) for offset in outcome}
    assert outcome == expected, (f"CNT_DETECTED after a write at each offset from its "
                                 f"increment: {outcome}, expected {expected}")
    ready.release()
    await pusher
    tb.start_polling()
    await tb.finish(counters=False)


# CARRIER_EN AGAINST PUSHES AND ENTRIES

@cocotb.test()
async def disable_against_push_and_entries(dut):
    """A disable takes effect at the next access for pushes and the next cycle for entries."""
    tb = await start(dut, seed=706)
    mask = tb.cfg.carrier_mask
    scene = Scene(tb, settings_of(tb), {0: 8.0, 1: 8.0}, noise_db=-25.0)
    scene.phases = {0: 0.0, 1: 4.0}
    head = scene.add(0, 240, **SHORT)
    scene.add(0, 5_000, send=False, deadline=None)
    scene.add(1, 5_200, send=False, deadline=None)
    await scene.setup()
    ready = ReadyControl(tb)
    scene.build(cycles_now() + 16, lengths={0: 2_000, 1: 2_000})
    await tb.run_plans()
    await ready.take_until(tlast_of(0, head.tag))

    # carrier 0: the head completes in the cycle of the disable, the queued entry ends, a push
    # at the next access is illegal and a push after the enable is legal (and LATE)
    await write_entry(tb, entry_fields(0, 100, 0x60))
    cycle = cycles_now() + LEAD
    ready.take_at(cycle)
    await access_at(tb, cycle, True, regs.CARRIER_EN, mask & ~1)
    assert beat_at(tb, cycle).last
    record = await access_at(tb, cycle + 2, True, regs.PLAN_PUSH)
    assert not record.slverr
    model_push(tb, cycle + 2, completed=[tb.model.taken(0)[0]])
    await access_at(tb, cycle + 4, True, regs.CARRIER_EN, mask)
    record = await access_at(tb, cycle + 6, True, regs.PLAN_PUSH)
    assert not record.slverr
    model_push(tb, cycle + 6, completed=[tb.model.taken(0)[0]])
    ready.release()

    # carrier 1: disabled for the two cycles between two accesses, then a push after it
    await write_entry(tb, entry_fields(1, 150, 0x61))
    cycle = cycles_now() + LEAD
    await access_at(tb, cycle, True, regs.CARRIER_EN, mask & ~2)
    await access_at(tb, cycle + 2, True, regs.CARRIER_EN, mask)
    record = await access_at(tb, cycle + 4, True, regs.PLAN_PUSH)
    assert not record.slverr
    model_push(tb, cycle + 4)

    tb.start_polling()
    await tb.finish()
    assert results_of(tb, 0) == [DETECTED, ABORTED, CONFIG_ERROR, LATE], results_of(tb, 0)
    assert results_of(tb, 1) == [ABORTED, LATE], results_of(tb, 1)


# RATE_ERROR AGAINST A DISABLE

@cocotb.test()
async def rate_error_against_disable(dut):
    """A disable that takes effect with a RATE_ERROR bit ends the entry as RATE_ERROR."""
    tb = await start(dut, seed=707)
    settings = settings_of(tb)
    await tb.configure(settings)
    setting = await set_offset(tb, "rate", regs.RATE_ERROR, 1)
    outcomes = {}
    for offset in range(setting - 2, setting + 2):
        await tb.reset()
        await tb.configure(settings)
        await tb.push_fields(entry_fields(0, 20_000, 0x70 + offset), True)
        event_cycle = cycles_now() + 40
        tb.inject(event_cycle - 7, 0, 100, 100)
        tb.inject(event_cycle, 0, -100, 100)
        await access_at(tb, event_cycle + offset, True, regs.CARRIER_EN,
                        tb.cfg.carrier_mask & ~1)
        await tb.cycles(200)
        await tb.pop_statuses()
        outcomes[offset] = results_of(tb, 0)
    # the disable holds from the cycle after its write, the RATE_ERROR bit from the cycle
    # after the one in which it is set
    expected = {offset: [ABORTED] if offset < setting else [RATE_ERROR_RESULT]
                for offset in outcomes}
    assert outcomes == expected, (f"results with the disable written at each offset from the "
                                  f"sample (bit set at {setting}): {outcomes}, expected {expected}")
    tb.fail_on([])


# LATE AT A PUSH IN THE CYCLE OF THE REGION'S FIRST SAMPLE

@cocotb.test()
async def push_against_region_start(dut):
    """An entry pushed in the cycle its region's first sample is taken is LATE."""
    tb = await start(dut, seed=708, watchdog=300_000)
    scene = Scene(tb, settings_of(tb), {0: 8.0}, noise_db=-25.0)
    offsets = (-2, -1, 0, 1, 3)
    plans = []
    position = 300
    for offset in offsets:
        plan = scene.add(0, position, deadline=None, **SHORT)
        plan.pushed = True  # pushed by hand below
        plans.append(plan)
        position = scene.next_start(plan) + 300
    await scene.setup()
    cycles = scene.build(cycles_now() + 16)
    for count, (offset, plan) in enumerate(zip(offsets, plans)):
        # the entry becomes the head at its push
        while len(tb.statuses) < count:
            await tb.cycles(64)
            await tb.pop_statuses()
        await write_entry(tb, plan.fields())
        first = int(cycles[0][plan.region[0]])
        record = await access_at(tb, first + offset, True, regs.PLAN_PUSH)
        assert not record.slverr
        model_push(tb, first + offset)
        await tb.until(first + 1)
        assert [c for c, carrier, *_ in tb.input_log if carrier == 0 and c == first], (
            "the region's first sample was not taken in its cycle")
    tb.start_polling()
    await tb.finish()
    expected = [DETECTED if offset < 0 else LATE for offset in offsets]
    assert results_of(tb, 0) == expected, results_of(tb, 0)


# RESET RELEASE

@cocotb.test()
async def first_cycle_after_reset(dut):
    """A push and a marker sample in the first cycle after a reset that cut a sample gap."""
    tb = await start(dut, seed=709)
    await tb.configure(settings_of(tb))
    before = cycles_now() + 4
    tb.inject(before, 0, 300, 300)
    await tb.until(before + 1)
    started = {}

    async def on_release(first_cycle):
        tb.inject(first_cycle, 0, 500, -500, marker=True)
        started["cycle"] = first_cycle
        started["push"] = cocotb.start_soon(first_cycle_push(tb, first_cycle))

    await tb.reset(cycles=1, on_release=on_release)
    first = started["cycle"]
    assert first - before < dmd_lib.RATE_GAP, "the reset did not cut a sample gap"
    record = await started["push"]
    assert record == (1, 0), f"first-cycle push: PREADY and PSLVERR {record}"
    assert tb.input_log and tb.input_log[0][:2] == (first, 0)
    await tb.cycles(64)
    await tb.read_check(regs.RATE_ERROR, 0, "RATE_ERROR across the reset")
    await tb.read_check(regs.SF_FLAGS, 1, "SF_FLAGS after a first-cycle marker")
    await tb.read_check(regs.SF_COUNT, 0, "SF_COUNT after a first-cycle marker")
    await tb.read_check(regs.SAMPLE_COUNT, 1, "SAMPLE_COUNT")
    # the pushed entry is the reset value of the entry registers, which is illegal
    await tb.pop_statuses()
    assert results_of(tb) == [CONFIG_ERROR], results_of(tb)
    # the rate check itself works in this run
    cycle = cycles_now() + 8
    tb.inject(cycle, 0, 1, 1)
    tb.inject(cycle + 7, 0, 2, 2)
    await tb.cycles(64)
    await tb.read_check(regs.RATE_ERROR, 1, "RATE_ERROR after two samples 7 cycles apart")
    tb.fail_on([])


async def first_cycle_push(tb, first_cycle):
    """A push whose access phase is the first cycle after reset, driven by hand."""
    dut = tb.dut
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 1
    dut.apb_paddr.value = regs.PLAN_PUSH
    dut.apb_pwdata.value = 0
    dut.apb_pstrb.value = 0xF
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    await RisingEdge(dut.clk_i)
    assert cycles_now() == first_cycle
    ready, error = int(dut.apb_pready.value), int(dut.apb_pslverr.value)
    await FallingEdge(dut.clk_i)
    dmd_lib.release_bus(dut)
    tb.model.push(first_cycle)
    return ready, error


# DISABLE WITH A QUEUED REQUEST

@cocotb.test()
async def disable_against_queued_request(dut):
    """Disables at every cycle around a request that waits behind another carrier's search."""
    tb = await start(dut, seed=710, watchdog=400_000)
    mask = tb.cfg.carrier_mask
    settings = settings_of(tb)
    scene = Scene(tb, settings, {0: 8.0, 1: 8.0}, noise_db=-25.0)
    scene.phases = {0: 0.0, 1: 4.0}
    # carrier 1's long search (64 preamble symbols, +-16) starts just before carrier 0's region
    # completes, so carrier 0's request waits in the queue
    offsets = list(range(-8, 72, 4))
    pairs = []
    position = 400
    for offset in offsets:
        waiting = scene.add(0, position, send=False, deadline=None, **{**SHORT, "esn0_db": None})
        tail = waiting.region[1] - 4
        searching = scene.add(1, tail - (2 * 16 + 2 * 64 + 3) - dmd_lib.dsp.MF_DELAY,
                              half_window=16, preamble=3, data_symbols=32, send=False,
                              deadline=None)
        assert searching.region[1] == tail
        pairs.append((offset, waiting, searching))
        position = scene.next_start(waiting) + 600
    await scene.setup()
    cycles = scene.build(cycles_now() + 16)
    for offset, waiting, searching in pairs:
        for plan in (searching, waiting):
            await tb.push_fields(plan.fields(), True)
            plan.pushed = True
        end = int(cycles[0][waiting.region[1] | 1])
        await access_at(tb, end + offset, True, regs.CARRIER_EN, mask & ~1)
        await access_at(tb, end + offset + 2, True, regs.CARRIER_EN, mask)
        await tb.cycles(400)
        await tb.pop_statuses()
        fields = await tb.state()
        assert fields["acq_queue"] == 0 and not fields["acq_busy"], f"STATE {fields}"
    await tb.finish()
    assert results_of(tb, 0) == [ABORTED] * len(pairs), results_of(tb, 0)
    assert results_of(tb, 1) == [MISSED] * len(pairs), results_of(tb, 1)


# PYTEST

CASES = ["push_against_completion", "status_at_tlast", "pop_against_post", "sticky_clear_against_set",
         "noise_floor_write_against_average", "counter_write_against_increment",
         "disable_against_push_and_entries", "rate_error_against_disable",
         "push_against_region_start", "first_cycle_after_reset",
         "disable_against_queued_request"]


@pytest.mark.parametrize("testcase", CASES)
def test_dmd_same_cycle(testcase):
    dmd_lib.run("c2", "test_dmd_same_cycle", testcase)

