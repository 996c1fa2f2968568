import math
import random
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from common.runner import run
from gr_dmd_model import (MF_DELAY, PSK8, QAM16, QPSK, TrackStart, channel_samples,
                          example_settings, map_bits, matched_filter, mf_gain, random_burst,
                          recommended_mf_shift, track, visit_schedule)
from gr_dmd_model.channel import FULL_SCALE

RTL_SOURCES = [
    "rtl/demod/gr_dmd_pkg.sv",
    "rtl/gr_ram_2p.sv",
    "rtl/gr_fifo.sv",
    "rtl/gr_rr_arb.sv",
    "rtl/demod/gr_dmd_track_weights.sv",
    "rtl/demod/gr_dmd_track_sine.sv",
    "rtl/demod/gr_dmd_track_interp.sv",
    "rtl/demod/gr_dmd_track_nco.sv",
    "rtl/demod/gr_dmd_track_timing.sv",
    "rtl/demod/gr_dmd_track_carrier.sv",
    "rtl/demod/gr_dmd_track_sched.sv",
    "rtl/demod/gr_dmd_track.sv",
]
TB_SOURCES = ["dv/demod/units/tb/tb_track.sv"]

SYM_DATA, SYM_LAST, SYM_END = 0, 1, 2
RES_OVERRUN, RES_RATE_ERROR, RES_ABORTED = 4, 5, 6
RING_WORDS = 256
QUEUE_DEPTH = 10
# cycles from the last word a burst needs to its last symbol, one carrier and 16 carriers
LATENCY_LIMIT = (20, 40)
RECOMMENDED = dict(timing_kp=3, timing_ki=13, phase_kp=8, phase_ki=15)


# STIMULUS


@dataclass
class BurstPlan:
    """One burst of a carrier: its channel, its start values and what the model expects."""

    burst: object
    start: TrackStart
    first_word: int         # word the tracker reads first
    last_word: int          # last word a symbol needs
    symbols: np.ndarray     # data symbols (D, 2) of the model
    reads: list             # ring words in the order the tracker reads them
    carries: list
    backlog: int            # words written beyond first_word before the start is offered
    abort_after: int = None  # cycles after the start is taken
    abort_result: int = RES_ABORTED


@dataclass
class CarrierPlan:
    index: int
    period: int             # cycles between two samples
    base: int               # filtered index of the first sample written
    filtered: np.ndarray
    bursts: list = field(default_factory=list)


def start_values(rng, burst, coefs, mf_shift, errors=True):
    """Start fields near the burst's truth, with acquisition-like errors."""
    centre = burst.start + burst.timing + MF_DELAY + (rng.normal(0, 0.05) if errors else 0.0)
    position = math.floor(centre)
    fraction = min(int((centre - position) * 65536), 65535)
    freq = int(round((burst.freq + (rng.normal(0, 3e-4) if errors else 0.0)) * 65536))
    phase = int(round((burst.phase + (rng.normal(0, 0.02) if errors else 0.0)) * 65536)) & 0xFFFF
    rail = FULL_SCALE * 10 ** (burst.power_db / 20) * mf_gain(coefs, mf_shift) / math.sqrt(2)
    gain = int(round(256 / rail * 4096 * (1 + (rng.normal(0, 0.02) if errors else 0.0))))
    return position, fraction, max(-32768, min(32767, freq)), phase, max(1, min(65535, gain))


