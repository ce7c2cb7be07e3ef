# =============================================================================
# ms_model.py : ctypes wrapper of the C reference model
# =============================================================================
import ctypes
import os
import subprocess

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
SOURCES = [os.path.join(ROOT, "dv", "model", name)
           for name in ("ms_model.c", "ms_model_job.c", "ms_model_permute.c",
                        "ms_model.h", "ms_model_int.h")]
LIBRARY = os.environ.get(
    "MS_MODEL_LIB", os.path.join(ROOT, "build", "model", "libms_model.so"))

PAM = {0: 2, 1: 4, 2: 8, 3: 16}
BITS = {0: 2, 1: 4, 2: 6, 3: 8}
SCALE = {0: 46341, 1: 20724, 2: 10112, 3: 5026}


# -----------------------------------------------------------------------------
# Build and load
# -----------------------------------------------------------------------------
def build():
    stale = not os.path.exists(LIBRARY) or any(
        os.path.getmtime(s) > os.path.getmtime(LIBRARY) for s in SOURCES)
    if stale:
        os.makedirs(os.path.dirname(LIBRARY), exist_ok=True)
        cmd = ["gcc", "-std=c99", "-O2", "-fPIC", "-shared", "-Wall",
               "-o", LIBRARY] + [s for s in SOURCES if s.endswith(".c")]
        subprocess.run(cmd, check=True)
    return LIBRARY


_lib = ctypes.CDLL(build())

_int_p = ctypes.POINTER(ctypes.c_int)
_uint_p = ctypes.POINTER(ctypes.c_uint)
_u64_p = ctypes.POINTER(ctypes.c_uint64)

