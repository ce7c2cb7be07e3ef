#!/usr/bin/env python3
# =============================================================================
# test_model.py : self-tests of the C reference model
# =============================================================================
import struct
import sys

import numpy as np

import float_ref as fr
import ms_model as mm

CHECKS = 0
FAILS = 0


def check(cond, what):
    global CHECKS, FAILS
    CHECKS += 1
    if not cond:
        FAILS += 1
        if FAILS <= 30:
            print("FAIL:", what)


# =============================================================================
# Reciprocal
# =============================================================================
def test_recip():
    worst = 0.0
    for r in range(0, 32768):
        value, lz = mm.recip(r)
        rf = max(r, 16)
        exp_lz = 16 - rf.bit_length()
        d = rf << exp_lz
        ideal = min(2.0 ** 31 / d, 65535.0)
        err = abs(value - ideal)
        worst = max(worst, err)
        if lz != exp_lz or err > 2.0:
            check(False, "recip r=%d: %d lz %d, ideal %.2f lz %d"
                  % (r, value, lz, ideal, exp_lz))
            return
    check(True, "recip")
    print("recip: worst error %.3f LSB over r = 0 to 32767" % worst)


# =============================================================================
# Slicer
# =============================================================================
def brute_order(pam, eps):
    points = list(range(-(pam - 1), pam, 2))
    return sorted(points, key=lambda x: (abs(eps - 1024 * x), -x))


def test_slicer():
    for pam in (2, 4, 8, 16):
        lim = (pam + 3) * 1024
        sweep = list(range(-lim, lim + 1)) + [-32768, -32767, 32766, 32767]
        bad = 0
        for eps in sweep:
            want = brute_order(pam, eps)
            got = [mm.slice_point(pam, eps, t) for t in range(pam)]
            if got != want:
                bad += 1
                if bad <= 3:
                    check(False, "slicer P=%d eps=%d: %s, want %s"
                          % (pam, eps, got, want))
        check(bad == 0, "slicer P=%d" % pam)

    rng = np.random.default_rng(3)
    worst = 0.0
    for _ in range(20000):
        r = int(rng.integers(16, 32768))
        e = int(rng.integers(-(1 << 17), 1 << 17))
        rc, lz = mm.recip(r)
        got = mm.eps(e, rc, lz)
        ideal = max(-32768.0, min(32767.0, e / r * 1024.0))
        worst = max(worst, abs(got - ideal))
    check(worst <= 1.0 + 1e-9, "eps within 1 LSB of 1024 e / r (%.3f)" % worst)
    print("eps: worst error %.3f LSB over 20,000 random (e, r)" % worst)


# =============================================================================
# QR against numpy.linalg.qr
# =============================================================================
def test_qr():
    rng = np.random.default_rng(11)
    worst_db = -np.inf
    worst_diag = 0.0
    cases = 0
    for trial in range(600):
        n = int(rng.integers(1, 5))
        m = int(rng.integers(n, 9))
        mod = int(rng.integers(0, 4))
        level = 2.0 ** rng.uniform(4, 14)
        h = fr.rayleigh(rng, 1, m, n)[0] * level
        if trial % 50 == 7:
            h[:, int(rng.integers(0, n))] = 0
        h_int = fr.to_int16(h)
        sigma_raw = level * 10 ** (-rng.uniform(0, 30) / 20)
        noise = fr.noise_word(sigma_raw)
        s, rrec, qh, q2h = mm.qr(n, m, mod, h_int, noise, full=True)
        rec = mm.unpack_rrec(rrec)
        ext, s_ref, sn = fr.normalized_ext(h_int, noise & 0xFFFF, mod,
                                           mm.SCALE)
        check(s == s_ref and rec["exp"] == s_ref,
              "qr block exponent %d, want %d" % (s, s_ref))
        perm = rec["perm"][:n]
        check(sorted(perm) == list(range(n)), "qr perm %s" % perm)
        if sorted(perm) != list(range(n)):
            continue

        r_model = rec["r"][:n, :n]
        q_h = np.hstack([qh[:n, :m], q2h[:n, :n]]) / 2.0 ** 14
        rebuilt = q_h.conj().T @ r_model
        target = ext[:, perm]
        err = np.linalg.norm(rebuilt - target) / np.linalg.norm(ext)
        err_db = 20 * np.log10(max(err, 1e-300))
        worst_db = max(worst_db, err_db)
        check(err_db < -45.0, "qr reconstruction %.1f dB (n=%d m=%d)"
              % (err_db, n, m))

        _, r_np = np.linalg.qr(target)
        d_np = np.abs(np.diag(r_np))
        d_model = np.real(np.diag(r_model))
        tol = 3.0 + 2e-4 * d_np
        dev = np.abs(d_model - d_np)
        worst_diag = max(worst_diag, float((dev - tol).max()))
        check(np.all(dev <= tol), "qr |diag R| %s, numpy %s" % (d_model, d_np))

        phase = np.diag(r_np) / np.where(d_np > 0, d_np, 1)
        r_aligned = np.conj(phase)[:, None] * r_np
        off = np.triu(np.ones((n, n), dtype=bool), 1)
        if n > 1:
            dev_off = np.abs(r_aligned[off] - r_model[off])
            colnorm = np.linalg.norm(target, axis=0)
            tol_off = 4.0 + 1e-3 * np.broadcast_to(colnorm[None, :],
                                                   (n, n))[off]
            check(np.all(dev_off <= tol_off), "qr off-diagonal R")

        q_f, r_f, order = fr.sorted_qr(ext)
        check(np.linalg.norm(q_f @ r_f - ext[:, order])
              <= 1e-9 * np.linalg.norm(ext), "float sorted QR")
        if order != perm:
            # accept only a near tie in the float norms
            ok = True
            for k in range(n):
                prev = [perm[i] for i in range(k)]
                sub = ext[:, prev]
                if prev:
                    qb, _ = np.linalg.qr(sub)
                    proj = ext - qb @ (qb.conj().T @ ext)
                else:
                    proj = ext
                norms = (np.abs(proj) ** 2).sum(axis=0)
                rest = [j for j in range(n) if j not in prev]
                best = min(norms[j] for j in rest)
                if norms[perm[k]] > best * 1.01 + 64:
                    ok = False
            check(ok, "qr column order %s, float %s" % (perm, order))
        cases += 1
    print("qr: %d channels, worst reconstruction %.1f dB, worst |diag| margin "
          "%.2f" % (cases, worst_db, worst_diag))


# =============================================================================
# Rotation
# =============================================================================
def test_rot():
    rng = np.random.default_rng(5)
    worst = 0.0
    for _ in range(300):
        n = int(rng.integers(1, 5))
        m = int(rng.integers(n, 9))
        mod = int(rng.integers(0, 4))
        h = fr.to_int16(fr.rayleigh(rng, 1, m, n)[0] * 3000)
        noise = fr.noise_word(300.0)
        s, rrec, qh, _ = mm.qr(n, m, mod, h, noise)
        y = fr.to_int16((rng.standard_normal(m) + 1j * rng.standard_normal(m))
                        * 4000)
        yp = mm.rot(n, m, rrec, qh, y)
        acc = qh[:n, :m] @ y
        ideal = acc * 2.0 ** (2 - s)
        for k in range(n):
            for lvl, v in ((2 * k + 1, ideal[k].real), (2 * k, ideal[k].imag)):
                v = max(-524288.0, min(524287.0, v))
                worst = max(worst, abs(yp[lvl] - v))
        check(all(v == 0 for v in yp[2 * n:]), "rot upper levels zero")
    check(worst <= 0.5 + 1e-9, "rot within rounding (%.3f)" % worst)
    print("rot: worst error %.3f LSB" % worst)


# =============================================================================
# Search and LLRs against a float max-log over the same leaf list
# =============================================================================
AXIS_BITS = {mod: fr.axis_bits(mod) for mod in range(4)}


def gray_bits(mod, x_re, x_im):
    table = AXIS_BITS[mod]
    b_re = table[int(x_re)]
    b_im = table[int(x_im)]
    out = []
    for i in range(len(b_re)):
        out += [b_re[i], b_im[i]]
    return out


def random_vector(rng, n, m, mod, snr_db):
    """Integer channel, received vector and noise word of one random vector."""
    g = 2048.0
    h = fr.rayleigh(rng, 1, m, n)[0]
    pts, _ = fr.constellation(mod)
    sym = pts[rng.integers(0, len(pts), n)]
    sigma = 10 ** (-snr_db / 20)
    y = h @ (sym / np.sqrt(fr.NORM[mod])) + sigma * (
        rng.standard_normal(m) + 1j * rng.standard_normal(m)) / np.sqrt(2)
    return fr.to_int16(h * g), fr.to_int16(y * g), fr.noise_word(sigma * g)


def random_span(rng, n, mod):
    pam = fr.PAM[mod]
    span = [1] * 8
    budget = 64
    for l in rng.permutation(2 * n):
        span[l] = int(rng.integers(1, min(pam, budget) + 1))
        budget //= span[l]
    return span


TRIALS = 1500


def test_search_llr():
    rng = np.random.default_rng(7)
    worst_dist = 0.0
    worst_llr = 0.0
    vectors = 0
    saturated = 0
    mm.lib.ms_model_invariant_reset()
    for trial in range(TRIALS):
        n = int(rng.integers(1, 5))
        m = int(rng.integers(n, 9))
        mod = int(rng.integers(0, 4))
        pam = fr.PAM[mod]
        q = fr.BITS[mod]
        span = random_span(rng, n, mod)
        snr_db = rng.uniform(0, 35)
        h_int, y_int, noise = random_vector(rng, n, m, mod, snr_db)
        s, rrec, qh, _ = mm.qr(n, m, mod, h_int, noise)
        rec = mm.unpack_rrec(rrec)
        yp = mm.rot(n, m, rrec, qh, y_int)
        leaves, x, dist, ok = mm.search(n, mod, span, rrec, yp)
        check(leaves == int(np.prod(span[:2 * n])), "search leaf count")
        check(bool(ok[0]), "slot 0 valid")

        # real-valued R~ in float
        r = rec["r"]
        rt = np.zeros((2 * n, 2 * n))
        for k in range(n):
            rt[2 * k + 1, 2 * k + 1] = rt[2 * k, 2 * k] = r[k, k].real
            for j in range(k + 1, n):
                rt[2 * k + 1, 2 * j + 1] = r[k, j].real
                rt[2 * k + 1, 2 * j] = -r[k, j].imag
                rt[2 * k, 2 * j + 1] = r[k, j].imag
                rt[2 * k, 2 * j] = r[k, j].real
        ypv = np.array(yp[:2 * n], dtype=float)
        fdist = np.array([((ypv - rt @ x[i, :2 * n]) ** 2).sum() / 1024.0
                          for i in range(64)])
        resid = ypv[None, :] - x[:, :2 * n] @ rt.T
        unsat = (dist < (1 << 20) - 1) & np.all(np.abs(resid) <= 32767, axis=1)
        if unsat.any():
            dev = np.abs(fdist[unsat] - dist[unsat])
            worst_dist = max(worst_dist, float(dev.max()))
            check(np.all(dev <= 0.5 * 2 * n + 1e-9), "leaf distance vs float")

        # leaf symbols must be legal lattice points
        check(np.all(np.abs(x[:, :2 * n]) <= pam - 1)
              and np.all(x[:, :2 * n] % 2 == 1)
              and np.all(x[:, 2 * n:] == 0), "leaf symbols")

        # a-priori on half of the vectors
        la = np.zeros(32, dtype=np.int64)
        if trial % 2:
            la[:] = rng.integers(-128, 128, 32)
        clip = int(rng.integers(1, 128))
        llr, clipf, missf = mm.llr(n, mod, clip, rrec, x, dist, ok, la)

        sig2 = rec["sig2"]
        nw = rec["noise"]
        mi = 2048 + ((nw >> 16) & 0x7FF)
        ei = (nw >> 27) & 0x1F
        scale = mi * 2.0 ** (2 * s - 28 - ei)
        perm = rec["perm"]
        bits = np.array([sum((gray_bits(mod, x[i, 2 * k + 1], x[i, 2 * k])
                              for k in range(n)), []) for i in range(64)])
        bias = sig2 * (x[:, :2 * n] ** 2).sum(axis=1) / 16.0
        if np.any(bias[ok] >= (1 << 20) - 1):
            saturated += 1
            continue
        metric = dist - bias
        la_pos = np.array([la[8 * perm[k] + b] for k in range(n)
                           for b in range(q)], dtype=float)
        metric = metric + (bits * la_pos[None, :]).sum(axis=1) * sig2 * \
            fr.NORM[mod] / 64.0
        if (np.any(np.abs(metric) > (1 << 20) - 8) or
                np.abs(la).max() * sig2 * fr.NORM[mod] / 64.0 >= 1 << 20):
            continue
        fl, p0, p1 = fr.maxlog(metric, bits, ok)
        ld = np.clip(fl * scale, -32768, 32767)
        ld = np.where(p0 & p1, ld, np.where(p0, clip, -clip))
        le = ld - la_pos
        want = np.clip(le, -clip, clip)
        got = np.array([llr[8 * k + b] for k in range(n) for b in range(q)])
        tol = 1.0 + 2.0 * scale * (n + 0.5 + (n * q if trial % 2 else 0))
        dev = np.abs(got - want)
        worst_llr = max(worst_llr, float((dev / tol).max()))
        check(np.all(dev <= tol), "llr vs float max-log: %s vs %s (trial %d)"
              % (got, np.round(want, 2), trial))
        gm = np.array([missf[8 * k + b] for k in range(n) for b in range(q)])
        check(np.array_equal(gm, ~(p0 & p1)), "miss flags")
        vectors += 1
    check(mm.invariant_errors() == 0,
          "model invariants: %d errors" % mm.invariant_errors())
    print("search/llr: %d vectors, worst distance error %.2f, worst LLR error "
          "%.2f of tolerance, %d vectors with a saturated bias skipped"
          % (vectors, worst_dist, worst_llr, saturated))


# =============================================================================
# Gray map against TS 38.211 and py3gpp
# =============================================================================
def test_gray():
    try:
        from py3gpp import nrSymbolModulate
    except ImportError:
        nrSymbolModulate = None
        print("gray: py3gpp not importable, TS 38.211 formula only")

    names = {0: "QPSK", 1: "16QAM", 2: "64QAM", 3: "256QAM"}
    rrec = [0] * 16
    # a large noise mantissa and exponent do not matter: every bit is missing
    rrec[12] = 0x08000000
    for mod in range(4):
        pts, labels = fr.constellation(mod)
        q = fr.BITS[mod]
        if nrSymbolModulate is not None:
            ref = np.asarray(nrSymbolModulate(labels.ravel().astype(int),
                                              names[mod]))
            check(np.allclose(ref * np.sqrt(fr.NORM[mod]), pts, atol=1e-6),
                  "38.211 formula vs py3gpp for %s" % names[mod])
        for p, lab in zip(pts, labels):
            x = np.zeros(512, dtype=np.int64)
            x[1] = int(p.real)
            x[0] = int(p.imag)
            ok = np.zeros(64, dtype=int)
            ok[0] = 1
            dist = np.zeros(64, dtype=np.int64)
            llr, _, missf = mm.llr(1, mod, 100, rrec, x, dist, ok)
            got = [0 if llr[b] > 0 else 1 for b in range(q)]
            check(got == list(lab) and all(missf[:q]),
                  "gray %s point %s: bits %s, want %s"
                  % (names[mod], p, got, list(lab)))


