/* ==========================================================================
 * ms_model.h : bit-exact reference model of muleshoe-lsd
 * ========================================================================== */
#ifndef MS_MODEL_H
#define MS_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* --------------------------------------------------------------------------
 * Stage functions of up to 4 layers and 8 ports on the 512-bit R record,
 * also exported through DPI-C
 *
 * Complex values are stored as pairs of ints, real part first.
 * h      : M by N channel, entry (m, n) at h[2 (m N + n)], 16-bit parts
 * noise  : the RB's noise word
 * rrec   : R record, 16 words of 32 bits
 * qh     : Q^H, entry (k, m) at qh[2 (8 k + m)], Q1.14 parts
 * q2h    : sigma-row block of Q^H, entry (k, j) at q2h[2 (4 k + j)], Q1.14
 * y      : received vector, port m at y[2 m], 16-bit parts
 * yp     : eight real levels of y'
 * x      : symbol of slot q at level l in x[8 q + l] (odd integers, 0 when
 *          the level is unused)
 * dist   : 20-bit distance per slot, ok: slot below the leaf count
 * span   : SPAN bytes of levels 0 to 7
 * la     : a-priori LLRs, codeword layer n (not position), bit b at
 *          la[8 n + b], Q5.2; pass zeros in the uplink build
 * llr    : extrinsic LLRs of position k, bit b at llr[8 k + b]
 * clipf  : clip flag per LLR, missf: miss flag per LLR, same index
 *
 * Array sizes: h 64, rrec 16, qh 64, q2h 32, y 16, yp 8, x 512, dist 64,
 * ok 64, span 8, la 32, llr 32, clipf 32, missf 32. ms_model_llr_permute
 * takes rrec 64, x 2048, dist 256 and ok 256.
 * -------------------------------------------------------------------------- */
int  ms_model_qr(int n, int m, int mod, const int *h, unsigned int noise,
                 unsigned int *rrec, int *qh);
void ms_model_qr_full(int n, int m, int mod, const int *h, unsigned int noise,
                      unsigned int *rrec, int *qh, int *q2h);
int  ms_model_recip(int r, int *lz);
int  ms_model_slice(int pam, int eps, int rank);
void ms_model_rot(int n, int m, const unsigned int *rrec, const int *qh,
                  const int *y, int *yp);
void ms_model_level(int pam, int r, int recip, int lz, int e, int rank,
                    unsigned int dist_in, int *x, unsigned int *dist_out);
int  ms_model_search(int n, int mod, const int *span, const unsigned int *rrec,
                     const int *yp, int *x, unsigned int *dist, int *ok);
void ms_model_llr(int n, int mod, int clip, const unsigned int *rrec,
                  const int *x, const unsigned int *dist, const int *ok,
                  const int *la, int *llr, int *clipf, int *missf);

/* Slicer front end: eps of one level in lattice units, 10 fraction bits */
int  ms_model_eps(int e, int recip, int lz);

/* QR, rotation, search and LLR of one vector; llr in codeword layer order,
 * layer n bit b at llr[8 n + b]; returns the leaf count */
int  ms_model_detect(int n, int m, int mod, const int *span, int clip,
                     const int *h, unsigned int noise, const int *y,
                     const int *la, int *llr);

/* Leaf count of a spanning vector, -1 when it fails the descriptor checks */
int  ms_model_leaves(int n, int mod, const int *span);

/* --------------------------------------------------------------------------
 * Stage functions up to 8 layers and 16 ports
 *
 * The same stages on wider arrays. The record is the model's own wide
 * record, not a memory format: 96 words of one value each, DIAG, RECIP,
 * LZ and PERM of layer k at words k, 8 + k, 16 + k and 24 + k, EXP at 32,
 * SIG2 at 33, NOISE at 34, and r_kj for k < j < 8 row by row from word 36,
 * real part first (r_01 at 36, r_02 at 38, ..., r_67 at 90).
 *
 * h      : M by N channel, entry (m, n) at h[2 (m N + n)], as above
 * wrec   : wide record, 96 words
 * qh     : Q^H, entry (k, m) at qh[2 (16 k + m)]
 * q2h    : sigma-row block, entry (k, j) at q2h[2 (8 k + j)]
 * y      : port m at y[2 m]
 * yp     : sixteen real levels of y'
 * x      : symbol of slot q at level l in x[16 q + l]
 * span   : SPAN bytes of levels 0 to 15
 * la     : codeword layer n bit b at la[8 n + b]
 * llr    : position k bit b at llr[8 k + b]; ms_model_detect_wide and
 *          ms_model_pack_wide give codeword layer order instead, the first
 *          as llr[8 n + b], the second packed as ms_pack writes a vector,
 *          layer n bit b at out[Q n + b]
 *
 * Array sizes: h 256, wrec 96, qh 256, q2h 128, y 32, yp 16, x 1024,
 * dist 64, ok 64, span 16, la 64, llr 64, clipf 64, missf 64, out 64.
 * ms_model_widen_rrec turns a 512-bit R record into the wide record.
 * -------------------------------------------------------------------------- */
