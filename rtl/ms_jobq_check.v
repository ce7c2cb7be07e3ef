// ============================================================================
// ms_jobq_check.v : descriptor validity check, three stages
// ============================================================================

module ms_jobq_check #(
    parameter ITERATIVE = 0
) (
    clk,
    rst_n,
    check_desc,
    check_ring,
    check_ok
);

  `include "ms_defs.vh"

  localparam LEVELS = MS_MAX_LEVELS;
  localparam PAIRS = LEVELS / 2;
  localparam LOW_LEVELS = MS_HALF_LEVELS;
  localparam SPAN_W = 5;
  localparam PAIR_W = 2 * SPAN_W;
  localparam SAT_W = 7;
  localparam [SAT_W-1:0] LEAF_SAT = MS_MAX_LEAVES + 1;
  localparam [PAIR_W-1:0] PAIR_MAX = MS_MAX_LEAVES;
  localparam [2*SAT_W-1:0] QUAD_MAX = MS_MAX_LEAVES;
  localparam [MS_RB_W:0] RB_LIMIT = MS_MAX_RB;
  localparam M_FULL_W = MS_D_M_W + 1;
  localparam [MS_D_N_W-1:0] N_MAX = MS_JOB_MAX_LAYERS;
  localparam [M_FULL_W-1:0] M_MAX = MS_JOB_MAX_PORTS;
  localparam [MS_D_N_W-1:0] PERMUTE_N_MAX = MS_PART_LAYERS;
  localparam [M_FULL_W-1:0] PERMUTE_M_MAX = MS_PART_PORTS;
  localparam [MS_D_CLIP_W-1:0] CLIP_MAX = 127;
  localparam [SPAN_W-1:0] PAM_QPSK = 2;
  localparam LEVEL_W = MS_D_N_W + 1;
  localparam [MS_D_SPAN_W-1:0] SPAN_ONE = 1;
  localparam [SAT_W-1:0] LEAF_LIMIT = MS_MAX_LEAVES;

  // Largest product of the lower spans of a PERMUTE job, 64 / (P + 1)
  localparam [SAT_W-1:0] LOWER_LIMIT_QPSK = MS_MAX_LEAVES / (2 + 1);
  localparam [SAT_W-1:0] LOWER_LIMIT_QAM16 = MS_MAX_LEAVES / (4 + 1);
  localparam [SAT_W-1:0] LOWER_LIMIT_QAM64 = MS_MAX_LEAVES / (8 + 1);
  localparam [SAT_W-1:0] LOWER_LIMIT_QAM256 = MS_MAX_LEAVES / (16 + 1);

  input wire clk;
  input wire rst_n;
  input wire [MS_DESC_W-1:0] check_desc;
  input wire [MS_RING_W-1:0] check_ring;
  output wire check_ok;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  wire [MS_D_N_W-1:0] d_n = check_desc[MS_D_N_LSB+:MS_D_N_W];
  wire [M_FULL_W-1:0] d_m = {check_desc[MS_D_M_HI], check_desc[MS_D_M_LSB+:MS_D_M_W]};
  wire [MS_D_MOD_W-1:0] d_mod = check_desc[MS_D_MOD_LSB+:MS_D_MOD_W];
  wire [MS_D_CLIP_W-1:0] d_clip = check_desc[MS_D_CLIP_LSB+:MS_D_CLIP_W];
  wire [MS_RB_W-1:0] d_rb_start = check_desc[MS_D_RB_START_LSB+:MS_D_RB_START_W];
  wire [MS_RB_W-1:0] d_rb_count = check_desc[MS_D_RB_COUNT_LSB+:MS_D_RB_COUNT_W];
  wire d_spill = check_desc[MS_D_FLAG_SPILL];
  wire d_reload = check_desc[MS_D_FLAG_RELOAD];
  wire d_apriori = check_desc[MS_D_FLAG_APRIORI];
  wire d_stream = check_desc[MS_D_FLAG_STREAM];
  wire d_permute = check_desc[MS_D_FLAG_PERMUTE];

  // --------------------------------------------------------------------------
  // Shape, range and flags
  // --------------------------------------------------------------------------
  wire [M_FULL_W-1:0] d_n_wide = {{(M_FULL_W - MS_D_N_W) {1'b0}}, d_n};
  wire bad_shape = (d_n == 0) | (d_n > N_MAX) | (d_m < d_n_wide) | (d_m > M_MAX);
  wire [MS_RB_W:0] rb_end = {1'b0, d_rb_start} + {1'b0, d_rb_count};
  wire bad_range = (d_rb_count == 0) | (rb_end > RB_LIMIT);
  wire bad_clip = (d_clip == 0) | (d_clip > CLIP_MAX);

  wire bad_word_align = (check_desc[MS_D_Y_LO_LSB+:MS_WORD_OFS_W] != {MS_WORD_OFS_W{1'b0}}) |
                        (check_desc[MS_D_H_LO_LSB+:MS_WORD_OFS_W] != {MS_WORD_OFS_W{1'b0}}) |
                        (check_desc[MS_D_LLR_LO_LSB+:MS_WORD_OFS_W] != {MS_WORD_OFS_W{1'b0}}) |
                        (check_desc[MS_D_NOISE_LO_LSB+:MS_WORD_OFS_W] != {MS_WORD_OFS_W{1'b0}}) |
                        (check_desc[MS_D_Y_PITCH_LSB+:MS_WORD_OFS_W] != {MS_WORD_OFS_W{1'b0}}) |
                        (check_desc[MS_D_LLR_PITCH_LSB+:MS_WORD_OFS_W] != {MS_WORD_OFS_W{1'b0}});
  wire bad_ctx_align = (d_spill | d_reload) & (check_desc[MS_D_CTX_LO_LSB+:MS_CTX_ALIGN_W] != {MS_CTX_ALIGN_W{1'b0}});

  // A PERMUTE tile takes N parts of the decomposition store, so it keeps to
  // one part's shape
  wire bad_permute_shape = (d_n > PERMUTE_N_MAX) | (d_m > PERMUTE_M_MAX);

  wire iter_flags = d_spill | d_reload | d_apriori | d_stream;
  wire bad_flags = (d_spill & d_reload) |
                   ((ITERATIVE == 0) & iter_flags) |
                   ((check_ring != 0) & (d_apriori | d_stream)) |
                   (d_permute & (d_spill | d_reload | bad_permute_shape));

  // --------------------------------------------------------------------------
  // Spanning vector
  // --------------------------------------------------------------------------
  // Levels at or above 2N take the value 1, so they leave the product alone.
  // A level above 16 is already invalid and its low bits only feed a product
  // that no longer matters. Levels 8 to 15 sit in words 14 and 15.
  wire [SPAN_W-1:0] pam = PAM_QPSK << d_mod;
  wire [LEVEL_W-1:0] levels_used = {d_n, 1'b0};
  wire [MS_D_N_W-1:0] root_pair = d_n - 1'b1;

  wire [LEVELS-1:0] span_bad;
  wire [LEVELS-1:0] root_bad;
  wire [LEVELS*SPAN_W-1:0] span_term;
  wire [PAIRS*SAT_W-1:0] pair_sat;

  genvar l;
  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      localparam [MS_D_N_W-1:0] PAIR_ID = l / 2;
      localparam SPAN_POS = (l < LOW_LEVELS) ? MS_D_SPAN_LSB + l * MS_D_SPAN_W :
                                               MS_D_SPAN_HI_LSB + (l - LOW_LEVELS) * MS_D_SPAN_W;
      wire [MS_D_SPAN_W-1:0] span = check_desc[SPAN_POS+:MS_D_SPAN_W];
      wire used = (levels_used > l);
      wire root = (root_pair == PAIR_ID);
      assign span_bad[l] = used & ((span == 0) | (span > {{(MS_D_SPAN_W - SPAN_W) {1'b0}}, pam}));
      assign root_bad[l] = root & (span != SPAN_ONE);
      assign span_term[l*SPAN_W+:SPAN_W] = used ? span[SPAN_W-1:0] : {{(SPAN_W - 1) {1'b0}}, 1'b1};
    end

    for (l = 0; l < PAIRS; l = l + 1) begin : g_pair
      wire [PAIR_W-1:0] pair = span_term[2*l*SPAN_W+:SPAN_W] * span_term[(2*l+1)*SPAN_W+:SPAN_W];
      assign pair_sat[l*SAT_W+:SAT_W] = (pair > PAIR_MAX) ? LEAF_SAT : pair[SAT_W-1:0];
    end
  endgenerate

  // A PERMUTE job needs both root spans at 1, so once they pass, the product
  // over the used levels is the product below the root and only its limit
  // changes
  reg [SAT_W-1:0] lower_limit;
  wire [SAT_W-1:0] leaf_limit = d_permute ? lower_limit : LEAF_LIMIT;
  wire check_bad = bad_shape | bad_range | bad_clip | bad_word_align | bad_ctx_align | bad_flags |
                   (|span_bad) | (d_permute & (|root_bad));

  always @* begin
    case (d_mod)
      MS_MOD_QPSK:  lower_limit = LOWER_LIMIT_QPSK;
      MS_MOD_QAM16: lower_limit = LOWER_LIMIT_QAM16;
      MS_MOD_QAM64: lower_limit = LOWER_LIMIT_QAM64;
      default:      lower_limit = LOWER_LIMIT_QAM256;
    endcase
  end

  // --------------------------------------------------------------------------
  // Stage 1
  // --------------------------------------------------------------------------
  reg                   stage1_bad_q;
  reg [PAIRS*SAT_W-1:0] stage1_pair_q;
  reg [      SAT_W-1:0] stage1_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_bad_q   <= 1'b1;
      stage1_pair_q  <= {(PAIRS * SAT_W) {1'b0}};
      stage1_limit_q <= {SAT_W{1'b0}};
    end else begin
      stage1_bad_q   <= check_bad;
      stage1_pair_q  <= pair_sat;
      stage1_limit_q <= leaf_limit;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2
  // --------------------------------------------------------------------------
  // The four quads and the two products of eight levels share the stage.
  // Both multiplies are of saturated 7-bit values, far below one 16 by 16
  // multiply.
  function [SAT_W-1:0] leaf_product;
    input [SAT_W-1:0] a;
    input [SAT_W-1:0] b;
    reg [2*SAT_W-1:0] product;
    begin
      product      = a * b;
      leaf_product = (product > QUAD_MAX) ? LEAF_SAT : product[SAT_W-1:0];
    end
  endfunction

  wire [4*SAT_W-1:0] quad_sat;
  wire [2*SAT_W-1:0] half_sat;

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_quad
      assign quad_sat[q*SAT_W+:SAT_W] = leaf_product(
          stage1_pair_q[2*q*SAT_W+:SAT_W], stage1_pair_q[(2*q+1)*SAT_W+:SAT_W]
      );
    end

    for (q = 0; q < 2; q = q + 1) begin : g_half
      assign half_sat[q*SAT_W+:SAT_W] = leaf_product(
          quad_sat[2*q*SAT_W+:SAT_W], quad_sat[(2*q+1)*SAT_W+:SAT_W]
      );
    end
  endgenerate

  reg               stage2_bad_q;
  reg [2*SAT_W-1:0] stage2_half_q;
  reg [  SAT_W-1:0] stage2_limit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage2_bad_q   <= 1'b1;
      stage2_half_q  <= {(2 * SAT_W) {1'b0}};
      stage2_limit_q <= {SAT_W{1'b0}};
    end else begin
      stage2_bad_q   <= stage1_bad_q;
      stage2_half_q  <= half_sat;
      stage2_limit_q <= stage1_limit_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3
  // --------------------------------------------------------------------------
  wire [2*SAT_W-1:0] leaves = stage2_half_q[0+:SAT_W] * stage2_half_q[SAT_W+:SAT_W];

  reg stage3_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage3_ok_q <= 1'b0;
    end else begin
      stage3_ok_q <= ~stage2_bad_q & (leaves <= {{SAT_W{1'b0}}, stage2_limit_q});
    end
  end

  assign check_ok = stage3_ok_q;

endmodule
