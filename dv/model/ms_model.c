/* ==========================================================================
 * ms_model.c : stage functions and per-vector invariants
 * ========================================================================== */
#include <stdarg.h>
#include <stdio.h>
#include <string.h>

#include "ms_model.h"
#include "ms_model_int.h"

/* ==========================================================================
 * Invariant bookkeeping
 * ========================================================================== */
#define MS_INV_PRINT_LIMIT 20

static int inv_errors;

void ms_model_invariant_fail(const char *fmt, ...)
{
    va_list ap;

    inv_errors++;
    if (inv_errors > MS_INV_PRINT_LIMIT)
        return;
    fprintf(stderr, "ms_model: invariant: ");
    va_start(ap, fmt);
    vfprintf(stderr, fmt, ap);
    va_end(ap);
    fprintf(stderr, "\n");
    if (inv_errors == MS_INV_PRINT_LIMIT)
        fprintf(stderr, "ms_model: invariant: further reports suppressed\n");
}

int ms_model_invariant_errors(void)
{
    return inv_errors;
}

void ms_model_invariant_reset(void)
{
    inv_errors = 0;
}

/* ==========================================================================
 * Saturation counters
 * ========================================================================== */
static unsigned int sat_count[5];

void ms_model_sat_stats(unsigned int *st)
{
    int i;
    for (i = 0; i < 5; i++)
        st[i] = sat_count[i];
}

void ms_model_sat_reset(void)
{
    memset(sat_count, 0, sizeof(sat_count));
}

/* ==========================================================================
 * Constants
 * ========================================================================== */
static const int64_t lattice_scale[4] = {46341, 20724, 10112, 5026};
static const int64_t inv_a2[4] = {2, 10, 42, 170};

static int msb64(uint64_t v)
{
    int i = -1;
    while (v) {
        v >>= 1;
        i++;
    }
    return i;
}

/* ==========================================================================
 * CORDIC operation
 * ========================================================================== */
#define MS_MAX_PAIRS 64

static int cordic_overflow;
static int64_t cordic_peak;

static void check_qr_word(int64_t v)
{
    int64_t a = v < 0 ? -v : v;

    if (a > cordic_peak)
        cordic_peak = a;
    if (!ms_fits(v, MS_QR_W))
        cordic_overflow++;
}

unsigned int ms_model_qr_peak(void)
{
    return (unsigned int)cordic_peak;
}

void ms_model_qr_peak_reset(void)
{
    cordic_peak = 0;
}

/* pair[0] is the vectoring pair; every pair is (x, y) */
static void cordic(int64_t *pair[][2], int pairs)
{
    int i;
    int p;

    if (*pair[0][0] < 0) {
        for (p = 0; p < pairs; p++) {
            *pair[p][0] = -*pair[p][0];
            *pair[p][1] = -*pair[p][1];
        }
    }

    for (i = 0; i < MS_CORDIC_ITER; i++) {
        int d = (*pair[0][1] >= 0) ? 1 : -1;
        for (p = 0; p < pairs; p++) {
            int64_t x = *pair[p][0];
            int64_t y = *pair[p][1];
            *pair[p][0] = x + d * ms_asr(y, i);
            *pair[p][1] = y - d * ms_asr(x, i);
            check_qr_word(*pair[p][0]);
            check_qr_word(*pair[p][1]);
        }
    }

    for (p = 0; p < pairs; p++) {
        *pair[p][0] = ms_asr(*pair[p][0] * MS_CORDIC_KINV + 32768, 16);
        *pair[p][1] = ms_asr(*pair[p][1] * MS_CORDIC_KINV + 32768, 16);
    }
    *pair[0][1] = 0;
}

/* ==========================================================================
 * Sorted QR
 * ========================================================================== */
#define QR_QCOLS (MS_MAX_PORTS + MS_MAX_LAYERS)

typedef struct {
    int64_t h[MS_MAX_LAYERS][2];
    int64_t q[QR_QCOLS][2];
} qr_row_t;

static int rnd16(int64_t v)
{
    return (int)ms_sat(ms_rnd(v, MS_QR_FRAC), 16);
}

