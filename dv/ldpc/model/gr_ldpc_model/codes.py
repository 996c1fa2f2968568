from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

# Code table limits
MAX_COLUMNS = 32
MAX_LAYERS = 16
MAX_PUNCTURED = 3
MIN_DEGREE = 2
MAX_DEGREE = 24
MAX_ENTRIES = 128
LANES = 96

# Slot states (CODE_STATE.state)
EMPTY = 0
VALID = 1
INVALID = 2

# Rule numbers (CODE_STATE.rule)
RULE_DESCRIPTOR = 1
RULE_COLUMN = 2
RULE_SHIFT = 3
RULE_DEGREE_HIGH = 4
RULE_REPEAT = 5
RULE_ENTRIES = 6
RULE_DEGREE_LOW = 7
RULE_OPEN = 8
RULE_LAYERS = 9
RULE_UNUSED = 10

RULE_NAMES = {
    RULE_DESCRIPTOR: "DESCRIPTOR",
    RULE_COLUMN: "COLUMN",
    RULE_SHIFT: "SHIFT",
    RULE_DEGREE_HIGH: "DEGREE_HIGH",
    RULE_REPEAT: "REPEAT",
    RULE_ENTRIES: "ENTRIES",
    RULE_DEGREE_LOW: "DEGREE_LOW",
    RULE_OPEN: "OPEN",
    RULE_LAYERS: "LAYERS",
    RULE_UNUSED: "UNUSED",
}

REFERENCE_DIR = Path(__file__).resolve().parents[3] / "tests" / "cases" / "ldpc"
REFERENCE_FILES = {
    "1/2": "rate_1_2.code",
    "2/3": "rate_2_3.code",
    "3/4": "rate_3_4.code",
    "5/6": "rate_5_6.code",
}


@dataclass
class Code:
    """A QC-LDPC code as the code table holds it.

    z, nb, mb, p: the descriptor. entries: (column, shift, last) in table order, last set on
    the entry that closes its layer. Nothing is checked here; use check() or
    Code.legal(lanes).
    """

    z: int
    nb: int
    mb: int
    p: int
    entries: list = field(default_factory=list)

    def __post_init__(self):
        self.entries = [(int(c), int(s), bool(last)) for c, s, last in self.entries]

    @property
    def kb(self):
        return self.nb - self.mb

    @property
    def n(self):
        return self.nb * self.z

    @property
    def k(self):
        return self.kb * self.z

    @property
    def sent(self):
        """Soft values a frame carries, (nb - p) Z."""
        return (self.nb - self.p) * self.z

    @property
    def layers(self):
        """Entry indices of each closed layer, in table order."""
        layers, current = [], []
        for index, (_, _, last) in enumerate(self.entries):
            current.append(index)
            if last:
                layers.append(current)
                current = []
        return layers

    def layer_columns(self):
        return [[self.entries[e][0] for e in layer] for layer in self.layers]

    def legal(self, lanes=LANES):
        return check(self.z, self.nb, self.mb, self.p, self.entries, lanes) == (VALID, 0)

    def descriptor(self):
        return (self.z, self.nb, self.mb, self.p)

    def expand(self):
        """Dense parity-check matrix, uint8 (mb Z, nb Z); row l Z + r is row r of layer l."""
        h = np.zeros((len(self.layers) * self.z, self.n), dtype=np.uint8)
        rows = np.arange(self.z)
        for l, layer in enumerate(self.layers):
            for e in layer:
                column, shift, _ = self.entries[e]
                h[l * self.z + rows, column * self.z + (rows + shift) % self.z] ^= 1
        return h

    def syndrome(self, bits):
        """Check values of the code bits (N), shape (layers, Z)."""
        bits = np.asarray(bits, dtype=np.uint8).reshape(self.nb, self.z)
        rows = np.arange(self.z)
        result = np.zeros((len(self.layers), self.z), dtype=np.uint8)
        for l, layer in enumerate(self.layers):
            for e in layer:
                column, shift, _ = self.entries[e]
                result[l] ^= bits[column, (rows + shift) % self.z]
        return result

    def is_codeword(self, bits):
        return not self.syndrome(bits).any()

    def four_cycles(self):
        """Pairs of layers and columns that close a 4-cycle in the expanded graph."""
        shifts = [{self.entries[e][0]: self.entries[e][1] for e in layer} for layer in self.layers]
        cycles = []
        for l1 in range(len(shifts)):
            for l2 in range(l1 + 1, len(shifts)):
                common = sorted(set(shifts[l1]) & set(shifts[l2]))
                for i, c1 in enumerate(common):
                    for c2 in common[i + 1:]:
                        delta = shifts[l1][c1] - shifts[l1][c2] + shifts[l2][c2] - shifts[l2][c1]
                        if delta % self.z == 0:
                            cycles.append((l1, l2, c1, c2))
        return cycles

    def girth_above_4(self):
        return not self.four_cycles()


