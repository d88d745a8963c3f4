import ctypes
import os
import subprocess

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

QAM_SCALE = np.array([1 / np.sqrt(2), 1 / np.sqrt(10), 1 / np.sqrt(42), 1 / np.sqrt(170)])
MAX_LAYERS = 8
MAX_GROUP = 16
L_FRAC = 22
M_FRAC = 23
Z_FRAC = 19
TOLERANCE = 2.0 ** -10


# CASE GENERATION
def channel(rng, n_rx, n_layers, cond, peak=0.9):
    """H = U S V^H with singular values spread log-evenly from 1 to 1/cond."""
    u, _ = np.linalg.qr(rng.standard_normal((n_rx, n_layers)) + 1j * rng.standard_normal((n_rx, n_layers)))
    v, _ = np.linalg.qr(rng.standard_normal((n_layers, n_layers)) + 1j * rng.standard_normal((n_layers, n_layers)))
    if n_layers > 1:
        sv = np.logspace(0, -np.log10(cond), n_layers)
    else:
        sv = np.ones(1)
    h = u @ np.diag(sv) @ v.conj().T
    h *= peak / max(np.abs(h.real).max(), np.abs(h.imag).max())
    return h


def quantize(values):
    """Complex doubles to raw s0.15 pairs, shape [..., 2]."""
    raw = np.stack([np.round(values.real * 32768), np.round(values.imag * 32768)], axis=-1)
    return np.clip(raw, -32768, 32767).astype(np.int16)


def from_raw(raw, frac):
    raw = np.asarray(raw, dtype=np.float64)
    return (raw[..., 0] + 1j * raw[..., 1]) / 2.0 ** frac


# REFERENCE
def block_exponent(g_diag_max):
    if g_diag_max <= 0:
        return 30
    e = 0
    while g_diag_max * 2.0 ** e >= 1.0:
        e -= 2
    while g_diag_max * 2.0 ** e < 0.25:
        e += 2
    return e


def gram(h, n0, mmse):
    g = h.conj().T @ h
    if mmse:
        g = g + n0 * np.eye(h.shape[1])
    return g


def vblast_order(g, scales, downlink=False):
    """Depth -> original layer, by min diag of the inverse of D G D over the remaining layers."""
    n = g.shape[0]
    if downlink:
        return list(range(n)), [None] * n
    remaining = list(range(n))
    order = []
    margins = []
    for _ in range(n):
        sub = g[np.ix_(remaining, remaining)]
        inverse = np.linalg.inv(sub)
        weighted = np.real(np.diag(inverse)) / scales[remaining] ** 2
        best = int(np.argmin(weighted))
        order.append(remaining[best])
        margins.append(weighted)
        del remaining[best]
    return order, margins


def weighted_diag(g, scales, remaining):
    sub = g[np.ix_(remaining, remaining)]
    return np.real(np.diag(np.linalg.inv(sub))) / scales[remaining] ** 2


def upper_lower_factor(b):
    """Lower triangular L' with a positive diagonal and b = L'^H L'."""
    n = b.shape[0]
    flip = np.eye(n)[::-1]
    c = np.linalg.cholesky(flip @ b @ flip)
    return flip @ c.conj().T @ flip


def reference_factor(h_s, n0_s, mmse, perm, scales):
    g = gram(h_s, n0_s, mmse)
    p = np.eye(g.shape[0])[:, perm]
    l_prime = upper_lower_factor(p.T @ g @ p)
    l = l_prime * scales[perm][np.newaxis, :]
    a = np.linalg.solve(l_prime.conj().T, p.T @ h_s.conj().T)
    return l, a


def rel_err(seen, expected):
    denominator = np.linalg.norm(expected)
    return np.linalg.norm(seen - expected) / denominator if denominator > 0 else np.linalg.norm(seen)


# MODEL BINDING
JOB_FIELDS = 19
OUT_WORDS = 8 + 8 + 4 + 8 + 2 * 64 + 2 * 64 + 2 + 2 * MAX_GROUP * MAX_LAYERS + 2 * MAX_LAYERS * 64


