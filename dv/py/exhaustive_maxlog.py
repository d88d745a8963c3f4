#!/usr/bin/env python3
"""Exhaustive max-log detection of four-layer 16-QAM, compared with the bit-exact model."""

import argparse
import functools
import itertools
import os
import subprocess
import sys

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

QAM_SCALE = np.array([1 / np.sqrt(2), 1 / np.sqrt(10), 1 / np.sqrt(42), 1 / np.sqrt(170)])
QAM_NAMES = ["QPSK", "16-QAM", "64-QAM", "256-QAM"]
LLR_MAX = 127


# CONSTELLATIONS
def qam_bits(code):
    return 2 * (code + 1)


def qam_point(code, word):
    """Gray mapping of TS 38.211 section 5.1 on the odd-integer grid."""
    axis_bits = code + 1

    def axis(offset):
        bits = [(word >> (2 * k + offset)) & 1 for k in range(axis_bits)]
        amplitude = 1
        for k in range(axis_bits - 1, 0, -1):
            amplitude = (1 << (axis_bits - k)) - (1 - 2 * bits[k]) * amplitude
        return (1 - 2 * bits[0]) * amplitude

    return complex(axis(0), axis(1))


def qam_table(code):
    words = np.arange(1 << qam_bits(code))
    points = np.array([qam_point(code, int(w)) for w in words])
    return words, points


# FIXED-POINT INPUTS
def quantize(values):
    raw = np.stack([np.round(values.real * 32768), np.round(values.imag * 32768)], axis=-1)
    return np.clip(raw, -32768, 32767).astype(np.int64)


def dequantize(raw):
    return (raw[..., 0] + 1j * raw[..., 1]) / 32768.0


# REFERENCE DETECTION
@functools.lru_cache(maxsize=None)
def candidates(qam):
    tables = [qam_table(code) for code in qam]
    words = np.array(list(itertools.product(*[t[0] for t in tables])))
    points = np.array(list(itertools.product(*[t[1] for t in tables])))
    return words, points * QAM_SCALE[list(qam)]


def exhaustive_metrics(h, y, qam):
    """||y - H D x||^2 for every candidate, up to the constant ||y||^2, and the bit words per layer."""
    words, scaled = candidates(tuple(qam))
    g = h.conj().T @ h
    b = h.conj().T @ y
    metrics = np.einsum("ci,ij,cj->c", scaled.conj(), g, scaled).real - 2 * (scaled.conj() @ b).real
    return metrics + np.vdot(y, y).real, words


def maxlog(metrics, words, qam, n0, gain):
    """LLRs gain * (G1 - G0) / N0 in original layer order, bits b0 upward."""
    llrs = []
    for layer, code in enumerate(qam):
        for b in range(qam_bits(code)):
            bit = (words[:, layer] >> b) & 1
            llrs.append(gain * (metrics[bit == 1].min() - metrics[bit == 0].min()) / n0)
    return np.array(llrs)


def vblast_tree(h, y, qam, n0, mmse):
    """Depth order, L = L' D_p and z of the specification, computed in double precision."""
    n = h.shape[1]
    g = h.conj().T @ h + (n0 * np.eye(n) if mmse else 0)
    schur = np.linalg.inv(g)
    remaining = list(range(n))
    perm = []
    for _ in range(n):
        values = [schur[j, j].real / QAM_SCALE[qam[j]] ** 2 for j in remaining]
        pick = remaining[int(np.argmin(values))]
        perm.append(pick)
        remaining.remove(pick)
        schur = schur - np.outer(schur[:, pick], schur[pick, :]) / schur[pick, pick]
    g_perm = g[np.ix_(perm, perm)]
    m = np.linalg.cholesky(np.linalg.inv(g_perm))
    l_prime = np.linalg.inv(m)
    z = m.conj().T @ (h[:, perm].conj().T @ y)
    l = l_prime * QAM_SCALE[[qam[p] for p in perm]][None, :]
    return perm, l, z


