import importlib.util
from collections import Counter
from pathlib import Path

import numpy as np
import pytest

from gr_ldpc_model import (EMPTY, INVALID, REFERENCE_FILES, VALID, Code, Slot, break_rule,
                           check, load_code, random_code, reference_code, save_code)

ROOT = Path(__file__).resolve().parents[4]


def small_code():
    # two layers on four columns, Z = 5
    return [(0, 1, False), (1, 0, False), (2, 4, True), (1, 3, False), (3, 0, True)]


def test_small_code_is_valid():
    assert check(5, 4, 2, 1, small_code()) == (VALID, 0)


@pytest.mark.parametrize("descriptor", [
    (0, 4, 2, 0), (97, 4, 2, 0), (5, 1, 1, 0), (5, 33, 2, 0), (5, 4, 0, 0), (5, 20, 17, 0),
    (5, 4, 4, 0), (5, 4, 5, 0), (5, 8, 2, 4), (5, 4, 2, 2), (5, 4, 3, 1)])
def test_descriptor_rule(descriptor):
    assert check(*descriptor, small_code()) == (INVALID, 1)


def test_descriptor_limits_are_legal():
    assert check(96, 32, 16, 3, [(c, 95, c == 23) for c in range(24)]
                 + [(c, 0, c == 31) for c in range(24, 32)]
                 + [(0, 0, False), (1, 0, True)] * 14, lanes=96) == (VALID, 0)
    assert check(1, 2, 1, 0, [(0, 0, False), (1, 0, True)]) == (VALID, 0)
    assert check(8, 4, 2, 0, small_code(), lanes=8) == (VALID, 0)
    assert check(9, 4, 2, 0, small_code(), lanes=8) == (INVALID, 1)


def test_append_rules():
    entries = small_code()
    assert check(5, 4, 2, 0, [(4, 0, False)] + entries[1:]) == (INVALID, 2)
    assert check(5, 4, 2, 0, entries[:1] + [(1, 5, False)] + entries[2:]) == (INVALID, 3)
    assert check(5, 4, 2, 0, entries[:1] + [(0, 2, False)] + entries[2:]) == (INVALID, 5)
    assert check(5, 4, 2, 0, [(0, 0, True)] + entries) == (INVALID, 7)
    assert check(5, 4, 2, 0, entries + [(3, 0, True)]) == (INVALID, 7)


def test_degree_high_on_the_25th_entry():
    layer = [(c, 0, False) for c in range(24)]
    closed = layer[:-1] + [(23, 0, True)]
    assert check(4, 30, 2, 0, closed + [(c, 0, c == 29) for c in range(23, 30)]) == (VALID, 0)
    assert check(4, 30, 2, 0, layer + [(24, 0, True)]) == (INVALID, 4)
    # the 25th entry repeats a column too, and the lower number wins
    assert check(4, 30, 2, 0, layer + [(0, 0, True)]) == (INVALID, 4)


def test_entries_rule_on_the_129th():
    pair = [(0, 0, False), (1, 0, True)]
    assert check(2, 17, 16, 0, pair * 64)[1] == 9
    assert check(2, 17, 16, 0, pair * 64 + [(0, 0, False)]) == (INVALID, 6)
    slot = Slot()
    slot.describe(2, 17, 16, 0)
    for column, shift, last in pair * 66:
        slot.append(column, shift, last)
    assert slot.stored == 128 and slot.rule == 6


def test_commit_rules():
    entries = small_code()
    assert check(5, 4, 2, 0, []) == (INVALID, 8)
    assert check(5, 4, 2, 0, entries[:-1] + [(3, 0, False)]) == (INVALID, 8)
    assert check(5, 4, 2, 0, entries[:3]) == (INVALID, 9)
    assert check(5, 5, 3, 0, entries) == (INVALID, 9)
    assert check(5, 5, 2, 0, entries) == (INVALID, 10)
    # an open last layer whose column covers the map still fails as open
    assert check(5, 4, 2, 0, entries[:3] + [(3, 0, False)]) == (INVALID, 8)


def test_first_rule_broken_is_kept():
    entries = small_code()
    # rule 5 at the second entry comes before rule 2 at the fifth
    broken = entries[:1] + [(0, 2, False)] + entries[2:4] + [(7, 0, True)]
    assert check(5, 4, 2, 0, broken) == (INVALID, 5)
    # a commit rule is not checked once an append rule was recorded
    assert check(5, 4, 2, 0, [(0, 9, False), (1, 0, False)]) == (INVALID, 3)


def test_descriptor_write_restarts_the_slot():
    slot = Slot()
    slot.describe(96, 24, 12, 0)
    slot.append(20, 90, False)
    slot.describe(5, 4, 2, 0)
    assert slot.stored == 0 and slot.rule == 0 and slot.state == EMPTY
    for entry in small_code():
        slot.append(*entry)
    assert slot.commit() == VALID
    slot.describe(5, 4, 2, 0)
    assert slot.state == EMPTY and slot.commit() == INVALID and slot.rule == 8


def test_slot_without_descriptor():
    slot = Slot()
    assert slot.commit() == INVALID and slot.rule == 1


@pytest.mark.parametrize("seed", range(4))
def test_random_codes_are_legal(seed):
    rng = np.random.default_rng(seed)
    for _ in range(150):
        code = random_code(rng)
        assert check(*code.descriptor(), code.entries) == (VALID, 0)
        assert code.legal(lanes=96)


