import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import run

WINDOWS = 8
BANK_DEPTH = 4096 // WINDOWS
READ_LATENCY = 2
CRC_SPECS = {1: (16, 0x1021), 2: (32, 0x04C11DB7)}


def block_crc(bits, width, poly):
    """The register of the CRC section: all-ones start, most significant bit first, no inversion."""
    register = (1 << width) - 1
    for bit in bits:
        feedback = bit ^ (register >> (width - 1) & 1)
        register = (register << 1) & ((1 << width) - 1)
        if feedback:
            register ^= poly
    return register


def random_job(seq, rng):
    n = rng.choice([16, 20, 24, 28, 36, 48, 64, 100, 128, 212, 256, 424, 1000, 2048, 4096])
    while True:
        windows = rng.randint(1, WINDOWS)
        win_len = 4 * -(-n // (4 * windows))
        if win_len <= BANK_DEPTH:
            break
    win_eff = -(-n // win_len)
    job = dict(
        seq=seq,
        tag=rng.randrange(256),
        n=n,
        win_len=win_len,
        win_eff=win_eff,
        last_len=n - (win_eff - 1) * win_len,
        crc_mode=rng.choice([0, 1, 2, 3]),
        empty=rng.random() < 0.15,
        flags=rng.getrandbits(7) if rng.random() < 0.3 else 0,
        buf=seq & 1,
        halves=rng.randrange(33),
        early_stop=rng.randrange(2),
        reencode=int(rng.random() < 0.4),
    )
    bits = [rng.randrange(2) for _ in range(2 * n)]
    if job["crc_mode"] in CRC_SPECS and rng.random() < 0.6:
        width, poly = CRC_SPECS[job["crc_mode"]]
        remainder = block_crc(bits[: 2 * n - width], width, poly)
        bits[2 * n - width :] = [remainder >> (width - 1 - index) & 1 for index in range(width)]
    job["bits"] = bits
    return job


def expected_status(job):
    crc_pass = 0
    if not job["empty"] and job["crc_mode"] in CRC_SPECS:
        width, poly = CRC_SPECS[job["crc_mode"]]
        crc_pass = int(block_crc(job["bits"], width, poly) == 0)
    return (job["tag"] | job["seq"] << 8 | job["halves"] << 16 | crc_pass << 22
            | job["early_stop"] << 23 | job["flags"] << 24)


def expected_beats(job):
    bits = job["bits"]
    byte_count = len(bits) // 8
    beats = []
    for first in range(0, byte_count, 8):
        count = min(8, byte_count - first)
        data = sum(bits[8 * first + index] << index for index in range(8 * count))
        beats.append((data, (1 << count) - 1, first + count == byte_count))
    return beats


class Bench:
    def __init__(self, dut, jobs, rng, ready_rate, status_rate, job_gap, enc_rate=1.0):
        self.dut = dut
        self.jobs = jobs
        self.rng = rng
        self.ready_rate = ready_rate
        self.status_rate = status_rate
        self.job_gap = job_gap
        self.enc_rate = enc_rate
        self.enc_events = []
        self.memory = {(buf, bank): [rng.randrange(4) for _ in range(BANK_DEPTH + 8)]
                       for buf in range(2) for bank in range(WINDOWS)}
        self.job_index = 0
        self.wait = 0
        self.requests = []
        self.beats = []
        self.statuses = []
        self.releases = []
        self.reads_after_release = 0
        self.cycle = 0
        self.loaded = -1

    def load_memory(self, job):
        for couple in range(job["n"]):
            bank, offset = divmod(couple, job["win_len"])
            self.memory[(job["buf"], bank)][offset] = job["bits"][2 * couple] | job["bits"][2 * couple + 1] << 1

    def drive(self):
        dut = self.dut
        present = self.job_index < len(self.jobs) and self.wait == 0
        if present:
            job = self.jobs[self.job_index]
            if self.loaded != self.job_index and not job["empty"]:
                self.load_memory(job)
            self.loaded = self.job_index
            dut.out_valid_i.value = 1
            dut.tag_i.value = job["tag"]
            dut.seq_i.value = job["seq"]
            dut.win_len_i.value = job["win_len"]
            dut.last_len_i.value = job["last_len"]
            dut.win_eff_i.value = job["win_eff"]
            dut.crc_mode_i.value = job["crc_mode"]
            dut.empty_i.value = int(job["empty"])
            dut.flags_i.value = job["flags"]
            dut.dec_buf_i.value = job["buf"]
            dut.halves_i.value = job["halves"]
            dut.early_stop_i.value = job["early_stop"]
            dut.reencode_i.value = job["reencode"]
        else:
            dut.out_valid_i.value = 0
        dut.m_axis_tready_i.value = int(self.rng.random() < self.ready_rate)
        dut.status_ready_i.value = int(self.rng.random() < self.status_rate)
        dut.enc_job_ready_i.value = int(self.rng.random() < self.enc_rate)
        dut.enc_bits_ready_i.value = int(self.rng.random() < self.enc_rate)
        bits = 0
        if len(self.requests) >= READ_LATENCY and self.requests[-READ_LATENCY] is not None:
            buf, bank, offset = self.requests[-READ_LATENCY]
            for index in range(8):
                bits |= self.memory[(buf, bank)][offset + index] << (2 * index)
        dut.dec_rd_bits_i.value = bits

    def sample(self):
        dut = self.dut
        if int(dut.out_valid_i.value) and int(dut.out_ready_o.value):
            self.job_index += 1
            self.wait = self.rng.randint(0, self.job_gap)
        elif self.wait:
            self.wait -= 1
        if int(dut.dec_rd_valid_o.value):
            request = (int(dut.dec_rd_buf_o.value), int(dut.dec_rd_bank_o.value), int(dut.dec_rd_offset_o.value))
            self.reads_after_release += int(request[0] in self.releases[-1:] and self.release_open)
            self.requests.append(request)
        else:
            self.requests.append(None)
        self.requests = self.requests[-READ_LATENCY - 1 :]
        if int(dut.m_axis_tvalid_o.value) and int(dut.m_axis_tready_i.value):
            self.beats.append((int(dut.m_axis_tdata_o.value), int(dut.m_axis_tkeep_o.value),
                               bool(int(dut.m_axis_tlast_o.value)), int(dut.m_axis_tuser_o.value)))
        if int(dut.enc_job_valid_o.value) and int(dut.enc_job_ready_i.value):
            self.enc_events.append(("job", int(dut.enc_job_seq_o.value)))
        if int(dut.enc_bits_valid_o.value) and int(dut.enc_bits_ready_i.value):
            self.enc_events.append(("bits", int(dut.enc_bits_data_o.value), int(dut.enc_bits_keep_o.value),
                                    bool(int(dut.enc_bits_last_o.value))))
        if int(dut.status_valid_o.value) and int(dut.status_ready_i.value):
            self.statuses.append(int(dut.status_o.value))
            self.release_open = False
        if int(dut.dec_release_o.value):
            self.releases.append(int(dut.dec_release_buf_o.value))
            self.release_open = True
        self.cycle += 1

    async def run(self):
        self.release_open = False
        while len(self.statuses) < len(self.jobs):
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(self.dut.clk_i)
            assert self.cycle < 400000, "time-out"


async def start(dut):
    dut.rst_ni.value = 0
    for name in ["out_valid_i", "m_axis_tready_i", "status_ready_i", "dec_rd_bits_i", "enc_job_ready_i",
                 "enc_bits_ready_i", "reencode_i"]:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def random_jobs(dut):
    """Random shapes, CRC modes, empty records and flags, with backpressure on the stream and the status FIFO."""
    await start(dut)
    rng = random.Random(21)
    for round_index, (ready_rate, status_rate, job_gap, enc_rate) in enumerate(
        [(1.0, 1.0, 0, 1.0), (0.5, 0.3, 5, 0.7), (0.9, 1.0, 30, 0.1), (0.2, 0.8, 0, 0.5)]
    ):
        jobs = [random_job((round_index * 40 + index) & 0xFF, rng) for index in range(40)]
        for index, job in enumerate(jobs):
            job["buf"] = index & 1
        bench = Bench(dut, jobs, rng, ready_rate, status_rate, job_gap, enc_rate)
        await bench.run()

        assert bench.statuses == [expected_status(job) for job in jobs], "status words differ"
        expected = []
        for job in jobs:
            if not job["empty"]:
                expected += [(data, keep, last, job["tag"]) for data, keep, last in expected_beats(job)]
        assert len(bench.beats) == len(expected), f"{len(bench.beats)} beats, expected {len(expected)}"
        for index, (got, reference) in enumerate(zip(bench.beats, expected)):
            assert got == reference, f"beat {index}: got {got}, expected {reference}"
        decoded = [job for job in jobs if not job["empty"]]
        assert bench.releases == [job["buf"] for job in decoded], "decision buffer releases differ"
        assert bench.reads_after_release == 0, "decision read after the buffer was released"
        # the encoder gets each re-encoded job, then exactly its decoded beats
        expected_enc = []
        for job in jobs:
            if job["reencode"] and not job["empty"]:
                expected_enc.append(("job", job["seq"]))
                expected_enc += [("bits", data, keep, last) for data, keep, last in expected_beats(job)]
        assert bench.enc_events == expected_enc, "encoder handoff differs"
        passes = sum(1 for job in jobs if expected_status(job) >> 22 & 1)
        assert passes > 5, "too few passing CRC checks to cover crc_pass"


@cocotb.test()
async def throughput(dut):
    """With the stream always ready a job of 2N bits leaves in about N/8 cycles."""
    await start(dut)
    rng = random.Random(4)
    job = random_job(0, rng)
    job.update(n=2048, win_len=256, win_eff=8, last_len=256, empty=False, flags=0)
    job["bits"] = [rng.randrange(2) for _ in range(4096)]
    bench = Bench(dut, [job], rng, 1.0, 1.0, 0)
    await bench.run()
    dut._log.info(f"N = 2048 in {bench.cycle} cycles")
    assert bench.cycle <= 2048 // 8 * 5 // 4 + 20, f"{bench.cycle} cycles for N = 2048"


def test_out_stage():
    run(
        name="fe_out_stage",
        toplevel="tb_fe_out_stage",
        test_module="test_out_stage",
        flist=None,
        sources=[
            "rtl/gr_ctc_pkg.sv",
            "rtl/gr_ram_2p.sv",
            "rtl/gr_fifo.sv",
            "rtl/gr_crc.sv",
            "rtl/gr_out_stage.sv",
            "dv/units/tb/tb_fe_out_stage.sv",
        ],
        seed=5,
    )