int ms_qr_core(int n, int m, int mod, const int *h, unsigned int noise,
               int root, ms_rrec_t *rr, int *qh, int *q2h)
{
    int64_t a = lattice_scale[mod & 3];
    int64_t sigma = noise & MS_NW_SIGMA_MASK;
    int64_t p[MS_MAX_PORTS][MS_MAX_LAYERS][2];
    int64_t hn[MS_MAX_PORTS][MS_MAX_LAYERS][2];
    int64_t sn;
    int64_t mx;
    uint64_t nu[MS_MAX_LAYERS];
    int s;
    qr_row_t rows[MS_MAX_PORTS + MS_MAX_LAYERS];
    qr_row_t out[MS_MAX_LAYERS];
    int list[MS_MAX_PORTS + 1];
    int listn;
    int done[MS_MAX_LAYERS];
    int perm[MS_MAX_LAYERS];
    int qcols = m + n;
    int i, j, k, c, t;

    if (n < 1 || n > MS_MAX_LAYERS || m < 1 || m > MS_MAX_PORTS) {
        ms_model_invariant_fail("qr: bad shape n=%d m=%d", n, m);
        return -1;
    }
    if (root < -1 || root >= n) {
        ms_model_invariant_fail("qr: root layer %d with n=%d", root, n);
        return -1;
    }

    /* Input scaling and block exponent */
    mx = (sigma * a) >> 4;
    for (i = 0; i < m; i++)
        for (j = 0; j < n; j++)
            for (t = 0; t < 2; t++) {
                int64_t v = (int64_t)ms_sext((uint32_t)h[2 * (i * n + j) + t], 16);
                p[i][j][t] = v * a;
                if ((p[i][j][t] < 0 ? -p[i][j][t] : p[i][j][t]) > mx)
                    mx = p[i][j][t] < 0 ? -p[i][j][t] : p[i][j][t];
            }
    s = (mx == 0) ? 0 : msb64((uint64_t)mx) - 11;
    if (s < 0)
        s = 0;
    for (i = 0; i < m; i++)
        for (j = 0; j < n; j++)
            for (t = 0; t < 2; t++)
                hn[i][j][t] = ms_rnd(p[i][j][t], s);
    sn = ms_rnd(sigma * a, s + 4);

    /* Column norms */
    for (j = 0; j < n; j++) {
        nu[j] = (uint64_t)(sn * sn);
        for (i = 0; i < m; i++)
            nu[j] += (uint64_t)(hn[i][j][0] * hn[i][j][0] +
                                hn[i][j][1] * hn[i][j][1]);
        if (nu[j] > 0xFFFFFFFFull)
            ms_model_invariant_fail("qr: column norm %llu beyond 32 bits",
                                    (unsigned long long)nu[j]);
        nu[j] &= 0xFFFFFFFFull;
    }

    /* Working rows: H rows 0..m-1, sigma rows m..m+n-1 */
    memset(rows, 0, sizeof(rows));
    for (i = 0; i < m; i++) {
        for (j = 0; j < n; j++) {
            rows[i].h[j][0] = 16 * hn[i][j][0];
            rows[i].h[j][1] = 16 * hn[i][j][1];
        }
        rows[i].q[i][0] = MS_Q_ONE;
    }
    for (j = 0; j < n; j++) {
        rows[m + j].h[j][0] = 16 * sn;
        rows[m + j].q[m + j][0] = MS_Q_ONE;
    }

    for (i = 0; i < m; i++)
        list[i] = i;
    listn = m;
    memset(done, 0, sizeof(done));
    cordic_overflow = 0;

    for (k = 0; k < n; k++) {
        int64_t *pr[MS_MAX_PAIRS][2];
        int np;
        int cur[MS_MAX_PORTS + 1];
        int curn;
        int rem[MS_MAX_PORTS + 1];
        int remn = 0;

        /* Pivot, with the root layer kept for the last step */
        c = -1;
        for (j = 0; j < n; j++)
            if (!done[j] && (j != root || k == n - 1) &&
                (c < 0 || nu[j] < nu[c]))
                c = j;
        perm[k] = c;

        /* Active list */
        list[listn++] = m + c;

        /* Phase */
        for (i = 0; i < listn; i++) {
            qr_row_t *r = &rows[list[i]];
            np = 0;
            pr[np][0] = &r->h[c][0];
            pr[np][1] = &r->h[c][1];
            np++;
            for (j = 0; j < n; j++)
                if (!done[j] && j != c) {
                    pr[np][0] = &r->h[j][0];
                    pr[np][1] = &r->h[j][1];
                    np++;
                }
            for (t = 0; t < qcols; t++) {
                pr[np][0] = &r->q[t][0];
                pr[np][1] = &r->q[t][1];
                np++;
            }
            cordic(pr, np);
        }

        /* Tree */
        memcpy(cur, list, sizeof(int) * listn);
        curn = listn;
        while (curn > 1) {
            int next[MS_MAX_PORTS + 1];
            int nextn = 0;
            for (i = 0; i + 1 < curn; i += 2) {
                qr_row_t *ra = &rows[cur[i]];
                qr_row_t *rb = &rows[cur[i + 1]];
                np = 0;
                pr[np][0] = &ra->h[c][0];
                pr[np][1] = &rb->h[c][0];
                np++;
                for (j = 0; j < n; j++)
                    if (!done[j] && j != c) {
                        pr[np][0] = &ra->h[j][0];
                        pr[np][1] = &rb->h[j][0];
                        np++;
                        pr[np][0] = &ra->h[j][1];
                        pr[np][1] = &rb->h[j][1];
                        np++;
                    }
                for (t = 0; t < qcols; t++) {
                    pr[np][0] = &ra->q[t][0];
                    pr[np][1] = &rb->q[t][0];
                    np++;
                    pr[np][0] = &ra->q[t][1];
                    pr[np][1] = &rb->q[t][1];
                    np++;
                }
                cordic(pr, np);
                next[nextn++] = cur[i];
                rem[remn++] = cur[i + 1];
            }
            if (curn & 1)
                next[nextn++] = cur[curn - 1];
            memcpy(cur, next, sizeof(int) * nextn);
            curn = nextn;
        }

        /* Output and downdate */
        out[k] = rows[cur[0]];
        done[c] = 1;
        for (j = 0; j < n; j++)
            if (!done[j]) {
                int64_t re = rnd16(out[k].h[j][0]);
                int64_t im = rnd16(out[k].h[j][1]);
                int64_t d = (int64_t)nu[j] - re * re - im * im;
                nu[j] = d < 0 ? 0 : (uint64_t)d;
            }

        memcpy(list, rem, sizeof(int) * remn);
        listn = remn;
    }

    if (cordic_overflow)
        ms_model_invariant_fail("qr: %d CORDIC words beyond %d bits",
                                cordic_overflow, MS_QR_W);

    /* R record */
    if (rr) {
        memset(rr, 0, sizeof(*rr));
        for (k = 0; k < n; k++) {
            rr->diag[k] = rnd16(out[k].h[perm[k]][0]);
            rr->recip[k] = ms_model_recip(rr->diag[k], &rr->lz[k]);
            rr->perm[k] = perm[k];
            for (j = k + 1; j < n; j++) {
                rr->off_re[k][j] = rnd16(out[k].h[perm[j]][0]);
                rr->off_im[k][j] = rnd16(out[k].h[perm[j]][1]);
            }
        }
        rr->exp = s;
        rr->sig2 = (int)ms_rnd(sn * sn, 6);
        rr->noise = noise;
    }

    /* Q^H and its sigma-row block */
    if (qh) {
        memset(qh, 0, 2 * MS_MAX_LAYERS * MS_MAX_PORTS * sizeof(int));
        for (k = 0; k < n; k++)
            for (t = 0; t < m; t++) {
                qh[2 * (MS_MAX_PORTS * k + t)] = rnd16(out[k].q[t][0]);
                qh[2 * (MS_MAX_PORTS * k + t) + 1] = rnd16(out[k].q[t][1]);
            }
    }
    if (q2h) {
        memset(q2h, 0, 2 * MS_MAX_LAYERS * MS_MAX_LAYERS * sizeof(int));
        for (k = 0; k < n; k++)
            for (t = 0; t < n; t++) {
                q2h[2 * (MS_MAX_LAYERS * k + t)] = rnd16(out[k].q[m + t][0]);
                q2h[2 * (MS_MAX_LAYERS * k + t) + 1] =
                    rnd16(out[k].q[m + t][1]);
            }
    }

    return s;
}

/* ==========================================================================
 * Reciprocal
 * ========================================================================== */
int ms_model_recip(int r, int *lz)
{
    int64_t rf = r < MS_R_FLOOR ? MS_R_FLOOR : (r & 0xFFFF);
    int z = 0;
    int64_t d, ti, t1, u1, x1, t2, u2, x2;
    int idx;

    while (z < 16 && !((rf << z) & 0x8000))
        z++;
    d = rf << z;
    idx = (int)((d >> 9) & 63);
    ti = ((int64_t)1 << 24) / (32768 + 512 * idx + 256);
    if ((((int64_t)1 << 24) % (32768 + 512 * idx + 256)) * 2 >=
        (32768 + 512 * idx + 256))
        ti++;

    t1 = (d * ti) >> 8;
    u1 = ((int64_t)1 << 17) - t1;
    x1 = ms_asr(ti * u1, 9);
    t2 = ms_asr(d * x1, 15);
    u2 = ((int64_t)1 << 17) - t2;
    x2 = ms_asr(x1 * u2, 16);
    if (x2 > 65535)
        x2 = 65535;

    if (lz)
        *lz = z;
    return (int)x2;
}

/* ==========================================================================
 * Slicer and one level
 * ========================================================================== */