def make_carrier(rng, settings, index, period, bursts, base=0, esn0_db=30.0, power_db=None,
                 timings=None, ppms=None, freqs=None, gap=64, backlog=(40, 200), errors=True):
    """A carrier's filtered samples with bursts one after another, and their model results.

    bursts: list of (modulation, preamble index, data symbols).
    """
    coefs = settings.mf_coef
    mf_shift = recommended_mf_shift(coefs)
    power = float(rng.uniform(-24, 0)) if power_db is None else power_db
    channel_bursts = []
    position = 80
    for number, (modulation, preamble, data_symbols) in enumerate(bursts):
        segments = settings.preamble_segments[preamble]
        length = 8 * segments + data_symbols
        burst = random_burst(
            rng, position, modulation=modulation, preamble_length=8 * segments,
            data_symbols=data_symbols, power_db=power,
            preamble=settings.preamble_symbols[preamble][:8 * segments],
            timing=None if timings is None else timings[number],
            ppm=None if ppms is None else ppms[number],
            freq=None if freqs is None else freqs[number])
        channel_bursts.append(burst)
        position += int(2 * length * 1.001) + gap
    total = position + 80
    samples = channel_samples(total, channel_bursts, rng, esn0_db=esn0_db)
    filtered = matched_filter(samples, coefs, mf_shift)

    carrier = CarrierPlan(index=index, period=period, base=base, filtered=filtered)
    for number, (burst, (modulation, preamble, data_symbols)) in enumerate(zip(channel_bursts,
                                                                                 bursts)):
        position, fraction, freq, phase, gain = start_values(rng, burst, coefs, mf_shift, errors)
        start = TrackStart(position=position + base, fraction=fraction, freq=freq & 0xFFFF,
                           phase=phase, gain=gain, preamble=preamble,
                           segments=settings.preamble_segments[preamble],
                           modulation=modulation, llr_scale=int(rng.integers(0, 256)),
                           tag=int(rng.integers(0, 256)), data_symbols=data_symbols,
                           carrier=index)
        trace = {}
        result = track(filtered, start, settings, base=base, trace=trace)
        schedule = visit_schedule(trace["n"], start.position)
        reads = [word for word, _ in schedule if word is not None]
        low, high = backlog
        carrier.bursts.append(BurstPlan(
            burst=burst, start=start, first_word=reads[0], last_word=reads[-1],
            symbols=result.symbols, reads=reads, carries=trace["carry"],
            backlog=int(rng.integers(low, high + 1))))
    return carrier


def quality_check(carrier):
    """The model's symbols decide the transmitted bits at high Es/N0, so the loops lock."""
    for plan in carrier.bursts:
        modulation = plan.burst.modulation
        points = map_bits(plan.burst.bits, modulation)
        distance = np.abs(plan.symbols - points).max()
        assert distance < 90, f"carrier {carrier.index}: model symbols {distance} from their points"


# BENCH


