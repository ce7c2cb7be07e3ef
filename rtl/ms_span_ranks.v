// ============================================================================
// ms_span_ranks.v : real and imaginary rank digits of one layer
// ============================================================================

module ms_span_ranks #(
    parameter LANES = 8
) (
    clk,
    in_valid,
    in_valid_next,
    in_quot,
    in_digit,
    out_rank_real,
    out_rank_imag,
    out_quot
);

  `include "ms_defs.vh"

  // in_quot and in_digit (root flag, real radix, imaginary radix) are taken
  // with in_valid, and the imaginary digit one stage later with
  // in_valid_next. Both ranks and the quotient left for the layers below
  // come two stages after in_valid.
  localparam SLOT_W = MS_SPAN_SLOT_W;
  localparam RADIX_W = MS_SPAN_RADIX_W;
  localparam RANK_W = MS_SPAN_RANK_W;
  localparam DIGIT_W = 1 + 2 * RADIX_W;
  localparam QUOT_BUS_W = LANES * SLOT_W;
  localparam RANK_BUS_W = LANES * RANK_W;
  localparam ROOT_BUS_W = LANES * MS_ROOT_W;

  input wire clk;
  input wire in_valid;
  input wire in_valid_next;
  input wire [QUOT_BUS_W-1:0] in_quot;
  input wire [DIGIT_W-1:0] in_digit;
  output wire [RANK_BUS_W-1:0] out_rank_real;
  output wire [RANK_BUS_W-1:0] out_rank_imag;
  output wire [QUOT_BUS_W-1:0] out_quot;

  wire [QUOT_BUS_W-1:0] ranks_quot_mid;
  wire [ROOT_BUS_W-1:0] ranks_rank_real_early;
  wire [RANK_BUS_W-1:0] ranks_rank_real_next;
  wire [RANK_BUS_W-1:0] ranks_rank_imag_root;
  genvar lane;

  // The imaginary level's radix is used one stage after the real one.
  // On a root layer the real radix is P + 1, so its upper bits give P/2.
  reg                  ranks_root_q;
  reg [    RANK_W-1:0] ranks_half_q;
  reg [   RADIX_W-1:0] ranks_radix_imag_q;
  reg [RANK_BUS_W-1:0] ranks_rank_real_q;

  always @(posedge clk) begin
    if (in_valid) begin
      ranks_root_q       <= in_digit[2*RADIX_W];
      ranks_half_q       <= in_digit[2*RADIX_W-1:RADIX_W+1];
      ranks_radix_imag_q <= in_digit[RADIX_W-1:0];
    end
    if (in_valid_next) begin
      ranks_rank_real_q <= ranks_rank_real_next;
    end
  end

  assign out_rank_real = ranks_rank_real_q;

  ms_span_digit #(
      .REM_W(MS_ROOT_W),
      .LANES(LANES)
  ) u_digit_real (
      .clk          (clk),
      .in_valid     (in_valid),
      .in_quot      (in_quot),
      .in_radix     (in_digit[2*RADIX_W-1:RADIX_W]),
      .in_force     (1'b0),
      .in_force_rank({ROOT_BUS_W{1'b0}}),
      .out_rank     (ranks_rank_real_early),
      .out_quot     (ranks_quot_mid)
  );

  // Root cross. Index r of 1 to P/2 is a rank on the real level, and
  // index r above P/2 the rank r - P/2 on the imaginary level. A spanned
  // level's remainder is below 16 and passes unchanged.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_root
      wire [MS_ROOT_W-1:0] lane_index;
      wire [   RANK_W-1:0] lane_offset;
      wire                 lane_imag_side;

      assign lane_index = ranks_rank_real_early[lane*MS_ROOT_W+:MS_ROOT_W];
      assign lane_offset = lane_index[RANK_W-1:0] - ranks_half_q;
      assign lane_imag_side = lane_index > {1'b0, ranks_half_q};

      assign ranks_rank_real_next[lane*RANK_W+:RANK_W] =
          (ranks_root_q && lane_imag_side) ? {RANK_W{1'b0}} : lane_index[RANK_W-1:0];
      assign ranks_rank_imag_root[lane*RANK_W+:RANK_W] =
          lane_imag_side ? lane_offset : {RANK_W{1'b0}};
    end
  endgenerate

  ms_span_digit #(
      .REM_W(RANK_W),
      .LANES(LANES)
  ) u_digit_imag (
      .clk          (clk),
      .in_valid     (in_valid_next),
      .in_quot      (ranks_quot_mid),
      .in_radix     (ranks_radix_imag_q),
      .in_force     (ranks_root_q),
      .in_force_rank(ranks_rank_imag_root),
      .out_rank     (out_rank_imag),
      .out_quot     (out_quot)
  );

endmodule