int ms_model_eps(int e, int recip, int lz)
{
    int64_t e20 = ms_sat(e, 20);
    return (int)ms_sat(ms_rnd(e20 * (int64_t)(recip & 0xFFFF), 21 - lz), 16);
}

int ms_model_slice(int pam, int eps, int rank)
{
    int top = pam - 1;
    int c0 = 2 * (int)ms_asr(eps, 11) + 1;
    int sd, ns, no, mn;

    if (rank < 0 || rank >= pam)
        return 0;
    if (c0 > top)
        c0 = top;
    if (c0 < -top)
        c0 = -top;
    sd = ((int64_t)eps >= 1024 * (int64_t)c0) ? 1 : -1;
    if (sd > 0) {
        ns = (top - c0) / 2;
        no = (c0 + top) / 2;
    } else {
        ns = (c0 + top) / 2;
        no = (top - c0) / 2;
    }
    mn = ns < no ? ns : no;

    if (rank == 0)
        return c0;
    if (rank <= 2 * mn) {
        if (rank & 1)
            return c0 + 2 * sd * ((rank + 1) / 2);
        return c0 - 2 * sd * (rank / 2);
    }
    if (ns > no)
        return c0 + 2 * sd * (rank - mn);
    return c0 - 2 * sd * (rank - mn);
}

void ms_model_level(int pam, int r, int recip, int lz, int e, int rank,
                    unsigned int dist_in, int *x, unsigned int *dist_out)
{
    int64_t e20 = ms_sat(e, 20);
    int64_t eps_raw = ms_rnd(e20 * (int64_t)(recip & 0xFFFF), 21 - lz);
    int eps = (int)ms_sat(eps_raw, 16);
    int xv = ms_model_slice(pam, eps, rank);
    int64_t raw = (int64_t)e - (int64_t)r * xv;
    int64_t diff = ms_sat(raw, 16);
    int64_t term = (diff * diff + 512) >> 10;
    int64_t sum;

    sat_count[1] += e20 != e;
    sat_count[2] += eps != eps_raw;
    sat_count[3] += diff != raw;
    if (term > MS_DIST_MAX)
        term = MS_DIST_MAX;
    sum = (int64_t)dist_in + term;
    if (sum > MS_DIST_MAX) {
        sum = MS_DIST_MAX;
        sat_count[4] += dist_in < MS_DIST_MAX;
    }

    if (x)
        *x = xv;
    if (dist_out)
        *dist_out = (unsigned int)sum;
}

/* ==========================================================================
 * R records
 * ========================================================================== */
static const int off_k[6] = {0, 0, 0, 1, 1, 2};
static const int off_j[6] = {1, 2, 3, 2, 3, 3};

void ms_model_unpack_rrec(const unsigned int *rrec, ms_rrec_t *r)
{
    int k;
    int i;

    memset(r, 0, sizeof(*r));
    for (k = 0; k < MS_RR_LAYERS; k++) {
        r->diag[k] = (int)ms_get(rrec, MS_RR_DIAG + 16 * k, 16);
        r->recip[k] = (int)ms_get(rrec, MS_RR_RECIP + 16 * k, 16);
        r->lz[k] = (int)ms_get(rrec, MS_RR_LZ + 4 * k, 4);
        r->perm[k] = (int)ms_get(rrec, MS_RR_PERM + 2 * k, 2);
    }
    for (i = 0; i < 6; i++) {
        r->off_re[off_k[i]][off_j[i]] =
            ms_sext(ms_get(rrec, MS_RR_OFF + 32 * i, 16), 16);
        r->off_im[off_k[i]][off_j[i]] =
            ms_sext(ms_get(rrec, MS_RR_OFF + 32 * i + 16, 16), 16);
    }
    r->exp = (int)ms_get(rrec, MS_RR_EXP, 5);
    r->sig2 = (int)ms_get(rrec, MS_RR_SIG2, 20);
    r->noise = ms_get(rrec, MS_RR_NOISE, 32);
}

void ms_model_pack_rrec(const ms_rrec_t *r, unsigned int *rrec)
{
    int k;
    int i;

    memset(rrec, 0, MS_RR_WORDS * sizeof(unsigned int));
    for (k = 0; k < MS_RR_LAYERS; k++) {
        ms_put(rrec, MS_RR_DIAG + 16 * k, 16, (uint32_t)r->diag[k]);
        ms_put(rrec, MS_RR_RECIP + 16 * k, 16, (uint32_t)r->recip[k]);
        ms_put(rrec, MS_RR_LZ + 4 * k, 4, (uint32_t)r->lz[k]);
        ms_put(rrec, MS_RR_PERM + 2 * k, 2, (uint32_t)r->perm[k]);
    }
    for (i = 0; i < 6; i++) {
        ms_put(rrec, MS_RR_OFF + 32 * i, 16,
               (uint32_t)r->off_re[off_k[i]][off_j[i]]);
        ms_put(rrec, MS_RR_OFF + 32 * i + 16, 16,
               (uint32_t)r->off_im[off_k[i]][off_j[i]]);
    }
    ms_put(rrec, MS_RR_EXP, 5, (uint32_t)r->exp);
    ms_put(rrec, MS_RR_SIG2, 20, (uint32_t)r->sig2);
    ms_put(rrec, MS_RR_NOISE, 32, r->noise);
}

void ms_model_unpack_wrec(const unsigned int *wrec, ms_rrec_t *r)
{
    int i = 0;
    int k, j;

    /* Each value is cut to its field width, as in the 512-bit record */
    memset(r, 0, sizeof(*r));
    for (k = 0; k < MS_MAX_LAYERS; k++) {
        r->diag[k] = (int)(wrec[MS_WR_DIAG + k] & 0xFFFF);
        r->recip[k] = (int)(wrec[MS_WR_RECIP + k] & 0xFFFF);
        r->lz[k] = (int)(wrec[MS_WR_LZ + k] & 15);
        r->perm[k] = (int)(wrec[MS_WR_PERM + k] & 7);
        for (j = k + 1; j < MS_MAX_LAYERS; j++, i++) {
            r->off_re[k][j] = ms_sext(wrec[MS_WR_OFF + 2 * i], 16);
            r->off_im[k][j] = ms_sext(wrec[MS_WR_OFF + 2 * i + 1], 16);
        }
    }
    r->exp = (int)(wrec[MS_WR_EXP] & 31);
    r->sig2 = (int)(wrec[MS_WR_SIG2] & 0xFFFFF);
    r->noise = wrec[MS_WR_NOISE];
}

