#!/usr/bin/env python3

import argparse
import json
import os
import subprocess
import sys

import numpy as np

import check_factor
import pra_ref as ref

# Each run dumps the contexts and vectors that the engines of pra_inline receive
RUNS = [
    ("mixed orders", ["--vectors", "48", "--group", "8", "--qam", "4,256,16,64", "--esn0", "24"]),
    ("eight layers, loading", ["--vectors", "16", "--group", "8", "--rx", "32", "--layers", "8", "--qam", "64",
                               "--k", "8", "--mmse"]),
    ("rank deficient", ["--vectors", "24", "--group", "8", "--rx", "16", "--layers", "3", "--qam", "16",
                        "--rank-deficient"]),
]


def check_record(record, messages):
    job = record["job"]
    ctx = record["ctx"]
    name = record["name"]
    n = job["n_layers"]
    n_rx = job["n_rx"]
    ok = True

    def fail(text):
        nonlocal ok
        ok = False
        messages.append(f"{name}: {text}")

    if record.get("expect_rank"):
        if not ctx["rank_deficient"]:
            fail("two equal columns but the rank-deficient flag is clear")
        return ok, None

    scales = ref.QAM_SCALE[job["qam"][:n]]
    h = ref.from_raw(np.asarray(record["h"]).reshape(n, n_rx, 2), 15).T
    n0 = job["n0"] / 2.0 ** 32
    mmse = bool(job["mmse"])

    # Exponent, radius, step, bias and LLR scale
    g = ref.gram(h, n0, mmse)
    diag_max = float(np.max(np.real(np.diag(g))))
    e = ref.block_exponent(diag_max)
    if ctx["exp"] != e:
        edge = min(abs(diag_max * 2.0 ** e - 0.25) / 0.25, abs(diag_max * 2.0 ** e - 1.0))
        if edge > 2.0 ** -20:
            fail(f"exponent expected {e} seen {ctx['exp']}")
    e = ctx["exp"]
    check_factor.check_scalars(job, ctx, fail)

    # V-BLAST order
    perm = list(ctx["perm"])
    if sorted(perm) != list(range(n)):
        fail(f"perm {perm} is not a permutation")
        return False, None
    remaining = list(range(n))
    for depth, layer in enumerate(perm):
        weighted = ref.weighted_diag(g, scales, remaining)
        if weighted[remaining.index(layer)] > float(np.min(weighted)) * (1 + check_factor.ORDER_SLACK):
            fail(f"depth {depth} holds layer {layer}, not the argmin of the weighted diagonal of G^-1")
        remaining.remove(layer)

    # L directly, A through the whitened samples z = A y_s
    h_s = h * 2.0 ** (e / 2)
    l_ref, a_ref = ref.reference_factor(h_s, n0 * 2.0 ** e, mmse, perm, scales)
    l_seen = ref.from_raw(np.asarray(ctx["l"]), ref.L_FRAC)
    y = ref.from_raw(np.asarray(record["y"]).reshape(ctx["re_count"], n_rx, 2), 15).T
    z_ref = a_ref @ (y * 2.0 ** (e / 2))
    z_seen = ref.from_raw(np.asarray(ctx["z"]), ref.Z_FRAC).T
    l_err = ref.rel_err(l_seen, l_ref)
    z_err = ref.rel_err(z_seen, z_ref)
    if not l_err <= ref.TOLERANCE:
        fail(f"L relative error {l_err:.3g} above 2^-10")
    if not z_err <= ref.TOLERANCE:
        fail(f"A y relative error {z_err:.3g} above 2^-10")
    return ok, (l_err, z_err)


def main():
    parser = argparse.ArgumentParser(description="NumPy check of the contexts that pra_inline produces.")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--build", default="build")
    args = parser.parse_args()

    build = os.path.join(ref.REPO, args.build) if not os.path.isabs(args.build) else args.build
    simulator = os.path.join(build, "pra_sim")
    if not os.path.exists(simulator):
        print(f"test_top_factor: FAIL ({simulator} is missing, run make sim)")
        return 1

    messages = []
    checked = 0
    passed = 0
    worst = [0.0, 0.0]
    for index, (title, options) in enumerate(RUNS):
        dump = os.path.join(build, "top", f"factor_{args.seed}_{index}.jsonl")
        os.makedirs(os.path.dirname(dump), exist_ok=True)
        command = [simulator, "--variant", "inline", "--seed", str(args.seed), "--watchdog", "20000", "--dump", dump] + options
        run = subprocess.run(command, capture_output=True, text=True)
        last = run.stdout.strip().splitlines()[-1] if run.stdout.strip() else "no output"
        print(f"{title}: {last}")
        if run.returncode != 0:
            messages.append(f"{title}: pra_sim exited with {run.returncode}")
        if not os.path.exists(dump):
            messages.append(f"{title}: no dump written")
            continue
        with open(dump) as stream:
            records = [json.loads(line) for line in stream if line.strip()]
        if not records:
            messages.append(f"{title}: no context in the dump")
        for record in records:
            ok, errors = check_record(record, messages)
            checked += 1
            passed += ok
            if errors:
                worst = [max(worst[0], errors[0]), max(worst[1], errors[1])]

    for message in messages[:20]:
        print(message)
    print(f"contexts checked {checked}, passed {passed}, worst relative error L {worst[0]:.3g}, A y {worst[1]:.3g}")
    status = 0 if checked > 0 and not messages else 1
    print("test_top_factor: PASS" if status == 0 else "test_top_factor: FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())
