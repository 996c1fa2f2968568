import random
import sys
from collections import deque
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from common.runner import ROOT, read_flist, run

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from gr_model.interleaver import arp_permutation, permutation_legal  # noqa: E402
from gr_model.job import sub_window_lengths, window_shape  # noqa: E402

WINDOWS = 4
N_MAX = 256
BANK_DEPTH = N_MAX // WINDOWS
EXT_RD_CREDITS = 8
DEC_RD_LATENCY = 2

# Packed field positions of the package structs
OFFSET_BITS = 12
ADDR_BITS = 16
WORD_BITS = 32
WR_REQ_BITS = ADDR_BITS + WORD_BITS
BANK_OFFSET_BITS = (BANK_DEPTH - 1).bit_length()
DEC_OFFSET_BITS = 12
DEC_BANK_BITS = 4

RTL_SOURCES = ["rtl/gr_ext_xbar.sv", "rtl/gr_dec_mem.sv", "rtl/gr_ext_mem.sv"]


def pack_addr(bank, offset):
    return (bank << OFFSET_BITS) | offset


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def window_order(length):
    """Local positions of a window in read order: sub-windows ascending, each from its end down."""
    order = []
    start = 0
    for sub_length in sub_window_lengths(length):
        order += list(range(start + sub_length - 1, start - 1, -1))
        start += sub_length
    return order


def legal_arp(rng, n):
    while True:
        params = (rng.randrange(1, n), rng.randrange(n), rng.randrange(n), rng.randrange(n))
        if permutation_legal(n, *params):
            return params


def half_streams(n, windows, interleaved, arp):
    """Per-window address streams of one half: (w, offset) or pi(j) in (bank, offset) form."""
    length, count, last = window_shape(n, windows)
    pi, _ = arp_permutation(n, *arp)
    streams = []
    for w in range(count):
        own = last if w == count - 1 else length
        stream = []
        for k in window_order(own):
            couple = int(pi[w * length + k]) if interleaved else w * length + k
            stream.append(divmod(couple, length))
        streams.append(stream)
    return streams, count


def shuffled_streams(rng, n, windows):
    """Random (bank, offset) streams, a permutation of the block cut into the job's windows."""
    length, count, last = window_shape(n, windows)
    couples = list(range(n))
    rng.shuffle(couples)
    streams = []
    start = 0
    for w in range(count):
        own = last if w == count - 1 else length
        streams.append([divmod(c, length) for c in couples[start:start + own]])
        start += own
    return streams, count


class Window:
    """One SISO window as seen by the memory: in-order reads, then a write of each couple read."""

    def __init__(self, rng, index, stream, read_rate, write_rate, write_delay):
        self.rng = rng
        self.index = index
        self.reads = deque(stream)
        self.pending = deque()   # addresses accepted, data not yet back
        self.writes = deque()    # (ready cycle, address, word)
        self.read_rate = read_rate
        self.write_rate = write_rate
        self.write_delay = write_delay
        self.rd_valid = False
        self.rd_addr = None
        self.wr_valid = False
        self.wr_item = None
        self.written = []

    def done(self):
        return not (self.reads or self.pending or self.writes or self.rd_valid or self.wr_valid)

    def drive(self, cycle):
        credits = len(self.pending) + int(self.rd_valid) < EXT_RD_CREDITS
        if not self.rd_valid and self.reads and credits and self.rng.random() < self.read_rate:
            self.rd_valid = True
            self.rd_addr = self.reads.popleft()
        if not self.wr_valid and self.writes and self.writes[0][0] <= cycle:
            if self.rng.random() < self.write_rate:
                self.wr_valid = True
                self.wr_item = self.writes.popleft()[1:]


