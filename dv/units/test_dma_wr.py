import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiStreamBus, AxiStreamFrame, AxiStreamSource, AxiWriteBus
from cocotbext.axi.constants import AxiResp

from common.runner import run

# Figures of the interface specification, section Gateway DMA
BEAT_BYTES = 16
MAX_BURST_BEATS = 16
PAGE_BYTES = 4096
SLOTS = 8
STREAM_BYTES = 8
WRITE_ERROR = 1 << 30
AW_CONSTANTS = dict(size=4, burst=0b01, lock=0, cache=0b0011, prot=0, qos=0, region=0)
OUTPUT_ID = 0
STATUS_ID = 1

# The RAM model's length must fit a Python index, so test addresses stay below 2^62.
ADDRESS_BITS = 62


def page_split(addr, beats):
    """Burst lengths of the microarchitecture's split rule: 16 beats, or up to the end of the page."""
    lengths = []
    while beats:
        room = (PAGE_BYTES - addr % PAGE_BYTES) // BEAT_BYTES
        length = min(MAX_BURST_BEATS, room, beats)
        lengths.append(length)
        addr += length * BEAT_BYTES
        beats -= length
    return lengths


class Job:
    """One job as the output stage hands it over: decoded bytes (if any), then its status word."""

    def __init__(self, index, rng, n=None, decoded=None, post=None, out_fail=0.0, status_fail=0.0,
                 near_page_end=0.3):
        self.index = index
        self.slot = index % SLOTS
        # Only the low bits of the tag name the slot, so the upper ones are set at random.
        self.tag = self.slot | rng.randrange(32) << 3
        self.decoded = rng.random() < 0.8 if decoded is None else decoded
        self.n = n if n is not None else rng.choice(
            [16, 20, 28, 32, 36, 60, 64, 68, 124, 128, 132, 256, 424, 1000, 2048, 4096])
        self.post = rng.random() < 0.7 if post is None else post

        self.data = bytes(rng.getrandbits(8) for _ in range(self.n // 4)) if self.decoded else b""
        self.beats = -(-len(self.data) // BEAT_BYTES)

        area = rng.getrandbits(ADDRESS_BITS - 20) << 20
        if rng.random() < near_page_end:
            offset = PAGE_BYTES - BEAT_BYTES * rng.randint(1, 20)
        else:
            offset = BEAT_BYTES * rng.randrange(PAGE_BYTES // BEAT_BYTES)
        self.out_addr = area + offset
        self.status_addr = area + 0x3000 + BEAT_BYTES * rng.randrange(0x80)

        halves = rng.randint(1, 32) if self.decoded else 0
        flags = 0 if self.decoded else rng.choice([1, 1 << 3, 1 << 4, 1 << 5])
        self.status_in = (self.tag | (index & 0xFF) << 8 | halves << 16 | rng.getrandbits(2) << 22
                          | flags << 24 | (rng.getrandbits(2) << 25 if self.decoded else 0))

        self.fail_beats = set()
        if self.decoded and rng.random() < out_fail:
            self.fail_beats = {rng.randrange(self.beats) for _ in range(rng.randint(1, 2))}
        self.status_fails = rng.random() < status_fail

    def beat_addr(self, beat):
        return self.out_addr + BEAT_BYTES * beat

    @property
    def out_error(self):
        return bool(self.fail_beats)

    @property
    def written_status(self):
        return self.status_in | (WRITE_ERROR if self.out_error else 0)

    @property
    def posted_status(self):
        return self.written_status | (WRITE_ERROR if self.status_fails else 0)


class FaultyRam(AxiRamWrite):
    """AXI RAM whose writes to chosen beats fail with SLVERR, or DECERR on a coin toss."""

    def __init__(self, *args, rng, **kwargs):
        super().__init__(*args, **kwargs)
        self.fail_beats = set()
        self.rng = rng
        send = self.b_channel.send

        async def send_response(response):
            if int(response.bresp) == AxiResp.SLVERR and self.rng.random() < 0.5:
                response.bresp = AxiResp.DECERR
            await send(response)

        self.b_channel.send = send_response

    async def _write(self, address, data):
        if address & ~(BEAT_BYTES - 1) in self.fail_beats:
            raise IOError("injected write error")
        self.write(address % self.size, data)


def chance_pauses(bench, name):
    """A ready or valid held low with the bench's current rate, or forced low by its hold flag."""
    while True:
        rate, hold = bench.rates[name], bench.holds[name]
        yield hold or (rate < 1.0 and bench.rng.random() >= rate)


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rates = dict(stream=1.0, aw=1.0, w=1.0, b=1.0, post=1.0)
        self.holds = dict(stream=False, aw=False, w=False, b=False)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk_i, dut.rst_ni,
                                      reset_active_level=False)
        self.ram = FaultyRam(AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk_i, dut.rst_ni,
                             reset_active_level=False, size=2**ADDRESS_BITS, rng=random.Random(seed + 1))
        for log in (self.source.log, self.ram.log):
            log.setLevel(logging.ERROR)
        self.source.set_pause_generator(chance_pauses(self, "stream"))
        self.ram.aw_channel.set_pause_generator(chance_pauses(self, "aw"))
        self.ram.w_channel.set_pause_generator(chance_pauses(self, "w"))
        self.ram.b_channel.set_pause_generator(chance_pauses(self, "b"))
        self.clear_records()
        cocotb.start_soon(self.monitor())

    def clear_records(self):
        self.sample = 0
        self.aws = []
        self.ws = []
        self.bs = []
        self.dones = []
        self.posts = []
        self.frees = []
        self.stalls = 0
        self.in_reset_active = 0
        self.quiesce_at = None
        self.aw_rises_after_quiesce = 0
        self.last_awvalid = 0
        self.pending_aw = None

    async def monitor(self):
        """Records every handshake, sampled after the edge that leads to the edge which takes it."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            dut.post_ready_i.value = int(self.rng.random() < self.rates["post"])
            await ReadOnly()
            self.sample += 1
            if not int(dut.rst_ni.value):
                self.in_reset_active += int(dut.m_axi_awvalid.value) + int(dut.m_axi_wvalid.value)
                self.in_reset_active += int(dut.m_axi_bready.value)
                self.last_awvalid = 0
                continue
            awvalid = int(dut.m_axi_awvalid.value)
            if awvalid and int(dut.m_axi_awready.value):
                self.aws.append(dict(
                    sample=self.sample, id=int(dut.m_axi_awid.value), addr=int(dut.m_axi_awaddr.value),
                    len=int(dut.m_axi_awlen.value), size=int(dut.m_axi_awsize.value),
                    burst=int(dut.m_axi_awburst.value), lock=int(dut.m_axi_awlock.value),
                    cache=int(dut.m_axi_awcache.value), prot=int(dut.m_axi_awprot.value),
                    qos=int(dut.m_axi_awqos.value), region=int(dut.m_axi_awregion.value)))
            if self.quiesce_at is not None and awvalid and not self.last_awvalid:
                self.aw_rises_after_quiesce += 1
            self.last_awvalid = awvalid
            waiting = awvalid and not int(dut.m_axi_awready.value)
            self.pending_aw = (int(dut.m_axi_awid.value), int(dut.m_axi_awaddr.value)) if waiting else None
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self.ws.append((int(dut.m_axi_wdata.value), int(dut.m_axi_wstrb.value),
                                int(dut.m_axi_wlast.value)))
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.bs.append(dict(sample=self.sample, id=int(dut.m_axi_bid.value),
                                    resp=int(dut.m_axi_bresp.value)))
            if int(dut.done_valid_o.value):
                self.dones.append((self.sample, int(dut.done_error_o.value)))
            if int(dut.post_valid_o.value) and int(dut.post_ready_i.value):
                self.posts.append((self.sample, int(dut.post_o.value)))
            if int(dut.free_o.value):
                self.frees.append(self.sample)
            if int(dut.s_axis_tvalid.value) and not int(dut.s_axis_tready.value):
                self.stalls += 1

    # JOB DRIVER

    async def write_slot(self, job):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.slot_we_i.value = 1
        dut.slot_index_i.value = job.slot
        dut.slot_out_addr_i.value = job.out_addr
        dut.slot_status_addr_i.value = job.status_addr
        dut.slot_post_i.value = int(job.post)
        await RisingEdge(dut.clk_i)
        dut.slot_we_i.value = 0

    def prepare_memory(self, job):
        """Pattern bytes around the job's output and status, so a stray or missing byte shows."""
        self.ram.write(job.out_addr, bytes([0x5A]) * (BEAT_BYTES * (job.beats + 1)))
        self.ram.write(job.status_addr, bytes([0xC3]) * BEAT_BYTES)
        self.ram.fail_beats |= {job.beat_addr(beat) for beat in job.fail_beats}
        if job.status_fails:
            self.ram.fail_beats.add(job.status_addr)

    async def post_status(self, job):
        dut = self.dut
        await RisingEdge(dut.clk_i)
        dut.status_valid_i.value = 1
        dut.status_i.value = job.status_in
        while True:
            await ReadOnly()
            taken = int(dut.status_ready_o.value)
            await RisingEdge(dut.clk_i)
            if taken:
                break
        dut.status_valid_i.value = 0

    async def run_jobs(self, jobs, status_gap=3, wait_stream=True):
        """Hands jobs over in order; a slot is reused only after it has been freed."""
        for job in jobs:
            while len(self.frees) < job.index - SLOTS + 1 - self.free_base:
                await RisingEdge(self.dut.clk_i)
            self.prepare_memory(job)
            await self.write_slot(job)
            if job.decoded:
                await self.source.send(AxiStreamFrame(job.data, tuser=job.tag))
                if wait_stream:
                    await self.source.wait()
            await ClockCycles(self.dut.clk_i, self.rng.randint(0, status_gap))
            await self.post_status(job)

    async def drain(self, jobs, limit=200000):
        for _ in range(limit):
            await RisingEdge(self.dut.clk_i)
            if len(self.frees) >= len(jobs) and not int(self.dut.busy_o.value) and int(
                    self.dut.idle_o.value):
                return
        raise AssertionError(f"{len(self.frees)} of {len(jobs)} slots freed, DMA still busy")

    # CHECKS

    def bursts(self):
        """AW records in order, each with its W beats, and with its response for the ID."""
        beats = iter(self.ws)
        responses = {OUTPUT_ID: iter([b for b in self.bs if b["id"] == OUTPUT_ID]),
                     STATUS_ID: iter([b for b in self.bs if b["id"] == STATUS_ID])}
        result = []
        for aw in self.aws:
            burst = dict(aw)
            burst["beats"] = [next(beats) for _ in range(aw["len"] + 1)]
            burst["b"] = next(responses[aw["id"]], None)
            result.append(burst)
        assert next(beats, None) is None, "W beats left over after the last burst"
        return result

    def check_bursts(self, bursts):
        for burst in bursts:
            for name, value in AW_CONSTANTS.items():
                assert burst[name] == value, f"AW{name.upper()} {burst[name]} in {burst}"
            assert burst["id"] in (OUTPUT_ID, STATUS_ID)
            assert burst["addr"] % BEAT_BYTES == 0
            assert burst["len"] < MAX_BURST_BEATS
            assert burst["addr"] % PAGE_BYTES + BEAT_BYTES * (burst["len"] + 1) <= PAGE_BYTES, \
                f"burst at {burst['addr']:#x} of {burst['len'] + 1} beats crosses 4 KB"
            lasts = [last for _, _, last in burst["beats"]]
            assert lasts == [0] * burst["len"] + [1], f"WLAST pattern {lasts}"

    def check_jobs(self, jobs):
        bursts = self.bursts()
        self.dut._log.info(f"{len(jobs)} jobs, {sum(job.beats for job in jobs)} output beats, "
                           f"{len(bursts)} bursts, {len(self.ws)} data beats, {len(self.posts)} posts")
        self.check_bursts(bursts)
        output = [burst for burst in bursts if burst["id"] == OUTPUT_ID]
        status = [burst for burst in bursts if burst["id"] == STATUS_ID]
        assert len(self.bs) == len(bursts), f"{len(self.bs)} responses for {len(bursts)} bursts"

        # Output bursts: job order, split rule, data and strobes
        decoded = [job for job in jobs if job.decoded]
        position = 0
        last_response = {}
        for job in decoded:
            lengths = page_split(job.out_addr, job.beats)
            addr = job.out_addr
            for length in lengths:
                burst = output[position]
                position += 1
                assert (burst["addr"], burst["len"] + 1) == (addr, length), \
                    f"job {job.index}: burst {burst['addr']:#x}/{burst['len'] + 1}, expected {addr:#x}/{length}"
                for beat_index, (data, strb, _) in enumerate(burst["beats"]):
                    beat = (addr - job.out_addr) // BEAT_BYTES + beat_index
                    chunk = job.data[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)]
                    expected_strb = (1 << len(chunk)) - 1
                    assert strb == expected_strb, \
                        f"job {job.index} beat {beat}: WSTRB {strb:#06x}, expected {expected_strb:#06x}"
                    got = data.to_bytes(BEAT_BYTES, "little")[:len(chunk)]
                    assert got == chunk, f"job {job.index} beat {beat}: data differs"
                expect_error = any(addr + BEAT_BYTES * k in {job.beat_addr(b) for b in job.fail_beats}
                                   for k in range(length))
                assert burst["b"] is not None
                assert (burst["b"]["resp"] >= 2) == expect_error, f"job {job.index}: response {burst['b']}"
                last_response[job.index] = burst["b"]["sample"]
                addr += BEAT_BYTES * length
        assert position == len(output), f"{len(output) - position} output bursts of no job"

        # Memory: every decoded byte, nothing past it
        for job in decoded:
            memory = self.ram.read(job.out_addr, BEAT_BYTES * (job.beats + 1))
            for beat in range(job.beats + 1):
                if beat in job.fail_beats:
                    continue
                got = memory[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)]
                chunk = job.data[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)]
                expected = chunk + bytes([0x5A]) * (BEAT_BYTES - len(chunk))
                assert got == expected, f"job {job.index}: memory beat {beat} {got.hex()} != {expected.hex()}"

        # Status writes: one a job, in order, after the job's last output response
        assert len(status) == len(jobs), f"{len(status)} status writes for {len(jobs)} jobs"
        for job, burst in zip(jobs, status):
            assert burst["addr"] == job.status_addr and burst["len"] == 0, f"job {job.index}: {burst}"
            data, strb, _ = burst["beats"][0]
            assert strb == 0xFFFF, f"job {job.index}: status WSTRB {strb:#x}"
            assert data == job.written_status, \
                f"job {job.index}: status beat {data:#034x}, expected {job.written_status:#010x}"
            assert (burst["b"]["resp"] >= 2) == job.status_fails
            if job.decoded:
                assert burst["sample"] > last_response[job.index], \
                    f"job {job.index}: status address before the last output response"
            memory = self.ram.read(job.status_addr, BEAT_BYTES)
            expected = (bytes([0xC3]) * BEAT_BYTES if job.status_fails
                        else job.written_status.to_bytes(4, "little") + bytes(BEAT_BYTES - 4))
            assert memory == expected, f"job {job.index}: status memory {memory.hex()}"

        # Completions, posts and slot releases
        assert [error for _, error in self.dones] == [int(job.out_error) for job in decoded]
        expected_posts = [job.posted_status for job in jobs if job.post]
        assert [word for _, word in self.posts] == expected_posts, "posted status words"
        assert len(self.frees) == len(jobs)
        post_samples = iter(sample for sample, _ in self.posts)
        for job, burst, free in zip(jobs, status, self.frees):
            assert free > burst["b"]["sample"], f"job {job.index}: slot freed before the status response"
            if job.post:
                assert free > next(post_samples), f"job {job.index}: slot freed before the post"


