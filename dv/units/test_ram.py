import os
import random
import re
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import run

FLOP_MAX_BITS = 4096


def macro_models():
    """Verilog models of the PDK's SRAM macros, for the macro build of the wrappers."""
    pdk_root = os.environ.get("PDK_ROOT")
    assert pdk_root, "PDK_ROOT is not set, so the SRAM macro models cannot be found"
    folder = Path(pdk_root) / "ihp-sg13g2" / "libs.ref" / "sg13g2_sram" / "verilog"
    macros = [path for path in folder.glob("RM_IHPSG13_*.v") if re.search(r"_\d+x\d+_c\d_bm_bist\.v$", path.name)]
    cores = [
        folder / "RM_IHPSG13_1P_core_behavioral_bm_bist.v",
        folder / "RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v",
    ]
    assert len(macros) == 25 and all(core.exists() for core in cores), f"macro models missing in {folder}"
    return [*sorted(macros), *cores, "dv/units/sram_models.vlt"]


class Memory:
    """Reference array that only knows the bits written so far."""

    def __init__(self, depth, width):
        self.width = width
        self.data = [0] * depth
        self.known = [0] * depth

    def write(self, address, data, mask):
        self.data[address] = (self.data[address] & ~mask) | (data & mask)
        self.known[address] |= mask

    def check(self, got, address):
        known = self.known[address]
        expected = self.data[address]
        assert got & known == expected & known, (
            f"address {address}: read {got:#x}, expected {expected:#x} on bits {known:#x}"
        )


async def start(dut):
    # Reset goes low before the first clock edge, as the assertions sample from it.
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1


def pick_address(depth, hot):
    return random.choice(hot) if random.random() < 0.7 else random.randrange(depth)


def pick_mask(width):
    return random.choice([(1 << width) - 1, random.getrandbits(width)])


@cocotb.test()
async def single_port(dut):
    """Random masked writes and reads, read data held until the next read."""
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    memory = Memory(depth, width)
    hot = [random.randrange(depth) for _ in range(8)]
    dut.req_i.value = 0
    await start(dut)

    last_read = None
    held = None
    for _ in range(4000):
        operation = random.choice(["idle", "read", "write", "write"])
        address = pick_address(depth, hot)
        data = random.getrandbits(width)
        mask = pick_mask(width)
        dut.req_i.value = operation != "idle"
        dut.we_i.value = operation == "write"
        dut.addr_i.value = address
        dut.wdata_i.value = data
        dut.wmask_i.value = mask
        await ReadOnly()

        rdata = int(dut.rdata_o.value)
        if last_read is not None:
            memory.check(rdata, last_read)
            held = rdata
            last_read = None
        elif held is not None:
            assert rdata == held, "read data changed without a read"
        if operation == "read":
            last_read = address
        elif operation == "write":
            memory.write(address, data, mask)
        await RisingEdge(dut.clk_i)


@cocotb.test()
async def two_port(dut):
    """Random masked writes beside reads; a same-address pair returns the old word."""
    depth = int(dut.DEPTH.value)
    width = int(dut.WIDTH.value)
    collisions_allowed = depth * width <= FLOP_MAX_BITS
    memory = Memory(depth, width)
    hot = [random.randrange(depth) for _ in range(8)]
    dut.we_i.value = 0
    dut.re_i.value = 0
    await start(dut)

    pending = None
    held = None
    collisions = 0
    for _ in range(4000):
        write = random.random() < 0.6
        read = random.random() < 0.6
        waddress = pick_address(depth, hot)
        raddress = pick_address(depth, hot)
        if write and read and waddress == raddress and not collisions_allowed:
            raddress = (raddress + 1) % depth
        data = random.getrandbits(width)
        mask = pick_mask(width)
        dut.we_i.value = write
        dut.waddr_i.value = waddress
        dut.wdata_i.value = data
        dut.wmask_i.value = mask
        dut.re_i.value = read
        dut.raddr_i.value = raddress
        await ReadOnly()

        rdata = int(dut.rdata_o.value)
        if pending is not None:
            expected, known = pending
            assert rdata & known == expected & known, f"read {rdata:#x}, expected {expected:#x}"
            held = rdata
            pending = None
        elif held is not None:
            assert rdata == held, "read data changed without a read"
        if read:
            pending = (memory.data[raddress], memory.known[raddress])
            collisions += write and waddress == raddress
        if write:
            memory.write(waddress, data, mask)
        await RisingEdge(dut.clk_i)

    if collisions_allowed:
        assert collisions > 50, f"only {collisions} same-address read and write pairs"


# (name, module, depth, width, macros); the macro tilings are 512x8 in three rows,
# 512x32 in three columns, 512x16 in three rows and 256x32 in four columns.
CONFIGS = [
    ("1p_flops", "gr_ram_1p", 100, 13, False),
    ("2p_flops", "gr_ram_2p", 50, 9, False),
    ("2p_large", "gr_ram_2p", 512, 32, False),
    ("1p_macro_rows", "gr_ram_1p", 1300, 8, True),
    ("1p_macro_columns", "gr_ram_1p", 512, 96, True),
    ("2p_macro_rows", "gr_ram_2p", 1500, 16, True),
    ("2p_macro_columns", "gr_ram_2p", 64, 127, True),
]


@pytest.mark.parametrize("name,module,depth,width,macros", CONFIGS, ids=[c[0] for c in CONFIGS])
def test_ram(name, module, depth, width, macros):
    run(
        name=f"ram_{name}",
        toplevel=module,
        test_module="test_ram",
        flist=None,
        sources=["rtl/gr_ram_1p.sv", "rtl/gr_ram_2p.sv", *(macro_models() if macros else [])],
        defines={"GR_SRAM_MACROS": 1, "FUNCTIONAL": 1} if macros else {},
        parameters={"DEPTH": depth, "WIDTH": width},
        testcase="single_port" if module == "gr_ram_1p" else "two_port",
        seed=5,
    )