def partial_metrics(perm, l, z, qam):
    """Tree metrics of every partial path, depth by depth (depth-order symbols)."""
    levels = []
    prefixes = np.zeros((1, 0), dtype=complex)
    metrics = np.zeros(1)
    for t, layer in enumerate(perm):
        points = qam_table(qam[layer])[1]
        prefixes = np.concatenate([np.repeat(prefixes, len(points), axis=0),
                                   np.tile(points, len(metrics))[:, None]], axis=1)
        metrics = np.repeat(metrics, len(points))
        metrics = metrics + np.abs(z[t] - prefixes @ l[t, : t + 1]) ** 2
        levels.append(metrics.copy())
    return levels


# CASE FILES
def write_case(stream, n_rx, qam, k, segments, alpha, n0_raw, gain, mmse, fill, h_raw, y_raw):
    header = [n_rx, len(qam), k, segments, alpha, n0_raw, gain, int(mmse), fill, len(y_raw)] + list(qam)
    stream.write("case " + " ".join(str(int(v)) for v in header) + "\n")
    for layer in range(len(qam)):
        stream.write("h " + " ".join(str(int(v)) for v in h_raw[:, layer, :].reshape(-1)) + "\n")
    for re_raw in y_raw:
        stream.write("y " + " ".join(str(int(v)) for v in re_raw.reshape(-1)) + "\n")


def run_model(binary, case_path, stats=None):
    result = subprocess.run([binary, "--case", case_path], capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"model CLI failed ({result.returncode}): {result.stderr.strip()}")
    llr = {}
    hard = {}
    for line in result.stdout.splitlines():
        fields = line.split()
        key = (int(fields[1]), int(fields[2])) if fields[0] in ("llr", "hard", "stats") else None
        if fields[0] == "llr":
            llr[key] = [int(v) for v in fields[3:]]
        elif fields[0] == "hard":
            hard[key] = [int(v) for v in fields[3:]]
        elif fields[0] == "stats":
            if stats is not None:
                stats[key] = dict(zip(fields[3::2], (int(v) for v in fields[4::2])))
        elif fields[0] != "ctx":
            raise RuntimeError(f"unparsed model line: {line}")
    return llr, hard


def random_channel(rng, n_rx, n_layers):
    return (rng.standard_normal((n_rx, n_layers)) + 1j * rng.standard_normal((n_rx, n_layers))) * np.sqrt(0.5 / n_rx)


