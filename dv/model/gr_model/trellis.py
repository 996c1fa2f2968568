from dataclasses import dataclass

import numpy as np

NUM_STATES = 8
NUM_INPUTS = 4


def state_bits(state):
    return (state >> 2) & 1, (state >> 1) & 1, state & 1


def bits_state(s1, s2, s3):
    return (s1 << 2) | (s2 << 1) | s3


# GF(2) LINEAR ALGEBRA

def gf2_matmul(a, b):
    return (np.asarray(a, dtype=np.int64) @ np.asarray(b, dtype=np.int64)) & 1


def gf2_matpow(matrix, power):
    result = np.eye(matrix.shape[0], dtype=np.int64)
    base = np.array(matrix, dtype=np.int64)
    while power:
        if power & 1:
            result = gf2_matmul(result, base)
        base = gf2_matmul(base, base)
        power >>= 1
    return result


def gf2_solve(matrix, rhs):
    """Solve matrix x = rhs over GF(2); None when the matrix is singular."""
    size = matrix.shape[0]
    aug = np.concatenate([np.array(matrix, dtype=np.int64) & 1,
                          np.array(rhs, dtype=np.int64).reshape(size, 1) & 1], axis=1)
    for col in range(size):
        pivots = [row for row in range(col, size) if aug[row, col]]
        if not pivots:
            return None
        aug[[col, pivots[0]]] = aug[[pivots[0], col]]
        for row in range(size):
            if row != col and aug[row, col]:
                aug[row] ^= aug[col]
    return aug[:, size].copy()


# CONSTITUENT CODE

@dataclass(frozen=True)
class Taps:
    fb: tuple = (1, 0, 1)       # f1 f2 f3
    b: tuple = (1, 1)           # b2 b3
    y: tuple = (1, 0, 1, 1)     # y0 y1 y2 y3
    w: tuple = (1, 0, 0, 1)     # w0 w1 w2 w3

    @classmethod
    def from_fields(cls, code_fb, code_b, code_y, code_w):
        """Taps from the packed fields code_fb[3:1], code_b[3:2], code_y[3:0], code_w[3:0]."""
        return cls(fb=tuple((code_fb >> i) & 1 for i in range(3)),
                   b=tuple((code_b >> i) & 1 for i in range(2)),
                   y=tuple((code_y >> i) & 1 for i in range(4)),
                   w=tuple((code_w >> i) & 1 for i in range(4)))


class CodeError(ValueError):
    pass


class Code:
    def __init__(self, taps=None):
        self.taps = Taps() if taps is None else taps
        f1, f2, f3 = self.taps.fb
        b2, b3 = self.taps.b
        self.next_state = np.zeros((NUM_STATES, NUM_INPUTS), dtype=np.int64)
        self.parity_y = np.zeros((NUM_STATES, NUM_INPUTS), dtype=np.int64)
        self.parity_w = np.zeros((NUM_STATES, NUM_INPUTS), dtype=np.int64)
        for state in range(NUM_STATES):
            s1, s2, s3 = state_bits(state)
            for z in range(NUM_INPUTS):
                a, b = z >> 1, z & 1
                u = (a + b + f1 * s1 + f2 * s2 + f3 * s3) & 1
                taps = (u, s1, s2, s3)
                self.next_state[state, z] = bits_state(u, (s1 + b2 * b) & 1, (s2 + b3 * b) & 1)
                self.parity_y[state, z] = sum(t * c for t, c in zip(taps, self.taps.y)) & 1
                self.parity_w[state, z] = sum(t * c for t, c in zip(taps, self.taps.w)) & 1

        # zero-input map on (s1, s2, s3)
        self.state_map = np.array([[f1, f2, f3], [1, 0, 0], [0, 1, 0]], dtype=np.int64)

        self.usable_errors = self._usability()
        if self.usable_errors:
            raise CodeError("; ".join(self.usable_errors))

        self.prev_state = np.zeros((NUM_STATES, NUM_INPUTS), dtype=np.int64)
        for state in range(NUM_STATES):
            for z in range(NUM_INPUTS):
                self.prev_state[self.next_state[state, z], z] = state
        self.period = self._period()
        self.tb_state = self._tb_state()
        self.circulation_table = self._circulation_table()

    def _usability(self):
        errors = []
        if self.taps.fb[2] != 1:
            errors.append("f3 must be 1")
        for state in range(NUM_STATES):
            if len(set(self.next_state[state])) != NUM_INPUTS:
                errors.append(f"inputs of state {state} share a next state")
                break
        if not errors and not self.reaches_all_in_two():
            errors.append("some state does not reach every state in two couples")
        return errors

    def reaches_all_in_two(self):
        for state in range(NUM_STATES):
            reached = {int(self.next_state[mid, z2])
                       for mid in self.next_state[state] for z2 in range(NUM_INPUTS)}
            if len(reached) != NUM_STATES:
                return False
        return True

    def _period(self):
        power = np.eye(3, dtype=np.int64)
        for period in range(1, 64):
            power = gf2_matmul(self.state_map, power)
            if np.array_equal(power, np.eye(3, dtype=np.int64)):
                return period
        raise CodeError("zero-input state map has no period")

    def _tb_state(self):
        zero_set = set(self.next_state[0].tolist())
        for state in range(1, NUM_STATES):
            if zero_set.isdisjoint(self.next_state[state].tolist()):
                return state
        raise CodeError("no traceback partner for state 0")

    def circulation_state(self, n, final_state):
        """S_c = (I + M^N)^-1 S_N over GF(2); None when N mod P = 0."""
        system = (np.eye(3, dtype=np.int64) + gf2_matpow(self.state_map, n)) & 1
        solution = gf2_solve(system, np.array(state_bits(int(final_state))))
        if solution is None:
            return None
        return bits_state(*[int(v) for v in solution])

    def _circulation_table(self):
        table = {}
        for residue in range(1, self.period):
            table[residue] = [self.circulation_state(residue, s) for s in range(NUM_STATES)]
        return table

    def step(self, state, z):
        """Vectorized next state and parities for state and input arrays."""
        return self.next_state[state, z], self.parity_y[state, z], self.parity_w[state, z]


DEFAULT_CODE = Code()