void ms_model_pack_wrec(const ms_rrec_t *r, unsigned int *wrec)
{
    int i = 0;
    int k, j;

    memset(wrec, 0, MS_WR_WORDS * sizeof(unsigned int));
    for (k = 0; k < MS_MAX_LAYERS; k++) {
        wrec[MS_WR_DIAG + k] = (unsigned int)r->diag[k];
        wrec[MS_WR_RECIP + k] = (unsigned int)r->recip[k];
        wrec[MS_WR_LZ + k] = (unsigned int)r->lz[k];
        wrec[MS_WR_PERM + k] = (unsigned int)r->perm[k];
        for (j = k + 1; j < MS_MAX_LAYERS; j++, i++) {
            wrec[MS_WR_OFF + 2 * i] = (unsigned int)r->off_re[k][j];
            wrec[MS_WR_OFF + 2 * i + 1] = (unsigned int)r->off_im[k][j];
        }
    }
    wrec[MS_WR_EXP] = (unsigned int)r->exp;
    wrec[MS_WR_SIG2] = (unsigned int)r->sig2;
    wrec[MS_WR_NOISE] = r->noise;
}

void ms_model_widen_rrec(const unsigned int *rrec, unsigned int *wrec)
{
    ms_rrec_t r;

    ms_model_unpack_rrec(rrec, &r);
    ms_model_pack_wrec(&r, wrec);
}

/* ==========================================================================
 * Memory R records and context layout by N
 * ========================================================================== */
int ms_record_words(int n)
{
    return n > MS_RR_LAYERS ? MS_RR8_WORDS : MS_RR_WORDS;
}

void ms_context_layout(int n, int *tile_bytes, int *yrec_offset,
                       int *yrec_words)
{
    int wide = n > MS_RR_LAYERS;

    if (tile_bytes)
        *tile_bytes = wide ? MS_CTX8_TILE : MS_CTX_TILE;
    if (yrec_offset)
        *yrec_offset = wide ? MS_CTX8_YREC : MS_CTX_YREC;
    if (yrec_words)
        *yrec_words = wide ? MS_CTX8_YWORDS : MS_CTX_YWORDS;
}

/* Entries of layers at or above N stay zero in both formats */
void ms_record_pack(int n, const ms_rrec_t *r, unsigned int *rrec)
{
    ms_rrec_t cut;
    int i = 0;
    int k, j;

    if (n < 1 || n > MS_MAX_LAYERS) {
        ms_model_invariant_fail("record: bad shape n=%d", n);
        n = 0;
    }
    memset(&cut, 0, sizeof(cut));
    for (k = 0; k < n; k++) {
        cut.diag[k] = r->diag[k];
        cut.recip[k] = r->recip[k];
        cut.lz[k] = r->lz[k];
        cut.perm[k] = r->perm[k];
        for (j = k + 1; j < n; j++) {
            cut.off_re[k][j] = r->off_re[k][j];
            cut.off_im[k][j] = r->off_im[k][j];
        }
    }
    cut.exp = r->exp;
    cut.sig2 = r->sig2;
    cut.noise = r->noise;

    memset(rrec, 0, MS_RR8_WORDS * sizeof(unsigned int));
    if (n <= MS_RR_LAYERS) {
        ms_model_pack_rrec(&cut, rrec);
        return;
    }

    for (k = 0; k < MS_MAX_LAYERS; k++) {
        ms_put(rrec, MS_RR8_DIAG + 16 * k, 16, (uint32_t)cut.diag[k]);
        ms_put(rrec, MS_RR8_RECIP + 16 * k, 16, (uint32_t)cut.recip[k]);
        ms_put(rrec, MS_RR8_LZ + 4 * k, 4, (uint32_t)cut.lz[k]);
        ms_put(rrec, MS_RR8_PERM + MS_RR8_PERM_W * k, MS_RR8_PERM_W,
               (uint32_t)cut.perm[k]);
        for (j = k + 1; j < MS_MAX_LAYERS; j++, i++) {
            ms_put(rrec, MS_RR8_OFF + 32 * i, 16, (uint32_t)cut.off_re[k][j]);
            ms_put(rrec, MS_RR8_OFF + 32 * i + 16, 16,
                   (uint32_t)cut.off_im[k][j]);
        }
    }
    ms_put(rrec, MS_RR8_EXP, 5, (uint32_t)cut.exp);
    ms_put(rrec, MS_RR8_SIG2, 20, (uint32_t)cut.sig2);
    ms_put(rrec, MS_RR8_NOISE, 32, cut.noise);
}

void ms_record_unpack(int n, const unsigned int *rrec, ms_rrec_t *r)
{
    int i = 0;
    int k, j;

    if (n <= MS_RR_LAYERS) {
        ms_model_unpack_rrec(rrec, r);
        return;
    }
    memset(r, 0, sizeof(*r));
    for (k = 0; k < MS_MAX_LAYERS; k++) {
        r->diag[k] = (int)ms_get_long(rrec, MS_RR8_WORDS, MS_RR8_DIAG + 16 * k,
                                      16);
        r->recip[k] = (int)ms_get_long(rrec, MS_RR8_WORDS,
                                       MS_RR8_RECIP + 16 * k, 16);
        r->lz[k] = (int)ms_get_long(rrec, MS_RR8_WORDS, MS_RR8_LZ + 4 * k, 4);
        r->perm[k] = (int)ms_get_long(rrec, MS_RR8_WORDS,
                                      MS_RR8_PERM + MS_RR8_PERM_W * k,
                                      MS_RR8_PERM_W);
        for (j = k + 1; j < MS_MAX_LAYERS; j++, i++) {
            r->off_re[k][j] = ms_sext(
                ms_get_long(rrec, MS_RR8_WORDS, MS_RR8_OFF + 32 * i, 16), 16);
            r->off_im[k][j] = ms_sext(
                ms_get_long(rrec, MS_RR8_WORDS, MS_RR8_OFF + 32 * i + 16, 16),
                16);
        }
    }
    r->exp = (int)ms_get_long(rrec, MS_RR8_WORDS, MS_RR8_EXP, 5);
    r->sig2 = (int)ms_get_long(rrec, MS_RR8_WORDS, MS_RR8_SIG2, 20);
    r->noise = ms_get_long(rrec, MS_RR8_WORDS, MS_RR8_NOISE, 32);
}

void ms_model_pack_record(int n, const unsigned int *wrec, unsigned int *rrec)
{
    ms_rrec_t r;

    ms_model_unpack_wrec(wrec, &r);
    ms_record_pack(n, &r, rrec);
}

void ms_model_unpack_record(int n, const unsigned int *rrec,
                            unsigned int *wrec)
{
    ms_rrec_t r;

    ms_record_unpack(n, rrec, &r);
    ms_model_pack_wrec(&r, wrec);
}

/* ==========================================================================
 * Rotation
 * ========================================================================== */
