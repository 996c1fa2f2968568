import json
import math
import os
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import (AxiStreamBus, AxiStreamFrame, AxiStreamMonitor, AxiStreamSink,
                           AxiStreamSource)

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE.parent / "model"))

import gr_model as model  # noqa: E402

PERIOD_PS = 15625  # 64 MHz
CLOCK_HZ = 64e6
LANES = 8

# REGISTER MAP

ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATE = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
CTX_N = 0x020
CTX_P01 = 0x024
CTX_P23 = 0x028
CTX_MASK = 0x02C
CTX_CFG = 0x030
CTX_MODE = 0x034
CTX_PUSH = 0x038
STAT_POP = 0x040
CNT_JOBS = 0x050
CNT_REFUSED = 0x054
CNT_DISCARDED = 0x058
CNT_EARLY = 0x05C

CTX_REGS = {"CTX_N": CTX_N, "CTX_P01": CTX_P01, "CTX_P23": CTX_P23, "CTX_MASK": CTX_MASK,
            "CTX_CFG": CTX_CFG, "CTX_MODE": CTX_MODE}

ID_VALUE = 0x47520100  # "GR", version 1.0
CTRL_ABORT = 1 << 0
IRQ_STATUS_READY = 1 << 0
IRQ_PUSH_REFUSED = 1 << 1
IRQ_BURST_DISCARDED = 1 << 2

SOB = 1 << 8  # start of burst in TUSER

RATE_HALF_MASK = (0x5D7, 12)  # A, B, Y1 and Y2 of every couple


async def _assert_reset_at_start(dut):
    await Timer(1, "ps")
    dut.rst_ni.value = 0


def cycles_now():
    return int(get_sim_time("ps")) // PERIOD_PS


def state_fields(word):
    return {"queue": word & 0x7F, "status": (word >> 8) & 0x1F,
            "loading": (word >> 16) & 1, "decoding": (word >> 17) & 1,
            "output": (word >> 18) & 1}


def describe_status(word):
    fields = model.unpack_status(word)
    flags = [name for name, value in fields.items()
             if value and name not in ("tag", "seq", "halves")]
    return (f"{word:#010x} (tag {fields['tag']}, seq {fields['seq']}, halves {fields['halves']}"
            + (", " + ", ".join(flags) if flags else "") + ")")


def describe_ctx(ctx):
    keys = ("n", "p0", "p1", "p2", "p3", "mask", "mask_len", "iterations", "scale", "windows",
            "log_map", "crc_mode", "early_stop", "reencode", "tag")
    return ", ".join(f"{key}={ctx[key]:#x}" if key == "mask" else f"{key}={ctx[key]}"
                     for key in keys if key in ctx)


def describe_word(word):
    v01, v10, v11, dec = (int(value) for value in model.unpack_word(np.uint32(word)))
    return f"{int(word):#010x} (v01 {v01}, v10 {v10}, v11 {v11}, dec {dec:02b})"


# STIMULUS

def random_permutation(rng, n):
    """P0..P3 that pass the permutation rule for N."""
    while True:
        p0 = rng.randrange(1, n)
        if math.gcd(p0, n) != 1:
            continue
        p1, p2, p3 = (rng.randrange(n) for _ in range(3))
        if model.permutation_legal(n, p0, p1, p2, p3):
            return p0, p1, p2, p3


def random_mask(rng, allow_zero=False):
    mask_len = rng.randint(1, 32)
    while True:
        mask = rng.getrandbits(mask_len)
        if mask or allow_zero:
            return mask, mask_len


def make_ctx(n, tag, rng=None, windows=1, **fields):
    """Context with random legal P0..P3 unless given, defaults for the rest."""
    ctx = {"n": n, "mask": 0x3F, "mask_len": 6, "iterations": 2, "scale": 12,
           "windows": windows, "log_map": 1, "crc_mode": 0, "early_stop": 0, "reencode": 0,
           "tag": tag}
    if "p0" not in fields:
        rng = rng or random.Random(n)
        ctx["p0"], ctx["p1"], ctx["p2"], ctx["p3"] = random_permutation(rng, n)
    ctx.update(fields)
    return ctx


def data_bits(rng, n, crc_mode):
    """2N random bits, the last 16 or 32 carrying the CRC when the job selects one."""
    width = {0: 0, 1: 16, 2: 32}[crc_mode]
    payload = rng.integers(0, 2, 2 * n - width, dtype=np.uint8)
    return model.crc_append(payload, crc_mode) if width else payload


