import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

import dmd_lib
from dmd_lib import DemodTb, Scene, regs, scene_settings

PATTERNS = (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A)


async def check_reset_values(tb):
    """Every register reads its reset value, and the FIFOs and counters are empty."""
    cfg = tb.cfg
    await tb.read_check(regs.ID, regs.ID_VALUE, "ID")
    await tb.read_check(regs.BUILD, cfg.build_word, "BUILD")
    for addr, (_, value) in regs.rw_registers(cfg).items():
        await tb.read_check(addr, value)
    for addr in (regs.IRQ_STATUS, regs.STATE, regs.RATE_ERROR, regs.SF_FLAGS, regs.PLAN_LEVEL0,
                 regs.PLAN_LEVEL1, regs.CNT_REFUSED, *(regs.cnt_result(r) for r in range(7)),
                 *(regs.STATUS_0 + 4 * k for k in range(4))):
        await tb.read_check(addr, 0)
    for carrier in range(regs.MAX_CARRIERS):
        for base in (regs.SF_COUNT, regs.SAMPLE_COUNT, regs.NOISE_FLOOR):
            await tb.read_check(base + 4 * carrier, 0)
    assert int(tb.dut.irq_o.value) == 0, "irq_o high after reset"
    await tb.write(regs.STATUS_POP, 0, expect_error=True)


@cocotb.test()
async def registers(dut):
    """Reset values, read-back masks, refused accesses and per-carrier blocks."""
    build = cocotb.plusargs.get("build", "c16")
    tb = DemodTb(dut, build, seed=11, watchdog_cycles=60_000)
    await tb.reset()
    await check_reset_values(tb)
    cfg = tb.cfg

    # read-back of every plain register
    for pattern in PATTERNS:
        for addr in regs.rw_registers(cfg):
            await tb.write(addr, pattern)
            await tb.read_check(addr)

    # read data is driven only in the access phase of a successful read
    for addr, value in ((regs.ID, regs.ID_VALUE), (regs.BUILD, cfg.build_word)):
        await tb.read_check(addr, value, "read before the idle check")
        for _ in range(3):
            await tb.cycles(1)
            assert int(dut.apb_prdata.value) == 0, "PRDATA not zero outside a read access"

    # read-only registers ignore writes without an error
    for addr in (regs.ID, regs.BUILD, regs.STATE, regs.PLAN_LEVEL0, regs.PLAN_LEVEL1,
                 regs.STATUS_0, regs.STATUS_0 + 12, regs.SF_COUNT, regs.SAMPLE_COUNT + 4):
        await tb.write(addr, 0xFFFFFFFF, expect_error=False)
    await tb.read_check(regs.ID, regs.ID_VALUE, "ID after a write")
    await tb.read_check(regs.BUILD, cfg.build_word, "BUILD after a write")
    await tb.read_check(regs.STATE, 0, "STATE after a write")

    # unmapped offsets and partial strobes fail, and a failed write changes nothing
    for addr in regs.unmapped_samples():
        await tb.read(addr, expect_error=True)
        await tb.write(addr, 0x12345678, expect_error=True)
    for strb in (0x0, 0x1, 0x7, 0xE):
        await tb.write(regs.THRESHOLD, 0x1234, strb=strb, expect_error=True)
        await tb.read_check(regs.THRESHOLD, None, "THRESHOLD after a partial write")
    await tb.write(regs.STATUS_POP, 0, expect_error=True)
    # write-only registers read as zero without an error
    await tb.read_check(regs.PLAN_PUSH, 0, "PLAN_PUSH")
    await tb.read_check(regs.STATUS_POP, 0, "STATUS_POP")
    # bits 1:0 of the address are ignored
    await tb.write(regs.THRESHOLD | 2, 0x4321)
    await tb.read_check(regs.THRESHOLD | 1, 0x4321, "THRESHOLD through an unaligned address")

    # per-carrier registers past the build's carriers read zero and ignore writes
    for carrier in range(cfg.carriers, regs.MAX_CARRIERS):
        await tb.write(regs.NOISE_FLOOR + 4 * carrier, 0xDEADBEEF)
        await tb.read_check(regs.NOISE_FLOOR + 4 * carrier, 0, f"NOISE_FLOOR {carrier}")
    # a NOISE_FLOOR write loads the floor and holds it
    await tb.write(regs.NOISE_HOLD, 0)
    for carrier in range(cfg.carriers):
        await tb.write(regs.NOISE_FLOOR + 4 * carrier, 0x1000 + carrier)
        await tb.read_check(regs.NOISE_FLOOR + 4 * carrier, 0x1000 + carrier,
                            f"NOISE_FLOOR {carrier}")
    await tb.read_check(regs.NOISE_HOLD, cfg.carrier_mask, "NOISE_HOLD after the floor writes")

    # RW1C and counter registers with nothing to clear stay zero
    for addr in (regs.IRQ_STATUS, regs.RATE_ERROR, regs.SF_FLAGS, regs.CNT_REFUSED,
                 regs.cnt_result(0)):
        await tb.write(addr, 0xFFFFFFFF)
        await tb.read_check(addr, 0)
    await tb.write(regs.IRQ_ENABLE, regs.IRQ_BITS)
    await tb.cycles(2)
    assert int(dut.irq_o.value) == 0, "irq_o high with IRQ_STATUS clear"

    # a second reset restores every value
    await tb.reset()
    await check_reset_values(tb)
    tb.fail_on([])


