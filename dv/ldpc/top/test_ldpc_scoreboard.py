import copy

import cocotb
import numpy as np

import ldpc_lib
from ldpc_lib import LdpcTb, Scoreboard, codes


def plant(job, fault):
    """A copy of a checked job with one expectation changed."""
    job = copy.copy(job)
    job.trace = list(job.trace)
    job.beats = list(job.beats)
    if fault == "write-back value":
        iteration, layer, column, word = job.trace[len(job.trace) // 2]
        job.trace[len(job.trace) // 2] = (iteration, layer, column, word ^ (1 << 3))
    elif fault == "write-back column":
        iteration, layer, column, word = job.trace[-1]
        job.trace[-1] = (iteration, layer, column ^ 1, word)
    elif fault == "write-back missing":
        job.trace.append(job.trace[-1])
    elif fault == "write-back extra":
        job.trace.pop()
    elif fault == "pad bit":
        data, keep = job.beats[-1]
        job.beats[-1] = (data | (1 << 63), keep)
    elif fault == "keep":
        data, keep = job.beats[-1]
        job.beats[-1] = (data, keep >> 1 if keep > 1 else 3)
    elif fault == "status":
        job.status ^= 1 << 22
    elif fault == "tag":
        job.tag ^= 1
    return job


FAULTS = ("write-back value", "write-back column", "write-back missing", "write-back extra",
          "pad bit", "keep", "status", "tag")


@cocotb.test()
async def planted_faults(dut):
    """The scoreboard passes the real traffic and fails each planted fault."""
    tb = LdpcTb(dut, seed=801, watchdog_cycles=50_000)
    await tb.start()
    rng = np.random.default_rng(801)
    await tb.load_code(0, codes.random_code(rng, z=13, nb=7, mb=2))  # K 65
    jobs = [tb.make_job(0, "noisy", iterations=3), tb.make_job(0, "clean", iterations=2)]
    await tb.run_jobs(jobs)
    await tb.drain()
    tb.check()
    assert len(tb.wb.events) == sum(len(job.trace) for job in jobs), "write-backs not all seen"

    for fault in FAULTS:
        planted = [plant(jobs[0], fault), jobs[1]]
        board = Scoreboard(tb)
        board.check_statuses(planted, tb.statuses)
        board.check_frames(planted, tb.sink.frames)
        board.check_writebacks(planted, tb.wb.events)
        assert board.errors, f"planted fault '{fault}' passed the scoreboard"


# PYTEST

def test_ldpc_scoreboard():
    ldpc_lib.run("test_ldpc_scoreboard", "planted_faults")