def sent_codeword(ctx, bits):
    word = model.encode_job(bits[None], ctx["n"], ctx["p0"], ctx["p1"], ctx["p2"], ctx["p3"])
    return model.puncture(word, ctx["mask"], ctx["mask_len"])[0]


def noisy_soft(rng, sent, sigma):
    """BPSK over AWGN, soft value round(8 LLR) saturated to 8 bits, a one positive."""
    received = (2.0 * sent - 1.0) + sigma * rng.standard_normal(sent.size)
    llr = 2.0 * received / sigma ** 2
    return np.clip(np.rint(8.0 * llr), -128, 127).astype(np.int8)


def saturated_soft(sent):
    return np.where(sent.astype(bool), 127, -128).astype(np.int8)


def random_soft(rng, count):
    return rng.integers(-128, 128, count).astype(np.int8)


def burst_frame(values, tag, start=True, pad=None):
    """Stream frame of soft values, eight a beat; TUSER carries the tag on every beat."""
    data = bytearray((np.asarray(values, dtype=np.int64) & 0xFF).astype(np.uint8).tobytes())
    if pad is not None and len(data) % LANES:
        data += bytes(pad[:LANES - len(data) % LANES])
    user = [tag | (SOB if start and index < LANES else 0) for index in range(len(data))]
    return AxiStreamFrame(tdata=data, tuser=user)


def join_frames(*frames):
    """One frame out of several, so that no TLAST separates them."""
    data = bytearray()
    user = []
    for frame in frames:
        if len(data) % LANES:
            raise ValueError("only the last part may end inside a beat")
        data += frame.tdata
        user += list(frame.tuser)
    return AxiStreamFrame(tdata=data, tuser=user)


def pause_pattern(rng, busy):
    """Endless pause sequence, paused in about busy of the cycles, in short runs."""
    while True:
        if rng.random() < busy:
            for _ in range(rng.randint(1, 6)):
                yield True
        else:
            for _ in range(rng.randint(1, 6)):
                yield False


def set_pauses(stream, rng, busy):
    """Random pauses on a source or sink, or none; clearing leaves the stream running."""
    if busy:
        stream.set_pause_generator(pause_pattern(rng, busy))
    else:
        stream.clear_pause_generator()
        stream.pause = False


# JOBS AND EXPECTATIONS

@dataclass
class Job:
    ctx: dict
    burst: np.ndarray = None        # soft values as sent, None when no burst is sent
    seq: int = None
    expect: object = None           # model JobExpect
    status: int = None              # expected status word
    dec_beats: list = field(default_factory=list)
    enc_beats: list = field(default_factory=list)
    words: list = None              # per half, exchange words in natural index
    win_len: int = 0
    halves: int = 0
    note: str = ""

    @property
    def tag(self):
        return self.ctx["tag"]

    @property
    def n(self):
        return self.ctx["n"]


class Expectation:
    """Expected results of jobs from the reference model, one job at a time."""

    def __init__(self, windows):
        self.build = model.payload_build(windows)
        self.windows = windows

    def setup(self, ctx):
        return model.job_setup(ctx, self.build)

    def soft_count(self, ctx):
        setup = self.setup(ctx)
        return setup.soft_count if setup.legal else 0

    def wants_burst(self, ctx):
        return self.soft_count(ctx) > 0

    def fill(self, job, values=None):
        """Model results for the values the job loads (values default to its burst)."""
        values = job.burst if values is None else values
        expect = model.expect_jobs([dict(job.ctx, seq=job.seq)], [values], self.build,
                                   record=True)[0]
        job.expect = expect
        job.status = expect.status
        job.dec_beats = list(expect.dec_beats)
        job.enc_beats = list(expect.enc_beats)
        job.halves = model.unpack_status(expect.status)["halves"]
        if expect.result is not None:
            job.words = [record.words[0].copy() for record in expect.result.halves_record
                         if record.ran[0]][:job.halves]
            job.win_len = expect.setup.win_len
        else:
            job.words = []
        return job

    def fill_like(self, job, reference):
        """Results of a job that loads the same values as reference."""
        fields = dict(reference.expect.fields, tag=job.tag, seq=job.seq)
        job.expect = reference.expect
        job.status = model.status_word(**fields)
        job.dec_beats = list(reference.dec_beats)
        job.enc_beats = list(reference.enc_beats)
        job.words = reference.words
        job.win_len = reference.win_len
        job.halves = reference.halves
        return job

    def dropped(self, job, **flags):
        """A job that is not decoded (ABORTED, INPUT_MISSING): status only."""
        job.expect = None
        job.status = model.status_word(tag=job.tag, seq=job.seq, **flags)
        job.dec_beats = []
        job.enc_beats = []
        job.words = []
        job.halves = 0
        return job