_SIGNATURES = {
    "ms_model_qr": (ctypes.c_int, [ctypes.c_int] * 3 + [_int_p, ctypes.c_uint,
                                                         _uint_p, _int_p]),
    "ms_model_qr_full": (None, [ctypes.c_int] * 3 + [_int_p, ctypes.c_uint,
                                                      _uint_p, _int_p, _int_p]),
    "ms_model_recip": (ctypes.c_int, [ctypes.c_int, _int_p]),
    "ms_model_slice": (ctypes.c_int, [ctypes.c_int] * 3),
    "ms_model_eps": (ctypes.c_int, [ctypes.c_int] * 3),
    "ms_model_rot": (None, [ctypes.c_int] * 2 + [_uint_p, _int_p, _int_p,
                                                  _int_p]),
    "ms_model_level": (None, [ctypes.c_int] * 6 + [ctypes.c_uint, _int_p,
                                                    _uint_p]),
    "ms_model_search": (ctypes.c_int, [ctypes.c_int] * 2 + [
        _int_p, _uint_p, _int_p, _int_p, _uint_p, _int_p]),
    "ms_model_llr": (None, [ctypes.c_int] * 3 + [
        _uint_p, _int_p, _uint_p, _int_p, _int_p, _int_p, _int_p, _int_p]),
    "ms_model_leaves": (ctypes.c_int, [ctypes.c_int] * 2 + [_int_p]),
    "ms_model_detect": (ctypes.c_int, [ctypes.c_int] * 3 + [
        _int_p, ctypes.c_int, _int_p, ctypes.c_uint, _int_p, _int_p, _int_p]),
    "ms_model_qr_root": (ctypes.c_int, [ctypes.c_int] * 3 + [
        _int_p, ctypes.c_uint, ctypes.c_int, _uint_p, _int_p]),
    "ms_model_qr_root_full": (ctypes.c_int, [ctypes.c_int] * 3 + [
        _int_p, ctypes.c_uint, ctypes.c_int, _uint_p, _int_p, _int_p]),
    "ms_model_search_root": (ctypes.c_int, [ctypes.c_int] * 2 + [
        _int_p, _uint_p, _int_p, _int_p, _uint_p, _int_p]),
    "ms_model_llr_permute": (None, [ctypes.c_int] * 3 + [
        _uint_p, _int_p, _uint_p, _int_p, _int_p, _int_p, _int_p, _int_p]),
    "ms_model_detect_permute": (ctypes.c_int, [ctypes.c_int] * 3 + [
        _int_p, ctypes.c_int, _int_p, ctypes.c_uint, _int_p, _int_p, _int_p]),
    "ms_model_leaves_permute": (ctypes.c_int, [ctypes.c_int] * 2 + [_int_p]),
    "ms_model_qr_wide": (ctypes.c_int, [ctypes.c_int] * 3 + [
        _int_p, ctypes.c_uint, ctypes.c_int, _uint_p, _int_p, _int_p]),
    "ms_model_rot_wide": (None, [ctypes.c_int] * 2 + [_uint_p, _int_p, _int_p,
                                                       _int_p]),
    "ms_model_leaves_wide": (ctypes.c_int, [ctypes.c_int] * 2 + [_int_p]),
    "ms_model_search_wide": (ctypes.c_int, [ctypes.c_int] * 2 + [
        _int_p, _uint_p, _int_p, _int_p, _uint_p, _int_p]),
    "ms_model_llr_wide": (None, [ctypes.c_int] * 3 + [
        _uint_p, _int_p, _uint_p, _int_p, _int_p, _int_p, _int_p, _int_p]),
    "ms_model_pack_wide": (None, [ctypes.c_int] * 2 + [_uint_p, _int_p,
                                                        _int_p]),
    "ms_model_detect_wide": (ctypes.c_int, [ctypes.c_int] * 3 + [
        _int_p, ctypes.c_int, _int_p, ctypes.c_uint, _int_p, _int_p, _int_p]),
    "ms_model_widen_rrec": (None, [_uint_p, _uint_p]),
    "ms_model_qr_record": (ctypes.c_int, [ctypes.c_int] * 3 + [
        _int_p, ctypes.c_uint, ctypes.c_int, _uint_p, _int_p, _int_p]),
    "ms_model_pack_record": (None, [ctypes.c_int, _uint_p, _uint_p]),
    "ms_model_unpack_record": (None, [ctypes.c_int, _uint_p, _uint_p]),
    "ms_model_set_truth_wide": (None, [_int_p]),
    "ms_model_qr_peak": (ctypes.c_uint, []),
    "ms_model_qr_peak_reset": (None, []),
    "ms_model_permute_stats": (None, [_uint_p]),
    "ms_model_permute_reset": (None, []),
    "ms_model_invariant_errors": (ctypes.c_int, []),
    "ms_model_invariant_reset": (None, []),
    "ms_model_set_truth": (None, [_int_p]),
    "ms_model_clear_truth": (None, []),
    "ms_model_truth_stats": (None, [_uint_p]),
    "ms_model_truth_reset": (None, []),
    "ms_model_sat_stats": (None, [_uint_p]),
    "ms_model_sat_reset": (None, []),
    "ms_model_mem_reset": (None, []),
    "ms_model_mem_write": (None, [ctypes.c_uint64, ctypes.c_int]),
    "ms_model_mem_read": (ctypes.c_int, [ctypes.c_uint64]),
    "ms_model_set_build": (None, [ctypes.c_int]),
    "ms_model_set_job_limits": (ctypes.c_int, [ctypes.c_int] * 2),
    "ms_model_read_error": (None, [ctypes.c_uint64, ctypes.c_int]),
    "ms_model_run_job": (ctypes.c_int, [ctypes.c_int] * 3 + [
        ctypes.c_uint64, ctypes.c_uint64]),
    "ms_model_job_record": (None, [_uint_p]),
    "ms_model_job_wrote": (ctypes.c_int, [ctypes.c_uint64]),
    "ms_model_job_fail_tile": (ctypes.c_int, []),
    "ms_model_job_err_count": (ctypes.c_int, []),
    "ms_model_job_err_burst": (None, [ctypes.c_int, _u64_p, _int_p]),
    "ms_model_apri_reset": (None, []),
    "ms_model_apri_push": (None, [ctypes.c_uint, ctypes.c_uint, ctypes.c_int]),
    "ms_model_apri_left": (ctypes.c_int, []),
    "ms_model_apri_tell": (ctypes.c_int, []),
    "ms_model_apri_seek": (None, [ctypes.c_int]),
    "ms_model_extr_reset": (None, []),
    "ms_model_extr_count": (ctypes.c_int, []),
    "ms_model_extr_pop": (ctypes.c_int, [_uint_p]),
}

for _name, (_res, _args) in _SIGNATURES.items():
    _fn = getattr(_lib, _name)
    _fn.restype = _res
    _fn.argtypes = _args

