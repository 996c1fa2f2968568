import cocotb
import numpy as np
import pytest
from cocotb.triggers import RisingEdge

import ldpc_lib
from ldpc_lib import LdpcTb, codes, cycles_now, frame_beats, regs


async def wait_taken(tb, count, limit=20_000):
    start = cycles_now()
    while len(tb.source.taken) < count:
        await RisingEdge(tb.dut.clk_i)
        assert cycles_now() - start <= limit, f"{len(tb.source.taken)} of {count} beats taken"


async def check_idle_after_reset(tb):
    """Every register back at its reset value and every code slot EMPTY."""
    await tb.read_check(regs.STATE, 0, "STATE after reset")
    for addr in (regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.CTX_JOB, regs.CTX_MINSUM, regs.CNT_JOBS,
                 regs.CNT_REFUSED, regs.CNT_DISCARDED, regs.CNT_EARLY, regs.CODE_SEL,
                 regs.CODE_SLOTS):
        await tb.read_check(addr, 0)
    for slot in range(regs.CODE_SLOT_COUNT):
        await tb.write(regs.CODE_SEL, slot)
        await tb.read_check(regs.CODE_STATE, 0, f"CODE_STATE of slot {slot} after reset")
        await tb.read_check(regs.CODE_DESC, 0, f"CODE_DESC of slot {slot} after reset")
    await tb.write(regs.CODE_SEL, 0)
    await tb.read(regs.STAT_POP, expect_error=True)


@cocotb.test()
async def abort_cases(dut):
    """Abort while idle, loading, decoding with queued and retired jobs, and after decoding."""
    tb = LdpcTb(dut, seed=501, watchdog_cycles=300_000)
    await tb.start()
    rng = np.random.default_rng(501)
    await tb.load_code(0, codes.reference_code("1/2"))
    await tb.load_code(1, codes.random_code(rng, z=10, nb=6, mb=2))

    # idle: no effect
    await tb.abort()
    await tb.cycles(50)
    assert (await tb.state()) == {"queue": 0, "status": 0, "loading": 0, "decoding": 0,
                                  "output": 0}
    await tb.check_counters()

    # loading: the rest of the frame is dropped without a count
    loading = tb.make_job(0, "noisy", iterations=4)
    await tb.push(loading)
    tb.send_frame(loading)
    await wait_taken(tb, 100)
    await tb.abort()
    tb.expect_aborted(loading)
    after = tb.make_job(1, "noisy", iterations=3)
    await tb.push(after)
    tb.expect(after)
    tb.send_frame(after)
    await tb.drain()
    tb.check()
    await tb.check_counters()
    tb.forget()

    # decoding, with a retired, a rejected, a loaded and a queued job
    missing = tb.make_job(1, "noisy", iterations=2)
    decoding = tb.make_job(0, "noisy", iterations=20)
    rejected = tb.make_job(1, "noisy", iterations=2, scale=0)
    loaded = tb.make_job(1, "noisy", iterations=30)
    queued = tb.make_job(1, "noisy", iterations=2)
    for job in (missing, decoding, rejected, loaded, queued):
        await tb.push(job)
    tb.expect_status_only(missing, input_missing=True)
    tb.expect(decoding)
    tb.expect_status_only(rejected, config_error=True)
    tb.expect(loaded)
    tb.send_frame(decoding)
    tb.send_frame(loaded)
    await tb.source.wait_idle()
    await tb.wait_writebacks(decoding.tag, 200)

    # a push two edges after the abort write, the earliest on one APB port
    after = tb.make_job(1, "noisy", iterations=3)
    await tb.write(regs.CTX_JOB, regs.ctx_job(after.slot, after.iterations, False, after.tag))
    await tb.write(regs.CTX_MINSUM, regs.ctx_minsum(after.scale, after.offset))
    await tb.stop_polling()
    abort = await tb.apb.access_exact(True, regs.CTRL, 1)
    push = await tb.apb.access_exact(True, regs.CTX_PUSH, 0, setup_cycle=abort.cycle + 1,
                                     immediate=True)
    assert push.cycle == abort.cycle + 2 and not push.slverr, f"push {push}, abort {abort}"
    tb.start_polling()
    for job in (decoding, loaded, queued):
        tb.expect_aborted(job)
    after.seq = tb.seq
    tb.seq = (tb.seq + 1) & 0xFF
    after.code = tb.slot_codes[after.slot]
    tb.jobs.append(after)
    tb.expect(after)
    tb.send_frame(after)
    await tb.drain()
    tb.check()
    await tb.check_counters()
    tb.forget()

    # a job that finished decoding completes with its output held
    tb.sink.set_hold(True)
    done = tb.make_job(1, "noisy", iterations=2)
    await tb.push(done)
    tb.expect(done)
    tb.send_frame(done)
    await tb.wait_writebacks(done.tag, len(done.trace))
    await tb.cycles(20)
    running = tb.make_job(0, "noisy", iterations=10)
    await tb.push(running)
    tb.expect(running)
    tb.send_frame(running)
    await tb.source.wait_idle()
    await tb.wait_writebacks(running.tag, 50)
    await tb.abort()
    tb.expect_aborted(running)
    await tb.cycles(100)
    tb.sink.set_hold(False)
    await tb.drain()
    tb.check()
    await tb.check_counters()


