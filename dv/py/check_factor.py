#!/usr/bin/env python3

import argparse
import json
import sys

import numpy as np

import pra_ref as ref

ORDER_SLACK = 2.0 ** -10
Z_TOLERANCE = 2.0 ** -8


def check_case(case, ctx, messages):
    job = case["job"]
    name = case.get("name", "case")
    n = job["n_layers"]
    n_rx = job["n_rx"]
    scales = ref.QAM_SCALE[list(job["qam"])[:n]]
    h = ref.from_raw(np.asarray(case["h"]).reshape(n, n_rx, 2), 15).T
    n0 = job.get("n0", 0) / 2.0 ** 32
    mmse = bool(job.get("mmse", 0))
    downlink = bool(job.get("downlink", 0))
    ok = True

    def fail(text):
        nonlocal ok
        ok = False
        messages.append(f"{name}: {text}")

    # RANK FLAG
    expect_rank = case.get("expect_rank")
    if expect_rank is not None and bool(ctx["rank_deficient"]) != expect_rank:
        fail(f"rank flag expected {int(expect_rank)} seen {int(ctx['rank_deficient'])}")
    if expect_rank:
        return ok

    # BLOCK EXPONENT
    g = ref.gram(h, n0, mmse)
    diag_max = float(np.max(np.real(np.diag(g))))
    e = ref.block_exponent(diag_max)
    if ctx["exp"] != e:
        edge = min(abs(diag_max * 2.0 ** e - 0.25) / 0.25, abs(diag_max * 2.0 ** e - 1.0))
        if edge > 2.0 ** -20:
            fail(f"exponent expected {e} seen {ctx['exp']} (max diag {diag_max:.6g})")
    e = ctx["exp"]

    # GROUP SCALARS
    if "radius" in ctx:
        check_scalars(job, ctx, fail)

    # ORDER
    perm = list(ctx["perm"])[:n]
    if sorted(perm) != list(range(n)):
        fail(f"perm {perm} is not a permutation")
        return ok
    if downlink:
        if perm != list(range(n)):
            fail(f"downlink perm {perm} is not the identity")
    else:
        remaining = list(range(n))
        for depth, layer in enumerate(perm):
            weighted = ref.weighted_diag(g, scales, remaining)
            best = float(np.min(weighted))
            seen = float(weighted[remaining.index(layer)])
            if seen > best * (1 + ORDER_SLACK):
                fail(f"depth {depth} holds layer {layer} ({seen:.6g}), argmin is layer "
                     f"{remaining[int(np.argmin(weighted))]} ({best:.6g})")
            remaining.remove(layer)

    if case.get("order_only"):
        return ok

    # FACTOR AND WHITENING
    h_s = h * 2.0 ** (e / 2)
    n0_s = n0 * 2.0 ** e
    l_ref, a_ref = ref.reference_factor(h_s, n0_s, mmse, perm, scales)
    l_seen = ref.from_raw(np.asarray(ctx["l"])[:n, :n], ref.L_FRAC)
    m_seen = ref.from_raw(np.asarray(ctx["m"])[:n, :n], ref.M_FRAC)
    if np.any(np.triu(np.abs(l_seen), 1) > 0):
        fail("L has entries above the diagonal")
    p = np.eye(n)[:, perm]
    if "a" in ctx and ctx["a"] is not None:
        a_seen = ref.from_raw(np.asarray(ctx["a"])[:n, :n_rx], ctx["a_frac"])
        a_source = "A"
    else:
        a_seen = m_seen.conj().T @ p.T @ h_s.conj().T
        a_source = "M^H P^T H_s^H"

    # Unscale before comparing, so the figures are in sample units
    unscale = 2.0 ** (-e / 2)
    l_err = ref.rel_err(l_seen * unscale, l_ref * unscale)
    a_err = ref.rel_err(a_seen / unscale, a_ref / unscale)
    if not l_err <= ref.TOLERANCE:
        fail(f"L relative error {l_err:.3g} above 2^-10")
    if not a_err <= ref.TOLERANCE:
        fail(f"A ({a_source}) relative error {a_err:.3g} above 2^-10")
    for layer in case.get("layers_checked", []):
        depth = perm.index(layer)
        row_l = ref.rel_err(l_seen[depth], l_ref[depth])
        row_a = ref.rel_err(a_seen[depth], a_ref[depth])
        if not (row_l <= ref.TOLERANCE and row_a <= ref.TOLERANCE):
            fail(f"layer {layer} at depth {depth}: L row error {row_l:.3g}, A row error {row_a:.3g}")

    # WHITENED SAMPLES
    re_count = ctx.get("re_count", 0)
    if "y" in case and re_count:
        y = ref.from_raw(np.asarray(case["y"])[:re_count].reshape(re_count, n_rx, 2), 15).T
        z_ref = a_ref @ (y * 2.0 ** (e / 2))
        z_seen = ref.from_raw(np.asarray(ctx["z"])[:re_count, :n], ref.Z_FRAC).T
        z_err = ref.rel_err(z_seen, z_ref)
        if not z_err <= Z_TOLERANCE:
            fail(f"z relative error {z_err:.3g} above 2^-8")
    case["errors"] = (l_err, a_err)
    return ok


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value << -shift