async def start(dut, seed):
    dut.rst_ni.value = 0
    for name in ["quiesce_i", "s_axis_tvalid", "s_axis_tdata", "s_axis_tkeep", "s_axis_tuser",
                 "s_axis_tlast", "status_valid_i", "status_i", "slot_we_i", "slot_index_i",
                 "slot_out_addr_i", "slot_status_addr_i", "slot_post_i", "post_ready_i"]:
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    bench = Bench(dut, seed)
    bench.free_base = 0
    await ClockCycles(dut.clk_i, 4)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    return bench


@cocotb.test()
async def bursts_and_status(dut):
    """Random lengths and addresses near page ends: bursts, splits, last-beat strobes, status words, posts."""
    bench = await start(dut, 11)
    rng = random.Random(12)
    jobs = [Job(index, rng) for index in range(200)]
    await bench.run_jobs(jobs)
    await bench.drain(jobs)
    bench.check_jobs(jobs)
    assert bench.in_reset_active == 0


@cocotb.test()
async def stalls_and_errors(dut):
    """Random AW, W and B stalls, stream gaps and status FIFO backpressure, with write errors."""
    bench = await start(dut, 21)
    bench.rates.update(stream=0.6, aw=0.5, w=0.6, b=0.4, post=0.3)
    rng = random.Random(22)
    jobs = [Job(index, rng, out_fail=0.3, status_fail=0.2) for index in range(200)]
    await bench.run_jobs(jobs, status_gap=6)
    await bench.drain(jobs)
    bench.check_jobs(jobs)
    assert any(job.out_error for job in jobs) and any(job.status_fails for job in jobs)
    assert any(b["resp"] == AxiResp.DECERR for b in bench.bs), "no DECERR drawn"


