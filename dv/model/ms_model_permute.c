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
int ms_model_search_root(int n, int mod, const int *span,
                         const unsigned int *rrec, const int *yp, int *x,
                         unsigned int *dist, int *ok)
{
    int pam = ms_pam_of(mod);
    int leaves = ms_model_leaves_permute(n, mod, span);
    int rank[MS_LEAVES][MS_LEVELS];
    int weight[MS_LEVELS];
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

    return ms_search_ranks(n, mod, leaves, rank, rrec, yp, x, dist, ok);
}

/* ==========================================================================
 * Merged LLRs over the passes of one vector
 * ========================================================================== */
void ms_model_llr_permute(int n, int mod, int clip, const unsigned int *rrec,
                          const int *x, const unsigned int *dist,
                          const int *ok, const int *la, int *llr, int *clipf,
                          int *missf)
{
    static const int identity[MS_LAYERS] = {0, 1, 2, 3};
    ms_minima_t mn;
    int p;

    ms_llr_minima_reset(&mn);
    for (p = 0; p < n; p++)
        ms_llr_minima(n, mod, &rrec[16 * p], &x[MS_LEVELS * MS_LEAVES * p],
                      &dist[MS_LEAVES * p], &ok[MS_LEAVES * p], la, 1, &mn);
    ms_llr_finish(n, mod, clip, &rrec[16 * (n - 1)], identity, la, &mn, llr,
                  clipf, missf);
}

/* ==========================================================================
 * One vector from H and y
 * ========================================================================== */

/* Checks that the decompositions of one subcarrier fit together */
void ms_permute_check_records(int n, const unsigned int *rrec)
{
    ms_rrec_t first;
    int p;

    ms_model_unpack_rrec(rrec, &first);
    for (p = 0; p < n; p++) {
        ms_rrec_t rr;
        int seen = 0;
        int k;

        ms_model_unpack_rrec(&rrec[16 * p], &rr);
        for (k = 0; k < n; k++)
            seen |= 1 << rr.perm[k];
        if (seen != (1 << n) - 1 || rr.perm[n - 1] != p)
            ms_model_invariant_fail("permute: decomposition %d has root %d "
                                    "and layers 0x%x", p, rr.perm[n - 1],
                                    seen);
        if (rr.exp != first.exp || rr.sig2 != first.sig2 ||
            rr.noise != first.noise)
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
    unsigned int rrec[16 * MS_LAYERS];
    int x[MS_LEVELS * MS_LEAVES * MS_LAYERS];
    unsigned int dist[MS_LEAVES * MS_LAYERS];
    int ok[MS_LEAVES * MS_LAYERS];
    int clipf[32];
    int missf[32];
    int leaves = ms_model_leaves_permute(n, mod, span);
    int p;

    for (p = 0; p < 32; p++)
        llr[p] = 0;
    if (leaves < 0 || n < 1 || n > MS_LAYERS)
        return -1;

    for (p = 0; p < n; p++) {
        int qh[64];
        int yp[MS_LEVELS];

        if (ms_model_qr_root(n, m, mod, h, noise, p, &rrec[16 * p], qh) < 0)
            return -1;
        ms_model_rot(n, m, &rrec[16 * p], qh, y, yp);
        ms_model_search_root(n, mod, span, &rrec[16 * p], yp,
                             &x[MS_LEVELS * MS_LEAVES * p],
                             &dist[MS_LEAVES * p], &ok[MS_LEAVES * p]);
    }
    ms_permute_check_records(n, rrec);
    ms_model_llr_permute(n, mod, clip, rrec, x, dist, ok, la, llr, clipf,
                         missf);
    ms_permute_check_missing(n, mod, missf);
    return leaves;
}