int  ms_model_qr_wide(int n, int m, int mod, const int *h, unsigned int noise,
                      int root, unsigned int *wrec, int *qh, int *q2h);
void ms_model_rot_wide(int n, int m, const unsigned int *wrec, const int *qh,
                       const int *y, int *yp);
int  ms_model_leaves_wide(int n, int mod, const int *span);
int  ms_model_search_wide(int n, int mod, const int *span,
                          const unsigned int *wrec, const int *yp, int *x,
                          unsigned int *dist, int *ok);
void ms_model_llr_wide(int n, int mod, int clip, const unsigned int *wrec,
                       const int *x, const unsigned int *dist, const int *ok,
                       const int *la, int *llr, int *clipf, int *missf);
void ms_model_pack_wide(int n, int mod, const unsigned int *wrec,
                        const int *llr, int *out);
int  ms_model_detect_wide(int n, int m, int mod, const int *span, int clip,
                          const int *h, unsigned int noise, const int *y,
                          const int *la, int *llr);
void ms_model_widen_rrec(const unsigned int *rrec, unsigned int *wrec);

/* --------------------------------------------------------------------------
 * R record of a subcarrier in the memory format by N
 *
 * rrec holds 64 words: the 512-bit record in words 0 to 15 for N up to 4,
 * the 2,048-bit 8-layer record for N above 4, and zero in every word above
 * the record. ms_model_qr_record decomposes as ms_model_qr_wide (h, qh and
 * q2h in the wide layouts, root -1 for the normal mode) and packs the
 * record. ms_model_pack_record and ms_model_unpack_record convert between
 * the wide record and the memory format.
 * -------------------------------------------------------------------------- */
int  ms_model_qr_record(int n, int m, int mod, const int *h,
                        unsigned int noise, int root, unsigned int *rrec,
                        int *qh, int *q2h);
void ms_model_pack_record(int n, const unsigned int *wrec, unsigned int *rrec);
void ms_model_unpack_record(int n, const unsigned int *rrec,
                            unsigned int *wrec);

/* --------------------------------------------------------------------------
 * Layer-permutation mode
 *
 * ms_model_qr_root keeps layer root for the last step (root -1 gives the
 * normal sorted QR) and returns as ms_model_qr. ms_model_search_root is one
 * pass with the root cross on levels 2N - 1 and 2N - 2 and the spans of the
 * lower levels. ms_model_llr_permute merges the N passes of one vector:
 * rrec holds pass p at 16 p, x at 512 p, dist and ok at 64 p, and llr,
 * clipf and missf are in codeword layer order. ms_model_detect_permute runs
 * one vector whole and returns the leaves per pass, and
 * ms_model_leaves_permute gives that count or -1 when the spans fail the
 * descriptor checks of the mode.
 * -------------------------------------------------------------------------- */
int  ms_model_qr_root(int n, int m, int mod, const int *h, unsigned int noise,
                      int root, unsigned int *rrec, int *qh);
int  ms_model_qr_root_full(int n, int m, int mod, const int *h,
                           unsigned int noise, int root, unsigned int *rrec,
                           int *qh, int *q2h);
int  ms_model_search_root(int n, int mod, const int *span,
                          const unsigned int *rrec, const int *yp, int *x,
                          unsigned int *dist, int *ok);
void ms_model_llr_permute(int n, int mod, int clip, const unsigned int *rrec,
                          const int *x, const unsigned int *dist,
                          const int *ok, const int *la, int *llr, int *clipf,
                          int *missf);
