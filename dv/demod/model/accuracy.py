#!/usr/bin/env python3
import argparse
import math
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "model"))

from gr_dmd_model import (DETECTED, PSK8, QAM16, QPSK,  # noqa: E402
                          RECOMMENDED_LOOPS, AcqRequest, PlanEntry, acquire, channel_samples,
                          constellation, demodulate_burst, example_settings, ideal_soft,
                          matched_filter, noise_db_for, noise_floor_run, random_burst,
                          recommended_mf_shift, region, settled_floor)
from gr_model import (PAYLOAD, decode, depuncture, job_setup, mother_codeword,  # noqa: E402
                      puncture)

# Targets of the specification
FER_TARGET = 0.01
FER_GAP_DB = 0.5
BER_TARGET = 0.01
BER_LOSS_DB = {QPSK: 0.3, PSK8: 0.5, QAM16: 0.8}
DETECT_ESN0_DB = 1.0
DETECT_RATE = 1e-3

NAMES = {QPSK: "QPSK", PSK8: "8PSK", QAM16: "16QAM"}
SEGMENTS = 4  # 32-symbol preamble
HALF_WINDOW = 8
LEAD = 3072  # noise samples averaged into the floor ahead of the region
POWER_RANGE_DB = 24.0
BER_SYMBOLS = 1024
CODE = dict(n=424, p0=11, p1=6, p2=8, p3=2, mask=0x5D7, mask_len=12, iterations=6, scale=16,
            windows=8, log_map=1, crc_mode=0, early_stop=0)


def parse_args():
    parser = argparse.ArgumentParser(description="Accuracy of the demodulator's bit-exact model")
    parser.add_argument("--quick", action="store_true", help="a short run of every part")
    parser.add_argument("--parts", nargs="+", default=["detect", "ber", "fer"],
                        choices=["detect", "ber", "fer"])
    parser.add_argument("--threshold", type=int, default=1152, help="THRESHOLD register")
    parser.add_argument("--detect-trials", type=int, default=10000)
    parser.add_argument("--ber-bursts", type=int, default=40, help="bursts a point")
    parser.add_argument("--frames", type=int, default=1000, help="frames a point")
    parser.add_argument("--esn0", type=float, nargs="+",
                        default=[round(0.8 + 0.2 * i, 1) for i in range(10)] + [3.0, 3.5, 4.0, 5.0],
                        help="Es/N0 points of the coded run (equal to Eb/N0 at rate 1/2)")
    parser.add_argument("--timing-loop", type=int, nargs=2, metavar=("KP", "KI"),
                        default=[RECOMMENDED_LOOPS["timing_kp"], RECOMMENDED_LOOPS["timing_ki"]])
    parser.add_argument("--phase-loop", type=int, nargs=2, metavar=("KP", "KI"),
                        default=[RECOMMENDED_LOOPS["phase_kp"], RECOMMENDED_LOOPS["phase_ki"]])
    parser.add_argument("--phase-limit", type=int, default=RECOMMENDED_LOOPS["phase_limit"],
                        help="PHASE_LOOP.LIMIT")
    parser.add_argument("--phase-soft", type=int, default=RECOMMENDED_LOOPS["phase_soft"],
                        help="PHASE_LOOP.SOFT")
    parser.add_argument("--noise-shift", type=int, default=10, help="CTRL.NOISE_SHIFT")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()
    if args.quick:
        args.detect_trials = min(args.detect_trials, 400)
        args.ber_bursts = min(args.ber_bursts, 6)
        args.frames = min(args.frames, 60)
        args.esn0 = [1.2, 1.8, 2.4]
    return args


# Register settings of the run, set from the arguments before the workers are forked
RUN = dict(RECOMMENDED_LOOPS, threshold=1152, noise_shift=10)

# Figures of the summary, by part
FIGURES = {}


def settings_for(rng, **changes):
    settings = example_settings(rng, preamble_segments=(SEGMENTS,) * 4, **dict(RUN, **changes))
    return settings.copy(mf_shift=recommended_mf_shift(np.array(settings.mf_coef)))