@cocotb.test()
async def done_ordering(dut):
    """Slow responses: each status waits for its own job's writes, undecoded jobs wait their turn."""
    bench = await start(dut, 31)
    bench.rates.update(b=0.05, aw=0.7)
    rng = random.Random(32)
    pattern = [True, False, False, True, True, False, True, False, True, True, False, False]
    jobs = [Job(index, rng, n=rng.choice([16, 64, 1024]), decoded=decoded,
                out_fail=0.4 if decoded else 0.0)
            for index, decoded in enumerate(pattern * 2)]
    await bench.run_jobs(jobs, status_gap=0)
    await bench.drain(jobs)
    bench.check_jobs(jobs)


@cocotb.test()
async def stream_rate(dut):
    """N = 2,048 back to back: no stream stall at full rate with a ready port, or at the output
    stage's pace (one beat in four cycles) with a port that is ready half the time."""
    bench = await start(dut, 41)
    rng = random.Random(42)
    jobs = [Job(index, rng, n=2048, decoded=True, post=False, near_page_end=0.5) for index in range(16)]
    await bench.run_jobs(jobs, status_gap=0, wait_stream=False)
    await bench.drain(jobs)
    bench.check_jobs(jobs)
    full_rate_stalls = bench.stalls

    bench.clear_records()
    bench.free_base = len(jobs)
    bench.rates.update(stream=0.25, aw=0.5, w=0.5, b=0.5)
    more = [Job(index, rng, n=2048, decoded=True, post=False, near_page_end=0.5)
            for index in range(len(jobs), 2 * len(jobs))]
    await bench.run_jobs(more, status_gap=0, wait_stream=False)
    await bench.drain(more)
    bench.check_jobs(more)
    dut._log.info(f"stream stalls: {full_rate_stalls} at full rate, {bench.stalls} at the output pace")
    assert full_rate_stalls == 0 and bench.stalls == 0


