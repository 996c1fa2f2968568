import cocotb
import numpy as np
import pytest

import ldpc_lib
from ldpc_lib import SOF, LdpcTb, codes, frame_beats, regs

TINY = dict(z=4, nb=3, mb=1)  # twelve values, two beats


def cut(beats, count, last=True):
    """The first count beats of a frame, TLAST on the last of them or on none."""
    kept = list(beats[:count])
    data, user, _ = kept[-1]
    kept[-1] = (data, user, last)
    return kept


def extra_beats(rng, tag, count, last=True):
    return [(rng.getrandbits(64), tag, last and index == count - 1) for index in range(count)]


def loaded_values(job, beats):
    """Values a short frame loads: every lane of its beats, then zeros."""
    values = np.zeros(job.code.sent, dtype=np.int64)
    lanes = min(8 * beats, job.code.sent)
    values[:lanes] = job.soft[:lanes]
    return values


@cocotb.test()
async def push_refused(dut):
    """Pushes refused with the queue full or the tag pending; a loading frame frees its tag."""
    tb = LdpcTb(dut, seed=401, watchdog_cycles=200_000)
    await tb.start(poll=False)
    await tb.load_code(0, codes.random_code(np.random.default_rng(401), **TINY))
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_PUSH_REFUSED)

    jobs = [tb.make_job(0, "noisy", iterations=2) for _ in range(3)]
    for job in jobs:
        await tb.push(job)
    await tb.push(tb.make_job(0, None, tag=jobs[1].tag), refused=True)
    await tb.cycles(2)
    assert int(dut.irq_o.value) == 1, "irq_o low after a refused push"

    refusals = 0
    for _ in range(20):
        await tb.cycles(8)
        full = (await tb.state())["queue"] == regs.CONTEXT_DEPTH
        job = tb.make_job(0, "noisy", iterations=2)
        await tb.push(job, refused=full)
        if full:
            refusals += 1
            if refusals == 2:
                break
        else:
            jobs.append(job)
    assert refusals == 2, f"queue never full after {len(jobs)} jobs"
    assert len(jobs) >= regs.CONTEXT_DEPTH
    assert await tb.read(regs.IRQ_STATUS) & regs.IRQ_PUSH_REFUSED

    tb.start_polling()
    for job in jobs:
        tb.expect(job)
        tb.send_frame(job)
    await tb.drain()
    tb.check()
    await tb.check_counters()
    tb.forget()

    # a tag is free again once its frame loads
    first = tb.make_job(0, "noisy", iterations=20)
    await tb.push(first)
    tb.expect(first)
    tb.send_frame(first)
    await tb.source.wait_idle()
    await tb.cycles(8)
    second = tb.make_job(0, "noisy", iterations=2, tag=first.tag)
    await tb.push(second)
    tb.expect(second)
    await tb.wait_statuses(1, limit=20_000)
    tb.send_frame(second)
    await tb.drain()
    tb.check()
    await tb.check_counters()


@cocotb.test()
async def input_framing(dut):
    """INPUT_SHORT by TLAST or start of frame, INPUT_LONG by TLAST or start of frame."""
    tb = LdpcTb(dut, seed=402, watchdog_cycles=200_000)
    await tb.start()
    rng = np.random.default_rng(402)
    await tb.load_code(0, codes.random_code(rng, z=12, nb=8, mb=3, p=1))  # 84 values
    await tb.load_code(1, codes.random_code(rng, z=8, nb=6, mb=2))  # 48 values
    tb.source.gap = 0.2

    cases = [("short by TLAST", 0, 6), ("short by one beat", 0, 10), ("one beat", 0, 1),
             ("short by start of frame", 0, 5), ("long by TLAST", 1, 3),
             ("long by start of frame", 1, 2), ("long past a partial beat", 0, 1)]
    for name, slot, count in cases:
        job = tb.make_job(slot, "noisy", iterations=3, note=name)
        after = tb.make_job(1 - slot, "noisy", iterations=2)
        await tb.push(job)
        await tb.push(after)
        beats = frame_beats(job.soft, job.tag, tb.rng)
        if name.startswith("short"):
            tb.expect(job, loaded=loaded_values(job, count), input_short=True)
            beats = cut(beats, count, last=name != "short by start of frame")
        elif name == "one beat":
            tb.expect(job, loaded=loaded_values(job, 1), input_short=True)
            beats = cut(beats, 1)
        else:
            tb.expect(job, input_long=True)
            by_tlast = name != "long by start of frame"
            beats = cut(beats, len(beats), last=False) + extra_beats(tb.rng, job.tag, count,
                                                                     last=by_tlast)
        tb.source.send(beats)
        tb.expect(after)
        tb.send_frame(after)
        await tb.drain()
        tb.check()
        tb.forget()
    await tb.check_counters()