class TrackBench:
    def __init__(self, dut, settings, counter_width, rng):
        self.dut = dut
        self.settings = settings
        self.word_mask = (1 << (counter_width - 1)) - 1
        self.position_mask = (1 << counter_width) - 1
        self.rng = rng
        self.cycle = 0
        self.last = {}

    def drive(self, name, value):
        if self.last.get(name) != value:
            getattr(self.dut, name).value = value
            self.last[name] = value

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_ni.value = 0
        self.last.clear()
        codes = 0
        for preamble, symbols in enumerate(self.settings.preamble_symbols):
            for k, code in enumerate(symbols):
                codes |= (int(code) & 3) << (2 * (64 * preamble + k))
        self.drive("preamble_symbols_i", codes)
        for name in ("timing_kp", "timing_ki", "phase_kp", "phase_ki", "phase_limit",
                     "phase_soft"):
            self.drive(f"{name}_i", int(getattr(self.settings, name)))
        for name in ("start_valid_i", "abort_valid_i", "wr_valid_i", "sym_ready_i"):
            self.drive(name, 0)
        await ClockCycles(dut.clk_i, cycles)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive_start(self, start):
        values = dict(carrier=start.carrier, position=start.position & self.position_mask,
                      fraction=start.fraction, freq=start.freq, phase=start.phase,
                      gain=start.gain, preamble=start.preamble, segments=start.segments,
                      modulation=start.modulation, llr_scale=start.llr_scale, tag=start.tag,
                      data_symbols=start.data_symbols)
        for name, value in values.items():
            self.drive(f"start_{name}_i", value)
        self.drive("start_valid_i", 1)

    async def run(self, carriers, ready_chance=1.0, reset_at=None, limit=400000, pause=None,
                  at_edge=False, hold=None):
        """Feeds the carriers' words, starts their bursts and checks every symbol and read.

        pause: (carrier, cycles) holds sym_ready low for that many cycles once the carrier's
        first burst has started. at_edge: the caller is at a falling edge already, so the
        first inputs go to the next rising edge. hold: (carrier, words) holds sym_ready low
        from the carrier's first start until the ring is that many words ahead of the next
        word the tracker reads. Returns a dictionary of measurements.
        """
        dut = self.dut
        rng = self.rng
        state = {}
        for carrier in carriers:
            state[carrier.index] = dict(
                next_word=carrier.base // 2, due=0, burst=0, started=None, expect=0,
                reads=0, slot={}, last_read=None, last_word_cycle=None, done=False,
                ended=None, after_abort=0, abort_cycle=None)
        words_of = {c.index: c for c in carriers}
        stats = dict(symbols=0, times=[], latency=[], ends=[])
        start_pending = None
        start_taken = False
        sym_taken = None
        read_seen = None
        pause_until = None
        reset_done = False

        while True:
            if at_edge:
                at_edge = False
            else:
                await FallingEdge(dut.clk_i)
            self.cycle += 1
            cycle = self.cycle
            if cycle > limit:
                progress = {index: (entry["burst"], entry["started"], entry["expect"],
                                    entry["reads"], entry["next_word"])
                            for index, entry in state.items()}
                raise AssertionError(f"time-out: bursts did not complete, carriers {progress}")

            # RESET IN MID-BURST

            if reset_at is not None and not reset_done and cycle >= reset_at:
                reset_done = True
                dut.rst_ni.value = 0
                self.last.clear()
                for name in ("start_valid_i", "abort_valid_i", "wr_valid_i", "sym_ready_i"):
                    self.drive(name, 0)
                await ClockCycles(dut.clk_i, 2)
                await FallingEdge(dut.clk_i)
                dut.rst_ni.value = 1
                return dict(stats, reset=True, state=state)

            # RESULTS OF THE LAST EDGE

            if start_taken:
                carrier_index = start_pending.carrier
                entry = state[carrier_index]
                entry["started"] = cycle
                plan = words_of[carrier_index].bursts[entry["burst"]]
                if plan.abort_after is not None:
                    entry["abort_cycle"] = cycle + plan.abort_after
                if pause is not None and pause[0] == carrier_index and pause_until is None:
                    pause_until = cycle + pause[1]
                start_pending = None
                self.drive("start_valid_i", 0)
            if sym_taken is not None:
                self.check_symbol(sym_taken, state, words_of, stats, cycle)
            if read_seen is not None:
                self.check_read(read_seen, state, words_of, cycle)

            if all(entry["done"] for entry in state.values()):
                return stats

            # RING WRITES

            write = None
            due = [(entry["due"], index) for index, entry in state.items()
                   if entry["due"] <= cycle and entry["next_word"] < self.end_word(words_of[index])]
            if due:
                _, index = min(due)
                entry = state[index]
                carrier = words_of[index]
                word = entry["next_word"]
                local = 2 * word - carrier.base
                even, odd = carrier.filtered[local], carrier.filtered[local + 1]
                data = 0
                for shift, value in ((0, even[0]), (12, even[1]), (24, odd[0]), (36, odd[1])):
                    data |= (int(value) & 0xFFF) << shift
                self.drive("wr_valid_i", 1)
                self.drive("wr_carrier_i", index)
                self.drive("wr_word_i", word & self.word_mask)
                self.drive("wr_data_i", data)
                write = (index, word)
                entry["next_word"] = word + 1
                entry["due"] = cycle + 2 * carrier.period
                entry["written_cycle_" + str(word)] = cycle
            else:
                self.drive("wr_valid_i", 0)

            # STARTS

            if start_pending is None:
                for index, entry in state.items():
                    carrier = words_of[index]
                    if entry["done"] or entry["started"] is not None:
                        continue
                    if entry["burst"] >= len(carrier.bursts):
                        continue
                    plan = carrier.bursts[entry["burst"]]
                    if entry["next_word"] > min(plan.first_word + plan.backlog, plan.last_word):
                        start_pending = plan.start
                        self.drive_start(plan.start)
                        break

            # ABORTS

            abort = None
            for index, entry in state.items():
                if entry["abort_cycle"] is not None and entry["abort_cycle"] == cycle:
                    plan = words_of[index].bursts[entry["burst"]]
                    abort = (index, plan.abort_result)
                    break
            if abort is not None:
                self.drive("abort_valid_i", 1)
                self.drive("abort_carrier_i", abort[0])
                self.drive("abort_result_i", abort[1])
            else:
                self.drive("abort_valid_i", 0)

            # BACK-PRESSURE

            held = pause_until is not None and cycle < pause_until
            if hold is not None:
                entry = state[hold[0]]
                if entry["burst"] == 0 and entry["started"] is not None:
                    plan = words_of[hold[0]].bursts[0]
                    ahead = entry["next_word"] - 1 - plan.reads[min(entry["reads"],
                                                                    len(plan.reads) - 1)]
                    if ahead >= hold[1]:
                        stats["held_to"] = ahead
                        hold = None
                    else:
                        held = True
            ready = 0 if held else int(rng.random() < ready_chance)
            self.drive("sym_ready_i", ready)

            await ReadOnly()

            start_taken = start_pending is not None and int(dut.start_ready_o.value) == 1
            sym_taken = None
            if ready and int(dut.sym_valid_o.value):
                sym_taken = (int(dut.sym_carrier_o.value), int(dut.sym_kind_o.value),
                             int(dut.sym_result_o.value), int(dut.sym_modulation_o.value),
                             int(dut.sym_llr_scale_o.value), int(dut.sym_tag_o.value),
                             dut.sym_i_o.value.to_signed(), dut.sym_q_o.value.to_signed())
            read_seen = None
            if int(dut.rd_valid_o.value):
                read_seen = (int(dut.rd_carrier_o.value), int(dut.rd_addr_o.value))
                self.check_occupant(read_seen, state, words_of)
            if write is not None:
                state[write[0]]["slot"][write[1] % RING_WORDS] = write[1]
                state[write[0]]["last_word_cycle"] = cycle
                self.note_ahead(state[write[0]], words_of[write[0]], write[1])

    @staticmethod
    def end_word(carrier):
        return (carrier.base + len(carrier.filtered)) // 2

    @staticmethod
    def note_ahead(entry, carrier, written):
        """Largest distance from the next word the tracker must read to the last word written."""
        if entry["started"] is None or entry["done"]:
            return
        plan = carrier.bursts[entry["burst"]]
        if entry["reads"] < len(plan.reads):
            ahead = written - plan.reads[entry["reads"]]
            entry["max_ahead"] = max(entry.get("max_ahead", 0), ahead)

    def check_occupant(self, read, state, words_of):
        """The slot read holds the word the model expects, written before and not overwritten."""
        index, addr = read
        entry = state[index]
        plan = words_of[index].bursts[entry["burst"]]
        assert entry["started"] is not None, f"carrier {index} read without a burst"
        assert entry["reads"] < len(plan.reads), f"carrier {index}: more reads than the model's"
        expected = plan.reads[entry["reads"]]
        assert addr == expected % RING_WORDS, (
            f"carrier {index} read {addr}, the model's read {entry['reads']} is word {expected}")
        occupant = entry["slot"].get(addr)
        assert occupant == expected, (
            f"carrier {index} read word {expected} from a slot holding {occupant}")

    def check_read(self, read, state, words_of, cycle):
        index, _ = read
        entry = state[index]
        if entry["last_read"] is not None:
            assert cycle - entry["last_read"] >= 8, f"carrier {index} read twice within 8 cycles"
        entry["last_read"] = cycle
        entry["reads"] += 1

    def check_symbol(self, sym, state, words_of, stats, cycle):
        index, kind, result, modulation, llr_scale, tag, y_i, y_q = sym
        entry = state[index]
        assert entry["started"] is not None and not entry["done"], (
            f"carrier {index}: symbol without a burst")
        carrier = words_of[index]
        plan = carrier.bursts[entry["burst"]]
        assert (modulation, llr_scale, tag) == (plan.start.modulation, plan.start.llr_scale,
                                                plan.start.tag), f"carrier {index}: burst fields"
        stats["symbols"] += 1
        stats["times"].append(cycle)
        if entry["abort_cycle"] is not None and cycle > entry["abort_cycle"]:
            entry["after_abort"] += 1
        if kind == SYM_END:
            assert plan.abort_after is not None or result == RES_OVERRUN, (
                f"carrier {index}: early end {result} without a cause")
            if plan.abort_after is not None and result != RES_OVERRUN:
                assert result == plan.abort_result, f"carrier {index}: end result {result}"
                assert entry["abort_cycle"] is not None and cycle > entry["abort_cycle"], (
                    f"carrier {index}: end before the abort")
                assert entry["after_abort"] <= QUEUE_DEPTH + 2, (
                    f"carrier {index}: {entry['after_abort']} symbols after the abort")
            if result == RES_OVERRUN:
                # The next word written would have overwritten the word the tracker reads next.
                ahead = entry.get("max_ahead", 0)
                assert ahead >= RING_WORDS - 1, (
                    f"carrier {index}: OVERRUN with the ring only {ahead} words ahead")
            stats["ends"].append((index, result, entry["expect"]))
            self.next_burst(entry, carrier)
            return
        expect = entry["expect"]
        assert expect < len(plan.symbols), f"carrier {index}: more symbols than the model's"
        model = (int(plan.symbols[expect][0]), int(plan.symbols[expect][1]))
        assert (y_i, y_q) == model, (
            f"carrier {index} burst {entry['burst']} symbol {expect}: {(y_i, y_q)}, model {model}")
        last = expect == len(plan.symbols) - 1
        assert kind == (SYM_LAST if last else SYM_DATA), f"carrier {index}: kind {kind} at {expect}"
        entry["expect"] = expect + 1
        if last:
            stats["latency"].append(cycle - entry["written_cycle_" + str(plan.last_word)])
            stats["ends"].append((index, None, entry["expect"]))
            self.next_burst(entry, carrier)

    @staticmethod
    def next_burst(entry, carrier):
        entry["burst"] += 1
        entry["started"] = None
        entry["expect"] = 0
        entry["reads"] = 0
        entry["last_read"] = None
        entry["abort_cycle"] = None
        entry["after_abort"] = 0
        entry["max_ahead"] = 0
        entry["done"] = entry["burst"] >= len(carrier.bursts)