# =============================================================================
# Single-layer LLR signs against py3gpp's demodulator
# =============================================================================
def test_single_layer():
    try:
        from py3gpp import nrSymbolDemodulate
    except ImportError:
        check(False, "py3gpp not importable for the single-layer test")
        return
    rng = np.random.default_rng(13)
    names = {0: "QPSK", 1: "16QAM"}
    compared = 0
    for mod, span in ((0, [2, 2, 1, 1, 1, 1, 1, 1]),
                      (1, [4, 4, 1, 1, 1, 1, 1, 1])):
        pts, _ = fr.constellation(mod)
        q = fr.BITS[mod]
        for _ in range(400):
            h = (rng.standard_normal() + 1j * rng.standard_normal()) / 1.414
            sigma = 10 ** (-rng.uniform(0, 20) / 20)
            sym = pts[rng.integers(0, len(pts))] / np.sqrt(fr.NORM[mod])
            y = h * sym + sigma * (rng.standard_normal()
                                   + 1j * rng.standard_normal()) / 1.414
            g = 4096.0
            h_int = fr.to_int16(np.array([[h * g]]))
            y_int = fr.to_int16(np.array([y * g]))
            noise = fr.noise_word(sigma * g)
            hq = complex(h_int[0, 0]) / g
            z = (y_int[0] / g) / hq
            ref = np.asarray(nrSymbolDemodulate(
                np.array([z]), names[mod], nVar=sigma ** 2 / abs(hq) ** 2))
            llr = mm.detect(1, 1, mod, span, 127,
                            [int(h_int[0, 0].real), int(h_int[0, 0].imag)],
                            noise, [int(y_int[0].real), int(y_int[0].imag)])
            for b in range(q):
                if abs(ref[b]) > 2.0 and llr[b] != 0:
                    compared += 1
                    check(np.sign(ref[b]) == np.sign(llr[b]),
                          "%s bit %d: model %d, py3gpp %.2f"
                          % (names[mod], b, llr[b], ref[b]))
    check(compared > 1000, "single-layer bits compared: %d" % compared)
    print("single layer: %d LLR signs agree with py3gpp" % compared)


# =============================================================================
# Fast exhaustive ML against the plain distance
# =============================================================================
def test_ml():
    rng = np.random.default_rng(9)
    for n, m, mod in ((4, 4, 1), (2, 2, 3), (1, 2, 0), (3, 4, 2)):
        pts, _ = fr.constellation(mod)
        h = fr.rayleigh(rng, 100, m, n)
        s = pts[rng.integers(0, len(pts), (100, n))] / np.sqrt(fr.NORM[mod])
        y = np.einsum("vmn,vn->vm", h, s) + 0.2 * (
            rng.standard_normal((100, m)) + 1j * rng.standard_normal((100, m)))
        fast = fr.ml_detect(h, y, mod)
        plain = fr.ml_detect_direct(h, y, mod)
        check(np.array_equal(fast, plain), "ML by Gram weights, n=%d mod=%d"
              % (n, mod))


# =============================================================================
# Whole job against the stage functions and the memory layout
# =============================================================================
def desc_words(**f):
    w = [0] * 16
    w[0] = f["rb_start"] | (f["rb_count"] << 16)
    w[1] = (f["n"] | ((f["m"] & 15) << 4) | ((f["m"] >> 4) << 10) |
            (f["mod"] << 8) | (f["clip"] << 16) | (f.get("flags", 0) << 24))
    span = list(f["span"]) + [0] * (16 - len(f["span"]))
    for i, word in enumerate((2, 3, 14, 15)):
        w[word] = (span[4 * i] | (span[4 * i + 1] << 8) |
                   (span[4 * i + 2] << 16) | (span[4 * i + 3] << 24))
    w[4] = f.get("cookie", 0x600D)
    w[5] = f["y"] & 0xFFFFFFFF
    w[6] = f["llr"] & 0xFFFFFFFF
    w[7] = f["h"] & 0xFFFFFFFF
    w[8] = f["noise"] & 0xFFFFFFFF
    w[9] = f.get("ctx", 0) & 0xFFFFFFFF
    w[10] = ((f["y"] >> 32) | ((f["llr"] >> 32) << 8) | ((f["h"] >> 32) << 16)
             | ((f["noise"] >> 32) << 24))
    w[11] = f.get("ctx", 0) >> 32
    w[12] = f["y_pitch"]
    w[13] = f["llr_pitch"]
    return w


def write_words(addr, words):
    mm.mem_write_bytes(addr, struct.pack("<%dI" % len(words),
                                         *[w & 0xFFFFFFFF for w in words]))


def sample_word(z):
    return (int(z.real) & 0xFFFF) | ((int(z.imag) & 0xFFFF) << 16)


def build_job(rng, n, m, mod, rbs, snr_db=20.0):
    base = dict(h=0x1_0000_0000, y=0x1_0010_0000, noise=0x1_0020_0000,
                llr=0x1_0030_0004, ctx=0x1_0040_0000)
    g = 2048.0
    pts, _ = fr.constellation(mod)
    sigma = 10 ** (-snr_db / 20)
    chans = fr.to_int16(fr.rayleigh(rng, rbs * 12, m, n) * g)
    words = [sample_word(chans[f][i, j]) for f in range(rbs * 12)
             for i in range(m) for j in range(n)]
    write_words(base["h"], words)
    noises = [fr.noise_word(sigma * g * (1 + 0.1 * j)) for j in range(rbs)]
    write_words(base["noise"], noises)
    y_pitch = 4 * 12 * rbs * m + 36
    ys = {}
    for t in range(14):
        row = []
        for f in range(rbs * 12):
            sym = pts[rng.integers(0, len(pts), n)] / np.sqrt(fr.NORM[mod])
            y = chans[f] / g @ sym + sigma * (
                rng.standard_normal(m) + 1j * rng.standard_normal(m)) / 1.414
            yi = fr.to_int16(y * g)
            ys[(t, f)] = yi
            row += [sample_word(v) for v in yi]
        write_words(base["y"] + t * y_pitch, row)
    return base, chans, noises, ys, y_pitch


def test_job():
    rng = np.random.default_rng(21)
    mm.mem_reset()
    mm.set_build(False)
    mm.lib.ms_model_invariant_reset()
    n, m, mod, rbs = 2, 3, 1, 3
    q = fr.BITS[mod]
    span = [1, 1, 2, 4, 0, 0, 0, 0]
    base, chans, noises, ys, y_pitch = build_job(rng, n, m, mod, rbs)
    llr_pitch = 12 * rbs * n * q + 8
    desc = desc_words(rb_start=10, rb_count=rbs, n=n, m=m, mod=mod, clip=60,
                      span=span, y=base["y"], llr=base["llr"], h=base["h"],
                      noise=base["noise"], y_pitch=y_pitch,
                      llr_pitch=llr_pitch, cookie=0xC00C1E)
    write_words(0x2000, desc)
    status = mm.run_job(2, 3, 0x1234, 0x2000, 0x3000)
    rec = mm.job_record()
    check(status == 0, "job status %d" % status)
    check(rec[0] == 0xC00C1E and rec[1] == (0 | (2 << 8) | (3 << 10)
                                            | (0x1234 << 16)),
          "completion words 0 and 1: %s" % [hex(v) for v in rec[:2]])
    check(rec[2] == 168 * rbs and rec[5:] == [0, 0, 0], "completion counts")
    got_rec = struct.unpack("<8I", mm.mem_read_bytes(0x3000, 32))
    check(list(got_rec) == rec, "completion record in memory")

    # each vector recomputed from its own inputs and placed by the layout
    bad = 0
    clipped = 0
    missing = 0
    for j in range(rbs):
        for sc in range(12):
            f = 12 * j + sc
            s, rrec, qh, _ = mm.qr(n, m, mod, chans[f], noises[j])
            for t in range(14):
                yp = mm.rot(n, m, rrec, qh, ys[(t, f)])
                _, x, dist, ok = mm.search(n, mod, span, rrec, yp)
                llr, clipf, missf = mm.llr(n, mod, 60, rrec, x, dist, ok)
                perm = mm.unpack_rrec(rrec)["perm"]
                clipped += int(clipf.sum())
                missing += int(missf.sum())
                for k in range(n):
                    for b in range(q):
                        a = (base["llr"] + t * llr_pitch
                             + (f * n + perm[k]) * q + b)
                        v = mm.lib.ms_model_mem_read(a)
                        if v != (llr[8 * k + b] & 0xFF):
                            bad += 1
    check(bad == 0, "job LLR bytes at the interface layout (%d wrong)" % bad)
    check(rec[3] == clipped and rec[4] == missing, "clip and miss counts")
    check(not mm.job_wrote(base["llr"] - 1)
          and not mm.job_wrote(base["llr"] + 12 * rbs * n * q),
          "no write outside the LLR rows")

    # read error in tile 1: tiles 1 and up untouched
    before = mm.mem_read_bytes(base["llr"], 14 * llr_pitch)
    mm.mem_write_bytes(base["llr"], bytes(len(before)))
    err_addr = base["y"] + 5 * y_pitch + 4 * (12 * 1 * m + 7)
    mm.read_error(err_addr, 2)
    status = mm.run_job(0, 1, 7, 0x2000, 0x3000)
    rec = mm.job_record()
    burst = mm.job_err_bursts()
    check(status == 3 and mm.job_fail_tile() == 1, "read error status")
    check(len(burst) == 1 and rec[5] == burst[0][0] & 0xFFFFFFFF
          and rec[6] == ((burst[0][0] >> 32) | (2 << 8)),
          "read error address %s" % [hex(v) for v in rec[5:7]])
    check(burst[0][0] <= err_addr < burst[0][0] + 512
          and burst[0][0] % 32 == 0, "error burst holds the beat")
    untouched = all(not mm.job_wrote(base["llr"] + t * llr_pitch
                                     + (12 * j * n) * q + i)
                    for t in range(14) for j in (1, 2)
                    for i in range(12 * n * q))
    check(untouched, "tiles at and after the failed tile untouched")
    check(rec[2] == 168, "vectors written before the failed tile")
    mm.read_error(err_addr, 0)

    # invalid descriptors
    invalid = [dict(n=0), dict(n=5), dict(m=1), dict(m=9), dict(rb_count=0),
               dict(rb_start=271), dict(clip=0), dict(clip=128),
               dict(span=[1, 1, 5, 4, 0, 0, 0, 0]),
               dict(span=[1, 0, 2, 4, 0, 0, 0, 0]),
               dict(span=[4, 4, 4, 4, 0, 0, 0, 0]), dict(y=base["y"] + 2),
               dict(llr_pitch=llr_pitch + 1), dict(flags=1 << 2)]
    for change in invalid:
        fields = dict(rb_start=10, rb_count=rbs, n=n, m=m, mod=mod, clip=60,
                      span=span, y=base["y"], llr=base["llr"], h=base["h"],
                      noise=base["noise"], y_pitch=y_pitch,
                      llr_pitch=llr_pitch)
        fields.update(change)
        write_words(0x2000, desc_words(**fields))
        status = mm.run_job(0, 0, 0, 0x2000, 0x3000)
        rec = mm.job_record()
        check(status == 1 and rec[2:] == [0] * 6, "invalid %s" % change)

    # spill, then reload, in the iterative build
    mm.set_build(True)
    fields = dict(rb_start=0, rb_count=rbs, n=n, m=m, mod=mod, clip=60,
                  span=span, y=base["y"], llr=base["llr"], h=base["h"],
                  noise=base["noise"], y_pitch=y_pitch, llr_pitch=llr_pitch,
                  ctx=base["ctx"])
    write_words(0x2000, desc_words(flags=1 << 2, **fields))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0, "spill job")
    first = mm.mem_read_bytes(base["llr"], 14 * llr_pitch)
    mm.mem_write_bytes(base["llr"], bytes(len(first)))
    write_words(0x2000, desc_words(flags=1 << 3, **fields))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0, "reload job")
    check(mm.mem_read_bytes(base["llr"], 14 * llr_pitch) == first,
          "reloaded LLRs equal the first pass")
    write_words(0x2000, desc_words(flags=1 << 2, **dict(fields, ctx=32)))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 1, "misaligned context")

    # stream out: one frame per RB of 21 N Q beats
    mm.extr_reset()
    write_words(0x2000, desc_words(flags=1 << 5, **fields))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0, "stream job")
    beats = mm.extr_pop_all()
    check(len(beats) == rbs * 21 * n * q
          and [b[2] for b in beats].count(1) == rbs
          and beats[-1][2] == 1, "extrinsic frames")
    stream = b"".join(struct.pack("<II", lo, hi) for lo, hi, _ in beats)
    expect = bytearray()
    for j in range(rbs):
        for i in range(168):
            t, sc = divmod(i, 12)
            f = 12 * j + sc
            expect += first[t * llr_pitch + f * n * q:
                            t * llr_pitch + (f + 1) * n * q]
    check(stream == bytes(expect), "extrinsic stream equals memory LLRs")
    check(mm.run_job(1, 0, 0, 0x2000, 0x3000) == 1, "stream job on ring 1")

    # a-priori of zeros changes nothing; a short frame is a framing error
    mm.apri_reset()
    for j in range(rbs):
        for i in range(21 * n * q):
            mm.apri_push(0, 0, i == 21 * n * q - 1)
    write_words(0x2000, desc_words(flags=1 << 4, **fields))
    mm.mem_write_bytes(base["llr"], bytes(len(first)))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0, "a-priori job")
    check(mm.mem_read_bytes(base["llr"], 14 * llr_pitch) == first,
          "zero a-priori gives the same LLRs")
    mm.apri_reset()
    for i in range(21 * n * q):
        mm.apri_push(0, 0, i == 21 * n * q - 1)
    for i in range(10):
        mm.apri_push(0, 0, i == 9)
    for j in range(rbs - 2):
        for i in range(21 * n * q):
            mm.apri_push(0, 0, i == 21 * n * q - 1)
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 5
          and mm.job_fail_tile() == 1, "early TLAST is a framing error")
    check(mm.job_record()[2] == 168 + (10 * 8) // (n * q),
          "vectors with complete a-priori")
    check(mm.apri_left() == 0, "frames of killed tiles taken")

    # a job run again from the same a-priori position takes the same frames,
    # and a missing TLAST drops the beats up to the next one
    mm.apri_reset()
    for j in range(rbs):
        for i in range(21 * n * q):
            mm.apri_push(0x01020304 * (j + 1), 0, i == 21 * n * q - 1)
    start = mm.apri_tell()
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0 and mm.apri_left() == 0,
          "a-priori job takes its frames")
    again = mm.mem_read_bytes(base["llr"], 14 * llr_pitch)
    mm.apri_seek(start)
    check(mm.apri_left() == rbs * 21 * n * q, "a-priori stream rewound")
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0
          and mm.mem_read_bytes(base["llr"], 14 * llr_pitch) == again,
          "rewound job repeats its LLRs")
    mm.apri_reset()
    for i in range(21 * n * q):
        mm.apri_push(0, 0, 0)
    for i in range(3):
        mm.apri_push(0, 0, i == 2)
    for j in range(rbs - 1):
        for i in range(21 * n * q):
            mm.apri_push(0, 0, i == 21 * n * q - 1)
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 5
          and mm.job_fail_tile() == 0 and mm.apri_left() == 0,
          "missing TLAST is a framing error and drops to the next TLAST")
    check(mm.invariant_errors() == 0,
          "job invariants: %d errors" % mm.invariant_errors())


