import cocotb
from cocotb.triggers import RisingEdge

import tb_lib
from tb_lib import (BUILD, CNT_DISCARDED, CNT_EARLY, CNT_JOBS, CNT_REFUSED, CTRL, CTX_CFG,
                    CTX_MASK, CTX_MODE, CTX_N, CTX_P01, CTX_P23, CTX_PUSH, ID, ID_VALUE, IRQ_ENABLE,
                    IRQ_PUSH_REFUSED, IRQ_STATUS, IRQ_STATUS_READY, STAT_POP, STATE, Job, Tb,
                    make_ctx)

RATE_HALF = dict(mask=tb_lib.RATE_HALF_MASK[0], mask_len=tb_lib.RATE_HALF_MASK[1])

# Readable bits of the context registers
CTX_FIELD_MASKS = {CTX_N: 0x1FFF, CTX_P01: 0x0FFF0FFF, CTX_P23: 0x0FFF0FFF,
                   CTX_MASK: 0xFFFFFFFF, CTX_CFG: 0x1F1F1F3F, CTX_MODE: 0xFF1F}
GATEWAY_REGS = (0x080, 0x084, 0x088, 0x08C, 0x090, 0x094)
COUNTERS = (CNT_JOBS, CNT_REFUSED, CNT_DISCARDED, CNT_EARLY)


async def finish(tb, exchange=True):
    await tb.drain()
    tb.check(exchange)
    tb.forget()


async def irq_level(tb):
    await tb.cycles(2)
    return int(tb.dut.irq_o.value)


async def check_cleared(tb):
    """Everything that reset clears reads back as cleared."""
    fields = await tb.state()
    assert fields == {"queue": 0, "status": 0, "loading": 0, "decoding": 0, "output": 0}, (
        f"STATE after reset: {fields}")
    await tb.read(STAT_POP, expect_error=True)
    for addr in (*CTX_FIELD_MASKS, IRQ_ENABLE, IRQ_STATUS, *COUNTERS):
        value = await tb.read(addr)
        assert value == 0, f"register {addr:#05x} reads {value:#x} after reset"


