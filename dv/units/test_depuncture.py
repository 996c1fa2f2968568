import random
from dataclasses import dataclass, field
from functools import cached_property

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from common.runner import run

WINDOWS = 4
N_MAX = 4096
BANK_DEPTH = N_MAX // WINDOWS
LANES = 8
READ_LATENCY = 2
RATE_HALF_MASK = 0x4C7  # A, B, Y1 of even couples and A, B, Y2 of odd couples, M = 12

# REFERENCE MODEL


def sent_positions(n, mask, mask_len):
    return [p for p in range(6 * n) if (mask >> (p % mask_len)) & 1]


def window_length(n, windows):
    return 4 * -(-n // (4 * windows))


@dataclass
class Job:
    tag: int
    seq: int
    n: int = 16
    mask: int = 0
    mask_len: int = 1
    windows: int = 1
    empty: bool = False

    @cached_property
    def k(self):
        return len(sent_positions(self.n, self.mask, self.mask_len))

    @property
    def win_len(self):
        return window_length(self.n, self.windows)


@dataclass
class Beat:
    lanes: list
    tag: int
    start: bool
    last: bool

    @property
    def data(self):
        return sum((value & 0xFF) << (8 * lane) for lane, value in enumerate(self.lanes))


@dataclass
class Record:
    tag: int
    seq: int
    empty: bool = False
    config_error: bool = False
    input_short: bool = False
    input_long: bool = False
    aborted: bool = False
    input_missing: bool = False
    content: list = field(default_factory=list)  # 6N soft values of a loaded job


class Unresolved(Exception):
    pass


def depuncture(job, values):
    """Soft values in transmission order placed at their codeword positions."""
    sent = set(sent_positions(job.n, job.mask, job.mask_len))
    content = []
    source = iter(values)
    for position in range(6 * job.n):
        content.append(next(source) if position in sent else 0)
    return content


def model(jobs, beats):
    """Pairs bursts with jobs by the framing rules. Returns the records and the discarded bursts."""
    pending = {job.tag for job in jobs if not job.empty}
    records = []
    discards = 0
    index = 0
    draining = False

    def next_beat():
        nonlocal index, draining
        while draining:
            if index >= len(beats):
                raise Unresolved
            beat = beats[index]
            if beat.start:
                draining = False
                break
            index += 1
            if beat.last:
                draining = False
        if index >= len(beats):
            raise Unresolved
        return beats[index]

    for job in jobs:
        if job.empty:
            records.append(Record(job.tag, job.seq, empty=True, config_error=True))
            continue
        if job.k == 0:
            pending.discard(job.tag)
            records.append(Record(job.tag, job.seq, content=[0] * (6 * job.n)))
            continue
        while True:
            beat = next_beat()
            if not beat.start:
                index += 1
                discards += beat.last
                continue
            if beat.tag == job.tag:
                record = Record(job.tag, job.seq)
                values = []
                first = True
                while True:
                    if index >= len(beats):
                        raise Unresolved
                    beat = beats[index]
                    if beat.start and not first:
                        record.input_short = True
                        break
                    first = False
                    index += 1
                    remaining = job.k - len(values)
                    values += beat.lanes[: min(LANES, remaining)]
                    if remaining <= LANES:
                        if not beat.last:
                            record.input_long = True
                            draining = True
                        break
                    if beat.last:
                        record.input_short = True
                        break
                values += [0] * (job.k - len(values))
                record.content = depuncture(job, values)
                records.append(record)
                pending.discard(job.tag)
                break
            if beat.tag in pending:
                pending.discard(job.tag)
                records.append(Record(job.tag, job.seq, empty=True, input_missing=True))
                break
            discards += 1
            index += 1
            draining = not beat.last
    return records, discards


# STIMULUS


def random_values(count):
    return [random.randrange(256) for _ in range(count)]


def burst(tag, values, last=True):
    beats = []
    for first in range(0, max(len(values), 1), LANES):
        chunk = values[first : first + LANES]
        lanes = chunk + random_values(LANES - len(chunk))
        beats.append(Beat(lanes, tag, start=first == 0, last=False))
    beats[-1].last = last
    return beats


def stray_run(last=True):
    beats = [Beat(random_values(LANES), random.randrange(256), False, False) for _ in range(random.randint(1, 3))]
    beats[-1].last = last
    return beats


def random_mask(mask_len):
    choice = random.random()
    if choice < 0.1:
        return (1 << mask_len) - 1
    if choice < 0.15:
        return 0
    mask = random.getrandbits(mask_len) | (1 << random.randrange(mask_len))
    if random.random() < 0.3:
        mask |= random.getrandbits(32) << mask_len
    return mask & 0xFFFFFFFF


def random_job(tag, seq, n_choices=(16, 20, 24, 48, 64, 100, 128, 200, 256)):
    n = random.choice(n_choices)
    mask_len = random.randint(1, 32)
    windows = random.randint(1, WINDOWS)
    return Job(tag, seq, n=n, mask=random_mask(mask_len), mask_len=mask_len, windows=windows)


def random_scenario(job_count):
    """A job list and a stream that exercises every pairing and framing rule."""
    tags = random.sample(range(256), job_count + 8)
    unknown_tags = tags[job_count:]
    jobs = []
    for seq in range(job_count):
        job = random_job(tags[seq], seq)
        if random.random() < 0.1:
            job.empty = True
        jobs.append(job)
    # The stream must end with a burst that a job takes, so that no beat is left over.
    jobs[-1].empty = False
    jobs[-1].mask |= 1

    beats = []
    cut_open = False  # the last burst ended without TLAST, so a start of burst must follow
    for position, job in enumerate(jobs):
        is_last = position == len(jobs) - 1
        if not cut_open and random.random() < 0.15:
            beats += stray_run(last=True)
        if random.random() < 0.1:
            beats += burst(random.choice(unknown_tags), random_values(random.randint(1, 20)))
            cut_open = False
        if job.empty:
            if random.random() < 0.3:
                beats += burst(job.tag, random_values(random.randint(1, 12)))
                cut_open = False
            continue
        k = job.k
        if k == 0:
            continue
        kind = "normal" if is_last else random.choice(
            ["normal"] * 4 + ["short_last", "short_start", "long_last", "long_start", "missing"]
        )
        if kind == "missing":
            continue
        if kind == "normal":
            beats += burst(job.tag, random_values(k))
            cut_open = False
        elif kind == "short_last" and k > LANES:
            beats += burst(job.tag, random_values(random.randint(1, k - LANES)))
            cut_open = False
        elif kind == "short_start" and k > LANES:
            beats += burst(job.tag, random_values(random.randint(1, k - LANES)), last=False)
            cut_open = True
        elif kind == "long_last":
            beats += burst(job.tag, random_values(k) + random_values(LANES * random.randint(1, 3)))
            cut_open = False
        elif kind == "long_start":
            beats += burst(job.tag, random_values(k) + random_values(LANES * random.randint(1, 2)), last=False)
            cut_open = True
        else:
            beats += burst(job.tag, random_values(k))
            cut_open = False
    return jobs, beats


# HARNESS


class Harness:
    """Drives setup records, the stream and the core side cycle by cycle, and checks every record."""

    def __init__(self, dut, jobs, beats, job_gap=3, beat_gap=0.3, sink_gap=10, release_gap=10):
        self.dut = dut
        self.jobs = list(jobs)
        self.beats = list(beats)
        self.job_gap = job_gap
        self.beat_gap = beat_gap
        self.sink_gap = sink_gap
        self.release_gap = release_gap
        self.pending = 0
        for job in self.jobs:
            if not job.empty:
                self.pending |= 1 << job.tag
        self.job_index = 0
        self.job_wait = random.randint(0, job_gap)
        self.beat_index = 0
        self.beat_wait = 0
        self.records = []
        self.discards = 0
        self.releases = []
        self.cycle = 0
        self.sink_state = "wait"
        self.sink_wait = random.randint(0, sink_gap)
        self.sink_hold = False
        self.read_queue = None
        self.read_pipe = []
        self.read_values = {}
        self.current = None
        self.abort_at = None
        self.sink_enabled = True
        self.fixed_release = False
        self.tready_seen = 0
        self.beats_taken_at = []

    def add_jobs(self, jobs):
        for job in jobs:
            self.jobs.append(job)
            if not job.empty:
                self.pending |= 1 << job.tag

    def drive(self):
        dut = self.dut
        dut.abort_i.value = int(self.abort_at == self.cycle)

        if self.job_index < len(self.jobs) and self.job_wait == 0:
            job = self.jobs[self.job_index]
            dut.job_valid_i.value = 1
            dut.job_n_i.value = job.n
            dut.job_mask_i.value = job.mask
            dut.job_mask_len_i.value = job.mask_len
            dut.job_tag_i.value = job.tag
            dut.job_seq_i.value = job.seq
            dut.job_soft_count_i.value = 0 if job.empty else job.k
            dut.job_win_len_i.value = job.win_len
            dut.job_empty_i.value = int(job.empty)
            dut.job_config_error_i.value = int(job.empty)
        else:
            dut.job_valid_i.value = 0

        if self.beat_index < len(self.beats) and self.beat_wait == 0:
            beat = self.beats[self.beat_index]
            dut.s_axis_tvalid_i.value = 1
            dut.s_axis_tdata_i.value = beat.data
            dut.s_axis_tuser_i.value = beat.tag | (int(beat.start) << 8)
            dut.s_axis_tlast_i.value = int(beat.last)
        else:
            dut.s_axis_tvalid_i.value = 0

        dut.pending_i.value = self.pending
        dut.out_ready_i.value = int(self.sink_state == "accept" and not self.sink_hold)

        rd_valid = 0
        rd_offset = 0
        if self.sink_state == "read":
            for window, offsets in enumerate(self.read_queue):
                if offsets:
                    rd_valid |= 1 << window
                    rd_offset |= offsets[0] << (12 * window)
            dut.rd_buf_i.value = self.current.buf
        dut.rd_valid_i.value = rd_valid
        dut.rd_offset_i.value = rd_offset
        dut.in_release_i.value = int(self.sink_state == "release")
        dut.in_release_buf_i.value = self.current.buf if self.sink_state == "release" else 0
        self.read_pipe.append(
            [(window, self.read_queue[window][0]) for window in range(WINDOWS) if rd_valid >> window & 1]
            if self.sink_state == "read"
            else []
        )

    def sample(self):
        dut = self.dut
        if int(dut.job_valid_i.value) and int(dut.job_ready_o.value):
            self.job_index += 1
            self.job_wait = random.randint(0, self.job_gap)
        elif self.job_wait:
            self.job_wait -= 1

        tready = int(dut.s_axis_tready_o.value)
        self.tready_seen += tready
        if int(dut.s_axis_tvalid_i.value) and tready:
            self.beats_taken_at.append(self.cycle)
            self.beat_index += 1
            self.beat_wait = 1 if random.random() < self.beat_gap else 0
            if self.beat_wait and random.random() < 0.2:
                self.beat_wait = random.randint(2, 12)
        elif self.beat_wait:
            self.beat_wait -= 1

        if int(dut.release_o.value):
            tag = int(dut.release_tag_o.value)
            assert self.pending >> tag & 1, f"release of tag {tag}, which is not pending"
            self.pending &= ~(1 << tag)
            self.releases.append(tag)
        self.discards += int(dut.discard_o.value)

        # read responses of the request made READ_LATENCY cycles ago
        if len(self.read_pipe) > READ_LATENCY:
            for window, offset in self.read_pipe[-1 - READ_LATENCY]:
                couple = int(dut.rd_couple_o.value) >> (48 * window) & ((1 << 48) - 1)
                self.read_values[window * self.current.win_len + offset] = couple
        self.read_pipe = self.read_pipe[-READ_LATENCY - 1 :]

        self.step_sink()
        self.cycle += 1

    def step_sink(self):
        dut = self.dut
        if self.sink_state == "wait":
            if self.sink_wait:
                self.sink_wait -= 1
            elif self.sink_enabled:
                self.sink_state = "accept"
        elif self.sink_state == "accept":
            if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                record = Record(
                    int(dut.out_tag_o.value),
                    int(dut.out_seq_o.value),
                    empty=bool(int(dut.out_empty_o.value)),
                    config_error=bool(int(dut.out_config_error_o.value)),
                    input_short=bool(int(dut.out_input_short_o.value)),
                    input_long=bool(int(dut.out_input_long_o.value)),
                    aborted=bool(int(dut.out_aborted_o.value)),
                    input_missing=bool(int(dut.out_input_missing_o.value)),
                )
                record.buf = int(dut.out_buf_o.value)
                job = next(job for job in self.jobs if job.seq == record.seq)
                record.win_len = job.win_len
                record.n = job.n
                self.records.append(record)
                if record.empty:
                    self.sink_state = "wait"
                    self.sink_wait = random.randint(0, self.sink_gap)
                else:
                    self.current = record
                    self.read_values = {}
                    self.read_queue = []
                    for window in range(WINDOWS):
                        first = window * record.win_len
                        count = max(0, min(record.win_len, record.n - first))
                        self.read_queue.append(list(range(count)))
                    self.sink_state = "read"
        elif self.sink_state == "read":
            for offsets in self.read_queue:
                if offsets:
                    offsets.pop(0)
            if not any(self.read_queue):
                self.sink_state = "drain"
                self.sink_wait = READ_LATENCY + 1
        elif self.sink_state == "drain":
            self.sink_wait -= 1
            if self.sink_wait == 0:
                record = self.current
                record.content = []
                for couple in range(record.n):
                    word = self.read_values[couple]
                    record.content += [word >> (8 * position) & 0xFF for position in range(6)]
                self.sink_state = "hold"
                self.sink_wait = self.release_gap if self.fixed_release else random.randint(0, self.release_gap)
        elif self.sink_state == "hold":
            if self.sink_wait:
                self.sink_wait -= 1
            else:
                self.sink_state = "release"
        elif self.sink_state == "release":
            self.sink_state = "wait"
            self.sink_wait = random.randint(0, self.sink_gap)

    async def run_until(self, record_count, limit=200000):
        while len(self.records) < record_count or self.sink_state not in ("wait", "accept"):
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(self.dut.clk_i)
            assert self.cycle < limit, f"time-out with {len(self.records)} of {record_count} records"

    async def idle(self, cycles):
        for _ in range(cycles):
            self.drive()
            await ReadOnly()
            self.sample()
            await RisingEdge(self.dut.clk_i)


def check_records(got, expected):
    assert len(got) == len(expected), f"{len(got)} records, expected {len(expected)}"
    for index, (record, reference) in enumerate(zip(got, expected)):
        where = f"record {index} (tag {reference.tag}, seq {reference.seq})"
        assert (record.tag, record.seq) == (reference.tag, reference.seq), f"{where}: got tag {record.tag} seq {record.seq}"
        for name in ("empty", "config_error", "input_short", "input_long", "aborted", "input_missing"):
            assert getattr(record, name) == getattr(reference, name), (
                f"{where}: {name} is {getattr(record, name)}, expected {getattr(reference, name)}"
            )
        if not reference.empty:
            mismatches = [p for p, (a, b) in enumerate(zip(record.content, reference.content)) if a != (b & 0xFF)]
            assert len(record.content) == len(reference.content), f"{where}: content length"
            assert not mismatches, f"{where}: {len(mismatches)} positions differ, first at {mismatches[0]}"


async def start(dut):
    global WINDOWS, BANK_DEPTH
    WINDOWS = int(dut.WINDOWS.value)
    BANK_DEPTH = N_MAX // WINDOWS
    dut.rst_ni.value = 0
    for name in (
        "abort_i",
        "job_valid_i",
        "s_axis_tvalid_i",
        "out_ready_i",
        "in_release_i",
        "rd_valid_i",
        "pending_i",
    ):
        getattr(dut, name).value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def run_scenario(dut, jobs, beats, **timing):
    expected, discards = model(jobs, beats)
    harness = Harness(dut, jobs, beats, **timing)
    await harness.run_until(len(expected))
    check_records(harness.records, expected)
    assert harness.discards == discards, f"{harness.discards} discarded bursts, expected {discards}"
    assert harness.beat_index == len(beats), f"{len(beats) - harness.beat_index} beats not taken"
    return harness


# TESTS


@cocotb.test()
async def every_mask_length(dut):
    """Masks of length 1 to 32, all-zero and all-one masks, normal bursts, back to back."""
    await start(dut)
    jobs = []
    beats = []
    tags = random.sample(range(256), 40)
    for seq, mask_len in enumerate(list(range(1, 33)) + [12, 6, 32, 1, 7]):
        n = random.choice([16, 48, 100, 424 if seq % 8 == 0 else 64])
        if seq == 32:
            mask = RATE_HALF_MASK
        elif seq in (33, 34):
            mask = (1 << mask_len) - 1
        elif seq == 35:
            mask = 0
        else:
            mask = random_mask(mask_len)
        job = Job(tags[seq], seq, n=n, mask=mask, mask_len=mask_len, windows=random.randint(1, WINDOWS))
        jobs.append(job)
        if job.k:
            beats += burst(job.tag, random_values(job.k))
    await run_scenario(dut, jobs, beats, job_gap=2, beat_gap=0.1, sink_gap=3, release_gap=3)


@cocotb.test()
async def random_pairing(dut):
    """Random jobs and streams over all pairing and framing rules, with random TVALID gaps."""
    await start(dut)
    for round_index in range(6):
        while True:
            jobs, beats = random_scenario(30)
            for job in jobs:
                job.seq = (job.seq + 30 * round_index) & 0xFF
            try:
                model(jobs, beats)
                break
            except Unresolved:
                continue
        timing = random.choice(
            [
                dict(job_gap=0, beat_gap=0.0, sink_gap=0, release_gap=0),
                dict(job_gap=5, beat_gap=0.5, sink_gap=20, release_gap=30),
                dict(job_gap=40, beat_gap=0.2, sink_gap=5, release_gap=5),
            ]
        )
        await run_scenario(dut, jobs, beats, **timing)


@cocotb.test()
async def directed_rules(dut):
    """Each pairing rule alone, early and late TLAST and a start of burst inside a burst."""
    await start(dut)
    half = dict(mask=RATE_HALF_MASK, mask_len=12, windows=min(2, WINDOWS))
    a = Job(10, 0, n=48, **half)
    b = Job(11, 1, n=64, **half)
    c = Job(12, 2, n=16, **half)
    k_a, k_b, k_c = a.k, b.k, c.k

    # rule 2: a run without start of burst counts once at its TLAST, rule 5: unknown tag
    beats = stray_run(True) + burst(99, random_values(20)) + burst(a.tag, random_values(k_a))
    # rule 4: b's burst is missing, c's burst arrives first and retires b
    beats += burst(c.tag, random_values(k_c))
    harness = await run_scenario(dut, [a, b, c], beats, job_gap=1, beat_gap=0.0, sink_gap=2, release_gap=2)
    assert harness.discards == 2
    assert harness.records[1].input_missing

    # early TLAST, late TLAST, start of burst before value K-1, excess ended by a start of burst
    d = Job(20, 3, n=64, **half)
    e = Job(21, 4, n=64, **half)
    f = Job(22, 5, n=64, **half)
    g = Job(23, 6, n=64, **half)
    h = Job(24, 7, n=16, **half)
    beats = burst(d.tag, random_values(k_b - 20))
    beats += burst(e.tag, random_values(k_b + 17))
    beats += burst(f.tag, random_values(k_b - 9), last=False)
    beats += burst(g.tag, random_values(k_b + 16), last=False)
    beats += burst(h.tag, random_values(h.k))
    harness = await run_scenario(dut, [d, e, f, g, h], beats, job_gap=0, beat_gap=0.2, sink_gap=1, release_gap=1)
    flags = [(r.input_short, r.input_long) for r in harness.records]
    assert flags == [(True, False), (False, True), (True, False), (False, True), (False, False)], flags


@cocotb.test()
async def tready_rule_one(dut):
    """TREADY stays low until a legal job with K >= 1 is at the head and a buffer is free."""
    await start(dut)
    rejected = Job(30, 0, n=16, mask=0x3, mask_len=2, empty=True)
    zero = Job(31, 1, n=32, mask=0, mask_len=5)
    legal = Job(32, 2, n=32, mask=0x3F, mask_len=6)
    beats = burst(legal.tag, random_values(legal.k))

    harness = Harness(dut, [], beats, job_gap=0, beat_gap=0.0, sink_gap=0, release_gap=0)
    harness.sink_enabled = False
    harness.pending |= 1 << legal.tag
    await harness.idle(30)
    assert harness.tready_seen == 0, "TREADY high with no job"

    # A rejected record and a K = 0 job pass without touching the stream.
    harness.add_jobs([rejected, zero])
    await harness.idle(80)
    assert harness.tready_seen == 0, "TREADY high for a rejected or K = 0 job"
    assert harness.beat_index == 0

    harness.sink_enabled = True
    await harness.run_until(2)
    harness.add_jobs([legal])
    await harness.run_until(3)
    expected, _ = model([rejected, zero, legal], beats)
    check_records(harness.records, expected)


@cocotb.test()
async def buffers_held(dut):
    """Two loaded jobs fill both buffers, and the third burst waits for a release."""
    await start(dut)
    jobs = [Job(40 + index, index, n=64, mask=0x3F, mask_len=6) for index in range(3)]
    beats = []
    for job in jobs:
        beats += burst(job.tag, random_values(job.k))
    harness = Harness(dut, jobs, beats, job_gap=0, beat_gap=0.0, sink_gap=0, release_gap=400)
    harness.fixed_release = True
    await harness.idle(400)
    assert harness.beat_index == 2 * len(beats) // 3, "third burst taken while both buffers are held"
    await harness.run_until(3)
    expected, _ = model(jobs, beats)
    check_records(harness.records, expected)


@cocotb.test()
async def throughput(dut):
    """At rate 1/2 the loader keeps two couples a cycle, and with no puncturing it keeps the stream rate."""
    await start(dut)
    for seq, (mask, mask_len) in enumerate([(RATE_HALF_MASK, 12), (0x3F, 6)]):
        job = Job(50 + seq, seq, n=1024, mask=mask, mask_len=mask_len, windows=WINDOWS)
        beats = burst(job.tag, random_values(job.k))
        harness = Harness(dut, [job], beats, job_gap=0, beat_gap=0.0, sink_gap=0, release_gap=0)
        await harness.run_until(1)
        taken = harness.beats_taken_at
        span = taken[-1] - taken[0] + 1
        bound = max(job.n // 2, len(beats)) + 8
        dut._log.info(f"mask {mask:#x}/{mask_len}: {len(beats)} beats in {span} cycles")
        assert span <= bound, f"{len(beats)} beats took {span} cycles, bound {bound}"
        expected, _ = model([job], beats)
        check_records(harness.records, expected)


@cocotb.test()
async def abort_cases(dut):
    """Abort in mid-burst, with the excess cut by TLAST or by the next start of burst, and with a loaded job unclaimed."""
    await start(dut)
    half = dict(mask=RATE_HALF_MASK, mask_len=12, windows=min(2, WINDOWS))

    for cut_by_start in (False, True):
        a = Job(60, 0, n=128, **half)
        b = Job(61, 1, n=48, **half)
        beats_a = burst(a.tag, random_values(a.k), last=not cut_by_start)
        beats_b = burst(b.tag, random_values(b.k))
        harness = Harness(dut, [a], beats_a + beats_b, job_gap=0, beat_gap=0.0, sink_gap=0, release_gap=0)
        while harness.beat_index < 5:
            await harness.idle(1)
        harness.abort_at = harness.cycle
        await harness.idle(1)
        harness.pending = 0
        await harness.run_until(1)
        assert harness.records[0].aborted and harness.records[0].empty, "loading job not aborted"
        harness.add_jobs([b])
        await harness.run_until(2)
        expected, _ = model([b], beats_b)
        check_records(harness.records[1:], expected)
        assert harness.discards == 0, "tail of the aborted burst counted as discarded"
        assert harness.beat_index == len(beats_a) + len(beats_b)

    # A loaded job waiting for the core and a legal head job are dropped, a rejected head keeps its flag.
    c = Job(62, 2, n=64, **half)
    d = Job(63, 3, n=64, **half)
    r = Job(65, 4, n=64, empty=True, **half)
    e = Job(64, 5, n=32, **half)
    beats_c = burst(c.tag, random_values(c.k))
    for head in (d, r):
        harness = Harness(dut, [c, head], beats_c, job_gap=0, beat_gap=0.0, sink_gap=0, release_gap=0)
        harness.sink_enabled = False
        await harness.idle(300)
        assert int(dut.out_valid_o.value) == 1
        harness.abort_at = harness.cycle
        await harness.idle(1)
        harness.pending = 0
        harness.sink_enabled = True
        await harness.run_until(2)
        loaded, second = harness.records
        assert loaded.aborted and loaded.empty, "loaded job not dropped"
        if head is d:
            assert second.aborted and second.empty and not second.config_error, "head job not dropped"
        else:
            assert second.config_error and not second.aborted, "rejected record changed by the abort"
        beats_e = burst(e.tag, random_values(e.k))
        harness.beats += beats_e
        harness.add_jobs([e])
        await harness.run_until(3)
        expected, _ = model([e], beats_e)
        check_records(harness.records[2:], expected)
        e = Job(66, 6, n=32, **half)


@pytest.mark.parametrize("windows", [1, 4])
def test_depuncture(windows):
    run(
        name=f"fe_depuncture_w{windows}",
        toplevel="tb_fe_depuncture",
        test_module="test_depuncture",
        flist=None,
        sources=[
            "rtl/gr_ctc_pkg.sv",
            "rtl/gr_ram_1p.sv",
            "rtl/gr_depuncture.sv",
            "rtl/gr_input_mem.sv",
            "dv/units/tb/tb_fe_depuncture.sv",
        ],
        parameters={"WINDOWS": windows},
        seed=7,
    )
