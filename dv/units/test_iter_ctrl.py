import random
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.runner import ROOT, read_flist, run

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from gr_model.crc import CRC_16, CRC_32, CRC_NONE, crc_append, crc_fold, crc_register  # noqa: E402
from gr_model.crc import crc_width, x_power_mod  # noqa: E402
from gr_model.job import sub_window_lengths, window_shape  # noqa: E402

WINDOWS = 4
LEN_BITS = 13
SUB_BITS = 6
SCALE_BITS = 5
CRC_BITS = 32
RTL_SOURCES = ["rtl/gr_crc_combine.sv", "rtl/gr_iter_ctrl.sv"]


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def make_job(rng, seq, empty=False):
    n = 4 * rng.randint(4, 64)
    windows = rng.randint(1, WINDOWS)
    length, count, last = window_shape(n, windows)
    crc_mode = rng.choice([CRC_NONE, CRC_16, CRC_32])
    job = {
        "seq": seq, "empty": empty, "in_buf": rng.randint(0, 1), "n": n,
        "iterations": rng.choice([1, 2, 3, 4, 6, 16]) if not empty else 1,
        "early_stop": rng.random() < 0.7, "crc_mode": crc_mode,
        "log_map": rng.randint(0, 1), "scale": rng.randint(1, 16),
        "win_eff": count, "win_len": length, "last_len": last,
        "first_sub": sub_window_lengths(length)[0], "first_last": sub_window_lengths(last)[0],
        "factor_full": x_power_mod(2 * length, crc_mode) if crc_mode else 0,
        "factor_last": x_power_mod(2 * last, crc_mode) if crc_mode else 0,
    }
    job["lengths"] = [length] * (count - 1) + [last]
    return job