int  ms_model_detect_permute(int n, int m, int mod, const int *span, int clip,
                             const int *h, unsigned int noise, const int *y,
                             const int *la, int *llr);
int  ms_model_leaves_permute(int n, int mod, const int *span);

/* Vectors of the mode run by ms_model_detect_permute or a job since the last
 * reset, st[0], and their bits without a counter-hypothesis, st[1] */
void ms_model_permute_stats(unsigned int *st);
void ms_model_permute_reset(void);

/* --------------------------------------------------------------------------
 * Invariants and the transmitted-symbol check
 *
 * ms_model_set_truth gives the transmitted odd symbols of the next vectors
 * per codeword layer n: real part at truth[2 n + 1], imaginary part at
 * truth[2 n], 8 levels (16 for ms_model_set_truth_wide). While it is set,
 * every search (each pass of the layer-permutation mode included) also
 * evaluates the transmitted leaf.
 * ms_model_truth_stats fills st[0..5]: searches checked, searches whose
 * transmitted leaf saturated the distance, searches with a saturated
 * difference on that path, searches with e beyond 20 bits on that path,
 * searches whose list holds the transmitted leaf, largest transmitted leaf
 * distance seen. ms_model_truth_reset clears them.
 * -------------------------------------------------------------------------- */
int  ms_model_invariant_errors(void);
void ms_model_invariant_reset(void);
void ms_model_set_truth(const int *truth);
void ms_model_set_truth_wide(const int *truth);
void ms_model_clear_truth(void);
void ms_model_truth_stats(unsigned int *st);
void ms_model_truth_reset(void);

/* Saturation counts since the last reset, st[0..4]: y' levels of
 * ms_model_rot, then over every level of every slot searched: e beyond 20
 * bits, eps beyond 16 bits, difference beyond 16 bits, distances that
 * reached 2^20 - 1 */
void ms_model_sat_stats(unsigned int *st);
void ms_model_sat_reset(void);

/* Largest magnitude of a CORDIC word since the last reset */
unsigned int ms_model_qr_peak(void);
void ms_model_qr_peak_reset(void);

/* --------------------------------------------------------------------------
 * Whole-job model over a sparse byte memory
 *
 * Unwritten bytes read as zero. ms_model_read_error marks the 32-byte beat
 * holding addr (resp 2 SLVERR, 3 DECERR, 0 clears the mark).
 * ms_model_run_job returns the completion status, -1 when the descriptor
 * fetch itself hits a marked beat (no record is written) and -2 when the
 * a-priori stream runs out of beats.
 * -------------------------------------------------------------------------- */
void ms_model_mem_reset(void);
void ms_model_mem_write(uint64_t addr, int byte);
int  ms_model_mem_read(uint64_t addr);
void ms_model_set_build(int iterative);
/* Largest N and M that the descriptor check accepts, 4 and 8 unless set;
 * returns 0 and keeps them for a pair beyond 8 layers or 16 ports */
int  ms_model_set_job_limits(int layers, int ports);
void ms_model_read_error(uint64_t addr, int resp);
int  ms_model_run_job(int ring, int slot, int index, uint64_t desc_addr,
                      uint64_t cmpl_addr);

/* Last job: record (8 words), bytes it wrote, error bursts of its reads */
void ms_model_job_record(unsigned int *rec);
int  ms_model_job_wrote(uint64_t addr);
int  ms_model_job_fail_tile(void);
/* Clip and miss counts of one vector of the last job; 0 when not run */
int  ms_model_job_vector_counts(int tile, int vector, int *clipped,
                                int *missing);
int  ms_model_job_err_count(void);
void ms_model_job_err_burst(int i, uint64_t *addr, int *resp);

/* A-priori input and extrinsic output streams of the iterative build.
 * A beat is lo (LLRs 0 to 3), hi (LLRs 4 to 7) and TLAST. ms_model_apri_tell
 * gives the position of the next beat a job takes, and ms_model_apri_seek
 * returns there, so a job can run again on the same frames. */
void ms_model_apri_reset(void);
void ms_model_apri_push(unsigned int lo, unsigned int hi, int last);
int  ms_model_apri_left(void);
int  ms_model_apri_tell(void);
void ms_model_apri_seek(int position);
void ms_model_extr_reset(void);
int  ms_model_extr_count(void);
int  ms_model_extr_pop(unsigned int *beat);

#ifdef __cplusplus
}
#endif

#endif
