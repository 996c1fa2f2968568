import json
import os
import random
import sys
from collections import defaultdict
from dataclasses import dataclass
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbMaster

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent / "model"))

import gr_dmd_model as dsp  # noqa: E402
from gr_dmd_model import regs  # noqa: E402
from gr_dmd_model import transaction as tm  # noqa: E402
from gr_dmd_model.acq import noise_floor_run  # noqa: E402
from gr_dmd_model.regs import (ABORTED, CONFIG_ERROR, DETECTED, LATE, MISSED,  # noqa: E402,F401
                               OVERRUN, RATE_ERROR_RESULT)

PERIOD_PS = 15625  # 64 MHz
RATE_GAP = 8

BUILDS = {"c16": regs.FULL, "c2": regs.SMALL, "c1": regs.SINGLE}


def cycles_now():
    return int(get_sim_time("ps")) // PERIOD_PS


def signed8(value):
    value &= 0xFF
    return value - 0x100 if value & 0x80 else value


def lanes_of(word):
    return [signed8(word >> (8 * k)) for k in range(8)]


# SAMPLE SCHEDULE

def merge_schedule(streams, first_cycle, gap=RATE_GAP):
    """Cycles of every carrier's samples on the one input stream.

    streams: {carrier: (period in cycles, phase in cycles, count)}. Sample k of a carrier is
    due at first_cycle + phase + k x period and goes out in the first free cycle from then on,
    never less than gap cycles after the carrier's previous sample. Returns
    {carrier: int64 array of cycles}.
    """
    due = []
    for carrier, (period, phase, count) in streams.items():
        times = first_cycle + phase + period * np.arange(count)
        due += [(float(t), carrier, k) for k, t in enumerate(times)]
    due.sort()
    taken = set()
    last = {carrier: -10 ** 9 for carrier in streams}
    cycles = {carrier: np.zeros(count, dtype=np.int64)
              for carrier, (_, _, count) in streams.items()}
    for time, carrier, k in due:
        cycle = max(int(np.ceil(time - 1e-9)), last[carrier] + gap)
        while cycle in taken:
            cycle += 1
        taken.add(cycle)
        last[carrier] = cycle
        cycles[carrier][k] = cycle
    return cycles


@dataclass
class Plan:
    """A plan entry of a test with its push timing and the burst sent for it.

    push_at: the carrier's sample count from which the entry may be pushed. deadline: the
    count by which it must have been pushed (None for no limit, as for an entry meant to be
    LATE). burst: the channel model's burst, None when nothing is sent.
    """

    carrier: int
    start: int
    half_window: int = 8
    preamble: int = 0
    modulation: int = 0
    data_symbols: int = 64
    llr_scale: int = 16
    tag: int = 0
    push_at: int = 0
    deadline: int = None
    burst: object = None
    segments: int = 4
    pushed: bool = False

    def fields(self):
        return {"start": self.start, "carrier": self.carrier, "half_window": self.half_window,
                "preamble": self.preamble, "modulation": self.modulation,
                "data_symbols": self.data_symbols, "llr_scale": self.llr_scale, "tag": self.tag}

    @property
    def preamble_symbols(self):
        return 8 * self.segments

    @property
    def region(self):
        centre = self.start + dsp.MF_DELAY
        return (centre - 2 * self.half_window - 4,
                centre + 2 * self.half_window + 2 * self.preamble_symbols + 3)

    @property
    def extent_end(self):
        centre = self.start + dsp.MF_DELAY
        return (centre + 2 * self.half_window + 2 * self.preamble_symbols
                + 2 * self.data_symbols + 3)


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
        bus = Apb4Bus(dut, "apb", optional_signals=["penable", "pstrb", "pprot"])
        # PSLVERR is left out of the master's bus: the monitor reads it for every transfer,
        # so each access is checked against its own expectation.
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
            await RisingEdge(dut.clk_i)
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

    async def access(self, write, addr, data=0, strb=0xF):
        async with self.lock:
            count = len(self.transfers)
            if write:
                await self.master.write(addr, data, strb=strb)
            else:
                await self.master.read(addr)
            while len(self.transfers) <= count:
                self.done.clear()
                await self.done.wait()
            return self.transfers[count]


# TESTBENCH