lib = _lib


def _ints(values, size):
    arr = (ctypes.c_int * size)()
    for i, v in enumerate(np.asarray(values, dtype=np.int64).ravel()[:size]):
        arr[i] = int(v)
    return arr


def _uints(values, size):
    arr = (ctypes.c_uint * size)()
    for i, v in enumerate(np.asarray(values, dtype=np.int64).ravel()[:size]):
        arr[i] = int(v) & 0xFFFFFFFF
    return arr


# -----------------------------------------------------------------------------
# Stage functions
# -----------------------------------------------------------------------------
def qr(n, m, mod, h, noise, full=False, root=None):
    """h: complex integer M by N array. Returns (s, rrec, qh, q2h).

    root names the layer kept for the last step (layer-permutation mode).
    """
    h = np.asarray(h)
    flat = np.zeros(64, dtype=np.int64)
    for i in range(m):
        for j in range(n):
            flat[2 * (i * n + j)] = int(h[i, j].real)
            flat[2 * (i * n + j) + 1] = int(h[i, j].imag)
    hc = _ints(flat, 64)
    rrec = (ctypes.c_uint * 16)()
    qh = (ctypes.c_int * 64)()
    q2h = (ctypes.c_int * 32)()
    if root is not None:
        s = _lib.ms_model_qr_root_full(n, m, mod, hc, noise & 0xFFFFFFFF,
                                       root, rrec, qh, q2h)
    elif full:
        _lib.ms_model_qr_full(n, m, mod, hc, noise & 0xFFFFFFFF, rrec, qh, q2h)
        s = unpack_rrec(list(rrec))["exp"]
    else:
        s = _lib.ms_model_qr(n, m, mod, hc, noise & 0xFFFFFFFF, rrec, qh)
    qh_np = np.array(qh[:], dtype=np.int64).reshape(4, 8, 2)
    q2h_np = np.array(q2h[:], dtype=np.int64).reshape(4, 4, 2)
    return (s, list(rrec), qh_np[..., 0] + 1j * qh_np[..., 1],
            q2h_np[..., 0] + 1j * q2h_np[..., 1])


def recip(r):
    lz = ctypes.c_int()
    value = _lib.ms_model_recip(int(r), ctypes.byref(lz))
    return value, lz.value


def slice_point(pam, eps, rank):
    return _lib.ms_model_slice(pam, int(eps), rank)


def eps(e, recip_value, lz):
    return _lib.ms_model_eps(int(e), int(recip_value), int(lz))


def level(pam, r, recip_value, lz, e, rank, dist_in):
    x = ctypes.c_int()
    d = ctypes.c_uint()
    _lib.ms_model_level(pam, int(r), int(recip_value), int(lz), int(e), rank,
                        int(dist_in), ctypes.byref(x), ctypes.byref(d))
    return x.value, d.value


def rot(n, m, rrec, qh, y):
    """qh: complex 4 by 8 array, y: complex vector of M entries."""
    qh = np.asarray(qh)
    qf = np.zeros(64, dtype=np.int64)
    for k in range(4):
        for i in range(8):
            qf[2 * (8 * k + i)] = int(qh[k, i].real)
            qf[2 * (8 * k + i) + 1] = int(qh[k, i].imag)
    yf = np.zeros(16, dtype=np.int64)
    for i in range(m):
        yf[2 * i] = int(y[i].real)
        yf[2 * i + 1] = int(y[i].imag)
    yp = (ctypes.c_int * 8)()
    _lib.ms_model_rot(n, m, _uints(rrec, 16), _ints(qf, 64), _ints(yf, 16), yp)
    return list(yp)


def search(n, mod, span, rrec, yp):
    x = (ctypes.c_int * 512)()
    dist = (ctypes.c_uint * 64)()
    ok = (ctypes.c_int * 64)()
    leaves = _lib.ms_model_search(n, mod, _ints(span, 8), _uints(rrec, 16),
                                  _ints(yp, 8), x, dist, ok)
    return (leaves, np.array(x[:], dtype=np.int64).reshape(64, 8),
            np.array(dist[:], dtype=np.int64), np.array(ok[:], dtype=bool))


