import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import run


async def reset(dut, cycles=3):
    dut.rst_ni.value = 0
    dut.req_i.value = 0
    await ClockCycles(dut.clk_i, cycles)
    dut.rst_ni.value = 1


async def start(dut):
    # Reset goes low before the first clock edge, as the assertions sample from it.
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await reset(dut)


class Reference:
    """Round robin that searches from the requester after the last grant."""

    def __init__(self, size):
        self.size = size
        self.next = 0

    def grant(self, requests):
        for step in range(self.size):
            index = (self.next + step) % self.size
            if requests >> index & 1:
                self.next = (index + 1) % self.size
                return index
        return None


async def step(dut, reference, requests):
    dut.req_i.value = requests
    await ReadOnly()
    expected = reference.grant(requests)
    grant = int(dut.gnt_o.value)
    if expected is None:
        assert grant == 0, f"grant {grant:#x} without request"
    else:
        assert grant == 1 << expected, f"grant {grant:#x} for {requests:#x}, expected {expected}"
        assert int(dut.gnt_idx_o.value) == expected, "grant index differs from grant"
    await RisingEdge(dut.clk_i)
    return expected


@cocotb.test()
async def random_requests(dut):
    """Requests held until granted, against the reference and the N - 1 wait bound."""
    await start(dut)
    size = int(dut.N.value)
    reference = Reference(size)
    pending = 0
    waited = [0] * size
    grants = [0] * size

    for cycle in range(3000):
        if cycle == 1500:
            await reset(dut, cycles=2)
            reference = Reference(size)
            pending = 0
            waited = [0] * size
        pending |= random.getrandbits(size) & random.getrandbits(size)
        granted = await step(dut, reference, pending)
        for index in range(size):
            if pending >> index & 1:
                waited[index] = 0 if index == granted else waited[index] + 1
                assert waited[index] < size, f"requester {index} waited {waited[index]} cycles"
        if granted is not None:
            pending &= ~(1 << granted)
            grants[granted] += 1

    assert min(grants) > 100, f"grants per requester {grants}"


@cocotb.test()
async def all_requesting(dut):
    """With every request held, grants rotate through all requesters in order."""
    await start(dut)
    size = int(dut.N.value)
    reference = Reference(size)
    order = [await step(dut, reference, (1 << size) - 1) for _ in range(4 * size)]
    assert order == [index % size for index in range(4 * size)], f"grant order {order}"


@pytest.mark.parametrize("size", [1, 2, 5, 16])
def test_rr_arb(size):
    run(
        name=f"rr_arb_{size}",
        toplevel="tb_rr_arb",
        test_module="test_rr_arb",
        flist=None,
        sources=["rtl/gr_rr_arb.sv", "dv/units/tb/tb_rr_arb.sv"],
        parameters={"N": size},
        seed=7,
    )