# APB

@dataclass
class Transfer:
    cycle: int
    write: bool
    addr: int
    wdata: int
    strb: int
    rdata: int
    slverr: bool
    waits: int


class ApbPort:
    """APB master with one access at a time and a record of every completed transfer."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.clock = dut.clk_i
        bus = Apb4Bus(dut, "apb", optional_signals=["penable", "pstrb", "pprot"])
        # PSLVERR is left out of the master's bus: the monitor below reads it for every
        # transfer, so refusals are checked against the expectation of each access.
        self.master = ApbMaster(bus, dut.clk_i, seednum=seed)
        self.master.log.setLevel("WARNING")
        self.lock = Lock()
        self.transfers = []
        self.done = Event()
        self.in_reset = False
        self.reset_end = None
        self.wait_violations = []
        cocotb.start_soon(self._monitor())

    async def _monitor(self):
        dut = self.dut
        waits = 0
        while True:
            if not int(dut.apb_psel.value):
                await RisingEdge(dut.apb_psel)
            await RisingEdge(self.clock)
            if not (int(dut.apb_psel.value) and int(dut.apb_penable.value)):
                waits = 0
                continue
            if not int(dut.apb_pready.value):
                waits += 1
                continue
            record = Transfer(cycle=cycles_now(), write=bool(int(dut.apb_pwrite.value)),
                              addr=int(dut.apb_paddr.value), wdata=int(dut.apb_pwdata.value),
                              strb=int(dut.apb_pstrb.value), rdata=int(dut.apb_prdata.value),
                              slverr=bool(int(dut.apb_pslverr.value)), waits=waits)
            if waits and not self.excused(record.cycle):
                self.wait_violations.append(record)
            waits = 0
            self.transfers.append(record)
            self.done.set()

    def excused(self, cycle):
        """An access held over reset completes in the first cycle after it."""
        return self.in_reset or (self.reset_end is not None and cycle <= self.reset_end + 1)

    async def access(self, write, addr, data=0, strb=0xF, expect_error=False):
        async with self.lock:
            count = len(self.transfers)
            if write:
                await self.master.write(addr, data, strb=strb)
            else:
                await self.master.read(addr)
            while len(self.transfers) <= count:
                self.done.clear()
                await self.done.wait()
            record = self.transfers[count]
        kind = "write" if write else "read"
        if expect_error is not None:
            assert record.slverr == expect_error, (
                f"APB {kind} of {addr:#05x}: PSLVERR {int(record.slverr)}, "
                f"expected {int(expect_error)}")
            if record.slverr and not write:
                assert record.rdata == 0, f"failed read of {addr:#05x} returned {record.rdata:#x}"
        return record

    async def write(self, addr, data, strb=0xF, expect_error=False):
        return await self.access(True, addr, data, strb, expect_error)

    async def read(self, addr, expect_error=False):
        record = await self.access(False, addr, expect_error=expect_error)
        return record.rdata


# OBSERVATION MONITOR

class ObsMonitor:
    """Exchange writes of every window, in order, with the half in progress."""

    def __init__(self, dut, windows):
        self.dut = dut
        self.windows = windows
        self.events = []  # (cycle, half, window, bank, offset, word)
        cocotb.start_soon(self._run())

    def clear(self):
        self.events = []

    async def _run(self):
        dut = self.dut
        while True:
            if not int(dut.obs_wr_any.value):
                await RisingEdge(dut.obs_wr_any)
            await RisingEdge(dut.clk_i)
            valid = int(dut.obs_wr_valid.value)
            if not valid or not int(dut.rst_ni.value):
                continue
            half = int(dut.obs_half.value)
            banks = int(dut.obs_wr_bank.value)
            offsets = int(dut.obs_wr_offset.value)
            words = int(dut.obs_wr_word.value)
            cycle = cycles_now()
            for w in range(self.windows):
                if (valid >> w) & 1:
                    self.events.append((cycle, half, w, (banks >> (4 * w)) & 0xF,
                                        (offsets >> (12 * w)) & 0xFFF,
                                        (words >> (32 * w)) & 0xFFFFFFFF))


# TESTBENCH

class TopTb:
    """Clock, APB port, exchange monitor, reset, status polling and watchdog of a top level.

    A subclass names the outputs that must be low in reset (QUIET_OUTPUTS), clears its own
    records after a reset (restart) and says how far a test got (progress).
    """

    QUIET_OUTPUTS = ("apb_pready", "irq_o")
    POLL_INTERVAL = 48

    def __init__(self, dut, seed, windows, watchdog_cycles):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.windows = windows
        self.log = dut._log

        # Reset falls just after time zero, so that it has an edge even when the simulator's
        # random initial value of rst_ni is already low.
        dut.rst_ni.value = 1
        cocotb.start_soon(_assert_reset_at_start(dut))
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, period_high=PERIOD_PS // 2,
                                unit="ps").start())
        self.apb = ApbPort(dut, seed)
        self.obs = ObsMonitor(dut, windows)

        self.jobs = []            # jobs since the last reset, in push order
        self.statuses = []        # words popped from the status FIFO
        self.seq = 0
        self.polling = False
        self.poller = None
        self.pop_lock = Lock()
        self.status_event = Event()
        self.watchdog_cycles = watchdog_cycles
        cocotb.start_soon(self._watchdog(watchdog_cycles))

    # infrastructure

    async def _watchdog(self, cycles):
        await Timer(cycles * PERIOD_PS, "ps")
        raise AssertionError(f"watchdog: test not finished after {cycles} cycles "
                             f"(seed {self.seed}); {self.progress()}")

    def progress(self):
        return f"{len(self.statuses)} of {len(self.jobs)} statuses"

    async def cycles(self, count):
        """Wait about count cycles and return at a rising edge."""
        if count > 1:
            await Timer((count - 1) * PERIOD_PS + PERIOD_PS // 2, "ps")
        await RisingEdge(self.dut.clk_i)

    def outputs_idle(self):
        """Levels of every output that must be low in reset."""
        return {name: int(getattr(self.dut, name).value) for name in self.QUIET_OUTPUTS}

    def check_quiet(self, when):
        high = [name for name, value in self.outputs_idle().items() if value]
        assert not high, f"{', '.join(high)} high {when}"

    async def reset(self, cycles=5, on_release=None):
        """Reset with the outputs checked low until the block leaves reset.

        on_release is awaited between the first and the second edge after rst_ni rises, so
        whatever it starts is offered in the first cycle after reset. Jobs, statuses and
        sequence numbers start over.
        """
        await self.stop_polling()
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.apb.in_reset = True
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            self.check_quiet("in reset")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        # The block leaves reset on the second rising edge after rst_ni rises.
        await RisingEdge(dut.clk_i)
        self.check_quiet("at the first edge after the release")
        if on_release is not None:
            await FallingEdge(dut.clk_i)
            await on_release()
        await RisingEdge(dut.clk_i)
        self.check_quiet("at the second edge after the release")
        self.apb.reset_end = cycles_now()
        self.apb.in_reset = False
        self.jobs = []
        self.statuses = []
        self.seq = 0
        self.obs.clear()
        self.restart()

    def restart(self):
        """Clear the records of a subclass after a reset."""

    async def start(self, poll=True):
        """Reset, check ID and start polling the status FIFO."""
        await self.reset()
        identity = await self.read(ID)
        assert identity == ID_VALUE, f"ID reads {identity:#x}"
        if poll:
            self.start_polling()

    # registers

    async def write(self, addr, data, strb=0xF, expect_error=False):
        return await self.apb.write(addr, data, strb, expect_error)

    async def read(self, addr, expect_error=False):
        return await self.apb.read(addr, expect_error)

    async def state(self):
        return state_fields(await self.read(STATE))

    async def wait_state(self, predicate, limit=20_000, what="state"):
        """Poll STATE until predicate(fields) holds."""
        start = cycles_now()
        while True:
            fields = await self.state()
            if predicate(fields):
                return fields
            assert cycles_now() - start <= limit, f"{what} not reached in {limit} cycles: {fields}"
            await self.cycles(3)

    # status polling

    def start_polling(self, interval=None):
        self.polling = True
        if self.poller is None:
            self.poller = cocotb.start_soon(self._poll(interval or self.POLL_INTERVAL))

    async def stop_polling(self):
        self.polling = False
        async with self.pop_lock:
            pass

    async def _poll(self, interval):
        while True:
            await self.cycles(interval)
            async with self.pop_lock:
                if self.polling:
                    await self._pop()

    async def pop_statuses(self):
        async with self.pop_lock:
            return await self._pop()

    async def _pop(self):
        level = (await self.read(STATE) >> 8) & 0x1F
        for _ in range(level):
            self.statuses.append(await self.read(STAT_POP))
        if level:
            self.status_event.set()
        return level

    # stimulus

    def soft_values(self, ctx, count, kind, sigma=None):
        """count soft values of a kind: "noisy" codeword, "saturated", "random" or "zero"."""
        if kind == "random":
            return random_soft(self.np_rng, count)
        if kind == "zero":
            return np.zeros(count, dtype=np.int8)
        bits = data_bits(self.np_rng, ctx["n"], ctx.get("crc_mode", 0))
        sent = sent_codeword(model.job.full_context(ctx), bits)
        if kind == "saturated":
            return saturated_soft(sent)
        sigma = sigma if sigma is not None else self.rng.uniform(0.6, 1.0)
        return noisy_soft(self.np_rng, sent, sigma)

    # checking

    def raise_errors(self, errors):
        """Fail on the scoreboard's mismatches, then on any APB access with wait states."""
        if errors:
            message = "\n".join(errors[:12])
            more = f"\n... {len(errors) - 12} more" if len(errors) > 12 else ""
            raise AssertionError(f"seed {self.seed}: {len(errors)} mismatches\n{message}{more}")
        violations = self.apb.wait_violations
        assert not violations, f"APB access with wait states: {violations[0]}"

    def record(self, name, values):
        """Append a measurement to the measurements file of the build folder."""
        path = Path(os.getcwd()) / "measurements.json"
        data = json.loads(path.read_text()) if path.exists() else {}
        data[name] = values
        path.write_text(json.dumps(data, indent=2, sort_keys=True))
        self.log.info("measurement %s: %s", name, values)


