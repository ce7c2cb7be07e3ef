// ============================================================================
// ms_model_dpi.svh : DPI-C imports of the reference model
// ============================================================================
`ifndef MS_MODEL_DPI_SVH
`define MS_MODEL_DPI_SVH

// ----------------------------------------------------------------------------
// Stage functions
// ----------------------------------------------------------------------------
import "DPI-C" function int ms_model_qr(
  input  int          n,
  input  int          m,
  input  int          modulation,
  input  int          h         [64],
  input  int unsigned noise,
  output int unsigned rrec      [16],
  output int          qh        [64]
);

import "DPI-C" function void ms_model_qr_full(
  input  int          n,
  input  int          m,
  input  int          modulation,
  input  int          h         [64],
  input  int unsigned noise,
  output int unsigned rrec      [16],
  output int          qh        [64],
  output int          q2h       [32]
);

import "DPI-C" function int ms_model_recip(
  input  int r,
  output int lz
);

import "DPI-C" function int ms_model_slice(
  input int pam,
  input int eps,
  input int rank
);

import "DPI-C" function int ms_model_eps(
  input int e,
  input int recip,
  input int lz
);

import "DPI-C" function void ms_model_rot(
  input  int          n,
  input  int          m,
  input  int unsigned rrec[16],
  input  int          qh  [64],
  input  int          y   [16],
  output int          yp  [ 8]
);

import "DPI-C" function void ms_model_level(
  input  int          pam,
  input  int          r,
  input  int          recip,
  input  int          lz,
  input  int          e,
  input  int          rank,
  input  int unsigned dist_in,
  output int          x,
  output int unsigned dist_out
);

import "DPI-C" function int ms_model_search(
  input  int          n,
  input  int          modulation,
  input  int          span      [  8],
  input  int unsigned rrec      [ 16],
  input  int          yp        [  8],
  output int          x         [512],
  output int unsigned distance  [ 64],
  output int          ok        [ 64]
);

import "DPI-C" function void ms_model_llr(
  input  int          n,
  input  int          modulation,
  input  int          clip,
  input  int unsigned rrec      [ 16],
  input  int          x         [512],
  input  int unsigned distance  [ 64],
  input  int          ok        [ 64],
  input  int          la        [ 32],
  output int          llr       [ 32],
  output int          clipf     [ 32],
  output int          missf     [ 32]
);

import "DPI-C" function int ms_model_detect(
  input  int          n,
  input  int          m,
  input  int          modulation,
  input  int          span      [ 8],
  input  int          clip,
  input  int          h         [64],
  input  int unsigned noise,
  input  int          y         [16],
  input  int          la        [32],
  output int          llr       [32]
);

import "DPI-C" function int ms_model_leaves(
  input int n,
  input int modulation,
  input int span[8]
);

// ----------------------------------------------------------------------------
// Stage functions up to 8 layers and 16 ports
// ----------------------------------------------------------------------------
import "DPI-C" function int ms_model_qr_wide(
  input  int          n,
  input  int          m,
  input  int          modulation,
  input  int          h         [256],
  input  int unsigned noise,
  input  int          root,
  output int unsigned wrec      [ 96],
  output int          qh        [256],
  output int          q2h       [128]
);

import "DPI-C" function void ms_model_rot_wide(
  input  int          n,
  input  int          m,
  input  int unsigned wrec[ 96],
  input  int          qh  [256],
  input  int          y   [ 32],
  output int          yp  [ 16]
);

import "DPI-C" function int ms_model_leaves_wide(
  input int n,
  input int modulation,
  input int span[16]
);

import "DPI-C" function int ms_model_search_wide(
  input  int          n,
  input  int          modulation,
  input  int          span      [  16],
  input  int unsigned wrec      [  96],
  input  int          yp        [  16],
  output int          x         [1024],
  output int unsigned distance  [  64],
  output int          ok        [  64]
);

import "DPI-C" function void ms_model_llr_wide(
  input  int          n,
  input  int          modulation,
  input  int          clip,
  input  int unsigned wrec      [  96],
  input  int          x         [1024],
  input  int unsigned distance  [  64],
  input  int          ok        [  64],
  input  int          la        [  64],
  output int          llr       [  64],
  output int          clipf     [  64],
  output int          missf     [  64]
);

import "DPI-C" function void ms_model_pack_wide(
  input  int          n,
  input  int          modulation,
  input  int unsigned wrec[96],
  input  int          llr [64],
  output int          out [64]
);

import "DPI-C" function int ms_model_detect_wide(
  input  int          n,
  input  int          m,
  input  int          modulation,
  input  int          span      [ 16],
  input  int          clip,
  input  int          h         [256],
  input  int unsigned noise,
  input  int          y         [ 32],
  input  int          la        [ 64],
  output int          llr       [ 64]
);

import "DPI-C" function void ms_model_widen_rrec(
  input  int unsigned rrec[16],
  output int unsigned wrec[96]
);

// ----------------------------------------------------------------------------
// R record in the memory format by N
// ----------------------------------------------------------------------------
import "DPI-C" function int ms_model_qr_record(
  input  int          n,
  input  int          m,
  input  int          modulation,
  input  int          h         [256],
  input  int unsigned noise,
  input  int          root,
  output int unsigned rrec      [ 64],
  output int          qh        [256],
  output int          q2h       [128]
);

