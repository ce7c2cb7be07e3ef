// ============================================================================
// ms_span_level.v : one real search level across the path lanes
// ============================================================================

module ms_span_level #(
    parameter ACC_DELAY = 0,
    parameter LANES     = 8
) (
    clk,
    rst_n,
    in_valid,
    in_active,
    in_mod,
    in_diag,
    in_recip,
    in_lz,
    in_e,
    in_rank,
    in_dist,
    out_x,
    out_dist
);

  `include "ms_defs.vh"

  // in_e and the vector fields are taken at stage 0, in_rank at stage
  // MS_LEVEL_RANK_LAT and in_dist at stage MS_LEVEL_DIST_LAT + ACC_DELAY.
  localparam LAST_STAGE = MS_LEVEL_DIST_LAT + ACC_DELAY + 1;
  localparam [MS_DIST_W-1:0] DIST_MAX = {MS_DIST_W{1'b1}};

  // Shift amounts of eps, from its rounding point 21 - lz
  localparam SHIFT_W = 6;
  localparam [SHIFT_W-1:0] ROUND_SHIFT = 20;
  localparam [SHIFT_W-1:0] INT_SHIFT = 31;

  // Arithmetic widths. e enters eps as sat20(e), cut into a signed high part
  // and LOW_W low bits. diff saturates for every r and x once e leaves 22
  // bits, so e is carried to the distance stage as sat22(e).
  localparam ES_W = 20;
  localparam E_CARRY_W = 22;
  localparam LOW_W = 10;
  localparam HIGH_W = ES_W - LOW_W + MS_RECIP_W;
  localparam LOW_PROD_W = LOW_W + MS_RECIP_W + 1;
  localparam SUM_W = HIGH_W + 1;
  localparam SHIFTED_W = SUM_W + LOW_W;
  localparam EPS_INT_W = MS_EPS_W - MS_EPS_FRAC;
  localparam RX_W = MS_R_W + MS_SYM_X_W + 1;
  localparam DIFF_WIDE_W = E_CARRY_W + 1;
  localparam SQUARE_W = 2 * MS_DIFF_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_active;
  input wire [MS_D_MOD_W-1:0] in_mod;
  input wire [MS_R_W-1:0] in_diag;
  input wire [MS_RECIP_W-1:0] in_recip;
  input wire [MS_LZ_W-1:0] in_lz;
  input wire [LANES*MS_E_W-1:0] in_e;
  input wire [LANES*MS_SPAN_RANK_W-1:0] in_rank;
  input wire [LANES*MS_DIST_W-1:0] in_dist;
  output wire [LANES*MS_SYM_X_W-1:0] out_x;
  output wire [LANES*MS_DIST_W-1:0] out_dist;

  // --------------------------------------------------------------------------
  // Stage valids
  // --------------------------------------------------------------------------
  reg [LAST_STAGE-1:1] level_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid_q <= {(LAST_STAGE - 1) {1'b0}};
    end else begin
      level_valid_q <= {level_valid_q[LAST_STAGE-2:1], in_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Vector fields
  // --------------------------------------------------------------------------
  reg                  level_active_s1;
  reg                  level_active_s2;
  reg                  level_active_s3;
  reg                  level_active_s4;
  reg                  level_active_s5;
  reg                  level_active_s6;
  reg                  level_active_s7;
  reg [MS_D_MOD_W-1:0] level_mod_s1;
  reg [MS_D_MOD_W-1:0] level_mod_s2;
  reg [MS_D_MOD_W-1:0] level_mod_s3;
  reg [MS_D_MOD_W-1:0] level_mod_s4;
  reg [    MS_R_W-1:0] level_diag_s1;
  reg [    MS_R_W-1:0] level_diag_s2;
  reg [    MS_R_W-1:0] level_diag_s3;
  reg [    MS_R_W-1:0] level_diag_s4;
  reg [    MS_R_W-1:0] level_diag_s5;
  reg [MS_RECIP_W-1:0] level_recip_s1;
  reg [   MS_LZ_W-1:0] level_lz_s1;
  reg [   MS_LZ_W-1:0] level_lz_s2;
  reg [   MS_LZ_W-1:0] level_lz_s3;

  always @(posedge clk) begin
    if (in_valid) begin
      level_active_s1 <= in_active;
      level_mod_s1    <= in_mod;
      level_diag_s1   <= in_diag;
      level_recip_s1  <= in_recip;
      level_lz_s1     <= in_lz;
    end
    if (level_valid_q[1]) begin
      level_active_s2 <= level_active_s1;
      level_mod_s2    <= level_mod_s1;
      level_diag_s2   <= level_diag_s1;
      level_lz_s2     <= level_lz_s1;
    end
    if (level_valid_q[2]) begin
      level_active_s3 <= level_active_s2;
      level_mod_s3    <= level_mod_s2;
      level_diag_s3   <= level_diag_s2;
      level_lz_s3     <= level_lz_s2;
    end
    if (level_valid_q[3]) begin
      level_active_s4 <= level_active_s3;
      level_mod_s4    <= level_mod_s3;
      level_diag_s4   <= level_diag_s3;
    end
    if (level_valid_q[4]) begin
      level_active_s5 <= level_active_s4;
      level_diag_s5   <= level_diag_s4;
    end
    if (level_valid_q[5]) begin
      level_active_s6 <= level_active_s5;
    end
    if (level_valid_q[6]) begin
      level_active_s7 <= level_active_s6;
    end
  end

  // Rounding point of eps and the shift to its integer part, from lz
  wire [   SHIFT_W-1:0] level_shift_s3;
  wire [LOW_PROD_W-1:0] level_round_s1;

  assign level_round_s1 = {{(LOW_PROD_W - 1) {1'b0}}, 1'b1}
      << (ROUND_SHIFT - {{(SHIFT_W - MS_LZ_W) {1'b0}}, level_lz_s1});
  assign level_shift_s3 = INT_SHIFT - {{(SHIFT_W - MS_LZ_W) {1'b0}}, level_lz_s3};

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane

      // Bits below the rounding point of eps and of the term are not read
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [      LOW_PROD_W-1:0] lane_low;
      wire signed [        SQUARE_W-1:0] lane_square;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [          MS_E_W-1:0] lane_e;
      wire signed [            ES_W-1:0] lane_e_low;
      wire signed [            ES_W-1:0] lane_e_sat;
      wire                               lane_es_fits;
      wire                               lane_carry_fits;
      wire                               lane_eps_fits;
      wire                               lane_diff_fits;
      wire signed [       E_CARRY_W-1:0] lane_e_mid;
      wire signed [       E_CARRY_W-1:0] lane_e_carry;
      wire signed [          HIGH_W-1:0] lane_high;
      wire signed [           SUM_W-1:0] lane_sum;
      wire signed [       SHIFTED_W-1:0] lane_shifted;
      wire        [       EPS_INT_W-1:0] lane_eps_int;
      wire        [      MS_SYM_X_W-1:0] lane_slice;
      wire signed [            RX_W-1:0] lane_rx;
      wire signed [     DIFF_WIDE_W-1:0] lane_e_wide;
      wire signed [     DIFF_WIDE_W-1:0] lane_rx_wide;
      wire signed [     DIFF_WIDE_W-1:0] lane_diff_wide;
      wire signed [       MS_DIFF_W-1:0] lane_diff_low;
      wire signed [       MS_DIFF_W-1:0] lane_diff;
      wire        [       MS_DIST_W+1:0] lane_square_acc;
      wire        [       MS_DIST_W+1:0] lane_dist_wide;

      reg signed  [       E_CARRY_W-1:0] lane_e_s1;
      reg signed  [       E_CARRY_W-1:0] lane_e_s2;
      reg signed  [       E_CARRY_W-1:0] lane_e_s3;
      reg signed  [       E_CARRY_W-1:0] lane_e_s4;
      reg signed  [       E_CARRY_W-1:0] lane_e_s5;
      reg signed  [       E_CARRY_W-1:0] lane_e_s6;
      reg signed  [            ES_W-1:0] lane_es_s1;
      reg signed  [          HIGH_W-1:0] lane_high_s2;
      reg         [LOW_PROD_W-LOW_W-1:0] lane_low_s2;
      reg signed  [           SUM_W-1:0] lane_sum_s3;
      reg         [       EPS_INT_W-1:0] lane_eps_s4;
      reg         [      MS_SYM_X_W-1:0] lane_x_s5;
      reg signed  [            RX_W-1:0] lane_rx_s6;
      reg signed  [       MS_DIFF_W-1:0] lane_diff_s7;
      reg         [       MS_DIST_W+1:0] lane_square_s8;
      reg         [       MS_DIST_W-1:0] lane_dist_q;

      assign lane_e = $signed(in_e[lane*MS_E_W+:MS_E_W]);

      // sat20(e) for eps and sat22(e) for diff
      assign lane_e_low = $signed(lane_e[ES_W-1:0]);
      assign lane_e_mid = $signed(lane_e[E_CARRY_W-1:0]);
      assign lane_es_fits = (&lane_e[MS_E_W-1:ES_W-1]) | ~(|lane_e[MS_E_W-1:ES_W-1]);
      assign lane_carry_fits = (&lane_e[MS_E_W-1:E_CARRY_W-1]) | ~(|lane_e[MS_E_W-1:E_CARRY_W-1]);
      assign lane_e_sat = lane_es_fits ? lane_e_low : $signed(
          {lane_e[MS_E_W-1], {(ES_W - 1) {~lane_e[MS_E_W-1]}}}
      );
      assign lane_e_carry = lane_carry_fits ? lane_e_mid : $signed(
          {lane_e[MS_E_W-1], {(E_CARRY_W - 1) {~lane_e[MS_E_W-1]}}}
      );

      // eps = sat16(rnd(sat20(e) recip, 21 - lz)). sat20(e) is cut into a
      // signed high part and LOW_W low bits, so that each product is at
      // most 16x16, and the rounding bit joins the low product. The sum
      // drops its low LOW_W bits, which lie below every shift.
      assign lane_high = $signed(lane_es_s1[ES_W-1:LOW_W]) * $signed({1'b0, level_recip_s1});
      assign lane_low = lane_es_s1[LOW_W-1:0] * level_recip_s1 + level_round_s1;

      // Only eps >> 10 is kept, the clamp of the sum shifted by 31 - lz
      assign lane_sum = $signed(
          {lane_high_s2[HIGH_W-1], lane_high_s2}
      ) + $signed(
          {{(SUM_W - LOW_PROD_W + LOW_W) {1'b0}}, lane_low_s2}
      );
      assign lane_shifted = $signed({lane_sum_s3, {LOW_W{1'b0}}}) >>> level_shift_s3;
      assign lane_eps_fits = (&lane_shifted[SHIFTED_W-1:EPS_INT_W-1])
          | ~(|lane_shifted[SHIFTED_W-1:EPS_INT_W-1]);
      assign lane_eps_int = lane_eps_fits ? lane_shifted[EPS_INT_W-1:0]
          : {lane_shifted[SHIFTED_W-1], {(EPS_INT_W - 1) {~lane_shifted[SHIFTED_W-1]}}};

      ms_span_slicer u_slicer (
          .mod (level_mod_s4),
          .eps_int(lane_eps_s4),
          .rank(in_rank[lane*MS_SPAN_RANK_W+:MS_SPAN_RANK_W]),
          .x   (lane_slice)
      );

      // diff = sat16(e - r x), product and subtraction in separate stages
      assign lane_rx = $signed({1'b0, level_diag_s5}) * $signed(lane_x_s5);
      assign lane_e_wide = $signed({lane_e_s6[E_CARRY_W-1], lane_e_s6});
      assign lane_rx_wide = $signed({lane_rx_s6[RX_W-1], lane_rx_s6});
      assign lane_diff_wide = lane_e_wide - lane_rx_wide;
      assign lane_diff_low = $signed(lane_diff_wide[MS_DIFF_W-1:0]);
      assign lane_diff_fits = (&lane_diff_wide[DIFF_WIDE_W-1:MS_DIFF_W-1])
          | ~(|lane_diff_wide[DIFF_WIDE_W-1:MS_DIFF_W-1]);
      assign lane_diff = lane_diff_fits ? lane_diff_low : $signed(
          {lane_diff_wide[DIFF_WIDE_W-1], {(MS_DIFF_W - 1) {~lane_diff_wide[DIFF_WIDE_W-1]}}}
      );

      // The term and the accumulation fold into one add on diff^2 >> 9,
      // min(2^20 - 1, (2 dist + 1 + (diff^2 >> 9)) >> 1), which equals the
      // distance rule because dist is never negative.
      assign lane_square = lane_diff_s7 * lane_diff_s7;

      always @(posedge clk) begin
        if (in_valid) begin
          lane_e_s1  <= lane_e_carry;
          lane_es_s1 <= lane_e_sat;
        end
        if (level_valid_q[1]) begin
          lane_e_s2    <= lane_e_s1;
          lane_high_s2 <= lane_high;
          lane_low_s2  <= lane_low[LOW_PROD_W-1:LOW_W];
        end
        if (level_valid_q[2]) begin
          lane_e_s3   <= lane_e_s2;
          lane_sum_s3 <= lane_sum;
        end
        if (level_valid_q[3]) begin
          lane_e_s4   <= lane_e_s3;
          lane_eps_s4 <= lane_eps_int;
        end
        if (level_valid_q[4]) begin
          lane_e_s5 <= lane_e_s4;
          lane_x_s5 <= level_active_s4 ? lane_slice : {MS_SYM_X_W{1'b0}};
        end
        if (level_valid_q[5]) begin
          lane_e_s6  <= lane_e_s5;
          lane_rx_s6 <= lane_rx;
        end
        if (level_valid_q[6]) begin
          lane_diff_s7 <= lane_diff;
        end
        if (level_valid_q[7]) begin
          lane_square_s8 <= level_active_s7 ?
              $unsigned(lane_square[SQUARE_W-2:MS_DIST_SHIFT-1]) : {(MS_DIST_W + 2) {1'b0}};
        end
      end

      // Second level of a layer adds one stage after the first
      if (ACC_DELAY > 0) begin : g_term_delay
        reg [MS_DIST_W+1:0] lane_square_s9;

        always @(posedge clk) begin
          if (level_valid_q[8]) begin
            lane_square_s9 <= lane_square_s8;
          end
        end

        assign lane_square_acc = lane_square_s9;
      end else begin : g_term_direct
        assign lane_square_acc = lane_square_s8;
      end

      assign lane_dist_wide = {1'b0, in_dist[lane*MS_DIST_W+:MS_DIST_W], 1'b1} + lane_square_acc;

      always @(posedge clk) begin
        if (level_valid_q[LAST_STAGE-1]) begin
          lane_dist_q <= lane_dist_wide[MS_DIST_W+1] ? DIST_MAX : lane_dist_wide[MS_DIST_W:1];
        end
      end

      assign out_x[lane*MS_SYM_X_W+:MS_SYM_X_W]  = lane_x_s5;
      assign out_dist[lane*MS_DIST_W+:MS_DIST_W] = lane_dist_q;

    end
  endgenerate

endmodule