class Tb(TopTb):
    """The payload top with its streams."""

    QUIET_OUTPUTS = ("apb_pready", "s_axis_tready", "m_axis_dec_tvalid", "m_axis_enc_tvalid",
                     "irq_o")

    def __init__(self, dut, seed, windows=1, watchdog_cycles=200_000):
        super().__init__(dut, seed, windows, watchdog_cycles)
        self.model = Expectation(windows)

        # The source has no reset: a burst cut by reset goes on afterwards, as a stale tail.
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.clk_i)
        self.source.log.setLevel("WARNING")
        self.input_monitor = None
        self.dec_sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_dec"), dut.clk_i,
                                      dut.rst_ni, reset_active_level=False)
        self.enc_sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis_enc"), dut.clk_i,
                                      dut.rst_ni, reset_active_level=False)
        self.dec_sink.log.setLevel("WARNING")
        self.enc_sink.log.setLevel("WARNING")

        self.dec_frames = []
        self.enc_frames = []
        self.next_tag = self.rng.randrange(256)
        cocotb.start_soon(self._collect(self.dec_sink, self.dec_frames))
        cocotb.start_soon(self._collect(self.enc_sink, self.enc_frames))

    # infrastructure

    def progress(self):
        return f"{super().progress()}, {len(self.dec_frames)} decoded frames"

    def restart(self):
        self.dec_frames.clear()
        self.enc_frames.clear()

    async def _collect(self, sink, frames):
        while True:
            frame = await sink.recv(compact=False)
            frames.append(frame)

    def watch_input(self):
        """Record accepted input beats (needed for latency)."""
        if self.input_monitor is None:
            self.input_monitor = AxiStreamMonitor(AxiStreamBus.from_prefix(self.dut, "s_axis"),
                                                  self.dut.clk_i)
            self.input_monitor.log.setLevel("WARNING")
        return self.input_monitor

    def set_input_gaps(self, busy):
        set_pauses(self.source, random.Random(self.seed + 1), busy)

    def set_output_backpressure(self, busy):
        set_pauses(self.dec_sink, random.Random(self.seed + 2), busy)
        set_pauses(self.enc_sink, random.Random(self.seed + 3), busy)

    async def count_input_beats(self, cycles):
        """Beats taken on the input stream over the next cycles."""
        taken = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
            taken += int(self.dut.s_axis_tvalid.value) & int(self.dut.s_axis_tready.value)
        return taken

    # control

    async def abort(self):
        await self.write(CTRL, CTRL_ABORT)

    async def wait_statuses(self, count, limit=None):
        """Wait until count statuses have been popped since reset."""
        start = cycles_now()
        while len(self.statuses) < count:
            self.status_event.clear()
            await self.status_event.wait()
            if limit is not None:
                assert cycles_now() - start <= limit, (
                    f"{len(self.statuses)} of {count} statuses after {limit} cycles")

    # jobs

    def new_tag(self):
        busy = {job.tag for job in self.jobs[len(self.statuses):]}
        while self.next_tag in busy:
            self.next_tag = (self.next_tag + 1) & 0xFF
        tag = self.next_tag
        self.next_tag = (self.next_tag + 1) & 0xFF
        return tag

    async def load_ctx(self, ctx):
        for name, word in model.ctx_to_regs(ctx).items():
            await self.write(CTX_REGS[name], word)

    async def push(self, job, refused=False):
        """Write the context and push it; an accepted job takes the next sequence number."""
        await self.load_ctx(job.ctx)
        await self.write(CTX_PUSH, 0, expect_error=refused)
        if refused:
            return None
        job.seq = self.seq
        self.seq = (self.seq + 1) & 0xFF
        self.jobs.append(job)
        self.log.info("push seq %d at cycle %d: %s", job.seq, cycles_now(), describe_ctx(job.ctx))
        return job

    def send(self, frame):
        self.source.send_nowait(frame)

    def send_burst(self, job, values=None, start=True):
        values = job.burst if values is None else values
        pad = None
        if len(values) % LANES:
            # unused lanes of the last beat carry noise, which the block must ignore
            pad = bytes(self.rng.randrange(256) for _ in range(LANES))
        self.send(burst_frame(values, job.tag, start=start, pad=pad))

    def make_job(self, ctx, burst="noisy", sigma=None):
        """Job with a burst of the kind asked for (see soft_values) or of the values given."""
        job = Job(ctx=ctx)
        count = self.model.soft_count(ctx)
        if count == 0 or burst is None:
            job.burst = None
        elif isinstance(burst, np.ndarray):
            job.burst = burst.astype(np.int8)
        else:
            job.burst = self.soft_values(ctx, count, burst, sigma)
        return job

    async def run_jobs(self, jobs, ahead=3, push_gap=(0, 0)):
        """Push jobs with up to ahead jobs in flight and send each burst behind its push."""
        base = len(self.jobs)
        for job in jobs:
            while len(self.jobs) - len(self.statuses) >= ahead:
                self.status_event.clear()
                await self.status_event.wait()
            if push_gap[1]:
                await self.cycles(self.rng.randint(*push_gap))
            await self.push(job)
            self.model.fill(job)
            if job.burst is not None and self.model.wants_burst(job.ctx):
                self.send_burst(job)
        await self.wait_statuses(base + len(jobs))

    def forget(self):
        """Start a new scoreboard section; every earlier job must have been checked."""
        assert len(self.statuses) == len(self.jobs), "jobs still in flight"
        self.jobs = []
        self.statuses = []
        self.dec_frames.clear()
        self.enc_frames.clear()
        self.obs.clear()

    async def drain(self, extra=64, limit=50_000):
        """Wait for every pushed job's status and frames, then let the streams settle.

        The encoded stream runs behind the statuses, so its frames are awaited too, up to
        limit cycles; a frame still missing then is reported by the check.
        """
        await self.wait_statuses(len(self.jobs))
        dec_count = sum(1 for job in self.jobs if job.dec_beats)
        enc_count = sum(1 for job in self.jobs if job.enc_beats)
        start = cycles_now()
        while (len(self.dec_frames) < dec_count or len(self.enc_frames) < enc_count) \
                and cycles_now() - start < limit:
            await self.cycles(32)
        await self.cycles(extra)
        await self.pop_statuses()

    # checking

    def check(self, exchange=True):
        self.raise_errors(Scoreboard(self).run(exchange))


