import json
import os
import random
import sys
from collections import defaultdict, deque
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.handle import ArrayObject
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.apb import Apb4Bus, ApbMaster

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent / "model"))

from gr_ldpc_model import channel, codes, decoder, regs, transaction  # noqa: E402
from gr_ldpc_model.encoder import Encoder  # noqa: E402

PERIOD_PS = 15625  # 64 MHz
CLOCK_HZ = 64e6
LANES = 96
APP_BITS = 10
SOF = 1 << 8  # start of frame in TUSER
SOFT_LANES = 8

STATUS_FLAGS = ("parity_ok", "early_stop", "config_error", "input_short", "input_long",
                "aborted", "input_missing")


def cycles_now():
    return int(get_sim_time("ps")) // PERIOD_PS


def describe_status(word):
    fields = transaction.status_fields(word)
    flags = [name for name in STATUS_FLAGS if fields[name]]
    return (f"{word:#010x} (tag {fields['tag']}, seq {fields['seq']}, iterations "
            f"{fields['iterations']}" + (", " + ", ".join(flags) if flags else "") + ")")


def describe_code(code):
    if code is None:
        return "no code"
    return (f"Z {code.z}, nb {code.nb}, mb {code.mb}, p {code.p}, {len(code.entries)} entries, "
            f"K {code.k}")


def state_fields(word):
    return {"queue": regs.get(regs.STATE_CTX_LEVEL, word),
            "status": regs.get(regs.STATE_STATUS_LEVEL, word),
            "loading": regs.get(regs.STATE_LOADING, word),
            "decoding": regs.get(regs.STATE_DECODING, word),
            "output": regs.get(regs.STATE_OUTPUT_BUSY, word)}


def code_state_fields(word):
    return {"state": regs.get(regs.CODE_STATE_STATE, word),
            "rule": regs.get(regs.CODE_STATE_RULE, word),
            "entries": regs.get(regs.CODE_STATE_ENTRIES, word),
            "jobs": regs.get(regs.CODE_STATE_JOBS, word)}


def pack_values(values):
    """Z signed a-posteriori values as one integer, value t in bits 10t+9:10t."""
    word = 0
    for t, value in enumerate(np.asarray(values, dtype=np.int64)):
        word |= (int(value) & 0x3FF) << (APP_BITS * t)
    return word


def unpack_values(word, count):
    values = []
    for t in range(count):
        value = (word >> (APP_BITS * t)) & 0x3FF
        values.append(value - 0x400 if value & 0x200 else value)
    return values


# STIMULUS

def saturated_soft(bits):
    return np.where(bits.astype(bool), 127, -128).astype(np.int64)


