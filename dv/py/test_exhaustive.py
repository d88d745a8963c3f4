#!/usr/bin/env python3
"""Model LLRs and hard decisions against exhaustive max-log detection."""

import argparse
import os
import subprocess
import sys

# Small matrices only, so BLAS threads would just compete with the parallel test run
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")
os.environ.setdefault("OMP_NUM_THREADS", "1")
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import exhaustive_maxlog  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--build", default=os.path.join(exhaustive_maxlog.REPO, "build"))
    args = parser.parse_args()

    # The model CLI is built from its own make fragment when the top Makefile has not built it
    build = os.path.abspath(args.build)
    binary = os.path.join(build, "model", "pra_ber")
    make = ["make", "-s", "-C", exhaustive_maxlog.REPO, "-f", "model/model.mk", f"BUILD={build}", binary]
    if subprocess.run(make, check=False).returncode != 0:
        print("test_exhaustive: FAIL (model CLI does not build)")
        return 1

    checks, failures = exhaustive_maxlog.run(args.seed, build)
    for line in failures[:40]:
        print(line)
    if failures:
        print(f"test_exhaustive: FAIL ({len(failures)} of {checks} checks)")
        return 1
    print(f"test_exhaustive: PASS ({checks} checks)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
