import numpy as np

import cocotb

import tb_lib
from tb_lib import (CNT_DISCARDED, CNT_REFUSED, IRQ_BURST_DISCARDED, IRQ_PUSH_REFUSED,
                    IRQ_STATUS, Job, Tb, burst_frame, join_frames, make_ctx, model)

RATE_HALF = dict(mask=tb_lib.RATE_HALF_MASK[0], mask_len=tb_lib.RATE_HALF_MASK[1])


def flag(word, name):
    return model.unpack_status(word)[name]


async def finish(tb, exchange=True):
    await tb.drain()
    tb.check(exchange)
    tb.forget()


@cocotb.test()
async def framing(dut):
    """Early and late TLAST, a foreign tag, a start of burst in mid-burst, a stray beat."""
    tb = Tb(dut, seed=811, watchdog_cycles=200_000)
    await tb.start()
    tb.set_input_gaps(0.2)

    # early TLAST on a beat boundary and inside a beat
    for cut in (8 * 11, 8 * 20 + 3):
        job = tb.make_job(make_ctx(100, tb.new_tag(), tb.rng, iterations=2, **RATE_HALF))
        await tb.push(job)
        sent = job.burst[:cut]
        tb.model.fill(job, values=sent)
        job.note = f"TLAST after {cut} of {job.burst.size} values"
        assert flag(job.status, "input_short"), "model does not flag a short burst"
        tb.send(burst_frame(sent, job.tag))
        await tb.wait_statuses(len(tb.jobs))
    await finish(tb)

    # late TLAST, in the beat after value K-1 and several beats later
    for extra in (9, 8 * 4 + 5):
        job = tb.make_job(make_ctx(60, tb.new_tag(), tb.rng, iterations=2, **RATE_HALF))
        await tb.push(job)
        sent = np.concatenate([job.burst, tb_lib.random_soft(tb.np_rng, extra)])
        tb.model.fill(job, values=sent)
        job.note = f"{extra} values past K"
        assert flag(job.status, "input_long"), "model does not flag a long burst"
        tb.send(burst_frame(sent, job.tag))
        await tb.wait_statuses(len(tb.jobs))
    await finish(tb)

    # a burst whose tag belongs to no pending job
    discarded = await tb.read(CNT_DISCARDED)
    await tb.write(IRQ_STATUS, IRQ_BURST_DISCARDED)
    job = tb.make_job(make_ctx(40, tb.new_tag(), tb.rng, iterations=2))
    await tb.push(job)
    tb.model.fill(job)
    stray = tb.new_tag()
    tb.send(burst_frame(tb_lib.random_soft(tb.np_rng, 37), stray))
    tb.send_burst(job)
    await finish(tb)
    assert await tb.read(CNT_DISCARDED) == discarded + 1, "foreign burst not counted"
    irq = await tb.read(IRQ_STATUS)
    assert irq & IRQ_BURST_DISCARDED, f"BURST_DISCARDED not set: IRQ_STATUS {irq:#x}"
    await tb.write(IRQ_STATUS, IRQ_BURST_DISCARDED)
    irq = await tb.read(IRQ_STATUS)
    assert not irq & IRQ_BURST_DISCARDED, f"BURST_DISCARDED not cleared: IRQ_STATUS {irq:#x}"

    # a start of burst before value K-1 ends the burst in progress
    first = tb.make_job(make_ctx(80, tb.new_tag(), tb.rng, iterations=2, **RATE_HALF))
    second = tb.make_job(make_ctx(44, tb.new_tag(), tb.rng, iterations=2))
    await tb.push(first)
    await tb.push(second)
    kept = 8 * 9
    tb.model.fill(first, values=first.burst[:kept])
    tb.model.fill(second)
    first.note = "cut by the next start of burst"
    tb.send(join_frames(burst_frame(first.burst[:kept], first.tag),
                        burst_frame(second.burst, second.tag)))
    await finish(tb)
    assert await tb.read(CNT_DISCARDED) == discarded + 1, "cut burst counted as discarded"

    # beats without start of burst while no burst is in progress
    job = tb.make_job(make_ctx(40, tb.new_tag(), tb.rng, iterations=2))
    await tb.push(job)
    tb.model.fill(job)
    tb.send(burst_frame(tb_lib.random_soft(tb.np_rng, 8 * 3), job.tag, start=False))
    tb.send_burst(job)
    await finish(tb)
    assert await tb.read(CNT_DISCARDED) == discarded + 2, "stray beats not counted once"


