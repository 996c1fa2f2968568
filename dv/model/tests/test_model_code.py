import numpy as np
import pytest

from gr_model import Code, CodeError, Taps, circular_encode, DEFAULT_CODE
from gr_model.trellis import gf2_matpow

# (next state, Y, W) for z = 00, 01, 10, 11
TRANSITIONS = [
    [(0, 0, 0), (7, 1, 1), (4, 1, 1), (3, 0, 0)],
    [(4, 0, 0), (3, 1, 1), (0, 1, 1), (7, 0, 0)],
    [(1, 1, 0), (6, 0, 1), (5, 0, 1), (2, 1, 0)],
    [(5, 1, 0), (2, 0, 1), (1, 0, 1), (6, 1, 0)],
    [(6, 1, 1), (1, 0, 0), (2, 0, 0), (5, 1, 1)],
    [(2, 1, 1), (5, 0, 0), (6, 0, 0), (1, 1, 1)],
    [(7, 0, 1), (0, 1, 0), (3, 1, 0), (4, 0, 1)],
    [(3, 0, 1), (4, 1, 0), (7, 1, 0), (0, 0, 1)],
]

CIRCULATION = {
    1: [0, 6, 4, 2, 7, 1, 3, 5],
    2: [0, 3, 7, 4, 5, 6, 2, 1],
    3: [0, 5, 3, 6, 2, 7, 1, 4],
    4: [0, 4, 1, 5, 6, 2, 7, 3],
    5: [0, 2, 5, 7, 1, 3, 4, 6],
    6: [0, 7, 6, 1, 3, 4, 5, 2],
}


def test_transition_table():
    code = DEFAULT_CODE
    table = np.stack([code.next_state, code.parity_y, code.parity_w], axis=-1)
    assert table.tolist() == [[list(t) for t in row] for row in TRANSITIONS]


def test_package_fields_give_defaults():
    taps = Taps.from_fields(code_fb=0b101, code_b=0b11, code_y=0b1101, code_w=0b1001)
    assert taps == Taps()


def test_predecessor():
    code = DEFAULT_CODE
    for state in range(8):
        for z in range(4):
            assert code.prev_state[code.next_state[state, z], z] == state


def test_period_and_traceback_pair():
    code = DEFAULT_CODE
    assert code.period == 7
    assert np.array_equal(gf2_matpow(code.state_map, 7), np.eye(3, dtype=np.int64))
    assert code.tb_state == 2
    successors = set(code.next_state[0]) | set(code.next_state[code.tb_state])
    assert successors == set(range(8))
    assert code.reaches_all_in_two()


def test_circulation_table():
    assert DEFAULT_CODE.circulation_table == CIRCULATION


@pytest.mark.parametrize("n", [36, 16, 24, 32, 40, 20, 4092])
def test_circular_encoder_closes(n):
    rng = np.random.default_rng(n)
    z = rng.integers(0, 4, size=(16, n))
    circ, _ = circular_encode(z)
    # second pass from the circulation state must end where it began
    state = circ.copy()
    for k in range(n):
        state = DEFAULT_CODE.next_state[state, z[:, k]]
    assert np.array_equal(state, circ)


def test_period_multiple_has_no_circulation():
    assert DEFAULT_CODE.circulation_state(28, 3) is None
    with pytest.raises(ValueError):
        circular_encode(np.zeros((1, 28), dtype=np.int64))


@pytest.mark.parametrize("taps", [
    Taps(fb=(1, 0, 0)),
    Taps(b=(0, 0)),
])
def test_unusable_taps_rejected(taps):
    with pytest.raises(CodeError):
        Code(taps)


def test_other_taps_solve_their_own_system():
    code = Code(Taps(fb=(0, 1, 1), b=(1, 0), y=(1, 1, 0, 1), w=(1, 0, 1, 0)))
    for residue, row in code.circulation_table.items():
        for final, circ in enumerate(row):
            # (I + M^N) S_c = S_N
            stepped = circ
            for _ in range(residue):
                stepped = code.next_state[stepped, 0]
            assert stepped ^ circ == final