class Scoreboard:
    """Statuses, decoded and encoded frames and exchange writes against the expectations."""

    def __init__(self, tb):
        self.tb = tb
        self.errors = []

    def job_text(self, job):
        return f"job seq {job.seq} ({describe_ctx(job.ctx)}{', ' + job.note if job.note else ''})"

    def run(self, exchange=True):
        tb = self.tb
        self.check_statuses(tb.jobs, tb.statuses)
        self.check_frames("m_axis_dec", [job for job in tb.jobs if job.dec_beats],
                          tb.dec_frames, "dec_beats")
        self.check_frames("m_axis_enc", [job for job in tb.jobs if job.enc_beats],
                          tb.enc_frames, "enc_beats")
        if exchange:
            self.check_exchange(tb.jobs, tb.obs.events)
        tb.log.info("checked %d statuses, %d decoded and %d encoded frames, %d exchange writes",
                    len(tb.statuses), len(tb.dec_frames), len(tb.enc_frames),
                    len(tb.obs.events) if exchange else 0)
        return self.errors

    def check_statuses(self, jobs, statuses, words=None):
        """Popped status words against the jobs' own, or against words when given."""
        words = [job.status for job in jobs] if words is None else words
        for index, (job, word) in enumerate(zip(jobs, words)):
            if index >= len(statuses):
                self.errors.append(f"status missing for {self.job_text(job)}")
                return
            if statuses[index] != word:
                self.errors.append(f"status {index}: got {describe_status(statuses[index])}, "
                                   f"expected {describe_status(word)} for {self.job_text(job)}")
        for extra in statuses[len(jobs):]:
            self.errors.append(f"unexpected status {describe_status(extra)}")

    def check_frames(self, stream, jobs, frames, attribute):
        for index, job in enumerate(jobs):
            if index >= len(frames):
                self.errors.append(f"{stream}: no frame for {self.job_text(job)}")
                return
            frame = frames[index]
            expected = getattr(job, attribute)
            beats = len(frame.tdata) // LANES
            prefix = f"{stream} frame {index} of {self.job_text(job)}"
            if beats != len(expected):
                self.errors.append(f"{prefix}: {beats} beats, expected {len(expected)}")
                continue
            for beat, (data, keep) in enumerate(expected):
                lanes = slice(beat * LANES, (beat + 1) * LANES)
                got_keep = sum(bit << lane for lane, bit in enumerate(frame.tkeep[lanes]))
                got_user = set(frame.tuser[lanes])
                got_data = int.from_bytes(bytes(frame.tdata[lanes]), "little")
                mask = sum(0xFF << (8 * lane) for lane in range(LANES) if (keep >> lane) & 1)
                if got_keep != keep or got_user != {job.tag} or (got_data ^ data) & mask:
                    wrong = (got_data ^ data) & mask
                    first_bit = (wrong & -wrong).bit_length() - 1
                    self.errors.append(
                        f"{prefix}, beat {beat}: data {got_data:#018x} keep {got_keep:#04x} "
                        f"user {sorted(got_user)}, expected {data:#018x} keep {keep:#04x} "
                        f"user [{job.tag}]"
                        + (f", first wrong bit b{64 * beat + first_bit}" if first_bit >= 0 else ""))
                    break
        for frame in frames[len(jobs):]:
            self.errors.append(f"{stream}: unexpected frame of {len(frame.tdata) // LANES} beats, "
                               f"TUSER {sorted(set(frame.tuser))}")

    def check_exchange(self, jobs, events):
        position = 0
        for job in jobs:
            if not job.halves or not job.words:
                continue
            n = job.n
            for half in range(job.halves):
                chunk = events[position:position + n]
                position += n
                prefix = f"exchange, {self.job_text(job)}, half {half}"
                if len(chunk) < n:
                    self.errors.append(f"{prefix}: {len(chunk)} of {n} writes seen")
                    return
                wrong_half = [event for event in chunk if event[1] != half]
                if wrong_half:
                    self.errors.append(f"{prefix}: write at cycle {wrong_half[0][0]} carries "
                                       f"obs_half {wrong_half[0][1]}")
                    return
                expected = job.words[half]
                seen = np.zeros(n, dtype=bool)
                for cycle, _, window, bank, offset, word in chunk:
                    couple = bank * job.win_len + offset
                    if couple >= n or seen[couple]:
                        self.errors.append(f"{prefix}: window {window} writes couple {couple} "
                                           f"(bank {bank}, offset {offset}) "
                                           + ("twice" if couple < n else "out of range"))
                        return
                    seen[couple] = True
                    if word != int(expected[couple]):
                        self.errors.append(f"{prefix}: first mismatch at couple {couple} "
                                           f"(window {window}, cycle {cycle}): got "
                                           f"{describe_word(word)}, expected "
                                           f"{describe_word(expected[couple])}")
                        return
        if position < len(events):
            cycle, half = events[position][0], events[position][1]
            self.errors.append(f"exchange: {len(events) - position} writes past the last "
                               f"decoded job, first at cycle {cycle}, half {half}")


