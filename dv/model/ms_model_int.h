/* ==========================================================================
 * ms_model_int.h : helpers shared by the model sources
 * ========================================================================== */
#ifndef MS_MODEL_INT_H
#define MS_MODEL_INT_H

#include <stdint.h>

/* --------------------------------------------------------------------------
 * Formats
 * -------------------------------------------------------------------------- */
#define MS_MAX_LAYERS    8
#define MS_MAX_PORTS     16
#define MS_MAX_LEVELS    16
#define MS_MAX_LLRS      64
#define MS_LEAVES        64
#define MS_SUBCARRIERS   12
#define MS_SYMBOLS       14
#define MS_TILE_VECTORS  168
#define MS_MAX_RB        273
#define MS_DIST_MAX      ((1 << 20) - 1)
#define MS_CORDIC_ITER   16
#define MS_CORDIC_KINV   39797
#define MS_QR_W          22
#define MS_QR_FRAC       4
#define MS_Q_ONE         (1 << 18)
#define MS_R_FLOOR       16
#define MS_METRIC_W      21

/* Arrays of the 512-bit R record and the DPI-C functions sized for it */
#define MS_RR_LAYERS     4
#define MS_RR_PORTS      8
#define MS_RR_LEVELS     8
#define MS_RR_WORDS      16

/* Limits of the descriptor check, the first two settable per build, and
 * the reach of the layer-permutation mode */
#define MS_JOB_LAYERS    4
#define MS_JOB_PORTS     8
#define MS_PERM_LAYERS   4
#define MS_PERM_PORTS    8

/* Wide record of the model, one value per word */
#define MS_WR_DIAG       0
#define MS_WR_RECIP      8
#define MS_WR_LZ         16
#define MS_WR_PERM       24
#define MS_WR_EXP        32
#define MS_WR_SIG2       33
#define MS_WR_NOISE      34
#define MS_WR_OFF        36
#define MS_WR_WORDS      96

/* R record bit positions */
#define MS_RR_DIAG       0
#define MS_RR_OFF        64
#define MS_RR_RECIP      256
#define MS_RR_LZ         320
#define MS_RR_PERM       336
#define MS_RR_EXP        344
#define MS_RR_SIG2       352
#define MS_RR_NOISE      384

/* 8-layer R record bit positions, N above 4 */
#define MS_RR8_WORDS     64
#define MS_RR8_DIAG      0
#define MS_RR8_OFF       128
#define MS_RR8_RECIP     1024
#define MS_RR8_LZ        1152
#define MS_RR8_PERM      1184
#define MS_RR8_PERM_W    3
#define MS_RR8_EXP       1208
#define MS_RR8_SIG2      1216
#define MS_RR8_NOISE     1248

/* Context tile by N: R records, then y' records from the offset */
#define MS_CTX_TILE      6144
#define MS_CTX_YREC      768
#define MS_CTX_YWORDS    8
#define MS_CTX8_TILE     13824
#define MS_CTX8_YREC     3072
#define MS_CTX8_YWORDS   16

/* Noise word fields */
#define MS_NW_SIGMA_MASK 0xFFFFu
#define MS_NW_IMANT_LSB  16
#define MS_NW_IMANT_MASK 0x7FFu
#define MS_NW_IEXP_LSB   27
#define MS_NW_IEXP_MASK  0x1Fu

/* --------------------------------------------------------------------------
 * Integer arithmetic of the contract
 * -------------------------------------------------------------------------- */
static inline int64_t ms_asr(int64_t v, int s)
{
    if (s <= 0)
        return v;
    if (s > 62)
        return v < 0 ? -1 : 0;
    return v >= 0 ? (v >> s) : ~((~v) >> s);
}

static inline int64_t ms_rnd(int64_t v, int s)
{
    if (s <= 0)
        return v;
    return ms_asr(v + ((int64_t)1 << (s - 1)), s);
}

static inline int64_t ms_sat(int64_t v, int w)
{
    int64_t hi = ((int64_t)1 << (w - 1)) - 1;
    int64_t lo = -((int64_t)1 << (w - 1));
    return v > hi ? hi : (v < lo ? lo : v);
}

static inline int ms_fits(int64_t v, int w)
{
    return ms_sat(v, w) == v;
}

static inline int ms_sext(uint32_t v, int w)
{
    uint32_t m = (uint32_t)1 << (w - 1);
    v &= (w == 32) ? 0xFFFFFFFFu : ((m << 1) - 1);
    return (int)((int64_t)(v ^ m) - (int64_t)m);
}

/* Record fields */
static inline uint32_t ms_get(const unsigned int *rec, int lsb, int w)
{
    uint64_t lo = rec[lsb / 32];
    uint64_t hi = (lsb / 32 + 1 < 16) ? rec[lsb / 32 + 1] : 0;
    uint64_t v = ((hi << 32) | lo) >> (lsb % 32);
    return (uint32_t)(v & ((w == 32) ? 0xFFFFFFFFull : ((1ull << w) - 1)));
}

/* Field of a record of any length */
static inline uint32_t ms_get_long(const unsigned int *rec, int words, int lsb,
                                   int w)
{
    uint64_t lo = rec[lsb / 32];
    uint64_t hi = (lsb / 32 + 1 < words) ? rec[lsb / 32 + 1] : 0;
    uint64_t v = ((hi << 32) | lo) >> (lsb % 32);
    return (uint32_t)(v & ((w == 32) ? 0xFFFFFFFFull : ((1ull << w) - 1)));
}

