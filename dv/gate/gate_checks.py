import os
import time

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import dmd_lib
import gw_lib
import tb_lib
from tb_lib import RATE_HALF_MASK, cycles_now, make_ctx

# Windows of a decoder netlist, or the testbench build of a demodulator netlist
WINDOWS = int(os.environ.get("GR_GATE_WINDOWS", "0"))
DEMOD_BUILD = os.environ.get("GR_GATE_BUILD", "")

# Control outputs that must be known once reset ends
PAYLOAD_CONTROLS = ("apb_pready", "apb_pslverr", "irq_o", "s_axis_tready", "m_axis_dec_tvalid",
                    "m_axis_enc_tvalid")
GATEWAY_CONTROLS = ("apb_pready", "apb_pslverr", "irq_o", "axi_awvalid", "axi_wvalid",
                    "axi_bready", "axi_arvalid", "axi_rready")
DEMOD_CONTROLS = ("apb_pready", "apb_pslverr", "irq_o", "s_axis_tready", "m_axis_tvalid")

# Inputs held at zero from time zero, before the drivers of the testbench take them over
APB_INPUTS = ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb",
              "apb_pprot")
PAYLOAD_INPUTS = APB_INPUTS + ("s_axis_tvalid", "s_axis_tdata", "s_axis_tuser", "s_axis_tlast",
                               "m_axis_dec_tready", "m_axis_enc_tready")
GATEWAY_INPUTS = APB_INPUTS + ("axi_awready", "axi_wready", "axi_bvalid", "axi_bid", "axi_bresp",
                               "axi_arready", "axi_rvalid", "axi_rid", "axi_rdata", "axi_rresp",
                               "axi_rlast")
DEMOD_INPUTS = APB_INPUTS + ("s_axis_tvalid", "s_axis_tdata", "s_axis_tid", "s_axis_tuser",
                             "m_axis_tready")

JOB = dict(iterations=2, scale=12, log_map=1, crc_mode=1, early_stop=0,
           mask=RATE_HALF_MASK[0], mask_len=RATE_HALF_MASK[1])
RESET_CYCLES = 5
EDGES_CHECKED = 4
WATCHDOG_CYCLES = 30_000


def unknown(dut, names):
    """The outputs among names that read anything but 0 or 1 on some bit."""
    return [name for name in names if set(str(getattr(dut, name).value)) - set("01")]


async def check_x_start(dut, names, inputs):
    """Before any clock edge or reset, at least one listed output must read X or Z.

    Otherwise the netlist did not start from X, and the check after reset would prove nothing.
    The inputs are driven to zero first, so only the state of the netlist is unknown.
    """
    for name in inputs:
        getattr(dut, name).value = 0
    await Timer(1, "ns")
    before = unknown(dut, names)
    assert before, f"no X start: {', '.join(names)} all known before reset"
    dut._log.info("unknown before reset: %s", ", ".join(before))

    # Reset is asserted before the clock starts, because the stream drivers of the testbench
    # cannot read an X ready or valid at a clock edge. It clears the outputs asynchronously.
    dut.rst_ni.value = 0
    await Timer(1, "ns")


async def check_reset_release(dut, names):
    """Hold reset a few cycles, release it and check names at each of the next edges."""
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for edge in range(1, EDGES_CHECKED + 1):
        await RisingEdge(dut.clk_i)
        left = unknown(dut, names)
        assert not left, (f"{', '.join(left)} unknown at edge {edge} after reset: "
                          + ", ".join(f"{name}={getattr(dut, name).value}" for name in left))
    dut._log.info("known at %d edges after reset: %s", EDGES_CHECKED, ", ".join(names))


async def watch_release(dut, names, failures):
    """Record the unknown names at each of the first edges after reset is released.

    The demodulator's testbench releases reset itself, so this runs beside it.
    """
    await RisingEdge(dut.rst_ni)
    for edge in range(1, EDGES_CHECKED + 1):
        await RisingEdge(dut.clk_i)
        left = unknown(dut, names)
        if left:
            failures.append(f"{', '.join(left)} unknown at edge {edge} after reset: "
                            + ", ".join(f"{name}={getattr(dut, name).value}" for name in left))
    dut._log.info("checked at %d edges after reset: %s", EDGES_CHECKED, ", ".join(names))


def record_speed(tb, name, started, first_cycle):
    seconds = time.monotonic() - started
    cycles = cycles_now() - first_cycle
    size = {"build": DEMOD_BUILD} if DEMOD_BUILD else {"windows": WINDOWS}
    tb.record(name, {**size, "cycles": cycles, "seconds": round(seconds, 1),
                     "cycles_per_second": round(cycles / seconds, 2)})