async def start_bench(dut, settings, seed):
    counter_width = int(dut.COUNTER_WIDTH.value)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    bench = TrackBench(dut, settings, counter_width, random.Random(seed))
    await bench.reset()
    return bench


def carriers_of(dut):
    return int(dut.CARRIERS.value)


def bench_settings(rng, **loops):
    return example_settings(rng, preamble_segments=tuple(int(v) for v in rng.integers(2, 9, 4)),
                            **{**RECOMMENDED, **loops})


# TESTS


@cocotb.test()
async def every_modulation(dut):
    """Each carrier tracks bursts of QPSK, 8PSK and 16QAM at random offsets, bit-exact."""
    rng = np.random.default_rng(11)
    settings = bench_settings(rng)
    bench = await start_bench(dut, settings, 11)
    carriers = []
    for index in range(carriers_of(dut)):
        bursts = [(modulation, int(rng.integers(0, 4)), int(rng.integers(32, 160)))
                  for modulation in (QPSK, PSK8, QAM16)]
        period = 8 if carriers_of(dut) == 1 else 16
        carrier = make_carrier(rng, settings, index, period, bursts)
        quality_check(carrier)
        carriers.append(carrier)
    stats = await bench.run(carriers)
    assert all(result is None for _, result, _ in stats["ends"]), "a burst ended early"