void ms_rot_core(int n, int m, const ms_rrec_t *rr, const int *qh,
                 const int *y, int *yp)
{
    int k;
    int i;

    for (i = 0; i < MS_MAX_LEVELS; i++)
        yp[i] = 0;
    for (k = 0; k < n; k++) {
        int64_t acc_re = 0;
        int64_t acc_im = 0;
        int64_t v[2];
        int t;
        for (i = 0; i < m; i++) {
            int64_t qr = ms_sext((uint32_t)qh[2 * (MS_MAX_PORTS * k + i)], 16);
            int64_t qi =
                ms_sext((uint32_t)qh[2 * (MS_MAX_PORTS * k + i) + 1], 16);
            int64_t yr = ms_sext((uint32_t)y[2 * i], 16);
            int64_t yi = ms_sext((uint32_t)y[2 * i + 1], 16);
            acc_re += qr * yr - qi * yi;
            acc_im += qr * yi + qi * yr;
        }
        v[0] = acc_re;
        v[1] = acc_im;
        for (t = 0; t < 2; t++) {
            int64_t w = (rr->exp >= 2) ? ms_rnd(v[t], rr->exp - 2)
                                       : v[t] * ((int64_t)1 << (2 - rr->exp));
            v[t] = ms_sat(w, 20);
            if (v[t] != w)
                sat_count[0]++;
        }
        yp[2 * k + 1] = (int)v[0];
        yp[2 * k] = (int)v[1];
    }
}

/* ==========================================================================
 * Search
 * ========================================================================== */
int ms_leaves_core(int n, int mod, const int *span)
{
    int pam = ms_pam_of(mod);
    int count = 1;
    int l;

    if (n < 1 || n > MS_MAX_LAYERS)
        return -1;
    for (l = 0; l < 2 * n; l++) {
        if (span[l] < 1 || span[l] > pam)
            return -1;
        count *= span[l];
        if (count > MS_LEAVES)
            return -1;
    }
    return count;
}

static int64_t level_e(const ms_rrec_t *rr, const int *yp, const int *xs,
                       int l)
{
    int k = l / 2;
    int64_t e = yp[l];
    int j;

    for (j = k + 1; j < MS_MAX_LAYERS; j++) {
        int64_t a = rr->off_re[k][j];
        int64_t b = rr->off_im[k][j];
        if (l & 1)
            e -= a * xs[2 * j + 1] - b * xs[2 * j];
        else
            e -= b * xs[2 * j + 1] + a * xs[2 * j];
    }
    return e;
}

/* Truth bookkeeping */
static int truth_set;
static int truth_x[MS_MAX_LEVELS];
static unsigned int truth_st[6];

void ms_model_set_truth(const int *truth)
{
    int l;
    for (l = 0; l < MS_MAX_LEVELS; l++)
        truth_x[l] = l < MS_RR_LEVELS ? truth[l] : 0;
    truth_set = 1;
}

void ms_model_set_truth_wide(const int *truth)
{
    int l;
    for (l = 0; l < MS_MAX_LEVELS; l++)
        truth_x[l] = truth[l];
    truth_set = 1;
}

void ms_model_clear_truth(void)
{
    truth_set = 0;
}

void ms_model_truth_stats(unsigned int *st)
{
    int i;
    for (i = 0; i < 6; i++)
        st[i] = truth_st[i];
}

void ms_model_truth_reset(void)
{
    memset(truth_st, 0, sizeof(truth_st));
}

/*
 * Independent distance of one leaf from the real-valued R~. Builds the
 * 2N by 2N matrix by level and runs the rows bottom up, so it shares no
 * state with the search loop. Reports saturation on the way.
 */
static unsigned int leaf_distance(int n, const ms_rrec_t *rr, const int *yp,
                                  const int *xl, int *dist_sat, int *diff_sat,
                                  int *e_sat)
{
    int64_t rt[MS_MAX_LEVELS][MS_MAX_LEVELS];
    unsigned int d = 0;
    int k, j, l;

    memset(rt, 0, sizeof(rt));
    for (k = 0; k < n; k++) {
        rt[2 * k + 1][2 * k + 1] = rr->diag[k];
        rt[2 * k][2 * k] = rr->diag[k];
        for (j = k + 1; j < n; j++) {
            rt[2 * k + 1][2 * j + 1] = rr->off_re[k][j];
            rt[2 * k + 1][2 * j] = -rr->off_im[k][j];
            rt[2 * k][2 * j + 1] = rr->off_im[k][j];
            rt[2 * k][2 * j] = rr->off_re[k][j];
        }
    }

    *dist_sat = 0;
    *diff_sat = 0;
    *e_sat = 0;
    for (l = 2 * n - 1; l >= 0; l--) {
        int64_t e = yp[l];
        int64_t raw, diff, term;
        for (j = l + 1; j < 2 * n; j++)
            e -= rt[l][j] * xl[j];
        if (!ms_fits(e, 20))
            *e_sat = 1;
        raw = e - rt[l][l] * xl[l];
        diff = ms_sat(raw, 16);
        if (diff != raw)
            *diff_sat = 1;
        term = (diff * diff + 512) >> 10;
        if (term > MS_DIST_MAX)
            term = MS_DIST_MAX;
        if ((int64_t)d + term >= MS_DIST_MAX) {
            *dist_sat = 1;
            d = MS_DIST_MAX;
        } else {
            d += (unsigned int)term;
        }
    }
    return d;
}

int ms_search_ranks(int n, int mod, int leaves,
                    const int (*rank)[MS_MAX_LEVELS], const ms_rrec_t *rr,
                    const int *yp, int *x, unsigned int *dist, int *ok)
{
    int pam = ms_pam_of(mod);
    int q, l;

    for (q = 0; q < MS_LEAVES; q++) {
        int *xs = &x[MS_MAX_LEVELS * q];
        unsigned int d = 0;
        for (l = 0; l < MS_MAX_LEVELS; l++)
            xs[l] = 0;
        for (l = 2 * n - 1; l >= 0; l--) {
            int k = l / 2;
            int64_t e = level_e(rr, yp, xs, l);
            unsigned int nd;
            if (!ms_fits(e, 24))
                ms_model_invariant_fail("search: e=%lld beyond 24 bits",
                                        (long long)e);
            ms_model_level(pam, rr->diag[k], rr->recip[k], rr->lz[k], (int)e,
                           rank[q][l], d, &xs[l], &nd);
            if (nd < d)
                ms_model_invariant_fail("search: slot %d distance fell at "
                                        "level %d", q, l);
            d = nd;
        }
        dist[q] = d;
        ok[q] = q < leaves;
    }

    /* Leaf distances against R~ */
    for (q = 0; q < MS_LEAVES; q++) {
        int ds, fs, es;
        unsigned int d = leaf_distance(n, rr, yp, &x[MS_MAX_LEVELS * q], &ds,
                                       &fs, &es);
        if (d != dist[q])
            ms_model_invariant_fail("search: slot %d distance %u, R~ gives %u",
                                    q, dist[q], d);
    }

    /* Slot 0 is the successive-cancellation point */
    {
        int sc[MS_MAX_LEVELS];
        memset(sc, 0, sizeof(sc));
        for (l = 2 * n - 1; l >= 0; l--) {
            int64_t e = yp[l];
            int j;
            for (j = l / 2 + 1; j < n; j++) {
                if (l & 1)
                    e -= (int64_t)rr->off_re[l / 2][j] * sc[2 * j + 1] -
                         (int64_t)rr->off_im[l / 2][j] * sc[2 * j];
                else
                    e -= (int64_t)rr->off_im[l / 2][j] * sc[2 * j + 1] +
                         (int64_t)rr->off_re[l / 2][j] * sc[2 * j];
            }
            sc[l] = ms_model_slice(
                pam, ms_model_eps((int)e, rr->recip[l / 2], rr->lz[l / 2]), 0);
        }
        if (!ok[0] || memcmp(sc, x, sizeof(sc)) != 0)
            ms_model_invariant_fail("search: slot 0 is not the SC point");
    }

    /* Transmitted leaf */
    if (truth_set) {
        int xt[MS_MAX_LEVELS];
        int ds, fs, es;
        unsigned int d;
        int found = 0;
        int k;

        memset(xt, 0, sizeof(xt));
        for (k = 0; k < n; k++) {
            xt[2 * k + 1] = truth_x[2 * rr->perm[k] + 1];
            xt[2 * k] = truth_x[2 * rr->perm[k]];
        }
        d = leaf_distance(n, rr, yp, xt, &ds, &fs, &es);
        for (q = 0; q < leaves && !found; q++)
            found = memcmp(&x[MS_MAX_LEVELS * q], xt, sizeof(xt)) == 0;
        truth_st[0]++;
        truth_st[1] += ds;
        truth_st[2] += fs;
        truth_st[3] += es;
        truth_st[4] += found;
        if (d > truth_st[5])
            truth_st[5] = d;
    }

    return leaves;
}

