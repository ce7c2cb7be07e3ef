# =============================================================================
# float_ref.py : floating-point references for the model
# =============================================================================
import itertools

import numpy as np

PAM = {0: 2, 1: 4, 2: 8, 3: 16}
BITS = {0: 2, 1: 4, 2: 6, 3: 8}
NORM = {0: 2.0, 1: 10.0, 2: 42.0, 3: 170.0}
NAME = {0: "QPSK", 1: "16QAM", 2: "64QAM", 3: "256QAM"}


# -----------------------------------------------------------------------------
# NR modulation mapping, 3GPP TS 38.211 section 5.1
# -----------------------------------------------------------------------------
def nr_axis(bits):
    """Odd-integer amplitude of one axis from its bits (b0, b2, b4, ...)."""
    bits = [int(b) for b in bits]
    if len(bits) == 1:
        return 1 - 2 * bits[0]
    if len(bits) == 2:
        return (1 - 2 * bits[0]) * (2 - (1 - 2 * bits[1]))
    if len(bits) == 3:
        return (1 - 2 * bits[0]) * (4 - (1 - 2 * bits[1]) *
                                    (2 - (1 - 2 * bits[2])))
    return (1 - 2 * bits[0]) * (8 - (1 - 2 * bits[1]) *
                                (4 - (1 - 2 * bits[2]) *
                                 (2 - (1 - 2 * bits[3]))))


def nr_symbol(bits):
    """Lattice point (odd integers) of one symbol from its Q bits."""
    return complex(nr_axis(bits[0::2]), nr_axis(bits[1::2]))


def constellation(mod):
    """Points (lattice units) and their bit labels, in label order."""
    q = BITS[mod]
    labels = np.array(list(itertools.product([0, 1], repeat=q)), dtype=np.int8)
    points = np.array([nr_symbol(b) for b in labels])
    return points, labels


def axis_bits(mod):
    """Map from odd amplitude to the axis bits, as a dict."""
    points, labels = constellation(mod)
    table = {}
    for p, b in zip(points, labels):
        table[int(p.real)] = tuple(int(v) for v in b[0::2])
    return table


# -----------------------------------------------------------------------------
# Exhaustive ML, vectorized
# -----------------------------------------------------------------------------
def candidates(n, mod):
    """All N-layer candidate vectors and their bits (K by N, K by N*Q)."""
    points, labels = constellation(mod)
    count = len(points)
    idx = np.array(list(itertools.product(range(count), repeat=n)))
    xs = points[idx]
    bits = labels[idx].reshape(len(idx), n * BITS[mod])
    return xs, bits


def ml_features(xs):
    """Candidate features F so that ||y - H x||^2 = ||y||^2 + F(x) . W(H, y)."""
    n = xs.shape[1]
    cols = [np.abs(xs[:, i]) ** 2 for i in range(n)]
    for i in range(n):
        for j in range(i + 1, n):
            c = np.conj(xs[:, i]) * xs[:, j]
            cols += [2.0 * c.real, -2.0 * c.imag]
    for i in range(n):
        cols += [-2.0 * xs[:, i].real, -2.0 * xs[:, i].imag]
    return np.stack(cols, axis=1)


def ml_weights(h, y):
    """Per-vector weights W for ml_features, V by D."""
    g = np.einsum("vmi,vmj->vij", np.conj(h), h)
    z = np.einsum("vmi,vm->vi", np.conj(h), y)
    n = h.shape[2]
    cols = [g[:, i, i].real for i in range(n)]
    for i in range(n):
        for j in range(i + 1, n):
            cols += [g[:, i, j].real, g[:, i, j].imag]
    for i in range(n):
        cols += [z[:, i].real, z[:, i].imag]
    return np.stack(cols, axis=1)


def ml_detect(h, y, mod, batch=256, xs=None, bits=None):
    """Hard ML bits by exhaustive search over every candidate vector.

    h: V by M by N complex, y: V by M, both in unit-energy symbol units.
    The distance of every candidate is formed as one matrix product of the
    candidate features and the per-vector Gram weights.
    """
    v, m, n = h.shape
    if xs is None:
        xs, bits = candidates(n, mod)
    feats = ml_features(xs / np.sqrt(NORM[mod]))
    weights = ml_weights(h, y)
    out = np.zeros((v, bits.shape[1]), dtype=np.int8)
    for start in range(0, v, batch):
        d = feats @ weights[start:start + batch].T
        out[start:start + batch] = bits[np.argmin(d, axis=0)]
    return out


def ml_maxlog_llr(h, y, mod, sigma2, batch=128):
    """Exhaustive max-log LLRs in natural-log units, positive favouring 0.

    h: V by M by N complex, y: V by M, sigma2 the complex noise variance.
    The candidate distances are reshaped to one axis per layer, so the
    minimum for one layer's point is a reduction over the other axes.
    """
    v, m, n = h.shape
    xs, _ = candidates(n, mod)
    points, labels = constellation(mod)
    count = len(points)
    q = BITS[mod]
    feats = ml_features(xs / np.sqrt(NORM[mod]))
    weights = ml_weights(h, y)
    out = np.zeros((v, n * q))
    for start in range(0, v, batch):
        w = weights[start:start + batch]
        d = (feats @ w.T).reshape((count,) * n + (len(w),))
        for k in range(n):
            axes = tuple(a for a in range(n) if a != k)
            per_point = d.min(axis=axes) if axes else d
            for b in range(q):
                m0 = per_point[labels[:, b] == 0].min(axis=0)
                m1 = per_point[labels[:, b] == 1].min(axis=0)
                out[start:start + batch, k * q + b] = (m1 - m0) / sigma2
    return out