async def wait_for(dut, condition, limit=20000, what="condition"):
    for _ in range(limit):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if condition():
            return
    raise AssertionError(f"timed out waiting for {what}")


async def set_quiesce(bench):
    """Raises QUIESCE after an edge and notes the address then waiting, if any."""
    dut = bench.dut
    await RisingEdge(dut.clk_i)
    dut.quiesce_i.value = 1
    bench.quiesce_at = bench.sample
    return bench.pending_aw


def check_quiesced(bench, before, pending):
    after = [aw for aw in bench.aws[before:]]
    assert bench.aw_rises_after_quiesce == 0, "a new address was raised under QUIESCE"
    if pending is None:
        assert not after, f"addresses issued under QUIESCE: {after}"
    else:
        assert [(aw["id"], aw["addr"]) for aw in after] == [pending], \
            f"under QUIESCE only the waiting address {pending} may go, got {after}"
    bursts = bench.bursts()
    bench.check_bursts(bursts)
    assert all(burst["b"] is not None for burst in bursts), "a response is still owed"
    assert int(bench.dut.idle_o.value) == 1, "port not idle"
    assert int(bench.dut.m_axi_awvalid.value) == 0 and int(bench.dut.m_axi_wvalid.value) == 0


@cocotb.test()
async def quiesce_output(dut):
    """QUIESCE with an output burst partly sent and the next address waiting for AWREADY."""
    bench = await start(dut, 51)
    rng = random.Random(52)
    job = Job(0, rng, n=4096, decoded=True, post=True)
    job.out_addr &= ~(PAGE_BYTES - 1)
    bench.holds.update(w=True)
    bench.prepare_memory(job)
    await bench.write_slot(job)
    await bench.source.send(AxiStreamFrame(job.data, tuser=job.tag))

    await wait_for(dut, lambda: len(bench.aws) >= 1, what="the first address")
    bench.holds.update(aw=True)
    bench.holds.update(w=False)
    await wait_for(dut, lambda: len(bench.ws) >= 5, what="some data beats")
    bench.holds.update(w=True)
    await wait_for(dut, lambda: int(dut.m_axi_awvalid.value) == 1, what="a waiting address")
    before = len(bench.aws)
    sent_before = len(bench.ws)
    pending = await set_quiesce(bench)
    assert pending is not None and sent_before < 16 * before

    bench.holds.update(aw=False, w=False)
    bench.rates.update(w=0.5, b=0.5)
    await ClockCycles(dut.clk_i, 3000)
    await ReadOnly()
    check_quiesced(bench, before, pending)
    assert len(bench.ws) == sum(aw["len"] + 1 for aw in bench.aws), "data beats of issued bursts missing"
    assert len(bench.aws) < len(page_split(job.out_addr, job.beats)), "the whole job went out"
    assert not bench.dones and not bench.posts and not bench.frees