@cocotb.test()
async def registers(dut):
    """Identity, build, read-back masks, refused accesses, interrupt and counters."""
    tb = Tb(dut, seed=901, watchdog_cycles=50_000)
    await tb.start(poll=False)

    build = await tb.read(BUILD)
    expected = tb.windows | (1 << 8) | (64 << 16) | (16 << 24)
    assert build == expected, f"BUILD {build:#x}, expected {expected:#x}"
    await check_cleared(tb)

    for addr, mask in CTX_FIELD_MASKS.items():
        for pattern in (0xFFFFFFFF, 0xA5A5A5A5):
            await tb.write(addr, pattern)
            value = await tb.read(addr)
            assert value == pattern & mask, f"{addr:#05x} reads {value:#x} after {pattern:#x}"

    # refused accesses
    for addr in (0x018, 0x03C, 0x044, 0x060, 0x0FC, 0x100, 0xFFC):
        await tb.read(addr, expect_error=True)
        await tb.write(addr, 0x1234, expect_error=True)
    await tb.write(CTX_N, 0x30)
    for addr in (0x001, 0x022, 0x043, 0x056):
        await tb.read(addr, expect_error=True)
        await tb.write(addr, 0x77, expect_error=True)
    for addr in (CTRL, CTX_PUSH):
        value = await tb.read(addr)
        assert value == 0, f"write-only register {addr:#05x} reads {value:#x}"
    for strobe in (0x0, 0x1, 0x7, 0xE):
        await tb.write(CTX_N, 0x44, strb=strobe, expect_error=True)
    assert await tb.read(CTX_N) == 0x30, "a refused write changed CTX_N"
    await tb.read(STAT_POP, expect_error=True)

    # read-only and gateway registers
    await tb.write(ID, 0)
    await tb.write(BUILD, 0)
    await tb.write(STATE, 0xFFFFFFFF)
    assert await tb.read(ID) == ID_VALUE
    assert await tb.read(BUILD) == expected
    for addr in GATEWAY_REGS:
        await tb.write(addr, 0xFFFFFFC0)
        value = await tb.read(addr)
        assert value == 0, f"gateway register {addr:#05x} reads {value:#x}"

    # interrupt follows IRQ_STATUS and IRQ_ENABLE
    await tb.write(IRQ_ENABLE, 0xFFFFFFFF)
    enable = await tb.read(IRQ_ENABLE)
    assert enable == 0xF, f"IRQ_ENABLE reads {enable:#x}"
    assert await irq_level(tb) == 0, "irq_o with nothing pending"
    job = tb.make_job(make_ctx(40, tb.new_tag(), tb.rng, iterations=1))
    await tb.push(job)
    await tb.push(Job(ctx=make_ctx(40, job.tag, tb.rng)), refused=True)
    assert await tb.read(IRQ_STATUS) == IRQ_PUSH_REFUSED
    assert await irq_level(tb) == 1, "irq_o low with PUSH_REFUSED enabled"
    await tb.write(IRQ_ENABLE, IRQ_STATUS_READY)
    assert await irq_level(tb) == 0, "irq_o high with PUSH_REFUSED masked"
    await tb.write(IRQ_STATUS, IRQ_PUSH_REFUSED)
    assert await tb.read(IRQ_STATUS) == 0
    tb.model.fill(job)
    tb.send_burst(job)
    await tb.wait_state(lambda fields: fields["status"] == 1, what="status posted")
    assert await tb.read(IRQ_STATUS) == IRQ_STATUS_READY
    assert await irq_level(tb) == 1, "irq_o low with a status waiting"
    await tb.write(IRQ_STATUS, IRQ_STATUS_READY)
    assert await tb.read(IRQ_STATUS) == IRQ_STATUS_READY, "STATUS_READY cleared by a write"
    await tb.pop_statuses()
    assert await tb.read(IRQ_STATUS) == 0
    assert await irq_level(tb) == 0, "irq_o high after the status was popped"

    # counters clear on any write
    assert await tb.read(CNT_JOBS) == 1
    assert await tb.read(CNT_REFUSED) == 1
    await tb.write(CNT_JOBS, 0x55)
    await tb.write(CNT_REFUSED, 0)
    assert await tb.read(CNT_JOBS) == 0
    assert await tb.read(CNT_REFUSED) == 0
    tb.check()


