#!/usr/bin/env python3
import argparse
import math
import os
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gr_model import (PAYLOAD, decode, depuncture, float_decode, job_setup,  # noqa: E402
                      mother_codeword, puncture)

TARGET_FER = 0.01
REQUIRED_GAP_DB = 0.25
CHUNK = 250


def parse_args():
    parser = argparse.ArgumentParser(description="Frame error rate of the bit-exact model "
                                     "against the floating-point log-MAP decoder")
    parser.add_argument("--n", type=int, default=424)
    parser.add_argument("--perm", type=int, nargs=4, default=[11, 6, 8, 2],
                        metavar=("P0", "P1", "P2", "P3"))
    parser.add_argument("--mask", type=lambda text: int(text, 0), default=0x5D7)
    parser.add_argument("--mask-len", type=int, default=12)
    parser.add_argument("--iterations", type=int, default=6)
    parser.add_argument("--windows", type=int, default=8)
    parser.add_argument("--scale", type=int, default=16)
    parser.add_argument("--max-log", action="store_true")
    parser.add_argument("--frames", type=int, default=1000)
    parser.add_argument("--ebn0", type=float, nargs="+",
                        default=[round(0.9 + 0.1 * i, 1) for i in range(12)])
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--out", type=Path)
    return parser.parse_args()


def job_context(args):
    p0, p1, p2, p3 = args.perm
    return dict(n=args.n, p0=p0, p1=p1, p2=p2, p3=p3, mask=args.mask, mask_len=args.mask_len,
                iterations=args.iterations, scale=args.scale, windows=args.windows,
                log_map=0 if args.max_log else 1, crc_mode=0, early_stop=0)


def run_point(args, index, ebn0):
    setup = job_setup(job_context(args), PAYLOAD)
    rng = np.random.default_rng([args.seed, index])
    n, mask, mask_len = setup.n, args.mask, args.mask_len
    rate = 2 * n / setup.soft_count
    sigma = math.sqrt(1.0 / (2.0 * rate * 10 ** (ebn0 / 10)))
    frame_errors = {"model": 0, "float": 0}
    bit_errors = {"model": 0, "float": 0}
    seconds = {"model": 0.0, "float": 0.0}

    for first in range(0, args.frames, CHUNK):
        frames = min(CHUNK, args.frames - first)
        bits = rng.integers(0, 2, size=(frames, 2 * n)).astype(np.uint8)
        sent = puncture(mother_codeword(bits, (setup.pi, setup.swap)), mask, mask_len)

        # BPSK, a one sent as +1
        received = (2.0 * sent - 1.0) + sigma * rng.standard_normal(sent.shape)
        llr = 2.0 * received / sigma ** 2
        soft = np.clip(np.round(8 * llr), -128, 127).astype(np.int8)

        start = time.process_time()
        decoded = decode(depuncture(soft, n, mask, mask_len), setup, record=False).bits
        seconds["model"] += time.process_time() - start
        start = time.process_time()
        reference = float_decode(depuncture(llr, n, mask, mask_len), setup.pi, setup.swap,
                                 args.iterations)
        seconds["float"] += time.process_time() - start

        for name, result in (("model", decoded), ("float", reference)):
            wrong = result != bits
            frame_errors[name] += int(wrong.any(axis=1).sum())
            bit_errors[name] += int(wrong.sum())
    return ebn0, frame_errors, bit_errors, seconds


def crossing(points, fer):
    """Eb/N0 where FER falls through the target, log-interpolated between neighbours."""
    for (x1, f1), (x2, f2) in zip(zip(points, fer), zip(points[1:], fer[1:])):
        if f1 >= TARGET_FER > f2:
            if f2 == 0:
                return None
            return x1 + (math.log(TARGET_FER) - math.log(f1)) * (x2 - x1) / (math.log(f2)
                                                                           - math.log(f1))
    return None


def main():
    args = parse_args()
    setup = job_setup(job_context(args), PAYLOAD)
    if not setup.legal:
        sys.exit(f"illegal job: {', '.join(setup.errors)}")
    points = sorted(args.ebn0)
    wall = time.time()
    with ProcessPoolExecutor(max_workers=max(1, min(args.jobs, len(points)))) as pool:
        results = list(pool.map(run_point, [args] * len(points), range(len(points)), points))
    wall = time.time() - wall

    lines = [
        f"N = {setup.n}, P = {tuple(args.perm)}, mask 0x{args.mask:X}/{args.mask_len}, "
        f"rate {2 * setup.n}/{setup.soft_count}, {'max-log' if args.max_log else 'log'}-MAP, "
        f"{args.iterations} iterations, W_job = {args.windows}, scale {args.scale}/16, "
        f"{args.frames} frames a point, seed {args.seed}",
        "",
        f"{'Eb/N0 dB':>8}  {'FER model':>10}  {'FER float':>10}  {'BER model':>10}  "
        f"{'BER float':>10}  {'s model':>8}  {'s float':>8}",
    ]
    fer = {"model": [], "float": []}
    for ebn0, frame_errors, bit_errors, seconds in results:
        for name in fer:
            fer[name].append(frame_errors[name] / args.frames)
        total_bits = args.frames * 2 * setup.n
        lines.append(f"{ebn0:8.2f}  {fer['model'][-1]:10.4f}  {fer['float'][-1]:10.4f}  "
                     f"{bit_errors['model'] / total_bits:10.2e}  "
                     f"{bit_errors['float'] / total_bits:10.2e}  "
                     f"{seconds['model']:8.1f}  {seconds['float']:8.1f}")

    model_x = crossing(points, fer["model"])
    float_x = crossing(points, fer["float"])
    lines.append("")
    lines.append(f"wall time {wall:.0f} s")
    if model_x is None or float_x is None:
        lines.append("FAIL: the sweep does not bracket the 1% FER crossing of both decoders")
        status = 1
    else:
        gap = model_x - float_x
        verdict = "PASS" if gap <= REQUIRED_GAP_DB else "FAIL"
        lines.append(f"1% FER at {model_x:.3f} dB (model) and {float_x:.3f} dB (float)")
        lines.append(f"{verdict}: gap {gap:.3f} dB against {REQUIRED_GAP_DB} dB")
        status = 0 if verdict == "PASS" else 1

    text = "\n".join(lines)
    print(text)
    if args.out:
        args.out.parent.mkdir(parents=True, exist_ok=True)
        args.out.write_text(text + "\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