static inline void ms_put(unsigned int *rec, int lsb, int w, uint32_t v)
{
    int b;
    for (b = 0; b < w; b++) {
        int p = lsb + b;
        unsigned int bit = (v >> b) & 1u;
        rec[p / 32] = (rec[p / 32] & ~(1u << (p % 32))) | (bit << (p % 32));
    }
}

static inline int ms_pam_of(int mod)
{
    return 2 << (mod & 3);
}

/* --------------------------------------------------------------------------
 * Shared model state
 * -------------------------------------------------------------------------- */
void ms_model_invariant_fail(const char *fmt, ...);

/* Unpacked R record of up to eight layers */
typedef struct {
    int diag[MS_MAX_LAYERS];
    int off_re[MS_MAX_LAYERS][MS_MAX_LAYERS];
    int off_im[MS_MAX_LAYERS][MS_MAX_LAYERS];
    int recip[MS_MAX_LAYERS];
    int lz[MS_MAX_LAYERS];
    int perm[MS_MAX_LAYERS];
    int exp;
    int sig2;
    uint32_t noise;
} ms_rrec_t;

void ms_model_unpack_rrec(const unsigned int *rrec, ms_rrec_t *r);
void ms_model_pack_rrec(const ms_rrec_t *r, unsigned int *rrec);
void ms_model_unpack_wrec(const unsigned int *wrec, ms_rrec_t *r);
void ms_model_pack_wrec(const ms_rrec_t *r, unsigned int *wrec);

/* Memory R record by N (16 or 64 words, the words above the record zero)
 * and the context layout by N */
int  ms_record_words(int n);
void ms_record_pack(int n, const ms_rrec_t *r, unsigned int *rrec);
void ms_record_unpack(int n, const unsigned int *rrec, ms_rrec_t *r);
void ms_context_layout(int n, int *tile_bytes, int *yrec_offset,
                       int *yrec_words);

/* --------------------------------------------------------------------------
 * Stage cores on unpacked records and wide arrays
 *
 * qh holds entry (k, m) at qh[2 (16 k + m)], q2h entry (k, j) at
 * q2h[2 (8 k + j)], yp 16 levels, x symbol of slot q at level l in
 * x[16 q + l], la, llr, clipf and missf 64 entries at 8 k + b.
 * -------------------------------------------------------------------------- */
int  ms_qr_core(int n, int m, int mod, const int *h, unsigned int noise,
                int root, ms_rrec_t *rr, int *qh, int *q2h);
void ms_rot_core(int n, int m, const ms_rrec_t *rr, const int *qh,
                 const int *y, int *yp);
int  ms_leaves_core(int n, int mod, const int *span);
int  ms_search_core(int n, int mod, const int *span, const ms_rrec_t *rr,
                    const int *yp, int *x, unsigned int *dist, int *ok);
int  ms_search_root_core(int n, int mod, const int *span,
                         const ms_rrec_t *rr, const int *yp, int *x,
                         unsigned int *dist, int *ok);
void ms_llr_core(int n, int mod, int clip, const ms_rrec_t *rr, const int *x,
                 const unsigned int *dist, const int *ok, const int *la,
                 int *llr, int *clipf, int *missf);
void ms_llr_permute_core(int n, int mod, int clip, const ms_rrec_t *rr,
                         const int *x, const unsigned int *dist,
                         const int *ok, const int *la, int *llr, int *clipf,
                         int *missf);

/* --------------------------------------------------------------------------
 * Search and LLR steps shared by both modes
 * -------------------------------------------------------------------------- */
int ms_gray_bit(int pam, int x, int j);

/* Slot symbols between the wide and the 8-level layouts */
void ms_x_to_narrow(const int *wide, int *x, int slots);
void ms_x_to_wide(const int *x, int *wide, int slots);

/* Searches the 64 slots with rank[q][l]; checks the invariants */
int ms_search_ranks(int n, int mod, int leaves,
                    const int (*rank)[MS_MAX_LEVELS], const ms_rrec_t *rr,
                    const int *yp, int *x, unsigned int *dist, int *ok);

/* Per-bit minima, index 8 k + b by position or by codeword layer */
typedef struct {
    int64_t min0[MS_MAX_LLRS];
    int64_t min1[MS_MAX_LLRS];
    int have0[MS_MAX_LLRS];
    int have1[MS_MAX_LLRS];
} ms_minima_t;

void ms_llr_minima_reset(ms_minima_t *mn);
void ms_llr_minima(int n, int mod, const ms_rrec_t *rr, const int *x,
                   const unsigned int *dist, const int *ok, const int *la,
                   int by_layer, ms_minima_t *mn);
void ms_llr_finish(int n, int mod, int clip, const ms_rrec_t *rr,
                   const int *layer, const int *la, const ms_minima_t *mn,
                   int *llr, int *clipf, int *missf);

/* Layer-permutation checks of the model's own decompositions and LLRs */
void ms_permute_check_records(int n, const ms_rrec_t *rr);
int  ms_permute_check_missing(int n, int mod, const int *missf);

#endif