class DemodTb:
    """Clock, reset, APB, input driver, output sink, status poller, model and scoreboard."""

    def __init__(self, dut, build, seed, watchdog_cycles):
        self.dut = dut
        self.cfg = BUILDS[build]
        self.seed = seed
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.log = dut._log
        self.model = tm.TransactionModel(self.cfg)
        self.errors = []

        # Reset falls just after time zero, so that it has an edge even when the simulator's
        # random initial value of rst_ni is already low.
        dut.rst_ni.value = 1
        cocotb.start_soon(self._assert_reset_at_start())
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tid.value = 0
        dut.s_axis_tuser.value = 0
        dut.m_axis_tready.value = 0
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, period_high=PERIOD_PS // 2,
                                unit="ps").start())
        self.apb = ApbPort(dut, seed)

        self.in_reset = True
        self.reset_done = None
        self.pending = {}  # cycle -> (carrier, i, q, marker)
        self.presented = None
        self.input_log = []  # (cycle, carrier, i, q, marker) taken since the last reset
        self.ready_low = []  # cycles out of reset with the input's TREADY low
        self.pause = None  # output pause generator, None for TREADY always high
        self.out_ready = 0
        self.beats = []  # (cycle, Beat) taken since the last reset
        self.protocol = []
        self.statuses = []  # (cycle, words) popped since the last reset
        self.plans = []
        self.polling = False
        self.pop_lock = Lock()
        self.refused = 0
        self.measurements = {}
        self.skip_idle = True
        self._order = []
        self._order_position = 0
        self._order_dirty = True
        self._driven = {}
        cocotb.start_soon(self._cycle_loop())
        cocotb.start_soon(self._watch_ready())
        cocotb.start_soon(self._watchdog(watchdog_cycles))

    # infrastructure

    async def _watchdog(self, cycles):
        await Timer(cycles * PERIOD_PS, "ps")
        raise AssertionError(f"watchdog: test not finished after {cycles} cycles "
                             f"(seed {self.seed}); {self.progress()}")

    def progress(self):
        taken = sum(1 for entry in self.model.entries if entry.accepted)
        return (f"{len(self.statuses)} statuses of {taken} taken entries, "
                f"{len(self.beats)} beats, {len(self.input_log)} samples")

    async def cycles(self, count):
        """Wait count rising edges (at least one)."""
        if count > 1:
            await Timer((count - 1) * PERIOD_PS + PERIOD_PS // 2, "ps")
        await RisingEdge(self.dut.clk_i)

    async def until(self, cycle):
        now = cycles_now()
        if cycle > now:
            await self.cycles(cycle - now)

    async def _cycle_loop(self):
        """Input samples, output beats and the stream checks, one step a clock edge."""
        dut = self.dut
        last_valid = None
        # handles looked up once, because the lookup costs more than the access
        out_valid, out_data, out_keep = dut.m_axis_tvalid, dut.m_axis_tdata, dut.m_axis_tkeep
        out_id, out_user, out_last = dut.m_axis_tid, dut.m_axis_tuser, dut.m_axis_tlast
        in_valid, in_id, in_data, in_user = (dut.s_axis_tvalid, dut.s_axis_tid,
                                             dut.s_axis_tdata, dut.s_axis_tuser)
        await RisingEdge(dut.clk_i)
        while True:
            now = cycles_now()
            active = not self.in_reset and self.reset_done is not None and now > self.reset_done

            # input taken at this edge (TREADY is watched on its own)
            if self.presented is not None:
                carrier, i, q, marker = self.presented
                if active:
                    self.input_log.append((now, carrier, i, q, marker))
                    self.model.sample(now, carrier, i, q, marker)
                self.presented = None

            # output beat at this edge
            valid = int(out_valid.value)
            if valid:
                beat = tm.Beat(int(out_data.value), int(out_keep.value), int(out_id.value),
                               int(out_user.value), bool(int(out_last.value)))
                if last_valid is not None and last_valid != beat:
                    self.protocol.append(f"cycle {now}: beat changed while waiting: "
                                         f"{last_valid} -> {beat}")
                if self.out_ready:
                    self.beats.append((now, beat))
                    last_valid = None
                else:
                    last_valid = beat
            elif last_valid is not None and not self.in_reset:
                self.protocol.append(f"cycle {now}: TVALID dropped before the beat was taken")
                last_valid = None
            if self.in_reset:
                # the first edge is where a reset without a falling edge takes effect
                if valid and not (self.reset_done is None and now <= 1):
                    self.protocol.append(f"cycle {now}: beat offered in reset")
                last_valid = None

            # drive the next cycle, writing only the signals that change
            sample = self.pending.pop(now + 1, None)
            if sample is not None and not self.in_reset:
                carrier, i, q, marker = sample
                self._drive(in_valid, 1)
                self._drive(in_id, carrier)
                in_data.value = ((q & 0xFFFF) << 16) | (i & 0xFFFF)
                self._drive(in_user, int(marker))
                self.presented = sample
            else:
                self._drive(in_valid, 0)
            ready_next = 1 if self.pause is None else int(not next(self.pause))
            if ready_next != self.out_ready:
                dut.m_axis_tready.value = ready_next
                self.out_ready = ready_next

            # Long idle stretches are skipped to the edge before the next sample, unless a
            # beat is offered or the input's TREADY falls in between.
            jump = self._idle_jump(now, valid)
            if jump > 1:
                clock = ClockCycles(dut.clk_i, jump)
                fired = await First(clock, RisingEdge(dut.m_axis_tvalid))
                if fired is not clock:
                    await RisingEdge(dut.clk_i)
            else:
                await RisingEdge(dut.clk_i)

    def _drive(self, signal, value):
        if self._driven.get(signal._path) != value:
            signal.value = value
            self._driven[signal._path] = value

    async def _watch_ready(self):
        """Input TREADY must stay high from the first cycle after reset."""
        dut = self.dut
        while True:
            await FallingEdge(dut.s_axis_tready)
            now = cycles_now()
            if not self.in_reset and self.reset_done is not None and now > self.reset_done:
                self.ready_low.append(now)
                self.errors.append(f"cycle {now}: input TREADY low out of reset")

    def _idle_jump(self, now, valid):
        """Edges to skip when nothing can happen before the edge two ahead of the next sample.

        Landing two edges early keeps the edge that drives the sample even when the wake-up
        on TVALID and the clock fall in one time step.
        """
        if not self.skip_idle or valid or self.presented is not None or self.in_reset \
                or self.pause is not None or self.reset_done is None or now <= self.reset_done:
            return 1
        if self._order_dirty:
            self._order = sorted(self.pending)
            self._order_position = 0
            self._order_dirty = False
        while self._order_position < len(self._order) and \
                self._order[self._order_position] <= now + 1:
            self._order_position += 1
        if self._order_position >= len(self._order):
            return 1
        return self._order[self._order_position] - 2 - now

    def move_sample(self, cycle, new_cycle):
        """Move a scheduled sample to another free cycle."""
        assert new_cycle not in self.pending, f"cycle {new_cycle} already has a sample"
        self.pending[new_cycle] = self.pending.pop(cycle)
        self._order_dirty = True

    def inject(self, cycle, carrier, i, q, marker=False):
        """One extra sample in a free cycle."""
        assert cycle not in self.pending, f"cycle {cycle} already has a sample"
        self.pending[cycle] = (carrier, i, q, marker)
        self._order_dirty = True

    def drive(self, cycles, carrier, samples, markers=()):
        """Schedule samples of one carrier at the given cycles (each later than now)."""
        markers = set(markers)
        now = cycles_now()
        for k, cycle in enumerate(np.asarray(cycles).tolist()):
            assert cycle > now + 1, f"sample scheduled in the past (cycle {cycle})"
            assert cycle not in self.pending, f"two samples in cycle {cycle}"
            i, q = (int(v) for v in samples[k])
            self.pending[cycle] = (carrier, i, q, k in markers)
        self._order_dirty = True

    def set_backpressure(self, busy, rng=None):
        """Random output pauses in about busy of the cycles, or none."""
        if not busy:
            self.pause = None
            return
        rng = rng or random.Random(self.seed + 7)

        def pattern():
            while True:
                paused = rng.random() < busy
                for _ in range(rng.randint(1, 6)):
                    yield paused
        self.pause = pattern()

    def hold_output(self, held):
        """TREADY low from the next cycle until released; the model learns of the stall."""
        if held:
            self.pause = iter(lambda: True, None)
            self.held_from = cycles_now() + 1
        else:
            self.pause = None
            self.model.stall(self.held_from, cycles_now())

    async def _assert_reset_at_start(self):
        await Timer(1, "ps")
        self.dut.rst_ni.value = 0

    async def reset(self, cycles=5, on_release=None):
        """Reset, with TREADY, PREADY, TVALID and irq_o checked low until it has passed.

        on_release(cycle) is awaited at the falling edge after the first edge with rst_ni high,
        with the first cycle after the reset (the first edge with PREADY and TREADY high), so
        that a sample it schedules or an APB setup phase it drives meets that cycle.
        """
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.in_reset = True
        self.apb.in_reset = True
        self.pending.clear()
        self._order_dirty = True
        self.presented = None
        self._drive(dut.s_axis_tvalid, 0)
        # A synchronized reset that starts low by chance has no falling edge, so at the start
        # the flops behind it reset only at the first clock edge.
        first_check = 0 if self.reset_done is not None else 1
        for edge in range(cycles):
            await RisingEdge(dut.clk_i)
            if edge >= first_check:
                self.check_quiet("in reset")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        release = cycles_now() + 1  # first edge after the release
        self.model.reset(release)
        self.input_log = []
        self.beats = []
        self.statuses = []
        self.plans = []
        self.refused = 0
        self.in_reset = False
        self.reset_done = release + 1
        await RisingEdge(dut.clk_i)
        self.check_quiet("at the first edge after the release")
        if on_release is not None:
            await FallingEdge(dut.clk_i)
            await on_release(release + 2)
        await RisingEdge(dut.clk_i)
        self.check_quiet("at the second edge after the release")
        self.apb.reset_end = cycles_now()
        self.apb.in_reset = False

    def check_quiet(self, when):
        dut = self.dut
        high = [name for name in ("s_axis_tready", "apb_pready", "m_axis_tvalid", "irq_o")
                if int(getattr(dut, name).value)]
        assert not high, f"{', '.join(high)} high {when}"

    # registers

    async def write(self, addr, data, strb=0xF, expect_error=None):
        """Write with PSLVERR checked against the model unless the test gives it."""
        record = await self.apb.access(True, addr, data, strb)
        expected = self.model.write(record.cycle, addr, data, strb)
        if expect_error is None:
            expect_error = expected
        if expect_error is not None:
            assert record.slverr == expect_error, (
                f"APB write of {addr:#05x}: PSLVERR {int(record.slverr)}, "
                f"expected {int(expect_error)}")
        return record

    async def read(self, addr, expect_error=None):
        record = await self.apb.access(False, addr)
        value, error = self.model.regs.read(addr)
        if expect_error is None:
            expect_error = error
        if expect_error is not None:
            assert record.slverr == expect_error, (
                f"APB read of {addr:#05x}: PSLVERR {int(record.slverr)}, "
                f"expected {int(expect_error)}")
        if record.slverr:
            assert record.rdata == 0, f"failed read of {addr:#05x} returned {record.rdata:#x}"
        return record.rdata

    async def read_check(self, addr, expected=None, what=None):
        value = await self.read(addr)
        if expected is None:
            expected, _ = self.model.regs.read(addr)
        assert value == expected, (f"{what or hex(addr)} reads {value:#x}, "
                                   f"expected {expected:#x}")
        return value

    async def state(self):
        return regs.state_fields(await self.read(regs.STATE))

    # setup

    async def configure(self, settings, enable=None, noise_floors=None):
        """Load the filter, preambles, threshold, loops and enables of a settings record."""
        s = settings
        await self.write(regs.CTRL, (s.mf_shift & 0xF) | ((s.noise_shift & 0xF) << 8))
        for k, coef in enumerate(s.mf_coef):
            await self.write(regs.MF_COEF + 4 * k, int(coef) & 0xFFFF)
        for index in range(regs.PREAMBLES):
            for word, value in enumerate(regs.preamble_words(s.preamble_symbols[index])):
                await self.write(regs.PRE_SYM + 16 * index + 4 * word, value)
            await self.write(regs.PRE_LEN + 4 * index, int(s.preamble_segments[index]))
        await self.write(regs.THRESHOLD, s.threshold & 0xFFFF)
        await self.write(regs.TIMING_LOOP, (s.timing_kp & 0x1F) | ((s.timing_ki & 0x1F) << 8))
        await self.write(regs.PHASE_LOOP, (s.phase_kp & 0x1F) | ((s.phase_ki & 0x1F) << 8)
                         | ((s.phase_limit & 0xFF) << 16) | ((s.phase_soft & 0x7) << 24))
        for carrier, value in (noise_floors or {}).items():
            await self.write(regs.NOISE_FLOOR + 4 * carrier, int(value))
        mask = self.cfg.carrier_mask if enable is None else enable
        await self.write(regs.CARRIER_EN, mask)

    # plan

    async def push_fields(self, fields, expect_taken=None):
        """Write the entry registers and push; returns whether the push was taken."""
        await self.write(regs.PLAN_START, fields["start"] & 0xFFFFFFFF)
        await self.write(regs.PLAN_CFG, regs.plan_cfg_word(
            fields["carrier"], fields["half_window"], fields["preamble"], fields["modulation"],
            fields["tag"]))
        await self.write(regs.PLAN_DATA, regs.plan_data_word(fields["data_symbols"],
                                                             fields["llr_scale"]))
        record = await self.apb.access(True, regs.PLAN_PUSH, 0)
        taken = self.model.push(record.cycle)
        if expect_taken is not None:
            assert taken == expect_taken, f"model: push taken {taken}, test expects {expect_taken}"
        if record.slverr == taken:
            carrier = fields["carrier"]
            popped = [regs.describe_status(words) for _, words in self.statuses
                      if (words[0] >> 8) & 0xF == carrier]
            raise AssertionError(
                f"push at cycle {record.cycle} of {fields}: PSLVERR {int(record.slverr)}, model "
                f"expects {'taken' if taken else 'refused'}; taken before: "
                f"{len(self.model.taken(carrier)) - int(taken)}, popped: {popped}")
        if not taken:
            self.refused += 1
        return taken

    def add_plans(self, plans):
        self.plans += plans

    async def run_plans(self, interval=32):
        """Push each plan entry once its carrier's count reaches push_at and its queue has room."""
        while True:
            done = None
            waiting = [plan for plan in self.plans if not plan.pushed]
            if not waiting:
                return
            by_carrier = defaultdict(list)
            for plan in waiting:
                by_carrier[plan.carrier].append(plan)
            now = cycles_now()
            for carrier, plans in by_carrier.items():
                plan = plans[0]
                count = (len(self.model.sample_cycles[carrier])
                         if carrier < self.cfg.carriers else 0)
                if plan.deadline is not None and count > plan.deadline:
                    statuses = [regs.describe_status(words) for _, words in self.statuses
                                 if (words[0] >> 8) & 0xF == carrier]
                    raise AssertionError(
                        f"stimulus: entry tag {plan.tag} of carrier {carrier} not pushed by "
                        f"sample {plan.deadline} (now {count}), its queue being full; "
                        f"{self.progress()}; the carrier's statuses: {statuses}")
                if count < plan.push_at:
                    continue
                if carrier < self.cfg.carriers:
                    queued = self.model.taken(carrier)[self.model.popped[carrier]:]
                    if len(queued) >= self.cfg.plan_depth:
                        # only entries that end at the head can have left a full queue
                        if not any(self.model.may_end_at_head(entry) for entry in queued):
                            continue
                        done = self.model.surely_done(now) if done is None else done
                        if sum(1 for entry in queued if id(entry) not in done) >= \
                                self.cfg.plan_depth:
                            continue
                await self.push_fields(plan.fields(), expect_taken=True)
                plan.pushed = True
            await self.cycles(interval)

    # status

    def start_polling(self, interval=64):
        self.polling = True
        cocotb.start_soon(self._poll(interval))

    async def stop_polling(self):
        self.polling = False
        async with self.pop_lock:
            pass

    async def _poll(self, interval):
        while self.polling:
            await self.cycles(interval)
            if self.polling and not self.in_reset:
                await self.pop_statuses()

    async def pop_statuses(self, limit=None):
        async with self.pop_lock:
            level = (await self.read(regs.STATE)) & 0x7F
            if limit is not None:
                level = min(level, limit)
            for _ in range(level):
                await self.pop_one()
            return level

    async def pop_one(self):
        words = []
        for k in range(regs.STATUS_WORDS):
            words.append(await self.read(regs.STATUS_0 + 4 * k))
        record = await self.apb.access(True, regs.STATUS_POP, 0)
        assert not record.slverr, "STATUS_POP failed with the FIFO not empty"
        self.statuses.append((record.cycle, tuple(words)))
        self.model.popped_status((words[0] >> 8) & 0xF)
        return tuple(words)

    async def drain(self, limit=200_000, quiet=64):
        """Wait for the input to run out, then for every taken entry's status and a quiet output."""
        await self.until(max(self.pending, default=0) + 1)
        start = cycles_now()
        while True:
            self.model.evaluate()
            expected = sum(1 for entry in self.model.entries if entry.accepted and
                           not all(o.output == "never" for o in entry.outcomes))
            last_beat = self.beats[-1][0] if self.beats else 0
            if len(self.statuses) >= expected and cycles_now() - last_beat > quiet:
                return
            assert cycles_now() - start < limit, (
                f"drain: {len(self.statuses)} of {expected} statuses after {limit} cycles")
            await self.cycles(128)
            if not self.polling:
                await self.pop_statuses()

    # checking

    def fail_on(self, errors):
        errors = list(self.protocol) + list(self.errors) + list(errors)
        if self.ready_low:
            errors.append(f"input TREADY low out of reset in {len(self.ready_low)} cycles, "
                          f"first {self.ready_low[0]}")
        if self.apb.wait_violations:
            errors.append(f"APB access with wait states: {self.apb.wait_violations[0]}")
        if errors:
            text = "\n".join(errors[:16])
            more = f"\n... {len(errors) - 16} more" if len(errors) > 16 else ""
            raise AssertionError(f"seed {self.seed}: {len(errors)} mismatches\n{text}{more}")

    async def check_counters(self, results=None):
        """CNT_<result> and CNT_REFUSED against the statuses popped and the refused pushes."""
        counts = [0] * regs.RESULTS
        for _, words in self.statuses:
            code = (words[0] >> 12) & 0xF
            if code < regs.RESULTS:
                counts[code] += 1
        for code in range(regs.RESULTS):
            await self.read_check(regs.cnt_result(code), counts[code],
                                  f"CNT_{regs.RESULT_NAMES[code]}")
        await self.read_check(regs.CNT_REFUSED, self.refused, "CNT_REFUSED")
        return counts

    def scoreboard(self):
        board = Scoreboard(self.model, self.beats, self.statuses)
        errors = board.run()
        self.board = board
        return errors

    async def check_sample_counts(self):
        """SAMPLE_COUNT and SF_COUNT of every carrier once the input has stopped."""
        await self.until(max(self.pending, default=0) + 32)
        for carrier in range(self.cfg.carriers):
            await self.read_check(regs.SAMPLE_COUNT + 4 * carrier,
                                  self.model.sample_count(carrier), f"SAMPLE_COUNT {carrier}")
            await self.read_check(regs.SF_COUNT + 4 * carrier, self.model.sf_count(carrier),
                                  f"SF_COUNT {carrier}")

    async def finish(self, counters=True, defer=False):
        """Drain, compare everything with the model and fail on any mismatch.

        With defer the mismatches are kept for raise_deferred(), so that a test can record
        its measurements first.
        """
        await self.drain()
        errors = self.scoreboard()
        self.log.info("scoreboard: %d statuses %s, %d beats, %d samples, %d mismatches",
                      len(self.statuses), self.board.results(), len(self.beats),
                      sum(len(cycles) for cycles in self.model.sample_cycles), len(errors))
        if counters:
            await self.check_counters()
            await self.check_sample_counts()
        self.deferred = errors
        if not defer:
            self.fail_on(errors)
        return self.board

    def raise_deferred(self):
        self.fail_on(self.deferred)

    def record(self, name, values):
        """Print a measurement and keep it in the build folder, one file a figure."""
        folder = Path(os.getcwd()) / "measurements"
        folder.mkdir(exist_ok=True)
        (folder / f"{name}.json").write_text(json.dumps(values, indent=2, sort_keys=True))
        self.log.info("MEASUREMENT %s: %s", name, json.dumps(values, sort_keys=True))
        print(f"MEASUREMENT {name}: {json.dumps(values, sort_keys=True)}")


# SCOREBOARD

class Scoreboard:
    """Every beat and status of a run against the model's outcomes.

    Beats of one carrier are cut into bursts at TLAST and matched to the carrier's entries
    by tag, in push order. Statuses of one carrier must come in push order. Statuses of
    bursts with beats must come in the order of their TLAST beats.
    """

    def __init__(self, model, beats, statuses):
        self.model = model
        self.beats = beats
        self.statuses = statuses
        self.matched = {}  # id(entry) -> (status index, words, bursts beats, tlast cycle)

    def observed_bursts(self, errors):
        bursts = defaultdict(list)  # carrier -> [[(cycle, beat)], ...]
        open_burst = {}
        order = []  # (carrier, burst index) in TLAST order
        for cycle, beat in self.beats:
            carrier = beat.tid
            current = open_burst.get(carrier)
            if current is None:
                current = []
                open_burst[carrier] = current
                bursts[carrier].append(current)
                if not beat.user & tm.SOB:
                    errors.append(f"cycle {cycle}: carrier {carrier} burst starts without "
                                  f"TUSER[8]: {beat}")
            elif beat.user & tm.SOB:
                errors.append(f"cycle {cycle}: carrier {carrier} TUSER[8] inside a burst "
                              f"(no TLAST before it)")
            current.append((cycle, beat))
            if beat.last:
                order.append((carrier, len(bursts[carrier]) - 1))
                open_burst[carrier] = None
        for carrier, current in open_burst.items():
            if current:
                errors.append(f"carrier {carrier}: burst of {len(current)} beats without TLAST")
        return bursts, order

    def run(self):
        errors = []
        entries = self.model.evaluate()
        bursts, tlast_order = self.observed_bursts(errors)
        statuses_by_carrier = defaultdict(list)
        for index, (cycle, words) in enumerate(self.statuses):
            statuses_by_carrier[(words[0] >> 8) & 0xF].append((index, cycle, words))

        burst_owner = {}  # (carrier, burst index) -> status index
        carriers = sorted({entry.carrier for entry in entries if entry.accepted}
                          | set(statuses_by_carrier) | set(bursts))
        for carrier in carriers:
            taken = [entry for entry in entries if entry.accepted and entry.carrier == carrier]
            statuses = statuses_by_carrier.get(carrier, [])
            observed = bursts.get(carrier, [])
            next_burst = 0
            for position, entry in enumerate(taken):
                never = all(o.output == "never" for o in entry.outcomes)
                if position >= len(statuses):
                    if not never:
                        errors.append(f"no status for entry {entry.describe()}; expected "
                                      f"{self.expected_text(entry)}")
                    continue
                index, cycle, words = statuses[position]
                if never:
                    errors.append(f"status {regs.describe_status(words)} for an entry whose "
                                  f"region never completed: {entry.describe()}")
                    continue
                fields = regs.unpack_status(words)
                if fields["tag"] != entry.tag:
                    errors.append(f"carrier {carrier} status {position} has tag {fields['tag']}, "
                                  f"the entry in push order has tag {entry.tag} "
                                  f"({entry.describe()})")
                    continue
                beats = []
                if next_burst < len(observed) and \
                        observed[next_burst][0][1].user & 0xFF == entry.tag and \
                        any(o.output != "none" for o in entry.outcomes):
                    beats = [beat for _, beat in observed[next_burst]]
                    burst_owner[(carrier, next_burst)] = index
                    tlast_cycle = observed[next_burst][-1][0]
                    next_burst += 1
                else:
                    tlast_cycle = None
                problem = self.match(entry, words, beats)
                if problem:
                    errors.append(f"{entry.describe()}: {problem}")
                self.matched[id(entry)] = (index, cycle, words, beats, tlast_cycle)
            for extra in statuses[len(taken):]:
                errors.append(f"status without a taken entry: {regs.describe_status(extra[2])}")
            for leftover in observed[next_burst:]:
                errors.append(f"carrier {carrier}: burst of {len(leftover)} beats with tag "
                              f"{leftover[0][1].user & 0xFF} matches no entry")

        # statuses of bursts with beats come in TLAST order
        with_beats = [burst_owner[key] for key in tlast_order if key in burst_owner]
        status_order = sorted(with_beats)
        if with_beats != status_order:
            first = next(k for k in range(len(with_beats)) if with_beats[k] != status_order[k])
            errors.append(f"statuses of bursts with beats are not in TLAST order: TLAST order "
                          f"gives status indices {with_beats[first:first + 6]}")
        return errors

    def expected_text(self, entry):
        return " or ".join(f"{o.name}/{o.output}" for o in entry.outcomes)

    def match(self, entry, words, beats):
        """None if one of the entry's outcomes explains the status and beats, else the reason."""
        result = (words[0] >> 12) & 0xF
        reasons = []
        for outcome in entry.outcomes:
            if outcome.unspecified:
                reason = check_structure(beats, entry)
            elif outcome.result != result:
                continue
            else:
                reason = check_outcome(outcome, words, beats)
            if reason is None:
                return None
            reasons.append(f"as {outcome.name}/{outcome.output}: {reason}")
        if not reasons:
            return (f"result {regs.RESULT_NAMES.get(result, result)}, expected "
                    f"{self.expected_text(entry)}; status {regs.describe_status(words)}")
        return "; ".join(reasons)

    def latencies(self):
        """(entry, cycles from its last input sample to its TLAST beat) of found bursts."""
        out = []
        for entry in self.model.entries:
            matched = self.matched.get(id(entry))
            if matched is None or matched[4] is None:
                continue
            last_input = entry.times.get("last_input")
            if last_input is not None:
                out.append((entry, matched[4] - last_input))
        return out

    def results(self):
        counts = defaultdict(int)
        for _, words in self.statuses:
            counts[regs.RESULT_NAMES.get((words[0] >> 12) & 0xF, "?")] += 1
        return dict(counts)


def check_structure(beats, entry):
    """Beats of a burst whose values are not specified: tag, TID, TLAST and TKEEP only."""
    for index, beat in enumerate(beats):
        if beat.tid != entry.carrier or beat.user & 0xFF != entry.tag:
            return f"beat {index} has TID {beat.tid} TUSER {beat.user:#x}"
        if beat.last != (index == len(beats) - 1):
            return f"TLAST on beat {index} of {len(beats)}"
        if not beat.last and beat.keep != 0xFF:
            return f"TKEEP {beat.keep:#x} on beat {index} before the last"
    return None


def check_outcome(outcome, words, beats):
    expected = outcome.beats
    if outcome.output == "none":
        if beats:
            return f"{len(beats)} beats where none are expected"
        return compare_words(outcome.words, words)
    if outcome.output == "full":
        status = compare_words(outcome.words, words)
        status = f"; {status}" if status else ""
        if len(beats) != len(expected):
            return (f"{len(beats)} beats, expected {len(expected)}"
                    + first_beat_difference(beats, expected) + status)
        difference = first_beat_difference(beats, expected)
        if difference:
            return difference.strip("; ") + status
        return status.strip("; ") or None
    # an early end: full beats of the burst, then a closing beat, or nothing
    if beats:
        body, closing = beats[:-1], beats[-1]
        if closing != tm.closing_beat(closing.tid, expected[0].user & 0xFF if expected else
                                      closing.user):
            return f"closing beat {closing} is not TLAST with TKEEP and lanes zero"
        if len(body) >= len(expected) or any(beat.keep != 0xFF for beat in body):
            return f"{len(body)} beats before the closing beat do not form a prefix of full beats"
        limit = outcome.checked_values
        for index, beat in enumerate(body):
            want = expected[index]
            if limit is None or 8 * (index + 1) <= limit:
                if beat != want:
                    return f"beat {index} {describe_beat(beat)}, expected {describe_beat(want)}"
            elif (beat.keep, beat.tid, beat.user, beat.last) != (want.keep, want.tid, want.user,
                                                                 want.last):
                return f"beat {index} {describe_beat(beat)}, expected {describe_beat(want)}"
        full_beats = len(body)
    else:
        full_beats = 0
    symbols = tm.delivered_symbols(full_beats, outcome.modulation)
    fields = regs.unpack_status(outcome.words)
    fields.pop("reserved")
    fields["symbols"] = symbols
    return compare_words(regs.pack_status(**fields), words)


def compare_words(expected, observed):
    if tuple(expected) == tuple(observed):
        return None
    return (f"status {regs.describe_status(observed)}, expected "
            f"{regs.describe_status(expected)}")


def describe_beat(beat):
    return (f"(lanes {lanes_of(beat.data)} keep {beat.keep:#04x} tid {beat.tid} "
            f"user {beat.user:#05x} last {int(beat.last)})")


def first_beat_difference(beats, expected):
    for index, (beat, want) in enumerate(zip(beats, expected)):
        if beat != want:
            return f"; beat {index} {describe_beat(beat)}, expected {describe_beat(want)}"
    return ""


# RUNNER

def measurements(build):
    """Figures the tests of a build recorded in its build folder."""
    sys.path.insert(0, str(ROOT / "dv"))
    from common.runner import BUILD_ROOT

    folder = BUILD_ROOT / f"demod_{build}" / "measurements"
    return {path.stem: json.loads(path.read_text()) for path in sorted(folder.glob("*.json"))}


def run(build, test_module, testcase, seed=1):
    """Build the wrapper at one build (once per folder) and run one cocotb test."""
    sys.path.insert(0, str(ROOT / "dv"))
    from common.runner import run as run_sim

    cfg = BUILDS[build]
    return run_sim(f"demod_{build}", "tb_demod", test_module,
                   sources=["dv/demod/top/tb/tb_demod.sv"], flist="rtl/demod/demod.f",
                   parameters={"Carriers": cfg.carriers, "CounterWidth": cfg.counter_width},
                   seed=seed, testcase=testcase, plusargs=[f"+build={build}"])


def results_of(tb, carrier=None):
    """Result codes of the popped statuses, of one carrier or all, in pop order."""
    out = []
    for _, words in tb.statuses:
        fields = regs.unpack_status(words)
        if carrier is None or fields["carrier"] == carrier:
            out.append(fields["result"])
    return out


# SCENES

THRESHOLD = 1152  # 4.5 times the mean noise energy
LOOPS = {"timing_kp": 3, "timing_ki": 13, "phase_kp": 8, "phase_ki": 15, "phase_limit": 96,
         "phase_soft": 4}
ESN0_RANGE = (10.0, 20.0)


def scene_settings(rng, preamble_segments=(2, 4, 6, 8), threshold=THRESHOLD):
    """Settings of a test: the RRC filter, random preambles, the recommended loops."""
    settings = dsp.example_settings(np.random.default_rng(rng.getrandbits(32)),
                                    preamble_segments=preamble_segments)
    shift = dsp.recommended_mf_shift(settings.mf_coef, 0.0)
    return settings.copy(mf_shift=shift, threshold=threshold, carrier_enable=0, **LOOPS)


class Scene:
    """Input samples and plan entries of a test, built with the channel model.

    Each carrier has a sample period in cycles (8 or more), a phase, a noise level and a list
    of bursts. build() makes each carrier's samples from count 0 after reset and schedules
    them on the input from a given cycle.
    """

    def __init__(self, tb, settings, periods, rng=None, noise_db=None):
        self.tb = tb
        self.settings = settings
        self.rng = rng or tb.rng
        self.np_rng = np.random.default_rng(self.rng.getrandbits(32))
        self.periods = dict(periods)
        self.phases = {carrier: 0.0 for carrier in self.periods}
        # with Es/N0 of 10 to 20 dB the bursts then span the 24 dB power range
        self.noise_db = {carrier: (noise_db if noise_db is not None
                                   else self.rng.uniform(-31.0, -17.0))
                         for carrier in self.periods}
        self.plans = {carrier: [] for carrier in self.periods}
        self.markers = {carrier: [] for carrier in self.periods}
        self.overrides = {}  # carrier -> {sample index: (i, q)} replaced after the channel
        self.tags = defaultdict(int)
        self.samples = {}
        self.cycles = {}

    def segments(self, preamble):
        return int(self.settings.preamble_segments[preamble])

    def next_tag(self, carrier):
        tag = self.tags[carrier] & 0xFF
        self.tags[carrier] += 1
        return tag

    def add(self, carrier, start, half_window=8, preamble=0, modulation=0, data_symbols=64,
            llr_scale=16, send=True, timing=None, freq=None, phase=None, ppm=None,
            power_db=None, esn0_db=None, lead=None, deadline=16, tag=None, push_at=None):
        """A plan entry at start (input count), with its burst unless send is False.

        The entry is pushed once its carrier's count reaches push_at, or lead samples before
        its region, or as early as its queue allows, and at the latest deadline samples
        before its region opens.
        """
        segments = self.segments(preamble)
        plan = Plan(carrier=carrier, start=start, half_window=half_window, preamble=preamble,
                    modulation=modulation, data_symbols=data_symbols, llr_scale=llr_scale,
                    tag=self.next_tag(carrier) if tag is None else tag, segments=segments)
        region_start = plan.region[0]
        if push_at is None:
            push_at = 0 if lead is None else max(0, region_start - lead)
        plan.push_at = push_at
        plan.deadline = None if deadline is None else region_start - deadline
        if send:
            if esn0_db is None:
                esn0_db = self.rng.uniform(*ESN0_RANGE)
            if power_db is None:
                power_db = self.noise_db[carrier] + esn0_db - 10 * np.log10(2.0)
            limit = 2 * half_window - 1
            plan.burst = dsp.random_burst(
                self.np_rng, start, modulation=modulation, preamble_length=8 * segments,
                data_symbols=data_symbols,
                timing=(self.rng.uniform(-limit, limit) if limit > 0 else
                        self.rng.uniform(-0.5, 0.5)) if timing is None else timing,
                freq=freq, phase=phase, ppm=ppm, power_db=power_db,
                preamble=self.settings.preamble(preamble))
        self.plans[carrier].append(plan)
        return plan

    def burst_end(self, plan):
        """Input count just past the burst, its pulse tail and its window."""
        return plan.start + 2 * (plan.preamble_symbols + plan.data_symbols) + \
            2 * plan.half_window + 16

    def next_start(self, plan, guard_symbols=8, half_window=8):
        """Earliest start after a plan entry that keeps both bursts and both regions apart.

        The next region starts at least 24 samples after the previous one ends, so the next
        entry is the head well before its region opens.
        """
        apart = self.burst_end(plan) + 2 * guard_symbols + 2 * half_window + 16
        regions = plan.region[1] + 24 + 2 * half_window + 4 - dsp.MF_DELAY
        return max(apart, regions)

    def marker(self, carrier, index):
        self.markers[carrier].append(index)

    def length(self, carrier, tail=256):
        plans = self.plans[carrier]
        last = max((self.burst_end(plan) for plan in plans), default=0)
        return max(last + tail, max(self.markers[carrier], default=0) + 8)

    def build(self, first_cycle, lengths=None, gap=RATE_GAP):
        """Samples and their cycles for every carrier; schedules them on the testbench."""
        streams = {}
        for carrier, period in self.periods.items():
            count = (lengths or {}).get(carrier) or self.length(carrier)
            bursts = [plan.burst for plan in self.plans[carrier] if plan.burst is not None]
            samples = dsp.channel_samples(count, bursts, self.np_rng,
                                          noise_db=self.noise_db[carrier])
            for index, value in self.overrides.get(carrier, {}).items():
                samples[index] = value
            self.samples[carrier] = samples
            streams[carrier] = (period, self.phases[carrier], count)
        self.cycles = merge_schedule(streams, first_cycle, gap)
        for carrier in self.periods:
            self.tb.drive(self.cycles[carrier], carrier, self.samples[carrier],
                          self.markers[carrier])
        for plans in self.plans.values():
            self.tb.add_plans(plans)
        return self.cycles

    def end_cycle(self):
        return max(int(cycles[-1]) for cycles in self.cycles.values() if len(cycles))

    def noise_floor(self, carrier, count=2048):
        """The floor a carrier settles to on its own noise, for NOISE_FLOOR."""
        noise = dsp.noise_only(count, self.noise_db[carrier],
                               np.random.default_rng(self.rng.getrandbits(32)))
        filtered = dsp.matched_filter(noise, self.settings.mf_coef, self.settings.mf_shift)
        return int(noise_floor_run(filtered[64:], np.ones(count - 64, dtype=bool),
                                   self.settings.noise_shift,
                                   floor=256 * int((filtered[64:] ** 2).sum(axis=1).mean())))

    async def setup(self, enable=None, hold_floors=True):
        floors = ({carrier: self.noise_floor(carrier) for carrier in self.periods
                   if carrier < self.tb.cfg.carriers} if hold_floors else None)
        await self.tb.configure(self.settings, enable=enable, noise_floors=floors)


def random_rates(rng, carriers, aggregate=1.0):
    """Periods in cycles of a random mix of carrier rates within both limits."""
    weights = [rng.uniform(0.3, 1.0) for _ in range(carriers)]
    total = sum(weights)
    periods = {}
    for carrier, weight in enumerate(weights):
        rate = min(1.0 / RATE_GAP, aggregate * weight / total)
        periods[carrier] = max(float(RATE_GAP), 1.0 / rate)
    return periods


# CYCLE-EXACT STIMULUS

async def access_at(tb, cycle, write, addr, data=0, strb=0xF):
    """An APB access whose access phase is sampled at the edge of the given cycle.

    The setup phase is driven at the falling edge before edge cycle - 1, so the call must come
    before that edge. Writes are reported to the model, except a push, whose outcome the test
    decides. Returns the monitor's record of the transfer.
    """
    dut = tb.dut
    own = tb.__dict__.setdefault("exact_accesses", set())
    async with tb.apb.lock:
        # The master clears the bus at the edge after its last access, so one edge passes
        # before the bus is driven here, unless the last access was one of these.
        transfers = tb.apb.transfers
        at_fall = int(get_sim_time("ps")) - cycles_now() * PERIOD_PS == PERIOD_PS // 2
        if not (at_fall and cycles_now() == cycle - 2 and transfers
                and transfers[-1].cycle in own):
            if not transfers or transfers[-1].cycle not in own:
                await RisingEdge(dut.clk_i)
            while cycles_now() < cycle - 2:
                await RisingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
        assert cycles_now() == cycle - 2, f"access for cycle {cycle} set up too late"
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = data
        dut.apb_pstrb.value = strb
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.apb_penable.value = 1
        count = len(tb.apb.transfers)
        await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        release_bus(dut)
        record = tb.apb.transfers[count]
        own.add(record.cycle)
    assert record.cycle == cycle, f"access completed at cycle {record.cycle}, not {cycle}"
    if write and (addr & 0xFFC) != regs.PLAN_PUSH:
        tb.model.write(cycle, addr, data, strb)
    return record


def release_bus(dut):
    """The idle bus as the master leaves it, which drives PWRITE only for its writes."""
    for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata", "apb_pstrb"):
        getattr(dut, name).value = 0


def model_push(tb, cycle, completed=()):
    """Report a taken push to the model, with entries the test saw complete at the ports.

    The model counts only entries that end at the head as surely done, so a place freed by a
    TLAST beat that the test timed itself is passed in completed.
    """
    model = tb.model
    original = model.surely_done
    known = {id(entry) for entry in completed}
    model.surely_done = lambda at: original(at) | known
    try:
        taken = model.push(cycle)
    finally:
        del model.surely_done
    assert taken, f"model refuses the push at cycle {cycle}"
    return taken


class ReadyControl:
    """Output TREADY from a set of cycles, so that a test takes each beat at a chosen edge."""

    def __init__(self, tb):
        self.tb = tb
        self.cycles = set()
        self.always = False
        self.first = cycles_now() + 1
        tb.pause = self._pattern()

    def _pattern(self):
        while True:
            edge = cycles_now() + 1
            yield not (self.always or edge in self.cycles)

    def take_at(self, cycle):
        self.cycles.add(cycle)

    def head(self):
        """The beat offered at the output now, or None."""
        dut = self.tb.dut
        if not int(dut.m_axis_tvalid.value):
            return None
        return tm.Beat(int(dut.m_axis_tdata.value), int(dut.m_axis_tkeep.value),
                       int(dut.m_axis_tid.value), int(dut.m_axis_tuser.value),
                       bool(int(dut.m_axis_tlast.value)))

    async def take_until(self, wanted, limit=50_000):
        """Take beats one at a time until the offered beat satisfies wanted; returns it."""
        tb = self.tb
        for _ in range(limit):
            await tb.cycles(1)
            await FallingEdge(tb.dut.clk_i)
            beat = self.head()
            if beat is not None and wanted(beat):
                return beat
            if beat is not None:
                # the edge after this one already has its TREADY
                self.take_at(cycles_now() + 2)
                await tb.cycles(1)
        raise AssertionError(f"no wanted beat offered within {limit} cycles")

    def release(self):
        """TREADY high again; the model learns of the stall."""
        self.always = True
        self.tb.pause = None
        self.tb.model.stall(self.first, cycles_now())