SEG_RECIP = [0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282, 6554, 5958, 5461, 5041,
             4681, 4369, 4096]
C2 = [524288, 104858, 24966, 6168]


def check_scalars(job, ctx, fail):
    e = ctx["exp"]
    n0_s = min(round_shift(job["n0"], 16 - e), 2 ** 24 - 1)
    radius = min(round_shift(job["alpha"] * job["n_rx"] * job["n0"], 24 - e), 2 ** 24 - 1)
    step = round_shift(radius * SEG_RECIP[job["segments"]], 16)
    if ctx["radius"] != radius or ctx["seg_step"] != step:
        fail(f"radius/step expected {radius}/{step} seen {ctx['radius']}/{ctx['seg_step']}")
    for depth in range(job["n_layers"]):
        layer = ctx["perm"][depth]
        bias = round_shift(n0_s * C2[job["qam"][layer]], 20) if job.get("mmse") else 0
        if ctx["bias"][depth] != bias:
            fail(f"bias of depth {depth} expected {bias} seen {ctx['bias'][depth]}")
    if n0_s > 0:
        exact = job["gain"] / 4096.0 / (job["n0"] * 2.0 ** (e - 16))
        seen = ctx["scale_mant"] * 2.0 ** (ctx["scale_exp"] - 15)
        if not 32768 <= ctx["scale_mant"] < 65536 or abs(seen / exact - 1) > 2.0 ** -12:
            fail(f"LLR scale expected {exact:.6g} seen {seen:.6g} (mant {ctx['scale_mant']} exp {ctx['scale_exp']})")


# CASES
def random_job(rng, n_layers, n_rx, mmse, downlink, qam=None):
    if qam is None:
        qam = [int(v) for v in rng.integers(0, 4, n_layers)]
    return {"n_rx": n_rx, "n_layers": n_layers, "qam": qam + [0] * (8 - n_layers),
            "mmse": int(mmse), "downlink": int(downlink), "n0": 0, "k": 32, "segments": 16,
            "alpha": 64, "gain": 4096, "fill": 0}


def make_case(rng, name, h, job, re_count=4, expect_rank=False, snr_db=20.0):
    n_rx, n = h.shape
    power = float(np.mean(np.sum(np.abs(h) ** 2, axis=0)))
    n0 = power * 10 ** (-snr_db / 10)
    job["n0"] = int(min(round(n0 * 2.0 ** 32), 2 ** 32 - 1))
    h_raw = ref.quantize(h.T)
    symbols = (rng.choice([-1, 1], (n, re_count)) + 1j * rng.choice([-1, 1], (n, re_count))) / np.sqrt(2)
    noise = np.sqrt(n0 / 2) * (rng.standard_normal((n_rx, re_count)) + 1j * rng.standard_normal((n_rx, re_count)))
    y = h @ symbols + noise
    y *= min(1.0, 0.9 / max(np.abs(y.real).max(), np.abs(y.imag).max(), 1e-9))
    return {"name": name, "job": job, "h": h_raw.tolist(), "y": ref.quantize(y.T).tolist(),
            "expect_rank": expect_rank}


def random_cases(seed, count):
    rng = np.random.default_rng(seed)
    cases = []
    for index in range(count):
        n = int(rng.integers(1, 9))
        n_rx = int(rng.choice([n, int(rng.integers(n, 65)), 64]))
        cond = float(rng.choice([1.0, 10.0, 100.0]))
        mmse = bool(rng.integers(0, 2))
        downlink = index % 7 == 6
        h = ref.channel(rng, n_rx, n, cond, peak=float(rng.uniform(0.05, 0.9)))
        job = random_job(rng, n, n_rx, mmse or downlink, downlink)
        cases.append(make_case(rng, f"seed{seed}.{index} n={n} rx={n_rx} cond={cond:g} mmse={int(mmse)}"
                               f" dl={int(downlink)}", h, job, re_count=int(rng.integers(1, 5))))
    return cases