def model_library(build="build"):
    folder = os.path.join(REPO, build, "py")
    os.makedirs(folder, exist_ok=True)
    library = os.path.join(folder, "libpra_group_model.so")
    sources = [os.path.join(REPO, "model", name) for name in
               ("pra_group_model.cpp", "pra_qam.cpp", "pra_group_model.h", "pra_fixed.h", "pra_qam.h", "pra_types.h")]
    if not os.path.exists(library) or any(os.path.getmtime(s) > os.path.getmtime(library) for s in sources):
        subprocess.run(["g++", "-std=c++17", "-O2", "-shared", "-fPIC", "-o", library,
                        sources[0], sources[1]], check=True)
    return ctypes.CDLL(library)


class Model:
    def __init__(self, build="build"):
        self.lib = model_library(build)
        self.lib.pra_group_model_flat.restype = ctypes.c_int
        self.lib.pra_group_model_flat.argtypes = [
            ctypes.POINTER(ctypes.c_int64), ctypes.POINTER(ctypes.c_int16),
            ctypes.POINTER(ctypes.c_int16), ctypes.c_int, ctypes.POINTER(ctypes.c_int64)]

    def run(self, job, h_raw, y_raw):
        """job: dict of the Job fields; h_raw [layers][rx][2]; y_raw [re][rx][2]."""
        fields = np.zeros(JOB_FIELDS, dtype=np.int64)
        fields[0] = int(job.get("downlink", 0))
        fields[1] = job["n_rx"]
        fields[2] = job["n_layers"]
        fields[3:11] = (list(job["qam"]) + [0] * MAX_LAYERS)[:MAX_LAYERS]
        fields[11] = job.get("k", 32)
        fields[12] = job.get("segments", 16)
        fields[13] = job.get("alpha", 64)
        fields[14] = job.get("n0", 0)
        fields[15] = job.get("gain", 4096)
        fields[16] = len(y_raw)
        fields[17] = int(job.get("mmse", 0))
        fields[18] = int(job.get("fill", 0))
        h_flat = np.ascontiguousarray(h_raw, dtype=np.int16).reshape(-1)
        y_flat = np.ascontiguousarray(y_raw, dtype=np.int16).reshape(-1) if len(y_raw) else np.zeros(2, np.int16)
        out = np.zeros(OUT_WORDS, dtype=np.int64)
        status = self.lib.pra_group_model_flat(
            fields.ctypes.data_as(ctypes.POINTER(ctypes.c_int64)),
            h_flat.ctypes.data_as(ctypes.POINTER(ctypes.c_int16)),
            y_flat.ctypes.data_as(ctypes.POINTER(ctypes.c_int16)),
            len(y_raw), out.ctypes.data_as(ctypes.POINTER(ctypes.c_int64)))
        if status != 0:
            raise RuntimeError("model refused the job")
        return unpack(out)


def unpack(out):
    pos = 0

    def take(count):
        nonlocal pos
        chunk = out[pos:pos + count]
        pos += count
        return chunk

    head = take(8)
    ctx = {"loaded": bool(head[0]), "exp": int(head[1]), "rank_deficient": bool(head[2]),
           "re_count": int(head[3]), "a_frac": int(head[4])}
    ctx["perm"] = [int(v) for v in take(8)]
    ctx["radius"], ctx["seg_step"], ctx["scale_mant"], ctx["scale_exp"] = (int(v) for v in take(4))
    ctx["bias"] = [int(v) for v in take(8)]
    ctx["l"] = take(128).reshape(8, 8, 2)
    ctx["m"] = take(128).reshape(8, 8, 2)
    take(2)
    ctx["z"] = take(2 * MAX_GROUP * MAX_LAYERS).reshape(MAX_GROUP, MAX_LAYERS, 2)
    ctx["a"] = take(2 * MAX_LAYERS * 64).reshape(MAX_LAYERS, 64, 2)
    return ctx
