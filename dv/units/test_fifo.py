import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import run

# (name, width, depth, RAM threshold in bits)
CONFIGS = [
    ("flops_5", 16, 5, 4096),
    ("flops_1", 8, 1, 4096),
    ("ram_3", 12, 3, 0),
    ("ram_16", 16, 16, 0),
    ("ram_64x127", 127, 64, 4096),
]


async def reset(dut, cycles=3):
    dut.rst_ni.value = 0
    dut.push_valid_i.value = 0
    dut.pop_ready_i.value = 0
    await ClockCycles(dut.clk_i, cycles)
    dut.rst_ni.value = 1


async def start(dut):
    # Reset goes low before the first clock edge, as the assertions sample from it.
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await reset(dut)


class Checker:
    """Python queue beside the FIFO, checked in every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.depth = int(dut.DEPTH.value)
        self.width = int(dut.WIDTH.value)
        self.uses_ram = self.depth * self.width > int(dut.RAM_THRESHOLD_BITS.value)
        self.model = deque()
        self.waiting = 0
        self.pushes = 0
        self.pops = 0

    async def cycle(self, push_valid, push_data, pop_ready):
        dut = self.dut
        dut.push_valid_i.value = push_valid
        dut.push_data_i.value = push_data
        dut.pop_ready_i.value = pop_ready
        await ReadOnly()

        level = int(dut.level_o.value)
        push_ready = int(dut.push_ready_o.value)
        pop_valid = int(dut.pop_valid_o.value)
        assert level == len(self.model), f"level {level}, expected {len(self.model)}"
        assert push_ready == (level < self.depth), f"push_ready {push_ready} at level {level}"
        if self.uses_ram:
            assert not pop_valid or self.model, "pop_valid on an empty FIFO"
            self.waiting = self.waiting + 1 if self.model and not pop_valid else 0
            assert self.waiting <= 2, "head entry not shown within two cycles"
        else:
            assert pop_valid == (len(self.model) > 0), f"pop_valid {pop_valid} at level {level}"

        if pop_valid and pop_ready:
            got = int(dut.pop_data_o.value)
            expected = self.model.popleft()
            assert got == expected, f"popped {got:#x}, expected {expected:#x}"
            self.pops += 1
        if push_valid and push_ready:
            self.model.append(push_data)
            self.pushes += 1
        await RisingEdge(dut.clk_i)


@cocotb.test()
async def random_traffic(dut):
    """Random push and pop with backpressure on both sides, and a reset in mid-traffic."""
    await start(dut)
    await RisingEdge(dut.clk_i)
    checker = Checker(dut)

    for phase in range(4):
        push_rate = random.choice([0.2, 0.5, 0.9, 1.0])
        pop_rate = random.choice([0.2, 0.5, 0.9, 1.0])
        for _ in range(600):
            await checker.cycle(
                random.random() < push_rate,
                random.getrandbits(checker.width),
                random.random() < pop_rate,
            )
        if phase == 1:
            await reset(dut, cycles=2)
            checker.model.clear()
            checker.waiting = 0

    assert checker.pushes > 500 and checker.pops > 500, "too little traffic"


@cocotb.test()
async def full_and_empty(dut):
    """Fill to DEPTH, hold there, drain, then stream at one word a cycle."""
    await start(dut)
    checker = Checker(dut)

    # Push in the first cycle after reset.
    for _ in range(checker.depth + 3):
        await checker.cycle(1, random.getrandbits(checker.width), 0)
    assert len(checker.model) == checker.depth

    for _ in range(checker.depth + 5):
        await checker.cycle(0, 0, 1)
    assert not checker.model

    # A full FIFO refuses a push in the cycle it pops, so one entry streams at half rate.
    pops_before = checker.pops
    for _ in range(200):
        await checker.cycle(1, random.getrandbits(checker.width), 1)
    expected = 195 if checker.depth > 1 else 99
    assert checker.pops - pops_before >= expected, "streaming below the expected rate"


@pytest.mark.parametrize("name,width,depth,threshold", CONFIGS, ids=[c[0] for c in CONFIGS])
def test_fifo(name, width, depth, threshold):
    run(
        name=f"fifo_{name}",
        toplevel="tb_fifo",
        test_module="test_fifo",
        flist=None,
        sources=["rtl/gr_ram_2p.sv", "rtl/gr_fifo.sv", "dv/units/tb/tb_fifo.sv"],
        parameters={"WIDTH": width, "DEPTH": depth, "RAM_THRESHOLD_BITS": threshold},
        seed=11,
    )