# =============================================================================
# Layer-permutation mode
# =============================================================================
def forced_order(ext, root):
    """Column order of the rule, in float: smallest projected norm first
    among the columns other than root, root last. Returns the order and the
    projected norms seen at each step."""
    n = ext.shape[1]
    order = []
    seen = []
    for k in range(n):
        if order:
            qb, _ = np.linalg.qr(ext[:, order])
            proj = ext - qb @ (qb.conj().T @ ext)
        else:
            proj = ext
        norms = (np.abs(proj) ** 2).sum(axis=0)
        rest = [j for j in range(n) if j not in order and
                (j != root or k == n - 1)]
        order.append(min(rest, key=lambda j: norms[j]))
        seen.append((norms, rest))
    return order, seen


def test_permute_qr():
    rng = np.random.default_rng(31)
    worst_db = -np.inf
    decompositions = 0
    same_as_normal = 0
    mm.lib.ms_model_invariant_reset()
    for trial in range(250):
        n = int(rng.integers(1, 5))
        m = int(rng.integers(n, 9))
        mod = int(rng.integers(0, 4))
        level = 2.0 ** rng.uniform(4, 14)
        h = fr.rayleigh(rng, 1, m, n)[0] * level
        if trial % 40 == 9:
            h[:, int(rng.integers(0, n))] = 0
        h_int = fr.to_int16(h)
        noise = fr.noise_word(level * 10 ** (-rng.uniform(0, 30) / 20))
        ext, s_ref, _ = fr.normalized_ext(h_int, noise & 0xFFFF, mod,
                                          mm.SCALE)
        s0, rrec0, qh0, _ = mm.qr(n, m, mod, h_int, noise, full=True)
        s1, rrec1, _, _ = mm.qr(n, m, mod, h_int, noise, root=-1)
        check(s1 == s0 and rrec1 == rrec0, "qr root -1 is the normal QR")
        normal_perm = mm.unpack_rrec(rrec0)["perm"][:n]
        for rho in range(n):
            s, rrec, qh, q2h = mm.qr(n, m, mod, h_int, noise, root=rho)
            rec = mm.unpack_rrec(rrec)
            perm = rec["perm"][:n]
            check(sorted(perm) == list(range(n)) and perm[-1] == rho,
                  "forced root %d: perm %s" % (rho, perm))
            if sorted(perm) != list(range(n)):
                continue
            check(s == s_ref and rec["exp"] == s_ref
                  and rec["sig2"] == mm.unpack_rrec(rrec0)["sig2"]
                  and rec["noise"] == noise,
                  "forced root shares EXP, SIG2 and NOISE")

            # Order of the rule, near ties in the float norms accepted
            order, seen = forced_order(ext, rho)
            if order != perm:
                ok = True
                prev = []
                for k in range(n):
                    if prev:
                        qb, _ = np.linalg.qr(ext[:, prev])
                        proj = ext - qb @ (qb.conj().T @ ext)
                    else:
                        proj = ext
                    norms = (np.abs(proj) ** 2).sum(axis=0)
                    rest = [j for j in range(n) if j not in prev and
                            (j != rho or k == n - 1)]
                    if perm[k] not in rest or (
                            norms[perm[k]] > min(norms[j] for j in rest)
                            * 1.01 + 64):
                        ok = False
                    prev.append(perm[k])
                check(ok, "forced order %s, float rule %s" % (perm, order))

            # Q R against H_ext with the columns in that order
            q_h = np.hstack([qh[:n, :m], q2h[:n, :n]]) / 2.0 ** 14
            target = ext[:, perm]
            rebuilt = q_h.conj().T @ rec["r"][:n, :n]
            err = np.linalg.norm(rebuilt - target) / np.linalg.norm(ext)
            err_db = 20 * np.log10(max(err, 1e-300))
            worst_db = max(worst_db, err_db)
            check(err_db < -45.0, "forced root reconstruction %.1f dB"
                  % err_db)
            _, r_np = np.linalg.qr(target)
            d_np = np.abs(np.diag(r_np))
            dev = np.abs(np.real(np.diag(rec["r"][:n, :n])) - d_np)
            check(np.all(dev <= 3.0 + 2e-4 * d_np),
                  "forced root |diag R| against numpy.linalg.qr")

            # A root that the sorted order already puts last changes nothing
            if normal_perm[-1] == rho and order == forced_order(ext, -1)[0]:
                same_as_normal += 1
                check(rrec == rrec0 and np.array_equal(qh, qh0),
                      "root %d already last: decomposition unchanged" % rho)
            decompositions += 1
    check(same_as_normal > 50, "decompositions equal to the normal one: %d"
          % same_as_normal)
    check(mm.invariant_errors() == 0, "forced root invariants")
    print("permute qr: %d decompositions, worst reconstruction %.1f dB"
          % (decompositions, worst_db))


def permute_span(rng, n, mod):
    """Random lower spans within the leaf limit of the root cross."""
    pam = fr.PAM[mod]
    span = [1] * 8
    budget = 64 // (pam + 1)
    for l in rng.permutation(max(0, 2 * n - 2)):
        span[l] = int(rng.integers(1, min(pam, budget) + 1))
        budget //= span[l]
    return span


def rnd_shift(v, sh):
    return v if sh <= 0 else (v + (1 << (sh - 1))) >> sh


def slice_level(n, pam, rec, r, yp, xq, l, rank, orders):
    # One real level of the contract: cancel the layers above, scale by the
    # reciprocal and take the symbol of the given Schnorr-Euchner rank. The
    # cancelled value is returned unclamped for the distance.
    k = l // 2
    e = int(yp[l])
    for j in range(k + 1, n):
        a, b = int(r[k, j].real), int(r[k, j].imag)
        if l & 1:
            e -= a * xq[2 * j + 1] - b * xq[2 * j]
        else:
            e -= b * xq[2 * j + 1] + a * xq[2 * j]
    e20 = max(-(1 << 19), min((1 << 19) - 1, e))
    eps = rnd_shift(e20 * rec["recip"][k], 21 - rec["lz"][k])
    eps = max(-32768, min(32767, eps))
    if eps not in orders:
        orders[eps] = brute_order(pam, eps)
    return e, orders[eps][rank]


