// ============================================================================
// ms_span_cancel.v : interference cancellation for one layer
// ============================================================================

module ms_span_cancel #(
    parameter HIGHER = 1,
    parameter LANES  = 8
) (
    clk,
    rst_n,
    in_valid,
    in_x,
    in_off,
    in_base_real,
    in_base_imag,
    out_e_real,
    out_e_imag
);

  `include "ms_defs.vh"

  // in_x holds per lane the symbol pairs of the layers above, nearest layer
  // first, each with the imaginary level in 4:0 and the real level in 9:5.
  // in_off holds r_kj in the same order, and in_base the y' of the level or
  // a lane's partly cancelled value. The result comes two cycles later for
  // one layer above and three for more.
  localparam PAIR_W = 2 * MS_SYM_X_W;
  localparam TERM_W = MS_R_W + MS_SYM_X_W;
  localparam SUM_W = TERM_W + 2;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [HIGHER*LANES*PAIR_W-1:0] in_x;
  input wire [HIGHER*MS_RR_OFF_W-1:0] in_off;
  input wire [LANES*MS_E_W-1:0] in_base_real;
  input wire [LANES*MS_E_W-1:0] in_base_imag;
  output wire [LANES*MS_E_W-1:0] out_e_real;
  output wire [LANES*MS_E_W-1:0] out_e_imag;

  // --------------------------------------------------------------------------
  // Stage valids and levels
  // --------------------------------------------------------------------------
  reg cancel_valid_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid_s1 <= 1'b0;
    end else begin
      cancel_valid_s1 <= in_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  genvar lane;
  genvar layer;
  generate
    if (HIGHER > 1) begin : g_valid
      reg cancel_valid_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cancel_valid_s2 <= 1'b0;
        end else begin
          cancel_valid_s2 <= cancel_valid_s1;
        end
      end
    end

    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane

      wire signed [TERM_W-1:0] lane_term_real[0:HIGHER-1];
      wire signed [TERM_W-1:0] lane_term_imag[0:HIGHER-1];
      reg signed [TERM_W-1:0] lane_term_real_s1[0:HIGHER-1];
      reg signed [TERM_W-1:0] lane_term_imag_s1[0:HIGHER-1];
      reg signed [MS_E_W-1:0] lane_base_real_s1;
      reg signed [MS_E_W-1:0] lane_base_imag_s1;

      always @(posedge clk) begin
        if (in_valid) begin
          lane_base_real_s1 <= $signed(in_base_real[lane*MS_E_W+:MS_E_W]);
          lane_base_imag_s1 <= $signed(in_base_imag[lane*MS_E_W+:MS_E_W]);
        end
      end

      // Re r x_re - Im r x_im and Im r x_re + Re r x_im. The products are
      // 16x5, so both with their sum take less than one 16x16 multiply.
      for (layer = 0; layer < HIGHER; layer = layer + 1) begin : g_term
        wire        [MS_SYM_X_W-1:0] term_x_real_bits;
        wire        [MS_SYM_X_W-1:0] term_x_imag_bits;
        wire signed [    MS_R_W-1:0] term_x_real;
        wire signed [    MS_R_W-1:0] term_x_imag;
        wire signed [    MS_R_W-1:0] term_r_real;
        wire signed [    MS_R_W-1:0] term_r_imag;

        assign term_x_real_bits = in_x[(lane*HIGHER+layer)*PAIR_W+MS_SYM_X_W+:MS_SYM_X_W];
        assign term_x_imag_bits = in_x[(lane*HIGHER+layer)*PAIR_W+:MS_SYM_X_W];
        assign term_x_real = $signed(
            {{(MS_R_W - MS_SYM_X_W) {term_x_real_bits[MS_SYM_X_W-1]}}, term_x_real_bits}
        );
        assign term_x_imag = $signed(
            {{(MS_R_W - MS_SYM_X_W) {term_x_imag_bits[MS_SYM_X_W-1]}}, term_x_imag_bits}
        );
        assign term_r_real = $signed(in_off[layer*MS_RR_OFF_W+:MS_R_W]);
        assign term_r_imag = $signed(in_off[layer*MS_RR_OFF_W+MS_R_W+:MS_R_W]);

        assign lane_term_real[layer] = term_r_real * term_x_real - term_r_imag * term_x_imag;
        assign lane_term_imag[layer] = term_r_imag * term_x_real + term_r_real * term_x_imag;

        always @(posedge clk) begin
          if (in_valid) begin
            lane_term_real_s1[layer] <= lane_term_real[layer];
            lane_term_imag_s1[layer] <= lane_term_imag[layer];
          end
        end
      end

      if (HIGHER == 1) begin : g_one

        // e = y - t
        reg signed [MS_E_W-1:0] lane_e_real_s2;
        reg signed [MS_E_W-1:0] lane_e_imag_s2;

        always @(posedge clk) begin
          if (cancel_valid_s1) begin
            lane_e_real_s2 <= lane_base_real_s1 - $signed(
                {{(MS_E_W - TERM_W) {lane_term_real_s1[0][TERM_W-1]}}, lane_term_real_s1[0]}
            );
            lane_e_imag_s2 <= lane_base_imag_s1 - $signed(
                {{(MS_E_W - TERM_W) {lane_term_imag_s1[0][TERM_W-1]}}, lane_term_imag_s1[0]}
            );
          end
        end

        assign out_e_real[lane*MS_E_W+:MS_E_W] = $unsigned(lane_e_real_s2);
        assign out_e_imag[lane*MS_E_W+:MS_E_W] = $unsigned(lane_e_imag_s2);

      end else begin : g_more

        // u = base - t0 and v = t1 + t2 (+ t3), then e = u - v
        wire signed [TERM_W-1:0] lane_third_real;
        wire signed [TERM_W-1:0] lane_third_imag;
        wire signed [TERM_W-1:0] lane_fourth_real;
        wire signed [TERM_W-1:0] lane_fourth_imag;
        reg signed  [MS_E_W-1:0] lane_u_real_s2;
        reg signed  [MS_E_W-1:0] lane_u_imag_s2;
        reg signed  [ SUM_W-1:0] lane_v_real_s2;
        reg signed  [ SUM_W-1:0] lane_v_imag_s2;
        reg signed  [MS_E_W-1:0] lane_e_real_s3;
        reg signed  [MS_E_W-1:0] lane_e_imag_s3;

        if (HIGHER >= 3) begin : g_third
          assign lane_third_real = lane_term_real_s1[2];
          assign lane_third_imag = lane_term_imag_s1[2];
        end else begin : g_no_third
          assign lane_third_real = {TERM_W{1'b0}};
          assign lane_third_imag = {TERM_W{1'b0}};
        end

        if (HIGHER == 4) begin : g_fourth
          assign lane_fourth_real = lane_term_real_s1[3];
          assign lane_fourth_imag = lane_term_imag_s1[3];
        end else begin : g_no_fourth
          assign lane_fourth_real = {TERM_W{1'b0}};
          assign lane_fourth_imag = {TERM_W{1'b0}};
        end

        always @(posedge clk) begin
          if (cancel_valid_s1) begin
            lane_u_real_s2 <= lane_base_real_s1 - $signed(
                {{(MS_E_W - TERM_W) {lane_term_real_s1[0][TERM_W-1]}}, lane_term_real_s1[0]}
            );
            lane_u_imag_s2 <= lane_base_imag_s1 - $signed(
                {{(MS_E_W - TERM_W) {lane_term_imag_s1[0][TERM_W-1]}}, lane_term_imag_s1[0]}
            );
            lane_v_real_s2 <= $signed(
                {{(SUM_W - TERM_W) {lane_term_real_s1[1][TERM_W-1]}}, lane_term_real_s1[1]}
            ) + $signed(
                {{(SUM_W - TERM_W) {lane_third_real[TERM_W-1]}}, lane_third_real}
            ) + $signed(
                {{(SUM_W - TERM_W) {lane_fourth_real[TERM_W-1]}}, lane_fourth_real}
            );
            lane_v_imag_s2 <= $signed(
                {{(SUM_W - TERM_W) {lane_term_imag_s1[1][TERM_W-1]}}, lane_term_imag_s1[1]}
            ) + $signed(
                {{(SUM_W - TERM_W) {lane_third_imag[TERM_W-1]}}, lane_third_imag}
            ) + $signed(
                {{(SUM_W - TERM_W) {lane_fourth_imag[TERM_W-1]}}, lane_fourth_imag}
            );
          end
          if (g_valid.cancel_valid_s2) begin
            lane_e_real_s3 <= lane_u_real_s2 - $signed(
                {{(MS_E_W - SUM_W) {lane_v_real_s2[SUM_W-1]}}, lane_v_real_s2}
            );
            lane_e_imag_s3 <= lane_u_imag_s2 - $signed(
                {{(MS_E_W - SUM_W) {lane_v_imag_s2[SUM_W-1]}}, lane_v_imag_s2}
            );
          end
        end

        assign out_e_real[lane*MS_E_W+:MS_E_W] = $unsigned(lane_e_real_s3);
        assign out_e_imag[lane*MS_E_W+:MS_E_W] = $unsigned(lane_e_imag_s3);

      end
    end
  endgenerate

endmodule
