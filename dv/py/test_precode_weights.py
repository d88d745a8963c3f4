#!/usr/bin/env python3

import argparse
import json
import os
import subprocess
import sys

import numpy as np

import pra_ref as ref

# Each RE carries 1/2 on one layer, so its output is half a column of W
UNIT_AMPLITUDE = 0.5

# N0 is 40 dB below the signal, so regularization moves H^T W from the
# identity by about 1e-4 in the first four runs. The condition 10 and 100
# runs are regularized too far for that, and only the comparison of W with
# NumPy's weights applies there.
RUNS = [
    ("four layers, 64 antennas", ["--tx", "64", "--layers", "4", "--cond", "2", "--vectors", "32"], True),
    ("eight layers, 32 antennas", ["--tx", "32", "--layers", "8", "--cond", "3", "--vectors", "32"], True),
    ("one layer, 16 antennas", ["--tx", "16", "--layers", "1", "--vectors", "16"], True),
    ("h = [1, j]", ["--tx", "2", "--layers", "1", "--example-channel", "--vectors", "16"], True),
    ("eight layers, 64 antennas, condition 10", ["--tx", "64", "--layers", "8", "--cond", "10", "--vectors", "32"], False),
    ("eight layers, 64 antennas, condition 100", ["--tx", "64", "--layers", "8", "--cond", "100", "--vectors", "32"], False),
    ("eight layers, 64 antennas, condition 100 at 20 dB",
     ["--tx", "64", "--layers", "8", "--cond", "100", "--esn0", "20", "--vectors", "32"], False),
    ("four layers, 16 antennas, condition 100", ["--tx", "16", "--layers", "4", "--cond", "100", "--vectors", "32"], False),
]
COMMON = ["--dl", "--unit-symbols", "--esn0", "40", "--group", "16"]

IDENTITY_TOLERANCE = 1e-2
NORM_TOLERANCE = 1e-2
PHASE_TOLERANCE = 1e-2
GAIN_TOLERANCE = 1e-2
WEIGHT_TOLERANCE = 2.0 ** -10


def check_group(record, messages, zero_forcing):
    job = record["job"]
    name = record["name"]
    n = job["n_layers"]
    n_rx = job["n_rx"]
    ok = True

    def fail(text):
        nonlocal ok
        ok = False
        messages.append(f"{name}: {text}")

    h = ref.from_raw(np.asarray(record["h"]).reshape(n, n_rx, 2), 15).T
    x = ref.from_raw(np.asarray(record["x"]).reshape(-1, n, 2), 15)
    out = ref.from_raw(np.asarray(record["out"]).reshape(-1, n_rx, 2), 15)

    # Columns of W from the unit-symbol REs, repeats must agree
    w = np.full((n_rx, n), np.nan, dtype=complex)
    for re in range(x.shape[0]):
        layers = np.flatnonzero(np.abs(x[re]) > 0)
        if len(layers) != 1 or not np.isclose(x[re, layers[0]], UNIT_AMPLITUDE):
            fail(f"RE {re} does not carry a unit symbol")
            return ok, None
        column = out[re] / UNIT_AMPLITUDE
        layer = layers[0]
        if np.isnan(w[0, layer]):
            w[:, layer] = column
        elif not np.array_equal(w[:, layer], column):
            fail(f"RE {re} gives another column {layer} than an earlier RE of the group")
    if np.isnan(w).any():
        fail("not every layer had a unit-symbol RE")
        return ok, None

    # W against NumPy's regularized zero-forcing weights, scaled to
    # ||W||_F^2 = n, from the same quantized H and N0
    n0 = job["n0"] / 2.0 ** 32
    g = h.conj().T @ h + n0 * np.eye(n)
    reference = np.conj(h @ np.linalg.inv(g))
    reference *= np.sqrt(n) / np.linalg.norm(reference)
    weight_err = np.linalg.norm(w - reference) / np.linalg.norm(reference)
    if not weight_err <= WEIGHT_TOLERANCE:
        fail(f"W is {weight_err:.3g} from NumPy's weights (relative Frobenius), limit {WEIGHT_TOLERANCE:.3g}")
    if not zero_forcing:
        return ok, (0.0, 0.0, 0.0, weight_err)

    # H^T W against a positive real multiple of the identity, whose size
    # follows from ||W||_F^2 = n and H^T conj(H G^-1) = I - N0 conj(G^-1)
    t = h.T @ w
    c = np.trace(t) / n
    gain = np.sqrt(n) / np.linalg.norm(h @ np.linalg.inv(g))
    gain_err = abs(abs(c) - gain) / gain
    if gain_err > GAIN_TOLERANCE:
        fail(f"H^T W has a gain of {abs(c):.5g}, NumPy gives {gain:.5g}")
        return ok, None
    off = np.linalg.norm(t - c * np.eye(n)) / (abs(c) * np.sqrt(n))
    phase = abs(np.angle(c))
    norm = np.linalg.norm(w) ** 2 / n
    if not off <= IDENTITY_TOLERANCE:
        fail(f"H^T W is {off:.3g} away from a scaled identity (relative Frobenius)")
    if not phase <= PHASE_TOLERANCE:
        fail(f"the scale of H^T W has a phase of {phase:.3g} rad, the weights are not conjugated")
    if not abs(norm - 1.0) <= NORM_TOLERANCE:
        fail(f"||W||_F^2 / n_layers is {norm:.5f}")
    return ok, (off, phase, max(abs(norm - 1.0), gain_err), weight_err)


def main():
    parser = argparse.ArgumentParser(description="NumPy check of the precoder weights that pra_inline applies.")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--build", default="build")
    args = parser.parse_args()

    build = os.path.join(ref.REPO, args.build) if not os.path.isabs(args.build) else args.build
    simulator = os.path.join(build, "pra_sim")
    if not os.path.exists(simulator):
        print(f"test_precode_weights: FAIL ({simulator} is missing, run make sim)")
        return 1

    messages = []
    checked = 0
    passed = 0
    worst = [0.0, 0.0, 0.0, 0.0]
    for index, (title, options, zero_forcing) in enumerate(RUNS):
        dump = os.path.join(build, "top", f"precode_{args.seed}_{index}.jsonl")
        os.makedirs(os.path.dirname(dump), exist_ok=True)
        if os.path.exists(dump):
            os.remove(dump)
        command = [simulator, "--variant", "inline", "--seed", str(args.seed), "--watchdog", "20000", "--dump-dl", dump] + COMMON + options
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
            messages.append(f"{title}: no downlink group in the dump")
        run_worst = 0.0
        for record in records:
            ok, errors = check_group(record, messages, zero_forcing)
            checked += 1
            passed += ok
            if errors:
                worst = [max(a, b) for a, b in zip(worst, errors)]
                run_worst = max(run_worst, errors[3])
        print(f"{title}: {len(records)} groups, W against NumPy {run_worst:.3g}")

    for message in messages[:20]:
        print(message)
    print(f"groups checked {checked}, passed {passed}, worst distance from a scaled identity {worst[0]:.3g}, "
          f"phase {worst[1]:.3g} rad, power or gain error {worst[2]:.3g}, "
          f"W against NumPy {worst[3]:.3g} (limit {WEIGHT_TOLERANCE:.3g})")
    status = 0 if checked > 0 and not messages else 1
    print("test_precode_weights: PASS" if status == 0 else "test_precode_weights: FAIL")
    return status


if __name__ == "__main__":
    sys.exit(main())
