import random
import sys
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from common.runner import run

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from gr_model import DEFAULT_CODE, encode_job, permutation_legal, puncture, soft_count  # noqa: E402
from gr_model.transaction import pack_beats  # noqa: E402

PERIOD_NS = 10
N_MIN = 16
N_MAX = 4096
ALL_ONES = (1 << 32) - 1
JOB_WAIT_LIMIT = 200000


# JOBS AND EXPECTED CODEWORDS

def random_permutation(rng, n):
    while True:
        p0 = rng.randrange(1, n)
        others = [rng.randrange(n) for _ in range(3)]
        if permutation_legal(n, p0, *others):
            return (p0, *others)


def length_with_residue(rng, residue, low=N_MIN, high=N_MAX):
    while True:
        n = 4 * rng.randint(low // 4, high // 4)
        if n % DEFAULT_CODE.period == residue:
            return n


def random_mask(rng):
    mask_len = rng.randint(1, 32)
    pick = rng.random()
    if pick < 0.12:
        mask = 0
    elif pick < 0.25:
        mask = ALL_ONES
    elif pick < 0.35:
        mask = 1 << rng.randrange(mask_len)
    else:
        mask = rng.getrandbits(32)
    return mask, mask_len


def make_job(rng, n, perm=None, mask=None, mask_len=None):
    if perm is None:
        perm = random_permutation(rng, n)
    if mask is None:
        mask, mask_len = random_mask(rng)
    job = dict(n=n, p=perm, mask=mask, mask_len=mask_len, tag=rng.randrange(256),
               noise=rng.getrandbits(64))
    job["bits"] = np.array([rng.randrange(2) for _ in range(2 * n)], dtype=np.uint8)
    return job


def expected_beats(job):
    """Codeword beats of the reference model, as (tdata, tkeep, tlast, tuser)."""
    codeword = encode_job(job["bits"][None], job["n"], *job["p"])
    sent = puncture(codeword, job["mask"], job["mask_len"])[0]
    assert sent.size == soft_count(job["n"], job["mask"], job["mask_len"])
    beats = pack_beats(sent)
    return [(data, keep, index == len(beats) - 1, job["tag"])
            for index, (data, keep) in enumerate(beats)]


def bits_frame(job):
    data = np.packbits(job["bits"], bitorder="little").tobytes()
    return AxiStreamFrame(data)


# BENCH

class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis_bits"), dut.clk_i,
                                      dut.rst_ni, reset_active_level=False)
        self.source.log.setLevel("WARNING")
        self.ready_rate = 1.0
        self.rng = random.Random(0)
        self.beats = []
        self.beat_times = []
        self.accept_times = []
        self.accept_busy = []
        self.valid_in_reset = 0
        self.stall_cycles = 0
        self.advance = dut.u_encoder.u_core.advance
        cocotb.start_soon(self.monitor())

    def set_gaps(self, rate, seed):
        """Input beats offered with the given probability a cycle."""
        rng = random.Random(seed)

        # A generator is kept even at full rate, since clearing one can leave the source paused.
        def pauses():
            while True:
                yield rate < 1.0 and rng.random() >= rate

        self.source.set_pause_generator(pauses())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            dut.m_axis_enc_tready.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if not int(dut.rst_ni.value):
                self.valid_in_reset += int(dut.m_axis_enc_tvalid.value)
                continue
            self.stall_cycles += 1 - int(self.advance.value)
            if int(dut.m_axis_enc_tvalid.value) and int(dut.m_axis_enc_tready.value):
                self.beats.append((int(dut.m_axis_enc_tdata.value), int(dut.m_axis_enc_tkeep.value),
                                   bool(int(dut.m_axis_enc_tlast.value)),
                                   int(dut.m_axis_enc_tuser.value)))
                self.beat_times.append(get_sim_time("ns") // PERIOD_NS)

    async def push_job(self, job):
        """Offer the job until it is taken, then queue its decoded bits."""
        dut = self.dut
        dut.job_valid_i.value = 1
        dut.job_n_i.value = job["n"]
        dut.job_p0_i.value = job["p"][0]
        dut.job_p1_i.value = job["p"][1]
        dut.job_p2_i.value = job["p"][2]
        dut.job_p3_i.value = job["p"][3]
        dut.job_mask_i.value = job["mask"]
        dut.job_mask_len_i.value = job["mask_len"]
        dut.job_tag_i.value = job["tag"]
        dut.job_noise_i.value = job["noise"]
        for _ in range(JOB_WAIT_LIMIT):
            await ReadOnly()
            taken = int(dut.job_ready_o.value)
            if taken:
                self.accept_times.append(get_sim_time("ns") // PERIOD_NS)
                self.accept_busy.append(int(dut.busy_o.value))
            await RisingEdge(dut.clk_i)
            if taken:
                break
        if not taken:
            enc = dut.u_encoder
            dut._log.error(f"fill {int(enc.fill_state_q.value)} owned {int(enc.owned_q.value)} core {int(enc.u_core.state_q.value)} issue {int(enc.u_core.issue_q.value)} acc {int(enc.u_core.acc_count_q.value)} last {int(enc.u_core.acc_last_q.value)} job {job['n']} {job['mask']:#x} {job['mask_len']} beats {len(self.beats)}")
        assert taken, f"time-out: job {job['tag']} not taken"
        dut.job_valid_i.value = 0
        await self.source.send(bits_frame(job))

    async def push_jobs(self, jobs, gap_max=0, rng=None):
        for job in jobs:
            await self.push_job(job)
            if gap_max:
                await ClockCycles(self.dut.clk_i, rng.randint(0, gap_max))

    async def wait_beats(self, count, limit):
        dut = self.dut
        for _ in range(limit):
            if len(self.beats) >= count:
                break
            await RisingEdge(dut.clk_i)
        assert len(self.beats) >= count, f"time-out: {len(self.beats)} of {count} beats"

    async def wait_idle(self, limit=20000):
        dut = self.dut
        for _ in range(limit):
            await ReadOnly()
            if not int(dut.busy_o.value) and not int(dut.job_valid_i.value) and self.source.empty():
                break
            await RisingEdge(dut.clk_i)
        await RisingEdge(dut.clk_i)
        assert not int(dut.busy_o.value), "encoder still busy"


def check_beats(got, jobs):
    expected = [beat for job in jobs for beat in expected_beats(job)]
    assert len(got) == len(expected), f"{len(got)} beats, expected {len(expected)}"
    for index, (beat, reference) in enumerate(zip(got, expected)):
        assert beat == reference, (
            f"beat {index}: got data {beat[0]:#018x} keep {beat[1]:#04x} last {beat[2]} tag {beat[3]}, "
            f"expected data {reference[0]:#018x} keep {reference[1]:#04x} last {reference[2]} "
            f"tag {reference[3]}")


async def reset(dut, cycles=3):
    dut.rst_ni.value = 0
    dut.job_valid_i.value = 0
    await ClockCycles(dut.clk_i, cycles)
    await Timer(PERIOD_NS // 2, unit="ns")
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def start(dut):
    # Reset is low before the first clock edge, as the assertions sample from it.
    dut.rst_ni.value = 0
    dut.job_valid_i.value = 0
    dut.m_axis_enc_tready.value = 0
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start(start_high=False))
    bench = Bench(dut)
    await reset(dut)
    return bench


# TESTS

@cocotb.test()
async def residues_and_masks(dut):
    """Every residue of N mod 7, N from 16 to 4096, random masks and permutations, with stalls."""
    bench = await start(dut)
    rng = random.Random(7)
    lengths = [16, 4096, 24, 20, 4092, 44]
    for residue in range(1, 7):
        lengths += [length_with_residue(rng, residue, high=512) for _ in range(3)]
        lengths.append(length_with_residue(rng, residue, low=512))
    rng.shuffle(lengths)
    jobs = [make_job(rng, n) for n in lengths]
    jobs[0].update(mask=ALL_ONES, mask_len=32)
    jobs[1].update(mask=0, mask_len=32)
    jobs.append(make_job(rng, 24, perm=(5, 2, 0, 2), mask=0x4C7, mask_len=12))
    # K a multiple of 64 with the last couples punctured, so the final beat is full and TLAST
    # must wait for the end of the block
    jobs.append(make_job(rng, 16, mask=0xFFFF, mask_len=24))
    jobs.append(make_job(rng, 100, mask=0xFF, mask_len=25))
    for mask_len in range(1, 33):
        mask = rng.getrandbits(32) if mask_len % 5 else ALL_ONES
        jobs.append(make_job(rng, length_with_residue(rng, 1 + mask_len % 6, high=160), mask=mask,
                             mask_len=mask_len))
    residues = {job["n"] % 7 for job in jobs}
    assert residues == set(range(1, 7)), f"residues {residues}"

    for round_index, (ready_rate, input_rate, gap_max) in enumerate(
            [(1.0, 1.0, 0), (0.5, 0.6, 3), (0.04, 0.3, 0), (0.9, 1.0, 40)]):
        bench.beats.clear()
        bench.ready_rate = ready_rate
        bench.set_gaps(input_rate, 100 + round_index)
        selected = jobs if round_index in (0, 1) else jobs[round_index::3]
        bench.stall_cycles = 0
        await bench.push_jobs(selected, gap_max, rng)
        await bench.wait_idle(limit=400000)
        check_beats(bench.beats, selected)
        dut._log.info(f"round {round_index}: {len(selected)} jobs, {len(bench.beats)} beats, "
                      f"{bench.stall_cycles} stalled cycles")
        if ready_rate < 0.1:
            assert bench.stall_cycles > 1000, "the slow sink never stopped the encoder"


@cocotb.test()
async def back_to_back_changes(dut):
    """Jobs that change N, P0..P3 and mask, pushed while the previous one is still encoding."""
    bench = await start(dut)
    rng = random.Random(11)
    jobs = []
    for index in range(24):
        n = length_with_residue(rng, 1 + index % 6, high=600 if index % 3 else 2048)
        jobs.append(make_job(rng, n))
    bench.ready_rate = 0.7
    bench.set_gaps(0.8, 12)
    bench.accept_busy.clear()
    await bench.push_jobs(jobs)
    await bench.wait_idle(limit=200000)
    check_beats(bench.beats, jobs)
    overlapped = sum(bench.accept_busy)
    assert overlapped >= len(jobs) // 2, f"only {overlapped} jobs arrived while one was encoding"


@cocotb.test()
async def reset_mid_codeword(dut):
    """A reset in mid-codeword ends the job; no beat leaves until a new job, which is bit-exact."""
    bench = await start(dut)
    rng = random.Random(13)
    long_job = make_job(rng, 4092, mask=ALL_ONES, mask_len=32)
    second = make_job(rng, 1000)
    bench.ready_rate = 0.6
    driver = cocotb.start_soon(bench.push_jobs([long_job, second]))
    await bench.wait_beats(20, limit=20000)
    assert int(dut.busy_o.value)

    # Reset arrives between clock edges, as an asynchronous reset may.
    await Timer(3, unit="ns")
    driver.cancel()
    dut.rst_ni.value = 0
    dut.job_valid_i.value = 0
    await ClockCycles(dut.clk_i, 4)
    await Timer(PERIOD_NS // 2, unit="ns")
    dut.rst_ni.value = 1
    assert bench.valid_in_reset == 0, "codeword beat during reset"
    assert not int(dut.busy_o.value), "busy after reset"

    # Nothing leaves with the sink ready and no new job
    bench.beats.clear()
    bench.ready_rate = 1.0
    await RisingEdge(dut.clk_i)
    await ClockCycles(dut.clk_i, 300)
    assert bench.beats == [], "beat after reset with no job"

    # A second reset, then a job offered in the first cycle after it
    fresh = [make_job(rng, 52), make_job(rng, 300, mask=ALL_ONES, mask_len=7)]
    await reset(dut, cycles=2)
    released = get_sim_time("ns") // PERIOD_NS
    bench.beats.clear()
    first_accept = len(bench.accept_times)
    await bench.push_jobs(fresh)
    assert bench.accept_times[first_accept] == released, "job not taken in the first cycle after reset"
    await bench.wait_idle()
    check_beats(bench.beats, fresh)


@cocotb.test()
async def throughput(dut):
    """Cycles a job at N = 2048: latency of one job and the interval of back-to-back jobs."""
    bench = await start(dut)
    rng = random.Random(17)
    n = 2048
    bound = 2.2 * n + 64
    jobs = [make_job(rng, n, mask=ALL_ONES, mask_len=32) for _ in range(4)]
    bench.ready_rate = 1.0
    bench.set_gaps(1.0, 0)
    await bench.push_jobs(jobs)
    await bench.wait_idle()
    check_beats(bench.beats, jobs)

    last_times = [time for time, beat in zip(bench.beat_times, bench.beats) if beat[2]]
    latency = last_times[0] - bench.accept_times[-4] + 1
    intervals = [b - a for a, b in zip(last_times, last_times[1:])]
    dut._log.info(f"N = {n}: first job {latency} cycles, intervals {intervals}, bound {bound:.0f}")
    assert latency <= bound, f"first job took {latency} cycles, bound {bound}"
    assert max(intervals) <= bound, f"job interval {max(intervals)} cycles, bound {bound}"


def test_encoder():
    run(
        name="enc",
        toplevel="tb_enc",
        test_module="test_encoder",
        flist=None,
        sources=[
            "rtl/gr_ctc_pkg.sv",
            "rtl/gr_ram_2p.sv",
            "rtl/gr_enc_core.sv",
            "rtl/gr_encoder.sv",
            "dv/units/tb/tb_enc.sv",
        ],
        seed=3,
    )