def frame_beats(values, tag, rng=None, start=True):
    """(tdata, tuser, tlast) beats of a frame; unused lanes of the last beat carry noise."""
    words = transaction.frame_beats(values)
    used = len(values) % SOFT_LANES
    if rng is not None and used:
        noise = rng.getrandbits(8 * (SOFT_LANES - used))
        words[-1] |= noise << (8 * used)
    beats = []
    for index, word in enumerate(words):
        user = tag | (SOF if start and index == 0 else 0)
        beats.append((word, user, index == len(words) - 1))
    return beats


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
        bus = Apb4Bus(dut, None,
                      signals={"psel": "psel_i", "pwrite": "pwrite_i", "paddr": "paddr_i",
                               "pwdata": "pwdata_i", "pready": "pready_o",
                               "prdata": "prdata_o"},
                      optional_signals={"penable": "penable_i", "pstrb": "pstrb_i",
                                        "pprot": "pprot_i"})
        # PSLVERR is left out of the master's bus: the monitor reads it for every transfer,
        # so each access is checked against its own expectation.
        self.master = ApbMaster(bus, dut.clk_i, timeout_max=-1, seednum=seed)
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
            if not int(dut.psel_i.value):
                await RisingEdge(dut.psel_i)
            await RisingEdge(dut.clk_i)
            if not (int(dut.psel_i.value) and int(dut.penable_i.value)):
                waits = 0
                continue
            if not int(dut.pready_o.value):
                waits += 1
                continue
            record = Transfer(cycle=cycles_now(), write=bool(int(dut.pwrite_i.value)),
                              addr=int(dut.paddr_i.value), wdata=int(dut.pwdata_i.value),
                              strb=int(dut.pstrb_i.value), rdata=int(dut.prdata_o.value),
                              slverr=bool(int(dut.pslverr_o.value)), waits=waits)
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
        check_record(record, expect_error)
        return record

    async def access_exact(self, write, addr, data=0, strb=0xF, setup_cycle=None,
                           immediate=False):
        """An access driven by hand, its setup phase sampled at edge setup_cycle, or at the
        next edge when immediate. Returns the record; the caller checks PSLVERR."""
        dut = self.dut
        async with self.lock:
            # The master clears the bus at the edge after its last access.
            if not immediate:
                await RisingEdge(dut.clk_i)
            if setup_cycle is not None:
                assert cycles_now() < setup_cycle, f"setup for edge {setup_cycle} too late"
                while cycles_now() < setup_cycle - 1:
                    await RisingEdge(dut.clk_i)
            # Back to back with an access of its own, the bus is driven at the same falling edge.
            if int(get_sim_time("ps")) % PERIOD_PS != PERIOD_PS // 2:
                await FallingEdge(dut.clk_i)
            dut.psel_i.value = 1
            dut.penable_i.value = 0
            dut.pwrite_i.value = int(write)
            dut.paddr_i.value = addr
            dut.pwdata_i.value = data if write else 0
            dut.pstrb_i.value = strb if write else 0
            count = len(self.transfers)
            await RisingEdge(dut.clk_i)
            await FallingEdge(dut.clk_i)
            dut.penable_i.value = 1
            while True:
                await FallingEdge(dut.clk_i)
                if len(self.transfers) > count:
                    break
            for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i"):
                getattr(dut, name).value = 0
            return self.transfers[count]


def check_record(record, expect_error):
    kind = "write" if record.write else "read"
    if expect_error is None:
        return
    assert record.slverr == expect_error, (
        f"APB {kind} of {record.addr:#05x} at cycle {record.cycle}: PSLVERR "
        f"{int(record.slverr)}, expected {int(expect_error)}")
    if record.slverr and not record.write:
        assert record.rdata == 0, f"failed read of {record.addr:#05x} returned {record.rdata:#x}"


# STREAMS

class LlrSource:
    """Soft input driver: beats in order, random valid gaps, every taken beat recorded."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.queue = deque()
        self.gap = 0.0
        self.taken = []  # (cycle, tdata, tuser, tlast)
        self.wake = Event()
        self.idle = Event()
        self.presented = False
        dut.s_axis_llr_tvalid_i.value = 0
        dut.s_axis_llr_tdata_i.value = 0
        dut.s_axis_llr_tuser_i.value = 0
        dut.s_axis_llr_tlast_i.value = 0
        cocotb.start_soon(self._run())

    def send(self, beats):
        self.queue.extend(beats)
        self.idle.clear()
        self.wake.set()

    async def wait_idle(self):
        while self.queue:
            self.idle.clear()
            await self.idle.wait()

    async def _run(self):
        dut = self.dut
        clock = dut.clk_i
        valid, ready = dut.s_axis_llr_tvalid_i, dut.s_axis_llr_tready_o
        data, user, last = dut.s_axis_llr_tdata_i, dut.s_axis_llr_tuser_i, dut.s_axis_llr_tlast_i
        while True:
            await RisingEdge(clock)
            if self.presented and int(ready.value):
                beat = self.queue.popleft()
                self.taken.append((cycles_now(), *beat))
                self.presented = False
            if not self.presented and self.queue and self.rng.random() >= self.gap:
                tdata, tuser, tlast = self.queue[0]
                data.value = tdata
                user.value = tuser
                last.value = int(tlast)
                valid.value = 1
                self.presented = True
            elif not self.presented:
                valid.value = 0
                if not self.queue:
                    self.idle.set()
                    self.wake.clear()
                    await self.wake.wait()


@dataclass
class OutBeat:
    cycle: int
    data: int
    keep: int
    user: int
    last: bool


class DecSink:
    """Decoded-bit monitor with random TREADY; beats grouped into jobs by TLAST."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.busy = 0.0
        self.hold = False  # TREADY low until released
        self.frames = []
        self.current = []
        self.protocol = []
        self.in_reset = False
        self.ready = 1
        dut.m_axis_dec_tready_i.value = 1
        cocotb.start_soon(self._run())

    def restart(self):
        self.current = []

    def set_hold(self, hold):
        """TREADY low from the next edge on until released."""
        self.hold = hold
        self.ready = 0 if hold else 1
        self.dut.m_axis_dec_tready_i.value = self.ready

    async def _run(self):
        dut = self.dut
        clock = dut.clk_i
        valid, ready = dut.m_axis_dec_tvalid_o, dut.m_axis_dec_tready_i
        data, keep, user, last = (dut.m_axis_dec_tdata_o, dut.m_axis_dec_tkeep_o,
                                  dut.m_axis_dec_tuser_o, dut.m_axis_dec_tlast_o)
        waiting = None
        while True:
            if waiting is None and not int(valid.value):
                await RisingEdge(valid)
            await RisingEdge(clock)
            now = cycles_now()
            if int(valid.value):
                beat = (int(data.value), int(keep.value), int(user.value), bool(int(last.value)))
                if self.in_reset:
                    self.protocol.append(f"cycle {now}: output beat offered in reset")
                if waiting is not None and waiting != beat:
                    self.protocol.append(f"cycle {now}: output beat changed while waiting")
                if self.ready:
                    self.current.append(OutBeat(now, *beat))
                    waiting = None
                    if beat[3]:
                        self.frames.append(self.current)
                        self.current = []
                else:
                    waiting = beat
            elif waiting is not None:
                if not self.in_reset:
                    self.protocol.append(f"cycle {now}: output TVALID dropped before the beat "
                                         f"was taken")
                waiting = None
            ready_next = 0 if self.hold else int(self.rng.random() >= self.busy)
            if ready_next != self.ready:
                ready.value = ready_next
                self.ready = ready_next