@cocotb.test()
async def pairing(dut):
    """Bursts that wait for their job, a missing burst, refused pushes."""
    tb = Tb(dut, seed=822, watchdog_cycles=300_000)
    await tb.start()

    # a job with K = 0 and a rejected job never take the waiting burst of the next job
    for kind in ("zero mask", "rejected"):
        if kind == "zero mask":
            first = tb.make_job(make_ctx(52, tb.new_tag(), tb.rng, iterations=2, mask=0,
                                         mask_len=5))
        else:
            first = tb.make_job(make_ctx(56, tb.new_tag(), p0=3, p1=0, p2=0, p3=0), burst=None)
        first.note = kind
        waiting = tb.make_job(make_ctx(64, tb.new_tag(), tb.rng, iterations=2))
        tb.send_burst(waiting)
        # one start-of-burst beat may be held while no job is set up, nothing more
        taken = await tb.count_input_beats(40)
        assert taken <= 1, f"{taken} beats taken with no job"
        await tb.push(first)
        await tb.push(waiting)
        tb.model.fill(first)
        tb.model.fill(waiting)
        await finish(tb)

    # the burst of A never comes, B's arrives: A is retired, B and C decode
    missing, second, third = (tb.make_job(make_ctx(n, tb.new_tag(), tb.rng, iterations=2))
                              for n in (40, 48, 36))
    for job in (missing, second, third):
        await tb.push(job)
    tb.model.dropped(missing, input_missing=1)
    missing.note = "burst never sent"
    tb.model.fill(second)
    tb.model.fill(third)
    tb.send_burst(second)
    tb.send_burst(third)
    await finish(tb)

    # a push with a pending tag is refused and takes no sequence number
    refused = await tb.read(CNT_REFUSED)
    await tb.write(IRQ_STATUS, IRQ_PUSH_REFUSED)
    job = tb.make_job(make_ctx(40, tb.new_tag(), tb.rng, iterations=1))
    await tb.push(job)
    clash = Job(ctx=make_ctx(44, job.tag, tb.rng))
    await tb.push(clash, refused=True)
    assert await tb.read(CNT_REFUSED) == refused + 1, "refused push not counted"
    irq = await tb.read(IRQ_STATUS)
    assert irq & IRQ_PUSH_REFUSED, f"PUSH_REFUSED not set: IRQ_STATUS {irq:#x}"
    tb.model.fill(job)
    tb.send_burst(job)
    await tb.wait_statuses(len(tb.jobs))
    reuse = tb.make_job(make_ctx(44, job.tag, tb.rng, iterations=1))
    await tb.push(reuse)
    assert reuse.seq == (job.seq + 1) & 0xFF
    tb.model.fill(reuse)
    tb.send_burst(reuse)
    await finish(tb)

    # a full queue refuses the next push
    await tb.write(CNT_REFUSED, 0)
    queued = []
    while True:
        job = Job(ctx=make_ctx(40, tb.new_tag(), tb.rng, iterations=1))
        level = (await tb.read(tb_lib.STATE)) & 0x7F
        full = level == 64
        await tb.push(job, refused=full)
        if full:
            break
        queued.append(job)
        assert len(queued) <= 70, f"queue level {level} after {len(queued)} pushes"
    assert len(queued) >= 64, f"queue full after {len(queued)} pushes"
    assert await tb.read(CNT_REFUSED) == 1, "push to a full queue not counted"
    await tb.abort()
    for job in queued:
        tb.model.dropped(job, aborted=1)
    await finish(tb)


# PYTEST

def run(testcase):
    tb_lib.run_top("w1", "test_top_stream", testcase)


def test_framing():
    run("framing")


def test_pairing():
    run("pairing")
