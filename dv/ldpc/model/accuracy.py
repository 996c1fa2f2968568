#!/usr/bin/env python3
import argparse
import itertools
import json
import math
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gr_ldpc_model import Encoder, decode, float_decode, noisy_frame, reference_code  # noqa: E402

# Target of the specification
FER_TARGET = 0.01
GAP_LIMIT_DB = 0.3

ITERATIONS = 8
CHUNK = 50  # frames a work item; each item has its own seed, so results do not depend on --jobs
SWEEP_SCALES = (10, 11, 12, 13, 14, 15, 16)
SWEEP_OFFSETS = (0, 1, 2, 3, 4)


def parse_args():
    parser = argparse.ArgumentParser(description="Accuracy of the LDPC decoder's bit-exact model")
    parser.add_argument("--frames", type=int, default=1000, help="frames a point")
    parser.add_argument("--sweep-frames", type=int, default=200,
                        help="frames a point of the scale and offset sweep")
    parser.add_argument("--sweep-ebn0", type=float, nargs="+", default=[1.75, 2.0],
                        help="Eb/N0 points of the sweep (rate 1/2)")
    parser.add_argument("--ebn0", type=float, nargs="+",
                        default=[1.25, 1.5, 1.625, 1.75, 1.875, 2.0, 2.125, 2.25, 2.5],
                        help="Eb/N0 points of the rate-1/2 curves")
    parser.add_argument("--ebn0-high", type=float, nargs="+",
                        default=[3.0, 3.25, 3.375, 3.5, 3.625, 3.75, 3.875, 4.0, 4.25],
                        help="Eb/N0 points of the rate-5/6 curves")
    parser.add_argument("--scale", type=int, help="skip the sweep and use this scale")
    parser.add_argument("--offset", type=int, help="skip the sweep and use this offset")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--quick", action="store_true", help="a short run of every part")
    parser.add_argument("--out", type=Path, help="figures as JSON")
    args = parser.parse_args()
    if args.quick:
        args.frames = min(args.frames, 100)
        args.sweep_frames = min(args.sweep_frames, 50)
    if (args.scale is None) != (args.offset is None):
        parser.error("give both --scale and --offset, or neither")
    return args


ENCODERS = {}


def frame_errors(item):
    """Frame errors of CHUNK frames: one count for each (scale, offset) and, if asked, float."""
    rate, ebn0, settings, with_float, frames, seed = item
    if rate not in ENCODERS:
        code = reference_code(rate)
        ENCODERS[rate] = (code, Encoder(code))
    code, encoder = ENCODERS[rate]
    rng = np.random.default_rng(seed)
    fixed = [0] * len(settings)
    floating = 0
    for _ in range(frames):
        word = encoder.random_codeword(rng)
        soft, llr = noisy_frame(rng, code, word, ebn0_db=ebn0)
        info = word[:code.k]
        for index, (scale, offset) in enumerate(settings):
            result = decode(code, soft, ITERATIONS, False, scale, offset)
            fixed[index] += bool((result.bits != info).any())
        if with_float:
            floating += bool((float_decode(code, llr, ITERATIONS).bits != info).any())
    return fixed, floating


def run_points(pool, rate, points, settings, with_float, frames, seed):
    """{ebn0: (fixed error counts by setting, float errors)} over frames a point."""
    items, keys = [], []
    for point, ebn0 in enumerate(points):
        for chunk, start in enumerate(range(0, frames, CHUNK)):
            child = np.random.SeedSequence([seed, int(rate.replace("/", "")), point, chunk])
            items.append((rate, ebn0, settings, with_float, min(CHUNK, frames - start),
                          child.generate_state(1)[0]))
            keys.append(ebn0)
    totals = {ebn0: ([0] * len(settings), 0) for ebn0 in points}
    for ebn0, (fixed, floating) in zip(keys, pool.map(frame_errors, items)):
        old_fixed, old_float = totals[ebn0]
        totals[ebn0] = ([a + b for a, b in zip(old_fixed, fixed)], old_float + floating)
    return totals