def llr(n, mod, clip, rrec, x, dist, ok, la=None):
    out = (ctypes.c_int * 32)()
    clipf = (ctypes.c_int * 32)()
    missf = (ctypes.c_int * 32)()
    la_c = _ints(np.zeros(32) if la is None else la, 32)
    _lib.ms_model_llr(n, mod, clip, _uints(rrec, 16), _ints(x, 512),
                      _uints(dist, 64), _ints(np.asarray(ok, dtype=int), 64),
                      la_c, out, clipf, missf)
    return (np.array(out[:], dtype=np.int64), np.array(clipf[:], dtype=bool),
            np.array(missf[:], dtype=bool))


def detect(n, m, mod, span, clip, h, noise, y, la=None):
    """One vector; h and y as int32 arrays in the flat layouts of ms_model.h.

    Returns the LLRs in codeword layer order as an int array of 32.
    """
    h = np.pad(np.asarray(h, dtype=np.int32).ravel(), (0, 64))[:64].copy()
    y = np.pad(np.asarray(y, dtype=np.int32).ravel(), (0, 16))[:16].copy()
    la = np.zeros(32, np.int32) if la is None else np.ascontiguousarray(
        la, dtype=np.int32)
    out = np.zeros(32, dtype=np.int32)
    ptr = lambda a: a.ctypes.data_as(_int_p)
    _lib.ms_model_detect(n, m, mod, ptr(np.ascontiguousarray(span, np.int32)),
                         clip, ptr(h), noise & 0xFFFFFFFF, ptr(y), ptr(la),
                         ptr(out))
    return out


def leaves(n, mod, span):
    return _lib.ms_model_leaves(n, mod, _ints(span, 8))


# -----------------------------------------------------------------------------
# Stage functions up to 8 layers and 16 ports
# -----------------------------------------------------------------------------
MAX_LAYERS = 8
MAX_PORTS = 16
MAX_LEVELS = 16


def _buf(values, size, dtype=np.int32):
    out = np.zeros(size, dtype=np.int64)
    if values is not None:
        flat = np.asarray(values, dtype=np.int64).ravel()[:size]
        out[:len(flat)] = flat
    if dtype == np.uint32:
        return (out & 0xFFFFFFFF).astype(np.uint32)
    return out.astype(np.int32)


def _ip(a):
    return a.ctypes.data_as(_int_p)


def _up(a):
    return a.ctypes.data_as(_uint_p)


def flat_h(h):
    """Complex M by N channel into the flat layout h[2 (m N + n)]."""
    h = np.asarray(h)
    out = np.zeros(2 * h.size, dtype=np.int64)
    out[0::2] = np.real(h).ravel()
    out[1::2] = np.imag(h).ravel()
    return out


def flat_y(y):
    y = np.asarray(y).ravel()
    out = np.zeros(2 * y.size, dtype=np.int64)
    out[0::2] = np.real(y)
    out[1::2] = np.imag(y)
    return out


def qr_wide(n, m, mod, h, noise, root=-1):
    """h: complex integer M by N array. Returns (s, wrec, qh, q2h), qh as
    a complex 8 by 16 array and q2h as 8 by 8."""
    hc = _buf(flat_h(h), 2 * MAX_LAYERS * MAX_PORTS)
    wrec = np.zeros(96, dtype=np.uint32)
    qh = np.zeros(2 * MAX_LAYERS * MAX_PORTS, dtype=np.int32)
    q2h = np.zeros(2 * MAX_LAYERS * MAX_LAYERS, dtype=np.int32)
    s = _lib.ms_model_qr_wide(n, m, mod, _ip(hc), noise & 0xFFFFFFFF, root,
                              _up(wrec), _ip(qh), _ip(q2h))
    qh = qh.astype(np.int64).reshape(MAX_LAYERS, MAX_PORTS, 2)
    q2h = q2h.astype(np.int64).reshape(MAX_LAYERS, MAX_LAYERS, 2)
    return (s, [int(v) for v in wrec], qh[..., 0] + 1j * qh[..., 1],
            q2h[..., 0] + 1j * q2h[..., 1])


