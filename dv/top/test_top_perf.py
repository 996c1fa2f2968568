import cocotb

import tb_lib
from tb_lib import Tb, latency, throughput


@cocotb.test()
async def throughput_w1(dut):
    """Throughput figure of the one-window build, recorded."""
    tb = Tb(dut, seed=1001, watchdog_cycles=200_000)
    mbit_s = await throughput(tb)
    assert mbit_s > 0


@cocotb.test()
async def latency_w1(dut):
    """Latency figures of the one-window build, recorded."""
    tb = Tb(dut, seed=1002, watchdog_cycles=100_000)
    results = await latency(tb)
    assert results["clean"]["halves"] < 16, "clean codeword did not stop early"


# PYTEST

def test_throughput_w1():
    tb_lib.run_top("w1", "test_top_perf", "throughput_w1")


def test_latency_w1():
    tb_lib.run_top("w1", "test_top_perf", "latency_w1")