# MEASUREMENTS

# Requirements, targets
PAYLOAD_MBIT_S = 50.0
LATENCY_CYCLES = 1000


def frame_cycle(frame):
    return int(frame.sim_time_end) // PERIOD_PS


def frame_bits(frame, count):
    """The first count bits of an output frame, first bit in bit 0 of the first beat."""
    data = np.frombuffer(bytes(frame.tdata), dtype=np.uint8)
    bits = np.unpackbits(data, bitorder="little")
    assert bits.size >= count, f"frame of {bits.size} bits, {count} wanted"
    return bits[:count]


async def throughput(tb, jobs_count=2, steady_from=None):
    """Back-to-back identical jobs at N = 2048 and six iterations; input and output never stall.

    The figure comes from the longest job interval from index steady_from on (by default the
    last interval), so the first jobs, which find the block idle, can be left out.
    """
    await tb.start()
    ctx = make_ctx(2048, 0, tb.rng, iterations=6, scale=12, log_map=1, windows=tb.windows,
                   mask=RATE_HALF_MASK[0], mask_len=RATE_HALF_MASK[1])
    setup = tb.model.setup(ctx)
    assert setup.legal and setup.win_eff * setup.win_len == setup.n, "not contention-free"
    burst = tb.make_job(ctx, "noisy", sigma=0.8).burst

    jobs = [tb.make_job(dict(ctx, tag=tb.new_tag()), burst) for _ in range(jobs_count)]
    for job in jobs:
        await tb.push(job)
        tb.send_burst(job)
    tb.model.fill(jobs[0])
    for job in jobs[1:]:
        tb.model.fill_like(job, jobs[0])
    await tb.drain()
    tb.check()

    ends = [frame_cycle(frame) for frame in tb.dec_frames]
    intervals = [later - earlier for earlier, later in zip(ends, ends[1:])]
    steady = intervals[len(intervals) - 1 if steady_from is None else steady_from:]
    assert steady, f"{jobs_count} jobs give no interval from index {steady_from}"
    interval = max(steady)
    mbit_s = 2 * ctx["n"] / (interval / CLOCK_HZ) / 1e6
    figures = {"n": ctx["n"], "iterations": 6, "windows": tb.windows,
               "job_interval_cycles": intervals, "mbit_s_at_64_mhz": round(mbit_s, 2),
               "target_mbit_s": PAYLOAD_MBIT_S}
    if steady_from is not None:
        figures["steady_interval_cycles"] = interval
    tb.record(f"throughput_w{tb.windows}", figures)
    return mbit_s


