#!/usr/bin/env python3
"""Find the SNR at which exhaustive ML gives 1e-2 uncoded BER on NR x 4 16-QAM."""

import argparse
import math
import os
import sys

import dsd_cases

TARGET_BER = 1e-2


def ml_ber(snr_db, seed, sym_count, prb_count, nr):
    case = dsd_cases.Case(4, 1, sym_count, prb_count, snr_db, seed, nr=nr)
    errors, bits = dsd_cases.bit_errors(case, dsd_cases.ml_detect(case))
    return errors / bits


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--nr", type=int, choices=[4, 8], default=4,
                        help="receive antennas")
    parser.add_argument("--out", default=None,
                        help="default: ber_snr.txt, or ber_snr_nr8.txt at NR = 8")
    parser.add_argument("--low", type=float, default=None, help="default 10 dB, 0 dB at NR = 8")
    parser.add_argument("--high", type=float, default=None, help="default 25 dB, 15 dB at NR = 8")
    parser.add_argument("--steps", type=int, default=9)
    args = parser.parse_args()
    out = args.out or dsd_cases.default_snr_file(args.nr)
    low = args.low if args.low is not None else (10.0 if args.nr == 4 else 0.0)
    high = args.high if args.high is not None else (25.0 if args.nr == 4 else 15.0)

    # search on its own draws, 240 PRBs x 7 symbols as in the BER test
    for step in range(args.steps):
        mid = 0.5 * (low + high)
        ber = ml_ber(mid, 1000 + step, 7, 240, args.nr)
        print(f"step {step}: snr_db={mid:.3f} ml_ber={ber:.6f}", flush=True)
        if ber > TARGET_BER:
            low = mid
        else:
            high = mid
    snr = round(0.5 * (low + high), 2)

    # the BER test's own REs at that SNR
    case_ber = ml_ber(snr, dsd_cases.BER_SEED, 7, 240, args.nr)
    with open(out, "w") as f:
        if args.nr == 4:
            f.write("# Written by dv/gen/snr_search.py: SNR per receive antenna at which exhaustive\n")
            f.write("# floating-point ML gives 1e-2 uncoded BER on 4x4 16-QAM Rayleigh, and the ML\n")
            f.write("# BER of the BER test's 20,160 REs at that SNR.\n")
        else:
            f.write(f"# Written by dv/gen/snr_search.py --nr {args.nr}: SNR per receive antenna at\n")
            f.write(f"# which exhaustive floating-point ML gives 1e-2 uncoded BER on {args.nr}x4 16-QAM\n")
            f.write("# Rayleigh, and the ML BER of the BER test's 20,160 REs at that SNR.\n")
        f.write(f"snr_db={snr:.2f}\n")
        f.write(f"ml_ber={case_ber:.6f}\n")
    print(f"snr_db={snr:.2f} ml_ber={case_ber:.6f} -> {out}")
    return 0 if math.isfinite(snr) else 1


if __name__ == "__main__":
    sys.exit(main())