int ms_search_core(int n, int mod, const int *span, const ms_rrec_t *rr,
                   const int *yp, int *x, unsigned int *dist, int *ok)
{
    int leaves = ms_leaves_core(n, mod, span);
    int rank[MS_LEAVES][MS_MAX_LEVELS];
    int weight[MS_MAX_LEVELS];
    int q, l;

    if (leaves < 0) {
        ms_model_invariant_fail("search: spanning vector out of range");
        return -1;
    }

    weight[2 * n - 1] = 1;
    for (l = 2 * n - 2; l >= 0; l--)
        weight[l] = weight[l + 1] * span[l + 1];

    memset(rank, 0, sizeof(rank));
    for (q = 0; q < MS_LEAVES; q++)
        for (l = 2 * n - 1; l >= 0; l--)
            rank[q][l] = (q / weight[l]) % span[l];

    return ms_search_ranks(n, mod, leaves, rank, rr, yp, x, dist, ok);
}

/* ==========================================================================
 * LLR
 * ========================================================================== */
int ms_gray_bit(int pam, int x, int j)
{
    int u = x < 0 ? -x : x;
    int v;

    switch (j) {
    case 0:
        return x < 0;
    case 1:
        return u > pam / 2;
    case 2:
        v = u - pam / 2;
        return (v < 0 ? -v : v) > pam / 4;
    default:
        v = u - 8;
        v = v < 0 ? -v : v;
        v -= 4;
        return (v < 0 ? -v : v) > 2;
    }
}

void ms_llr_minima_reset(ms_minima_t *mn)
{
    memset(mn, 0, sizeof(*mn));
}

/* Leaves of one search into the minima, by position or by codeword layer */
void ms_llr_minima(int n, int mod, const ms_rrec_t *rr, const int *x,
                   const unsigned int *dist, const int *ok, const int *la,
                   int by_layer, ms_minima_t *mn)
{
    int pam = ms_pam_of(mod);
    int qb = 2 * (mod + 1);
    int q, k, b;

    for (q = 0; q < MS_LEAVES; q++) {
        const int *xs = &x[MS_MAX_LEVELS * q];
        int64_t nx = 0;
        int64_t bias;
        int64_t metric;
        int64_t apri = 0;
        int l;

        if (!ok[q])
            continue;
        for (l = 0; l < 2 * n; l++)
            nx += (int64_t)xs[l] * xs[l];
        bias = ms_rnd((int64_t)rr->sig2 * nx, 4);
        if (bias > MS_DIST_MAX)
            bias = MS_DIST_MAX;
        metric = (int64_t)dist[q] - bias;

        if (la) {
            for (k = 0; k < n; k++)
                for (b = 0; b < qb; b++) {
                    int xv = (b & 1) ? xs[2 * k] : xs[2 * k + 1];
                    if (ms_gray_bit(pam, xv, b / 2)) {
                        int64_t a =
                            ms_sext((uint32_t)la[8 * rr->perm[k] + b], 8);
                        apri += ms_sat(
                            ms_asr(a * rr->sig2 * inv_a2[mod & 3], 6),
                            MS_METRIC_W);
                    }
                }
            metric = ms_sat(metric + apri, MS_METRIC_W);
        }

        for (k = 0; k < n; k++)
            for (b = 0; b < qb; b++) {
                int i = 8 * (by_layer ? rr->perm[k] : k) + b;
                int xv = (b & 1) ? xs[2 * k] : xs[2 * k + 1];
                if (ms_gray_bit(pam, xv, b / 2)) {
                    if (!mn->have1[i] || metric < mn->min1[i])
                        mn->min1[i] = metric;
                    mn->have1[i] = 1;
                } else {
                    if (!mn->have0[i] || metric < mn->min0[i])
                        mn->min0[i] = metric;
                    mn->have0[i] = 1;
                }
            }
    }
}

/* A-posteriori and extrinsic LLRs; layer[k] names the a-priori of index k */
void ms_llr_finish(int n, int mod, int clip, const ms_rrec_t *rr,
                   const int *layer, const int *la, const ms_minima_t *mn,
                   int *llr, int *clipf, int *missf)
{
    int qb = 2 * (mod + 1);
    int64_t mi;
    int ei;
    int sh;
    int k, b;

    mi = 2048 + ((rr->noise >> MS_NW_IMANT_LSB) & MS_NW_IMANT_MASK);
    ei = (int)((rr->noise >> MS_NW_IEXP_LSB) & MS_NW_IEXP_MASK);
    sh = ei + 28 - 2 * rr->exp;

    for (b = 0; b < MS_MAX_LLRS; b++) {
        llr[b] = 0;
        clipf[b] = 0;
        missf[b] = 0;
    }

    for (k = 0; k < n; k++)
        for (b = 0; b < qb; b++) {
            int i = 8 * k + b;
            int64_t ld;
            int64_t a = la ? ms_sext((uint32_t)la[8 * layer[k] + b], 8) : 0;
            int64_t le;
            int64_t lim;

            if (mn->have0[i] && mn->have1[i]) {
                int64_t p = (mn->min1[i] - mn->min0[i]) * mi;
                if (sh >= 0)
                    ld = ms_sat(ms_rnd(p, sh), 16);
                else
                    ld = ms_sat(p * ((int64_t)1 << -sh), 16);
            } else if (mn->have0[i]) {
                ld = clip;
            } else if (mn->have1[i]) {
                ld = -clip;
            } else {
                ms_model_invariant_fail("llr: bit %d of index %d has no "
                                        "leaf", b, k);
                ld = 0;
            }
            le = ld - a;
            lim = le > clip ? clip : (le < -clip ? -clip : le);
            lim = ms_sat(lim, 8);
            llr[i] = (int)lim;
            clipf[i] = lim != le;
            missf[i] = !(mn->have0[i] && mn->have1[i]);
        }
}