class WritebackMonitor:
    """Every a-posteriori write-back of the core, in order."""

    def __init__(self, dut):
        self.dut = dut
        core = dut.u_core
        self.valid = core.obs_wb_valid
        self.tag = core.obs_wb_tag
        self.iteration = core.obs_wb_iteration
        self.layer = core.obs_wb_layer
        self.column = core.obs_wb_column
        self.value = core.obs_wb_value
        self.unpacked = isinstance(self.value, ArrayObject)
        self.events = []  # (cycle, tag, iteration, layer, column, packed values)
        self.counts = defaultdict(int)  # write-backs a tag
        cocotb.start_soon(self._run())

    def clear(self):
        self.events = []
        self.counts = defaultdict(int)

    def read_values(self):
        if not self.unpacked:
            return int(self.value.value)
        word = 0
        for t in range(LANES):
            word |= (int(self.value[t].value) & 0x3FF) << (APP_BITS * t)
        return word

    async def _run(self):
        clock = self.dut.clk_i
        while True:
            if not int(self.valid.value):
                await RisingEdge(self.valid)
            await RisingEdge(clock)
            if not int(self.valid.value):
                continue
            tag = int(self.tag.value)
            self.events.append((cycles_now(), tag, int(self.iteration.value),
                                int(self.layer.value), int(self.column.value),
                                self.read_values()))
            self.counts[tag] += 1


# JOBS

@dataclass
class Job:
    code: object
    slot: int
    tag: int
    iterations: int = 8
    early_stop: bool = False
    scale: int = 12
    offset: int = 0
    soft: np.ndarray = None  # values sent, F of them for a whole frame
    seq: int = None
    result: object = None
    status: int = None
    beats: list = field(default_factory=list)
    trace: list = field(default_factory=list)  # (iteration, layer, column, packed values)
    partial: bool = False  # write-backs may end early (dropped by an abort)
    note: str = ""

    def text(self):
        return (f"job tag {self.tag} seq {self.seq} (slot {self.slot}, {describe_code(self.code)}, "
                f"iterations {self.iterations}, scale {self.scale}, offset {self.offset}, "
                f"early stop {int(self.early_stop)}{', ' + self.note if self.note else ''})")


# TESTBENCH

