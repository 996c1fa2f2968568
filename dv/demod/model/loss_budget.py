#!/usr/bin/env python3
import argparse
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from accuracy import (BER_SYMBOLS, BER_TARGET, CODE, RUN, burst_in_noise,  # noqa: E402
                      log_crossing, run_tasks, settings_for, theory_esn0)
from gr_dmd_model import (PSK8, QPSK, AcqRequest, TrackStart, acquire, ideal_soft,  # noqa: E402
                          mf_gain, soft_values, track)
from gr_model import PAYLOAD, decode, depuncture, job_setup, mother_codeword, puncture  # noqa: E402

ESTIMATES = ("timing", "freq", "phase", "gain")

# name, estimates replaced by their true values, loops held
CASES = (
    ("as built", (), ()),
    ("true timing", ("timing",), ()),
    ("true start frequency", ("freq",), ()),
    ("true start phase", ("phase",), ()),
    ("true gain", ("gain",), ()),
    ("all four true", ESTIMATES, ()),
    ("timing loop frozen", (), ("timing",)),
    ("phase loop frozen", (), ("phase",)),
    ("all true, timing loop frozen", ESTIMATES, ("timing",)),
    ("all true, phase loop frozen", ESTIMATES, ("phase",)),
    ("all true, both loops frozen", ESTIMATES, ("timing", "phase")),
)


def parse_args():
    parser = argparse.ArgumentParser(description="Loss budget of the demodulator's estimates "
                                     "and loops on the bit-exact model")
    parser.add_argument("--frames", type=int, default=200, help="coded frames a point")
    parser.add_argument("--esn0", type=float, nargs="+",
                        default=[1.2, 1.6, 2.0, 2.5, 3.0, 4.0, 5.0])
    parser.add_argument("--ber-bursts", type=int, default=40, help="8PSK bursts a point")
    parser.add_argument("--cases", nargs="+", type=int, help="rows of the table to run")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--set", nargs="+", default=[], metavar="FIELD=VALUE",
                        help="register settings that differ from the recommended ones, by "
                        "their Settings names (phase_soft=0)")
    return parser.parse_args()


def true_start(burst, settings):
    """The tracker's start states at the true values of the channel, at their full width."""
    position = burst.start + 16 + burst.timing
    amplitude = (1024 * 10 ** (burst.power_db / 20) / math.sqrt(2)
                 * mf_gain(settings.mf_coef, settings.mf_shift))
    return {
        "position": int(math.floor(position)),
        "mu": int((position % 1) * 2 ** 24),
        "freq": int(round(burst.freq * 2 ** 24)),
        "phi": int(round(burst.phase * 2 ** 24)) % 2 ** 24,
        "gain": min(65535, int(round(2 ** 20 / amplitude))),
        "integrator": int(round((burst.spacing - 2) * 2 ** 24)),
    }


def demodulate(burst, entry, filtered, floor, settings, case):
    """Soft values of the burst under one case of the table, or None when it is missed."""
    _, replaced, frozen = case
    response = acquire(filtered, AcqRequest.from_entry(entry, settings), settings, floor)
    if not response.detected:
        return None
    start = TrackStart.from_response(response, entry, settings)
    truth = true_start(burst, settings)
    initial = {}
    if "timing" in replaced:
        start.position = truth["position"]
        initial["mu"] = truth["mu"]
        if "timing" in frozen:
            initial["integrator"] = truth["integrator"]
    if "freq" in replaced:
        initial["freq"] = truth["freq"]
    if "phase" in replaced:
        initial["phi"] = truth["phi"]
    if "gain" in replaced:
        initial["gain"] = truth["gain"]
    tracked = track(filtered, start, settings, initial=initial, frozen=frozen)
    return soft_values(tracked.symbols, entry.modulation, entry.llr_scale)