class Bench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.memory = {}      # (bank, offset) -> word, known contents
        self.decisions = [{}, {}]
        self.worst_wait = [0, 0]
        self.wait = [[0] * WINDOWS, [0] * WINDOWS]
        self.bank_writes = []
        self.stalled = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.flush_i.value = 0
        dut.win_eff_i.value = WINDOWS
        dut.dec_buf_i.value = 0
        dut.ext_rd_valid_i.value = 0
        dut.ext_wr_valid_i.value = 0
        dut.ext_rd_req_i.value = 0
        dut.ext_wr_req_i.value = 0
        dut.dec_rd_valid_i.value = 0
        dut.dec_rd_req_i.value = 0
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive(self, windows, flush=False):
        rd_valid = wr_valid = rd_req = wr_req = 0
        for window in windows:
            w = window.index
            if window.rd_valid:
                rd_valid |= 1 << w
                rd_req |= pack_addr(*window.rd_addr) << (w * ADDR_BITS)
            if window.wr_valid:
                wr_valid |= 1 << w
                (bank, offset), word = window.wr_item
                wr_req |= ((pack_addr(bank, offset) << WORD_BITS) | word) << (w * WR_REQ_BITS)
        dut = self.dut
        dut.ext_rd_valid_i.value = rd_valid
        dut.ext_rd_req_i.value = rd_req
        dut.ext_wr_valid_i.value = wr_valid
        dut.ext_wr_req_i.value = wr_req
        dut.flush_i.value = int(flush)

    def monitor(self, win_eff):
        """Bank writes and head waits of this cycle, sampled after the inputs settle."""
        dut = self.dut
        enables = int(dut.mon_bank_wr_en.value)
        offsets = int(dut.mon_bank_wr_offset.value)
        words = int(dut.mon_bank_wr_word.value)
        for bank in range(WINDOWS):
            if (enables >> bank) & 1:
                self.bank_writes.append(
                    (bank, field(offsets, bank, BANK_OFFSET_BITS), field(words, bank, WORD_BITS)))
        heads = (int(dut.mon_rd_head_valid.value), int(dut.mon_wr_head_valid.value))
        grants = (int(dut.mon_rd_grant.value), int(dut.mon_wr_grant.value))
        flushing = int(dut.u_dut.u_xbar.flushing_q.value) or int(dut.flush_i.value)
        for port in range(2):
            for w in range(WINDOWS):
                if (heads[port] >> w) & 1 and not (grants[port] >> w) & 1:
                    if port == 0 and flushing:
                        continue
                    self.wait[port][w] += 1
                    self.worst_wait[port] = max(self.worst_wait[port], self.wait[port][w])
                    assert self.wait[port][w] <= win_eff - 1, (
                        f"{'read' if port == 0 else 'write'} head of window {w} waited "
                        f"{self.wait[port][w]} cycles with W_eff = {win_eff}")
                else:
                    self.wait[port][w] = 0

    async def run_half(self, streams, win_eff, dec_buf, read_rate=1.0, write_rate=1.0,
                       write_delay=(3, 3), flush_at=None, lockstep=False, limit=20000):
        """Run one half; returns the number of cycles. Checks read data order and values."""
        dut = self.dut
        rng = self.rng
        dut.win_eff_i.value = win_eff
        dut.dec_buf_i.value = dec_buf
        windows = [Window(rng, w, stream, read_rate, write_rate, write_delay)
                   for w, stream in enumerate(streams)]
        before = dict(self.memory)
        accepted = {}
        self.bank_writes = []
        start = self.cycle
        flushed = False

        while not all(window.done() for window in windows):
            flush = flush_at is not None and self.cycle - start == flush_at
            if flush:
                # Abort: windows drop every request and read in flight.
                flushed = True
                for window in windows:
                    window.reads.clear()
                    window.pending.clear()
                    window.writes.clear()
                    window.rd_valid = False
                    if window.wr_valid:
                        window.wr_valid = False
            else:
                for window in windows:
                    window.drive(self.cycle)
            self.drive(windows, flush)
            await ReadOnly()

            rd_ready = int(dut.ext_rd_ready_o.value)
            wr_ready = int(dut.ext_wr_ready_o.value)
            rsp_valid = int(dut.ext_rd_rsp_valid_o.value)
            rsp = int(dut.ext_rd_rsp_o.value)
            self.monitor(win_eff)

            for window in windows:
                w = window.index
                if (rsp_valid >> w) & 1 and not flush:
                    assert window.pending, f"window {w}: read data with no read outstanding"
                    address = window.pending.popleft()
                    got = field(rsp, w, WORD_BITS)
                    if address in before:
                        assert got == before[address], (
                            f"window {w}: read {address} returned {got:#010x}, "
                            f"expected {before[address]:#010x}")
                    delay = write_delay[0] if lockstep else rng.randint(*write_delay)
                    window.writes.append((self.cycle + delay, address, rng.getrandbits(32)))
                if window.rd_valid and (rd_ready >> w) & 1:
                    window.pending.append(window.rd_addr)
                    window.rd_valid = False
                elif window.rd_valid:
                    self.stalled += 1
                if window.wr_valid and (wr_ready >> w) & 1:
                    address, word = window.wr_item
                    assert address not in accepted, f"couple {address} written twice in a half"
                    accepted[address] = word
                    window.wr_valid = False
                elif window.wr_valid:
                    self.stalled += 1

            await RisingEdge(dut.clk_i)
            self.cycle += 1
            assert self.cycle - start < limit, "half did not finish"

        # Barrier: every accepted write must land before idle is reported.
        self.drive([])
        while True:
            await ReadOnly()
            self.monitor(win_eff)
            idle = int(dut.idle_o.value)
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if idle:
                break
            assert self.cycle - start < limit, "memory never became idle"

        landed = {}
        for bank, offset, word in self.bank_writes:
            assert (bank, offset) not in landed, f"couple {(bank, offset)} written twice"
            landed[(bank, offset)] = word
        assert landed == accepted, "bank writes differ from the accepted writes"
        if not flushed:
            assert len(accepted) == sum(len(s) for s in streams), "a couple was never written"
        for address, word in accepted.items():
            self.memory[address] = word
            self.decisions[dec_buf][address] = (word >> 30) & 3
        return self.cycle - start

    async def check_decisions(self, dec_buf, length):
        """Read back every decision word of a buffer and compare the couples written."""
        dut = self.dut
        requests = [(bank, offset) for bank in range(WINDOWS) for offset in range(0, length, 8)]
        issued = deque()
        index = 0
        checked = 0
        while index < len(requests) or issued:
            if index < len(requests):
                bank, offset = requests[index]
                dut.dec_rd_valid_i.value = 1
                dut.dec_rd_req_i.value = (dec_buf << (DEC_BANK_BITS + DEC_OFFSET_BITS)) | (
                    bank << DEC_OFFSET_BITS) | offset
                issued.append((self.cycle + DEC_RD_LATENCY, bank, offset))
                index += 1
            else:
                dut.dec_rd_valid_i.value = 0
            await ReadOnly()
            if issued and issued[0][0] == self.cycle:
                _, bank, offset = issued.popleft()
                bits = int(dut.dec_rd_rsp_o.value)
                for couple in range(8):
                    expected = self.decisions[dec_buf].get((bank, offset + couple))
                    if expected is None:
                        continue
                    # Decision word: x1 in bit 2i, x2 in bit 2i+1; exchange word: {x1, x2}.
                    x1, x2 = (expected >> 1) & 1, expected & 1
                    got = (bits >> (2 * couple)) & 3
                    assert got == (x2 << 1) | x1, (
                        f"buffer {dec_buf} bank {bank} couple {offset + couple}: "
                        f"decision {got:02b}, expected {(x2 << 1) | x1:02b}")
                    checked += 1
            await RisingEdge(dut.clk_i)
            self.cycle += 1
        dut.dec_rd_valid_i.value = 0
        return checked


