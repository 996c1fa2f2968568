import random
from collections import defaultdict
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from common.runner import run
from gr_dmd_model import regs
from gr_dmd_model.demap import BITS_PER_SYMBOL, PSK8, QAM16, QPSK, soft_values
from gr_dmd_model.transaction import Beat, burst_beats, closing_beat

SYM_DATA, SYM_LAST, SYM_END = 0, 1, 2
CARRIERS = 16
OUT_DEPTH = 32
SYMBOL_LIMIT = 2047


def unsigned(value, width):
    return int(value) & ((1 << width) - 1)


@dataclass
class Burst:
    carrier: int
    tag: int
    modulation: int
    llr_scale: int
    symbols: np.ndarray  # (D, 2) symbol points of the tracker
    end_after: int = None  # data symbols sent before a SymEnd, None for a complete burst
    end_result: int = regs.ABORTED

    @property
    def bits(self):
        return BITS_PER_SYMBOL[self.modulation]

    def items(self):
        """(kind, result, (i, q)) of every symbol the tracker sends for the burst."""
        count = len(self.symbols) if self.end_after is None else self.end_after
        out = []
        for k in range(count):
            last = self.end_after is None and k == count - 1
            out.append((SYM_LAST if last else SYM_DATA, 0, tuple(int(v) for v in self.symbols[k])))
        if self.end_after is not None:
            out.append((SYM_END, self.end_result, (0, 0)))
        return out

    def expected(self):
        """Beats and close (carrier, result, symbols) of the burst from the model."""
        if self.end_after is None:
            soft = soft_values(self.symbols, self.modulation, self.llr_scale)
            return (burst_beats(soft, self.carrier, self.tag),
                    (self.carrier, regs.DETECTED, len(self.symbols)))
        sent = self.symbols[:self.end_after]
        soft = soft_values(sent, self.modulation, self.llr_scale)
        full = len(soft) // 8
        beats = burst_beats(soft, self.carrier, self.tag)[:full]
        beats = [beat._replace(last=False) for beat in beats]
        if full:
            beats.append(closing_beat(self.carrier, self.tag))
        return beats, (self.carrier, self.end_result, (8 * full) // self.bits)


def random_symbols(rng, count, spread=400):
    points = rng.integers(-spread, spread + 1, size=(count, 2))
    rails = rng.random(size=(count, 2))
    points[rails < 0.02] = SYMBOL_LIMIT
    points[rails > 0.98] = -SYMBOL_LIMIT - 1
    return points.astype(np.int64)


class Bench:
    """Symbol driver, output sink and close monitor, all stepped at the falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.beats = []  # (cycle, Beat)
        self.closes = []  # (cycle, (carrier, result, symbols))
        self.taken = []  # (cycle, carrier, kind)
        self.levels = []
        self.ready = lambda cycle: True
        self.offer = None  # (carrier, kind, result, modulation, scale, tag, (i, q))
        self.offered_at = None

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.sym_valid_i.value = 0
        for name in ("sym_carrier_i", "sym_kind_i", "sym_result_i", "sym_modulation_i",
                     "sym_llr_scale_i", "sym_tag_i", "sym_i_i", "sym_q_i"):
            getattr(dut, name).value = 0
        dut.m_tready_i.value = 0
        dut.close_allow_i.value = 1
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def step(self):
        """One cycle: drive at the falling edge, then record what the next edge takes."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        if self.offer is not None:
            carrier, kind, result, modulation, scale, tag, (i, q) = self.offer
            dut.sym_valid_i.value = 1
            dut.sym_carrier_i.value = carrier
            dut.sym_kind_i.value = kind
            dut.sym_result_i.value = result
            dut.sym_modulation_i.value = modulation
            dut.sym_llr_scale_i.value = scale
            dut.sym_tag_i.value = tag
            dut.sym_i_i.value = unsigned(i, 12)
            dut.sym_q_i.value = unsigned(q, 12)
        else:
            dut.sym_valid_i.value = 0
        ready = int(bool(self.ready(self.cycle)))
        dut.m_tready_i.value = ready
        await ReadOnly()
        level = int(dut.level_o.value)
        self.levels.append(level)
        assert level <= OUT_DEPTH, f"cycle {self.cycle}: output FIFO level {level}"
        fired = None
        if self.offer is not None and int(dut.sym_ready_o.value):
            fired = self.offer
            self.taken.append((self.cycle, self.offer[0], self.offer[1], level))
            self.offer = None
        if ready and int(dut.m_tvalid_o.value):
            self.beats.append((self.cycle, Beat(int(dut.m_tdata_o.value), int(dut.m_tkeep_o.value),
                                                int(dut.m_tid_o.value), int(dut.m_tuser_o.value),
                                                bool(int(dut.m_tlast_o.value)))))
        if int(dut.close_valid_o.value):
            self.closes.append((self.cycle, (int(dut.close_carrier_o.value),
                                             int(dut.close_result_o.value),
                                             int(dut.close_symbols_o.value))))
        return fired

    async def send(self, burst, item, limit=2000):
        """Offer one symbol and wait until it is taken."""
        kind, result, point = item
        self.offer = (burst.carrier, kind, result, burst.modulation, burst.llr_scale, burst.tag,
                      point)
        self.offered_at = self.cycle + 1
        for _ in range(limit):
            if await self.step():
                return
        raise AssertionError(f"symbol of carrier {burst.carrier} not taken in {limit} cycles, "
                             f"FIFO level {self.levels[-1]}, {len(self.taken)} symbols taken")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, closes, limit=20000):
        for _ in range(limit):
            if len(self.closes) >= closes and not int(self.dut.m_tvalid_o.value):
                await self.idle(8)
                return
            await self.step()
        raise AssertionError(f"{len(self.closes)} of {closes} closes after {limit} cycles")

    def check(self, bursts):
        """Beats and closes of every carrier against the model, in burst order."""
        errors = []
        by_carrier = defaultdict(list)
        for burst in bursts:
            by_carrier[burst.carrier].append(burst)
        for carrier, carrier_bursts in sorted(by_carrier.items()):
            beats = [beat for _, beat in self.beats if beat.tid == carrier]
            closes = [close for _, close in self.closes if close[0] == carrier]
            want_beats, want_closes = [], []
            for burst in carrier_bursts:
                expected_beats, expected_close = burst.expected()
                want_beats += expected_beats
                want_closes.append(expected_close)
            if closes != want_closes:
                errors.append(f"carrier {carrier}: closes {closes}, expected {want_closes}")
            for index, (beat, want) in enumerate(zip(beats, want_beats)):
                if beat != want:
                    errors.append(f"carrier {carrier} beat {index}: {beat}, expected {want}")
                    break
            if len(beats) != len(want_beats):
                errors.append(f"carrier {carrier}: {len(beats)} beats, expected {len(want_beats)}")
        assert not errors, "\n".join(errors)