class Slot:
    """One code-table slot as the register interface checks it.

    describe(), append() and commit() follow CODE_DESC, CODE_ENTRY and CODE_COMMIT; state,
    rule and stored read as CODE_STATE. A slot that has had no descriptor write records
    rule 1 at its first append or commit.
    """

    def __init__(self, lanes=LANES):
        self.lanes = lanes
        self.described = False
        self.descriptor = (0, 0, 0, 0)
        self.state = EMPTY
        self._restart()

    def _restart(self):
        self.rule = 0
        self.stored = 0
        self.appended = 0
        self.layer_size = 0
        self.layer_columns = set()
        self.closed = 0
        self.used = set()
        self.last_closed = False

    def _record(self, rule):
        if rule and not self.rule:
            self.rule = rule

    def describe(self, z, nb, mb, p):
        self._restart()
        self.described = True
        self.descriptor = (z, nb, mb, p)
        self.state = EMPTY
        kb = nb - mb
        if not (1 <= z <= self.lanes and 2 <= nb <= MAX_COLUMNS and 1 <= mb <= MAX_LAYERS
                and mb < nb and 0 <= p <= MAX_PUNCTURED and p < kb):
            self._record(RULE_DESCRIPTOR)

    def append(self, column, shift, last):
        z, nb, _, _ = self.descriptor
        self.state = EMPTY
        if not self.described:
            self._record(RULE_DESCRIPTOR)
        broken = []
        if column >= nb:
            broken.append(RULE_COLUMN)
        if shift >= z:
            broken.append(RULE_SHIFT)
        if self.layer_size >= MAX_DEGREE:
            broken.append(RULE_DEGREE_HIGH)
        if column in self.layer_columns:
            broken.append(RULE_REPEAT)
        if self.appended >= MAX_ENTRIES:
            broken.append(RULE_ENTRIES)
        if last and self.layer_size + 1 < MIN_DEGREE:
            broken.append(RULE_DEGREE_LOW)
        self._record(min(broken, default=0))

        if self.appended < MAX_ENTRIES:
            self.stored += 1
        self.appended += 1
        self.layer_size += 1
        self.layer_columns.add(column)
        self.used.add(column)
        self.last_closed = bool(last)
        if last:
            self.closed += 1
            self.layer_size = 0
            self.layer_columns = set()

    def commit(self):
        _, nb, mb, _ = self.descriptor
        if not self.described:
            self._record(RULE_DESCRIPTOR)
        if not self.rule:
            if not self.appended or not self.last_closed:
                self._record(RULE_OPEN)
            elif self.closed != mb:
                self._record(RULE_LAYERS)
            elif any(c not in self.used for c in range(nb)):
                self._record(RULE_UNUSED)
        self.state = INVALID if self.rule else VALID
        return self.state


def check(z, nb, mb, p, entries, lanes=LANES):
    """(state, rule) after a descriptor write, the appends of entries and a commit.

    entries: (column, shift, last) in table order. state is VALID with rule 0, or INVALID
    with the number of the first rule broken (interface specification, Code table).
    """
    slot = Slot(lanes)
    slot.describe(z, nb, mb, p)
    for column, shift, last in entries:
        slot.append(column, shift, last)
    return slot.commit(), slot.rule