# SOFT CASES
def soft_cases(rng, count, binary, work):
    """Noisy four-layer 16-QAM cases whose max-log pairs a K = 64 search keeps."""
    qam = [1, 1, 1, 1]
    k = 64
    cases = []
    attempts = 0
    while len(cases) < count:
        attempts += 1
        if attempts > 50 * count:
            raise RuntimeError("could not draw enough eligible soft cases")
        n_rx = int(rng.choice([4, 8, 16, 64]))
        mmse = bool(rng.random() < 0.25)
        segments = int(rng.choice([1, 4, 16]))
        fill = int(rng.random() < 0.5)
        esn0_db = rng.uniform(8.0, 16.0)
        n0 = 10 ** (-esn0_db / 10)
        scale = 0.25
        h = random_channel(rng, n_rx, 4)
        words = rng.integers(0, 16, size=4)
        x = np.array([qam_point(1, int(w)) for w in words]) * QAM_SCALE[1]
        noise = (rng.standard_normal(n_rx) + 1j * rng.standard_normal(n_rx)) * np.sqrt(n0 / 2)
        h_raw = quantize(h * scale)
        y_raw = quantize((h @ x + noise) * scale)
        hq = dequantize(h_raw)
        yq = dequantize(y_raw)
        n0_raw = int(round(n0 * scale ** 2 * 2 ** 32))
        n0q = n0_raw / 2 ** 32

        # LLRs below saturation need leaves within a window of the best one. The case is kept when,
        # at every depth, fewer than K/2 partial paths lie below the window plus two segment steps,
        # so no drop, hand-over or K limit can lose a leaf that sets one of them.
        perm, l, z = vblast_tree(hq, yq, qam, n0q, mmse)
        levels = partial_metrics(perm, l, z, qam)
        gain_raw = int(rng.integers(2048, 65536))
        window = LLR_MAX * n0q / (gain_raw / 4096)
        reach = levels[-1].min() + window + (7 * n0q if mmse else 0)
        alpha_raw = int(np.ceil(2.0 * reach / (n_rx * n0q) * 256))
        if alpha_raw > 65535:
            continue
        radius = alpha_raw / 256 * n_rx * n0q
        step = radius / segments
        if any(np.count_nonzero(level <= reach + 2 * step) > k // 2 for level in levels):
            continue
        metrics, all_words = exhaustive_metrics(hq, yq, qam)
        cases.append(dict(n_rx=n_rx, qam=qam, k=k, segments=segments, alpha=alpha_raw, n0_raw=n0_raw,
                          gain=gain_raw, mmse=mmse, fill=fill, h_raw=h_raw, y_raw=y_raw[None, :],
                          expected=maxlog(metrics, all_words, qam, n0q, gain_raw / 4096)))

    path = os.path.join(work, "soft_cases.txt")
    with open(path, "w") as stream:
        for case in cases:
            write_case(stream, case["n_rx"], case["qam"], case["k"], case["segments"], case["alpha"],
                       case["n0_raw"], case["gain"], case["mmse"], case["fill"], case["h_raw"], case["y_raw"])
    llr, _ = run_model(binary, path)

    failures = []
    checks = 0
    for index, case in enumerate(cases):
        seen = llr.get((index, 0))
        if seen is None:
            failures.append(f"soft case {index}: no LLRs from the model")
            continue
        expected = np.clip(case["expected"], -LLR_MAX, LLR_MAX)
        for bit, (model, ref) in enumerate(zip(seen, expected)):
            checks += 1
            sign_ok = model == 0 or abs(ref) < 0.5 or np.sign(model) == np.sign(ref)
            if not sign_ok or abs(model - ref) > 1.0:
                failures.append(f"soft case {index} (n_rx {case['n_rx']}, l {case['segments']}, mmse "
                                f"{int(case['mmse'])}, fill {case['fill']}) bit {bit}: expected {ref:.3f}, "
                                f"seen {model}")
    return checks, failures


# NOISE-FREE CASES
def noise_free_cases(rng, binary, work):
    """Every QAM order and QPSK mixed with 256-QAM; the hard decisions must be the sent bits."""
    layouts = [[0] * 4, [1] * 4, [2] * 4, [3] * 4, [0, 3, 0, 3], [3, 0, 3, 0], [0, 3, 1, 2, 3, 0, 2, 1]]
    cases = []
    for qam in layouts:
        for _ in range(4):
            n_layers = len(qam)
            n_rx = 64
            scale = 0.25
            h = random_channel(rng, n_rx, n_layers)
            sent = []
            x = np.zeros((16, n_layers), dtype=complex)
            for re in range(16):
                words = [int(rng.integers(0, 1 << qam_bits(code))) for code in qam]
                x[re] = [qam_point(code, w) * QAM_SCALE[code] for code, w in zip(qam, words)]
                sent.append([(w >> b) & 1 for w, code in zip(words, qam) for b in range(qam_bits(code))])
            n0_raw = int(round(1e-3 * scale ** 2 * 2 ** 32))
            cases.append(dict(n_rx=n_rx, qam=qam, h_raw=quantize(h * scale), y_raw=quantize((x @ h.T) * scale),
                              n0_raw=n0_raw, sent=sent))

    path = os.path.join(work, "noise_free_cases.txt")
    with open(path, "w") as stream:
        for case in cases:
            write_case(stream, case["n_rx"], case["qam"], 32, 16, 64, case["n0_raw"], 4096, False, 0,
                       case["h_raw"], case["y_raw"])
    _, hard = run_model(binary, path)

    failures = []
    checks = 0
    for index, case in enumerate(cases):
        for re, sent in enumerate(case["sent"]):
            checks += 1
            seen = hard.get((index, re))
            if seen != sent:
                names = ",".join(QAM_NAMES[c] for c in case["qam"])
                failures.append(f"noise-free case {index} ({names}) RE {re}: expected bits {sent}, seen {seen}")
    return checks, failures


# FALLBACK CASES
def fallback_cases(rng, binary, work):
    """A radius far below the noise, so depths fail twice and fall back; LLR signs must follow the best leaf."""
    cases = []
    for index in range(24):
        qam = [int(rng.integers(0, 4)) for _ in range(4)]
        n_rx = 64
        scale = 0.25
        n0 = 10 ** (-rng.uniform(10.0, 20.0) / 10)
        h = random_channel(rng, n_rx, 4)
        x = np.zeros((4, 4), dtype=complex)
        for re in range(4):
            x[re] = [qam_point(code, int(rng.integers(0, 1 << qam_bits(code)))) * QAM_SCALE[code] for code in qam]
        noise = (rng.standard_normal((4, n_rx)) + 1j * rng.standard_normal((4, n_rx))) * np.sqrt(n0 / 2)
        cases.append(dict(qam=qam, n0_raw=int(round(n0 * scale ** 2 * 2 ** 32)), fill=index % 2, mmse=index % 3 == 0,
                          h_raw=quantize(h * scale), y_raw=quantize((x @ h.T + noise) * scale)))

    path = os.path.join(work, "fallback_cases.txt")
    with open(path, "w") as stream:
        for case in cases:
            write_case(stream, 64, case["qam"], 32, 16, 1, case["n0_raw"], 4096, case["mmse"], case["fill"],
                       case["h_raw"], case["y_raw"])
    stats = {}
    llr, hard = run_model(binary, path, stats)

    failures = []
    checks = 0
    fallbacks = 0
    for key, values in llr.items():
        fallbacks += stats[key]["fallbacks"] > 0
        for bit, (value, decided) in enumerate(zip(values, hard[key])):
            checks += 1
            if (value > 0 and decided == 1) or (value < 0 and decided == 0):
                failures.append(f"fallback case {key[0]} RE {key[1]} (fill {cases[key[0]]['fill']}) bit {bit}: "
                                f"best leaf has bit {decided}, LLR {value}")
    checks += 1
    if fallbacks < len(llr) // 2:
        failures.append(f"fallback cases: only {fallbacks} of {len(llr)} vectors fell back")
    return checks, failures


def run(seed, build, cases=40):
    """Both comparisons; returns the number of checks and the failure lines."""
    build = os.path.abspath(build)
    binary = os.path.join(build, "model", "pra_ber")
    if not os.path.exists(binary):
        return 0, [f"model CLI {binary} missing"]
    work = os.path.join(build, "py", "exhaustive")
    os.makedirs(work, exist_ok=True)

    rng = np.random.default_rng(seed)
    soft_checks, soft_failures = soft_cases(rng, cases, binary, work)
    hard_checks, hard_failures = noise_free_cases(rng, binary, work)
    fallback_checks, fallback_failures = fallback_cases(rng, binary, work)
    print(f"soft LLR checks {soft_checks}, noise-free decisions {hard_checks}, fallback signs {fallback_checks}")
    return soft_checks + hard_checks + fallback_checks, soft_failures + hard_failures + fallback_failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--build", default=os.path.join(REPO, "build"))
    parser.add_argument("--cases", type=int, default=40)
    args = parser.parse_args()

    checks, failures = run(args.seed, args.build, args.cases)
    for line in failures[:40]:
        print(line)
    if len(failures) > 40:
        print(f"... {len(failures) - 40} more")
    print(f"exhaustive_maxlog: {'FAIL' if failures else 'PASS'} ({checks} checks, {len(failures)} failures)")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