async def start_bench(dut):
    bench = Bench(dut)
    await bench.start()
    return bench


# TESTS


async def fill(bench, burst, items, level):
    """Send data symbols of an open burst until the FIFO holds the given level."""
    while bench.levels[-1] < level:
        await bench.send(burst, items.pop(0))
        await bench.idle(32)


@cocotb.test()
async def last_symbol_one_free(dut):
    """A burst's last symbol alone in flight with exactly one output FIFO entry free."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(301)
    bursts = []
    # (modulation, data symbols, early end after): an 8PSK burst of three symbols has no beat
    # before its last symbol, which completes one beat and opens another
    cases = [(PSK8, 3, None), (QPSK, 4, None), (QAM16, 2, None), (PSK8, 3, 2), (PSK8, 35, None),
             (PSK8, 38, None)]
    for case, (modulation, data, end_after) in enumerate(cases):
        target = Burst(carrier=1 + case, tag=0x40 + case, modulation=modulation,
                       llr_scale=int(rng.integers(8, 256)), symbols=random_symbols(rng, data),
                       end_after=end_after)
        items = target.items()
        head, last = items[:-1], items[-1]
        bench.ready = lambda cycle: False
        for item in head:
            await bench.send(target, item)
        await bench.idle(32)

        # an open burst of carrier 0 fills the FIFO up to one free entry
        filler = Burst(carrier=0, tag=case, modulation=QPSK, llr_scale=16,
                       symbols=random_symbols(rng, 4 * OUT_DEPTH + 1))
        filler_items = filler.items()
        await fill(bench, filler, filler_items, OUT_DEPTH - 1)
        level = bench.levels[-1]
        assert level == OUT_DEPTH - 1, f"case {case}: FIFO level {level} before the last symbol"

        # the last symbol alone, held back while too few entries are free
        bench.offer = (target.carrier, last[0], last[1], target.modulation, target.llr_scale,
                       target.tag, last[2])
        offered = bench.cycle + 1
        await bench.idle(40)
        dut._log.info("case %d: last symbol offered at FIFO level %d, %s", case,
                      bench.levels[offered - 1], "taken" if bench.offer is None else "held")
        assert bench.levels[offered - 1] == OUT_DEPTH - 1
        release = bench.cycle + 1
        bench.ready = lambda cycle: cycle >= release
        while bench.offer is not None:
            await bench.step()

        # the filler ends with its last symbol
        filler.symbols = filler.symbols[:len(filler.symbols) - len(filler_items) + 1]
        await bench.send(filler, (SYM_LAST, 0, filler_items[0][2]))
        bursts += [target, filler]
        await bench.drain(len(bursts))
    bench.check(bursts)


@cocotb.test()
async def last_symbols_in_flight(dut):
    """Last symbols of several carriers in flight at once, each pushing two beats."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(303)
    bursts = []
    most = 0
    for case, level in enumerate(range(20, OUT_DEPTH)):
        targets = [Burst(carrier=1 + k, tag=16 * case + k, modulation=PSK8,
                         llr_scale=int(rng.integers(8, 256)), symbols=random_symbols(rng, 3))
                   for k in range(6)]
        bench.ready = lambda cycle: False
        for target in targets:
            for item in target.items()[:-1]:
                await bench.send(target, item)
        filler = Burst(carrier=0, tag=case, modulation=QPSK, llr_scale=16,
                       symbols=random_symbols(rng, 4 * OUT_DEPTH + 1))
        filler_items = filler.items()
        await fill(bench, filler, filler_items, level)
        await bench.idle(32)
        start_level = bench.levels[-1]

        # every last symbol is offered as soon as the previous one is taken
        for target in targets:
            bench.offer = (target.carrier, *target.items()[-1][:2], target.modulation,
                           target.llr_scale, target.tag, target.items()[-1][2])
            for _ in range(30):
                if await bench.step():
                    break
            if bench.offer is not None:
                break
        taken = sum(1 for _, carrier, kind, _ in bench.taken[-len(targets):]
                    if kind == SYM_LAST and carrier >= 1)
        await bench.idle(40)
        dut._log.info("level %d: %d last symbols taken, FIFO level %d", start_level, taken,
                      bench.levels[-1])
        most = max(most, taken)
        release = bench.cycle + 1
        bench.ready = lambda cycle: cycle >= release
        while bench.offer is not None:
            await bench.step()
        pending = [target for target in targets
                   if not any(c == target.carrier and kind == SYM_LAST
                              for _, c, kind, _ in bench.taken[-2 * len(targets):])]
        for target in pending:
            await bench.send(target, target.items()[-1])
        filler.symbols = filler.symbols[:len(filler.symbols) - len(filler_items) + 1]
        await bench.send(filler, (SYM_LAST, 0, filler_items[0][2]))
        bursts += targets + [filler]
        await bench.drain(len(bursts))
    assert most >= 2, "never more than one last symbol in flight"
    bench.check(bursts)


