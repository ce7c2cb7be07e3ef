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
 * Stage functions, also exported through DPI-C
 *
 * Complex values are stored as pairs of ints, real part first.
 * h      : M by N channel, entry (m, n) at h[2 (m N + n)], 16-bit parts
 * noise  : the RB's noise word
 * rrec   : R record, 16 words of 32 bits
 * qh     : Q^H, entry (k, m) at qh[2 (8 k + m)], Q1.14 parts
 * y      : received vector, port m at y[2 m], 16-bit parts
 * yp     : eight real levels of y'
 * x      : symbol of slot q at level l in x[8 q + l] (odd integers, 0 when
 *          the level is unused)
 * dist   : 20-bit distance per slot, ok: slot below the leaf count
 * span   : SPAN bytes of levels 0 to 7
 * la     : a-priori LLRs in codeword layer and bit order of the positions
 * llr    : extrinsic LLRs of position k, bit b at llr[8 k + b]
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

/* --------------------------------------------------------------------------
 * Whole-job model over a sparse byte memory
 * -------------------------------------------------------------------------- */
void ms_model_mem_reset(void);
void ms_model_mem_write(uint64_t addr, int byte);
int  ms_model_mem_read(uint64_t addr);
void ms_model_set_build(int iterative);
void ms_model_read_error(uint64_t addr, int resp);
int  ms_model_run_job(int ring, int slot, int index, uint64_t desc_addr,
                      uint64_t cmpl_addr);
int  ms_model_invariant_errors(void);

#ifdef __cplusplus
}
#endif

#endif