async def first_cycle_read(tb, addr, first_cycle):
    """An APB read whose access phase is the first cycle after reset, driven by hand."""
    dut = tb.dut
    dut.apb_psel.value = 1
    dut.apb_penable.value = 0
    dut.apb_pwrite.value = 0
    dut.apb_paddr.value = addr
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.apb_penable.value = 1
    await RisingEdge(dut.clk_i)
    assert dmd_lib.cycles_now() == first_cycle
    ready = int(dut.apb_pready.value)
    value = int(dut.apb_prdata.value)
    error = int(dut.apb_pslverr.value)
    await FallingEdge(dut.clk_i)
    dut.apb_psel.value = 0
    dut.apb_penable.value = 0
    return ready, value, error


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-burst on every carrier, then a read and a sample in the first cycle."""
    build = cocotb.plusargs.get("build", "c16")
    tb = DemodTb(dut, build, seed=12, watchdog_cycles=150_000)
    await tb.reset()
    carriers = tb.cfg.carriers
    period = max(8.0, float(carriers))
    scene = Scene(tb, scene_settings(tb.rng), {carrier: period for carrier in range(carriers)})
    scene.phases = {carrier: float(carrier) for carrier in range(carriers)}
    for carrier in range(carriers):
        plan = scene.add(carrier, 400 + 7 * carrier, data_symbols=512, modulation=carrier % 3)
        scene.add(carrier, scene.next_start(plan), data_symbols=64)
    await scene.setup()
    tb.start_polling()
    scene.build(dmd_lib.cycles_now() + 8)
    pusher = cocotb.start_soon(tb.run_plans())

    # every carrier is inside its first burst's data and beats are leaving
    middle = max(int(scene.cycles[c][scene.plans[c][0].start + 2 * 8 * scene.plans[c][0].segments
                                     + 400]) for c in range(carriers))
    await tb.until(middle)
    assert tb.beats, "no beat left before the reset"
    pusher.cancel()
    await tb.stop_polling()

    # after the reset, carrier 0 sends its first sample and ID is read in the first cycle
    after = Scene(tb, scene_settings(tb.rng), {carrier: period for carrier in range(carriers)})
    after.phases = {carrier: float(carrier) for carrier in range(carriers)}
    for carrier in range(carriers):
        after.add(carrier, 300 + 3 * carrier, data_symbols=96, modulation=(carrier + 1) % 3)
    started = {}

    async def on_release(first_cycle):
        after.build(first_cycle)
        started["cycle"] = first_cycle
        started["read"] = cocotb.start_soon(first_cycle_read(tb, regs.ID, first_cycle))

    await tb.reset(on_release=on_release)
    ready, value, error = await started["read"]
    assert ready == 1 and error == 0 and value == regs.ID_VALUE, (
        f"first-cycle read of ID: PREADY {ready} PSLVERR {error} PRDATA {value:#x}")
    assert tb.input_log and tb.input_log[0][:2] == (started["cycle"], 0), (
        f"no sample of carrier 0 taken in the first cycle after reset: {tb.input_log[:2]}")
    fields = await tb.state()
    assert fields["status_level"] == 0 and fields["out_level"] == 0, (
        f"STATE after the reset: {fields}")
    assert not tb.beats, f"{len(tb.beats)} beats after the reset"
    await tb.read_check(regs.PLAN_LEVEL0, 0, "PLAN_LEVEL0 after the reset")
    await tb.read_check(regs.CARRIER_EN, 0, "CARRIER_EN after the reset")
    for code in range(regs.RESULTS):
        await tb.read_check(regs.cnt_result(code), 0, "counter after the reset")

    # the block works normally after it, counting carrier 0 from that first sample
    await after.setup()
    tb.start_polling()
    await tb.run_plans()
    await tb.finish()


# PYTEST

@pytest.mark.parametrize("build", ["c16", "c2"])
@pytest.mark.parametrize("testcase", ["registers", "reset_in_traffic"])
def test_dmd_regs(build, testcase):
    dmd_lib.run(build, "test_dmd_regs", testcase)
