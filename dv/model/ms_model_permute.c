/* ==========================================================================
 * ms_model_permute.c : stage functions of the layer-permutation mode
 * ========================================================================== */
#include <string.h>

#include "ms_model.h"
#include "ms_model_int.h"

/* ==========================================================================
 * Vector counters
 * ========================================================================== */
static unsigned int permute_st[2];

void ms_model_permute_stats(unsigned int *st)
{
    st[0] = permute_st[0];
    st[1] = permute_st[1];
}

void ms_model_permute_reset(void)
{
    memset(permute_st, 0, sizeof(permute_st));
}

/* ==========================================================================
 * Spans
 * ========================================================================== */
int ms_model_leaves_permute(int n, int mod, const int *span)
{
    int lower = ms_model_leaves(n, mod, span);
    int count;

    if (lower < 0)
        return -1;
    if (span[2 * n - 1] != 1 || span[2 * n - 2] != 1)
        return -1;
    count = (ms_pam_of(mod) + 1) * lower;
    return count > MS_LEAVES ? -1 : count;
}

/* ==========================================================================
 * One pass with the root cross
 * ========================================================================== */
int ms_search_root_core(int n, int mod, const int *span, const ms_rrec_t *rr,
                        const int *yp, int *x, unsigned int *dist, int *ok)
{
    int pam = ms_pam_of(mod);
    int leaves = ms_model_leaves_permute(n, mod, span);
    int rank[MS_LEAVES][MS_MAX_LEVELS];
    int weight[MS_MAX_LEVELS];
    int q, l;

    if (leaves < 0) {
        ms_model_invariant_fail("search: spanning vector out of range for "
                                "the root cross");
        return -1;
    }

    if (n > 1) {
        weight[2 * n - 3] = 1;
        for (l = 2 * n - 4; l >= 0; l--)
            weight[l] = weight[l + 1] * span[l + 1];
    }

    memset(rank, 0, sizeof(rank));
    for (q = 0; q < MS_LEAVES; q++) {
        int r = q % (pam + 1);
        int u = q / (pam + 1);

        /* Root index r walks one axis at a time, 0 being shared */
        rank[q][2 * n - 1] = (r >= 1 && r <= pam / 2) ? r : 0;
        rank[q][2 * n - 2] = r > pam / 2 ? r - pam / 2 : 0;
        for (l = 2 * n - 3; l >= 0; l--)
            rank[q][l] = (u / weight[l]) % span[l];
    }

    return ms_search_ranks(n, mod, leaves, rank, rr, yp, x, dist, ok);
}

int ms_model_search_root(int n, int mod, const int *span,
                         const unsigned int *rrec, const int *yp, int *x,
                         unsigned int *dist, int *ok)
{
    int wide_x[MS_MAX_LEVELS * MS_LEAVES];
    int wide_yp[MS_MAX_LEVELS];
    ms_rrec_t rr;
    int leaves;
    int l;

    for (l = 0; l < MS_MAX_LEVELS; l++)
        wide_yp[l] = l < MS_RR_LEVELS ? yp[l] : 0;
    memset(wide_x, 0, sizeof(wide_x));
    ms_model_unpack_rrec(rrec, &rr);
    leaves = ms_search_root_core(n, mod, span, &rr, wide_yp, wide_x, dist, ok);
    ms_x_to_narrow(wide_x, x, MS_LEAVES);
    return leaves;
}

/* ==========================================================================
 * Merged LLRs over the passes of one vector
 * ========================================================================== */
void ms_llr_permute_core(int n, int mod, int clip, const ms_rrec_t *rr,
                         const int *x, const unsigned int *dist,
                         const int *ok, const int *la, int *llr, int *clipf,
                         int *missf)
{
    static const int identity[MS_MAX_LAYERS] = {0, 1, 2, 3, 4, 5, 6, 7};
    ms_minima_t mn;
    int p;

    ms_llr_minima_reset(&mn);
    for (p = 0; p < n; p++)
        ms_llr_minima(n, mod, &rr[p], &x[MS_MAX_LEVELS * MS_LEAVES * p],
                      &dist[MS_LEAVES * p], &ok[MS_LEAVES * p], la, 1, &mn);
    ms_llr_finish(n, mod, clip, &rr[n - 1], identity, la, &mn, llr, clipf,
                  missf);
}

