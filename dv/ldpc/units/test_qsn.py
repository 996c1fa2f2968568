import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from common.runner import run

WIDTH = 10
SIDE_WIDTH = 8
LATENCY = 2
TB = ["dv/ldpc/units/tb/tb_qsn.sv"]
SOURCES = ["rtl/ldpc/gr_ldpc_pkg.sv", "rtl/ldpc/gr_ldpc_qsn.sv", *TB]


def lanes_of(dut):
    return len(dut.data_i) // WIDTH


def pack(values):
    word = 0
    for lane, value in enumerate(values):
        word |= (value & ((1 << WIDTH) - 1)) << (lane * WIDTH)
    return word


def unpack(word, lanes):
    return [(word >> (lane * WIDTH)) & ((1 << WIDTH) - 1) for lane in range(lanes)]


def rotated(values, z, shift):
    """Row r of the rotated vector holds value (r + shift) mod z, rows from z up are zero."""
    return [values[(row + shift) % z] if row < z else 0 for row in range(len(values))]


class Bench:
    """Drives one vector a cycle at most and checks each output against its own input."""

    def __init__(self, dut):
        self.dut = dut
        self.lanes = lanes_of(dut)
        self.cycle = 0
        self.sent = deque()  # (cycle, side, expected data)
        self.checked = 0
        self.release = False  # leave reset in the next cycle, together with its input

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.valid_i.value = 0
        dut.z_i.value = 1
        dut.shift_i.value = 0
        dut.data_i.value = 0
        dut.side_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def step(self, item=None):
        dut = self.dut
        if self.release:
            dut.rst_ni.value = 1
            self.release = False
        else:
            await FallingEdge(dut.clk_i)
        self.cycle += 1
        if item is None:
            dut.valid_i.value = 0
            # Inputs between valid cycles are garbage, and must not reach the output.
            dut.z_i.value = random.randint(0, 127)
            dut.shift_i.value = random.randint(0, 127)
            dut.data_i.value = random.getrandbits(self.lanes * WIDTH)
            dut.side_i.value = random.getrandbits(SIDE_WIDTH)
        else:
            z, shift, values, side = item
            dut.valid_i.value = 1
            dut.z_i.value = z
            dut.shift_i.value = shift
            dut.data_i.value = pack(values)
            dut.side_i.value = side
            self.sent.append((self.cycle, side, rotated(values, z, shift), z, shift))
        await ReadOnly()
        if int(dut.valid_o.value):
            assert self.sent, f"cycle {self.cycle}: valid_o with nothing sent"
            cycle, side, want, z, shift = self.sent.popleft()
            assert self.cycle - cycle == LATENCY, \
                f"z {z} shift {shift}: output after {self.cycle - cycle} cycles"
            assert int(dut.side_o.value) == side, f"z {z} shift {shift}: side {int(dut.side_o.value)}"
            got = unpack(int(dut.data_o.value), self.lanes)
            assert got == want, f"z {z} shift {shift}: data {got}, expected {want}"
            self.checked += 1
        else:
            assert not self.sent or self.cycle - self.sent[0][0] < LATENCY, \
                f"cycle {self.cycle}: output of cycle {self.sent[0][0]} missing"

    async def drain(self):
        for _ in range(LATENCY + 2):
            await self.step()
        assert not self.sent, f"{len(self.sent)} vectors never came out"


def random_values(lanes):
    return [random.getrandbits(WIDTH) for _ in range(lanes)]


async def run_items(bench, items, gap_probability):
    checked = bench.checked
    for item in items:
        while random.random() < gap_probability:
            await bench.step()
        await bench.step(item)
    await bench.drain()
    assert bench.checked - checked == len(items)


# TESTS


@cocotb.test()
async def every_z_and_shift(dut):
    """Every z from 1 to Lanes with every shift, back to back, then again with idle gaps."""
    random.seed(11)
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    items = [(z, shift, random_values(lanes), random.getrandbits(SIDE_WIDTH))
             for z in range(1, lanes + 1) for shift in range(z)]
    await run_items(bench, items, 0.0)
    random.shuffle(items)
    await run_items(bench, items, 0.3)


@cocotb.test()
async def extreme_values(dut):
    """All-ones and single-lane vectors keep every lane and bit apart."""
    random.seed(12)
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    mask = (1 << WIDTH) - 1
    items = []
    for z in sorted({1, 2, lanes // 2 or 1, lanes - 1 or 1, lanes}):
        for shift in sorted({0, 1 % z, z // 2, z - 1}):
            items.append((z, shift, [mask] * lanes, 0))
            for lane in range(lanes):
                values = [0] * lanes
                values[lane] = mask if lane % 2 else 1 << (lane % WIDTH)
                items.append((z, shift, values, lane % (1 << SIDE_WIDTH)))
    await run_items(bench, items, 0.1)


@cocotb.test()
async def random_vectors(dut):
    """Random z, shift and data with random valid timing."""
    random.seed(13)
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    items = []
    for _ in range(1500):
        z = random.choice([1, lanes, random.randint(1, lanes)])
        shift = random.choice([0, z - 1, random.randrange(z)])
        items.append((z, shift, random_values(lanes), random.getrandbits(SIDE_WIDTH)))
    await run_items(bench, items, 0.25)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with vectors in both stages drops them, and a vector in the first cycle after it
    comes through."""
    random.seed(14)
    bench = Bench(dut)
    await bench.start()
    lanes = bench.lanes
    for _ in range(3):
        items = [(lanes, random.randrange(lanes), random_values(lanes), index)
                 for index in range(5)]
        for item in items[:2]:
            await bench.step(item)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.valid_i.value = 0
        for _ in range(2):
            await FallingEdge(dut.clk_i)
            assert not int(dut.valid_o.value), "valid_o during reset"
        bench.sent.clear()
        bench.cycle += 2
        bench.release = True
        await run_items(bench, items[2:], 0.0)


def test_qsn_lanes8():
    run("ldpc_qsn_8", "tb_qsn", "test_qsn", sources=SOURCES, flist=None,
        parameters={"Lanes": 8})


def test_qsn_lanes13():
    run("ldpc_qsn_13", "tb_qsn", "test_qsn", sources=SOURCES, flist=None,
        parameters={"Lanes": 13})


def test_qsn_lanes96():
    run("ldpc_qsn_96", "tb_qsn", "test_qsn", sources=SOURCES, flist=None,
        parameters={"Lanes": 96})
