import cocotb
import numpy as np
import pytest

import ldpc_lib
from ldpc_lib import LANES, LdpcTb, codes, corner_codes

REQUIRED_CORNERS = {"Z 1", "Z 96", "odd Z", "prime Z", "degree 2", "degree 24", "shift 0",
                    "shift Z-1", "p 0", "p 1", "p 2", "p 3", "128 entries", "16 layers",
                    "32 columns"}


def is_prime(value):
    return value > 1 and all(value % d for d in range(2, int(value ** 0.5) + 1))


def code_corners(code):
    degrees = [len(layer) for layer in code.layers]
    shifts = {shift for _, shift, _ in code.entries}
    found = {f"p {code.p}"}
    checks = {
        "Z 1": code.z == 1,
        "Z 96": code.z == LANES,
        "odd Z": code.z % 2 == 1,
        "prime Z": is_prime(code.z),
        "degree 2": 2 in degrees,
        "degree 24": 24 in degrees,
        "shift 0": 0 in shifts,
        "shift Z-1": code.z > 1 and code.z - 1 in shifts,
        "128 entries": len(code.entries) == 128,
        "16 layers": code.mb == 16,
        "32 columns": code.nb == 32,
    }
    return found | {name for name, hit in checks.items() if hit}


def random_job_fields(rng):
    return {"iterations": rng.randint(1, 6), "early_stop": rng.random() < 0.5,
            "scale": rng.randint(1, 16), "offset": rng.choice([0, 0, 1, 2, 3, rng.randint(0, 15)])}


async def run_section(tb, jobs, ahead):
    await tb.run_jobs(jobs, ahead=ahead)
    await tb.drain()
    tb.check()
    await tb.check_counters()
    tb.forget()


@cocotb.test()
async def random_codes(dut):
    """Random legal codes over the whole table range, noisy frames, gaps and back-pressure."""
    tb = LdpcTb(dut, seed=101, watchdog_cycles=400_000)
    await tb.start()
    tb.source.gap = 0.2
    tb.sink.busy = 0.3
    rng = np.random.default_rng(101)
    code_list = corner_codes(rng) + [codes.random_code(rng) for _ in range(12)]
    corners = set()
    for first in range(0, len(code_list), 4):
        group = code_list[first:first + 4]
        jobs = []
        for slot, code in enumerate(group):
            await tb.load_code(slot, code)
            corners |= code_corners(code)
            for _ in range(2):
                jobs.append(tb.make_job(slot, "noisy", ebn0_db=tb.rng.uniform(0.5, 5.0),
                                        **random_job_fields(tb.rng)))
        tb.rng.shuffle(jobs)
        await run_section(tb, jobs, ahead=6)
    missing = REQUIRED_CORNERS - corners
    assert not missing, f"random codes missed {sorted(missing)}"


@cocotb.test()
async def reference_codes(dut):
    """The four reference codes at Z = 96, eight iterations, early stop on and off."""
    tb = LdpcTb(dut, seed=102, watchdog_cycles=200_000)
    await tb.start()
    tb.source.gap = 0.1
    tb.sink.busy = 0.2
    jobs = []
    for slot, rate in enumerate(("1/2", "2/3", "3/4", "5/6")):
        await tb.load_code(slot, codes.reference_code(rate))
        for number in range(3):
            jobs.append(tb.make_job(slot, "noisy", ebn0_db=tb.rng.uniform(1.0, 3.5),
                                    iterations=8, early_stop=number != 1,
                                    scale=tb.rng.randint(10, 14), offset=tb.rng.randint(0, 2)))
    await run_section(tb, jobs, ahead=5)


@cocotb.test()
async def extreme_inputs(dut):
    """Saturated codewords, all-zero, all-extreme and random frames."""
    tb = LdpcTb(dut, seed=103, watchdog_cycles=200_000)
    await tb.start()
    rng = np.random.default_rng(103)
    await tb.load_code(0, codes.reference_code("1/2"))
    await tb.load_code(1, codes.random_code(rng, z=37, nb=10, mb=4, p=2))
    jobs = []
    for slot in (0, 1):
        code = tb.slot_codes[slot]
        jobs += [
            tb.make_job(slot, "clean", iterations=8, early_stop=True),
            tb.make_job(slot, "clean", iterations=3, early_stop=False),
            tb.make_job(slot, "zero", iterations=2, early_stop=True),
            tb.make_job(slot, np.full(code.sent, 127), iterations=2),
            tb.make_job(slot, np.full(code.sent, -128), iterations=2, early_stop=True),
            tb.make_job(slot, "random", iterations=4, scale=16),
            tb.make_job(slot, "random", iterations=32, early_stop=True, scale=7, offset=1),
            tb.make_job(slot, "noisy", ebn0_db=2.0, iterations=3, scale=1, offset=15),
            tb.make_job(slot, "noisy", ebn0_db=2.0, iterations=3, scale=16, offset=0),
        ]
    await run_section(tb, jobs, ahead=4)