def burst_in_noise(rng, settings, modulation, data_symbols, esn0_db, bits=None, present=True,
                   llr_scale=16):
    """One carrier's samples, filtered samples and floor: noise, then a burst.

    Frequency uniform over +-2 % of the symbol rate, carrier and timing phase random, the
    start anywhere in the window, clock offset uniform over +-100 ppm, power uniform over
    24 dB below the full scale. A burst that is not present leaves the same noise.
    """
    start = LEAD + 2 * HALF_WINDOW + 4 - 16
    burst = random_burst(rng, start, modulation=modulation, data_symbols=data_symbols,
                         preamble=settings.preamble(0),
                         timing=rng.uniform(-2 * HALF_WINDOW + 0.5, 2 * HALF_WINDOW - 0.5),
                         power_db=rng.uniform(-POWER_RANGE_DB, 0.0))
    if bits is not None:
        burst.bits = np.asarray(bits, dtype=np.int64)
    noise_db = noise_db_for(esn0_db, burst.power_db)
    length = start + 16 + 2 * (8 * SEGMENTS + data_symbols) + 4 * HALF_WINDOW + 64
    samples = channel_samples(length, [burst] if present else [], rng, noise_db=noise_db)
    entry = PlanEntry(start=start, half_window=HALF_WINDOW, preamble=0, modulation=modulation,
                      data_symbols=data_symbols, llr_scale=llr_scale)
    filtered = matched_filter(samples, settings.mf_coef, settings.mf_shift)
    floor = noise_floor(filtered, entry, settings, noise_db)
    return burst, samples, entry, filtered, floor


def noise_floor(filtered, entry, settings, noise_db):
    """The floor at the request: averaged over the samples ahead of the region.

    It starts from the value the average converges to, as on a carrier that has been running,
    so that it carries the average's own noise without the bias of a start from zero.
    """
    first = region(entry, settings)[0]
    start = settled_floor(settings.mf_coef, settings.mf_shift, noise_db)
    return noise_floor_run(filtered[:first], np.ones(first, bool), settings.noise_shift, start)


def run_tasks(function, tasks, jobs):
    if jobs <= 1:
        return [function(task) for task in tasks]
    with ProcessPoolExecutor(max_workers=jobs) as pool:
        return list(pool.map(function, tasks))


def log_crossing(points, rates, target, zero=None):
    """Where the rate falls through the target for the last time, log-interpolated.

    Taking the last crossing keeps a curve that rises again (lost bursts at a higher Es/N0)
    from passing on an early dip. A rate of zero counts as zero (half an error of the
    point's trials). None when the last point is still at or above the target.
    """
    above = [i for i, rate in enumerate(rates) if rate >= target]
    if not above or above[-1] == len(rates) - 1:
        return None
    i = above[-1]
    (x1, r1), (x2, r2) = (points[i], rates[i]), (points[i + 1], rates[i + 1])
    if r2 == 0:
        if zero is None:
            return None
        r2 = zero
    if r2 >= target:
        return x2
    return x1 + (math.log(target) - math.log(r1)) * (x2 - x1) / (math.log(r2) - math.log(r1))


# DETECTION

def detection_task(task):
    seed, chunk, count = task
    rng = np.random.default_rng([seed, 1, chunk])
    settings = settings_for(rng, threshold=0)
    limits = {"burst": [], "noise": []}
    offsets = []
    for trial in range(2 * count):
        present = trial % 2 == 0
        burst, _, entry, filtered, floor = burst_in_noise(rng, settings, QPSK, 32,
                                                          DETECT_ESN0_DB, present=present)
        request = AcqRequest.from_entry(entry, settings)
        response = acquire(filtered, request, settings, floor)
        # M0 x 2^17 > R N P holds exactly for every R up to this limit
        product = floor * 8 * SEGMENTS
        limit = (response.metric << 17) - 1
        limit = limit // product if product else (1 << 40)
        limits["burst" if present else "noise"].append(limit)
        if present:
            found = (response.position + response.fraction / 65536) - request.centre
            offsets.append(found - burst.timing)
    return limits, offsets