def unpack_wrec(wrec):
    w = [int(v) & 0xFFFFFFFF for v in wrec]
    r = np.zeros((MAX_LAYERS, MAX_LAYERS), dtype=complex)
    i = 0
    for k in range(MAX_LAYERS):
        r[k, k] = _signed(w[k], 32)
        for j in range(k + 1, MAX_LAYERS):
            r[k, j] = (_signed(w[36 + 2 * i], 32)
                       + 1j * _signed(w[37 + 2 * i], 32))
            i += 1
    return {
        "r": r,
        "recip": w[8:16],
        "lz": w[16:24],
        "perm": w[24:32],
        "exp": w[32],
        "sig2": w[33],
        "noise": w[34],
    }


def widen_rrec(rrec):
    wrec = np.zeros(96, dtype=np.uint32)
    _lib.ms_model_widen_rrec(_up(_buf(rrec, 16, np.uint32)), _up(wrec))
    return [int(v) for v in wrec]


def qr_record(n, m, mod, h, noise, root=-1):
    """h: complex integer M by N array. Returns (s, rrec, qh, q2h) with the
    R record in the memory format of N as 64 words."""
    hc = _buf(flat_h(h), 2 * MAX_LAYERS * MAX_PORTS)
    rrec = np.zeros(64, dtype=np.uint32)
    qh = np.zeros(2 * MAX_LAYERS * MAX_PORTS, dtype=np.int32)
    q2h = np.zeros(2 * MAX_LAYERS * MAX_LAYERS, dtype=np.int32)
    s = _lib.ms_model_qr_record(n, m, mod, _ip(hc), noise & 0xFFFFFFFF, root,
                                _up(rrec), _ip(qh), _ip(q2h))
    qh = qh.astype(np.int64).reshape(MAX_LAYERS, MAX_PORTS, 2)
    q2h = q2h.astype(np.int64).reshape(MAX_LAYERS, MAX_LAYERS, 2)
    return (s, [int(v) for v in rrec], qh[..., 0] + 1j * qh[..., 1],
            q2h[..., 0] + 1j * q2h[..., 1])


def pack_record(n, wrec):
    rrec = np.zeros(64, dtype=np.uint32)
    _lib.ms_model_pack_record(n, _up(_buf(wrec, 96, np.uint32)), _up(rrec))
    return [int(v) for v in rrec]


def unpack_record(n, rrec):
    wrec = np.zeros(96, dtype=np.uint32)
    _lib.ms_model_unpack_record(n, _up(_buf(rrec, 64, np.uint32)), _up(wrec))
    return [int(v) for v in wrec]


def rot_wide(n, m, wrec, qh, y):
    """qh: complex 8 by 16 array, y: complex vector of M entries."""
    qh = np.asarray(qh)
    qf = np.zeros((MAX_LAYERS, MAX_PORTS, 2), dtype=np.int64)
    qf[..., 0] = np.real(qh)
    qf[..., 1] = np.imag(qh)
    yp = np.zeros(MAX_LEVELS, dtype=np.int32)
    _lib.ms_model_rot_wide(n, m, _up(_buf(wrec, 96, np.uint32)),
                           _ip(_buf(qf, 256)), _ip(_buf(flat_y(y[:m]), 32)),
                           _ip(yp))
    return [int(v) for v in yp]


def leaves_wide(n, mod, span):
    return _lib.ms_model_leaves_wide(n, mod, _ip(_buf(span, 16)))


def search_wide(n, mod, span, wrec, yp):
    x = np.zeros(MAX_LEVELS * 64, dtype=np.int32)
    dist = np.zeros(64, dtype=np.uint32)
    ok = np.zeros(64, dtype=np.int32)
    leaves = _lib.ms_model_search_wide(
        n, mod, _ip(_buf(span, 16)), _up(_buf(wrec, 96, np.uint32)),
        _ip(_buf(yp, 16)), _ip(x), _up(dist), _ip(ok))
    return (leaves, x.astype(np.int64).reshape(64, MAX_LEVELS),
            dist.astype(np.int64), ok.astype(bool))


def llr_wide(n, mod, clip, wrec, x, dist, ok, la=None):
    out = np.zeros(64, dtype=np.int32)
    clipf = np.zeros(64, dtype=np.int32)
    missf = np.zeros(64, dtype=np.int32)
    _lib.ms_model_llr_wide(
        n, mod, clip, _up(_buf(wrec, 96, np.uint32)), _ip(_buf(x, 1024)),
        _up(_buf(dist, 64, np.uint32)), _ip(_buf(np.asarray(ok, int), 64)),
        _ip(_buf(la, 64)), _ip(out), _ip(clipf), _ip(missf))
    return (out.astype(np.int64), clipf.astype(bool), missf.astype(bool))


