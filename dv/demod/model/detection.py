#!/usr/bin/env python3
import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import accuracy  # noqa: E402
from accuracy import (DETECT_ESN0_DB, DETECT_RATE, HALF_WINDOW, SEGMENTS,  # noqa: E402
                      burst_in_noise, settings_for)
from gr_dmd_model import QPSK, AcqRequest, acquire  # noqa: E402
from gr_dmd_model import acq  # noqa: E402

RECOMMENDED_THRESHOLD = 1152


def parse_args():
    parser = argparse.ArgumentParser(
        description="Missed and false detections of the bit-exact acquisition, a burst found "
                    "more than one sample from its true start counted as missed")
    parser.add_argument("--threshold", type=int, default=RECOMMENDED_THRESHOLD,
                        help="THRESHOLD register")
    parser.add_argument("--trials", type=int, default=10000,
                        help="bursts, and as many noise-only windows")
    parser.add_argument("--noise-shift", type=int, default=10, help="CTRL.NOISE_SHIFT")
    parser.add_argument("--corr-shift", type=int, default=acq.CORR_SHIFT,
                        help="bits the metric drops from each rail of the segment correlations "
                             "(0 for the full width)")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sweep", type=int, nargs="+", default=[],
                        help="further THRESHOLD values to list the rates of")
    return parser.parse_args()


def trial_task(task):
    """Per trial the largest THRESHOLD that still detects, and for bursts the timing error."""
    seed, chunk, count = task
    rng = np.random.default_rng([seed, 1, chunk])
    settings = settings_for(rng, threshold=0)
    limits = {"burst": [], "noise": []}
    errors = []
    for trial in range(2 * count):
        present = trial % 2 == 0
        burst, _, entry, filtered, floor = burst_in_noise(rng, settings, QPSK, 32,
                                                          DETECT_ESN0_DB, present=present)
        request = AcqRequest.from_entry(entry, settings)
        response = acquire(filtered, request, settings, floor)

        # metric x 2^17 > R N P holds for every R up to this limit
        product = floor * 8 * SEGMENTS
        limit = ((response.metric << 17) - 1) // product if product else 1 << 40
        limits["burst" if present else "noise"].append(limit)
        if present:
            found = response.position + response.fraction / 65536 - request.centre
            errors.append(found - burst.timing)
    return limits, errors


def main():
    args = parse_args()
    accuracy.RUN.update(noise_shift=args.noise_shift)
    acq.CORR_SHIFT = args.corr_shift
    wall = time.time()

    # the chunks of the accuracy run, so that one seed draws the same trials
    chunks = max(1, min(50, args.trials // 100))
    counts = [args.trials // chunks + (i < args.trials % chunks) for i in range(chunks)]
    tasks = [(args.seed, i, count) for i, count in enumerate(counts)]
    if args.jobs > 1:
        with ProcessPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(trial_task, tasks))
    else:
        results = [trial_task(task) for task in tasks]

    bursts = np.concatenate([np.array(r[0]["burst"], dtype=np.int64) for r in results])
    noise = np.concatenate([np.array(r[0]["noise"], dtype=np.int64) for r in results])
    errors = np.concatenate([np.array(r[1], dtype=np.float64) for r in results])
    off_peak = np.abs(errors) > 1.0

    def rates(threshold):
        found = bursts >= threshold
        return (float(np.mean(~found | off_peak)), int(np.sum(found & off_peak)),
                int(np.sum(~found)), float(np.mean(noise >= threshold)))

    missed, off_count, below, false = rates(args.threshold)
    good = [r for r in range(256, 8193, 16)
            if rates(r)[0] <= DETECT_RATE and rates(r)[3] <= DETECT_RATE]
    worst = np.sort(np.abs(errors[bursts >= args.threshold]))[::-1][:5]

    print(f"Detection: QPSK preamble of {8 * SEGMENTS} symbols, window +-{HALF_WINDOW} symbols, "
          f"Es/N0 = {DETECT_ESN0_DB} dB, {len(bursts)} bursts and {len(noise)} noise-only "
          f"windows, seed {args.seed}, NOISE_SHIFT {args.noise_shift}, metric from correlations "
          f"rounded by {args.corr_shift} bits")
    print(f"  THRESHOLD {args.threshold}: missed {missed:.2e} ({below} below the threshold, "
          f"{off_count} detected more than one sample off), false {false:.2e} "
          f"(targets {DETECT_RATE:.0e} each)")
    print(f"  largest timing errors of detected bursts (samples): "
          f"{', '.join(f'{value:.2f}' for value in worst)}")
    for threshold in args.sweep:
        sweep_missed, sweep_off, _, sweep_false = rates(threshold)
        print(f"  THRESHOLD {threshold}: missed {sweep_missed:.2e} ({sweep_off} off), "
              f"false {sweep_false:.2e}")
    if good:
        print(f"  settings meeting both on this sample: {good[0]} .. {good[-1]} (steps of 16)")
    else:
        print("  no setting from 256 to 8192 meets both on this sample")
    passed = missed <= DETECT_RATE and false <= DETECT_RATE
    print(f"wall time {time.time() - wall:.0f} s")
    print("PASS" if passed else "FAIL")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