def ml_detect_direct(h, y, mod):
    """Hard ML bits by the plain distance, for checking ml_detect."""
    xs, bits = candidates(h.shape[2], mod)
    s = xs / np.sqrt(NORM[mod])
    out = np.zeros((h.shape[0], bits.shape[1]), dtype=np.int8)
    for i in range(h.shape[0]):
        r = y[i][:, None] - h[i] @ s.T
        out[i] = bits[np.argmin((np.abs(r) ** 2).sum(axis=0))]
    return out


def maxlog(metrics, bits, valid=None):
    """Max-log LLR (positive favours 0) over a leaf list, in metric units.

    metrics: K, bits: K by B. Returns (llr, present0, present1).
    """
    metrics = np.asarray(metrics, dtype=float)
    bits = np.asarray(bits)
    if valid is not None:
        metrics = metrics[valid]
        bits = bits[valid]
    big = np.inf
    m0 = np.where(bits == 0, metrics[:, None], big).min(axis=0)
    m1 = np.where(bits == 1, metrics[:, None], big).min(axis=0)
    p0 = np.isfinite(m0)
    p1 = np.isfinite(m1)
    llr = np.where(p0 & p1, m1 - m0, 0.0)
    return llr, p0, p1


# -----------------------------------------------------------------------------
# Sorted QR in floating point
# -----------------------------------------------------------------------------
def sorted_qr(a):
    """Sorted QR of Wuebben: modified Gram-Schmidt, smallest remaining norm
    first. Returns Q, R and the column order."""
    q = np.array(a, dtype=complex)
    n = q.shape[1]
    r = np.zeros((n, n), dtype=complex)
    order = list(range(n))
    norms = (np.abs(q) ** 2).sum(axis=0)
    for k in range(n):
        j = k + int(np.argmin(norms[k:]))
        q[:, [k, j]] = q[:, [j, k]]
        r[:, [k, j]] = r[:, [j, k]]
        norms[[k, j]] = norms[[j, k]]
        order[k], order[j] = order[j], order[k]
        r[k, k] = np.linalg.norm(q[:, k])
        if r[k, k] > 0:
            q[:, k] /= r[k, k]
        for l in range(k + 1, n):
            r[k, l] = np.vdot(q[:, k], q[:, l])
            q[:, l] -= r[k, l] * q[:, k]
            norms[l] -= abs(r[k, l]) ** 2
    return q, r, order


# -----------------------------------------------------------------------------
# Channel construction
# -----------------------------------------------------------------------------
def rayleigh(rng, count, m, n):
    return ((rng.standard_normal((count, m, n)) +
             1j * rng.standard_normal((count, m, n))) / np.sqrt(2.0))


def conditioned(rng, m, n, cond):
    """M by N channel with singular values spread log-evenly to cond."""
    a = rng.standard_normal((m, m)) + 1j * rng.standard_normal((m, m))
    b = rng.standard_normal((n, n)) + 1j * rng.standard_normal((n, n))
    u, _ = np.linalg.qr(a)
    w, _ = np.linalg.qr(b)
    sv = np.logspace(0.0, -np.log10(cond), n) if n > 1 else np.ones(1)
    sig = np.zeros((m, n))
    sig[:n, :n] = np.diag(sv)
    return u @ sig @ w.conj().T


# -----------------------------------------------------------------------------
# Fixed-point inputs
# -----------------------------------------------------------------------------
def noise_word(sigma_raw):
    """Noise word for a noise standard deviation in sample units."""
    sigma_field = int(round(sigma_raw * 16))
    sigma_field = max(1, min(0xFFFF, sigma_field))
    sigma_q = sigma_field / 16.0
    inv = 1.0 / (sigma_q * sigma_q)
    # (2048 + mf) 2^-(ef + 8) lies in [2^(3 - ef), 2^(4 - ef))
    ef = 3 - int(np.floor(np.log2(inv)))
    mant = int(round(inv * 2.0 ** (ef + 8)))
    if mant >= 4096:
        ef -= 1
        mant = int(round(inv * 2.0 ** (ef + 8)))
    ef = max(0, min(31, ef))
    mant = max(2048, min(4095, mant))
    return (sigma_field & 0xFFFF) | ((mant - 2048) << 16) | (ef << 27)


def to_int16(z):
    re = np.clip(np.round(z.real), -32768, 32767)
    im = np.clip(np.round(z.imag), -32768, 32767)
    return re + 1j * im


def normalized_ext(h_int, sigma_field, mod, scale):
    """[Hn; sn I] of the input scaling rule, computed apart from the model."""
    a = scale[mod]
    p_re = h_int.real.astype(np.int64) * a
    p_im = h_int.imag.astype(np.int64) * a
    ps = (sigma_field * a) >> 4
    mx = max(int(np.abs(p_re).max(initial=0)), int(np.abs(p_im).max(initial=0)),
             ps)
    s = max(0, mx.bit_length() - 1 - 11) if mx else 0

    def rnd(v, sh):
        if sh == 0:
            return v
        return (v + (1 << (sh - 1))) >> sh

    hn = rnd(p_re, s) + 1j * rnd(p_im, s)
    sn = rnd(sigma_field * a, s + 4)
    m, n = h_int.shape
    ext = np.zeros((m + n, n), dtype=complex)
    ext[:m] = hn
    ext[m:] = sn * np.eye(n)
    return ext, s, sn