def _pick_z(rng, lanes):
    primes = [q for q in range(2, lanes + 1) if all(q % d for d in range(2, int(q**0.5) + 1))]
    odd = list(range(1, lanes + 1, 2))
    kind = rng.integers(6)
    if kind == 0:
        return int(rng.choice([1, 2, lanes, max(1, lanes - 1)]))
    if kind == 1 and primes:
        return int(rng.choice(primes))
    if kind == 2:
        return int(rng.choice(odd))
    return int(rng.integers(1, lanes + 1))


def _pick_shift(rng, z):
    draw = rng.random()
    if draw < 0.2:
        return 0
    if draw < 0.4:
        return z - 1
    return int(rng.integers(z))


def random_code(rng, lanes=LANES, z=None, nb=None, mb=None, p=None, degree=None,
                entries=None):
    """A legal random code over the whole range of the code table.

    Any of z, nb, mb, p can be fixed. degree fixes every layer's degree and entries the
    total; both are clipped to what the descriptor allows. Z favours 1, 2, lanes, primes
    and odd values, shifts favour 0 and Z - 1.
    """
    if z is None:
        z = _pick_z(rng, lanes)
    if nb is None:
        nb = int(rng.choice([2, MAX_COLUMNS])) if rng.random() < 0.2 else int(rng.integers(2, 33))
    low_mb = max(1, -(-nb // MAX_DEGREE))
    high_mb = min(MAX_LAYERS, nb - 1)
    if mb is None:
        mb = int(rng.choice([low_mb, high_mb])) if rng.random() < 0.2 else \
            int(rng.integers(low_mb, high_mb + 1))
    kb = nb - mb
    if p is None:
        p = int(rng.integers(0, min(MAX_PUNCTURED, kb - 1) + 1))

    # layer degrees
    top = min(MAX_DEGREE, nb)
    if degree is not None:
        degrees = [int(np.clip(degree, MIN_DEGREE, top))] * mb
    else:
        low_total = max(nb, MIN_DEGREE * mb)
        high_total = min(MAX_ENTRIES, top * mb)
        if entries is not None:
            total = int(np.clip(entries, low_total, high_total))
        elif rng.random() < 0.2:
            total = int(rng.choice([low_total, high_total]))
        else:
            total = int(rng.integers(low_total, high_total + 1))
        degrees = [MIN_DEGREE] * mb
        for _ in range(total - MIN_DEGREE * mb):
            room = [l for l in range(mb) if degrees[l] < top]
            degrees[int(rng.choice(room))] += 1

    # every column in some layer, then fill
    layers = [[] for _ in range(mb)]
    for column in rng.permutation(nb):
        room = np.array([degrees[l] - len(layers[l]) for l in range(mb)], dtype=float)
        layer = int(rng.choice(mb, p=room / room.sum()))
        layers[layer].append(int(column))
    for l in range(mb):
        free = [c for c in range(nb) if c not in layers[l]]
        extra = rng.choice(free, size=degrees[l] - len(layers[l]), replace=False)
        layers[l] += [int(c) for c in extra]

    table = []
    for layer in layers:
        order = rng.permutation(len(layer))
        for position, index in enumerate(order):
            table.append((layer[index], _pick_shift(rng, z), position == len(layer) - 1))
    return Code(z, nb, mb, p, table)


def break_rule(rng, code, rule, lanes=LANES):
    """(z, nb, mb, p, entries) made from a legal code so that rule is the first one broken.

    Every field fits its register field. Raises ValueError when the code leaves no room to
    break that rule alone (rule 2 needs nb below 32, rule 4 needs nb above 24).
    """
    z, nb, mb, p = code.descriptor()
    table = list(code.entries)
    layers = code.layers

    if rule == RULE_DESCRIPTOR:
        options = [("z", 0), ("nb", 1), ("nb", MAX_COLUMNS + 1), ("mb", 0), ("mb", nb),
                   ("mb", MAX_LAYERS + 1)]
        if lanes < 127:
            options.append(("z", lanes + 1))
        if nb - mb <= MAX_PUNCTURED:
            options.append(("p", nb - mb))
        name, value = options[int(rng.integers(len(options)))]
        z, nb, mb, p = [value if key == name else old
                        for key, old in zip(("z", "nb", "mb", "p"), (z, nb, mb, p))]
    elif rule == RULE_COLUMN:
        if nb >= MAX_COLUMNS:
            raise ValueError("no column number above nb fits the field")
        index = int(rng.integers(len(table)))
        table[index] = (int(rng.integers(nb, MAX_COLUMNS)),) + table[index][1:]
    elif rule == RULE_SHIFT:
        index = int(rng.integers(len(table)))
        column, _, last = table[index]
        table[index] = (column, int(rng.integers(z, 128)), last)
    elif rule == RULE_DEGREE_HIGH:
        if nb <= MAX_DEGREE:
            raise ValueError("a layer of 25 distinct columns needs nb above 24")
        columns = rng.choice(nb, size=MAX_DEGREE + 1, replace=False)
        table = [(int(c), int(rng.integers(z)), False) for c in columns]
        table[-1] = table[-1][:2] + (bool(rng.integers(2)),)
    elif rule == RULE_REPEAT:
        layer = layers[int(rng.integers(len(layers)))]
        target = layer[int(rng.integers(1, len(layer)))]
        source = layer[int(rng.integers(0, layer.index(target)))]
        table[target] = (table[source][0],) + table[target][1:]
    elif rule == RULE_ENTRIES:
        while len(table) <= MAX_ENTRIES:
            table += [code.entries[e] for e in layers[int(rng.integers(len(layers)))]]
    elif rule == RULE_DEGREE_LOW:
        first = layers[int(rng.integers(len(layers)))][0]
        table.insert(first, (int(rng.integers(nb)), int(rng.integers(z)), True))
    elif rule == RULE_OPEN:
        if rng.random() < 0.3:
            table = []
        else:
            table[-1] = table[-1][:2] + (False,)
    elif rule == RULE_LAYERS:
        if mb > 1 and rng.random() < 0.5:
            table = table[:layers[-1][0]]
        else:
            others = [m for m in range(1, min(MAX_LAYERS, nb - 1) + 1)
                      if m != mb and p < nb - m]
            if not others:
                raise ValueError("no other legal layer count")
            mb = int(rng.choice(others))
    elif rule == RULE_UNUSED:
        if nb >= MAX_COLUMNS:
            raise ValueError("no room for an unused column")
        nb += 1
    else:
        raise ValueError(f"no rule {rule}")

    if check(z, nb, mb, p, table, lanes)[1] != rule:
        raise ValueError(f"rule {rule} could not be broken alone on this code")
    return z, nb, mb, p, table


def save_code(code, path, comment=None):
    """Text form: '#' comments, the descriptor lines, then 'column shift last' per entry."""
    lines = [f"# {line}" for line in (comment or "").splitlines()]
    lines += [f"z {code.z}", f"nb {code.nb}", f"mb {code.mb}", f"p {code.p}"]
    for column, shift, last in code.entries:
        lines.append(f"{column} {shift} {int(last)}")
        if last:
            lines.append("")
    Path(path).write_text("\n".join(lines).rstrip("\n") + "\n")


def load_code(path):
    fields, entries = {}, []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] in ("z", "nb", "mb", "p") and len(words) == 2:
            fields[words[0]] = int(words[1])
        elif len(words) == 3:
            entries.append(tuple(int(w) for w in words))
        else:
            raise ValueError(f"{path}:{number}: cannot parse '{raw}'")
    missing = {"z", "nb", "mb", "p"} - set(fields)
    if missing:
        raise ValueError(f"{path}: no {', '.join(sorted(missing))} line")
    return Code(fields["z"], fields["nb"], fields["mb"], fields["p"], entries)


def reference_code(rate):
    """The committed reference code of rate '1/2', '2/3', '3/4' or '5/6'."""
    return load_code(REFERENCE_DIR / REFERENCE_FILES[rate])
