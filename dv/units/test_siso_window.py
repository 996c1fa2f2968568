import random
import sys
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from common.runner import run

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from gr_model import DEFAULT_CODE, siso_window  # noqa: E402
from gr_model.crc import CRC_16, CRC_32, CRC_NONE  # noqa: E402
from gr_model.interleaver import arp_permutation, permutation_legal  # noqa: E402
from gr_model.job import sub_window_lengths  # noqa: E402

RTL_SOURCES = [
    "rtl/gr_ctc_pkg.sv",
    "rtl/gr_ram_1p.sv",
    "rtl/gr_acs_r2x2.sv",
    "rtl/gr_acs_array.sv",
    "rtl/gr_tb_unit.sv",
    "rtl/gr_tb_pair.sv",
    "rtl/gr_bmu.sv",
    "rtl/gr_dm_mem.sv",
    "rtl/gr_swin_buf.sv",
    "rtl/gr_bwd_proc.sv",
    "rtl/gr_fwd_proc.sv",
    "rtl/gr_llr.sv",
    "rtl/gr_bnd_store.sv",
    "rtl/gr_siso_seq.sv",
    "rtl/gr_siso_ctrl.sv",
    "rtl/gr_siso_window.sv",
]
TB_SOURCES = ["dv/units/tb/tb_siso_window.sv"]

IN_RD_LATENCY = 2
EXT_RD_CREDITS = 8
MIN_RD_LATENCY = 3
NUM_STATES = 8
METRIC_BITS = 14
OFFSET_BITS = 12
SUB_WINDOW = 32
PIPELINE_SLACK = 40  # cycles beyond L_w plus the last sub-window at full rate

# STRUCT PACKING (package layouts, first field most significant)