@cocotb.test()
async def clock_offset_slips(dut):
    """Long bursts at +-100 ppm and +-2 % frequency slip both ways and stay bit-exact."""
    rng = np.random.default_rng(12)
    settings = bench_settings(rng)
    bench = await start_bench(dut, settings, 12)
    count = carriers_of(dut)
    carriers = []
    for index in range(count):
        sign = 1 if index % 2 == 0 else -1
        # A faster terminal clock (positive ppm) moves the symbols earlier, so a timing just
        # past a sample slips back soon, and the opposite drift slips forward.
        length = 4096 if count == 1 else 1536
        carrier = make_carrier(
            rng, settings, index, 8 if count == 1 else 16,
            [(int(rng.integers(0, 3)), int(rng.integers(0, 4)), length),
             (int(rng.integers(0, 3)), int(rng.integers(0, 4)), length)],
            timings=[0.04 if sign > 0 else 0.96, 0.96 if sign > 0 else 0.04],
            ppms=[100.0 * sign, -100.0 * sign],
            freqs=[0.02 * sign, -0.0199 * sign], errors=False, power_db=-6.0)
        quality_check(carrier)
        carriers.append(carrier)
    carries = [c for carrier in carriers for plan in carrier.bursts for c in plan.carries]
    assert 1 in carries and -1 in carries, "the stimulus must slip both ways"
    stats = await bench.run(carriers)
    assert all(result is None for _, result, _ in stats["ends"]), "a burst ended early"


