#!/usr/bin/env python3
# =============================================================================
# accuracy.py : BER and decomposition accuracy of the fixed-point model
# =============================================================================
import argparse
import sys
import time

import numpy as np

import float_ref as fr
import ms_model as mm

# -----------------------------------------------------------------------------
# Operating points
# -----------------------------------------------------------------------------
CASES = [
    dict(name="4x4 16-QAM", n=4, m=4, mod=1, span=[1, 1, 2, 2, 2, 2, 2, 2],
         permute_span=[3, 2, 2, 1, 1, 1, 1, 1]),
    dict(name="2x2 256-QAM", n=2, m=2, mod=3, span=[1, 1, 8, 8, 1, 1, 1, 1],
         permute_span=[3, 1, 1, 1, 1, 1, 1, 1]),
]
# Eight layers of QPSK, whose ratio is reported without a bound
WIDE_CASES = [
    dict(name="8x8 QPSK", n=8, m=8, mod=0, span=[1] * 10 + [2] * 6,
         snr_range=(-4.0, 6.0)),
    dict(name="8x16 QPSK", n=8, m=16, mod=0, span=[1] * 10 + [2] * 6,
         snr_range=(-9.0, 1.0)),
]
GAIN = 2048.0
CLIP = 127
BER_TARGET = 1e-2
BER_RATIO = 1.2
RECON_DB = -45.0
COND_MAX = 1000.0


def log(msg):
    print(msg, flush=True)


# =============================================================================
# Vectors
# =============================================================================
def draw(case, count, seed):
    rng = np.random.default_rng(seed)
    n, m, mod = case["n"], case["m"], case["mod"]
    pts, labels = fr.constellation(mod)
    h = fr.rayleigh(rng, count, m, n)
    idx = rng.integers(0, len(pts), (count, n))
    w = (rng.standard_normal((count, m)) +
         1j * rng.standard_normal((count, m))) / np.sqrt(2.0)
    return dict(h=h, x=pts[idx], bits=labels[idx].reshape(count, -1), w=w)


def received(case, data, snr_db):
    sigma = 10.0 ** (-snr_db / 20.0)
    s = data["x"] / np.sqrt(fr.NORM[case["mod"]])
    return np.einsum("vmn,vn->vm", data["h"], s) + sigma * data["w"], sigma


def ml_ber(case, data, snr_db, cand):
    y, _ = received(case, data, snr_db)
    bits = fr.ml_detect(data["h"], y, case["mod"], xs=cand[0], bits=cand[1])
    return float(np.mean(bits != data["bits"]))


def find_snr(case, data, cand, lo=0.0, hi=40.0, steps=14):
    """Bisection in SNR until the ML BER is within 2 % of the target."""
    b_lo = ml_ber(case, data, lo, cand)
    b_hi = ml_ber(case, data, hi, cand)
    if not b_hi < BER_TARGET < b_lo:
        raise RuntimeError("ML BER target not bracketed")
    best = (hi, b_hi)
    for _ in range(steps):
        mid = 0.5 * (lo + hi)
        b = ml_ber(case, data, mid, cand)
        log("  ML bisection: %.3f dB -> BER %.5f" % (mid, b))
        if abs(b - BER_TARGET) < abs(best[1] - BER_TARGET):
            best = (mid, b)
        if abs(b / BER_TARGET - 1.0) < 0.02:
            break
        if b > BER_TARGET:
            lo = mid
        else:
            hi = mid
    return best


def flat_h(h_int):
    m, n = h_int.shape
    out = np.zeros(64, dtype=np.int32)
    out[0:2 * m * n:2] = h_int.real.ravel()
    out[1:2 * m * n:2] = h_int.imag.ravel()
    return out


def flat_y(y_int):
    out = np.zeros(16, dtype=np.int32)
    out[0:2 * len(y_int):2] = y_int.real
    out[1:2 * len(y_int):2] = y_int.imag
    return out