@cocotb.test()
async def payload_job(dut):
    """Reset from X, then one job decoded and re-encoded, against the model."""
    await check_x_start(dut, PAYLOAD_CONTROLS, PAYLOAD_INPUTS)
    started = time.monotonic()
    tb = tb_lib.Tb(dut, seed=4801, windows=WINDOWS, watchdog_cycles=WATCHDOG_CYCLES)
    first_cycle = cycles_now()
    await check_reset_release(dut, PAYLOAD_CONTROLS)

    await tb.start()
    ctx = make_ctx(48, tb.new_tag(), tb.rng, windows=WINDOWS, reencode=1, **JOB)
    job = tb.make_job(ctx, "noisy", sigma=0.8)
    await tb.run_jobs([job], ahead=1)
    await tb.drain()
    assert job.dec_beats and job.enc_beats, "the model expects no decoded or encoded frame"
    tb.check(exchange=False)
    record_speed(tb, "gate_payload", started, first_cycle)


@cocotb.test()
async def gateway_job(dut):
    """Reset from X, then one descriptor decoded through the ring, against the model."""
    await check_x_start(dut, GATEWAY_CONTROLS, GATEWAY_INPUTS)
    started = time.monotonic()
    tb = gw_lib.GwTb(dut, seed=4802, windows=WINDOWS, watchdog_cycles=WATCHDOG_CYCLES)
    first_cycle = cycles_now()
    await check_reset_release(dut, GATEWAY_CONTROLS)

    await tb.start()
    await tb.setup_ring(4)
    job = tb.make_job(make_ctx(48, 0, tb.rng, windows=WINDOWS, **JOB), "noisy", sigma=0.8)
    await tb.run_jobs([job])
    await tb.drain()
    tb.fill()
    assert job.expect.decoded, "the model does not decode the job"
    tb.check(exchange=False)
    record_speed(tb, "gate_gateway", started, first_cycle)


# One QPSK burst on carrier 0 at 8 Msample/s, early in the count to keep the run short
DEMOD_BURST = dict(half_window=4, preamble=0, modulation=0, data_symbols=32, llr_scale=16,
                   esn0_db=16.0)
DEMOD_START = 64
DEMOD_PREAMBLES = (4, 4, 4, 4)
DEMOD_TAIL = 48  # samples after the burst and its window


def demod_scene(tb):
    """The burst, its plan entry and the settings, with the model told of each."""
    scene = dmd_lib.Scene(tb, dmd_lib.scene_settings(tb.rng, preamble_segments=DEMOD_PREAMBLES),
                          {0: 8.0})
    plan = scene.add(0, DEMOD_START, **DEMOD_BURST)
    return scene, plan


async def demod_run(tb, scene, plan):
    await scene.setup()
    scene.build(dmd_lib.cycles_now() + 16, lengths={0: scene.burst_end(plan) + DEMOD_TAIL})
    await tb.run_plans()
    board = await tb.finish()
    entry = next(entry for entry in tb.model.entries if entry.accepted)
    outcomes = [(outcome.name, outcome.output) for outcome in entry.outcomes]
    assert outcomes == [("DETECTED", "full")], f"the model predicts {outcomes}"
    assert board.results() == {"DETECTED": 1}, f"results {board.results()}"
    expected = len(entry.outcomes[0].beats)
    assert expected and len(tb.beats) == expected, f"{len(tb.beats)} beats, expected {expected}"
    assert tb.beats[-1][1].last, "no TLAST on the last beat"
    return board


@cocotb.test()
async def demod_burst(dut):
    """Reset from X, then one burst demodulated, against the model."""
    await check_x_start(dut, DEMOD_CONTROLS, DEMOD_INPUTS)
    failures = []
    watcher = cocotb.start_soon(watch_release(dut, DEMOD_CONTROLS, failures))
    started = time.monotonic()
    tb = dmd_lib.DemodTb(dut, DEMOD_BUILD, seed=4803, watchdog_cycles=WATCHDOG_CYCLES)
    first_cycle = dmd_lib.cycles_now()
    await tb.reset()
    await tb.cycles(EDGES_CHECKED)
    assert watcher.done(), "reset release not watched"
    assert not failures, "; ".join(failures)

    scene, plan = demod_scene(tb)
    await demod_run(tb, scene, plan)
    record_speed(tb, "gate_demod", started, first_cycle)