@cocotb.test()
async def back_pressure(dut):
    """Random sym_ready with a backlog on every carrier: symbols stay in order and exact."""
    rng = np.random.default_rng(13)
    settings = bench_settings(rng)
    bench = await start_bench(dut, settings, 13)
    carriers = [make_carrier(rng, settings, index, 16 if carriers_of(dut) > 1 else 8,
                             [(int(rng.integers(0, 3)), int(rng.integers(0, 4)), 96)] * 2,
                             backlog=(60, 120))
                for index in range(carriers_of(dut))]
    stats = await bench.run(carriers, ready_chance=0.45)
    assert all(result is None for _, result, _ in stats["ends"]), "a burst ended early"


@cocotb.test()
async def abort_mid_burst(dut):
    """Aborts end bursts with SymEnd after a prefix of the model's symbols; later bursts run."""
    rng = np.random.default_rng(14)
    settings = bench_settings(rng)
    bench = await start_bench(dut, settings, 14)
    carriers = []
    for index in range(carriers_of(dut)):
        carrier = make_carrier(rng, settings, index, 16 if carriers_of(dut) > 1 else 8,
                               [(QPSK, 0, 200), (PSK8, 1, 64), (QAM16, 2, 64)])
        carrier.bursts[0].abort_after = int(rng.integers(20, 1500))
        carrier.bursts[0].abort_result = RES_ABORTED if index % 2 == 0 else RES_RATE_ERROR
        carrier.bursts[1].abort_after = 0  # in the first cycle after the start
        carriers.append(carrier)
    stats = await bench.run(carriers, ready_chance=0.8)
    ends = [result for _, result, _ in stats["ends"]]
    assert ends.count(RES_ABORTED) + ends.count(RES_RATE_ERROR) >= carriers_of(dut), (
        "aborts must end bursts early")


@cocotb.test()
async def overrun(dut):
    """A held output lets the ring overtake carrier 0's read position: SymEnd OVERRUN."""
    rng = np.random.default_rng(15)
    settings = bench_settings(rng)
    bench = await start_bench(dut, settings, 15)
    count = carriers_of(dut)
    carriers = [make_carrier(rng, settings, index, 8 if index == 0 else 32,
                             [(QPSK, 0, 600), (QPSK, 1, 48)], backlog=(150, 150))
                for index in range(min(count, 3))]
    carriers[0].bursts[0].abort_after = None
    stats = await bench.run(carriers, pause=(0, 3000))
    ends = [(index, result) for index, result, _ in stats["ends"]]
    assert (0, RES_OVERRUN) in ends, "carrier 0 must overrun"
    assert all(result is None for index, result in ends if index != 0), (
        "only the held carrier may overrun")