def pack_wide(n, mod, wrec, llr_values):
    out = np.zeros(64, dtype=np.int32)
    _lib.ms_model_pack_wide(n, mod, _up(_buf(wrec, 96, np.uint32)),
                            _ip(_buf(llr_values, 64)), _ip(out))
    return out.astype(np.int64)


def detect_wide(n, m, mod, span, clip, h, noise, y, la=None):
    """One vector; h and y in the flat layouts. LLRs by codeword layer."""
    out = np.zeros(64, dtype=np.int32)
    _lib.ms_model_detect_wide(n, m, mod, _ip(_buf(span, 16)), clip,
                              _ip(_buf(h, 256)), noise & 0xFFFFFFFF,
                              _ip(_buf(y, 32)), _ip(_buf(la, 64)), _ip(out))
    return out.astype(np.int64)


def set_truth_wide(truth):
    _lib.ms_model_set_truth_wide(_ip(_buf(truth, 16)))


def qr_peak():
    return _lib.ms_model_qr_peak()


def qr_peak_reset():
    _lib.ms_model_qr_peak_reset()


# -----------------------------------------------------------------------------
# Layer-permutation mode
# -----------------------------------------------------------------------------
def search_root(n, mod, span, rrec, yp):
    x = (ctypes.c_int * 512)()
    dist = (ctypes.c_uint * 64)()
    ok = (ctypes.c_int * 64)()
    count = _lib.ms_model_search_root(n, mod, _ints(span, 8), _uints(rrec, 16),
                                      _ints(yp, 8), x, dist, ok)
    return (count, np.array(x[:], dtype=np.int64).reshape(64, 8),
            np.array(dist[:], dtype=np.int64), np.array(ok[:], dtype=bool))


def llr_permute(n, mod, clip, rrecs, xs, dists, oks, la=None):
    """Merged LLRs of the n passes, given as lists; layer order out."""
    rr = np.zeros(64, dtype=np.int64)
    xa = np.zeros(2048, dtype=np.int64)
    da = np.zeros(256, dtype=np.int64)
    oa = np.zeros(256, dtype=np.int64)
    for p in range(n):
        rr[16 * p:16 * p + 16] = rrecs[p]
        xa[512 * p:512 * p + 512] = np.asarray(xs[p]).ravel()
        da[64 * p:64 * p + 64] = dists[p]
        oa[64 * p:64 * p + 64] = np.asarray(oks[p], dtype=int)
    out = (ctypes.c_int * 32)()
    clipf = (ctypes.c_int * 32)()
    missf = (ctypes.c_int * 32)()
    la_c = _ints(np.zeros(32) if la is None else la, 32)
    _lib.ms_model_llr_permute(n, mod, clip, _uints(rr, 64), _ints(xa, 2048),
                              _uints(da, 256), _ints(oa, 256), la_c, out,
                              clipf, missf)
    return (np.array(out[:], dtype=np.int64), np.array(clipf[:], dtype=bool),
            np.array(missf[:], dtype=bool))


def detect_permute(n, m, mod, span, clip, h, noise, y, la=None):
    """One PERMUTE vector, flat layouts as detect; LLRs in layer order."""
    h = np.pad(np.asarray(h, dtype=np.int32).ravel(), (0, 64))[:64].copy()
    y = np.pad(np.asarray(y, dtype=np.int32).ravel(), (0, 16))[:16].copy()
    la = np.zeros(32, np.int32) if la is None else np.ascontiguousarray(
        la, dtype=np.int32)
    out = np.zeros(32, dtype=np.int32)
    ptr = lambda a: a.ctypes.data_as(_int_p)
    _lib.ms_model_detect_permute(
        n, m, mod, ptr(np.ascontiguousarray(span, np.int32)), clip, ptr(h),
        noise & 0xFFFFFFFF, ptr(y), ptr(la), ptr(out))
    return out


def leaves_permute(n, mod, span):
    return _lib.ms_model_leaves_permute(n, mod, _ints(span, 8))


