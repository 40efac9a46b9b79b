#!/usr/bin/env python3
"""Fixed-point against floating-point BER at 1e-3 on the study's channel, per mode."""

import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from sbr_model import accuracy  # noqa: E402


def sweep(mode, args):
    return accuracy.sweep_mode(mode, accuracy.SWEEP_START_DB[mode], args.step, args.min_errors,
                               args.max_bits, args.data_len, args.seed, adc=not args.no_adc,
                               log=lambda line: print(line, flush=True))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--modes", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--step", type=float, default=0.5, help="SNR step in dB")
    parser.add_argument("--min-errors", type=int, default=accuracy.MIN_ERRORS)
    parser.add_argument("--max-bits", type=int, default=2_000_000, help="bit budget a point")
    parser.add_argument("--data-len", type=int, default=32768, help="data bits a sector")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-adc", action="store_true",
                        help="skip the 7-bit ADC rounding in the fixed-point path")
    parser.add_argument("--jobs", type=int, default=1, help="modes run side by side")
    args = parser.parse_args()

    start = time.perf_counter()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(sweep, args.modes, [args] * len(args.modes)))

    print()
    print("mode    SNR dB    bits  fixed errors  fixed BER  float errors  float BER")
    for result in results:
        for point in result.points:
            print(f"{result.mode:4d}  {point.snr_db:8.2f}  {point.bits:7d}  "
                  f"{point.fixed_errors:12d}  {point.fixed_ber:9.2e}  "
                  f"{point.float_errors:12d}  {point.float_ber:9.2e}")
    print()
    for line in accuracy.table(results):
        print(line)
    print(f"run time {time.perf_counter() - start:.0f} s")
    return 0 if all(result.passed for result in results) else 1


if __name__ == "__main__":
    sys.exit(main())