def model_ber(case, data, snr_db, permute=False, llr_out=None):
    """BER of the fixed-point model; llr_out receives V by N Q LLRs."""
    n, m, mod = case["n"], case["m"], case["mod"]
    q = fr.BITS[mod]
    y, sigma = received(case, data, snr_db)
    noise = fr.noise_word(sigma * GAIN)
    h_int = fr.to_int16(data["h"] * GAIN)
    y_int = fr.to_int16(y * GAIN)
    clipped = int(np.sum(np.abs(data["h"] * GAIN) > 32767) +
                  np.sum(np.abs(y.real * GAIN) > 32767) +
                  np.sum(np.abs(y.imag * GAIN) > 32767))
    mm.lib.ms_model_invariant_reset()
    mm.sat_reset()
    mm.permute_reset()
    mm.truth_reset()
    errors = 0
    truth = np.zeros(16, dtype=np.int64)
    wide = n > 4 or m > 8
    for v in range(len(y)):
        for k in range(n):
            truth[2 * k + 1] = int(data["x"][v, k].real)
            truth[2 * k] = int(data["x"][v, k].imag)
        if permute:
            mm.set_truth(truth[:8])
            llr = mm.detect_permute(n, m, mod, case["permute_span"], CLIP,
                                    flat_h(h_int[v]), noise, flat_y(y_int[v]))
        elif wide:
            mm.set_truth_wide(truth)
            llr = mm.detect_wide(n, m, mod, case["span"], CLIP,
                                 mm.flat_h(h_int[v]), noise,
                                 mm.flat_y(y_int[v]))
        else:
            mm.set_truth(truth[:8])
            llr = mm.detect(n, m, mod, case["span"], CLIP, flat_h(h_int[v]),
                            noise, flat_y(y_int[v]))
        row = np.array([llr[8 * k + b] for k in range(n) for b in range(q)])
        if llr_out is not None:
            llr_out[v] = row
        hard = (row < 0).astype(np.int8)
        errors += int(np.sum(hard != data["bits"][v]))
    mm.clear_truth()
    stats = mm.truth_stats() + mm.sat_stats()
    return (errors / data["bits"].size, stats, mm.invariant_errors(), clipped)


def llr_gap(case, data, snr_db, llr_model):
    """Mean abs difference to the float exhaustive max-log, in LLR units.

    The model's LLRs are in units of 1/4 and the float LLRs are limited to
    the same clip level, so both saturate at CLIP / 4.
    """
    y, sigma = received(case, data, snr_db)
    ref = fr.ml_maxlog_llr(data["h"], y, case["mod"], sigma * sigma)
    ref = np.clip(ref, -CLIP / 4.0, CLIP / 4.0)
    diff = np.abs(llr_model / 4.0 - ref)
    return float(diff.mean()), float(np.percentile(diff, 99.0))


# =============================================================================
# Reconstruction error
# =============================================================================
RECON_SHAPES = ((4, 8), (4, 16), (8, 16))


def reconstruction(count, seed, n=4, m=8):
    rng = np.random.default_rng(seed)
    worst = -np.inf
    worst_cond = 0.0
    errs = np.zeros(count)
    for i in range(count):
        cond = 10.0 ** rng.uniform(0.0, np.log10(COND_MAX))
        if i < 10:
            cond = COND_MAX
        mod = i % 4
        h = fr.conditioned(rng, m, n, cond)
        level = 2.0 ** rng.uniform(8.0, 14.5) / np.abs(h).max()
        h_int = fr.to_int16(h * level)
        snr_db = rng.uniform(0.0, 30.0)
        sigma = level * np.sqrt(np.mean(np.abs(h) ** 2)) * 10 ** (-snr_db / 20)
        noise = fr.noise_word(sigma)
        s, wrec, qh, q2h = mm.qr_wide(n, m, mod, h_int, noise)
        rec = mm.unpack_wrec(wrec)
        ext, _, _ = fr.normalized_ext(h_int, noise & 0xFFFF, mod, mm.SCALE)
        perm = rec["perm"][:n]
        q_h = np.hstack([qh[:n, :m], q2h[:n, :n]]) / 2.0 ** 14
        rebuilt = q_h.conj().T @ rec["r"][:n, :n]
        err = np.linalg.norm(rebuilt - ext[:, perm]) / np.linalg.norm(ext)
        errs[i] = 20.0 * np.log10(max(err, 1e-30))
        if errs[i] > worst:
            worst = errs[i]
            worst_cond = cond
    return errs, worst_cond


# =============================================================================
# y' range at 256-QAM
# =============================================================================
def yp_survey(count, seed, snr_db=30.0):
    """Share of vectors with a saturated y' level, and the BER with 64 leaves."""
    out = []
    for n, m, span in ((2, 2, [1, 1, 8, 8, 1, 1, 1, 1]),
                       (4, 4, [1, 1, 1, 1, 2, 2, 4, 4]),
                       (4, 8, [1, 1, 1, 1, 2, 2, 4, 4])):
        case = dict(n=n, m=m, mod=3, span=span)
        data = draw(case, count, seed + n * 10 + m)
        y, sigma = received(case, data, snr_db)
        noise = fr.noise_word(sigma * GAIN)
        h_int = fr.to_int16(data["h"] * GAIN)
        y_int = fr.to_int16(y * GAIN)
        hit = 0
        for v in range(count):
            before = mm.sat_stats()[0]
            _, rrec, qh, _ = mm.qr(n, m, 3, h_int[v], noise)
            mm.rot(n, m, rrec, qh, y_int[v])
            hit += mm.sat_stats()[0] > before
        ber = model_ber(case, data, snr_db)[0]
        out.append(("%dx%d 256-QAM" % (n, m), hit, count, ber))
    return out