def window_remainders(rng, job, passing):
    """Per-window CRC remainders of one natural half, from a block that checks or one that fails."""
    mode = job["crc_mode"]
    width = crc_width(mode)
    data = np.array([rng.randint(0, 1) for _ in range(2 * job["n"] - width)], dtype=np.uint8)
    bits = crc_append(data, mode)
    if not passing:
        bits[rng.randrange(len(bits))] ^= 1
    remainders = []
    start = 0
    for w, length in enumerate(job["lengths"]):
        segment = bits[2 * start:2 * (start + length)]
        init = (1 << width) - 1 if w == 0 else 0
        remainders.append(int(crc_register(segment, mode, start=init)))
        start += length
    folded = int(crc_fold(remainders, job["lengths"], mode))
    assert (folded == 0) == passing, "model fold disagrees with the block check"
    return remainders


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.jobs = []          # to send, in order
        self.sent = []          # accepted, in order
        self.outputs = []       # out records taken
        self.held = set()       # decision buffers held by the output stage
        self.releases = []      # (cycle, buffer) scheduled
        self.in_releases = []
        self.done = [False] * WINDOWS
        self.done_at = [None] * WINDOWS
        self.rsp = [(0, 0)] * WINDOWS
        self.idle_at = 0
        self.current = None     # job in decode: dict with progress
        self.out_ready_rate = 1.0
        self.abort_at = None
        self.resolve_worst = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("abort_i", "job_valid_i", "win_done_i", "win_mismatch_i", "win_crc_i",
                     "dec_release_i", "dec_release_buf_i", "out_ready_i"):
            getattr(dut, name).value = 0
        dut.ext_idle_i.value = 1
        self.drive_job(None)
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive_job(self, job):
        dut = self.dut
        dut.job_valid_i.value = int(job is not None)
        job = job or {"seq": 0, "empty": 0, "in_buf": 0, "iterations": 1, "early_stop": 0,
                      "crc_mode": 0, "log_map": 0, "scale": 1, "win_eff": 1, "win_len": 4,
                      "last_len": 4, "first_sub": 4, "first_last": 4, "factor_full": 0,
                      "factor_last": 0}
        dut.job_empty_i.value = int(job["empty"])
        dut.job_in_buf_i.value = job["in_buf"]
        dut.job_seq_i.value = job["seq"]
        dut.job_iterations_i.value = job["iterations"]
        dut.job_early_stop_i.value = int(job["early_stop"])
        dut.job_crc_mode_i.value = job["crc_mode"]
        dut.job_log_map_i.value = job["log_map"]
        dut.job_scale_i.value = job["scale"]
        dut.job_win_eff_i.value = job["win_eff"]
        dut.job_win_len_i.value = job["win_len"]
        dut.job_last_len_i.value = job["last_len"]
        dut.job_first_sub_i.value = job["first_sub"]
        dut.job_first_last_i.value = job["first_last"]
        dut.job_factor_full_i.value = job["factor_full"]
        dut.job_factor_last_i.value = job["factor_last"]

    def plan_half(self, job, half):
        """Window responses of a half: on early-stop jobs the test passes now and then."""
        natural = half % 2 == 0
        want_pass = self.rng.random() < 0.35
        mismatch = [0] * WINDOWS
        crc = [0] * WINDOWS
        if not want_pass and self.rng.random() < 0.6:
            mismatch[self.rng.randrange(job["win_eff"])] = 1
        passing = want_pass or self.rng.random() < 0.5
        if natural and job["crc_mode"]:
            crc[:job["win_eff"]] = window_remainders(self.rng, job, passing)
        else:
            crc = [self.rng.getrandbits(32) for _ in range(WINDOWS)]
            passing = True
        test_passes = natural and half >= 2 and job["early_stop"] and not any(mismatch) \
            and (job["crc_mode"] == CRC_NONE or passing)
        return mismatch, crc, test_passes

    async def step(self):
        """One cycle: drive, sample, check, advance."""
        dut = self.dut
        rng = self.rng
        cycle = self.cycle

        # Inputs of this cycle
        job = self.jobs[0] if self.jobs else None
        self.drive_job(job)
        abort = self.abort_at == cycle
        dut.abort_i.value = int(abort)
        done = mismatch = crc = 0
        for w in range(WINDOWS):
            if self.done_at[w] is not None and cycle >= self.done_at[w]:
                self.done[w] = True
            if self.done[w]:
                done |= 1 << w
                mismatch |= self.rsp[w][0] << w
                crc |= self.rsp[w][1] << (32 * w)
        dut.win_done_i.value = done
        dut.win_mismatch_i.value = mismatch
        dut.win_crc_i.value = crc
        dut.ext_idle_i.value = int(cycle >= self.idle_at)
        release = None
        if self.releases and self.releases[0][0] <= cycle:
            release = self.releases.pop(0)[1]
        dut.dec_release_i.value = int(release is not None)
        dut.dec_release_buf_i.value = release or 0
        out_ready = rng.random() < self.out_ready_rate
        dut.out_ready_i.value = int(out_ready)
        await ReadOnly()

        # Job handoff
        if job is not None and int(dut.job_ready_o.value):
            assert not abort, "job taken in an abort cycle"
            self.jobs.pop(0)
            self.sent.append(job)
            if not job["empty"]:
                self.current = {"job": job, "half": -1, "barrier": None, "loads": 0,
                                "buffer": None, "expect_halves": None, "early": False,
                                "aborted": False}
                self.decoded[job["seq"]] = self.current

        cur = self.current
        starts = int(dut.win_start_o.value)
        busy = int(dut.busy_o.value)
        if abort:
            # The job still in decode is dropped, one already decoded goes on normally.
            assert int(dut.win_abort_o.value) == busy, "abort not passed on"
            assert int(dut.ext_flush_o.value) == busy, "flush not passed on"
            if busy:
                assert cur is not None and not cur["aborted"]
                cur["aborted"] = True
                if cur["buffer"] is not None:
                    self.held_by_core.discard(cur["buffer"])
        if cur is not None and not cur["aborted"]:
            self.check_half(cur, starts, done)
        else:
            assert starts == 0 or abort, "a window started with no job in decode"

        # Input buffer release
        if int(dut.in_release_o.value):
            self.in_releases.append((int(dut.in_release_buf_o.value), cycle))

        # Output handoff
        if int(dut.out_valid_o.value) and out_ready:
            record = {
                "empty": int(dut.out_empty_o.value), "aborted": int(dut.out_aborted_o.value),
                "seq": int(dut.out_seq_o.value), "dec_buf": int(dut.out_dec_buf_o.value),
                "halves": int(dut.out_halves_o.value), "early": int(dut.out_early_stop_o.value),
            }
            self.outputs.append(record)
            if not record["empty"]:
                buffer = record["dec_buf"]
                self.held_by_core.discard(buffer)
                assert buffer not in self.held, f"buffer {buffer} handed on twice"
                self.held.add(buffer)
                self.releases.append((cycle + rng.randint(1, 60), buffer))
                self.releases.sort()
        if release is not None:
            self.held.discard(release)

        await RisingEdge(dut.clk_i)
        self.cycle += 1

    def check_half(self, cur, starts, done):
        dut = self.dut
        job = cur["job"]
        active = (1 << job["win_eff"]) - 1
        all_done = (done & active) == active and int(dut.ext_idle_i.value)
        if cur["half"] >= 0 and cur["barrier"] is None and all_done:
            cur["barrier"] = self.cycle
        if int(dut.bnd_load_o.value):
            assert cur["barrier"] is not None and self.cycle > cur["barrier"], \
                "bnd_load before the barrier"
            assert int(dut.bnd_dec_o.value) == cur["half"] % 2, "bnd_dec is not the half's decoder"
            cur["loads"] += 1
        if starts:
            assert starts == active, f"started windows {starts:b}, job has {job['win_eff']}"
            half = cur["half"] + 1
            if half > 0:
                assert cur["loads"] == 1, f"half {half}: {cur['loads']} bnd_load pulses"
                assert cur["expect_halves"] is None, f"half {half} started after the job ended"
                self.resolve_worst = max(self.resolve_worst, self.cycle - cur["barrier"])
                assert self.cycle - cur["barrier"] <= job["win_eff"] + 4, \
                    f"stop test took {self.cycle - cur['barrier']} cycles"
            else:
                buffer = int(dut.dec_buf_o.value)
                assert buffer not in self.held, f"decision buffer {buffer} still held"
                assert buffer not in self.held_by_core, f"decision buffer {buffer} in use"
                cur["buffer"] = buffer
                self.held_by_core.add(buffer)
            assert int(dut.dec_buf_o.value) == cur["buffer"], "decision buffer changed in a job"
            assert int(dut.half_o.value) == half
            assert half < 2 * job["iterations"], "more halves than the job's iterations"
            self.check_commands(job, half)
            cur["half"] = half
            cur["barrier"] = None
            cur["loads"] = 0
            mismatch, crc, passes = self.plan_half(job, half)
            for w in range(job["win_eff"]):
                self.done[w] = False
                self.done_at[w] = self.cycle + self.rng.randint(2, 25)
                self.rsp[w] = (mismatch[w], crc[w])
            self.idle_at = max(self.done_at[:job["win_eff"]]) + self.rng.randint(0, 3)
            if passes:
                cur["expect_halves"] = half + 1
                cur["early"] = True
            elif half == 2 * job["iterations"] - 1:
                cur["expect_halves"] = half + 1

    def check_commands(self, job, half):
        dut = self.dut
        for w in range(job["win_eff"]):
            last = w == job["win_eff"] - 1
            got = {
                "interleaved": field(int(dut.win_interleaved_o.value), w, 1),
                "first_half": field(int(dut.win_first_half_o.value), w, 1),
                "first_iter": field(int(dut.win_first_iter_o.value), w, 1),
                "log_map": field(int(dut.win_log_map_o.value), w, 1),
                "crc_init_ones": field(int(dut.win_crc_init_ones_o.value), w, 1),
                "scale": field(int(dut.win_scale_o.value), w, SCALE_BITS),
                "crc_mode": field(int(dut.win_crc_mode_o.value), w, 2),
                "win_len": field(int(dut.win_len_o.value), w, LEN_BITS),
                "first_sub": field(int(dut.win_first_sub_o.value), w, SUB_BITS),
            }
            expected = {
                "interleaved": half % 2, "first_half": int(half == 0),
                "first_iter": int(half < 2), "log_map": job["log_map"],
                "crc_init_ones": int(w == 0), "scale": job["scale"],
                "crc_mode": job["crc_mode"],
                "win_len": job["last_len"] if last else job["win_len"],
                "first_sub": job["first_last"] if last else job["first_sub"],
            }
            assert got == expected, f"half {half} window {w}: command {got}, expected {expected}"

    async def run(self, jobs, abort_rate=0.0, limit=200000):
        self.jobs = list(jobs)
        self.held_by_core = set()
        self.decoded = {}
        start = self.cycle
        finished = 0
        while len(self.outputs) < len(jobs):
            if self.abort_at is None or self.abort_at < self.cycle:
                if self.current is not None and self.rng.random() < abort_rate:
                    self.abort_at = self.cycle + self.rng.randint(0, 40)
            await self.step()
            assert self.cycle - start < limit, "jobs did not finish"
        for _ in range(5):
            await self.step()

        # Records leave in order with the expected content.
        decoded = self.decoded
        assert [o["seq"] for o in self.outputs] == [j["seq"] for j in jobs], "records out of order"
        releases = iter(self.in_releases)
        for job, out in zip(jobs, self.outputs):
            if job["empty"]:
                assert out == {**out, "empty": 1, "aborted": 0, "halves": 0, "early": 0}, out
                continue
            exp = decoded[job["seq"]]
            summary = {k: exp[k] for k in ("expect_halves", "early", "aborted", "buffer")}
            if exp["aborted"]:
                assert out["empty"] == 1 and out["aborted"] == 1 and out["halves"] == 0, out
            else:
                assert out["empty"] == 0 and out["aborted"] == 0, out
                assert out["halves"] == exp["expect_halves"], f"job {job['seq']}: {out}, {summary}"
                assert out["early"] == int(exp["early"]), f"job {job['seq']}: {out}, {summary}"
                assert out["dec_buf"] == exp["buffer"]
            buffer, _ = next(releases)
            assert buffer == job["in_buf"], f"job {job['seq']}: input buffer {buffer} released"
            finished += 1
        assert next(releases, None) is None, "input buffer released for an empty record"
        return finished