def directed_cases():
    rng = np.random.default_rng(1)
    cases = []

    # Greedy sorted-QR trap: layer a must be first
    h = np.zeros((4, 3), dtype=complex)
    h[0, 0] = 1.0
    h[1, 1] = 10.0
    h[1, 2] = 10.0
    h[2, 2] = 0.1
    h *= 0.08
    case = make_case(rng, "vblast trap", h, random_job(rng, 3, 4, False, False, [2, 2, 2]), expect_rank=None)
    case["first_layer"] = 0
    case["order_only"] = True
    cases.append(case)
    h = np.zeros((4, 3), dtype=complex)
    h[0, 0] = 1.0
    h[1, 1] = 3.0
    h[1, 2] = 3.0
    h[2, 2] = 0.3
    h *= 0.25
    case = make_case(rng, "vblast trap, milder", h, random_job(rng, 3, 4, False, False, [2, 2, 2]))
    case["first_layer"] = 0
    cases.append(case)

    # Two identical columns, with and without loading
    for mmse in (False, True):
        for n in (2, 4, 8):
            h = ref.channel(rng, 16, n, 10.0, peak=0.5)
            h[:, n - 1] = h[:, 0]
            job = random_job(rng, n, 16, mmse, False)
            case = make_case(rng, f"identical columns n={n} mmse={int(mmse)}", h, job, expect_rank=True, snr_db=60.0)
            cases.append(case)

    # Identical columns over the range of n0
    for mmse in (False, True):
        for n in range(2, 9):
            for _ in range(3):
                n_rx = int(rng.integers(n, 65))
                h = ref.channel(rng, n_rx, n, 10.0, peak=float(rng.uniform(0.05, 0.9)))
                first, second = rng.choice(n, 2, replace=False)
                h[:, second] = h[:, first]
                job = random_job(rng, n, n_rx, mmse, False)
                case = make_case(rng, f"identical columns {first},{second} of n={n} rx={n_rx} mmse={int(mmse)}", h, job,
                                 expect_rank=True)
                job["n0"] = int(2 ** rng.uniform(0, 31))
                cases.append(case)

    # QPSK at norm 1 and 256-QAM at norm 0.02, orthogonal
    for n_rx in (2, 64):
        q, _ = np.linalg.qr(rng.standard_normal((n_rx, 2)) + 1j * rng.standard_normal((n_rx, 2)))
        h = q @ np.diag([1.0, 0.02])
        h *= 0.9 / max(np.abs(h.real).max(), np.abs(h.imag).max(), 1.0)
        for mmse in (False, True):
            job = random_job(rng, 2, n_rx, mmse, False, [0, 3])
            case = make_case(rng, f"mixed qpsk 256qam rx={n_rx} mmse={int(mmse)}", h, job, snr_db=60.0)
            case["layers_checked"] = [1]
            cases.append(case)
    return cases


def check_cases(cases, contexts, messages):
    worst = [0.0, 0.0]
    passed = 0
    for case, ctx in zip(cases, contexts):
        ok = check_case(case, ctx, messages)
        if "first_layer" in case and ctx["perm"][0] != case["first_layer"]:
            messages.append(f"{case['name']}: depth 0 holds layer {ctx['perm'][0]}, expected {case['first_layer']}")
            ok = False
        if "errors" in case:
            worst = [max(worst[0], case["errors"][0]), max(worst[1], case["errors"][1])]
        passed += ok
    return passed, worst


def run_model(seeds, count, build="build"):
    model = ref.Model(build)
    cases = directed_cases()
    for seed in seeds:
        cases += random_cases(seed, count)
    contexts = [model.run(case["job"], case["h"], case["y"]) for case in cases]
    return cases, contexts


def read_dump(path):
    cases, contexts = [], []
    with open(path) as stream:
        for line in stream:
            if not line.strip():
                continue
            record = json.loads(line)
            ctx = record["ctx"]
            ctx.setdefault("a", None)
            cases.append(record)
            contexts.append(ctx)
    return cases, contexts


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check group-pipeline factors against NumPy.")
    parser.add_argument("--dump", help="JSON lines of contexts from a testbench (RTL)")
    parser.add_argument("--seeds", default="1,2,3")
    parser.add_argument("--count", type=int, default=60)
    parser.add_argument("--build", default="build")
    args = parser.parse_args(argv)

    if args.dump:
        cases, contexts = read_dump(args.dump)
        source = args.dump
    else:
        cases, contexts = run_model([int(s) for s in args.seeds.split(",")], args.count, args.build)
        source = "model"
    if not cases:
        print(f"check_factor: no contexts in {source}")
        return 1
    messages = []
    passed, worst = check_cases(cases, contexts, messages)
    for line in messages:
        print(line)
    if contexts[0].get("a") is None:
        print("check_factor: A is not at a port, so it is formed as M^H P^T H_s^H from the dumped M and H")
    print(f"check_factor: {source}: {passed}/{len(cases)} cases pass, worst L error {worst[0]:.3g}, "
          f"worst A error {worst[1]:.3g}")
    if passed != len(cases):
        print("check_factor: FAIL")
        return 1
    print("check_factor: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