def keep_tail(source):
    """Leave only the rest of the frame cut by reset in the input queue."""
    tail = []
    for beat in source.queue:
        tail.append(beat)
        if beat[2]:
            break
    source.queue.clear()
    source.queue.extend(tail)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with a frame loading, frames decoding, output pending and a code half loaded."""
    tb = LdpcTb(dut, seed=502, watchdog_cycles=300_000)
    await tb.start()
    rng = np.random.default_rng(502)
    big = codes.reference_code("1/2")
    small = codes.random_code(rng, z=10, nb=6, mb=2)
    await tb.load_code(0, big)
    await tb.load_code(1, small)

    tb.sink.set_hold(True)
    jobs = [tb.make_job(1, "noisy", iterations=2), tb.make_job(0, "noisy", iterations=20),
            tb.make_job(0, "noisy", iterations=20), tb.make_job(0, "noisy", iterations=8)]
    for job in jobs:
        await tb.push(job)
        tb.send_frame(job)
    await wait_taken(tb, small.sent // 8 + 1 + big.sent // 8 + 100)
    await tb.select(3)
    for column, shift, last in big.entries[:30]:
        await tb.write(regs.CODE_ENTRY, regs.code_entry(column, shift, last))

    await tb.reset()
    keep_tail(tb.source)
    tb.sink.set_hold(False)
    await tb.cycles(200)
    assert not tb.sink.frames and not tb.sink.current, "output beat after reset"
    await check_idle_after_reset(tb)

    # the tail of the cut frame waits for a job, then is discarded as one frame
    await tb.load_code(2, small)
    job = tb.make_job(2, "noisy", iterations=3)
    await tb.push(job)
    tb.expect(job)
    tb.send_frame(job)
    tb.discarded += 1
    tb.start_polling()
    await tb.drain()
    tb.check()
    await tb.check_counters()


@cocotb.test()
async def reset_sweep(dut):
    """Resets at spread points of mixed traffic, each followed by a fresh load and job."""
    tb = LdpcTb(dut, seed=504, watchdog_cycles=300_000)
    await tb.start()
    rng = np.random.default_rng(504)
    big = codes.reference_code("3/4")
    small = codes.random_code(rng, z=13, nb=7, mb=3, p=1)
    for delay in (30, 250, 600, 1100, 1700, 2600):
        await tb.load_code(0, big)
        await tb.load_code(1, small)
        tb.source.gap = 0.2
        tb.sink.busy = 0.5
        jobs = [tb.make_job(1, "noisy", iterations=3), tb.make_job(0, "noisy", iterations=6),
                tb.make_job(1, "noisy", iterations=2, early_stop=True),
                tb.make_job(0, "noisy", iterations=4)]
        for job in jobs:
            await tb.push(job)
            tb.send_frame(job)
        await tb.cycles(delay)

        await tb.reset()
        keep_tail(tb.source)
        tail = len(tb.source.queue) > 0
        await tb.cycles(100)
        assert not tb.sink.frames and not tb.sink.current, f"output after a reset at {delay}"
        await tb.read_check(regs.STATE, 0, f"STATE after a reset at {delay}")
        await tb.read_check(regs.CODE_SLOTS, 0, f"CODE_SLOTS after a reset at {delay}")

        await tb.load_code(1, small)
        job = tb.make_job(1, "noisy", iterations=3)
        await tb.push(job)
        tb.expect(job)
        tb.send_frame(job)
        tb.discarded += int(tail)
        tb.start_polling()
        await tb.drain()
        tb.check()
        await tb.check_counters()


@cocotb.test()
async def first_cycle_after_reset(dut):
    """Accesses and a frame in the first cycle after reset, and an access held over reset."""
    tb = LdpcTb(dut, seed=503, watchdog_cycles=100_000)
    await tb.start(poll=False)
    rng = np.random.default_rng(503)

    # an access started in reset completes in the first cycle after it
    held = {}

    async def read_in_reset():
        held["record"] = await tb.apb.access_exact(False, regs.ID, immediate=True)

    await tb.reset(during=read_in_reset)
    record = held["record"]
    assert record.cycle == tb.reset_end + 1 and record.waits > 0, (
        f"held access completed at edge {record.cycle} after {record.waits} waits, reset ended "
        f"at edge {tb.reset_end}")
    assert record.rdata == regs.ID_VALUE and not record.slverr

    # a write in the first cycle takes effect
    async def select_slot():
        held["record"] = await tb.apb.access_exact(True, regs.CODE_SEL, 5, immediate=True)

    await tb.reset(on_release=select_slot)
    assert held["record"].cycle == tb.reset_end + 1 and not held["record"].slverr
    await tb.read_check(regs.CODE_SEL, 5, "CODE_SEL written in the first cycle")

    # a push of the cleared context in the first cycle: slot 0 EMPTY, so CONFIG_ERROR
    async def push_cleared():
        held["record"] = await tb.apb.access_exact(True, regs.CTX_PUSH, 0, immediate=True)

    await tb.reset(on_release=push_cleared)
    assert held["record"].cycle == tb.reset_end + 1 and not held["record"].slverr
    job = tb.make_job(0, None, tag=0, iterations=0, scale=0)
    job.seq = 0
    tb.seq = 1
    tb.jobs.append(job)
    tb.expect_status_only(job, config_error=True)
    await tb.drain()
    tb.check()

    # a frame offered from reset on loads into a job pushed afterwards
    async def offer_frame():
        tb.source.send(frame_beats(frame_job.soft, frame_job.tag, tb.rng))

    code = codes.random_code(rng, z=9, nb=5, mb=2)
    await tb.load_code(0, code)
    frame_job = tb.make_job(0, "noisy", iterations=3)
    await tb.reset(during=offer_frame)
    await tb.load_code(0, code)
    frame_job.code = code
    await tb.push(frame_job)
    tb.expect(frame_job)
    await tb.drain()
    tb.check()
    await tb.check_counters()


# PYTEST

TESTS = ["abort_cases", "reset_mid_traffic", "reset_sweep", "first_cycle_after_reset"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ldpc_abort(testcase):
    ldpc_lib.run("test_ldpc_abort", testcase)