async def latency(tb):
    """N = 48, eight iterations, CRC stop test on, block idle when the burst starts."""
    await tb.start()
    monitor = tb.watch_input()
    results = {}
    for name, kind in (("no_stop", "random"), ("clean", "saturated")):
        ctx = make_ctx(48, tb.new_tag(), tb.rng, iterations=8, scale=12, log_map=1, crc_mode=1,
                       early_stop=1, windows=tb.windows, mask=RATE_HALF_MASK[0],
                       mask_len=RATE_HALF_MASK[1])
        job = tb.make_job(ctx, kind)
        await tb.wait_state(lambda fields: not any(fields.values()), what="idle")
        await tb.push(job)
        tb.model.fill(job)
        tb.send_burst(job)
        frame = await monitor.recv()
        last_input = frame_cycle(frame)
        await tb.drain()
        last_output = frame_cycle(tb.dec_frames[-1])
        results[name] = {"cycles": last_output - last_input,
                         "halves": model.unpack_status(tb.statuses[-1])["halves"]}
        tb.check()
        tb.forget()
    tb.record(f"latency_w{tb.windows}", dict(results, limit_cycles=LATENCY_CYCLES))
    return results


# RUNNER

TOPS = {"w1": 1, "w8": 8}


def run_wrapper(variant, toplevel, test_module, testcase, parameters, flist="rtl/payload.f",
                seed=1):
    """Build a top-level wrapper variant in its own folder (once) and run one cocotb test."""
    sys.path.insert(0, str(ROOT / "dv"))
    from common.runner import run

    build_dir = Path(os.environ.get("GR_BUILD_DIR", ROOT / "build")) / "top" / variant
    return run(str(build_dir), toplevel, test_module, sources=[f"dv/top/tb/{toplevel}.sv"],
               flist=flist, parameters=parameters, seed=seed, testcase=testcase)


def run_top(variant, test_module, testcase, seed=1):
    """Run one cocotb test on the payload wrapper of one window count."""
    return run_wrapper(variant, "tb_payload", test_module, testcase,
                       {"Windows": TOPS[variant]}, seed=seed)