@cocotb.test()
async def overrun_threshold(dut):
    """A stalled tracker ends its burst exactly when the ring gets 255 words ahead, not at 254."""
    rng = np.random.default_rng(20)
    settings = bench_settings(rng)
    bench = await start_bench(dut, settings, 20)
    for number, (words, expected) in enumerate(((RING_WORDS - 2, None),
                                                (RING_WORDS - 1, RES_OVERRUN))):
        if number > 0:
            await bench.reset()
        carriers = [make_carrier(rng, settings, 0, 8, [(QPSK, 0, 700)], backlog=(100, 100))]
        stats = await bench.run(carriers, hold=(0, words))
        assert stats.get("held_to") == words, f"the hold ended at {stats.get('held_to')}"
        ends = [result for _, result, _ in stats["ends"]]
        assert ends == [expected], f"{words} words ahead: end {ends}, expected {expected}"


@cocotb.test()
async def throughput_and_latency(dut):
    """A backlog on every carrier drains at about a symbol a cycle; the last symbol is quick."""
    rng = np.random.default_rng(16)
    settings = bench_settings(rng)
    bench = await start_bench(dut, settings, 16)
    count = carriers_of(dut)
    # One carrier at 8 Msample/s starts 100 samples behind its input. With 16 carriers at
    # 4 Msample/s each starts 400 samples behind, so all of them have a backlog together, and
    # the bursts are long enough for the backlog to drain before they end.
    backlog = (50, 50) if count == 1 else (200, 200)
    length = 224 if count == 1 else 1024
    carriers = [make_carrier(rng, settings, index, 8 if count == 1 else 16,
                             [(QPSK, 3, length)], backlog=backlog)
                for index in range(count)]
    stats = await bench.run(carriers)
    dut._log.info(f"latency from the last word to the last symbol: {stats['latency']}")
    assert max(stats["latency"]) <= LATENCY_LIMIT[count > 1], f"latency {stats['latency']}"
    if count == 16:
        # While every carrier has a backlog the tracker runs at about one visit a cycle.
        times = stats["times"]
        window = times[3500] - times[1500]
        dut._log.info(f"2,000 symbols in {window} cycles with every carrier backlogged")
        assert 2000 / window >= 0.9, f"2,000 symbols in {window} cycles"


@cocotb.test()
async def reset_mid_burst(dut):
    """Reset in mid-burst clears every carrier; bursts after it are exact from word 0."""
    rng = np.random.default_rng(17)
    settings = bench_settings(rng)
    bench = await start_bench(dut, settings, 17)
    count = carriers_of(dut)
    first = [make_carrier(rng, settings, index, 16, [(QPSK, 0, 400)], backlog=(10, 30))
             for index in range(count)]
    result = await bench.run(first, reset_at=bench.cycle + 4000)
    assert result.get("reset"), "the reset must come in mid-burst"
    assert result["symbols"] > 0, "symbols must have left before the reset"
    assert all(entry["started"] is not None for entry in result["state"].values()), (
        "every carrier must be in its burst at the reset")
    # The new bursts start in the first cycle after the reset, before any word is written, and
    # the bench fails on any symbol or read that is not theirs, so nothing may survive.
    second = [make_carrier(rng, settings, index, 16, [(PSK8, 1, 80)], backlog=(-200, -200))
              for index in range(count)]
    stats = await bench.run(second, at_edge=True)
    assert all(r is None for _, r, _ in stats["ends"]), "a burst after the reset ended early"


@cocotb.test()
async def counter_wrap(dut):
    """Bursts whose words cross the word index's wrap (small counter width)."""
    rng = np.random.default_rng(18)
    settings = bench_settings(rng)
    bench = await start_bench(dut, settings, 18)
    counter_width = int(dut.COUNTER_WIDTH.value)
    if counter_width > 20:
        # The wrap is far away at this width; the case belongs to the small build.
        return
    base = (1 << counter_width) - 400
    carriers = [make_carrier(rng, settings, index, 8, [(QAM16, 2, 200)], base=base)
                for index in range(carriers_of(dut))]
    stats = await bench.run(carriers, limit=2_000_000)
    assert all(r is None for _, r, _ in stats["ends"]), "a burst across the wrap ended early"