def test_random_codes_span_the_range():
    rng = np.random.default_rng(10)
    codes = [random_code(rng) for _ in range(600)]
    z = {c.z for c in codes}
    assert {1, 2, 95, 96} <= z and len(z) > 60
    assert any(c.z % 2 and c.z > 2 and all(c.z % d for d in range(2, c.z)) for c in codes)
    assert {2, 32} <= {c.nb for c in codes}
    assert {1, 16} <= {c.mb for c in codes}
    assert {0, 1, 2, 3} == {c.p for c in codes}
    degrees = {len(layer) for c in codes for layer in c.layers}
    assert {2, 24} <= degrees
    assert 128 in {len(c.entries) for c in codes}
    assert any(s == 0 for c in codes for _, s, _ in c.entries)
    assert any(s == c.z - 1 and c.z > 1 for c in codes for _, s, _ in c.entries)


def test_random_code_options():
    rng = np.random.default_rng(11)
    code = random_code(rng, lanes=8, z=7, nb=32, mb=16, p=3, entries=128)
    assert code.descriptor() == (7, 32, 16, 3) and len(code.entries) == 128
    assert check(*code.descriptor(), code.entries, lanes=8) == (VALID, 0)
    code = random_code(rng, nb=30, mb=5, degree=24)
    assert [len(layer) for layer in code.layers] == [24] * 5


@pytest.mark.parametrize("rule", range(1, 11))
def test_break_rule(rule):
    rng = np.random.default_rng(100 + rule)
    made = 0
    for _ in range(60):
        code = random_code(rng)
        try:
            z, nb, mb, p, entries = break_rule(rng, code, rule)
        except ValueError:
            continue
        assert check(z, nb, mb, p, entries) == (INVALID, rule)
        made += 1
    assert made >= 10


def test_save_and_load(tmp_path):
    rng = np.random.default_rng(12)
    code = random_code(rng)
    path = tmp_path / "code.txt"
    save_code(code, path, "a comment\nover two lines")
    again = load_code(path)
    assert again == code
    assert path.read_text().startswith("# a comment\n# over two lines\n")


def test_expand_matches_syndrome():
    rng = np.random.default_rng(13)
    for _ in range(20):
        code = random_code(rng, lanes=12)
        h = code.expand()
        bits = rng.integers(0, 2, code.n).astype(np.uint8)
        assert np.array_equal((h.astype(int) @ bits) % 2, code.syndrome(bits).reshape(-1))
        assert h.sum() == len(code.entries) * code.z


def test_four_cycle_search():
    # two columns in two layers with equal shift differences close a 4-cycle
    entries = [(0, 1, False), (1, 3, True), (0, 4, False), (1, 6, True)]
    assert Code(8, 3, 2, 0, entries).four_cycles() == [(0, 1, 0, 1)]
    entries[3] = (1, 7, True)
    assert Code(8, 3, 2, 0, entries).girth_above_4()
    h = Code(8, 3, 2, 0, entries).expand().astype(int)
    overlap = h.T @ h
    np.fill_diagonal(overlap, 0)
    assert overlap.max() <= 1


# REFERENCE CODES

REFERENCE_SHAPES = {"1/2": 12, "2/3": 8, "3/4": 6, "5/6": 4}


@pytest.mark.parametrize("rate", REFERENCE_FILES)
def test_reference_code(rate):
    code = reference_code(rate)
    assert (code.z, code.nb, code.mb, code.p) == (96, 24, REFERENCE_SHAPES[rate], 0)
    assert code.legal()
    assert code.girth_above_4()
    h = code.expand().astype(np.float32)
    overlap = h.T @ h
    np.fill_diagonal(overlap, 0)
    assert overlap.max() <= 1

    # dual-diagonal parity part
    kb, mb = code.kb, code.mb
    blocks = {(l, code.entries[e][0]): code.entries[e][1]
              for l, layer in enumerate(code.layers) for e in layer}
    first = [(l, s) for (l, c), s in blocks.items() if c == kb]
    assert len(first) == 3 and first[0][1] == first[2][1] != 0 and first[1][1] == 0
    for j in range(1, mb):
        assert sorted((l, s) for (l, c), s in blocks.items() if c == kb + j) == [(j - 1, 0), (j, 0)]


def test_rate_half_reference_code():
    code = reference_code("1/2")
    assert len(code.entries) == 76
    assert Counter(len(layer) for layer in code.layers) == {6: 8, 7: 4}
    degrees = Counter(c for c, _, _ in code.entries)
    assert Counter(degrees[c] for c in range(code.kb)) == {3: 7, 6: 5}


@pytest.mark.parametrize("rate", REFERENCE_FILES)
def test_reference_entry_order(rate):
    code = reference_code(rate)
    columns = code.layer_columns()
    for l, layer in enumerate(columns):
        following = set(columns[(l + 1) % code.mb])
        preceding = set(columns[(l - 1) % code.mb])
        rank = [(c in preceding) - (c in following) for c in layer]
        assert rank == sorted(rank)


def test_reference_codes_match_their_tool(tmp_path):
    spec = importlib.util.spec_from_file_location("make_codes", ROOT / "dv/ldpc/gen/make_codes.py")
    tool = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(tool)
    for index, rate in enumerate(tool.RATES):
        assert tool.make_code(rate, tool.SEED + index) == reference_code(rate)