@cocotb.test()
async def missing_frames(dut):
    """A later job's frame retires the jobs ahead of it with INPUT_MISSING."""
    tb = LdpcTb(dut, seed=403, watchdog_cycles=200_000)
    await tb.start()
    await tb.load_code(0, codes.random_code(np.random.default_rng(403), z=6, nb=5, mb=2))

    # two jobs skipped, then the skipped frame arrives with no job pending
    first, second, third = (tb.make_job(0, "noisy", iterations=2) for _ in range(3))
    for job in (first, second, third):
        await tb.push(job)
    tb.expect_status_only(first, input_missing=True)
    tb.expect_status_only(second, input_missing=True)
    tb.expect(third)
    tb.send_frame(third)
    await tb.drain()
    later = tb.make_job(0, "noisy", iterations=2)
    await tb.push(later)
    tb.expect(later)
    tb.send_frame(first)
    tb.send_frame(later)
    tb.discarded += 1
    await tb.drain()
    tb.check()
    await tb.check_counters()
    tb.forget()

    # a frame for a pending job that setup rejects next
    head = tb.make_job(0, "noisy", iterations=2)
    rejected = tb.make_job(0, "noisy", iterations=0)
    last = tb.make_job(0, "noisy", iterations=2)
    for job in (head, rejected, last):
        await tb.push(job)
    tb.expect_status_only(head, input_missing=True)
    tb.expect_status_only(rejected, config_error=True)
    tb.expect(last)
    tb.source.send(frame_beats(rejected.soft, rejected.tag, tb.rng))
    tb.send_frame(last)
    tb.discarded += 1
    await tb.drain()
    tb.check()
    await tb.check_counters()


@cocotb.test()
async def discarded_frames(dut):
    """Unknown tags and beats without start of frame are discarded and counted."""
    tb = LdpcTb(dut, seed=404, watchdog_cycles=200_000)
    await tb.start()
    await tb.load_code(0, codes.random_code(np.random.default_rng(404), z=6, nb=5, mb=2))
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_FRAME_DISCARDED)
    job = tb.make_job(0, "noisy", iterations=2)
    await tb.push(job)
    tb.expect(job)
    stranger = (job.tag + 1) & 0xFF
    tb.source.send(frame_beats(tb.np_rng.integers(-128, 128, 20), stranger, tb.rng))
    tb.source.send(extra_beats(tb.rng, job.tag, 2))
    tb.source.send([(tb.rng.getrandbits(64), stranger | SOF, True)])
    tb.send_frame(job)
    tb.discarded += 3
    await tb.drain()
    tb.check()
    await tb.check_counters()
    assert await tb.read(regs.IRQ_STATUS) & regs.IRQ_FRAME_DISCARDED
    assert int(dut.irq_o.value) == 1
    await tb.write(regs.IRQ_STATUS, regs.IRQ_FRAME_DISCARDED)
    assert not await tb.read(regs.IRQ_STATUS) & regs.IRQ_FRAME_DISCARDED


@cocotb.test()
async def status_fifo_full(dut):
    """With the status FIFO full the output stage waits and no status is lost."""
    tb = LdpcTb(dut, seed=405, watchdog_cycles=200_000)
    await tb.start(poll=False)
    await tb.load_code(0, codes.random_code(np.random.default_rng(405), **TINY))
    jobs = [tb.make_job(0, "noisy", iterations=2) for _ in range(regs.STATUS_DEPTH + 4)]
    for job in jobs[:regs.STATUS_DEPTH]:
        await tb.push(job)
        tb.expect(job)
        tb.send_frame(job)
    await tb.wait_state(lambda fields: fields["status"] == regs.STATUS_DEPTH,
                        what="status FIFO full")
    for job in jobs[regs.STATUS_DEPTH:]:
        await tb.push(job)
        tb.expect(job)
        tb.send_frame(job)
    await tb.cycles(2000)
    fields = await tb.state()
    assert fields["status"] == regs.STATUS_DEPTH, f"status level {fields['status']}"
    assert len(tb.sink.frames) <= regs.STATUS_DEPTH + 1, (
        f"{len(tb.sink.frames)} outputs with the status FIFO full")
    await tb.read_check(regs.CNT_JOBS, regs.STATUS_DEPTH, "CNT_JOBS with the FIFO full")
    tb.start_polling()
    await tb.drain()
    tb.check()
    await tb.check_counters()