void ms_llr_core(int n, int mod, int clip, const ms_rrec_t *rr, const int *x,
                 const unsigned int *dist, const int *ok, const int *la,
                 int *llr, int *clipf, int *missf)
{
    ms_minima_t mn;

    ms_llr_minima_reset(&mn);
    ms_llr_minima(n, mod, rr, x, dist, ok, la, 0, &mn);
    ms_llr_finish(n, mod, clip, rr, rr->perm, la, &mn, llr, clipf, missf);
}

/* ==========================================================================
 * Codeword order
 * ========================================================================== */
void ms_model_pack_wide(int n, int mod, const unsigned int *wrec,
                        const int *llr, int *out)
{
    int qb = 2 * (mod + 1);
    ms_rrec_t rr;
    int k, b;

    ms_model_unpack_wrec(wrec, &rr);
    for (b = 0; b < MS_MAX_LLRS; b++)
        out[b] = 0;
    if (n < 1 || n > MS_MAX_LAYERS) {
        ms_model_invariant_fail("pack: bad shape n=%d", n);
        return;
    }
    for (k = 0; k < n; k++)
        for (b = 0; b < qb; b++)
            out[qb * rr.perm[k] + b] = llr[8 * k + b];
}

/* ==========================================================================
 * One vector from H and y, LLRs in codeword layer order
 * ========================================================================== */
static int detect_core(int n, int m, int mod, const int *span, int clip,
                       const int *h, unsigned int noise, const int *y,
                       const int *la, int *llr)
{
    int qh[2 * MS_MAX_LAYERS * MS_MAX_PORTS];
    int x[MS_MAX_LEVELS * MS_LEAVES];
    ms_rrec_t rr;
    int yp[MS_MAX_LEVELS];
    unsigned int dist[MS_LEAVES];
    int ok[MS_LEAVES];
    int out[MS_MAX_LLRS];
    int clipf[MS_MAX_LLRS];
    int missf[MS_MAX_LLRS];
    int leaves;
    int k, b;

    for (b = 0; b < MS_MAX_LLRS; b++)
        llr[b] = 0;
    if (ms_qr_core(n, m, mod, h, noise, -1, &rr, qh, NULL) < 0)
        return -1;
    ms_rot_core(n, m, &rr, qh, y, yp);
    leaves = ms_search_core(n, mod, span, &rr, yp, x, dist, ok);
    if (leaves < 0)
        return leaves;
    ms_llr_core(n, mod, clip, &rr, x, dist, ok, la, out, clipf, missf);
    for (k = 0; k < n; k++)
        for (b = 0; b < 8; b++)
            llr[8 * rr.perm[k] + b] = out[8 * k + b];
    return leaves;
}

/* ==========================================================================
 * Exported functions on the wide arrays
 * ========================================================================== */
int ms_model_qr_wide(int n, int m, int mod, const int *h, unsigned int noise,
                     int root, unsigned int *wrec, int *qh, int *q2h)
{
    ms_rrec_t rr;
    int s = ms_qr_core(n, m, mod, h, noise, root, &rr, qh, q2h);

    if (s < 0)
        memset(&rr, 0, sizeof(rr));
    ms_model_pack_wrec(&rr, wrec);
    return s;
}

int ms_model_qr_record(int n, int m, int mod, const int *h,
                       unsigned int noise, int root, unsigned int *rrec,
                       int *qh, int *q2h)
{
    ms_rrec_t rr;
    int s = ms_qr_core(n, m, mod, h, noise, root, &rr, qh, q2h);

    if (s < 0) {
        memset(&rr, 0, sizeof(rr));
        n = 1;
    }
    ms_record_pack(n, &rr, rrec);
    return s;
}

static int wide_shape(const char *what, int n, int m)
{
    if (n < 1 || n > MS_MAX_LAYERS || m < 1 || m > MS_MAX_PORTS) {
        ms_model_invariant_fail("%s: bad shape n=%d m=%d", what, n, m);
        return 0;
    }
    return 1;
}

void ms_model_rot_wide(int n, int m, const unsigned int *wrec, const int *qh,
                       const int *y, int *yp)
{
    ms_rrec_t rr;
    int l;

    for (l = 0; l < MS_MAX_LEVELS; l++)
        yp[l] = 0;
    if (!wide_shape("rot", n, m))
        return;
    ms_model_unpack_wrec(wrec, &rr);
    ms_rot_core(n, m, &rr, qh, y, yp);
}

int ms_model_leaves_wide(int n, int mod, const int *span)
{
    return ms_leaves_core(n, mod, span);
}

int ms_model_search_wide(int n, int mod, const int *span,
                         const unsigned int *wrec, const int *yp, int *x,
                         unsigned int *dist, int *ok)
{
    ms_rrec_t rr;

    ms_model_unpack_wrec(wrec, &rr);
    return ms_search_core(n, mod, span, &rr, yp, x, dist, ok);
}

void ms_model_llr_wide(int n, int mod, int clip, const unsigned int *wrec,
                       const int *x, const unsigned int *dist, const int *ok,
                       const int *la, int *llr, int *clipf, int *missf)
{
    ms_rrec_t rr;

    if (!wide_shape("llr", n, n))
        n = 0;
    ms_model_unpack_wrec(wrec, &rr);
    ms_llr_core(n, mod, clip, &rr, x, dist, ok, la, llr, clipf, missf);
}

int ms_model_detect_wide(int n, int m, int mod, const int *span, int clip,
                         const int *h, unsigned int noise, const int *y,
                         const int *la, int *llr)
{
    return detect_core(n, m, mod, span, clip, h, noise, y, la, llr);
}

/* ==========================================================================
 * Exported functions on the arrays of the 512-bit R record
 * ========================================================================== */
static int narrow_shape(const char *what, int n, int m)
{
    if (n < 1 || n > MS_RR_LAYERS || m < 1 || m > MS_RR_PORTS) {
        ms_model_invariant_fail("%s: bad shape n=%d m=%d", what, n, m);
        return 0;
    }
    return 1;
}

static void qh_to_narrow(const int *wide, int *qh)
{
    int k, i;

    for (k = 0; k < MS_RR_LAYERS; k++)
        for (i = 0; i < 2 * MS_RR_PORTS; i++)
            qh[2 * MS_RR_PORTS * k + i] = wide[2 * MS_MAX_PORTS * k + i];
}

static void qh_to_wide(const int *qh, int *wide)
{
    int k, i;

    memset(wide, 0, 2 * MS_MAX_LAYERS * MS_MAX_PORTS * sizeof(int));
    for (k = 0; k < MS_RR_LAYERS; k++)
        for (i = 0; i < 2 * MS_RR_PORTS; i++)
            wide[2 * MS_MAX_PORTS * k + i] = qh[2 * MS_RR_PORTS * k + i];
}