def crossing(points, fers, frames):
    """Eb/N0 at FER_TARGET, log-linear between the points that bracket it, or None."""
    floor = 0.5 / frames
    for (x0, f0), (x1, f1) in zip(zip(points, fers), zip(points[1:], fers[1:])):
        if f0 >= FER_TARGET > f1:
            y0, y1 = math.log10(max(f0, floor)), math.log10(max(f1, floor))
            return x0 + (math.log10(FER_TARGET) - y0) * (x1 - x0) / (y1 - y0)
    return None


def curves(pool, rate, points, setting, frames, seed):
    totals = run_points(pool, rate, points, [setting], True, frames, seed)
    fixed = [totals[x][0][0] / frames for x in points]
    floating = [totals[x][1] / frames for x in points]
    print(f"\nRate {rate}, scale {setting[0]}/16, offset {setting[1]}, {frames} frames a point")
    print(f"{'Eb/N0 dB':>9} {'FER bit-exact':>14} {'FER float SP':>13}")
    for x, a, b in zip(points, fixed, floating):
        print(f"{x:9.3f} {a:14.4f} {b:13.4f}")
    at_fixed = crossing(points, fixed, frames)
    at_float = crossing(points, floating, frames)
    gap = None if at_fixed is None or at_float is None else at_fixed - at_float
    for name, value in (("bit-exact", at_fixed), ("float SP", at_float)):
        shown = "not reached" if value is None else f"{value:.2f} dB"
        print(f"  Eb/N0 at 1 % FER, {name}: {shown}")
    print("  gap: " + ("not measured" if gap is None else f"{gap:.2f} dB"))
    return dict(rate=rate, scale=setting[0], offset=setting[1], frames=frames, ebn0=points,
                fer_fixed=fixed, fer_float=floating, ebn0_fixed=at_fixed, ebn0_float=at_float,
                gap_db=gap)


def sweep(pool, args):
    settings = list(itertools.product(SWEEP_SCALES, SWEEP_OFFSETS))
    totals = run_points(pool, "1/2", args.sweep_ebn0, settings, False, args.sweep_frames,
                        args.seed + 1)
    errors = [sum(totals[x][0][i] for x in args.sweep_ebn0) for i in range(len(settings))]
    print(f"Sweep: rate 1/2, Eb/N0 {', '.join(f'{x:.2f}' for x in args.sweep_ebn0)} dB, "
          f"{args.sweep_frames} frames a point, frame errors summed")
    print("scale " + " ".join(f"{'off ' + str(o):>6}" for o in SWEEP_OFFSETS))
    for scale in SWEEP_SCALES:
        row = [errors[settings.index((scale, o))] for o in SWEEP_OFFSETS]
        print(f"{scale:5d} " + " ".join(f"{e:6d}" for e in row))
    # fewest errors; a tie goes to the smaller offset, then the larger scale
    best = min(range(len(settings)),
               key=lambda i: (errors[i], settings[i][1], -settings[i][0]))
    return settings[best], dict(zip([f"{s}/{o}" for s, o in settings], errors))


def main():
    args = parse_args()
    start = time.time()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        if args.scale is None:
            setting, sweep_errors = sweep(pool, args)
        else:
            setting, sweep_errors = (args.scale, args.offset), None
        print(f"Recommended setting: scale {setting[0]}/16, offset {setting[1]}")
        half = curves(pool, "1/2", args.ebn0, setting, args.frames, args.seed)
        high = curves(pool, "5/6", args.ebn0_high, setting, args.frames, args.seed)

    print(f"\nSummary ({time.time() - start:.0f} s)")
    passed = half["gap_db"] is not None and half["gap_db"] <= GAP_LIMIT_DB
    for result in (half, high):
        gap = "not measured" if result["gap_db"] is None else f"{result['gap_db']:.2f} dB"
        print(f"  rate {result['rate']}: gap at 1 % FER {gap}")
    print(f"  rate-1/2 target: gap at most {GAP_LIMIT_DB} dB: {'met' if passed else 'NOT MET'}")
    if args.out:
        args.out.write_text(json.dumps(dict(setting=setting, sweep=sweep_errors, rate_1_2=half,
                                            rate_5_6=high), indent=2))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
