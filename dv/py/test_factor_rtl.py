#!/usr/bin/env python3

import argparse
import os
import subprocess
import sys

import check_factor
import pra_ref as ref

if __name__ == "__main__":
    parser = argparse.ArgumentParser(description="RTL factors from the pra_group testbench against NumPy.")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--build", default="build")
    args = parser.parse_args()

    # Own build folder, so this runs beside make unit-pra_group
    build = os.path.join(args.build, "py", "factor_rtl")
    binary = os.path.join(build, "unit", "pra_group", "Vtb")
    made = subprocess.run(["make", "-s", "-C", ref.REPO, f"BUILD={build}", binary])
    if made.returncode != 0:
        print("test_factor_rtl: FAIL (the pra_group testbench did not build)")
        sys.exit(1)
    run_folder = os.path.join(ref.REPO, build, "unit", "pra_group")
    dump = os.path.join(run_folder, f"contexts_{args.seed}.jsonl")
    run = subprocess.run(["./Vtb", "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}", f"+seed={args.seed}",
                          f"+dump={dump}"], cwd=run_folder, capture_output=True, text=True)
    print(run.stdout.strip().splitlines()[-1] if run.stdout.strip() else "tb_pra_group: no output")

    # A testbench that stopped early still leaves the contexts it finished
    status = check_factor.main(["--dump", dump])
    if run.returncode != 0:
        print("test_factor_rtl: the pra_group testbench failed, see make unit-pra_group")
        status = 1
    print("test_factor_rtl: PASS" if status == 0 else "test_factor_rtl: FAIL")
    sys.exit(status)