static void q2h_to_narrow(const int *wide, int *q2h)
{
    int k, i;

    for (k = 0; k < MS_RR_LAYERS; k++)
        for (i = 0; i < 2 * MS_RR_LAYERS; i++)
            q2h[2 * MS_RR_LAYERS * k + i] = wide[2 * MS_MAX_LAYERS * k + i];
}

void ms_x_to_narrow(const int *wide, int *x, int slots)
{
    int q, l;

    for (q = 0; q < slots; q++)
        for (l = 0; l < MS_RR_LEVELS; l++)
            x[MS_RR_LEVELS * q + l] = wide[MS_MAX_LEVELS * q + l];
}

void ms_x_to_wide(const int *x, int *wide, int slots)
{
    int q, l;

    for (q = 0; q < slots; q++)
        for (l = 0; l < MS_MAX_LEVELS; l++)
            wide[MS_MAX_LEVELS * q + l] =
                l < MS_RR_LEVELS ? x[MS_RR_LEVELS * q + l] : 0;
}

static int qr_narrow(int n, int m, int mod, const int *h, unsigned int noise,
                     int root, unsigned int *rrec, int *qh, int *q2h)
{
    int wide_qh[2 * MS_MAX_LAYERS * MS_MAX_PORTS];
    int wide_q2h[2 * MS_MAX_LAYERS * MS_MAX_LAYERS];
    ms_rrec_t rr;
    int s;

    memset(&rr, 0, sizeof(rr));
    memset(wide_qh, 0, sizeof(wide_qh));
    memset(wide_q2h, 0, sizeof(wide_q2h));
    if (!narrow_shape("qr", n, m))
        s = -1;
    else
        s = ms_qr_core(n, m, mod, h, noise, root, &rr, wide_qh, wide_q2h);
    if (rrec)
        ms_model_pack_rrec(&rr, rrec);
    if (qh)
        qh_to_narrow(wide_qh, qh);
    if (q2h)
        q2h_to_narrow(wide_q2h, q2h);
    return s;
}

int ms_model_qr(int n, int m, int mod, const int *h, unsigned int noise,
                unsigned int *rrec, int *qh)
{
    return qr_narrow(n, m, mod, h, noise, -1, rrec, qh, NULL);
}

void ms_model_qr_full(int n, int m, int mod, const int *h, unsigned int noise,
                      unsigned int *rrec, int *qh, int *q2h)
{
    qr_narrow(n, m, mod, h, noise, -1, rrec, qh, q2h);
}

int ms_model_qr_root(int n, int m, int mod, const int *h, unsigned int noise,
                     int root, unsigned int *rrec, int *qh)
{
    return qr_narrow(n, m, mod, h, noise, root, rrec, qh, NULL);
}

int ms_model_qr_root_full(int n, int m, int mod, const int *h,
                          unsigned int noise, int root, unsigned int *rrec,
                          int *qh, int *q2h)
{
    return qr_narrow(n, m, mod, h, noise, root, rrec, qh, q2h);
}

void ms_model_rot(int n, int m, const unsigned int *rrec, const int *qh,
                  const int *y, int *yp)
{
    int wide_qh[2 * MS_MAX_LAYERS * MS_MAX_PORTS];
    int wide_yp[MS_MAX_LEVELS];
    ms_rrec_t rr;
    int l;

    memset(wide_yp, 0, sizeof(wide_yp));
    if (narrow_shape("rot", n, m)) {
        ms_model_unpack_rrec(rrec, &rr);
        qh_to_wide(qh, wide_qh);
        ms_rot_core(n, m, &rr, wide_qh, y, wide_yp);
    }
    for (l = 0; l < MS_RR_LEVELS; l++)
        yp[l] = wide_yp[l];
}

int ms_model_leaves(int n, int mod, const int *span)
{
    if (n < 1 || n > MS_RR_LAYERS)
        return -1;
    return ms_leaves_core(n, mod, span);
}

int ms_model_search(int n, int mod, const int *span, const unsigned int *rrec,
                    const int *yp, int *x, unsigned int *dist, int *ok)
{
    int wide_x[MS_MAX_LEVELS * MS_LEAVES];
    int wide_yp[MS_MAX_LEVELS];
    ms_rrec_t rr;
    int leaves;
    int l;

    if (ms_model_leaves(n, mod, span) < 0) {
        ms_model_invariant_fail("search: spanning vector out of range");
        return -1;
    }
    for (l = 0; l < MS_MAX_LEVELS; l++)
        wide_yp[l] = l < MS_RR_LEVELS ? yp[l] : 0;
    ms_model_unpack_rrec(rrec, &rr);
    leaves = ms_search_core(n, mod, span, &rr, wide_yp, wide_x, dist, ok);
    ms_x_to_narrow(wide_x, x, MS_LEAVES);
    return leaves;
}

void ms_model_llr(int n, int mod, int clip, const unsigned int *rrec,
                  const int *x, const unsigned int *dist, const int *ok,
                  const int *la, int *llr, int *clipf, int *missf)
{
    int wide_x[MS_MAX_LEVELS * MS_LEAVES];
    int wide_la[MS_MAX_LLRS];
    int out[MS_MAX_LLRS];
    int cf[MS_MAX_LLRS];
    int mf[MS_MAX_LLRS];
    ms_rrec_t rr;
    int i;

    if (n < 1 || n > MS_RR_LAYERS) {
        ms_model_invariant_fail("llr: bad shape n=%d", n);
        n = 0;
    }
    for (i = 0; i < MS_MAX_LLRS; i++)
        wide_la[i] = (la && i < 8 * MS_RR_LAYERS) ? la[i] : 0;
    ms_x_to_wide(x, wide_x, MS_LEAVES);
    ms_model_unpack_rrec(rrec, &rr);
    ms_llr_core(n, mod, clip, &rr, wide_x, dist, ok, la ? wide_la : NULL, out,
                cf, mf);
    for (i = 0; i < 8 * MS_RR_LAYERS; i++) {
        llr[i] = out[i];
        clipf[i] = cf[i];
        missf[i] = mf[i];
    }
}

int ms_model_detect(int n, int m, int mod, const int *span, int clip,
                    const int *h, unsigned int noise, const int *y,
                    const int *la, int *llr)
{
    int wide_la[MS_MAX_LLRS];
    int out[MS_MAX_LLRS];
    int leaves;
    int i;

    for (i = 0; i < 8 * MS_RR_LAYERS; i++)
        llr[i] = 0;
    if (!narrow_shape("detect", n, m))
        return -1;
    for (i = 0; i < MS_MAX_LLRS; i++)
        wide_la[i] = (la && i < 8 * MS_RR_LAYERS) ? la[i] : 0;
    leaves = detect_core(n, m, mod, span, clip, h, noise, y,
                         la ? wide_la : NULL, out);
    for (i = 0; i < 8 * MS_RR_LAYERS; i++)
        llr[i] = out[i];
    return leaves;
}