@cocotb.test()
async def random_bursts(dut):
    """Interleaved bursts of 16 carriers, every modulation, early ends and back-pressure."""
    bench = await start_bench(dut)
    rng = np.random.default_rng(302)
    pick = random.Random(302)
    bursts = []
    queues = defaultdict(list)
    for carrier in range(CARRIERS):
        for index in range(4):
            modulation = int(rng.integers(0, 3))
            data = int(rng.integers(1, 41))
            end_after = int(rng.integers(0, data)) if rng.random() < 0.3 else None
            burst = Burst(carrier=carrier, tag=int(rng.integers(0, 256)), modulation=modulation,
                          llr_scale=int(rng.choice([0, 1, 16, 100, 255])),
                          symbols=random_symbols(rng, data, spread=int(rng.choice([50, 400, 2047]))),
                          end_after=end_after,
                          end_result=int(rng.choice([regs.ABORTED, regs.RATE_ERROR_RESULT,
                                                     regs.OVERRUN])))
            bursts.append(burst)
            queues[carrier].append([burst, burst.items()])
    pattern = {}

    def ready(cycle):
        if cycle not in pattern:
            pattern[cycle] = pick.random() < (0.3 if (cycle // 400) % 2 else 0.9)
        return pattern[cycle]

    bench.ready = ready
    started = defaultdict(int)
    while any(queues.values()):
        closed = defaultdict(int)
        for _, close in bench.closes:
            closed[close[0]] += 1
        # a carrier's next burst starts only after the previous one has closed
        choices = [carrier for carrier, queue in queues.items() if queue and
                   (queue[0][1] != queue[0][0].items() or closed[carrier] >= started[carrier])]
        if not choices or pick.random() < 0.2:
            await bench.step()
            continue
        carrier = pick.choice(choices)
        burst, items = queues[carrier][0]
        if items == burst.items():
            started[carrier] += 1
        await bench.send(burst, items[0])
        queues[carrier][0][1] = items[1:]
        if not queues[carrier][0][1]:
            queues[carrier].pop(0)
    bench.ready = lambda cycle: True
    await bench.drain(len(bursts))
    bench.check(bursts)


def test_demap():
    run("demod_demap", "tb_demap", "test_demap", sources=["dv/demod/units/tb/tb_demap.sv"],
        flist="rtl/demod/demod.f", seed=1)

