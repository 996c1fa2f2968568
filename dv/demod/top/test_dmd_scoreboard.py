import numpy as np
import pytest

import dmd_lib
from dmd_lib import check_outcome, regs, tm
from gr_dmd_model.records import AcqResponse, BurstResult


class FixedDsp:
    """Stands in for the DSP model: random soft values a burst, MISSED for tags 7 .. 9."""

    def demodulate_burst(self, samples, entry, settings, noise_floor=None, filtered=None):
        if 7 <= entry.tag <= 9:
            return BurstResult(result=regs.MISSED, symbols=0, metric=77,
                               acq=AcqResponse(False, metric=77))
        rng = np.random.default_rng(entry.tag + 1000 * entry.carrier)
        m = regs.BITS_PER_SYMBOL[entry.modulation]
        soft = rng.integers(-128, 128, m * entry.data_symbols)
        return BurstResult(result=regs.DETECTED, symbols=entry.data_symbols, timing=5, freq=-3,
                           amplitude=100, phase=1234, metric=99_999, soft=soft,
                           acq=AcqResponse(True, position=entry.start + 16))


def write(model, cycle, addr, data):
    assert model.write(cycle, addr, data) is False, f"write of {addr:#x} fails"


def push(model, cycle, carrier, start, tag, modulation=0, data_symbols=50, half_window=8):
    write(model, cycle, regs.PLAN_START, start)
    write(model, cycle, regs.PLAN_CFG, regs.plan_cfg_word(carrier, half_window, 0, modulation, tag))
    write(model, cycle, regs.PLAN_DATA, regs.plan_data_word(data_symbols, 16))
    return model.push(cycle)


def stimulus(cfg=regs.FULL):
    """Two carriers at 8 and 16 cycles a sample, four and two entries, pushed in time."""
    model = tm.TransactionModel(cfg, dsp=FixedDsp())
    write(model, 1, regs.CARRIER_EN, 0x3)
    for index in range(regs.PREAMBLES):
        write(model, 2, regs.PRE_LEN + 4 * index, 4)
    cycles = dmd_lib.merge_schedule({0: (8, 0, 3_000), 1: (16, 1, 1_500)}, 100)
    for carrier, times in cycles.items():
        for k, cycle in enumerate(times.tolist()):
            model.sample(cycle, carrier, k % 5, -k % 7)
    plan = [(0, 300, 0), (0, 800, 1), (1, 400, 2), (0, 1_300, 7), (0, 1_800, 3), (1, 900, 4)]
    for carrier, start, tag in sorted(plan, key=lambda p: int(cycles[p[0]][p[1] - 200])):
        assert push(model, int(cycles[carrier][start - 200]), carrier, start, tag,
                    modulation=tag % 3, data_symbols=50 + tag)
    return model


def ideal_observation(model):
    """Beats and statuses of a design that completes every entry as its first outcome."""
    events = []
    for entry in model.evaluate():
        outcome = entry.outcomes[0]
        done = int(entry.times["done"][0]) + 100
        for k, beat in enumerate(outcome.beats if outcome.output == "full" else []):
            events.append((done + k, 0, beat))
        events.append((done + len(outcome.beats), 1, outcome.words))
    events.sort(key=lambda event: (event[0], event[1]))
    beats = [(cycle, what) for cycle, kind, what in events if kind == 0]
    statuses = [(cycle, what) for cycle, kind, what in events if kind == 1]
    return beats, statuses


def run_board(model, beats, statuses):
    return dmd_lib.Scoreboard(model, beats, statuses).run()


def test_dmd_scoreboard_ideal():
    model = stimulus()
    results = [entry.outcomes[0].result for entry in model.evaluate()]
    assert results.count(regs.MISSED) == 1 and results.count(regs.DETECTED) == 5
    assert all(len(entry.outcomes) == 1 for entry in model.entries)
    assert run_board(model, *ideal_observation(model)) == []