RANDOM_MODES = ("normal", "short", "long", "stranger", "missing", "short by start",
                "long by start", "illegal")


def plan_batch(tb, jobs, rng):
    """Beats of a batch of pushed jobs with random framing faults, and the expected outcome
    of each job by the pairing rules; returns (beats, discarded frames, modes used)."""
    legal = [job for job in jobs if tb.legal(job)]
    used = {job.tag for job in tb.jobs}
    strangers = [tag for tag in range(256) if tag not in used]
    beats, discarded, modes_used = [], 0, set()
    for job in jobs:
        if not tb.legal(job):
            tb.expect_status_only(job, config_error=True)
            modes_used.add("illegal")
            continue
        followed = job is not legal[-1]
        modes = ["normal"] * 6 + ["short", "long", "stranger"]
        if followed:
            modes += ["missing", "short by start", "long by start"]
        mode = rng.choice(modes)
        modes_used.add(mode)
        if mode == "missing":
            tb.expect_status_only(job, input_missing=True)
            continue
        frame = frame_beats(job.soft, job.tag, tb.rng)
        if mode == "stranger":
            beats += frame_beats(tb.np_rng.integers(-128, 128, 8 * rng.randint(1, 3)),
                                 rng.choice(strangers), tb.rng)
            discarded += 1
        if mode in ("short", "short by start"):
            count = rng.randint(1, len(frame) - 1)
            tb.expect(job, loaded=loaded_values(job, count), input_short=True)
            frame = cut(frame, count, last=mode == "short")
        elif mode in ("long", "long by start"):
            tb.expect(job, input_long=True)
            frame = cut(frame, len(frame), last=False) + extra_beats(
                tb.rng, job.tag, rng.randint(1, 4), last=mode == "long")
        else:
            tb.expect(job)
        job.note = mode
        beats += frame
    return beats, discarded, modes_used


@cocotb.test()
async def random_traffic(dut):
    """Batches of jobs with random illegal contexts and framing faults, gaps and back-pressure."""
    tb = LdpcTb(dut, seed=406, watchdog_cycles=300_000)
    await tb.start()
    rng = np.random.default_rng(406)
    shapes = [dict(z=7, nb=6, mb=2, p=1), dict(z=16, nb=8, mb=3), dict(z=23, nb=5, mb=2),
              dict(z=12, nb=10, mb=4, p=2)]
    for slot, shape in enumerate(shapes):
        await tb.load_code(slot, codes.random_code(rng, **shape))
    tb.source.gap = 0.3
    tb.sink.busy = 0.4
    modes = set()
    for _ in range(4):
        jobs = []
        for _ in range(12):
            fields = dict(iterations=tb.rng.randint(1, 5), early_stop=tb.rng.random() < 0.5,
                          scale=tb.rng.randint(1, 16), offset=tb.rng.randint(0, 3))
            if tb.rng.random() < 0.1:
                fields[tb.rng.choice(["iterations", "scale"])] = 0
            job = tb.make_job(tb.rng.randrange(len(shapes)), "noisy", **fields)
            if tb.rng.random() < 0.05:
                job.slot = 7
            await tb.push(job)
            jobs.append(job)
        beats, discarded, used = plan_batch(tb, jobs, tb.rng)
        modes |= used
        tb.discarded += discarded
        tb.source.send(beats)
        await tb.drain()
        tb.check()
        await tb.check_counters()
        tb.forget()
    missing = set(RANDOM_MODES) - modes
    assert not missing, f"random traffic never used {sorted(missing)}"


# PYTEST

TESTS = ["push_refused", "input_framing", "missing_frames", "discarded_frames",
         "status_fifo_full", "random_traffic"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ldpc_stream(testcase):
    ldpc_lib.run("test_ldpc_stream", testcase)
