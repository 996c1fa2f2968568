#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "ldpc" / "model"))

from gr_ldpc_model.codes import (REFERENCE_DIR, REFERENCE_FILES, Code, check,  # noqa: E402
                                 save_code, VALID)

Z = 96
COLUMNS = 24
SEED = 2026
ATTEMPTS = 200

# rate: (layers, {information column degree: columns})
RATES = {
    "1/2": (12, {3: 7, 6: 5}),
    "2/3": (8, {3: 11, 6: 5}),
    "3/4": (6, {3: 14, 6: 4}),
    "5/6": (4, {3: 9, 4: 11}),
}


def parity_part(mb, kb, first_shift):
    """Dual-diagonal parity columns as {(layer, column): shift}.

    The first parity column has weight 3 with equal shifts in the first and last layer, so
    the sum of all layers leaves it the identity and the parity part stays invertible.
    """
    blocks = {(0, kb): first_shift, (mb // 2 - 1, kb): 0, (mb - 1, kb): first_shift}
    for j in range(1, mb):
        blocks[(j - 1, kb + j)] = 0
        blocks[(j, kb + j)] = 0
    return blocks


def information_rows(rng, mb, degrees, capacity):
    """Rows of each information column, filling each layer to its capacity."""
    capacity = list(capacity)
    pairs = np.zeros((mb, mb), dtype=int)
    rows = [None] * len(degrees)
    for column in sorted(range(len(degrees)), key=lambda c: -degrees[c]):
        chosen = []
        for _ in range(degrees[column]):
            candidates = [l for l in range(mb) if l not in chosen and capacity[l] > 0]
            if not candidates:
                return None
            noise = rng.random(mb)
            best = min(candidates, key=lambda l: (-capacity[l], pairs[l, chosen].sum(), noise[l]))
            chosen.append(best)
            capacity[best] -= 1
        for a in chosen:
            for b in chosen:
                if a != b:
                    pairs[a, b] += 1
        rows[column] = sorted(chosen)
    return rows if not any(capacity) else None


def closes_four_cycle(blocks, layer, column, shift):
    for (other_layer, other_column), other_shift in blocks.items():
        if other_column != column or other_layer == layer:
            continue
        for (l, c), s in blocks.items():
            if l != layer or c == column or (other_layer, c) not in blocks:
                continue
            delta = shift - s + blocks[(other_layer, c)] - other_shift
            if delta % Z == 0:
                return True
    return False


def assign_shifts(rng, blocks, information):
    for layer, column in information:
        for _ in range(ATTEMPTS):
            shift = int(rng.integers(Z))
            if not closes_four_cycle(blocks, layer, column, shift):
                blocks[(layer, column)] = shift
                break
        else:
            return False
    return True


def layer_order(blocks, mb):
    """Entries per layer: columns the next layer shares first, the previous layer's last."""
    members = [{c for (l, c) in blocks if l == layer} for layer in range(mb)]
    table = []
    for layer in range(mb):
        following = members[(layer + 1) % mb]
        preceding = members[(layer - 1) % mb]
        columns = sorted(members[layer],
                         key=lambda c: ((c in preceding) - (c in following), c))
        for position, column in enumerate(columns):
            table.append((column, blocks[(layer, column)], position == len(columns) - 1))
    return table


def make_code(rate, seed):
    mb, distribution = RATES[rate]
    kb = COLUMNS - mb
    rng = np.random.default_rng(seed)
    degrees = [d for d, count in sorted(distribution.items()) for _ in range(count)]
    assert len(degrees) == kb

    for _ in range(ATTEMPTS):
        first_shift = int(rng.integers(1, Z))
        blocks = parity_part(mb, kb, first_shift)

        # layer degrees as even as the total allows
        total = sum(degrees) + len(blocks)
        layer_degree = [total // mb] * mb
        for layer in rng.choice(mb, size=total % mb, replace=False):
            layer_degree[layer] += 1
        parity_weight = [sum(1 for (l, _) in blocks if l == layer) for layer in range(mb)]
        capacity = [d - w for d, w in zip(layer_degree, parity_weight)]

        rows = information_rows(rng, mb, list(rng.permutation(degrees)), capacity)
        if rows is None:
            continue
        information = [(layer, column) for column in range(kb) for layer in rows[column]]
        information = [information[i] for i in rng.permutation(len(information))]
        if not assign_shifts(rng, blocks, information):
            continue

        code = Code(Z, COLUMNS, mb, 0, layer_order(blocks, mb))
        assert check(*code.descriptor(), code.entries) == (VALID, 0)
        if code.girth_above_4():
            return code
    raise RuntimeError(f"no rate-{rate} code without 4-cycles in {ATTEMPTS} attempts")


def main():
    parser = argparse.ArgumentParser(description="Build the LDPC decoder's reference codes")
    parser.add_argument("--seed", type=int, default=SEED)
    parser.add_argument("--out", type=Path, default=REFERENCE_DIR)
    args = parser.parse_args()

    args.out.mkdir(parents=True, exist_ok=True)
    for index, rate in enumerate(RATES):
        code = make_code(rate, args.seed + index)
        degrees = [len(layer) for layer in code.layers]
        comment = (f"Rate-{rate} reference code, generated by dv/ldpc/gen/make_codes.py "
                   f"--seed {args.seed}.\nDo not edit.")
        save_code(code, args.out / REFERENCE_FILES[rate], comment)
        print(f"rate {rate}: Z {code.z}, {code.mb} x {code.nb} blocks, {len(code.entries)} "
              f"entries, layer degrees {min(degrees)} .. {max(degrees)}, no 4-cycles")


if __name__ == "__main__":
    main()