@cocotb.test()
async def switching_jobs(dut):
    """Back-to-back jobs that switch code, Z, scale, offset and iteration limit every job."""
    tb = LdpcTb(dut, seed=104, watchdog_cycles=200_000)
    await tb.start()
    rng = np.random.default_rng(104)
    code_list = [codes.reference_code("1/2"), codes.reference_code("5/6"),
                 codes.random_code(rng, z=1, nb=8, mb=3),
                 codes.random_code(rng, z=37, nb=12, mb=5, p=1),
                 codes.random_code(rng, z=50, nb=20, mb=6, p=2),
                 codes.random_code(rng, z=96, nb=32, mb=16, p=3, entries=128)]
    for slot, code in enumerate(code_list):
        await tb.load_code(slot, code)
    order = [0, 2, 5, 1, 3, 4, 0, 5, 2, 1, 4, 3, 0, 1]
    jobs = [tb.make_job(slot, "noisy", ebn0_db=tb.rng.uniform(1.0, 4.0),
                        iterations=1 + number % 9, early_stop=number % 3 == 0,
                        scale=1 + (7 * number) % 16, offset=number % 4)
            for number, slot in enumerate(order)]
    await run_section(tb, jobs, ahead=14)


def last_writeback(tb, tag):
    cycles = [event[0] for event in tb.wb.events if event[1] == tag]
    assert cycles, f"no write-back of tag {tag}"
    return cycles[-1]


@cocotb.test()
async def out_of_order(dut):
    """A short job finishes decoding before a long one pushed ahead of it."""
    tb = LdpcTb(dut, seed=105, watchdog_cycles=200_000)
    await tb.start()
    rng = np.random.default_rng(105)
    await tb.load_code(0, codes.reference_code("1/2"))
    await tb.load_code(1, codes.random_code(rng, z=3, nb=3, mb=1))
    await tb.load_code(2, codes.random_code(rng, z=11, nb=6, mb=2, p=1))
    cases = [
        [tb.make_job(0, "noisy", ebn0_db=1.0, iterations=12),
         tb.make_job(1, "noisy", iterations=1),
         tb.make_job(2, "noisy", iterations=2)],
        [tb.make_job(0, "noisy", ebn0_db=0.5, iterations=10, early_stop=True),
         tb.make_job(2, "clean", iterations=10, early_stop=True),
         tb.make_job(1, "clean", iterations=10, early_stop=True)],
    ]
    for jobs in cases:
        await tb.run_jobs(jobs, ahead=3)
        await tb.drain()
        tb.check()
        long_end = last_writeback(tb, jobs[0].tag)
        assert last_writeback(tb, jobs[1].tag) < long_end, "the short job did not overtake"
        tb.forget()


@cocotb.test()
async def output_backpressure(dut):
    """Heavy back-pressure, then the output held while jobs decode behind it."""
    tb = LdpcTb(dut, seed=106, watchdog_cycles=300_000)
    await tb.start()
    rng = np.random.default_rng(106)
    await tb.load_code(0, codes.reference_code("3/4"))
    await tb.load_code(1, codes.random_code(rng, z=29, nb=14, mb=4, p=1))
    tb.sink.busy = 0.8
    jobs = [tb.make_job(number % 2, "noisy", iterations=3) for number in range(6)]
    await run_section(tb, jobs, ahead=4)

    tb.sink.busy = 0.0
    tb.sink.set_hold(True)
    jobs = [tb.make_job(number % 2, "noisy", iterations=2) for number in range(5)]
    await tb.run_jobs(jobs, ahead=8)
    await tb.cycles(4000)
    assert not tb.sink.frames, "output taken while TREADY was held low"
    tb.sink.set_hold(False)
    await tb.drain()
    tb.check()
    await tb.check_counters()


# PYTEST

TESTS = ["random_codes", "reference_codes", "extreme_inputs", "switching_jobs", "out_of_order",
         "output_backpressure"]


@pytest.mark.parametrize("testcase", TESTS)
def test_ldpc_jobs(testcase):
    ldpc_lib.run("test_ldpc_jobs", testcase)