class LdpcTb:
    """Clock, reset, APB, input driver, output monitor, write-back monitor and scoreboard."""

    QUIET_OUTPUTS = ("pready_o", "s_axis_llr_tready_o", "m_axis_dec_tvalid_o", "irq_o")
    POLL_INTERVAL = 40

    def __init__(self, dut, seed, watchdog_cycles):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.log = dut._log

        # Reset falls just after time zero, so that it has an edge even when the simulator's
        # random initial value of rst_ni is already low.
        dut.rst_ni.value = 1
        cocotb.start_soon(self._reset_at_start())
        dut.m_axis_dec_tready_i.value = 1
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, period_high=PERIOD_PS // 2,
                                unit="ps").start())
        self.apb = ApbPort(dut, seed)
        self.source = LlrSource(dut, random.Random(seed + 1))
        self.sink = DecSink(dut, random.Random(seed + 2))
        self.wb = WritebackMonitor(dut)

        self.slots = {slot: codes.Slot(LANES) for slot in range(regs.CODE_SLOT_COUNT)}
        self.slot_codes = {}
        self.selected = 0
        self.encoders = {}
        self.jobs = []
        self.statuses = []
        self.tags_given = set()
        self.seq = 0
        self.refused = 0
        self.discarded = 0
        self.posted = 0  # statuses popped since the counters were cleared
        self.posted_early = 0
        self.polling = False
        self.poller = None
        self.pop_lock = Lock()
        self.status_event = Event()
        self.reset_end = None
        cocotb.start_soon(self._watchdog(watchdog_cycles))

    async def _reset_at_start(self):
        await Timer(1, "ps")
        self.dut.rst_ni.value = 0

    async def _watchdog(self, cycles):
        await Timer(cycles * PERIOD_PS, "ps")
        raise AssertionError(f"watchdog: test not finished after {cycles} cycles "
                             f"(seed {self.seed}); {self.progress()}")

    def progress(self):
        return (f"{len(self.statuses)} of {len(self.jobs)} statuses, {len(self.sink.frames)} "
                f"output frames, {len(self.wb.events)} write-backs, "
                f"{len(self.source.queue)} input beats queued")

    async def cycles(self, count):
        """Wait count rising edges (at least one)."""
        if count > 1:
            await Timer((count - 1) * PERIOD_PS + PERIOD_PS // 2, "ps")
        await RisingEdge(self.dut.clk_i)

    # reset

    def check_quiet(self, when):
        high = [name for name in self.QUIET_OUTPUTS if int(getattr(self.dut, name).value)]
        assert not high, f"{', '.join(high)} high {when}"

    async def reset(self, cycles=4, during=None, on_release=None):
        """Reset with the outputs checked low until the block leaves reset.

        during is started while rst_ni is low; on_release is started at the falling edge
        after the first rising edge after the release, so that an access it drives has its
        access phase in the first cycle after reset. Jobs, statuses and slots start over.
        """
        await self.stop_polling()
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.apb.in_reset = True
        self.sink.in_reset = True
        tasks = []
        if during is not None:
            tasks.append(cocotb.start_soon(during()))
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            self.check_quiet("in reset")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

        # The block leaves reset on the second rising edge after rst_ni rises.
        await RisingEdge(dut.clk_i)
        self.check_quiet("at the first edge after the release")
        if on_release is not None:
            tasks.append(cocotb.start_soon(on_release()))
        await RisingEdge(dut.clk_i)
        self.check_quiet("at the second edge after the release")
        self.reset_end = cycles_now()
        self.apb.reset_end = self.reset_end
        self.apb.in_reset = False
        self.sink.in_reset = False
        self.sink.restart()
        self.forget(force=True)
        self.seq = 0
        self.refused = 0
        self.discarded = 0
        self.posted = 0
        self.posted_early = 0
        self.slots = {slot: codes.Slot(LANES) for slot in range(regs.CODE_SLOT_COUNT)}
        self.slot_codes = {}
        self.selected = 0
        for task in tasks:
            await task

    async def start(self, poll=True):
        """Reset with a read of ID in the first cycle after it, then start polling."""
        async def read_id():
            record = await self.apb.access_exact(False, regs.ID, immediate=True)
            assert record.cycle == self.reset_end + 1, (
                f"first access after reset completed at edge {record.cycle}, expected "
                f"{self.reset_end + 1}")
            assert record.rdata == regs.ID_VALUE and not record.slverr, (
                f"ID read in the first cycle after reset: {record.rdata:#x}, PSLVERR "
                f"{int(record.slverr)}")
        await self.reset(on_release=read_id)
        if poll:
            self.start_polling()

    # registers

    async def write(self, addr, data, strb=0xF, expect_error=False):
        return await self.apb.access(True, addr, data, strb, expect_error)

    async def read(self, addr, expect_error=False):
        return (await self.apb.access(False, addr, expect_error=expect_error)).rdata

    async def read_check(self, addr, expected, what=None):
        value = await self.read(addr)
        assert value == expected, f"{what or hex(addr)} reads {value:#x}, expected {expected:#x}"
        return value

    async def state(self):
        return state_fields(await self.read(regs.STATE))

    async def wait_state(self, predicate, limit=20_000, what="state"):
        start = cycles_now()
        while True:
            fields = await self.state()
            if predicate(fields):
                return fields
            assert cycles_now() - start <= limit, f"{what} not reached in {limit} cycles: {fields}"
            await self.cycles(4)

    async def abort(self):
        await self.write(regs.CTRL, 1)

    async def wait_writebacks(self, tag, count, limit=50_000):
        """Return at the edge where the count-th write-back of a tag has been recorded."""
        start = cycles_now()
        while self.wb.counts[tag] < count:
            await RisingEdge(self.dut.clk_i)
            assert cycles_now() - start <= limit, (
                f"write-back {count} of tag {tag} not seen after {limit} cycles")
        return cycles_now()

    # code table

    async def code_write(self, register, data, in_use=False):
        """One code-table write, mirrored on the model's slot unless it is refused."""
        slot = self.selected
        await self.write(register, data, expect_error=in_use)
        if in_use:
            return
        model = self.slots[slot]
        if register == regs.CODE_DESC:
            model.describe(regs.get(regs.CODE_DESC_Z, data), regs.get(regs.CODE_DESC_NB, data),
                           regs.get(regs.CODE_DESC_MB, data), regs.get(regs.CODE_DESC_P, data))
        elif register == regs.CODE_ENTRY:
            model.append(regs.get(regs.CODE_ENTRY_COLUMN, data),
                         regs.get(regs.CODE_ENTRY_SHIFT, data),
                         regs.get(regs.CODE_ENTRY_LAST, data))
        elif register == regs.CODE_COMMIT:
            model.commit()
        self.slot_codes.pop(slot, None)

    async def select(self, slot):
        await self.write(regs.CODE_SEL, slot)
        self.selected = slot

    async def check_slot(self, slot=None, jobs=None, what=""):
        """CODE_STATE of the selected slot against the model's slot."""
        slot = self.selected if slot is None else slot
        model = self.slots[slot]
        fields = code_state_fields(await self.read(regs.CODE_STATE))
        expected = {"state": model.state, "rule": model.rule, "entries": model.stored}
        if jobs is not None:
            expected["jobs"] = jobs
        got = {key: fields[key] for key in expected}
        assert got == expected, f"slot {slot} {what}: CODE_STATE {fields}, expected {expected}"
        return fields

    async def load_raw(self, slot, descriptor, entries, commit=True, describe=True):
        """Select, describe, append and commit, the outcome checked against the model."""
        await self.select(slot)
        if describe:
            await self.code_write(regs.CODE_DESC, regs.code_desc(*descriptor))
        for column, shift, last in entries:
            await self.code_write(regs.CODE_ENTRY, regs.code_entry(column, shift, last))
        if commit:
            await self.code_write(regs.CODE_COMMIT, 0)
        return await self.check_slot(slot, what="after the load")

    async def load_code(self, slot, code):
        """Load a legal code and remember it as the slot's code."""
        fields = await self.load_raw(slot, code.descriptor(), code.entries)
        assert fields["state"] == codes.VALID, f"slot {slot} not VALID: {fields}"
        self.slot_codes[slot] = code
        return code

    def encoder(self, code):
        key = id(code)
        if key not in self.encoders:
            self.encoders[key] = (code, Encoder(code))
        return self.encoders[key][1]

    # jobs

    def new_tag(self):
        """A tag that no job of this section has been given, so that write-backs sort by tag."""
        if len(self.tags_given) > 200:
            self.tags_given = {job.tag for job in self.jobs[len(self.statuses):]}
        while True:
            tag = self.rng.randrange(256)
            if tag not in self.tags_given:
                self.tags_given.add(tag)
                return tag

    def legal(self, job):
        return (job.slot in self.slot_codes and 1 <= job.iterations <= 32
                and 1 <= job.scale <= 16)

    def make_job(self, slot, kind="noisy", ebn0_db=None, tag=None, **fields):
        """A job on a loaded slot with a frame of the kind asked for: "noisy", "clean"
        (saturated codeword), "random", "zero", or an array of the F values sent."""
        code = self.slot_codes.get(slot)
        job = Job(code=code, slot=slot, tag=self.new_tag() if tag is None else tag, **fields)
        if code is None or kind is None:
            return job
        if isinstance(kind, np.ndarray):
            job.soft = kind.astype(np.int64)
        elif kind == "random":
            job.soft = self.np_rng.integers(-128, 128, code.sent)
        elif kind == "zero":
            job.soft = np.zeros(code.sent, dtype=np.int64)
        else:
            word = self.encoder(code).random_codeword(self.np_rng)
            if kind == "clean":
                job.soft = saturated_soft(word[code.p * code.z:])
            else:
                ebn0 = ebn0_db if ebn0_db is not None else self.rng.uniform(1.0, 4.0)
                job.soft = channel.noisy_frame(self.np_rng, code, word,
                                               ebn0_db=ebn0)[0].astype(np.int64)
        return job

    async def push(self, job, refused=False):
        await self.write(regs.CTX_JOB, regs.ctx_job(job.slot, job.iterations & 0x3F,
                                                    job.early_stop, job.tag))
        await self.write(regs.CTX_MINSUM, regs.ctx_minsum(job.scale & 0x1F, job.offset & 0xF))
        await self.write(regs.CTX_PUSH, 0, expect_error=refused)
        if refused:
            self.refused += 1
            return None
        job.seq = self.seq
        self.seq = (self.seq + 1) & 0xFF
        job.code = self.slot_codes.get(job.slot)
        self.jobs.append(job)
        return job

    def expect(self, job, loaded=None, input_short=False, input_long=False):
        """Model results of a decoded job from the values it loads (its frame by default)."""
        loaded = job.soft if loaded is None else loaded
        result = decoder.decode(job.code, loaded, job.iterations, job.early_stop, job.scale,
                                job.offset, trace=True)
        job.result = result
        job.status = transaction.status_word(job.tag, job.seq, result.iterations,
                                             result.parity_ok, result.early_stop,
                                             input_short=input_short, input_long=input_long)
        job.beats = transaction.pack_bits(result.bits)
        job.trace = [(iteration, layer, column, pack_values(values))
                     for iteration, layer, column, values in result.trace]
        return job

    def expect_status_only(self, job, **flags):
        """A job that sends no output (CONFIG_ERROR, ABORTED, INPUT_MISSING)."""
        job.status = transaction.status_word(job.tag, job.seq, **flags)
        job.beats = []
        if not job.partial:
            job.trace = []
        return job

    def expect_aborted(self, job):
        """A job dropped by an abort; whatever it wrote back is a prefix of its trace."""
        if job.code is not None and job.soft is not None and self.legal(job) and not job.trace:
            self.expect(job)
        job.partial = True
        return self.expect_status_only(job, aborted=True)

    def expect_auto(self, job):
        if self.legal(job):
            return self.expect(job)
        return self.expect_status_only(job, config_error=True)

    def send_frame(self, job, values=None, start=True, tag=None):
        values = job.soft if values is None else values
        self.source.send(frame_beats(values, job.tag if tag is None else tag, self.rng, start))

    async def run_jobs(self, jobs, ahead=4):
        """Push jobs with up to ahead of them unfinished, each frame sent behind its push."""
        for job in jobs:
            while len(self.jobs) - len(self.statuses) >= ahead:
                self.status_event.clear()
                await self.status_event.wait()
            await self.push(job)
            self.expect_auto(job)
            if self.legal(job) and job.soft is not None:
                self.send_frame(job)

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
        level = state_fields(await self.read(regs.STATE))["status"]
        for _ in range(level):
            word = await self.read(regs.STAT_POP)
            self.statuses.append(word)
            self.posted += 1
            self.posted_early += transaction.status_fields(word)["early_stop"]
        if level:
            self.status_event.set()
        return level

    async def wait_statuses(self, count, limit=None):
        start = cycles_now()
        while len(self.statuses) < count:
            self.status_event.clear()
            if not self.polling:
                await self.cycles(16)
                await self.pop_statuses()
            else:
                await self.status_event.wait()
            if limit is not None:
                assert cycles_now() - start <= limit, (
                    f"{len(self.statuses)} of {count} statuses after {limit} cycles")

    async def drain(self, extra=32):
        """Wait for every pushed job's status and output, then let the streams settle."""
        await self.wait_statuses(len(self.jobs))
        await self.cycles(extra)
        await self.pop_statuses()

    def forget(self, force=False):
        """Start a new scoreboard section; every earlier job must have been checked."""
        if not force:
            assert len(self.statuses) == len(self.jobs), "jobs still in flight"
        self.jobs = []
        self.statuses = []
        self.tags_given = set()
        self.sink.frames.clear()
        self.wb.clear()
        self.source.taken.clear()

    # checking

    def check(self, writebacks=True):
        errors = Scoreboard(self).run(writebacks)
        errors += self.sink.protocol
        if errors:
            message = "\n".join(errors[:12])
            more = f"\n... {len(errors) - 12} more" if len(errors) > 12 else ""
            raise AssertionError(f"seed {self.seed}: {len(errors)} mismatches\n{message}{more}")
        violations = self.apb.wait_violations
        assert not violations, f"APB access with wait states: {violations[0]}"

    async def check_counters(self):
        """Counters against the statuses popped and the refusals and discards expected, with
        every status popped."""
        for addr, expected, name in ((regs.CNT_JOBS, self.posted, "CNT_JOBS"),
                                     (regs.CNT_EARLY, self.posted_early, "CNT_EARLY"),
                                     (regs.CNT_REFUSED, self.refused, "CNT_REFUSED"),
                                     (regs.CNT_DISCARDED, self.discarded, "CNT_DISCARDED")):
            await self.read_check(addr, expected, name)

    async def clear_counters(self):
        for addr in (regs.CNT_JOBS, regs.CNT_EARLY, regs.CNT_REFUSED, regs.CNT_DISCARDED):
            await self.write(addr, 0)
        self.refused = 0
        self.discarded = 0
        self.posted = 0
        self.posted_early = 0


class Scoreboard:
    """Statuses, output beats and write-backs against the model, in push order."""

    def __init__(self, tb):
        self.tb = tb
        self.errors = []

    def run(self, writebacks=True):
        tb = self.tb
        self.check_statuses(tb.jobs, tb.statuses)
        self.check_frames([job for job in tb.jobs if job.beats], tb.sink.frames)
        if writebacks:
            self.check_writebacks(tb.jobs, tb.wb.events)
        tb.log.info("checked %d statuses, %d output frames, %d write-backs", len(tb.statuses),
                    len(tb.sink.frames), len(tb.wb.events) if writebacks else 0)
        return self.errors

    def check_statuses(self, jobs, statuses):
        for index, job in enumerate(jobs):
            if index >= len(statuses):
                self.errors.append(f"status missing for {job.text()}")
                return
            if statuses[index] != job.status:
                self.errors.append(f"status {index}: got {describe_status(statuses[index])}, "
                                   f"expected {describe_status(job.status)} for {job.text()}")
        for extra in statuses[len(jobs):]:
            self.errors.append(f"unexpected status {describe_status(extra)}")

    def check_frames(self, jobs, frames):
        for index, job in enumerate(jobs):
            if index >= len(frames):
                self.errors.append(f"no output for {job.text()}")
                return
            frame = frames[index]
            prefix = f"output of {job.text()}"
            if len(frame) != len(job.beats):
                self.errors.append(f"{prefix}: {len(frame)} beats, expected {len(job.beats)}")
                continue
            for number, (beat, (data, keep)) in enumerate(zip(frame, job.beats)):
                last = number == len(frame) - 1
                if (beat.data, beat.keep, beat.user, beat.last) != (data, keep, job.tag, last):
                    wrong = beat.data ^ data
                    first = (wrong & -wrong).bit_length() - 1
                    self.errors.append(
                        f"{prefix}, beat {number} at cycle {beat.cycle}: data {beat.data:#018x} "
                        f"keep {beat.keep:#04x} user {beat.user} last {int(beat.last)}, expected "
                        f"{data:#018x} keep {keep:#04x} user {job.tag} last {int(last)}"
                        + (f", first wrong bit b{64 * number + first}" if first >= 0 else ""))
                    break
        for frame in frames[len(jobs):]:
            self.errors.append(f"unexpected output of {len(frame)} beats, tag {frame[0].user} "
                               f"at cycle {frame[0].cycle}")

    def check_writebacks(self, jobs, events):
        by_tag = defaultdict(list)
        for event in events:
            by_tag[event[1]].append(event)
        used = defaultdict(int)
        for job in jobs:
            if not job.trace:
                continue
            stream = by_tag[job.tag]
            start = used[job.tag]
            seen = stream[start:start + len(job.trace)]
            used[job.tag] = start + len(seen)
            z = job.code.z
            mask = (1 << (APP_BITS * z)) - 1
            for number, (event, want) in enumerate(zip(seen, job.trace)):
                cycle, _, iteration, layer, column, word = event
                if (iteration, layer, column) != want[:3] or (word & mask) != want[3]:
                    rows = [t for t, (a, b) in enumerate(zip(unpack_values(word, z),
                                                             unpack_values(want[3], z))) if a != b]
                    detail = ""
                    if rows:
                        row = rows[0]
                        detail = (f", first wrong row {row}: {unpack_values(word, z)[row]}, "
                                  f"expected {unpack_values(want[3], z)[row]}")
                    self.errors.append(
                        f"write-back {number} of {job.text()} at cycle {cycle}: iteration "
                        f"{iteration} layer {layer} column {column}, expected iteration "
                        f"{want[0]} layer {want[1]} column {want[2]}{detail}")
                    break
            if len(seen) < len(job.trace) and not job.partial:
                self.errors.append(f"{len(seen)} of {len(job.trace)} write-backs seen for "
                                   f"{job.text()}")
        for tag, stream in by_tag.items():
            if len(stream) > used[tag]:
                cycle, _, iteration, layer, column, _ = stream[used[tag]]
                self.errors.append(f"{len(stream) - used[tag]} write-backs of tag {tag} past its "
                                   f"jobs, first at cycle {cycle} (iteration {iteration}, layer "
                                   f"{layer}, column {column})")


# CODES

def corner_codes(rng):
    """Random codes at the edges of the code table's range."""
    picks = [
        dict(z=1, nb=3, mb=1, p=0),
        dict(z=96, nb=32, mb=16, p=3, entries=128),
        dict(z=96, nb=26, mb=2, degree=24),
        dict(z=2, nb=2, mb=1, p=0),
        dict(z=89, nb=20, mb=8, p=1),
        dict(z=45, nb=24, mb=1, p=2, degree=24),
        dict(z=7, nb=17, mb=16, p=0),
        dict(z=61, nb=12, mb=4, p=2),
    ]
    return [codes.random_code(rng, **pick) for pick in picks]


# RUNNER

BUILD_NAME = "ldpc_top"


def run(test_module, testcase=None, seed=1):
    """Build the decoder top once (shared by every test module) and run its cocotb tests."""
    sys.path.insert(0, str(ROOT / "dv"))
    from common.runner import run as run_sim

    return run_sim(BUILD_NAME, "gr_ldpc_dec", test_module, flist="rtl/ldpc/ldpc.f", seed=seed,
                   testcase=testcase)


def measurement_path(name):
    sys.path.insert(0, str(ROOT / "dv"))
    from common.runner import BUILD_ROOT

    return BUILD_ROOT / BUILD_NAME / f"measurement_{name}.json"


def record(name, values):
    """Write a measurement into the build folder, one file a figure."""
    path = Path(os.getcwd()) / f"measurement_{name}.json"
    path.write_text(json.dumps(values, indent=2, sort_keys=True))
