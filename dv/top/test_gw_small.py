import cocotb
from cocotb.triggers import RisingEdge

import test_gw_control
import test_gw_errors
import test_gw_jobs
from gw_lib import ARID_INPUT, BEAT_BYTES, DECERR, OKAY, SLVERR, GwTb, dma, model
from tb_lib import RATE_HALF_MASK, make_ctx
from test_gw_errors import (busy_memory, check_port_settled, check_read_limits, input_beats_read,
                            natural_bursts, offer_mark, small_ctx, soft_count)

WINDOWS = 2
RATE_HALF = dict(mask=RATE_HALF_MASK[0], mask_len=RATE_HALF_MASK[1])


# GATEWAY TESTS AT TWO WINDOWS

# The gateway tests take W from the build and size their jobs to it. Throughput and latency
# are left out, because their targets belong to the 16-window build.
first_jobs = test_gw_jobs.first_jobs
random_jobs = test_gw_jobs.random_jobs
back_to_back = test_gw_jobs.back_to_back
ring_wrap_256 = test_gw_jobs.ring_wrap_256
ring_refill = test_gw_jobs.ring_refill
status_order = test_gw_jobs.status_order
counters = test_gw_jobs.counters
abort_rejected_in_setup = test_gw_jobs.abort_rejected_in_setup
desc_read_error = test_gw_errors.desc_read_error
r9_read_error_mid_burst = test_gw_errors.r9_read_error_mid_burst
write_errors = test_gw_errors.write_errors
ring_registers = test_gw_control.ring_registers
ring_enable_unsized = test_gw_control.ring_enable_unsized
s2_rejected_descriptor = test_gw_control.s2_rejected_descriptor
desc_lengths = test_gw_control.desc_lengths
post_clear = test_gw_control.post_clear
status_fifo_full = test_gw_control.status_fifo_full
s5_quiesce_before_reset = test_gw_control.s5_quiesce_before_reset
abort_mid_load = test_gw_control.abort_mid_load
abort_mid_decode = test_gw_control.abort_mid_decode
abort_random = test_gw_control.abort_random
reset_mid_traffic = test_gw_control.reset_mid_traffic


# INPUT READ ERRORS

async def watch_loader_input(tb, beats):
    """Handshakes between the input reader and the loader, as (last, error, short)."""
    top = tb.dut.u_dut
    while True:
        await RisingEdge(tb.dut.clk_i)
        if int(top.soft_tvalid.value) and int(top.soft_tready.value):
            beats.append((int(top.soft_tlast.value), int(top.soft_terror.value),
                          int(top.soft_tshort.value)))


@cocotb.test()
async def input_read_errors(dut):
    """Input read errors in mid-burst and on the first and last beat, with jobs that fit W = 2."""
    tb = GwTb(dut, seed=1404, watchdog_cycles=300_000)
    await tb.start()
    busy_memory(tb, read=(8, 40))
    offers_since = offer_mark(tb)
    await tb.setup_ring(16)
    loader_beats = []
    cocotb.start_soon(watch_loader_input(tb, loader_beats))

    # Every length is at least K, so no beat into the loader may carry the short flag.
    long_ctx = make_ctx(1024, 0, tb.rng, windows=tb.windows, iterations=1, **RATE_HALF)
    count = soft_count(tb, long_ctx)
    assert count, "the long context is not legal at this window count"
    middle = tb.make_job(long_ctx, "random", length=count + 100, note="SLVERR in mid-burst, long")
    first = tb.make_job(long_ctx, "random", note="DECERR on the first beat")
    last = tb.make_job(small_ctx(tb, n=160, **RATE_HALF), "random", note="SLVERR on the last beat")
    jobs = [tb.make_job(small_ctx(tb, n=100), note="before"), middle,
            tb.make_job(small_ctx(tb), note="between"), first, last,
            *(tb.make_job(small_ctx(tb), note="after") for _ in range(2))]

    beats = dma.beat_span(middle.desc.in_addr, count)
    burst = next(burst for burst in natural_bursts(beats)[3:] if len(burst) >= 3)
    victims = [(middle, burst[len(burst) // 2], SLVERR),
               (first, dma.beat_span(first.desc.in_addr, 1)[0], DECERR),
               (last, dma.beat_span(last.desc.in_addr, last.desc.in_len)[-1], SLVERR)]
    for job, addr, resp in victims:
        tb.mem.add_error("r", addr, addr + BEAT_BYTES, resp, ids=(ARID_INPUT,))

    await tb.run_jobs(jobs)
    await tb.drain()
    tb.fill()
    tb.check()

    for job, addr, resp in victims:
        fields = model.unpack_status(job.status)
        assert fields["read_error"] and not fields["input_short"] and not fields["input_long"], (
            f"model gives {fields} for the victim ({job.note})")
        failed = [beat for beat in input_beats_read(tb, job) if beat.resp != OKAY]
        assert len(failed) == 1 and failed[0].addr == addr and failed[0].resp == resp, (
            f"seed {tb.seed}: {job.note}: failing beats "
            f"{[(hex(beat.addr), beat.resp) for beat in failed]}")
    check_port_settled(tb, tb.since)
    check_read_limits(tb, tb.since, offers_since)

    errors = [beat for beat in loader_beats if beat[1]]
    assert len(errors) == len(victims), (
        f"seed {tb.seed}: {len(errors)} error beats into the loader, expected {len(victims)}")
    assert all(tlast for tlast, _, _ in errors), "an error beat into the loader without TLAST"
    shorts = sum(short for _, _, short in loader_beats)
    assert not shorts, f"seed {tb.seed}: {shorts} beats into the loader flagged short"


# The mutant rows of the DMA read side run the first list.
TESTCASES = ["first_jobs", "ring_wrap_256", "ring_refill", "desc_read_error", "ring_registers",
             "desc_lengths", "post_clear", "status_fifo_full", "input_read_errors"]
CONTROL_CASES = ["s2_rejected_descriptor", "s5_quiesce_before_reset", "abort_mid_load",
                 "abort_mid_decode", "abort_random", "reset_mid_traffic"]
JOB_CASES = ["random_jobs", "back_to_back", "status_order", "counters", "abort_rejected_in_setup",
             "r9_read_error_mid_burst", "write_errors"]


# PYTEST

def run(testcases):
    # The build sits under sim/ with the unit builds, where the mutant runner looks for it.
    from common.runner import run as run_build
    run_build(f"gw{WINDOWS}", "tb_gateway", "test_gw_small", sources=["dv/top/tb/tb_gateway.sv"],
              flist="rtl/gateway.f", parameters={"Windows": WINDOWS}, testcase=testcases)


def test_gw_small():
    run(TESTCASES)


def test_gw_small_control():
    run(CONTROL_CASES)


def test_gw_small_jobs():
    run(JOB_CASES)