void ms_model_llr_permute(int n, int mod, int clip, const unsigned int *rrec,
                          const int *x, const unsigned int *dist,
                          const int *ok, const int *la, int *llr, int *clipf,
                          int *missf)
{
    int wide_x[MS_MAX_LEVELS * MS_LEAVES * MS_RR_LAYERS];
    int wide_la[MS_MAX_LLRS];
    int out[MS_MAX_LLRS];
    int cf[MS_MAX_LLRS];
    int mf[MS_MAX_LLRS];
    ms_rrec_t rr[MS_RR_LAYERS];
    int i;

    if (n < 1 || n > MS_RR_LAYERS) {
        ms_model_invariant_fail("llr: bad shape n=%d", n);
        n = 0;
    }
    for (i = 0; i < MS_MAX_LLRS; i++)
        wide_la[i] = (la && i < 8 * MS_RR_LAYERS) ? la[i] : 0;
    for (i = 0; i < MS_RR_LAYERS; i++)
        ms_model_unpack_rrec(&rrec[MS_RR_WORDS * i], &rr[i]);
    ms_x_to_wide(x, wide_x, MS_LEAVES * MS_RR_LAYERS);
    if (n > 0)
        ms_llr_permute_core(n, mod, clip, rr, wide_x, dist, ok,
                            la ? wide_la : NULL, out, cf, mf);
    for (i = 0; i < 8 * MS_RR_LAYERS; i++) {
        llr[i] = n > 0 ? out[i] : 0;
        clipf[i] = n > 0 ? cf[i] : 0;
        missf[i] = n > 0 ? mf[i] : 0;
    }
}

/* ==========================================================================
 * One vector from H and y
 * ========================================================================== */

/* Checks that the decompositions of one subcarrier fit together */
void ms_permute_check_records(int n, const ms_rrec_t *rr)
{
    int p;

    for (p = 0; p < n; p++) {
        int seen = 0;
        int k;

        for (k = 0; k < n; k++)
            seen |= 1 << rr[p].perm[k];
        if (seen != (1 << n) - 1 || rr[p].perm[n - 1] != p)
            ms_model_invariant_fail("permute: decomposition %d has root %d "
                                    "and layers 0x%x", p, rr[p].perm[n - 1],
                                    seen);
        if (rr[p].exp != rr[0].exp || rr[p].sig2 != rr[0].sig2 ||
            rr[p].noise != rr[0].noise)
            ms_model_invariant_fail("permute: decomposition %d differs in "
                                    "EXP, SIG2 or NOISE", p);
    }
}

/* Counts the bits without a counter-hypothesis, which the mode rules out */
int ms_permute_check_missing(int n, int mod, const int *missf)
{
    int qb = 2 * (mod + 1);
    int count = 0;
    int k, b;

    for (k = 0; k < n; k++)
        for (b = 0; b < qb; b++)
            count += missf[8 * k + b] != 0;
    permute_st[0]++;
    permute_st[1] += (unsigned int)count;
    if (count)
        ms_model_invariant_fail("permute: %d bits without a "
                                "counter-hypothesis", count);
    return count;
}

int ms_model_detect_permute(int n, int m, int mod, const int *span, int clip,
                            const int *h, unsigned int noise, const int *y,
                            const int *la, int *llr)
{
    ms_rrec_t rr[MS_RR_LAYERS];
    int x[MS_MAX_LEVELS * MS_LEAVES * MS_RR_LAYERS];
    unsigned int dist[MS_LEAVES * MS_RR_LAYERS];
    int ok[MS_LEAVES * MS_RR_LAYERS];
    int wide_la[MS_MAX_LLRS];
    int out[MS_MAX_LLRS];
    int clipf[MS_MAX_LLRS];
    int missf[MS_MAX_LLRS];
    int leaves = ms_model_leaves_permute(n, mod, span);
    int p;

    for (p = 0; p < 8 * MS_RR_LAYERS; p++)
        llr[p] = 0;
    if (leaves < 0 || n < 1 || n > MS_RR_LAYERS || m < 1 || m > MS_RR_PORTS)
        return -1;
    for (p = 0; p < MS_MAX_LLRS; p++)
        wide_la[p] = (la && p < 8 * MS_RR_LAYERS) ? la[p] : 0;

    for (p = 0; p < n; p++) {
        int qh[2 * MS_MAX_LAYERS * MS_MAX_PORTS];
        int yp[MS_MAX_LEVELS];

        if (ms_qr_core(n, m, mod, h, noise, p, &rr[p], qh, NULL) < 0)
            return -1;
        ms_rot_core(n, m, &rr[p], qh, y, yp);
        ms_search_root_core(n, mod, span, &rr[p], yp,
                            &x[MS_MAX_LEVELS * MS_LEAVES * p],
                            &dist[MS_LEAVES * p], &ok[MS_LEAVES * p]);
    }
    ms_permute_check_records(n, rr);
    ms_llr_permute_core(n, mod, clip, rr, x, dist, ok, la ? wide_la : NULL,
                        out, clipf, missf);
    ms_permute_check_missing(n, mod, missf);
    for (p = 0; p < 8 * MS_RR_LAYERS; p++)
        llr[p] = out[p];
    return leaves;
}
