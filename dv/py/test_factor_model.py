#!/usr/bin/env python3

import argparse
import sys

import check_factor

if __name__ == "__main__":
    parser = argparse.ArgumentParser(description="Model factors, order, flags and scalars against NumPy.")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--build", default="build")
    args = parser.parse_args()
    seeds = ",".join(str(args.seed + offset) for offset in range(4))
    status = check_factor.main(["--seeds", seeds, "--count", "80", "--build", args.build])
    print("test_factor_model: PASS" if status == 0 else "test_factor_model: FAIL")
    sys.exit(status)