@cocotb.test()
async def abort(dut):
    """Abort while idle, loading, decoding, and in output with backpressure and a full queue."""
    tb = Tb(dut, seed=912, watchdog_cycles=400_000)
    await tb.start()

    # idle: no effect
    await tb.abort()
    await tb.cycles(50)
    assert await tb.pop_statuses() == 0, "abort while idle posted a status"
    job = tb.make_job(make_ctx(36, tb.new_tag(), tb.rng, iterations=2))
    await tb.run_jobs([job])
    await finish(tb)

    # loading: the rest of the burst is dropped, and the queued jobs go with it
    tb.set_input_gaps(0.8)
    loading = tb.make_job(make_ctx(600, tb.new_tag(), tb.rng, iterations=2, **RATE_HALF))
    queued = [tb.make_job(make_ctx(40, tb.new_tag(), tb.rng)) for _ in range(2)]
    for job in (loading, *queued):
        await tb.push(job)
    tb.send_burst(loading)
    await tb.wait_state(lambda fields: fields["loading"], what="loading")
    await tb.cycles(100)
    discarded = await tb.read(CNT_DISCARDED)
    await tb.abort()
    for job in (loading, *queued):
        tb.model.dropped(job, aborted=1)
    after = tb.make_job(make_ctx(48, tb.new_tag(), tb.rng, iterations=2))
    await tb.push(after)
    tb.model.fill(after)
    tb.send_burst(after)
    await finish(tb)
    tb.set_input_gaps(0)
    assert await tb.read(CNT_DISCARDED) == discarded, "tail of an aborted burst counted"

    # decoding: the job in decode, the one loaded behind it and a queued one are dropped
    decoding = tb.make_job(make_ctx(400, tb.new_tag(), tb.rng, iterations=6))
    loaded = tb.make_job(make_ctx(100, tb.new_tag(), tb.rng, iterations=2))
    waiting = tb.make_job(make_ctx(40, tb.new_tag(), tb.rng))
    await tb.push(decoding)
    tb.send_burst(decoding)
    await tb.wait_state(lambda fields: fields["decoding"], what="decoding")
    await tb.push(loaded)
    tb.send_burst(loaded)
    await tb.push(waiting)
    await tb.cycles(200)
    assert (await tb.state())["decoding"], "first job no longer decoding at the abort"
    await tb.abort()
    for job in (decoding, loaded, waiting):
        tb.model.dropped(job, aborted=1)
    await tb.drain()
    tb.check(exchange=False)
    tb.forget()
    after = tb.make_job(make_ctx(48, tb.new_tag(), tb.rng, iterations=2))
    await tb.run_jobs([after])
    await finish(tb)

    # output held by backpressure, the next job decoding and the queue full
    tb.dec_sink.pause = True
    output = tb.make_job(make_ctx(64, tb.new_tag(), tb.rng, iterations=2))
    decoding = tb.make_job(make_ctx(800, tb.new_tag(), tb.rng, iterations=6))
    for job in (output, decoding):
        await tb.push(job)
        tb.model.fill(job)
        tb.send_burst(job)
    while not int(dut.m_axis_dec_tvalid.value):
        await RisingEdge(dut.m_axis_dec_tvalid)
    await tb.wait_state(lambda fields: fields["decoding"], what="second job decoding")
    queued = []
    while True:
        job = Job(ctx=make_ctx(40, tb.new_tag(), tb.rng, iterations=1))
        full = ((await tb.read(STATE)) & 0x7F) == 64
        await tb.push(job, refused=full)
        if full:
            break
        queued.append(job)
        assert len(queued) <= 70, "queue never full"
    assert (await tb.state())["decoding"], "second job no longer decoding at the abort"
    await tb.abort()
    tb.model.dropped(decoding, aborted=1)
    for job in queued:
        tb.model.dropped(job, aborted=1)
    await tb.cycles(200)
    tb.dec_sink.pause = False
    await tb.drain()
    tb.check(exchange=False)
    tb.forget()
    after = tb.make_job(make_ctx(52, tb.new_tag(), tb.rng, iterations=2))
    await tb.run_jobs([after])
    await finish(tb)


@cocotb.test()
async def reset_mid_burst(dut):
    """Reset in mid-burst with an access held over it, then the stale tail and a reused tag."""
    tb = Tb(dut, seed=923, watchdog_cycles=200_000)
    await tb.start()
    tb.set_input_gaps(0.5)

    cut = tb.make_job(make_ctx(400, tb.new_tag(), tb.rng, iterations=2, **RATE_HALF))
    await tb.push(cut)
    tb.send_burst(cut)
    await tb.wait_state(lambda fields: fields["loading"], what="loading")
    await tb.cycles(40)
    tb.set_input_gaps(0)

    # an APB read started during reset completes in the first cycle after it
    resetting = cocotb.start_soon(tb.reset(cycles=6))
    await tb.cycles(3)
    assert int(dut.rst_ni.value) == 0
    held = cocotb.start_soon(tb.apb.access(False, ID))
    await resetting
    record = await held
    assert record.rdata == ID_VALUE, f"held read returned {record.rdata:#x}"
    assert record.waits > 0, "held read completed without waiting"
    assert record.cycle == tb.apb.reset_end + 1, (
        f"held read completed at cycle {record.cycle}, reset ended at {tb.apb.reset_end}")
    assert int(dut.s_axis_tvalid.value), "no stale beat offered after reset"
    tb.start_polling()
    await check_cleared(tb)

    # the stale tail is discarded and a job reusing the tag takes its own burst
    reused = tb.make_job(make_ctx(60, cut.tag, tb.rng, iterations=2))
    await tb.push(reused)
    assert reused.seq == 0
    tb.model.fill(reused)
    tb.send_burst(reused)
    await finish(tb)
    assert await tb.read(CNT_DISCARDED) == 1, "stale tail not counted as one discarded burst"

    # an access and a burst start in the first cycle after reset
    fresh = tb.make_job(make_ctx(44, tb.new_tag(), tb.rng, iterations=2))
    started = {}

    async def first_cycle():
        started["apb"] = cocotb.start_soon(tb.apb.access(False, BUILD))
        tb.send_burst(fresh)

    await tb.reset(cycles=4, on_release=first_cycle)
    record = await started["apb"]
    assert record.cycle == tb.apb.reset_end + 2 and record.waits == 0, (
        f"access after reset completed at cycle {record.cycle} with {record.waits} waits, "
        f"reset ended at {tb.apb.reset_end}")
    tb.start_polling()
    await tb.push(fresh)
    tb.model.fill(fresh)
    await finish(tb)