async def setup(dut, seed):
    bench = Bench(dut, random.Random(seed))
    await bench.start()
    return bench


async def fill(bench, n, windows):
    """A first half that writes every couple, so that later reads have known values."""
    streams, count = shuffled_streams(bench.rng, n, windows)
    await bench.run_half(streams, count, dec_buf=0, read_rate=0.7, write_rate=0.7,
                         write_delay=(1, 6))


@cocotb.test()
async def contention_free(dut):
    """N = W_eff L with N / W_job a multiple of 4: lockstep windows never stall."""
    bench = await setup(dut, 1)
    rng = bench.rng
    for n in (176, 64, 240):
        length, count, last = window_shape(n, WINDOWS)
        assert n == count * length and (n // WINDOWS) % 4 == 0
        await fill(bench, n, WINDOWS)
        arp = legal_arp(rng, n)
        for half in range(4):
            streams, count = half_streams(n, WINDOWS, half % 2 == 1, arp)
            bench.stalled = 0
            bench.worst_wait = [0, 0]
            cycles = await bench.run_half(streams, count, dec_buf=half % 2, write_delay=(5, 5),
                                          lockstep=True)
            assert bench.stalled == 0, f"N = {n} half {half}: {bench.stalled} stalled requests"
            assert bench.worst_wait == [0, 0], f"N = {n} half {half}: head waits {bench.worst_wait}"
            # One couple a cycle plus the read latency, the write delay and the barrier
            assert cycles <= length + 12, f"N = {n} half {half}: {cycles} cycles for L = {length}"
    dut._log.info("contention-free halves ran without a stall")


@cocotb.test()
async def contended_arp(dut):
    """ARP halves with N not a multiple of W L, random window readiness."""
    bench = await setup(dut, 2)
    rng = bench.rng
    worst = [0, 0]
    for n, windows in ((200, 4), (40, 4), (20, 4), (100, 4), (244, 4), (52, 3), (28, 2)):
        length, count, last = window_shape(n, windows)
        assert length <= BANK_DEPTH
        await fill(bench, n, windows)
        arp = legal_arp(rng, n)
        for half in range(4):
            streams, count = half_streams(n, windows, half % 2 == 1, arp)
            rate = rng.choice([1.0, 0.9, 0.6])
            bench.worst_wait = [0, 0]
            await bench.run_half(streams, count, dec_buf=half % 2, read_rate=rate,
                                 write_rate=rng.choice([1.0, 0.8]), write_delay=(3, 9))
            worst = [max(a, b) for a, b in zip(worst, bench.worst_wait)]
    dut._log.info(f"worst head wait: read {worst[0]}, write {worst[1]} cycles")
    assert max(worst) > 0, "no contention was exercised"


@cocotb.test()
async def contended_random(dut):
    """Random bank and offset streams from every window, random readiness, decision readback."""
    bench = await setup(dut, 3)
    rng = bench.rng
    worst = [0, 0]
    for trial in range(12):
        windows = rng.choice([4, 4, 3, 2, 1])
        n = 4 * rng.randint(4, N_MAX // 4)
        length, count, last = window_shape(n, windows)
        if length > BANK_DEPTH:
            continue
        dec_buf = trial % 2
        streams, count = shuffled_streams(rng, n, windows)
        bench.worst_wait = [0, 0]
        await bench.run_half(streams, count, dec_buf=dec_buf,
                             read_rate=rng.choice([1.0, 0.7, 0.3]),
                             write_rate=rng.choice([1.0, 0.7, 0.3]), write_delay=(1, 12))
        worst = [max(a, b) for a, b in zip(worst, bench.worst_wait)]
        checked = await bench.check_decisions(dec_buf, BANK_DEPTH)
        assert checked >= n, f"only {checked} decisions checked for N = {n}"
        # The other buffer keeps what its own halves wrote.
        await bench.check_decisions(1 - dec_buf, BANK_DEPTH)
    dut._log.info(f"worst head wait: read {worst[0]}, write {worst[1]} cycles")
    assert worst[0] == WINDOWS - 1 or worst[1] == WINDOWS - 1, "the stall bound was never reached"


@cocotb.test()
async def flush_mid_half(dut):
    """An abort in mid-half drops queued reads, lands accepted writes once, and the next half
    reads what they wrote."""
    bench = await setup(dut, 4)
    rng = bench.rng
    n = 200
    await fill(bench, n, WINDOWS)
    for flush_at in (1, 2, 7, 30, 61):
        streams, count = shuffled_streams(rng, n, WINDOWS)
        await bench.run_half(streams, count, dec_buf=0, read_rate=0.9, write_delay=(1, 4),
                             flush_at=flush_at)
        # Nothing comes back after the flush, and a full half runs clean.
        streams, count = shuffled_streams(rng, n, WINDOWS)
        await bench.run_half(streams, count, dec_buf=1, read_rate=0.8, write_delay=(2, 5))


def test_ext_mem():
    listed = {str(path) for path in read_flist("rtl/payload.f")}
    sources = [s for s in RTL_SOURCES if str(ROOT / s) not in listed]
    run(
        name="ext_mem_w4",
        toplevel="tb_ext_mem",
        test_module="test_ext_mem",
        sources=[*sources, "dv/units/tb/tb_ext_mem.sv"],
        parameters={"WINDOWS": WINDOWS, "N_MAX": N_MAX},
        seed=21,
    )