def detection(args):
    chunks = max(1, min(50, args.detect_trials // 100))
    counts = [args.detect_trials // chunks + (i < args.detect_trials % chunks)
              for i in range(chunks)]
    results = run_tasks(detection_task, [(args.seed, i, c) for i, c in enumerate(counts)],
                        args.jobs)
    bursts = np.concatenate([np.array(r[0]["burst"], dtype=np.int64) for r in results])
    noise = np.concatenate([np.array(r[0]["noise"], dtype=np.int64) for r in results])
    offsets = np.concatenate([np.array(r[1], dtype=np.float64) for r in results])
    # a burst detected more than one sample from its start counts as missed
    misplaced = np.abs(offsets) > 1.0
    threshold = args.threshold
    off_peak = int(np.sum((bursts >= threshold) & misplaced))
    missed = float(np.mean((bursts < threshold) | misplaced))
    false = float(np.mean(noise >= threshold))
    good = [r for r in range(256, 4097, 16)
            if np.mean((bursts < r) | misplaced) <= DETECT_RATE
            and np.mean(noise >= r) <= DETECT_RATE]
    lines = [f"Detection: QPSK preamble of 32 symbols, window +-{HALF_WINDOW} symbols, "
             f"Es/N0 = {DETECT_ESN0_DB} dB, {len(bursts)} bursts and {len(noise)} noise-only "
             f"windows, noise floor averaged over {LEAD} samples ahead of each region "
             f"(NOISE_SHIFT {RUN['noise_shift']}) from its settled value",
             f"  THRESHOLD {threshold}: missed {missed:.2e} ({int(np.sum(bursts < threshold))} "
             f"below the threshold and {off_peak} detected more than one sample from their "
             f"start, counted as missed), false {false:.2e} (targets {DETECT_RATE:.0e} each)"]
    found = (bursts >= threshold) & ~misplaced
    worst = np.sort(np.abs(offsets[bursts >= threshold]))[::-1][:5]
    lines.append(f"  largest timing errors of detected bursts (samples): "
                 f"{', '.join(f'{value:.2f}' for value in worst)}")
    if good:
        lines.append(f"  settings meeting both on this sample: {good[0]} .. {good[-1]} "
                     f"(steps of 16)")
    else:
        lines.append("  no setting from 256 to 4096 meets both on this sample")
    passed = missed <= DETECT_RATE and false <= DETECT_RATE
    FIGURES.update(missed=f"{missed:.2e} ({off_peak} of them off the peak)",
                   false=f"{false:.2e}", found=int(found.sum()))
    return lines, passed


# UNCODED BIT ERROR RATE

def theory_ber(modulation, esn0_db):
    """Bit error rate of the demapper's exact constellation with ideal decisions, numerically.

    Es is the channel's (a QPSK point's energy), so the constellations' slightly lower
    energies count against them as they do in the model.
    """
    points, bits = constellation(modulation)
    points = points.astype(np.float64)
    sigma = math.sqrt(131072.0 / (2.0 * 10 ** (esn0_db / 10.0)))
    limit = np.abs(points).max() + 8 * sigma
    grid = np.arange(-limit, limit + sigma / 25, sigma / 25)
    x, y = np.meshgrid(grid, grid)
    distance = (x[..., None] - points[:, 0]) ** 2 + (y[..., None] - points[:, 1]) ** 2
    nearest = distance.argmin(axis=-1)
    total = 0.0
    for point, label in zip(points, bits):
        weight = np.exp(-((x - point[0]) ** 2 + (y - point[1]) ** 2) / (2 * sigma ** 2))
        weight /= weight.sum()
        total += (weight * (bits[nearest] != label).sum(axis=-1)).sum() / bits.shape[1]
    return total / len(points)


def theory_esn0(modulation, target=BER_TARGET):
    low, high = -5.0, 25.0
    for _ in range(40):
        middle = (low + high) / 2
        if theory_ber(modulation, middle) > target:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def ber_task(task):
    seed, modulation, index, esn0_db, count = task
    rng = np.random.default_rng([seed, 2, modulation, index])
    settings = settings_for(rng)
    errors = {"model": 0, "ideal": 0}
    missed = lost = 0
    bits_total = 0
    for _ in range(count):
        burst, samples, entry, filtered, floor = burst_in_noise(rng, settings, modulation,
                                                                BER_SYMBOLS, esn0_db)
        result = demodulate_burst(samples, entry, settings, noise_floor=floor, filtered=filtered)
        bits_total += burst.bits.size
        ideal = ideal_soft(samples, burst, entry.llr_scale)
        ideal_errors = int(((ideal > 0).astype(int) != burst.bits).sum())
        errors["ideal"] += ideal_errors
        if result.result != DETECTED:
            missed += 1
            errors["model"] += burst.bits.size // 2
            continue
        burst_errors = int(((result.soft > 0).astype(int) != burst.bits).sum())
        errors["model"] += burst_errors
        lost += burst_errors > 3 * ideal_errors + 0.02 * burst.bits.size
    return modulation, esn0_db, errors, bits_total, missed, lost


def ber(args):
    lines = [f"Uncoded bit error rate: bursts of {BER_SYMBOLS} data symbols, {args.ber_bursts} "
             f"a point, offsets over the specification's ranges",
             "  (a burst is counted as lost when its errors exceed three times the ideal "
             "receiver's plus 2 % of its bits)"]
    passed = True
    tasks = []
    anchors = {}
    for modulation in (QPSK, PSK8, QAM16):
        anchors[modulation] = theory_esn0(modulation)
        for index, offset in enumerate((-0.3, 0.0, 0.3, 0.6, 0.9, 1.2)):
            tasks.append((args.seed, modulation, index, round(anchors[modulation] + offset, 2),
                          args.ber_bursts))
    results = run_tasks(ber_task, tasks, args.jobs)
    for modulation in (QPSK, PSK8, QAM16):
        rows = sorted(r for r in results if r[0] == modulation)
        points = [r[1] for r in rows]
        model = [r[2]["model"] / r[3] for r in rows]
        ideal = [r[2]["ideal"] / r[3] for r in rows]
        missed = sum(r[4] for r in rows)
        lost = sum(r[5] for r in rows)
        lines.append(f"  {NAMES[modulation]}: theory gives {BER_TARGET:.0e} at "
                     f"{anchors[modulation]:.2f} dB")
        lines.append(f"    {'Es/N0 dB':>8}  {'BER model':>10}  {'BER ideal':>10}  {'lost':>4}")
        for point, m, i, row in zip(points, model, ideal, rows):
            lines.append(f"    {point:8.2f}  {m:10.3e}  {i:10.3e}  {row[5]:4d}")
        model_x = log_crossing(points, model, BER_TARGET)
        ideal_x = log_crossing(points, ideal, BER_TARGET)
        target = BER_LOSS_DB[modulation]
        if model_x is None:
            lines.append(f"    FAIL: the model's rate does not cross {BER_TARGET:.0e} in the "
                         f"sweep ({missed} bursts not detected, {lost} lost)")
            FIGURES[f"loss {NAMES[modulation]}"] = "no crossing"
            passed = False
            continue
        loss = model_x - anchors[modulation]
        FIGURES[f"loss {NAMES[modulation]}"] = f"{loss:.2f} dB ({lost} bursts lost)"
        verdict = "PASS" if loss <= target else "FAIL"
        passed &= loss <= target
        ideal_text = f"{ideal_x - anchors[modulation]:.2f} dB" if ideal_x is not None else "n/a"
        lines.append(f"    {verdict}: loss {loss:.2f} dB against {target} dB (ideal receiver "
                     f"{ideal_text}, {missed} bursts not detected, {lost} lost)")
    return lines, passed


# CODED FRAME ERROR RATE

def fer_task(task):
    seed, index, esn0_db, frames = task
    rng = np.random.default_rng([seed, 3, index])
    settings = settings_for(rng)
    setup = job_setup(CODE, PAYLOAD)
    n = CODE["n"]
    # soft values near 8 LLR: the QPSK LLR of a rail is yI Es/N0 / 128 at the demapper's scale
    llr_scale = int(min(255, max(1, round(4 * 10 ** (esn0_db / 10)))))
    bits = rng.integers(0, 2, size=(frames, 2 * n)).astype(np.uint8)
    sent = puncture(mother_codeword(bits, (setup.pi, setup.swap)), CODE["mask"],
                    CODE["mask_len"])
    soft = {"model": np.zeros(sent.shape, np.int8), "ideal": np.zeros(sent.shape, np.int8)}
    missed = 0
    for frame in range(frames):
        burst, samples, entry, filtered, floor = burst_in_noise(
            rng, settings, QPSK, sent.shape[1] // 2, esn0_db, bits=sent[frame],
            llr_scale=llr_scale)
        result = demodulate_burst(samples, entry, settings, noise_floor=floor, filtered=filtered)
        if result.result == DETECTED:
            soft["model"][frame] = result.soft
        else:
            missed += 1
        soft["ideal"][frame] = ideal_soft(samples, burst, llr_scale)
    errors = {}
    for name, values in soft.items():
        decoded = decode(depuncture(values, n, CODE["mask"], CODE["mask_len"]), setup,
                         record=False).bits
        errors[name] = int((decoded != bits).any(axis=1).sum())
    return esn0_db, errors, frames, missed


def fer(args):
    points = sorted(args.esn0)
    chunk = 100
    tasks = []
    for index, point in enumerate(points):
        for first in range(0, args.frames, chunk):
            tasks.append((args.seed, index * 1000 + first, point, min(chunk, args.frames - first)))
    results = run_tasks(fer_task, tasks, args.jobs)
    lines = [f"Coded frame error rate: QPSK bursts of the decoder's rate-1/2 codeword at "
             f"N = {CODE['n']} (848 data symbols), log-MAP, {CODE['iterations']} iterations, "
             f"{args.frames} frames a point, the ideal receiver on the same samples",
             f"  {'Es/N0 dB':>8}  {'FER model':>10}  {'FER ideal':>10}  {'missed':>6}"]
    fer_model, fer_ideal = [], []
    for point in points:
        rows = [r for r in results if r[0] == point]
        frames = sum(r[2] for r in rows)
        fer_model.append(sum(r[1]["model"] for r in rows) / frames)
        fer_ideal.append(sum(r[1]["ideal"] for r in rows) / frames)
        lines.append(f"  {point:8.2f}  {fer_model[-1]:10.4f}  {fer_ideal[-1]:10.4f}  "
                     f"{sum(r[3] for r in rows):6d}")
    model_x = log_crossing(points, fer_model, FER_TARGET, zero=0.5 / args.frames)
    ideal_x = log_crossing(points, fer_ideal, FER_TARGET, zero=0.5 / args.frames)
    if model_x is None and ideal_x is not None:
        lines.append(f"  1% FER at {ideal_x:.2f} dB (ideal), the model stays above 1% up to "
                     f"{points[-1]:.2f} dB")
        lines.append(f"  FAIL: gap more than {points[-1] - ideal_x:.2f} dB against {FER_GAP_DB} dB")
        FIGURES["coded gap"] = f"more than {points[-1] - ideal_x:.2f} dB"
        return lines, False
    if model_x is None or ideal_x is None:
        lines.append(f"  FAIL: the sweep does not bracket the {FER_TARGET:.0%} crossing of both")
        FIGURES["coded gap"] = "not bracketed"
        return lines, False
    gap = model_x - ideal_x
    FIGURES["coded gap"] = f"{gap:.2f} dB"
    verdict = "PASS" if gap <= FER_GAP_DB else "FAIL"
    lines.append(f"  1% FER at {model_x:.2f} dB (model) and {ideal_x:.2f} dB (ideal)")
    lines.append(f"  {verdict}: gap {gap:.2f} dB against {FER_GAP_DB} dB")
    return lines, gap <= FER_GAP_DB


def main():
    args = parse_args()
    RUN.update(timing_kp=args.timing_loop[0], timing_ki=args.timing_loop[1],
               phase_kp=args.phase_loop[0], phase_ki=args.phase_loop[1],
               phase_limit=args.phase_limit, phase_soft=args.phase_soft,
               threshold=args.threshold, noise_shift=args.noise_shift)
    wall = time.time()
    lines = [f"Seed {args.seed}{', quick run' if args.quick else ''}, {args.jobs} workers, "
             f"TIMING_LOOP {tuple(args.timing_loop)}, PHASE_LOOP {tuple(args.phase_loop)} "
             f"LIMIT {args.phase_limit} SOFT {args.phase_soft}, "
             f"THRESHOLD {args.threshold}, NOISE_SHIFT {args.noise_shift}", ""]
    passed = True
    for part, function in (("detect", detection), ("ber", ber), ("fer", fer)):
        if part not in args.parts:
            lines.append(f"{part}: not run")
            continue
        part_lines, part_passed = function(args)
        lines.extend(part_lines + [""])
        passed &= part_passed
        print("\n".join(part_lines), flush=True)
    lines.append("Summary")
    for name in ("coded gap", "loss QPSK", "loss 8PSK", "loss 16QAM", "missed", "false"):
        lines.append(f"  {name + ':':<12} {FIGURES.get(name, 'not run')}")
    lines.append(f"wall time {time.time() - wall:.0f} s")
    complete = not args.quick and len(args.parts) == 3
    if not passed:
        verdict = "FAIL"
    elif complete:
        verdict = "PASS"
    else:
        verdict = "NOT JUDGED: a quick run or a run of some parts only"
    lines.append(verdict)
    text = "\n".join(lines)
    print(text)
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text + "\n")
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main())
