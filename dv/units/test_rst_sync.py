import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

from common.runner import run


@cocotb.test()
async def assert_and_release(dut):
    """Reset and PREADY assert at once, without a clock edge, and release on the second edge."""
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 2)

    for _ in range(20):
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.rst_no.value) == 0, "released on the first edge"
        assert int(dut.ready_o.value) == 0, "PREADY released on the first edge"
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.rst_no.value) == 1, "not released on the second edge"
        assert int(dut.ready_o.value) == 1, "PREADY not released on the second edge"

        await ClockCycles(dut.clk_i, random.randrange(1, 5))
        await Timer(random.randrange(1, 9), unit="ns")
        dut.rst_ni.value = 0
        await Timer(1, unit="ps")
        assert int(dut.rst_no.value) == 0, "reset did not assert asynchronously"
        assert int(dut.ready_o.value) == 0, "PREADY did not fall asynchronously"
        await ClockCycles(dut.clk_i, random.randrange(1, 4))
        assert int(dut.rst_no.value) == 0, "reset released while the input is low"
        assert int(dut.ready_o.value) == 0, "PREADY high while the input is low"


def test_rst_sync():
    run(
        name="rst_sync",
        toplevel="gr_rst_sync",
        test_module="test_rst_sync",
        flist=None,
        sources=["rtl/gr_rst_sync.sv"],
        seed=3,
    )