import "DPI-C" function void ms_model_pack_record(
  input  int          n,
  input  int unsigned wrec[96],
  output int unsigned rrec[64]
);

import "DPI-C" function void ms_model_unpack_record(
  input  int          n,
  input  int unsigned rrec[64],
  output int unsigned wrec[96]
);

// ----------------------------------------------------------------------------
// Layer-permutation mode
// ----------------------------------------------------------------------------
import "DPI-C" function int ms_model_qr_root(
  input  int          n,
  input  int          m,
  input  int          modulation,
  input  int          h         [64],
  input  int unsigned noise,
  input  int          root,
  output int unsigned rrec      [16],
  output int          qh        [64]
);

import "DPI-C" function int ms_model_qr_root_full(
  input  int          n,
  input  int          m,
  input  int          modulation,
  input  int          h         [64],
  input  int unsigned noise,
  input  int          root,
  output int unsigned rrec      [16],
  output int          qh        [64],
  output int          q2h       [32]
);

import "DPI-C" function int ms_model_search_root(
  input  int          n,
  input  int          modulation,
  input  int          span      [  8],
  input  int unsigned rrec      [ 16],
  input  int          yp        [  8],
  output int          x         [512],
  output int unsigned distance  [ 64],
  output int          ok        [ 64]
);

import "DPI-C" function void ms_model_llr_permute(
  input  int          n,
  input  int          modulation,
  input  int          clip,
  input  int unsigned rrec      [  64],
  input  int          x         [2048],
  input  int unsigned distance  [ 256],
  input  int          ok        [ 256],
  input  int          la        [  32],
  output int          llr       [  32],
  output int          clipf     [  32],
  output int          missf     [  32]
);

import "DPI-C" function int ms_model_detect_permute(
  input  int          n,
  input  int          m,
  input  int          modulation,
  input  int          span      [ 8],
  input  int          clip,
  input  int          h         [64],
  input  int unsigned noise,
  input  int          y         [16],
  input  int          la        [32],
  output int          llr       [32]
);

import "DPI-C" function int ms_model_leaves_permute(
  input int n,
  input int modulation,
  input int span[8]
);

import "DPI-C" function void ms_model_permute_stats(output int unsigned st[2]);
import "DPI-C" function void ms_model_permute_reset();

// ----------------------------------------------------------------------------
// Invariants and the transmitted leaf
// ----------------------------------------------------------------------------
import "DPI-C" function int ms_model_invariant_errors();
import "DPI-C" function void ms_model_invariant_reset();
import "DPI-C" function void ms_model_set_truth(input int truth[8]);
import "DPI-C" function void ms_model_set_truth_wide(input int truth[16]);
import "DPI-C" function void ms_model_clear_truth();
import "DPI-C" function void ms_model_truth_stats(output int unsigned st[6]);
import "DPI-C" function void ms_model_truth_reset();
import "DPI-C" function void ms_model_sat_stats(output int unsigned st[5]);
import "DPI-C" function void ms_model_sat_reset();
import "DPI-C" function int unsigned ms_model_qr_peak();
import "DPI-C" function void ms_model_qr_peak_reset();

// ----------------------------------------------------------------------------
// Memory and jobs
// ----------------------------------------------------------------------------
import "DPI-C" function void ms_model_mem_reset();

import "DPI-C" function void ms_model_mem_write(
  input longint unsigned addr,
  input int              data
);

import "DPI-C" function int ms_model_mem_read(input longint unsigned addr);

import "DPI-C" function void ms_model_set_build(input int iterative);

import "DPI-C" function int ms_model_set_job_limits(
  input int layers,
  input int ports
);

import "DPI-C" function void ms_model_read_error(
  input longint unsigned addr,
  input int              resp
);

import "DPI-C" function int ms_model_run_job(
  input int              ring,
  input int              slot,
  input int              index,
  input longint unsigned desc_addr,
  input longint unsigned cmpl_addr
);

import "DPI-C" function void ms_model_job_record(output int unsigned rec[8]);
import "DPI-C" function int ms_model_job_wrote(input longint unsigned addr);
import "DPI-C" function int ms_model_job_fail_tile();

import "DPI-C" function int ms_model_job_vector_counts(
  input  int tile,
  input  int vector,
  output int clipped,
  output int missing
);
import "DPI-C" function int ms_model_job_err_count();

import "DPI-C" function void ms_model_job_err_burst(
  input  int              i,
  output longint unsigned addr,
  output int              resp
);

// ----------------------------------------------------------------------------
// Streams
// ----------------------------------------------------------------------------
import "DPI-C" function void ms_model_apri_reset();

import "DPI-C" function void ms_model_apri_push(
  input int unsigned lo,
  input int unsigned hi,
  input int          last
);

import "DPI-C" function int ms_model_apri_left();
import "DPI-C" function int ms_model_apri_tell();
import "DPI-C" function void ms_model_apri_seek(input int position);
import "DPI-C" function void ms_model_extr_reset();
import "DPI-C" function int ms_model_extr_count();
import "DPI-C" function int ms_model_extr_pop(output int unsigned beat[3]);

`endif