@cocotb.test()
async def quiesce_status(dut):
    """QUIESCE with a status address waiting: it completes and posts, the next status is never issued."""
    bench = await start(dut, 61)
    rng = random.Random(62)
    jobs = [Job(index, rng, decoded=False, post=True) for index in range(2)]
    bench.holds.update(aw=True)
    for job in jobs:
        bench.prepare_memory(job)
        await bench.write_slot(job)
    await bench.post_status(jobs[0])
    await wait_for(dut, lambda: int(dut.m_axi_awvalid.value) == 1, what="the status address")
    before = len(bench.aws)
    pending = await set_quiesce(bench)
    assert pending == (STATUS_ID, jobs[0].status_addr)
    await bench.post_status(jobs[1])
    bench.holds.update(aw=False)
    await ClockCycles(dut.clk_i, 500)
    await ReadOnly()
    check_quiesced(bench, before, pending)
    assert [word for _, word in bench.posts] == [jobs[0].posted_status]
    assert len(bench.frees) == 1


@cocotb.test()
async def quiesce_arbitration(dut):
    """QUIESCE while one address waits on the bus and the other requester waits behind it."""
    bench = await start(dut, 81)
    rng = random.Random(82)
    jobs = [Job(0, rng, decoded=False, post=True), Job(1, rng, n=16, decoded=True, post=True)]
    bench.holds.update(aw=True)
    for job in jobs:
        bench.prepare_memory(job)
        await bench.write_slot(job)
    await bench.post_status(jobs[0])
    await wait_for(dut, lambda: int(dut.m_axi_awvalid.value) == 1, what="the status address")
    await RisingEdge(dut.clk_i)
    await bench.source.send(AxiStreamFrame(jobs[1].data, tuser=jobs[1].tag))
    await wait_for(dut, lambda: int(dut.u_wr.aw_valid_o.value) == 1, what="the output request")
    before = len(bench.aws)
    pending = await set_quiesce(bench)
    assert pending == (STATUS_ID, jobs[0].status_addr)
    bench.holds.update(aw=False)
    await ClockCycles(dut.clk_i, 500)
    await ReadOnly()
    check_quiesced(bench, before, pending)
    assert [word for _, word in bench.posts] == [jobs[0].posted_status]


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset with bursts in flight: AXI outputs low in reset, clean jobs from the first cycle after it."""
    bench = await start(dut, 71)
    bench.rates.update(aw=0.5, w=0.5, b=0.5, stream=0.7)
    rng = random.Random(72)
    jobs = [Job(index, rng, n=rng.choice([256, 1024, 4096]), decoded=True) for index in range(8)]
    driver = cocotb.start_soon(bench.run_jobs(jobs))
    await ClockCycles(dut.clk_i, 400)
    assert len(bench.aws) > 0 and len(bench.ws) > 0, "no traffic when the reset came"
    driver.cancel()

    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    dut.status_valid_i.value = 0
    dut.slot_we_i.value = 0
    bench.source.clear()
    await ClockCycles(dut.clk_i, 5)
    assert bench.in_reset_active == 0, "AXI valid or BREADY high in reset"

    # The next jobs' slots are set up in reset, so the first beat meets the first cycle after it.
    bench.clear_records()
    bench.free_base = 0
    bench.ram.fail_beats.clear()
    bench.rates.update(stream=1.0)
    more = [Job(index, rng, n=rng.choice([16, 128, 2048]), decoded=True) for index in range(10)]
    bench.prepare_memory(more[0])
    await bench.write_slot(more[0])
    await bench.source.send(AxiStreamFrame(more[0].data, tuser=more[0].tag))
    await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    first = bench.sample
    await bench.source.wait()
    await bench.post_status(more[0])
    await bench.run_jobs(more[1:])
    await bench.drain(more)
    bench.check_jobs(more)
    assert bench.aws[0]["sample"] < first + 40, "first job after reset was late"


def test_dma_wr():
    run(
        name="dma_wr",
        toplevel="tb_dma_wr",
        test_module="test_dma_wr",
        flist=None,
        sources=[
            "rtl/gr_ctc_pkg.sv",
            "rtl/gr_ram_2p.sv",
            "rtl/gr_fifo.sv",
            "rtl/gr_rr_arb.sv",
            "rtl/gr_dma_wr.sv",
            "rtl/gr_dma_status.sv",
            "rtl/gr_dma_wr_port.sv",
            "dv/units/tb/tb_dma_wr.sv",
        ],
        seed=5,
    )