@cocotb.test()
async def reset_mid_decode(dut):
    """Reset in mid-decode clears every job, status and register, then a tag is reused."""
    tb = Tb(dut, seed=934, watchdog_cycles=200_000)
    await tb.start()

    decoding = tb.make_job(make_ctx(400, tb.new_tag(), tb.rng, iterations=6))
    behind = tb.make_job(make_ctx(100, tb.new_tag(), tb.rng, iterations=2))
    await tb.write(IRQ_ENABLE, IRQ_STATUS_READY)
    for job in (decoding, behind):
        await tb.push(job)
        tb.send_burst(job)
    await tb.push(tb.make_job(make_ctx(40, tb.new_tag(), tb.rng)))
    await tb.wait_state(lambda fields: fields["decoding"], what="decoding")
    await tb.source.wait()
    await tb.cycles(300)
    assert (await tb.state())["decoding"], "job no longer decoding at the reset"

    await tb.reset(cycles=3)
    await check_cleared(tb)
    tb.start_polling()
    await tb.cycles(100)
    assert not tb.dec_frames and not tb.statuses, "output of a job from before the reset"

    again = tb.make_job(make_ctx(400, decoding.tag, tb.rng, iterations=2))
    await tb.run_jobs([again])
    assert again.seq == 0
    await finish(tb)


@cocotb.test()
async def status_backlog(dut):
    """With nobody popping, the status FIFO fills and the output stage waits; nothing is lost."""
    tb = Tb(dut, seed=945, watchdog_cycles=100_000)
    await tb.start(poll=False)

    jobs = [tb.make_job(make_ctx(n, tb.new_tag(), tb.rng, iterations=1))
            for n in (16, 20, 24, 32, 36, 40, 44, 48, 52) * 2]
    for job in jobs:
        await tb.push(job)
        tb.model.fill(job)
        tb.send_burst(job)
    await tb.wait_state(lambda fields: fields["status"] == 16, what="status FIFO full")
    await tb.cycles(500)
    fields = await tb.state()
    assert fields["status"] == 16, f"status level {fields['status']} with {len(jobs)} jobs done"
    assert fields["output"] or fields["decoding"], f"output stage idle with work left: {fields}"
    assert len(tb.dec_frames) < len(jobs), "every job finished with the status FIFO full"
    tb.start_polling()
    await finish(tb)
    assert await tb.read(CNT_JOBS) == len(jobs)


# PYTEST

def run(testcase):
    tb_lib.run_top("w1", "test_top_control", testcase)


def test_registers():
    run("registers")


def test_abort():
    run("abort")


def test_reset_mid_burst():
    run("reset_mid_burst")


def test_reset_mid_decode():
    run("reset_mid_decode")


def test_status_backlog():
    run("status_backlog")