# =============================================================================
# Main
# =============================================================================
def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--vectors", type=int, default=20000,
                    help="vectors per case of the mission, 0 to skip")
    ap.add_argument("--channels", type=int, default=10000)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--wide-vectors", type=int, default=20000,
                    help="vectors per 8-layer case, 0 to skip")
    ap.add_argument("--wide-case", action="append", default=[],
                    help="run only the 8-layer case of this name (8x8 or "
                    "8x16), repeatable")
    ap.add_argument("--skip-ber", action="store_true")
    ap.add_argument("--skip-recon", action="store_true")
    ap.add_argument("--survey", type=int, default=5000,
                    help="vectors per case of the y' survey, 0 to skip")
    args = ap.parse_args()

    rows = []
    failed = False

    if not args.skip_ber:
        for ci, case in enumerate(CASES if args.vectors else []):
            t0 = time.time()
            data = draw(case, args.vectors, args.seed + ci)
            cand = fr.candidates(case["n"], case["mod"])
            log("%s: %d vectors, %d ML candidates each"
                % (case["name"], args.vectors, len(cand[0])))
            snr, b_ml = find_snr(case, data, cand)
            nq = case["n"] * fr.BITS[case["mod"]]
            llr_fx = np.zeros((args.vectors, nq))
            b_fx, st, inv, clipped = model_ber(case, data, snr, llr_out=llr_fx)
            ratio = b_fx / b_ml if b_ml > 0 else np.inf
            ok = ratio <= BER_RATIO and st[1] == 0 and inv == 0
            failed |= not ok
            leaves = int(np.prod(case["span"][:2 * case["n"]]))
            gap = llr_gap(case, data, snr, llr_fx)
            rows.append((case["name"], snr, b_ml, b_fx, ratio, leaves,
                         case["span"][:2 * case["n"]], st, inv, clipped, ok,
                         gap, None))
            log("  normal mode done in %.0f s" % (time.time() - t0))

            # Layer-permutation mode on the same vectors and SNR
            t0 = time.time()
            span = case["permute_span"]
            leaves = mm.leaves_permute(case["n"], case["mod"], span)
            b_fx, st, inv, clipped = model_ber(case, data, snr, permute=True,
                                               llr_out=llr_fx)
            pst = mm.permute_stats() + [args.vectors * nq]
            ratio = b_fx / b_ml if b_ml > 0 else np.inf
            gap = llr_gap(case, data, snr, llr_fx)
            ok = (leaves > 0 and ratio <= BER_RATIO and st[1] == 0
                  and inv == 0 and pst[0] == args.vectors and pst[1] == 0)
            failed |= not ok
            rows.append((case["name"] + " P", snr, b_ml, b_fx, ratio, leaves,
                         span[:2 * case["n"]], st, inv, clipped, ok, gap,
                         pst))
            log("  permutation mode done in %.0f s" % (time.time() - t0))

        # Exhaustive ML of 8 layers reaches 1e-2 below 0 dB at 16 ports
        for ci, case in enumerate(WIDE_CASES if args.wide_vectors else []):
            short = case["name"].split()[0]
            if args.wide_case and short not in args.wide_case:
                continue
            t0 = time.time()
            count = args.wide_vectors
            data = draw(case, count, args.seed + 10 + ci)
            cand = fr.candidates(case["n"], case["mod"])
            log("%s: %d vectors, %d ML candidates each"
                % (case["name"], count, len(cand[0])))
            snr, b_ml = find_snr(case, data, cand, *case["snr_range"])
            llr_fx = np.zeros((count, case["n"] * fr.BITS[case["mod"]]))
            b_fx, st, inv, clipped = model_ber(case, data, snr, llr_out=llr_fx)
            ratio = b_fx / b_ml if b_ml > 0 else np.inf
            ok = st[1] == 0 and inv == 0
            failed |= not ok
            rows.append((case["name"], snr, b_ml, b_fx, ratio,
                         mm.leaves_wide(case["n"], case["mod"], case["span"]),
                         case["span"][:2 * case["n"]], st, inv, clipped,
                         "measured" if ok else False,
                         llr_gap(case, data, snr, llr_fx), None))
            log("  done in %.0f s" % (time.time() - t0))

    recon = []
    if not args.skip_recon:
        for i, (n, m) in enumerate(RECON_SHAPES):
            t0 = time.time()
            mm.lib.ms_model_invariant_reset()
            mm.qr_peak_reset()
            errs, worst_cond = reconstruction(args.channels,
                                              args.seed + 100 + i, n, m)
            inv = mm.invariant_errors()
            ok = errs.max() <= RECON_DB and inv == 0
            failed |= not ok
            recon.append((n, m, errs, worst_cond, mm.qr_peak(), inv, ok))
            log("reconstruction %dx%d: %d channels in %.0f s"
                % (n, m, args.channels, time.time() - t0))

    # -------------------------------------------------------------------------
    # Report
    # -------------------------------------------------------------------------
    log("")
    if rows:
        log("P: layer-permutation mode, leaves per pass")
        log("%-14s %9s %9s %9s %7s %6s  %-32s %s"
            % ("case", "SNR dB", "ML BER", "model", "ratio", "leaves", "span "
               "(level 0 first)", "result"))
        for (name, snr, b_ml, b_fx, ratio, leaves, span, st, inv, clipped,
             ok, gap, pst) in rows:
            log("%-14s %9.3f %9.5f %9.5f %7.3f %6d  %-32s %s"
                % (name, snr, b_ml, b_fx, ratio, leaves,
                   " ".join(str(v) for v in span),
                   ok if isinstance(ok, str) else ("pass" if ok else "FAIL")))
        log("")
        log("LLRs against the float exhaustive max-log, in LLR units (natural "
            "log), both limited to %.2f" % (CLIP / 4.0))
        log("%-14s %10s %10s %12s" % ("case", "mean abs", "99th pct",
                                      "no counter"))
        for (name, snr, b_ml, b_fx, ratio, leaves, span, st, inv, clipped,
             ok, gap, pst) in rows:
            log("%-14s %10.3f %10.3f %12s"
                % (name, gap[0], gap[1], "-" if pst is None else
                   "%d of %d" % (pst[1], pst[2])))
        log("")
        log("transmitted leaf, per search (N per vector in the P cases)")
        log("%-14s %10s %10s %10s %10s %10s %10s"
            % ("case", "searches", "dist sat", "diff sat", "e > 20 b",
               "in list", "max dist"))
        for (name, snr, b_ml, b_fx, ratio, leaves, span, st, inv, clipped,
             ok, gap, pst) in rows:
            log("%-14s %10d %10d %10d %10d %10d %10d"
                % (name, st[0], st[1], st[2], st[3], st[4], st[5]))
        log("")
        log("saturation over all slots and levels")
        log("%-14s %10s %10s %10s %10s %10s"
            % ("case", "y' levels", "e", "eps", "diff", "dist"))
        for (name, snr, b_ml, b_fx, ratio, leaves, span, st, inv, clipped,
             ok, gap, pst) in rows:
            log("%-14s %10d %10d %10d %10d %10d"
                % (name, st[6], st[7], st[8], st[9], st[10]))
            if inv or clipped:
                log("  %d invariant errors, %d input samples clipped"
                    % (inv, clipped))
    if recon:
        log("")
        log("reconstruction error over %d channels per case, condition number "
            "up to %.0f, target %.1f dB" % (args.channels, COND_MAX, RECON_DB))
        log("%-6s %9s %10s %9s %9s %12s %s"
            % ("case", "worst dB", "condition", "99.9 pct", "mean dB",
               "CORDIC peak", "result"))
        for n, m, errs, worst_cond, peak, inv, ok in recon:
            log("%-6s %9.1f %10.0f %9.1f %9.1f %12d %s"
                % ("%dx%d" % (n, m), errs.max(), worst_cond,
                   np.percentile(errs, 99.9), errs.mean(), peak,
                   "pass" if ok else "FAIL"))
            if inv:
                log("  %d invariant errors" % inv)

    if args.survey:
        log("")
        log("y' saturation at 256-QAM, %d vectors each at 30 dB" % args.survey)
        log("%-12s %10s %10s" % ("case", "saturated", "model BER"))
        for name, hit, count, ber in yp_survey(args.survey, args.seed + 200):
            log("%-12s %9.2f%% %10.5f" % (name, 100.0 * hit / count, ber))

    if failed:
        log("ACCURACY FAILED")
        sys.exit(1)
    log("ACCURACY PASSED")


if __name__ == "__main__":
    main()