def permute_stats():
    st = (ctypes.c_uint * 2)()
    _lib.ms_model_permute_stats(st)
    return list(st)


def permute_reset():
    _lib.ms_model_permute_reset()


def set_truth(truth):
    _lib.ms_model_set_truth(_ints(truth, 8))


def clear_truth():
    _lib.ms_model_clear_truth()


def truth_stats():
    st = (ctypes.c_uint * 6)()
    _lib.ms_model_truth_stats(st)
    return list(st)


def truth_reset():
    _lib.ms_model_truth_reset()


def sat_stats():
    st = (ctypes.c_uint * 5)()
    _lib.ms_model_sat_stats(st)
    return list(st)


def sat_reset():
    _lib.ms_model_sat_reset()


def invariant_errors():
    return _lib.ms_model_invariant_errors()


# -----------------------------------------------------------------------------
# R record fields
# -----------------------------------------------------------------------------
def _field(rrec, lsb, width):
    value = 0
    for i, w in enumerate(rrec):
        value |= (int(w) & 0xFFFFFFFF) << (32 * i)
    return (value >> lsb) & ((1 << width) - 1)


def _signed(v, width):
    return v - (1 << width) if v >> (width - 1) else v


def unpack_rrec(rrec):
    pairs = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
    r = np.zeros((4, 4), dtype=complex)
    for k in range(4):
        r[k, k] = _field(rrec, 16 * k, 16)
    for i, (k, j) in enumerate(pairs):
        r[k, j] = (_signed(_field(rrec, 64 + 32 * i, 16), 16)
                   + 1j * _signed(_field(rrec, 64 + 32 * i + 16, 16), 16))
    return {
        "r": r,
        "recip": [_field(rrec, 256 + 16 * k, 16) for k in range(4)],
        "lz": [_field(rrec, 320 + 4 * k, 4) for k in range(4)],
        "perm": [_field(rrec, 336 + 2 * k, 2) for k in range(4)],
        "exp": _field(rrec, 344, 5),
        "sig2": _field(rrec, 352, 20),
        "noise": _field(rrec, 384, 32),
    }


# -----------------------------------------------------------------------------
# Memory and jobs
# -----------------------------------------------------------------------------
def mem_reset():
    _lib.ms_model_mem_reset()


def mem_write_bytes(addr, data):
    for i, b in enumerate(bytes(data)):
        _lib.ms_model_mem_write(addr + i, b)


def mem_read_bytes(addr, length):
    return bytes(_lib.ms_model_mem_read(addr + i) for i in range(length))


def set_build(iterative):
    _lib.ms_model_set_build(1 if iterative else 0)


def set_job_limits(layers, ports):
    return bool(_lib.ms_model_set_job_limits(layers, ports))


def read_error(addr, resp):
    _lib.ms_model_read_error(addr, resp)


def run_job(ring, slot, index, desc_addr, cmpl_addr):
    return _lib.ms_model_run_job(ring, slot, index, desc_addr, cmpl_addr)


def job_record():
    rec = (ctypes.c_uint * 8)()
    _lib.ms_model_job_record(rec)
    return list(rec)


def job_wrote(addr):
    return bool(_lib.ms_model_job_wrote(addr))


def job_fail_tile():
    return _lib.ms_model_job_fail_tile()


def job_err_bursts():
    out = []
    for i in range(_lib.ms_model_job_err_count()):
        a = ctypes.c_uint64()
        r = ctypes.c_int()
        _lib.ms_model_job_err_burst(i, ctypes.byref(a), ctypes.byref(r))
        out.append((a.value, r.value))
    return out


def apri_reset():
    _lib.ms_model_apri_reset()


def apri_push(lo, hi, last):
    _lib.ms_model_apri_push(lo & 0xFFFFFFFF, hi & 0xFFFFFFFF, 1 if last else 0)


def apri_left():
    return _lib.ms_model_apri_left()


def apri_tell():
    return _lib.ms_model_apri_tell()


def apri_seek(position):
    _lib.ms_model_apri_seek(position)


def extr_reset():
    _lib.ms_model_extr_reset()


def extr_pop_all():
    beats = []
    beat = (ctypes.c_uint * 3)()
    while _lib.ms_model_extr_pop(beat):
        beats.append((beat[0], beat[1], beat[2]))
    return beats