def test_dmd_scoreboard_faults():
    """Every kind of fault the scoreboard is there to find is reported."""
    model = stimulus()
    beats, statuses = ideal_observation(model)

    def found(beats, statuses, text):
        errors = run_board(model, beats, statuses)
        assert any(text in error for error in errors), f"'{text}' not in {errors}"

    # a wrong soft value, TKEEP, TUSER, TID and a missing TLAST
    cycle, beat = beats[5]
    found(beats[:5] + [(cycle, beat._replace(data=beat.data ^ 1))] + beats[6:], statuses, "beat 5")
    last = next(k for k, (_, b) in enumerate(beats) if b.last)
    cycle, beat = beats[last]
    found(beats[:last] + [(cycle, beat._replace(keep=0xFF ^ beat.keep or 1))] + beats[last + 1:],
          statuses, "expected")
    found(beats[:last] + [(cycle, beat._replace(last=False))] + beats[last + 1:], statuses,
          "TUSER[8] inside a burst")
    found(beats[:1] + [(beats[1][0], beats[1][1]._replace(tid=9))] + beats[2:], statuses,
          "matches no entry")

    # a status out of TLAST order, a wrong field, a missing one
    swap = next(k for k in range(len(statuses) - 1)
                if regs.unpack_status(statuses[k][1])["carrier"]
                != regs.unpack_status(statuses[k + 1][1])["carrier"]
                and regs.unpack_status(statuses[k][1])["result"] == regs.DETECTED
                and regs.unpack_status(statuses[k + 1][1])["result"] == regs.DETECTED)
    swapped = list(statuses)
    swapped[swap], swapped[swap + 1] = swapped[swap + 1], swapped[swap]
    found(beats, swapped, "not in TLAST order")
    words = list(statuses[0][1])
    words[2] ^= 1 << 16
    found(beats, [(statuses[0][0], tuple(words))] + statuses[1:], "phase")
    found(beats, statuses[:-1], "no status")


def test_dmd_scoreboard_early_end():
    """An early end: a prefix of full beats and one closing beat, symbols from the beats."""
    model = stimulus()
    entry = model.evaluate()[0]
    full = entry.outcomes[0]
    fields = regs.unpack_status(full.words)
    fields.pop("reserved")
    fields.update(result=regs.ABORTED, symbols=tm.delivered_symbols(3, full.modulation))
    words = regs.pack_status(**fields)
    early = tm.Outcome(regs.ABORTED, words, output="early", beats=full.beats,
                       modulation=full.modulation)
    closing = tm.closing_beat(entry.carrier, entry.tag)
    assert check_outcome(early, words, full.beats[:3] + [closing]) is None
    assert check_outcome(early, words, full.beats[:3]) is not None
    assert check_outcome(early, words, full.beats[:3] + [closing._replace(keep=1)]) is not None
    fields["symbols"] += 1
    assert check_outcome(early, regs.pack_status(**fields),
                         full.beats[:3] + [closing]) is not None
    fields["symbols"] = 0
    assert check_outcome(early, regs.pack_status(**fields), []) is None


@pytest.mark.parametrize("cfg", [regs.FULL, regs.SMALL], ids=["c16", "c2"])
def test_dmd_scoreboard_plan_rules(cfg):
    """Refusal of a full queue, LATE at the push, CONFIG_ERROR and the counter's half range."""
    model = tm.TransactionModel(cfg, dsp=FixedDsp())
    write(model, 1, regs.CARRIER_EN, 1)
    write(model, 2, regs.PRE_LEN, 4)
    for k in range(cfg.plan_depth):
        assert push(model, 10 + k, 0, 10_000 + 1_000 * k, k)
    assert not push(model, 20, 0, 20_000, 9)
    for k in range(100):
        model.sample(100 + 8 * k, 0, 0, 0)
    other = tm.TransactionModel(cfg, dsp=FixedDsp())
    write(other, 1, regs.CARRIER_EN, 1)
    write(other, 2, regs.PRE_LEN, 4)
    for k in range(100):
        other.sample(100 + 8 * k, 0, 0, 0)
    assert push(other, 1_000, 0, 60, 1)  # region long open: LATE
    assert push(other, 1_001, 0, 5_000, 2, half_window=17)  # illegal
    far = (1 << (cfg.counter_width - 1)) + 500
    assert push(other, 1_002, 0, far & cfg.counter_mask, 3)  # past half the range: LATE
    results = [entry.outcomes[0].result for entry in other.evaluate()]
    assert results == [regs.LATE, regs.CONFIG_ERROR, regs.LATE], results