def pack_fields(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (index * width)
    return word


def unpack_fields(word, count, width, signed=False):
    mask = (1 << width) - 1
    values = [(word >> (index * width)) & mask for index in range(count)]
    if signed:
        values = [v - (1 << width) if v >> (width - 1) else v for v in values]
    return values


def pack_cmd(half):
    return (half.first_sub
            | half.length << 6
            | int(half.crc_init_ones) << 19
            | half.crc_mode << 20
            | half.scale << 22
            | int(half.log_map) << 27
            | int(half.first_iter) << 28
            | int(half.first_half) << 29
            | int(half.interleaved) << 30)


def pack_couple(soft_row):
    return pack_fields(soft_row, 8)


def window_order(length):
    """Local positions in read order: sub-windows ascending, each from its last couple down."""
    order = []
    start = 0
    for sub_length in sub_window_lengths(length):
        order += list(range(start + sub_length - 1, start - 1, -1))
        start += sub_length
    return order


# HALF DESCRIPTION


@dataclass
class Stalls:
    addr: float = 1.0       # chance the address stream offers a new address
    rd_ready: float = 1.0
    wr_ready: float = 1.0
    rd_latency: tuple = (MIN_RD_LATENCY, MIN_RD_LATENCY)


FULL_RATE = Stalls()


@dataclass
class Half:
    length: int
    interleaved: bool
    first_half: bool
    first_iter: bool
    log_map: bool
    scale: int
    crc_mode: int
    crc_init_ones: bool
    addr: list                 # exchange address of each local position
    soft: np.ndarray           # (L_w, 6) input memory of the window
    words: list                # exchange word read at each local position
    alpha_init: np.ndarray = None
    beta_edge: np.ndarray = None
    beta_sub: np.ndarray = None  # (S - 1, 8)
    stalls: Stalls = field(default_factory=Stalls)
    abort_at: int = None
    reset_at: int = None

    @property
    def first_sub(self):
        return sub_window_lengths(self.length)[0]


@dataclass
class Outcome:
    writes: list = field(default_factory=list)       # (addr, word) in acceptance order
    ext_reads: list = field(default_factory=list)
    in_reads: list = field(default_factory=list)
    bwd: list = field(default_factory=list)          # (beta[k], six differences)
    fwd: list = field(default_factory=list)          # (alpha[k], rebuilt beta[k+1])
    cycles: int = 0
    stopped: bool = False      # ended by abort or reset
    mismatch: int = 0
    crc: int = 0
    alpha_end: list = None
    beta_start: list = None


# BENCH


class Driver:
    """Writes an input only when its value changes, to keep the cycle loop cheap."""

    def __init__(self):
        self.last = {}

    def __call__(self, handle, value):
        if self.last.get(handle._name) != value:
            handle.value = value
            self.last[handle._name] = value

    def data(self, handle, value, width, rng):
        """Drive value, or garbage once the previous value was real data."""
        if value is None:
            if self.last.get(handle._name, 0) is None:
                return
            handle.value = rng.getrandbits(width)
            self.last[handle._name] = None
        else:
            handle.value = value
            self.last[handle._name] = value


def build_windows():
    return int(cocotb.plusargs["windows"])


class WindowBench:
    """Drives one window through halves with memory models around it, cycle by cycle."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        dut.rst_ni.value = 0
        for name in ("start_i", "cmd_i", "abort_i", "bnd_load_i", "bnd_dec_i", "alpha_in_i",
                     "beta_in_i", "addr_valid_i", "addr_i", "in_rd_rsp_i", "ext_rd_ready_i",
                     "ext_rd_rsp_valid_i", "ext_rd_rsp_i", "ext_wr_ready_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 2)

    async def load_boundary(self, decoder, alpha, beta):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.bnd_load_i.value = 1
        dut.bnd_dec_i.value = decoder
        dut.alpha_in_i.value = pack_fields(alpha, 12)
        dut.beta_in_i.value = pack_fields(beta, 12)
        await FallingEdge(dut.clk_i)
        dut.bnd_load_i.value = 0
        dut.alpha_in_i.value = self.rng.getrandbits(96)
        dut.beta_in_i.value = self.rng.getrandbits(96)

    async def run_half(self, half):
        dut = self.dut
        rng = self.rng
        stalls = half.stalls
        stream = [half.addr[k] for k in window_order(half.length)]
        memory = dict(zip(half.addr, half.words))
        couples = [pack_couple(row) for row in half.soft]
        limit = 20 * half.length + 400 if stalls is not FULL_RATE else 2 * half.length + 400
        clk = dut.clk_i
        drive = Driver()

        out = Outcome()
        addr_index = 0
        addr_offered = False
        in_schedule = {}
        pending = deque()
        last_due = -1
        cycle = 0

        while True:
            await FallingEdge(clk)

            # DRIVE, idle data inputs get fresh garbage after every transfer
            if cycle == 0:
                dut.cmd_i.value = pack_cmd(half)
            drive(dut.start_i, int(cycle == 0))
            aborting = half.abort_at is not None and cycle == half.abort_at
            drive(dut.abort_i, int(aborting))
            if not addr_offered and addr_index < len(stream) and rng.random() < stalls.addr:
                addr_offered = True
            drive(dut.addr_valid_i, int(addr_offered))
            drive.data(dut.addr_i, stream[addr_index] if addr_offered else None, 16, rng)
            rd_ready = int(rng.random() < stalls.rd_ready)
            drive(dut.ext_rd_ready_i, rd_ready)
            if pending and pending[0][0] <= cycle:
                drive(dut.ext_rd_rsp_valid_i, 1)
                drive.data(dut.ext_rd_rsp_i, pending.popleft()[1], 32, rng)
            else:
                drive(dut.ext_rd_rsp_valid_i, 0)
                drive.data(dut.ext_rd_rsp_i, None, 32, rng)
            offset = in_schedule.pop(cycle, None)
            drive.data(dut.in_rd_rsp_i, None if offset is None else couples[offset], 48, rng)
            wr_ready = int(rng.random() < stalls.wr_ready)
            drive(dut.ext_wr_ready_i, wr_ready)

            await ReadOnly()

            # SAMPLE
            if cycle > 0 and dut.done_o.value:
                break
            if addr_offered and dut.addr_ready_o.value:
                addr_index += 1
                addr_offered = False
            if dut.in_rd_valid_o.value:
                offset = int(dut.in_rd_req_o.value)
                out.in_reads.append(offset)
                in_schedule[cycle + IN_RD_LATENCY] = offset
            if rd_ready and dut.ext_rd_valid_o.value:
                address = int(dut.ext_rd_req_o.value)
                out.ext_reads.append(address)
                due = max(cycle + rng.randint(*stalls.rd_latency), last_due + 1)
                last_due = due
                pending.append((due, memory.get(address, rng.getrandbits(32))))
                assert len(pending) <= EXT_RD_CREDITS, f"{len(pending)} exchange reads outstanding"
            if wr_ready and dut.ext_wr_valid_o.value:
                request = int(dut.ext_wr_req_o.value)
                out.writes.append((request >> 32, request & 0xFFFFFFFF))
            if dut.obs_bwd_valid_o.value:
                out.bwd.append((unpack_fields(int(dut.obs_bwd_beta_o.value), 8, METRIC_BITS),
                                unpack_fields(int(dut.obs_bwd_diff_o.value), 6, METRIC_BITS,
                                              signed=True)))
            if dut.obs_fwd_valid_o.value:
                out.fwd.append((unpack_fields(int(dut.obs_alpha_o.value), 8, METRIC_BITS),
                                unpack_fields(int(dut.obs_tb_beta_o.value), 8, METRIC_BITS)))
            if aborting:
                out.cycles = cycle
                out.stopped = True
                return out
            if cycle == half.reset_at:
                await self.pulse_reset()
                out.cycles = cycle
                out.stopped = True
                return out
            cycle += 1
            assert cycle < limit, f"window hung: half of {half.length} couples past {limit} cycles"

        out.cycles = cycle
        rsp = int(dut.rsp_o.value)
        out.crc = rsp & 0xFFFFFFFF
        out.mismatch = rsp >> 32
        out.alpha_end = unpack_fields(int(dut.alpha_end_o.value), 8, 12, signed=True)
        out.beta_start = unpack_fields(int(dut.beta_start_o.value), 8, 12, signed=True)
        return out

    async def pulse_reset(self, cycles=3):
        """Reset in mid-traffic, released so that the next start comes in the first cycle."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        dut.start_i.value = 0
        dut.addr_valid_i.value = 0
        dut.ext_rd_rsp_valid_i.value = 0
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            for name in ("addr_ready_o", "in_rd_valid_o", "ext_rd_valid_o", "ext_wr_valid_o",
                         "done_o"):
                assert not getattr(dut, name).value, f"{name} high in reset"
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def check_idle(self, cycles=8):
        dut = self.dut
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            dut.addr_valid_i.value = 0
            dut.ext_rd_rsp_valid_i.value = 0
            dut.abort_i.value = 0
            dut.start_i.value = 0
            await ReadOnly()
            for name in ("addr_ready_o", "in_rd_valid_o", "ext_rd_valid_o", "ext_wr_valid_o",
                         "done_o", "obs_bwd_valid_o", "obs_fwd_valid_o"):
                assert not getattr(dut, name).value, f"{name} high after abort"


# EXPECTED VALUES


def model_half(half):
    kwargs = {}
    if not half.first_iter:
        kwargs = {
            "alpha_init": half.alpha_init,
            "beta_edge_init": half.beta_edge,
            "beta_sub_init": None if half.beta_sub is None else half.beta_sub[None],
        }
    return siso_window(
        half.soft[None], np.array(half.words, dtype=np.int64)[None],
        interleaved=half.interleaved, first_half=half.first_half, first_iter=half.first_iter,
        log_map=half.log_map, scale=half.scale, crc_mode=half.crc_mode,
        crc_init_ones=half.crc_init_ones, **kwargs)


def check_half(half, out, expect, label):
    length = half.length
    order = window_order(length)

    # reads
    assert out.in_reads == order, f"{label}: input reads {out.in_reads[:8]}.. not in window order"
    if half.first_half:
        assert not out.ext_reads, f"{label}: exchange read in the first half"
    else:
        assert out.ext_reads == [half.addr[k] for k in order], f"{label}: exchange read order"

    # recursions and traceback
    assert len(out.bwd) == length, f"{label}: {len(out.bwd)} backward steps"
    for step, k in enumerate(order):
        beta, diff = out.bwd[step]
        assert beta == list(expect.beta_cur[0, k]), f"{label}: backward beta at couple {k}"
        assert diff == list(expect.diff_metrics[0, k]), f"{label}: differences at couple {k}"
    assert len(out.fwd) == length, f"{label}: {len(out.fwd)} forward steps"
    for k in range(length):
        alpha, rebuilt = out.fwd[k]
        assert alpha == list(expect.alpha[0, k]), f"{label}: alpha at couple {k}"
        assert rebuilt == list(expect.beta_tb[0, k]), f"{label}: traceback beta at couple {k}"
        assert rebuilt == list(expect.beta_bwd[0, k]), f"{label}: rebuilt beta at couple {k}"

    # writes, in ascending order, each address once
    assert len(out.writes) == length, f"{label}: {len(out.writes)} writes for {length} couples"
    for k, (address, word) in enumerate(out.writes):
        assert address == half.addr[k], f"{label}: write {k} to {address:#x}"
        assert word == int(expect.words[0, k]), (
            f"{label}: word at couple {k} is {word:#010x}, model {int(expect.words[0, k]):#010x}")

    # window results
    assert out.mismatch == int(expect.mismatch[0]), f"{label}: mismatch flag"
    assert out.crc == int(expect.crc[0]), f"{label}: CRC {out.crc:#x}, model {int(expect.crc[0]):#x}"
    assert out.alpha_end == list(expect.alpha_end[0]), f"{label}: alpha_end"
    assert out.beta_start == list(expect.beta_start[0]), f"{label}: beta_start"


# STIMULUS


def random_addresses(rng, length):
    """Exchange addresses of a window in an ARP block of W_job windows of L_w couples."""
    windows = max(1, min(16, 4096 // length))
    windows = rng.randint(1, windows)
    n = length * windows
    window = rng.randrange(windows)
    while True:
        arp = (rng.randrange(1, n), rng.randrange(n), rng.randrange(n), rng.randrange(n))
        if permutation_legal(n, *arp):
            break
    pi, _ = arp_permutation(n, *arp)
    natural = rng.random() < 0.5
    addrs = []
    for k in range(length):
        couple = window * length + k if natural else int(pi[window * length + k])
        bank, offset = divmod(couple, length)
        addrs.append((bank << OFFSET_BITS) | offset)
    return addrs


def random_soft(rng, length, kind):
    if kind == "zero":
        return np.zeros((length, 6), dtype=np.int64)
    if kind == "saturated":
        return np.array([[rng.choice((-128, 127)) for _ in range(6)] for _ in range(length)])
    if kind == "punctured":
        return np.array([[rng.choice((0, rng.randint(-128, 127))) for _ in range(6)]
                         for _ in range(length)])
    return np.array([[rng.randint(-128, 127) for _ in range(6)] for _ in range(length)])


def random_word(rng, kind):
    if kind == "saturated":
        values = [rng.choice((-512, 511)) for _ in range(3)]
    else:
        values = [int(np.clip(rng.gauss(0, 120), -512, 511)) for _ in range(3)]
    return pack_fields(values, 10) | rng.getrandbits(2) << 30


def random_stalls(rng):
    profile = rng.choice(("none", "light", "heavy", "write"))
    if profile == "none":
        return FULL_RATE
    if profile == "light":
        return Stalls(addr=0.9, rd_ready=0.9, wr_ready=0.9, rd_latency=(3, 6))
    if profile == "write":
        return Stalls(addr=1.0, rd_ready=1.0, wr_ready=0.3, rd_latency=(3, 4))
    return Stalls(addr=0.6, rd_ready=0.5, wr_ready=0.5, rd_latency=(3, 14))


def random_vector(rng, kind):
    if kind == "saturated":
        return np.array([rng.choice((-2048, 2047)) for _ in range(NUM_STATES)])
    return np.array([rng.randint(-2048, 2047) for _ in range(NUM_STATES)])


async def run_job(bench, rng, length, halves, label, kind=None):
    """Consecutive halves of one job on one window, boundaries kept by the window itself."""
    kind = kind or rng.choice(("random", "random", "saturated", "punctured", "zero"))
    soft = random_soft(rng, length, kind)
    addrs = {False: random_addresses(rng, length), True: random_addresses(rng, length)}
    log_map = rng.random() < 0.5
    scale = rng.choice((16, rng.randint(1, 16)))
    crc_mode = rng.choice((CRC_NONE, CRC_16, CRC_32))
    crc_init_ones = rng.random() < 0.5
    last_result = {}
    previous_words = None

    for h in range(halves):
        interleaved = bool(h % 2)
        decoder = int(interleaved)
        first_iter = h < 2
        alpha_init = beta_edge = beta_sub = None
        if not first_iter:
            earlier = last_result[decoder]
            if rng.random() < 0.5:
                # one window closing on itself, as a job with W_eff = 1
                alpha_init, beta_edge = earlier.alpha_end[0], earlier.beta_start[0]
            else:
                alpha_init = random_vector(rng, kind)
                beta_edge = random_vector(rng, kind)
            beta_sub = earlier.beta_sub_start[0, 1:]
            await bench.load_boundary(decoder, alpha_init, beta_edge)
        if previous_words is not None and rng.random() < 0.5:
            words = previous_words
        else:
            words = [random_word(rng, kind) for _ in range(length)]
        half = Half(length=length, interleaved=interleaved, first_half=h == 0,
                    first_iter=first_iter, log_map=log_map, scale=scale, crc_mode=crc_mode,
                    crc_init_ones=crc_init_ones, addr=addrs[interleaved], soft=soft, words=words,
                    alpha_init=alpha_init, beta_edge=beta_edge, beta_sub=beta_sub,
                    stalls=random_stalls(rng))
        expect = model_half(half)
        out = await bench.run_half(half)
        check_half(half, out, expect, f"{label} h{h}")
        last_result[decoder] = expect
        previous_words = [int(w) for w in expect.words[0]]
    return out


# TESTS


@cocotb.test()
async def test_zero_input(dut):
    """All-zero soft values decode to zero words and decision 00 without the model."""
    rng = random.Random(11)
    bench = WindowBench(dut, rng)
    await bench.reset()
    for length, interleaved, crc_mode in ((36, False, CRC_16), (4, True, CRC_NONE),
                                          (64, False, CRC_32)):
        addrs = random_addresses(rng, length)
        half = Half(length=length, interleaved=interleaved, first_half=True, first_iter=True,
                    log_map=True, scale=rng.randint(1, 16), crc_mode=crc_mode,
                    crc_init_ones=True, addr=addrs, soft=np.zeros((length, 6), dtype=np.int64),
                    words=[rng.getrandbits(32) for _ in range(length)],
                    stalls=Stalls(addr=0.8, rd_ready=0.8, wr_ready=0.7, rd_latency=(3, 5)))
        out = await bench.run_half(half)
        assert [address for address, _ in out.writes] == addrs
        assert all(word == 0 for _, word in out.writes), "nonzero word on zero input"
        assert out.mismatch == 0
        # Independent CRC over 2 L_w zero bits from the all-ones start
        expected_crc = 0
        if crc_mode != CRC_NONE and not interleaved:
            width, poly = (16, 0x1021) if crc_mode == CRC_16 else (32, 0x04C11DB7)
            expected_crc = (1 << width) - 1
            for _ in range(2 * length):
                feedback = (expected_crc >> (width - 1)) & 1
                expected_crc = ((expected_crc << 1) & ((1 << width) - 1)) ^ (poly * feedback)
        assert out.crc == expected_crc, f"CRC {out.crc:#x}, expected {expected_crc:#x}"


@cocotb.test()
async def test_clean_codeword(dut):
    """Strong soft values of a trellis path decode to its data without the model."""
    rng = random.Random(12)
    bench = WindowBench(dut, rng)
    await bench.reset()
    code = DEFAULT_CODE
    for length in (40, 96):
        state = rng.randrange(NUM_STATES)
        data = [rng.randrange(4) for _ in range(length)]
        soft = np.zeros((length, 6), dtype=np.int64)
        for k, z in enumerate(data):
            bits = (z >> 1, z & 1, code.parity_y[state, z], code.parity_w[state, z])
            soft[k, :4] = [100 if bit else -100 for bit in bits]
            state = code.next_state[state, z]
        half = Half(length=length, interleaved=False, first_half=True, first_iter=True,
                    log_map=rng.random() < 0.5, scale=12, crc_mode=CRC_NONE,
                    crc_init_ones=False, addr=random_addresses(rng, length), soft=soft,
                    words=[0] * length, stalls=random_stalls(rng))
        out = await bench.run_half(half)
        decided = [word >> 30 for _, word in out.writes]
        assert decided == data, "clean codeword not decoded"


# Window lengths by build: every first sub-window length (4 to 32) and the bank depth
LENGTHS = {
    1: [8, 36, 4096],
    8: [4, 8, 12, 16, 20, 24, 28, 32, 36, 60, 64, 96, 100, 512],
    16: [4, 12, 20, 28, 36, 60, 96, 256],
}
RANDOM_JOBS = {1: 4, 8: 10, 16: 6}


@cocotb.test()
async def test_lengths(dut):
    """Short, sub-window and bank-depth windows over several halves, against the model."""
    windows = build_windows()
    rng = random.Random(windows * 101 + 1)
    bench = WindowBench(dut, rng)
    await bench.reset()
    for length in LENGTHS[windows]:
        halves = 4 if length <= 128 else 3
        await run_job(bench, rng, length, halves, f"L{length}")


@cocotb.test()
async def test_random_jobs(dut):
    """Random jobs with random stalls, data kinds and algorithms, against the model."""
    windows = build_windows()
    rng = random.Random(windows * 101 + 2)
    bench = WindowBench(dut, rng)
    await bench.reset()
    bank_depth = 4096 // windows
    for job in range(RANDOM_JOBS[windows]):
        length = 4 * rng.randint(1, min(bank_depth, 160) // 4)
        await run_job(bench, rng, length, rng.randint(2, 5), f"job{job} L{length}")


@cocotb.test()
async def test_abort(dut):
    """Abort or reset in mid-half returns to idle at once, and the next job decodes normally."""
    rng = random.Random(build_windows() * 101 + 3)
    bench = WindowBench(dut, rng)
    await bench.reset()
    for trial in range(6):
        length = rng.choice((36, 64, 100))
        stop = rng.randint(1, length + 40)
        by_reset = trial >= 4
        half = Half(length=length, interleaved=bool(trial % 2), first_half=trial < 2,
                    first_iter=True, log_map=True, scale=16, crc_mode=CRC_16,
                    crc_init_ones=True, addr=random_addresses(rng, length),
                    soft=random_soft(rng, length, "random"),
                    words=[random_word(rng, "random") for _ in range(length)],
                    stalls=random_stalls(rng), abort_at=None if by_reset else stop,
                    reset_at=stop if by_reset else None)
        out = await bench.run_half(half)
        assert out.stopped and len(out.writes) < length, f"trial {trial} ended before the stop"
        if not by_reset:
            await bench.check_idle()
        await run_job(bench, rng, rng.choice((32, 44)), 3, f"after stop {trial}")


@cocotb.test()
async def test_full_rate(dut):
    """Without stalls a half takes L_w plus the last sub-window plus the pipeline."""
    rng = random.Random(build_windows() * 101 + 4)
    bench = WindowBench(dut, rng)
    await bench.reset()
    for length in (8, 36, 128):
        last_sub = min(length, SUB_WINDOW)
        half = Half(length=length, interleaved=False, first_half=False, first_iter=True,
                    log_map=True, scale=16, crc_mode=CRC_NONE, crc_init_ones=False,
                    addr=random_addresses(rng, length), soft=random_soft(rng, length, "random"),
                    words=[random_word(rng, "random") for _ in range(length)], stalls=FULL_RATE)
        expect = model_half(half)
        out = await bench.run_half(half)
        check_half(half, out, expect, f"full rate L{length}")
        budget = length + last_sub + PIPELINE_SLACK
        dut._log.info("L_w = %d: %d cycles from start to done", length, out.cycles)
        assert out.cycles <= budget, f"L_w = {length} took {out.cycles} cycles, budget {budget}"


async def offer_extra_address(dut, length):
    """Once L_w addresses are taken, offer one more until done and check it is never taken."""
    taken = 0
    while taken < length:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        taken += int(dut.addr_valid_i.value and dut.addr_ready_o.value)

    # The bench drops its valid on the next edge and never drives it again in this half.
    await FallingEdge(dut.clk_i)
    offered = 0
    while True:
        await FallingEdge(dut.clk_i)
        dut.addr_valid_i.value = 1
        dut.addr_i.value = 0x0123
        await ReadOnly()
        if dut.done_o.value:
            break
        assert not dut.addr_ready_o.value, f"address {length + 1} of a {length}-couple half taken"
        offered += 1
    await FallingEdge(dut.clk_i)
    dut.addr_valid_i.value = 0
    return offered


@cocotb.test()
async def test_extra_address(dut):
    """An address offered after the last one of a half is not taken, and the half is unchanged."""
    rng = random.Random(build_windows() * 101 + 5)
    bench = WindowBench(dut, rng)
    await bench.reset()
    for length in (8, 36):
        half = Half(length=length, interleaved=False, first_half=True, first_iter=True,
                    log_map=True, scale=16, crc_mode=CRC_16, crc_init_ones=True,
                    addr=random_addresses(rng, length), soft=random_soft(rng, length, "random"),
                    words=[random_word(rng, "random") for _ in range(length)],
                    stalls=Stalls(addr=1.0, rd_ready=1.0, wr_ready=0.3, rd_latency=(3, 4)))
        expect = model_half(half)
        extra = cocotb.start_soon(offer_extra_address(dut, length))
        out = await bench.run_half(half)
        offered = await extra
        assert offered > 0, "no cycle with the extra address offered"
        check_half(half, out, expect, f"extra address L{length}")


# RUNNER


@pytest.mark.parametrize("windows", [1, 8, 16])
def test_siso_window(windows):
    run(f"siso_window_w{windows}", "tb_siso_window", "test_siso_window",
        flist=None, sources=RTL_SOURCES + TB_SOURCES, parameters={"WINDOWS": windows}, seed=windows,
        plusargs=[f"+windows={windows}"])