def ref_search_root(n, mod, span, rec, yp):
    """Slot symbols of the root cross from the contract, in Python."""
    pam = fr.PAM[mod]
    r = rec["r"]
    orders = {}
    ranks = np.zeros((64, 8), dtype=int)
    weight = [1] * 8
    for l in range(2 * n - 4, -1, -1):
        weight[l] = weight[l + 1] * span[l + 1]
    for q in range(64):
        root, u = q % (pam + 1), q // (pam + 1)
        ranks[q, 2 * n - 1] = root if 1 <= root <= pam // 2 else 0
        ranks[q, 2 * n - 2] = root - pam // 2 if root > pam // 2 else 0
        for l in range(2 * n - 3, -1, -1):
            ranks[q, l] = (u // weight[l]) % span[l]
    x = np.zeros((64, 8), dtype=int)
    for q in range(64):
        for l in range(2 * n - 1, -1, -1):
            _, x[q, l] = slice_level(n, pam, rec, r, yp, x[q], l, ranks[q, l], orders)
    return x


def test_root_cross():
    rng = np.random.default_rng(41)
    passes = 0
    mm.lib.ms_model_invariant_reset()
    for mod in range(4):
        pam = fr.PAM[mod]
        for trial in range(50):
            n = 1 + trial % 4
            m = int(rng.integers(n, 9))
            span = permute_span(rng, n, mod)
            count = (pam + 1) * int(np.prod(span[:max(0, 2 * n - 2)]))
            check(mm.leaves_permute(n, mod, span) == count,
                  "root cross leaf count")
            h = fr.to_int16(fr.rayleigh(rng, 1, m, n)[0] *
                            2.0 ** rng.uniform(6, 14))
            noise = fr.noise_word(2.0 ** rng.uniform(2, 10))
            # y' from small to far beyond the constellation edge
            y = fr.to_int16((rng.standard_normal(m) + 1j *
                             rng.standard_normal(m)) *
                            2.0 ** rng.uniform(4, 15.5))
            for rho in range(n):
                _, rrec, qh, _ = mm.qr(n, m, mod, h, noise, root=rho)
                rec = mm.unpack_rrec(rrec)
                yp = mm.rot(n, m, rrec, qh, y)
                leaves, x, dist, ok = mm.search_root(n, mod, span, rrec, yp)
                check(leaves == count and ok.sum() == count
                      and ok[:count].all(), "root cross valid slots")
                want = ref_search_root(n, mod, span, rec, yp)
                check(np.array_equal(x[:, :2 * n], want[:, :2 * n])
                      and not x[:, 2 * n:].any(),
                      "root cross slots against the contract (mod %d n %d)"
                      % (mod, n))
                table = AXIS_BITS[mod]
                for level in (2 * n - 1, 2 * n - 2):
                    axis = np.array([table[int(v)] for v in x[ok, level]])
                    both = np.all(axis.min(axis=0) == 0) and \
                        np.all(axis.max(axis=0) == 1)
                    check(both, "root level %d bits take both values "
                          "(mod %d, y' %s)" % (level, mod, yp[level]))
                passes += 1
    check(mm.invariant_errors() == 0, "root cross invariants: %d"
          % mm.invariant_errors())
    print("root cross: %d passes, every root bit with both values" % passes)


def real_r(rec, n):
    r = rec["r"]
    rt = np.zeros((2 * n, 2 * n))
    for k in range(n):
        rt[2 * k + 1, 2 * k + 1] = rt[2 * k, 2 * k] = r[k, k].real
        for j in range(k + 1, n):
            rt[2 * k + 1, 2 * j + 1] = r[k, j].real
            rt[2 * k + 1, 2 * j] = -r[k, j].imag
            rt[2 * k, 2 * j + 1] = r[k, j].imag
            rt[2 * k, 2 * j] = r[k, j].real
    return rt


DIST_MAX = (1 << 20) - 1


def test_permute_llr():
    rng = np.random.default_rng(43)
    worst = 0.0
    vectors = 0
    mm.lib.ms_model_invariant_reset()
    for trial in range(500):
        n = int(rng.integers(1, 5))
        m = int(rng.integers(n, 9))
        mod = int(rng.integers(0, 4))
        q = fr.BITS[mod]
        span = permute_span(rng, n, mod)
        snr_db = rng.uniform(0, 35)
        h_int, y_int, noise = random_vector(rng, n, m, mod, snr_db)
        la = np.zeros(32, dtype=np.int64)
        if trial % 2:
            la[:] = rng.integers(-128, 128, 32)
        clip = int(rng.integers(1, 128))

        rrecs, xs, dists, oks = [], [], [], []
        metrics, labels = [], []
        for rho in range(n):
            s, rrec, qh, _ = mm.qr(n, m, mod, h_int, noise, root=rho)
            rec = mm.unpack_rrec(rrec)
            yp = mm.rot(n, m, rrec, qh, y_int)
            _, x, dist, ok = mm.search_root(n, mod, span, rrec, yp)
            rrecs.append(rrec)
            xs.append(x)
            dists.append(dist)
            oks.append(ok)

            # Float distances with the format's limits (16-bit difference,
            # 20-bit distance), bits by codeword layer, valid leaves only
            rt = real_r(rec, n)
            xv = x[ok, :2 * n]
            resid = np.array(yp[:2 * n], dtype=float)[None, :] - xv @ rt.T
            resid = np.clip(resid, -32768, 32767)
            fdist = np.zeros(len(xv))
            for lvl in range(2 * n - 1, -1, -1):
                fdist = np.minimum(fdist + np.minimum(
                    resid[:, lvl] ** 2 / 1024.0, DIST_MAX), DIST_MAX)
            bias = np.minimum(rec["sig2"] * (xv ** 2).sum(axis=1) / 16.0,
                              DIST_MAX)
            bits = np.zeros((len(xv), n * q), dtype=int)
            for i in range(len(xv)):
                for k in range(n):
                    layer = rec["perm"][k]
                    bits[i, layer * q:(layer + 1) * q] = gray_bits(
                        mod, xv[i, 2 * k + 1], xv[i, 2 * k])
            la_l = np.array([la[8 * (c // q) + c % q] for c in range(n * q)],
                            dtype=float)
            # A-priori terms and the metric limited to 21 bits
            term = np.clip(la_l * rec["sig2"] * fr.NORM[mod] / 64.0,
                           -(1 << 20), (1 << 20) - 1)
            apri = (bits * term[None, :]).sum(axis=1)
            metrics.append(np.clip(fdist - bias + apri, -(1 << 20),
                                   (1 << 20) - 1))
            labels.append(bits)

        llr, clipf, missf = mm.llr_permute(n, mod, clip, rrecs, xs, dists,
                                           oks, la)
        whole = mm.detect_permute(n, m, mod, span, clip,
                                  np.array([[int(v.real), int(v.imag)]
                                            for v in h_int.ravel()]),
                                  noise, np.array([[int(v.real), int(v.imag)]
                                                   for v in y_int]), la)
        check(np.array_equal(whole, llr), "detect_permute equals the stages")
        check(not missf.any(), "no bit without a counter-hypothesis")

        metric = np.concatenate(metrics)
        bits = np.vstack(labels)
        fl, p0, p1 = fr.maxlog(metric, bits)
        check(np.all(p0 & p1), "union of the passes holds both values")
        last = mm.unpack_rrec(rrecs[-1])
        mi = 2048 + ((last["noise"] >> 16) & 0x7FF)
        ei = (last["noise"] >> 27) & 0x1F
        scale = mi * 2.0 ** (2 * last["exp"] - 28 - ei)
        ld = np.clip(fl * scale, -32768, 32767)
        la_l = np.array([la[8 * (c // q) + c % q] for c in range(n * q)],
                        dtype=float)
        want = np.clip(ld - la_l, -clip, clip)
        got = np.array([llr[8 * (c // q) + c % q] for c in range(n * q)])
        tol = 1.0 + 2.0 * scale * (2 * n + 1 + (n * q if trial % 2 else 0))
        dev = np.abs(got - want)
        worst = max(worst, float((dev / tol).max()))
        check(np.all(dev <= tol), "merged LLRs vs float max-log over the "
              "union: %s vs %s (trial %d)" % (got, np.round(want, 2), trial))
        vectors += 1
    check(vectors == 500, "merged LLR vectors compared: %d" % vectors)
    check(mm.invariant_errors() == 0, "merged LLR invariants: %d"
          % mm.invariant_errors())
    print("permute llr: %d vectors, worst error %.2f of tolerance"
          % (vectors, worst))


def test_permute_missing():
    rng = np.random.default_rng(47)
    mm.lib.ms_model_invariant_reset()
    mm.permute_reset()
    count = 0
    for trial in range(3000):
        n = int(rng.integers(1, 5))
        m = int(rng.integers(n, 9))
        mod = int(rng.integers(0, 4))
        span = permute_span(rng, n, mod)
        h = fr.to_int16(fr.rayleigh(rng, 1, m, n)[0] *
                        2.0 ** rng.uniform(0, 14.5))
        if trial % 10 == 3:
            h[:, int(rng.integers(0, n))] = 0
        y = fr.to_int16((rng.standard_normal(m) + 1j * rng.standard_normal(m))
                        * 2.0 ** rng.uniform(0, 15.5))
        noise = fr.noise_word(2.0 ** rng.uniform(-2, 12))
        hf = np.zeros(64, dtype=np.int32)
        hf[0:2 * m * n:2] = h.real.ravel()
        hf[1:2 * m * n:2] = h.imag.ravel()
        yf = np.zeros(16, dtype=np.int32)
        yf[0:2 * m:2] = y.real
        yf[1:2 * m:2] = y.imag
        mm.detect_permute(n, m, mod, span, 127, hf, noise, yf)
        count += 1
    st = mm.permute_stats()
    check(st[0] == count and st[1] == 0,
          "MISSING over %d random vectors: %s" % (count, st))
    check(mm.invariant_errors() == 0, "missing-test invariants")
    print("permute missing: %d vectors, %d bits without a counter-hypothesis"
          % (st[0], st[1]))


def test_permute_job():
    rng = np.random.default_rng(53)
    mm.mem_reset()
    mm.set_build(False)
    mm.lib.ms_model_invariant_reset()
    n, m, mod, rbs = 3, 4, 1, 2
    q = fr.BITS[mod]
    span = [2, 2, 3, 1, 1, 1, 0, 0]
    base, chans, noises, ys, y_pitch = build_job(rng, n, m, mod, rbs, 12.0)
    llr_pitch = 12 * rbs * n * q + 4
    fields = dict(rb_start=3, rb_count=rbs, n=n, m=m, mod=mod, clip=40,
                  span=span, y=base["y"], llr=base["llr"], h=base["h"],
                  noise=base["noise"], y_pitch=y_pitch, llr_pitch=llr_pitch,
                  ctx=base["ctx"])
    write_words(0x2000, desc_words(flags=1 << 6, **fields))
    check(mm.run_job(1, 2, 5, 0x2000, 0x3000) == 0, "permute job status")
    rec = mm.job_record()

    def expected(la_of=None):
        out = {}
        clipped = 0
        missing = 0
        for j in range(rbs):
            for sc in range(12):
                f = 12 * j + sc
                dec = [mm.qr(n, m, mod, chans[f], noises[j], root=rho)
                       for rho in range(n)]
                for t in range(14):
                    rr, xs, ds, oks = [], [], [], []
                    for _, rrec, qh, _ in dec:
                        yp = mm.rot(n, m, rrec, qh, ys[(t, f)])
                        _, x, dist, ok = mm.search_root(n, mod, span, rrec,
                                                        yp)
                        rr.append(rrec)
                        xs.append(x)
                        ds.append(dist)
                        oks.append(ok)
                    la = None if la_of is None else la_of(j, t, sc)
                    llr, clipf, missf = mm.llr_permute(n, mod, 40, rr, xs,
                                                       ds, oks, la)
                    clipped += int(clipf.sum())
                    missing += int(missf.sum())
                    out[(j, t, sc)] = [llr[8 * k + b] & 0xFF
                                       for k in range(n) for b in range(q)]
        return out, clipped, missing

    want, clipped, missing = expected()
    bad = 0
    for (j, t, sc), v in want.items():
        a = base["llr"] + t * llr_pitch + (12 * j + sc) * n * q
        if list(mm.mem_read_bytes(a, n * q)) != v:
            bad += 1
    check(bad == 0, "permute job LLRs in layer order (%d vectors wrong)"
          % bad)
    check(rec[2] == 168 * rbs and rec[3] == clipped and rec[4] == 0
          and missing == 0, "permute job counts %s" % rec[2:5])

    # Validity rules of the mode
    invalid = [dict(span=[2, 2, 3, 1, 2, 1, 0, 0]),
               dict(span=[2, 2, 3, 1, 1, 2, 0, 0]),
               dict(span=[2, 2, 4, 1, 1, 1, 0, 0]),
               dict(mod=0, span=[2, 2, 2, 2, 2, 1, 0, 0])]
    for change in invalid:
        write_words(0x2000, desc_words(flags=1 << 6, **dict(fields, **change)))
        check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 1,
              "invalid permute %s" % change)
    write_words(0x2000, desc_words(flags=1 << 6, **dict(
        fields, n=4, mod=0, span=[2, 2, 2, 2, 1, 1, 1, 1])))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0,
          "permute QPSK with 48 leaves per pass is valid")
    mm.set_build(True)
    for flags in ((1 << 6) | (1 << 2), (1 << 6) | (1 << 3)):
        write_words(0x2000, desc_words(flags=flags, **fields))
        check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 1,
              "permute with spill or reload is invalid (flags 0x%x)" % flags)
    check(mm.job_record()[2:] == [0] * 6, "invalid permute record")

    # Read error in tile 1
    mm.set_build(False)
    err_addr = base["y"] + 9 * y_pitch + 4 * ((12 + 6) * m + 1)
    mm.read_error(err_addr, 3)
    write_words(0x2000, desc_words(flags=1 << 6, **fields))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 3
          and mm.job_fail_tile() == 1 and mm.job_record()[2] == 168,
          "permute read error kills from the failing tile")
    mm.read_error(err_addr, 0)

    # A-priori in, extrinsic stream out
    mm.set_build(True)
    beats = 21 * n * q
    frames = rng.integers(-128, 128, (rbs, beats * 8))
    mm.apri_reset()
    mm.extr_reset()
    for j in range(rbs):
        raw = frames[j].astype(np.int8).view(np.uint8)
        for i in range(beats):
            lo = int.from_bytes(bytes(raw[8 * i:8 * i + 4]), "little")
            hi = int.from_bytes(bytes(raw[8 * i + 4:8 * i + 8]), "little")
            mm.apri_push(lo, hi, i == beats - 1)
    write_words(0x2000, desc_words(flags=(1 << 6) | (1 << 4) | (1 << 5),
                                   **fields))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0, "permute stream job")

    def la_of(j, t, sc):
        la = np.zeros(32, dtype=np.int64)
        i = 12 * t + sc
        for k in range(n):
            for b in range(q):
                la[8 * k + b] = frames[j][n * q * i + q * k + b]
        return la

    want, clipped, _ = expected(la_of)
    got = b"".join(struct.pack("<II", lo, hi) for lo, hi, _ in
                   mm.extr_pop_all())
    expect = bytes(v for j in range(rbs) for i in range(168)
                   for v in want[(j, i // 12, i % 12)])
    check(got == expect, "permute extrinsic frames")
    rec = mm.job_record()
    check(rec[2] == 168 * rbs and rec[3] == clipped and rec[4] == 0,
          "permute stream job counts %s" % rec[2:5])
    check(mm.invariant_errors() == 0,
          "permute job invariants: %d" % mm.invariant_errors())


def test_maxlog_ref():
    rng = np.random.default_rng(59)
    for n, m, mod in ((2, 2, 1), (1, 2, 2), (3, 3, 0)):
        xs, bits = fr.candidates(n, mod)
        h = fr.rayleigh(rng, 20, m, n)
        s = xs[rng.integers(0, len(xs), 20)] / np.sqrt(fr.NORM[mod])
        y = np.einsum("vmn,vn->vm", h, s) + 0.3 * (
            rng.standard_normal((20, m)) + 1j * rng.standard_normal((20, m)))
        fast = fr.ml_maxlog_llr(h, y, mod, 0.18)
        plain = np.zeros_like(fast)
        for v in range(20):
            d = (np.abs(y[v][:, None] - h[v] @ (xs.T / np.sqrt(fr.NORM[mod])))
                 ** 2).sum(axis=0)
            plain[v] = [(d[bits[:, c] == 1].min() - d[bits[:, c] == 0].min())
                        / 0.18 for c in range(bits.shape[1])]
        check(np.allclose(fast, plain, rtol=1e-9, atol=1e-6),
              "exhaustive max-log by layer reduction, n=%d mod=%d" % (n, mod))


# =============================================================================
# Eight layers over sixteen ports
# =============================================================================
def wide_shape(rng):
    """N from 1 to 8, and M from 9 to 16 whenever N is at most 4."""
    n = int(rng.integers(1, 9))
    m = int(rng.integers(max(n, 9) if n <= 4 else n, 17))
    return n, m


def wide_span(rng, n, mod):
    pam = fr.PAM[mod]
    span = [1] * 16
    budget = 64
    for l in rng.permutation(2 * n):
        span[l] = int(rng.integers(1, min(pam, budget) + 1))
        budget //= span[l]
    return span


def test_wide_narrow():
    rng = np.random.default_rng(61)
    mm.lib.ms_model_invariant_reset()
    for trial in range(150):
        n = int(rng.integers(1, 5))
        m = int(rng.integers(n, 9))
        mod = int(rng.integers(0, 4))
        h_int, y_int, noise = random_vector(rng, n, m, mod,
                                            rng.uniform(0, 35))
        root = int(rng.integers(-1, n)) if trial % 3 == 0 else None
        s, rrec, qh, q2h = mm.qr(n, m, mod, h_int, noise, full=True,
                                 root=root)
        ws, wrec, wqh, wq2h = mm.qr_wide(n, m, mod, h_int, noise,
                                         -1 if root is None else root)
        check(ws == s and wrec == mm.widen_rrec(rrec)
              and np.array_equal(wqh[:4, :8], qh) and not wqh[4:].any()
              and not wqh[:, 8:].any() and np.array_equal(wq2h[:4, :4], q2h),
              "wide QR equals the 512-bit record's (n=%d m=%d)" % (n, m))
        yp = mm.rot(n, m, rrec, qh, y_int)
        wyp = mm.rot_wide(n, m, wrec, wqh, y_int)
        check(wyp == yp + [0] * 8, "wide rotation")
        span = random_span(rng, n, mod)
        leaves, x, dist, ok = mm.search(n, mod, span, rrec, yp)
        wl, wx, wd, wo = mm.search_wide(n, mod, span + [1] * 8, wrec, wyp)
        check(wl == leaves and np.array_equal(wx[:, :8], x)
              and not wx[:, 8:].any() and np.array_equal(wd, dist)
              and np.array_equal(wo, ok), "wide search")
        la = rng.integers(-128, 128, 32) if trial % 2 else np.zeros(32)
        clip = int(rng.integers(1, 128))
        llr, clipf, missf = mm.llr(n, mod, clip, rrec, x, dist, ok, la)
        wll, wcf, wmf = mm.llr_wide(n, mod, clip, wrec, wx, wd, wo,
                                    np.concatenate([la, np.zeros(32)]))
        check(np.array_equal(wll[:32], llr) and np.array_equal(wcf[:32], clipf)
              and np.array_equal(wmf[:32], missf) and not wll[32:].any(),
              "wide LLRs")
        if root is None:
            hf, yf = mm.flat_h(h_int), mm.flat_y(y_int)
            whole = mm.detect(n, m, mod, span, clip, hf, noise, yf, la)
            wide = mm.detect_wide(n, m, mod, span + [1] * 8, clip, hf, noise,
                                  yf, np.concatenate([la, np.zeros(32)]))
            check(np.array_equal(wide[:32], whole) and not wide[32:].any(),
                  "wide detection")
    check(mm.invariant_errors() == 0, "wide against narrow invariants")


def check_decomposition(n, m, mod, h_int, noise, s, rec, qh, q2h, label):
    """Checks one decomposition against NumPy; returns the error in dB."""
    ext, s_ref, _ = fr.normalized_ext(h_int, noise & 0xFFFF, mod, mm.SCALE)
    check(s == s_ref and rec["exp"] == s_ref,
          "%s block exponent %d, want %d" % (label, s, s_ref))
    perm = rec["perm"][:n]
    check(sorted(perm) == list(range(n)), "%s perm %s" % (label, perm))
    if sorted(perm) != list(range(n)):
        return 0.0
    r_model = rec["r"][:n, :n]
    q_h = np.hstack([qh[:n, :m], q2h[:n, :n]]) / 2.0 ** 14
    target = ext[:, perm]
    err = np.linalg.norm(q_h.conj().T @ r_model - target) / np.linalg.norm(ext)
    err_db = 20 * np.log10(max(err, 1e-300))
    check(err_db < -45.0, "%s reconstruction %.1f dB (n=%d m=%d)"
          % (label, err_db, n, m))

    _, r_np = np.linalg.qr(target)
    d_np = np.abs(np.diag(r_np))
    # One more LSB and twice the relative error of test_qr, for the rounding
    # of up to eight steps
    dev = np.abs(np.real(np.diag(r_model)) - d_np)
    check(np.all(dev <= 4.0 + 4e-4 * d_np), "%s |diag R| %s, numpy %s"
          % (label, np.real(np.diag(r_model)), d_np))
    phase = np.diag(r_np) / np.where(d_np > 0, d_np, 1)
    r_aligned = np.conj(phase)[:, None] * r_np
    off = np.triu(np.ones((n, n), dtype=bool), 1)
    if n > 1:
        colnorm = np.linalg.norm(target, axis=0)
        tol_off = 4.0 + 1e-3 * np.broadcast_to(colnorm[None, :], (n, n))[off]
        check(np.all(np.abs(r_aligned[off] - r_model[off]) <= tol_off),
              "%s off-diagonal R" % label)

    prev = []
    ok = True
    for k in range(n):
        if prev:
            qb, _ = np.linalg.qr(ext[:, prev])
            proj = ext - qb @ (qb.conj().T @ ext)
        else:
            proj = ext
        norms = (np.abs(proj) ** 2).sum(axis=0)
        rest = [j for j in range(n) if j not in prev]
        if norms[perm[k]] > min(norms[j] for j in rest) * 1.01 + 64:
            ok = False
        prev.append(perm[k])
    check(ok, "%s column order %s" % (label, perm))
    return err_db


def test_wide_qr():
    rng = np.random.default_rng(67)
    mm.lib.ms_model_invariant_reset()
    worst_db = -np.inf
    shapes = set()
    for trial in range(200):
        n, m = wide_shape(rng)
        mod = int(rng.integers(0, 4))
        level = 2.0 ** rng.uniform(4, 14)
        h = fr.rayleigh(rng, 1, m, n)[0] * level
        if trial % 25 == 7:
            h[:, int(rng.integers(0, n))] = 0
        h_int = fr.to_int16(h)
        noise = fr.noise_word(level * 10 ** (-rng.uniform(0, 30) / 20))
        s, wrec, qh, q2h = mm.qr_wide(n, m, mod, h_int, noise)
        rec = mm.unpack_wrec(wrec)
        worst_db = max(worst_db, check_decomposition(
            n, m, mod, h_int, noise, s, rec, qh, q2h, "wide qr"))
        shapes.add((n > 4, m > 8))

        # Forced root of the layer-permutation mode over 16 ports
        if n <= 4 and trial % 4 == 0:
            ext, _, _ = fr.normalized_ext(h_int, noise & 0xFFFF, mod,
                                          mm.SCALE)
            for rho in range(n):
                rs, rw, rqh, rq2h = mm.qr_wide(n, m, mod, h_int, noise, rho)
                rr = mm.unpack_wrec(rw)
                perm = rr["perm"][:n]
                q_h = np.hstack([rqh[:n, :m], rq2h[:n, :n]]) / 2.0 ** 14
                err = np.linalg.norm(q_h.conj().T @ rr["r"][:n, :n] -
                                     ext[:, perm]) / np.linalg.norm(ext)
                check(sorted(perm) == list(range(n)) and perm[-1] == rho
                      and rs == s and rr["sig2"] == rec["sig2"]
                      and rr["noise"] == rec["noise"] and err < 10 ** -2.25,
                      "wide forced root %d of n=%d m=%d: perm %s, %.1f dB"
                      % (rho, n, m, perm, 20 * np.log10(max(err, 1e-300))))
    check(shapes == {(False, True), (True, False), (True, True)},
          "wide qr shapes %s" % shapes)

    # Full-scale channels whose normalized entries reach 4,096
    mm.qr_peak_reset()
    for mod in range(4):
        amp = int(2 ** 30 / mm.SCALE[mod])
        for n, m in ((8, 16), (4, 16), (8, 8)):
            signs = rng.choice([1, -1, 1j, -1j], (m, n))
            for h in (np.full((m, n), complex(amp, amp)), amp * (1 + 1j) *
                      signs):
                h_int = fr.to_int16(h)
                noise = fr.noise_word(4000.0)
                s, wrec, qh, q2h = mm.qr_wide(n, m, mod, h_int, noise)
                check_decomposition(n, m, mod, h_int, noise, s,
                                    mm.unpack_wrec(wrec), qh, q2h,
                                    "full-scale qr")
    peak = mm.qr_peak()
    check(peak < 1 << 21, "QR words within 22 bits (%d)" % peak)
    check(mm.invariant_errors() == 0,
          "wide qr invariants: %d" % mm.invariant_errors())
    print("wide qr: worst reconstruction %.1f dB, largest CORDIC word %d"
          % (worst_db, peak))


def test_wide_rot():
    rng = np.random.default_rng(71)
    worst = 0.0
    for trial in range(150):
        n, m = wide_shape(rng)
        mod = int(rng.integers(0, 4))
        h = fr.to_int16(fr.rayleigh(rng, 1, m, n)[0] * 3000)
        s, wrec, qh, _ = mm.qr_wide(n, m, mod, h, fr.noise_word(300.0))
        gain = 4000 if trial % 5 else 30000
        y = fr.to_int16((rng.standard_normal(m) + 1j * rng.standard_normal(m))
                        * gain)
        yp = mm.rot_wide(n, m, wrec, qh, y)
        ideal = (qh[:n, :m] @ y) * 2.0 ** (2 - s)
        for k in range(n):
            for lvl, v in ((2 * k + 1, ideal[k].real), (2 * k, ideal[k].imag)):
                v = max(-524288.0, min(524287.0, v))
                worst = max(worst, abs(yp[lvl] - v))
        check(all(v == 0 for v in yp[2 * n:]), "wide rot upper levels zero")
    check(worst <= 0.5 + 1e-9, "wide rot within rounding (%.3f)" % worst)


def ref_search(n, mod, span, rec, yp):
    """Slots, distances and valid flags of the normal search, from the
    contract in Python."""
    pam = fr.PAM[mod]
    r = rec["r"]
    leaves = int(np.prod(span[:2 * n]))
    weight = [1] * 16
    for l in range(2 * n - 2, -1, -1):
        weight[l] = weight[l + 1] * span[l + 1]
    x = np.zeros((64, 16), dtype=int)
    dist = np.zeros(64, dtype=int)
    orders = {}
    for q in range(64):
        d = 0
        for l in range(2 * n - 1, -1, -1):
            k = l // 2
            e, x[q, l] = slice_level(n, pam, rec, r, yp, x[q], l, (q // weight[l]) % span[l], orders)
            diff = max(-32768, min(32767, e - int(r[k, k].real) * x[q, l]))
            d = min(DIST_MAX, d + min(DIST_MAX, (diff * diff + 512) >> 10))
        dist[q] = d
    return leaves, x, dist, np.arange(64) < leaves


def test_wide_search():
    rng = np.random.default_rng(73)
    mm.lib.ms_model_invariant_reset()
    compared = 0
    for trial in range(48):
        n = 5 + trial % 4 if trial % 3 else int(rng.integers(1, 5))
        m = int(rng.integers(max(n, 9) if n <= 4 else n, 17))
        mod = int(rng.integers(0, 4))
        span = wide_span(rng, n, mod)
        h_int, y_int, noise = random_vector(rng, n, m, mod,
                                            rng.uniform(0, 35))
        _, wrec, qh, _ = mm.qr_wide(n, m, mod, h_int, noise)
        rec = mm.unpack_wrec(wrec)
        yp = mm.rot_wide(n, m, wrec, qh, y_int)
        got = mm.search_wide(n, mod, span, wrec, yp)
        want = ref_search(n, mod, span, rec, yp)
        check(got[0] == want[0] and np.array_equal(got[1], want[1])
              and np.array_equal(got[2], want[2])
              and np.array_equal(got[3], want[3]),
              "wide search against the contract (n=%d m=%d mod=%d span %s)"
              % (n, m, mod, span[:2 * n]))
        compared += 1

    # Spanning vector rule over 16 levels
    check(mm.leaves_wide(8, 0, [2] * 6 + [1] * 10) == 64
          and mm.leaves_wide(8, 0, [2] * 7 + [1] * 9) == -1
          and mm.leaves_wide(8, 0, [1] * 15 + [3]) == -1
          and mm.leaves_wide(8, 0, [1] * 15 + [0]) == -1
          and mm.leaves_wide(5, 1, [4, 4, 4] + [1] * 7 + [0] * 6) == 64
          and mm.leaves_wide(9, 0, [1] * 16) == -1,
          "wide spanning vector rule")
    check(mm.invariant_errors() == 0,
          "wide search invariants: %d" % mm.invariant_errors())
    print("wide search: %d vectors equal to the contract in Python" % compared)


def test_wide_llr():
    rng = np.random.default_rng(79)
    mm.lib.ms_model_invariant_reset()
    worst_llr = 0.0
    vectors = 0
    for trial in range(300):
        n = 5 + trial % 4
        m = int(rng.integers(n, 17))
        mod = int(rng.integers(0, 4))
        q = fr.BITS[mod]
        span = wide_span(rng, n, mod)
        h_int, y_int, noise = random_vector(rng, n, m, mod,
                                            rng.uniform(10, 40))
        s, wrec, qh, _ = mm.qr_wide(n, m, mod, h_int, noise)
        rec = mm.unpack_wrec(wrec)
        yp = mm.rot_wide(n, m, wrec, qh, y_int)
        leaves, x, dist, ok = mm.search_wide(n, mod, span, wrec, yp)
        check(leaves == int(np.prod(span[:2 * n])) and ok[0],
              "wide leaf count")
        check(np.all(np.abs(x[:, :2 * n]) <= fr.PAM[mod] - 1)
              and np.all(x[:, :2 * n] % 2 == 1) and not x[:, 2 * n:].any(),
              "wide leaf symbols")
        la = np.zeros(64, dtype=np.int64)
        if trial % 2:
            la[:] = rng.integers(-128, 128, 64)
        clip = int(rng.integers(1, 128))
        llr, clipf, missf = mm.llr_wide(n, mod, clip, wrec, x, dist, ok, la)

        sig2 = rec["sig2"]
        scale = (2048 + ((rec["noise"] >> 16) & 0x7FF)) * \
            2.0 ** (2 * s - 28 - ((rec["noise"] >> 27) & 0x1F))
        perm = rec["perm"]
        bits = np.array([sum((gray_bits(mod, x[i, 2 * k + 1], x[i, 2 * k])
                              for k in range(n)), []) for i in range(64)])
        # Bias, a-priori terms and metric limited as the format limits them
        bias = np.minimum(sig2 * (x[:, :2 * n] ** 2).sum(axis=1) / 16.0,
                          DIST_MAX)
        la_pos = np.array([la[8 * perm[k] + b] for k in range(n)
                           for b in range(q)], dtype=float)
        term = np.clip(la_pos * sig2 * fr.NORM[mod] / 64.0, -(1 << 20),
                       (1 << 20) - 1)
        metric = np.clip(dist - bias + (bits * term[None, :]).sum(axis=1),
                         -(1 << 20), (1 << 20) - 1)
        fl, p0, p1 = fr.maxlog(metric, bits, ok)
        ld = np.clip(fl * scale, -32768, 32767)
        ld = np.where(p0 & p1, ld, np.where(p0, clip, -clip))
        want = np.clip(ld - la_pos, -clip, clip)
        got = np.array([llr[8 * k + b] for k in range(n) for b in range(q)])
        tol = 1.0 + 2.0 * scale * (n + 0.5 + (n * q if trial % 2 else 0))
        dev = np.abs(got - want)
        worst_llr = max(worst_llr, float((dev / tol).max()))
        check(np.all(dev <= tol), "wide llr vs float max-log: %s vs %s "
              "(trial %d)" % (got, np.round(want, 2), trial))
        gm = np.array([missf[8 * k + b] for k in range(n) for b in range(q)])
        check(np.array_equal(gm, ~(p0 & p1)), "wide miss flags")
        gc = np.array([clipf[8 * k + b] for k in range(n) for b in range(q)])
        raw = np.where(p0 & p1, np.clip(np.round(fl * scale), -32768, 32767),
                       np.where(p0, clip, -clip)) - la_pos
        sure = np.abs(np.abs(raw) - clip) > tol
        check(np.array_equal(gc[sure], (np.abs(raw) > clip)[sure]),
              "wide clip flags")
        check(not llr[8 * n:].any() and not llr[[8 * k + b for k in range(n)
                                                   for b in range(q, 8)]].any(),
              "wide LLRs beyond N Q zero")
        vectors += 1
    check(vectors == 300, "wide llr vectors compared: %d" % vectors)
    check(mm.invariant_errors() == 0,
          "wide llr invariants: %d" % mm.invariant_errors())
    print("wide llr: %d vectors, worst error %.2f of tolerance"
          % (vectors, worst_llr))


def test_wide_ml():
    rng = np.random.default_rng(83)
    mm.lib.ms_model_invariant_reset()
    xs, bits = fr.candidates(8, 0)
    span = [2, 2, 2, 2, 2, 2] + [1] * 10
    for m, snr_db in ((8, 16.0), (16, 10.0)):
        count = 40
        h = fr.rayleigh(rng, count, m, 8)
        idx = rng.integers(0, len(xs), count)
        sent = bits[idx]
        sigma = 10 ** (-snr_db / 20)
        y = np.einsum("vmn,vn->vm", h, xs[idx] / np.sqrt(2)) + sigma * (
            rng.standard_normal((count, m)) +
            1j * rng.standard_normal((count, m))) / np.sqrt(2)
        ml = fr.ml_detect(h, y, 0, xs=xs, bits=bits)
        ref = fr.ml_maxlog_llr(h[:4], y[:4], 0, sigma ** 2)
        for v in range(4):
            d = (np.abs(y[v][:, None] - h[v] @ (xs.T / np.sqrt(2))) ** 2
                 ).sum(axis=0)
            plain = [(d[bits[:, c] == 1].min() - d[bits[:, c] == 0].min())
                     / sigma ** 2 for c in range(16)]
            check(np.allclose(ref[v], plain, rtol=1e-9, atol=1e-6),
                  "8-layer exhaustive max-log by layer reduction")
        ref = fr.ml_maxlog_llr(h, y, 0, sigma ** 2)
        g = 2048.0
        noise = fr.noise_word(sigma * g)
        agree = 0
        signs = 0
        strong = 0
        for v in range(count):
            llr = mm.detect_wide(8, m, 0, span, 127, mm.flat_h(
                fr.to_int16(h[v] * g)), noise, mm.flat_y(fr.to_int16(y[v] * g)))
            hard = np.array([int(llr[8 * k + b] < 0) for k in range(8)
                             for b in range(2)])
            agree += int(np.array_equal(hard, ml[v]))
            sure = np.abs(ref[v]) > 8.0
            strong += int(sure.sum())
            signs += int(np.sum(hard[sure] == (ref[v][sure] < 0)))
        check(agree >= 0.9 * count, "8x%d QPSK: model equals exhaustive ML "
              "on %d of %d vectors" % (m, agree, count))
        check(strong > 200 and signs == strong,
              "8x%d QPSK: %d of %d strong exhaustive max-log signs"
              % (m, signs, strong))
        check(float(np.mean(ml != sent)) < 0.05, "8x%d QPSK ML BER" % m)
        print("wide ml: 8x%d QPSK at %.0f dB, %d of %d vectors as exhaustive "
              "ML, %d of %d strong signs" % (m, snr_db, agree, count, signs,
                                             strong))
    check(mm.invariant_errors() == 0, "wide ml invariants")


def test_wide_mapping():
    try:
        from py3gpp import nrSymbolModulate
    except ImportError:
        check(False, "py3gpp not importable for the 8-layer mapping test")
        return
    rng = np.random.default_rng(89)
    mm.lib.ms_model_invariant_reset()
    names = {0: "QPSK", 1: "16QAM", 2: "64QAM", 3: "256QAM"}
    for mod in range(4):
        q = fr.BITS[mod]
        for n, m in ((8, 16), (8, 8), (4, 16), (6, 11)):
            for _ in range(3):
                a = rng.standard_normal((m, m)) + 1j * rng.standard_normal(
                    (m, m))
                u, _ = np.linalg.qr(a)
                h = u[:, :n] * 8000
                sent = rng.integers(0, 2, n * q)
                s = np.array([np.asarray(nrSymbolModulate(
                    sent[q * k:q * (k + 1)], names[mod]))[0]
                    for k in range(n)])
                y = h @ s
                h_int, y_int = fr.to_int16(h), fr.to_int16(y)
                noise = fr.noise_word(1.0)
                span = [1] * 16
                llr = mm.detect_wide(n, m, mod, span, 100, mm.flat_h(h_int),
                                     noise, mm.flat_y(y_int))
                got = [int(llr[8 * k + b] < 0) for k in range(n)
                       for b in range(q)]
                check(got == list(sent), "%s %dx%d bits through py3gpp's "
                      "mapping: %s, sent %s" % (names[mod], n, m, got,
                                                list(sent)))

                # ms_pack order from the positions of the search
                _, wrec, qh, _ = mm.qr_wide(n, m, mod, h_int, noise)
                yp = mm.rot_wide(n, m, wrec, qh, y_int)
                _, x, dist, ok = mm.search_wide(n, mod, span, wrec, yp)
                pos, _, _ = mm.llr_wide(n, mod, 100, wrec, x, dist, ok)
                packed = mm.pack_wide(n, mod, wrec, pos)
                check(list(packed[:n * q]) == [llr[8 * k + b] for k in range(n)
                                               for b in range(q)]
                      and not packed[n * q:].any(),
                      "%s %dx%d codeword order" % (names[mod], n, m))
    check(mm.invariant_errors() == 0, "wide mapping invariants")


def test_job_wide():
    """Jobs of 9 to 16 ports against the wide stage functions, placed by the
    interface layout: y rows of 12 M words per RB and H blocks of 12 M N
    words per RB."""
    rng = np.random.default_rng(131)
    mm.set_build(False)
    mm.lib.ms_model_invariant_reset()
    check(mm.set_job_limits(4, 16), "job limits of 4 layers and 16 ports")
    for n, m, mod, rbs, span in ((4, 16, 3, 2, [2, 2, 2, 2, 2, 2, 1, 1]),
                                 (2, 13, 1, 1, [4, 2, 2, 1]),
                                 (1, 9, 2, 2, [8, 8])):
        mm.mem_reset()
        q = fr.BITS[mod]
        base, chans, noises, ys, y_pitch = build_job(rng, n, m, mod, rbs)
        llr_pitch = 12 * rbs * n * q + 4
        desc = desc_words(rb_start=200, rb_count=rbs, n=n, m=m, mod=mod,
                          clip=70, span=span, y=base["y"], llr=base["llr"],
                          h=base["h"], noise=base["noise"], y_pitch=y_pitch,
                          llr_pitch=llr_pitch)
        write_words(0x2000, desc)
        status = mm.run_job(1, 0, 9, 0x2000, 0x3000)
        rec = mm.job_record()
        check(status == 0 and rec[2] == 168 * rbs,
              "%dx%d job status %d, %d vectors" % (n, m, status, rec[2]))
        bad = clipped = missing = 0
        for j in range(rbs):
            for sc in range(12):
                f = 12 * j + sc
                _, wrec, qh, _ = mm.qr_wide(n, m, mod, chans[f], noises[j])
                for t in range(14):
                    yp = mm.rot_wide(n, m, wrec, qh, ys[(t, f)])
                    _, x, dist, ok = mm.search_wide(n, mod, span, wrec, yp)
                    llr, clipf, missf = mm.llr_wide(n, mod, 70, wrec, x,
                                                    dist, ok)
                    clipped += int(clipf.sum())
                    missing += int(missf.sum())
                    out = mm.pack_wide(n, mod, wrec, llr)
                    got = mm.mem_read_bytes(
                        base["llr"] + t * llr_pitch + f * n * q, n * q)
                    bad += sum(1 for i in range(n * q)
                               if got[i] != out[i] & 0xFF)
        check(bad == 0, "%dx%d job LLR bytes at the interface layout "
              "(%d wrong)" % (n, m, bad))
        check(rec[3] == clipped and rec[4] == missing,
              "%dx%d job clip and miss counts" % (n, m))
        check(not mm.job_wrote(base["llr"] + 12 * rbs * n * q)
              and not mm.job_wrote(base["llr"] - 1),
              "%dx%d job writes inside its LLR rows" % (n, m))

        # a read error on the second H burst of tile 1 at M = 16, where the
        # 24 beats of a tile's y row take two bursts
        if m == 16 and rbs > 1:
            h_tile = base["h"] + 4 * 12 * m * n
            mm.read_error(h_tile + 16 * 32 + 64, 3)
            status = mm.run_job(1, 0, 9, 0x2000, 0x3000)
            burst = mm.job_err_bursts()
            check(status == 3 and mm.job_fail_tile() == 1
                  and burst == [((h_tile & ~31) + 16 * 32, 3)],
                  "H read error of tile 1 at M = 16: %s" % burst)
            mm.read_error(h_tile + 16 * 32 + 64, 0)
    check(mm.set_job_limits(4, 8), "job limits back to 4 layers and 8 ports")
    check(mm.invariant_errors() == 0, "wide job invariants")


def test_descriptor_fields():
    rng = np.random.default_rng(97)
    mm.mem_reset()
    mm.set_build(False)
    mm.lib.ms_model_invariant_reset()
    n, m, mod, rbs = 2, 4, 0, 1
    span = [2, 2, 2, 1, 0, 0, 0, 0]
    base, _, _, _, y_pitch = build_job(rng, n, m, mod, rbs)
    llr_pitch = 12 * rbs * n * fr.BITS[mod]
    fields = dict(rb_start=0, rb_count=rbs, n=n, m=m, mod=mod, clip=50,
                  span=span, y=base["y"], llr=base["llr"], h=base["h"],
                  noise=base["noise"], y_pitch=y_pitch, llr_pitch=llr_pitch)

    def run(words):
        mm.mem_write_bytes(base["llr"], bytes(14 * llr_pitch))
        write_words(0x2000, words)
        status = mm.run_job(0, 0, 0, 0x2000, 0x3000)
        return (status, mm.job_record(),
                mm.mem_read_bytes(base["llr"], 14 * llr_pitch))

    plain = run(desc_words(**fields))
    check(plain[0] == 0 and plain[1][2] == 168, "release 1.1 descriptor")

    # Words 14 and 15 and the spans of levels 2N and above are ignored
    words = desc_words(**fields)
    words[14], words[15] = 0xFFFFFFFF, 0x12345678
    words[3] = 0x0F0F0000 | (words[3] & 0xFFFF)
    check(run(words) == plain, "SPAN of levels 2N and above ignored")

    # N in bits 3:0, M in bits 7:4 and 10
    invalid = [dict(n=layers, m=8) for layers in range(5, 9)] + \
        [dict(n=layers) for layers in range(9, 16)] + \
        [dict(m=m) for m in (9, 15, 16, 17, 24, 31)] + \
        [dict(n=4, m=20), dict(n=8, m=16), dict(n=4, m=16)]
    for change in invalid:
        status, rec, _ = run(desc_words(**dict(fields, **change)))
        check(status == 1 and rec[2:] == [0] * 6, "invalid %s" % change)
    words = desc_words(**fields)
    words[1] |= 1 << 3
    check(run(words)[0] == 1, "word 1 bit 3 is N bit 3")
    words = desc_words(**fields)
    words[1] |= 1 << 10
    check(run(words)[0] == 1, "word 1 bit 10 is M bit 4")
    check(run(desc_words(**dict(fields, n=4, m=8, span=[2, 2, 2, 2, 2, 2, 1,
                                                          1])))[0] == 0,
          "N = 4 over M = 8 with 64 leaves is valid")

    check(run(desc_words(flags=1 << 6, **dict(fields, m=16,
                                              span=[3, 1, 1, 1])))[0] == 1,
          "PERMUTE with M = 16 is invalid")

    # Limits raised to 16 ports: M from N to 16 accepted at N up to 4, the
    # rest of the range still refused, PERMUTE kept to 8 ports
    check(not mm.set_job_limits(4, 17) and not mm.set_job_limits(9, 16),
          "job limits beyond 8 layers or 16 ports refused")
    check(mm.set_job_limits(4, 16), "job limits of 4 layers and 16 ports")
    for layers in range(1, 5):
        for ports in range(9, 17):
            check(run(desc_words(**dict(fields, n=layers, m=ports,
                                        span=[2, 2, 2, 1, 1, 1, 1, 1])))[0]
                  == 0,
                  "N = %d, M = %d valid at 16 ports" % (layers, ports))
    words = desc_words(**dict(fields, n=4, m=16))
    check((words[1] >> 4) & 15 == 0 and (words[1] >> 10) & 1 == 1,
          "M = 16 has bits 7:4 zero and bit 10 set")
    invalid = [dict(n=layers, m=16) for layers in range(5, 16)] + \
        [dict(n=4, m=ports) for ports in range(17, 32)] + \
        [dict(n=3, m=2), dict(n=4, m=3)]
    for change in invalid:
        status, rec, _ = run(desc_words(**dict(fields, **change)))
        check(status == 1 and rec[2:] == [0] * 6,
              "invalid at 16 ports %s" % change)
    for ports in (8, 9, 12, 16):
        check(run(desc_words(flags=1 << 6, **dict(fields, m=ports,
                                                  span=[2, 2, 1, 1])))[0]
              == (1 if ports > 8 else 0),
              "PERMUTE with M = %d at 16 ports" % ports)
    check(mm.set_job_limits(4, 8), "job limits back to 4 layers and 8 ports")
    check(mm.invariant_errors() == 0, "descriptor field invariants")


# =============================================================================
# R records and context by N
# =============================================================================
# Field positions typed from the record tables of the specification:
# (LSB, bits per entry) for the 512-bit record and the 8-layer record
RECORD_FIELDS = {
    False: dict(diag=(0, 16), off=(64, 32), recip=(256, 16), lz=(320, 4),
                perm=(336, 2), exp=(344, 5), sig2=(352, 20), noise=(384, 32),
                layers=4, bits=512),
    True: dict(diag=(0, 16), off=(128, 32), recip=(1024, 16), lz=(1152, 4),
               perm=(1184, 3), exp=(1208, 5), sig2=(1216, 20),
               noise=(1248, 32), layers=8, bits=2048),
}


def record_words(n, rec):
    """Memory R record of N layers from unpacked fields, as 64 words."""
    f = RECORD_FIELDS[n > 4]
    value = 0

    def put(lsb, width, v):
        nonlocal value
        value |= (int(v) & ((1 << width) - 1)) << lsb

    k_max = f["layers"]
    for k in range(n):
        put(f["diag"][0] + 16 * k, 16, rec["r"][k, k].real)
        put(f["recip"][0] + 16 * k, 16, rec["recip"][k])
        put(f["lz"][0] + 4 * k, 4, rec["lz"][k])
        put(f["perm"][0] + f["perm"][1] * k, f["perm"][1], rec["perm"][k])
    pairs = [(k, j) for k in range(k_max) for j in range(k + 1, k_max)]
    for i, (k, j) in enumerate(pairs):
        if j < n:
            put(f["off"][0] + 32 * i, 16, rec["r"][k, j].real)
            put(f["off"][0] + 32 * i + 16, 16, rec["r"][k, j].imag)
    put(f["exp"][0], 5, rec["exp"])
    put(f["sig2"][0], 20, rec["sig2"])
    put(f["noise"][0], 32, rec["noise"])
    return [(value >> (32 * w)) & 0xFFFFFFFF for w in range(64)]


def context_layout(n):
    """Tile stride, R record bytes, y' offset and y' record bytes by N."""
    return (6144, 64, 768, 32) if n <= 4 else (13824, 256, 3072, 64)


def test_record_format():
    rng = np.random.default_rng(73)
    mm.lib.ms_model_invariant_reset()
    seen = set()
    for trial in range(200):
        if trial % 4 == 0:
            n = int(rng.integers(1, 5))
            m = int(rng.integers(n, 9))
        else:
            n, m = wide_shape(rng)
        mod = int(rng.integers(0, 4))
        level = 2.0 ** rng.uniform(6, 14)
        h_int = fr.to_int16(fr.rayleigh(rng, 1, m, n)[0] * level)
        noise = fr.noise_word(level * 10 ** (-rng.uniform(0, 30) / 20))
        root = int(rng.integers(0, n)) if n <= 4 and trial % 5 == 0 else -1
        s, wrec, qh, q2h = mm.qr_wide(n, m, mod, h_int, noise, root)
        rs, rrec, rqh, rq2h = mm.qr_record(n, m, mod, h_int, noise, root)
        rec = mm.unpack_wrec(wrec)
        want = record_words(n, rec)
        check(rs == s and np.array_equal(rqh, qh) and np.array_equal(rq2h, q2h),
              "record QR equals the wide QR (n=%d m=%d)" % (n, m))
        check(rrec == want, "R record of n=%d m=%d in the memory format: "
              "first difference at word %s" % (n, m, next(
                  (i for i in range(64) if rrec[i] != want[i]), None)))
        used = 16 if n <= 4 else 40
        check(not any(rrec[used:]), "words above the record zero (n=%d)" % n)
        check(mm.pack_record(n, wrec) == rrec, "packed wide record (n=%d)" % n)
        back = mm.unpack_record(n, rrec)
        check(back == wrec, "unpacked record equals the wide record (n=%d)"
              % n)
        if n <= 4 and m <= 8:
            _, narrow, _, _ = mm.qr(n, m, mod, h_int, noise,
                                    root=None if root < 0 else root)
            check(narrow == rrec[:16], "512-bit record of the narrow QR")
        seen.add((n > 4, m > 8))
    check(seen == {(False, False), (False, True), (True, False), (True, True)},
          "record shapes %s" % seen)
    check(mm.invariant_errors() == 0, "record invariants")


def sign_word(v):
    return int(v) & 0xFFFFFFFF


def run_context(rng, n, m, mod, rbs, label):
    """A SPILL job and a RELOAD of its context; checks the image against the
    stage functions and the layout by N."""
    tile, rbytes, yoff, ybytes = context_layout(n)
    q = fr.BITS[mod]
    span = wide_span(rng, n, mod)
    base, chans, noises, ys, y_pitch = build_job(rng, n, m, mod, rbs)
    llr_pitch = 12 * rbs * n * q + 4
    fields = dict(rb_start=3, rb_count=rbs, n=n, m=m, mod=mod, clip=90,
                  span=span, y=base["y"], llr=base["llr"], h=base["h"],
                  noise=base["noise"], y_pitch=y_pitch, llr_pitch=llr_pitch,
                  ctx=base["ctx"])
    mm.mem_write_bytes(base["llr"], bytes(14 * llr_pitch))
    write_words(0x2000, desc_words(flags=1 << 2, **fields))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0, "%s spill job" % label)
    first = mm.mem_read_bytes(base["llr"], 14 * llr_pitch)
    image = mm.mem_read_bytes(base["ctx"], tile * rbs)
    check(all(mm.job_wrote(base["ctx"] + i) for i in range(0, tile * rbs, 4))
          and not mm.job_wrote(base["ctx"] + tile * rbs)
          and not mm.job_wrote(base["ctx"] - 1),
          "%s spill fills exactly %d bytes per tile" % (label, tile))

    bad_r = bad_y = bad_llr = 0
    for j in range(rbs):
        for sc in range(12):
            f = 12 * j + sc
            _, wrec, qh, _ = mm.qr_wide(n, m, mod, chans[f], noises[j])
            rec = mm.unpack_wrec(wrec)
            words = record_words(n, rec)[:rbytes // 4]
            at = tile * j + rbytes * sc
            bad_r += image[at:at + rbytes] != struct.pack(
                "<%dI" % len(words), *words)
            for t in range(14):
                yp = mm.rot_wide(n, m, wrec, qh, ys[(t, f)])
                at = tile * j + yoff + ybytes * (12 * t + sc)
                want = [sign_word(v) for v in yp[:ybytes // 4]]
                bad_y += image[at:at + ybytes] != struct.pack(
                    "<%dI" % len(want), *want)
                if sc % 5 == 0:
                    llr = mm.detect_wide(n, m, mod, span, 90,
                                         mm.flat_h(chans[f]), noises[j],
                                         mm.flat_y(ys[(t, f)]))
                    row = t * llr_pitch + f * n * q
                    got = [b - 256 if b > 127 else b
                           for b in first[row:row + n * q]]
                    bad_llr += got != [int(llr[8 * layer + b])
                                       for layer in range(n) for b in range(q)]
    check(bad_r == 0, "%s R records at %d sc (%d wrong)" % (label, rbytes,
                                                            bad_r))
    check(bad_y == 0, "%s y' records at %d + %d (12 t + sc) (%d wrong)"
          % (label, yoff, ybytes, bad_y))
    check(bad_llr == 0, "%s spill LLRs against detection (%d vectors wrong)"
          % (label, bad_llr))

    # The reload of the model's own image, then of the image written here
    write_words(0x2000, desc_words(flags=1 << 3, **fields))
    mm.mem_write_bytes(base["llr"], bytes(len(first)))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0
          and mm.mem_read_bytes(base["llr"], 14 * llr_pitch) == first,
          "%s reload gives the spill's LLRs" % label)
    check(not any(mm.job_wrote(base["ctx"] + i)
                  for i in range(0, tile * rbs, 64)),
          "%s reload writes no context" % label)
    for j in range(rbs):
        mm.mem_write_bytes(base["ctx"] + tile * j + yoff, bytes(tile - yoff))
    mm.mem_write_bytes(base["llr"], bytes(len(first)))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0
          and mm.mem_read_bytes(base["llr"], 14 * llr_pitch) != first,
          "%s reload of cleared y' records differs" % label)
    mm.mem_write_bytes(base["ctx"], image)
    mm.mem_write_bytes(base["llr"], bytes(len(first)))
    check(mm.run_job(0, 0, 0, 0x2000, 0x3000) == 0
          and mm.mem_read_bytes(base["llr"], 14 * llr_pitch) == first,
          "%s reload of the written image" % label)

    # A read error in the last y' beat of the last tile kills only that tile
    last = base["ctx"] + tile * rbs - 32
    mm.read_error(last, 3)
    mm.mem_write_bytes(base["llr"], bytes(len(first)))
    status = mm.run_job(0, 0, 0, 0x2000, 0x3000)
    bursts = mm.job_err_bursts()
    mm.read_error(last, 0)
    check(status == 3 and mm.job_fail_tile() == rbs - 1 and len(bursts) == 1
          and bursts[0][0] <= last < bursts[0][0] + 512
          and mm.job_record()[2] == 168 * (rbs - 1),
          "%s context read error in the last tile: status %d, bursts %s"
          % (label, status, [hex(a) for a, _ in bursts]))


def test_context_by_n():
    rng = np.random.default_rng(79)
    mm.mem_reset()
    mm.set_build(True)
    mm.lib.ms_model_invariant_reset()
    mm.set_job_limits(4, 16)
    run_context(rng, 4, 16, 3, 2, "N=4 M=16")
    run_context(rng, 2, 11, 1, 1, "N=2 M=11")
    mm.set_job_limits(8, 16)
    run_context(rng, 6, 12, 2, 1, "N=6 M=12")
    run_context(rng, 8, 16, 0, 1, "N=8 M=16")
    mm.set_job_limits(4, 8)
    mm.set_build(False)
    check(mm.invariant_errors() == 0, "context invariants")


def test_job_limits():
    rng = np.random.default_rng(83)
    mm.mem_reset()
    mm.set_build(True)
    mm.lib.ms_model_invariant_reset()
    base, _, _, _, y_pitch = build_job(rng, 1, 16, 0, 1)
    fields = dict(rb_start=0, rb_count=1, n=1, m=16, mod=0, clip=50,
                  span=[2, 2], y=base["y"], llr=base["llr"], h=base["h"],
                  noise=base["noise"], y_pitch=y_pitch, llr_pitch=64,
                  ctx=base["ctx"])

    def status(limits, ring=0, **change):
        mm.set_job_limits(*limits)
        words = desc_words(**dict(fields, **change))
        write_words(0x2000, words)
        beats = 21 * change.get("n", 1) * fr.BITS[fields["mod"]]
        mm.apri_reset()
        for i in range(beats):
            mm.apri_push(0, 0, i == beats - 1)
        return mm.run_job(ring, 0, 0, 0x2000, 0x3000)

    # The port limit decides M 9 to 16 for N up to 4, in every flag set
    for flags in (0, 1 << 2, 1 << 5, 1 << 4 | 1 << 5):
        for m in (9, 12, 16):
            for n in (1, 4):
                span = [2] * min(6, 2 * n) + [1] * max(0, 2 * n - 6)
                check(status((4, 8), n=n, m=m, span=span, flags=flags) == 1,
                      "M=%d N=%d flags %x refused at 8 ports" % (m, n, flags))
                got = status((4, 16), n=n, m=m, span=span, flags=flags)
                check(got == 0,
                      "M=%d N=%d flags %x taken at 16 ports: %d"
                      % (m, n, flags, got))
    check(status((4, 16), ring=1, m=16, flags=1 << 5) == 1,
          "stream job on ring 1 at M=16")
    for n in range(5, 9):
        check(status((4, 16), n=n, m=16, span=[1] * 16) == 1,
              "N=%d refused at 4 layers" % n)
    check(status((4, 16), m=17) == 1 and status((8, 16), n=8, m=7) == 1,
          "M above 16 or below N")

    # PERMUTE stays within 4 layers and 8 ports whatever the limits
    for limits in ((4, 16), (8, 16)):
        check(status(limits, n=2, m=9, span=[1, 2, 1, 1],
                     flags=1 << 6) == 1, "PERMUTE at M=9 refused")
        check(status(limits, n=2, m=8, span=[1, 2, 1, 1], flags=1 << 6) == 0,
              "PERMUTE at M=8 taken")
    check(status((8, 16), n=5, m=8, span=[1] * 10, flags=1 << 6) == 1,
          "PERMUTE at N=5 refused")
    check(status((8, 16), n=5, m=16, span=[1] * 10) == 0,
          "N=5 taken at 8 layers")
    mm.set_job_limits(4, 8)
    mm.set_build(False)
    check(mm.invariant_errors() == 0, "job limit invariants")


# =============================================================================
# Joined search of eight layers, from the contract in Python
# =============================================================================
INVA2 = {0: 2, 1: 10, 2: 42, 3: 170}


def py_slice(pam, eps, rank):
    """Schnorr-Euchner point of each rank, by the slicer formula."""
    c0 = np.clip(2 * (eps >> 11) + 1, -(pam - 1), pam - 1)
    sd = np.where(eps >= 1024 * c0, 1, -1)
    up = (pam - 1 - c0) // 2
    down = (c0 + pam - 1) // 2
    ns = np.where(sd > 0, up, down)
    no = np.where(sd > 0, down, up)
    mn = np.minimum(ns, no)
    near = np.where(rank & 1, c0 + 2 * sd * ((rank + 1) // 2),
                    c0 - 2 * sd * (rank // 2))
    far = np.where(ns > no, c0 + 2 * sd * (rank - mn),
                   c0 - 2 * sd * (rank - mn))
    return np.where(rank <= 2 * mn, near, far)


def py_search(n, mod, span, rec, yp):
    """Symbols, distances and valid flags of the 64 slots of every row of yp
    (V by 16), and the largest abs(e) on the way."""
    pam = fr.PAM[mod]
    r = rec["r"]
    re = np.real(r).astype(np.int64)
    im = np.imag(r).astype(np.int64)
    yp = np.atleast_2d(np.asarray(yp, dtype=np.int64))
    count = len(yp)
    slot = np.arange(64)
    weight = 1
    x = np.zeros((count, 64, 16), dtype=np.int64)
    dist = np.zeros((count, 64), dtype=np.int64)
    e_peak = 0
    for l in range(2 * n - 1, -1, -1):
        k = l // 2
        e = np.repeat(yp[:, l:l + 1], 64, axis=1)
        for j in range(k + 1, n):
            if l & 1:
                e -= re[k, j] * x[..., 2 * j + 1] - im[k, j] * x[..., 2 * j]
            else:
                e -= im[k, j] * x[..., 2 * j + 1] + re[k, j] * x[..., 2 * j]
        e_peak = max(e_peak, int(np.abs(e).max()))
        e20 = np.clip(e, -(1 << 19), (1 << 19) - 1)
        sh = 21 - rec["lz"][k]
        eps = np.clip((e20 * rec["recip"][k] + (1 << (sh - 1))) >> sh,
                      -32768, 32767)
        rank = (slot // weight) % span[l]
        weight *= span[l]
        x[..., l] = py_slice(pam, eps, rank[None, :])
        diff = np.clip(e - re[k, k] * x[..., l], -32768, 32767)
        term = np.minimum((diff * diff + 512) >> 10, DIST_MAX)
        dist = np.minimum(dist + term, DIST_MAX)
    leaves = int(np.prod(span[:2 * n]))
    return leaves, x, dist, slot < leaves, e_peak


def axis_bit(pam, x, i):
    u = np.abs(x)
    if i == 0:
        return (x < 0).astype(np.int64)
    if i == 1:
        return (u > pam // 2).astype(np.int64)
    if i == 2:
        return (np.abs(u - pam // 2) > pam // 4).astype(np.int64)
    return (np.abs(np.abs(u - 8) - 4) > 2).astype(np.int64)


def py_llr(n, mod, clip, rec, x, dist, ok, la):
    """LLRs, clip and miss flags of every vector (x V by 64 by 16, dist V
    by 64) in codeword order, layer n bit b at Q n + b. la holds V rows of
    a-priori LLRs by codeword layer at 8 n + b."""
    pam = fr.PAM[mod]
    q = fr.BITS[mod]
    perm = rec["perm"]
    sig2 = rec["sig2"]
    count = len(x)
    bits = np.zeros((count, 64, n * q), dtype=np.int64)
    for k in range(n):
        for b in range(q):
            level = 2 * k + 1 if b % 2 == 0 else 2 * k
            bits[..., q * k + b] = axis_bit(pam, x[..., level], b // 2)
    la = np.atleast_2d(np.asarray(la, dtype=np.int64))
    la_pos = np.stack([la[:, 8 * perm[k] + b] for k in range(n)
                       for b in range(q)], axis=1)

    nx = (x[..., :2 * n] ** 2).sum(axis=2)
    bias = np.minimum((sig2 * nx + 8) >> 4, DIST_MAX)
    term = np.clip((la_pos * sig2 * INVA2[mod]) >> 6, -(1 << 20),
                   (1 << 20) - 1)
    metric = np.clip(dist - bias + (bits * term[:, None, :]).sum(axis=2),
                     -(1 << 20), (1 << 20) - 1)

    big = 1 << 40
    min1 = np.where(bits == 1, metric[..., None], big)[:, ok].min(axis=1)
    min0 = np.where(bits == 0, metric[..., None], big)[:, ok].min(axis=1)
    have1 = min1 < big
    have0 = min0 < big
    both = have0 & have1
    mi = 2048 + ((rec["noise"] >> 16) & 0x7FF)
    sh = ((rec["noise"] >> 27) & 0x1F) + 28 - 2 * rec["exp"]
    p = np.where(both, min1 - min0, 0) * mi
    if sh > 0:
        ld = np.clip((p + (1 << (sh - 1))) >> sh, -32768, 32767)
    else:
        # A left shift of up to 34 bits would leave int64, so saturate the
        # sign instead
        ld = np.clip(p * (1 << min(-sh, 16)), -32768, 32767)
    ld = np.where(both, ld, np.where(have0, clip, -clip))
    le = ld - la_pos
    lim = np.clip(le, -clip, clip)

    out = np.zeros((count, n * q), dtype=np.int64)
    clipf = np.zeros((count, n * q), dtype=bool)
    missf = np.zeros((count, n * q), dtype=bool)
    for k in range(n):
        at = slice(q * perm[k], q * perm[k] + q)
        out[:, at] = lim[:, q * k:q * k + q]
        clipf[:, at] = (lim != le)[:, q * k:q * k + q]
        missf[:, at] = ~both[:, q * k:q * k + q]
    return out, clipf, missf


def joined_span(rng, n, mod, trial):
    """Spans of 16 levels: random, in the upper levels alone, in the lower
    levels alone, or across level 8."""
    pam = fr.PAM[mod]
    kind = trial % 4
    if kind == 0:
        return wide_span(rng, n, mod)
    span = [1] * 16
    if kind == 1:
        levels = range(8, 2 * n)
    elif kind == 2:
        levels = range(0, 8)
    else:
        levels = (7, 8, 6, 9)
    budget = 64
    for l in levels:
        span[l] = int(min(pam, budget, rng.integers(2, 5)))
        budget //= span[l]
    return span


def test_joined_search():
    rng = np.random.default_rng(137)
    mm.lib.ms_model_invariant_reset()
    vectors = replayed = 0
    worst_e = 0
    for trial in range(160):
        n = 5 + trial % 4
        m = int(rng.integers(n, 17))
        mod = int(rng.integers(0, 4))
        pam = fr.PAM[mod]
        span = joined_span(rng, n, mod, trial // 4)
        h_int, y_int, noise = random_vector(rng, n, m, mod,
                                            rng.uniform(-5, 40))
        if trial % 16 == 5:
            h_int[:, int(rng.integers(0, n))] = 0
        if trial % 16 == 9:
            y_int = fr.to_int16((rng.standard_normal(m) + 1j *
                                 rng.standard_normal(m)) * 30000)
        _, wrec, qh, _ = mm.qr_wide(n, m, mod, h_int, noise)
        rec = mm.unpack_wrec(wrec)
        yp = mm.rot_wide(n, m, wrec, qh, y_int)
        leaves, x, dist, ok = mm.search_wide(n, mod, span, wrec, yp)
        want = py_search(n, mod, span, rec, yp)
        want = (want[0], want[1][0], want[2][0], want[3], want[4])
        worst_e = max(worst_e, want[4])
        label = "n=%d m=%d mod=%d span %s" % (n, m, mod, span[:2 * n])
        check(leaves == want[0] and np.array_equal(x, want[1])
              and np.array_equal(dist, want[2])
              and np.array_equal(ok, want[3]),
              "joined search against Python (%s)" % label)
        check(want[4] < 1 << 23, "joined e within 24 bits (%s)" % label)

        # Distances recomputed from R~, level by level, never decreasing
        rt = real_r(rec, n).astype(np.int64)
        d = np.zeros(64, dtype=np.int64)
        rising = True
        for l in range(2 * n - 1, -1, -1):
            e = yp[l] - x[:, l + 1:2 * n] @ rt[l, l + 1:]
            diff = np.clip(e - rt[l, l] * x[:, l], -32768, 32767)
            nd = np.minimum(d + np.minimum((diff * diff + 512) >> 10,
                                           DIST_MAX), DIST_MAX)
            rising &= bool(np.all(nd >= d))
            d = nd
        check(rising and np.array_equal(d, dist),
              "joined leaf distances from R~ (%s)" % label)

        # One leaf of each vector replayed through the level function
        q = int(rng.integers(0, leaves))
        weight = 1
        d_in = 0
        path = True
        for l in range(2 * n - 1, -1, -1):
            k = l // 2
            e = yp[l] - int(x[q, l + 1:2 * n] @ rt[l, l + 1:])
            rank = (q // weight) % span[l]
            weight *= span[l]
            xl, d_out = mm.level(pam, int(rec["r"][k, k].real),
                                 rec["recip"][k], rec["lz"][k], e, rank, d_in)
            path &= xl == x[q, l] and d_out >= d_in
            d_in = d_out
        check(path and d_in == dist[q], "joined slot %d through the level "
              "function (%s)" % (q, label))
        replayed += 1

        # SC point in the list, leaves distinct, levels above 2N empty
        sc = py_search(n, mod, [1] * 16, rec, yp)[1][0, 0]
        check(ok[0] and np.array_equal(x[0], sc),
              "joined slot 0 is the SC point (%s)" % label)
        check(len({tuple(v) for v in x[ok]}) == leaves
              and not x[:, 2 * n:].any() and ok.sum() == leaves,
              "joined leaves distinct (%s)" % label)

        # Exactly N Q LLRs, against the Python reading of the LLR steps
        la = np.zeros(64, dtype=np.int64)
        if trial % 2:
            la[:] = rng.integers(-128, 128, 64)
        clip = int(rng.integers(1, 128))
        llr, clipf, missf = mm.llr_wide(n, mod, clip, wrec, x, dist, ok, la)
        out = mm.pack_wide(n, mod, wrec, llr)
        got_c = np.zeros(64, dtype=bool)
        got_m = np.zeros(64, dtype=bool)
        bq = fr.BITS[mod]
        for k in range(n):
            at = slice(bq * rec["perm"][k], bq * rec["perm"][k] + bq)
            got_c[at] = clipf[8 * k:8 * k + bq]
            got_m[at] = missf[8 * k:8 * k + bq]
        w_llr, w_clip, w_miss = (v[0] for v in py_llr(
            n, mod, clip, rec, x[None], dist[None], ok, la))
        check(np.array_equal(out[:n * bq], w_llr) and not out[n * bq:].any()
              and np.array_equal(got_c[:n * bq], w_clip)
              and np.array_equal(got_m[:n * bq], w_miss)
              and not got_c[n * bq:].any() and not got_m[n * bq:].any(),
              "joined LLRs against Python (%s, clip %d)" % (label, clip))
        vectors += 1
    check(mm.invariant_errors() == 0,
          "joined search invariants: %d" % mm.invariant_errors())
    print("joined search: %d vectors equal to Python, %d slots replayed, "
          "largest e %d" % (vectors, replayed, worst_e))


def joined_expected(n, m, mod, span, clip, chans, noises, ys, rbs, apri=None):
    """LLR bytes, clip and miss counts of a job, from the C decomposition and
    rotation and the Python search and LLR steps. apri gives the a-priori
    bytes of tile j, vector i at apri[j][N Q i:N Q (i + 1)]."""
    q = fr.BITS[mod]
    llrs = {}
    clipped = missing = 0
    for j in range(rbs):
        for sc in range(12):
            f = 12 * j + sc
            _, wrec, qh, _ = mm.qr_wide(n, m, mod, chans[f], noises[j])
            rec = mm.unpack_wrec(wrec)
            la = np.zeros((14, 64), dtype=np.int64)
            if apri is not None:
                for t in range(14):
                    i = 12 * t + sc
                    for layer in range(n):
                        at = n * q * i + q * layer
                        la[t, 8 * layer:8 * layer + q] = apri[j][at:at + q]
            yp = [mm.rot_wide(n, m, wrec, qh, ys[(t, f)]) for t in range(14)]
            _, x, dist, ok, _ = py_search(n, mod, span, rec, yp)
            out, clipf, missf = py_llr(n, mod, clip, rec, x, dist, ok, la)
            for t in range(14):
                llrs[(t, f)] = out[t]
            clipped += int(clipf.sum())
            missing += int(missf.sum())
    return llrs, clipped, missing


def signed_bytes(data):
    return np.frombuffer(bytes(data), dtype=np.int8).astype(np.int64)


def test_job_joined():
    rng = np.random.default_rng(139)
    mm.lib.ms_model_invariant_reset()
    check(mm.set_job_limits(8, 16), "job limits of 8 layers and 16 ports")

    # Uplink build, LLRs in memory
    mm.set_build(False)
    for n, m, mod, rbs, span in ((8, 16, 3, 1, [1] * 8 + [2] * 6 + [1] * 2),
                                 (5, 7, 1, 2, [1, 2, 1, 2, 2, 1, 2, 1, 4, 1]),
                                 (7, 9, 2, 1, [1] * 6 + [8, 8] + [1] * 6)):
        mm.mem_reset()
        q = fr.BITS[mod]
        label = "%dx%d joined job" % (n, m)
        base, chans, noises, ys, y_pitch = build_job(rng, n, m, mod, rbs,
                                                     snr_db=12.0)
        row_bytes = 12 * rbs * n * q
        llr_pitch = row_bytes + 8
        clip = 60
        write_words(0x2000, desc_words(
            rb_start=7, rb_count=rbs, n=n, m=m, mod=mod, clip=clip,
            span=span + [3] * (16 - len(span)), y=base["y"], llr=base["llr"],
            h=base["h"], noise=base["noise"], y_pitch=y_pitch,
            llr_pitch=llr_pitch))
        status = mm.run_job(2, 1, 5, 0x2000, 0x3000)
        rec = mm.job_record()
        want, clipped, missing = joined_expected(
            n, m, mod, span + [1] * (16 - len(span)), clip, chans, noises,
            ys, rbs)
        bad = 0
        for t in range(14):
            got = signed_bytes(mm.mem_read_bytes(base["llr"] + t * llr_pitch,
                                                 row_bytes))
            for f in range(12 * rbs):
                bad += int(np.any(got[f * n * q:(f + 1) * n * q]
                                  != want[(t, f)]))
        check(status == 0 and rec[2] == 168 * rbs,
              "%s status %d, %d vectors" % (label, status, rec[2]))
        check(bad == 0, "%s LLR bytes against Python (%d vectors wrong)"
              % (label, bad))
        check(rec[3] == clipped and rec[4] == missing,
              "%s CLIPPED %d MISSING %d, Python %d and %d"
              % (label, rec[3], rec[4], clipped, missing))
        rows = all(mm.job_wrote(base["llr"] + t * llr_pitch + i)
                   for t in (0, 13) for i in range(row_bytes))
        gaps = not any(mm.job_wrote(base["llr"] + t * llr_pitch - 8 + i)
                       for t in range(1, 14) for i in range(8))
        check(rows and gaps and not mm.job_wrote(base["llr"] - 1)
              and not mm.job_wrote(base["llr"] + 13 * llr_pitch + row_bytes),
              "%s writes exactly its %d LLRs per vector" % (label, n * q))

    # Iterative build, a-priori and extrinsic streams of 21 N Q beats
    mm.set_build(True)
    for n, m, mod, rbs, span in ((8, 16, 0, 2, [2] * 6 + [1] * 10),
                                 (6, 12, 3, 1, [1] * 10 + [4, 4, 1, 1])):
        mm.mem_reset()
        mm.apri_reset()
        mm.extr_reset()
        q = fr.BITS[mod]
        beats = 21 * n * q
        label = "%dx%d joined stream job" % (n, m)
        base, chans, noises, ys, y_pitch = build_job(rng, n, m, mod, rbs,
                                                     snr_db=8.0)
        apri = [rng.integers(-128, 128, 8 * beats) for _ in range(rbs)]
        for j in range(rbs):
            for i in range(beats):
                v = [int(b) & 0xFF for b in apri[j][8 * i:8 * i + 8]]
                mm.apri_push(v[0] | v[1] << 8 | v[2] << 16 | v[3] << 24,
                             v[4] | v[5] << 8 | v[6] << 16 | v[7] << 24,
                             i == beats - 1)
        clip = 100
        write_words(0x2000, desc_words(
            rb_start=0, rb_count=rbs, n=n, m=m, mod=mod, clip=clip, span=span,
            y=base["y"], llr=base["llr"], h=base["h"], noise=base["noise"],
            y_pitch=y_pitch, llr_pitch=12 * rbs * n * q, flags=3 << 4))
        status = mm.run_job(0, 0, 1, 0x2000, 0x3000)
        rec = mm.job_record()
        out = mm.extr_pop_all()
        want, clipped, missing = joined_expected(n, m, mod, span, clip, chans,
                                                 noises, ys, rbs, apri)
        check(status == 0 and rec[2] == 168 * rbs and mm.apri_left() == 0,
              "%s status %d, %d vectors" % (label, status, rec[2]))
        check(len(out) == rbs * beats
              and [i for i, b in enumerate(out) if b[2]]
              == [beats * (j + 1) - 1 for j in range(rbs)],
              "%s %d beats, TLAST on beat %d of each frame"
              % (label, len(out), beats - 1))
        stream = signed_bytes(b"".join(struct.pack("<II", lo, hi)
                                       for lo, hi, _ in out))
        expect = np.concatenate([want[(i // 12, 12 * j + i % 12)]
                                 for j in range(rbs) for i in range(168)])
        same = len(stream) == len(expect)
        check(same and np.array_equal(stream, expect),
              "%s extrinsic LLRs against Python (%s of %d differ)"
              % (label, int(np.sum(stream != expect)) if same else "length",
                 len(expect)))
        check(rec[3] == clipped and rec[4] == missing,
              "%s CLIPPED %d MISSING %d, Python %d and %d"
              % (label, rec[3], rec[4], clipped, missing))
        check(not any(mm.job_wrote(base["llr"] + i) for i in range(0, 64)),
              "%s writes no LLR to memory" % label)

        # A frame one beat short at this N ends the job with FRAMING_ERROR
        mm.apri_reset()
        mm.extr_reset()
        for j in range(rbs):
            size = beats - 1 if j == 0 else beats
            for i in range(size):
                mm.apri_push(0, 0, i == size - 1)
        status = mm.run_job(0, 0, 1, 0x2000, 0x3000)
        check(status == 5 and mm.job_fail_tile() == 0
              and len(mm.extr_pop_all()) == rbs * beats,
              "%s short frame: status %d" % (label, status))

        # TLAST one beat late, so the input drops that beat
        mm.apri_reset()
        mm.extr_reset()
        for j in range(rbs):
            size = beats + 1 if j == 0 else beats
            for i in range(size):
                mm.apri_push(0, 0, i == size - 1)
        status = mm.run_job(0, 0, 1, 0x2000, 0x3000)
        check(status == 5 and mm.job_fail_tile() == 0 and mm.apri_left() == 0
              and len(mm.extr_pop_all()) == rbs * beats,
              "%s long frame: status %d, %d beats left"
              % (label, status, mm.apri_left()))
    mm.set_build(False)
    check(mm.set_job_limits(4, 8), "job limits back to 4 layers and 8 ports")
    check(mm.invariant_errors() == 0, "joined job invariants")


# =============================================================================
# Corner cases
# =============================================================================
def test_corners():
    mm.lib.ms_model_invariant_reset()
    # N = M = 1 with QPSK, including a zero channel
    for hval in (0, 1, -1, 32767, -32768, 1000 + 2000j):
        h = np.array([[hval]], dtype=complex)
        s, rrec, qh, _ = mm.qr(1, 1, 0, h, fr.noise_word(10.0))
        rec = mm.unpack_rrec(rrec)
        check(rec["perm"][0] == 0 and rec["recip"][0] > 0, "N=M=1 qr")
        yp = mm.rot(1, 1, rrec, qh, np.array([5000 - 3000j]))
        leaves, x, dist, ok = mm.search(1, 0, [2, 2, 0, 0, 0, 0, 0, 0], rrec,
                                        yp)
        check(leaves == 4 and ok[:4].all() and not ok[4:].any(),
              "N=M=1 search")
    # eps far beyond the edge gives the edge point first
    for pam in (2, 4, 8, 16):
        check(mm.slice_point(pam, 32767, 0) == pam - 1
              and mm.slice_point(pam, -32768, 0) == -(pam - 1)
              and mm.slice_point(pam, 32767, pam - 1) == -(pam - 1),
              "slicer edge P=%d" % pam)
    check(mm.invariant_errors() == 0, "corner invariants")


def main():
    for test in (test_recip, test_slicer, test_qr, test_rot, test_search_llr,
                 test_gray, test_single_layer, test_ml, test_job,
                 test_permute_qr, test_root_cross, test_permute_llr,
                 test_permute_missing, test_permute_job, test_maxlog_ref,
                 test_wide_narrow, test_wide_qr, test_wide_rot,
                 test_wide_search, test_wide_llr, test_wide_ml,
                 test_wide_mapping, test_job_wide, test_descriptor_fields,
                 test_record_format, test_context_by_n, test_job_limits,
                 test_joined_search, test_job_joined, test_corners):
        before = FAILS
        test()
        print("%-16s %s" % (test.__name__, "ok" if FAILS == before
                            else "FAILED"))
    print("%d passed, %d failed" % (CHECKS - FAILS, FAILS))
    if FAILS or CHECKS == 0:
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