def fer_task(task):
    seed, index, esn0_db, frames, cases = task
    rng = np.random.default_rng([seed, 3, index])
    settings = settings_for(rng)
    setup = job_setup(CODE, PAYLOAD)
    n = CODE["n"]
    llr_scale = int(min(255, max(1, round(4 * 10 ** (esn0_db / 10)))))
    bits = rng.integers(0, 2, size=(frames, 2 * n)).astype(np.uint8)
    sent = puncture(mother_codeword(bits, (setup.pi, setup.swap)), CODE["mask"],
                    CODE["mask_len"])
    soft = {case: np.zeros(sent.shape, np.int8) for case in cases + ["ideal"]}
    for frame in range(frames):
        burst, samples, entry, filtered, floor = burst_in_noise(
            rng, settings, QPSK, sent.shape[1] // 2, esn0_db, bits=sent[frame],
            llr_scale=llr_scale)
        for case in cases:
            values = demodulate(burst, entry, filtered, floor, settings, CASES[case])
            if values is not None:
                soft[case][frame] = values
        soft["ideal"][frame] = ideal_soft(samples, burst, llr_scale)
    errors = {}
    for case, values in soft.items():
        decoded = decode(depuncture(values, n, CODE["mask"], CODE["mask_len"]), setup,
                         record=False).bits
        errors[case] = int((decoded != bits).any(axis=1).sum())
    return esn0_db, errors, frames


def ber_task(task):
    seed, index, esn0_db, count, cases = task
    rng = np.random.default_rng([seed, 2, PSK8, index])
    settings = settings_for(rng)
    errors = {case: 0 for case in cases}
    total = 0
    for _ in range(count):
        burst, samples, entry, filtered, floor = burst_in_noise(rng, settings, PSK8,
                                                                BER_SYMBOLS, esn0_db)
        total += burst.bits.size
        for case in cases:
            values = demodulate(burst, entry, filtered, floor, settings, CASES[case])
            if values is None:
                errors[case] += burst.bits.size // 2
            else:
                errors[case] += int(((values > 0).astype(int) != burst.bits).sum())
    return esn0_db, errors, total


def main():
    args = parse_args()
    for item in args.set:
        name, value = item.split("=")
        RUN[name] = int(value)
    cases = args.cases if args.cases else list(range(len(CASES)))
    wall = time.time()

    # coded frame error rate
    points = sorted(args.esn0)
    chunk = 50
    tasks = [(args.seed, i * 1000 + first, point, min(chunk, args.frames - first), cases)
             for i, point in enumerate(points) for first in range(0, args.frames, chunk)]
    fer_rows = run_tasks(fer_task, tasks, args.jobs)
    rates = {}
    for case in cases + ["ideal"]:
        rates[case] = [sum(r[1][case] for r in fer_rows if r[0] == p)
                       / sum(r[2] for r in fer_rows if r[0] == p) for p in points]
    zero = 0.5 / args.frames
    ideal_x = log_crossing(points, rates["ideal"], 0.01, zero=zero)

    # 8PSK uncoded bit error rate
    anchor = theory_esn0(PSK8)
    offsets = (-0.3, 0.0, 0.3, 0.6, 0.9, 1.2)
    tasks = [(args.seed, i, round(anchor + offset, 2), args.ber_bursts, cases)
             for i, offset in enumerate(offsets)]
    ber_rows = sorted(run_tasks(ber_task, tasks, args.jobs), key=lambda r: r[0])
    ber_points = [r[0] for r in ber_rows]

    settings_text = ", ".join(f"{k} {v}" for k, v in sorted(RUN.items()))
    print(f"Loss budget, seed {args.seed}, {args.frames} coded frames a point at "
          f"{', '.join(f'{p:g}' for p in points)} dB, {args.ber_bursts} 8PSK bursts of "
          f"{BER_SYMBOLS} symbols a point, {settings_text}")
    ideal_text = f"{ideal_x:.2f} dB" if ideal_x is not None else "not crossed"
    print(f"Ideal receiver: 1 % FER at {ideal_text}, 8PSK theory 1e-2 at {anchor:.2f} dB")
    print(f"  {'case':<32} {'FER at 2.0 dB':>13} {'coded gap dB':>13} {'8PSK loss dB':>13}")
    at_two = points.index(2.0) if 2.0 in points else None
    for case in cases:
        model_x = log_crossing(points, rates[case], 0.01, zero=zero)
        if model_x is None:
            gap = f"> {points[-1] - ideal_x:.2f}" if ideal_x is not None else "n/a"
        else:
            gap = f"{model_x - ideal_x:.2f}" if ideal_x is not None else "n/a"
        ber = [r[1][case] / r[2] for r in ber_rows]
        crossing = log_crossing(ber_points, ber, BER_TARGET)
        loss = f"{crossing - anchor:.2f}" if crossing is not None else "no crossing"
        fer_two = f"{rates[case][at_two]:.3f}" if at_two is not None else "-"
        print(f"  {CASES[case][0]:<32} {fer_two:>13} {gap:>13} {loss:>13}")
    print(f"wall time {time.time() - wall:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