@cocotb.test()
async def loop_settings(dut):
    """Loop shifts from 0 to 31 (saturating integrators, wrapping phase) stay bit-exact."""
    rng = np.random.default_rng(19)
    cases = [dict(timing_kp=0, timing_ki=0, phase_kp=0, phase_ki=0),
             dict(timing_kp=31, timing_ki=31, phase_kp=31, phase_ki=31),
             dict(timing_kp=1, timing_ki=4, phase_kp=4, phase_ki=7),
             dict(timing_kp=5, timing_ki=17, phase_kp=10, phase_ki=19),
             dict(timing_kp=2, timing_ki=9, phase_kp=9, phase_ki=12)]
    bench = None
    for number, loops in enumerate(cases):
        settings = bench_settings(rng, **loops)
        if bench is None:
            bench = await start_bench(dut, settings, 19)
        else:
            bench.settings = settings
            await bench.reset()
        carriers = [make_carrier(rng, settings, index, 8 if carriers_of(dut) == 1 else 16,
                                 [(int(rng.integers(0, 3)), int(rng.integers(0, 4)), 64)],
                                 esn0_db=12.0, backlog=(10, 60))
                    for index in range(min(carriers_of(dut), 4))]
        stats = await bench.run(carriers, ready_chance=0.7)
        assert all(r is None for _, r, _ in stats["ends"]), f"case {number}: a burst ended early"


@cocotb.test()
async def soft_reference_and_limit(dut):
    """SOFT 4 and LIMIT 96 on noisy QPSK and 8PSK bursts stay bit-exact, and both refine."""
    rng = np.random.default_rng(21)
    settings = bench_settings(rng, phase_limit=96, phase_soft=4)
    bench = await start_bench(dut, settings, 21)
    limit = 256 * settings.phase_limit
    carriers = []
    for index in range(min(carriers_of(dut), 4)):
        modulation = (QPSK, PSK8)[index % 2]
        carrier = make_carrier(rng, settings, index, 8 if carriers_of(dut) == 1 else 16,
                               [(modulation, int(rng.integers(0, 4)), 160),
                                (PSK8 if modulation == QPSK else QPSK, int(rng.integers(0, 4)),
                                 160)],
                               esn0_db=10.0, backlog=(10, 60))
        carriers.append(carrier)
    # The noise must take the soft reference below the point's level and the 8PSK error past
    # the limit, or the new paths would go unchecked.
    soft_levels = 0
    limited = 0
    for carrier in carriers:
        for plan in carrier.bursts:
            trace = {}
            track(carrier.filtered, plan.start, settings, base=carrier.base, trace=trace)
            errors = trace["e_phase"][8 * plan.start.segments:]
            if plan.start.modulation == PSK8:
                limited += sum(abs(int(e)) == limit for e in errors)
            else:
                soft_levels += int((np.abs(plan.symbols) < 128).sum())
    assert soft_levels > 0 and limited > 0, f"soft {soft_levels}, limited {limited}"
    stats = await bench.run(carriers, ready_chance=0.7)
    assert all(r is None for _, r, _ in stats["ends"]), "a burst ended early"


# PYTEST


BUILDS = [
    pytest.param(16, 32, id="carriers16"),
    pytest.param(1, 16, id="carriers1"),
]


@pytest.mark.parametrize(("carriers", "counter_width"), BUILDS)
def test_track(carriers, counter_width):
    run(
        name=f"demod_track_{carriers}",
        toplevel="tb_track",
        test_module="test_track",
        sources=[*RTL_SOURCES, *TB_SOURCES],
        flist=None,
        parameters={"CARRIERS": carriers, "COUNTER_WIDTH": counter_width},
    )