async def setup(dut, seed):
    bench = Bench(dut, random.Random(seed))
    await bench.start()
    return bench


@cocotb.test()
async def halves_and_stop_test(dut):
    """Random jobs over every window count, CRC mode and iteration count, output always ready."""
    bench = await setup(dut, 1)
    jobs = [make_job(bench.rng, seq) for seq in range(40)]
    await bench.run(jobs)
    early = sum(o["early"] for o in bench.outputs)
    full = sum(1 for o in bench.outputs if not o["early"])
    dut._log.info(f"{early} jobs stopped early, {full} ran every half, "
                  f"worst barrier to start {bench.resolve_worst} cycles")
    assert early >= 5 and full >= 5, "stop test outcomes not both exercised"


@cocotb.test()
async def pipelined_with_backpressure(dut):
    """Back-to-back jobs with empty records between them, a slow output stage and late releases."""
    bench = await setup(dut, 2)
    bench.out_ready_rate = 0.2
    jobs = []
    for seq in range(40):
        jobs.append(make_job(bench.rng, seq % 256, empty=bench.rng.random() < 0.25))
    await bench.run(jobs)


@cocotb.test()
async def abort_in_decode(dut):
    """Aborts at random points: the job leaves empty and aborted, its buffers come free."""
    bench = await setup(dut, 3)
    bench.out_ready_rate = 0.6
    jobs = [make_job(bench.rng, seq, empty=bench.rng.random() < 0.15) for seq in range(50)]
    await bench.run(jobs, abort_rate=0.006)
    aborted = sum(o["aborted"] for o in bench.outputs)
    dut._log.info(f"{aborted} of {len(jobs)} jobs aborted")
    assert aborted >= 5, "too few aborts"


def test_iter_ctrl():
    listed = {str(path) for path in read_flist("rtl/payload.f")}
    sources = [s for s in RTL_SOURCES if str(ROOT / s) not in listed]
    run(
        name="iter_ctrl_w4",
        toplevel="tb_iter_ctrl",
        test_module="test_iter_ctrl",
        sources=[*sources, "dv/units/tb/tb_iter_ctrl.sv"],
        parameters={"WINDOWS": WINDOWS},
        seed=31,
    )
