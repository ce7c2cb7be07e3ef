// ============================================================================
// ms_span_digit.v : one mixed-radix digit of the slot index
// ============================================================================

module ms_span_digit #(
    parameter REM_W = 4,
    parameter LANES = 8
) (
    clk,
    in_valid,
    in_quot,
    in_radix,
    in_force,
    in_force_rank,
    out_rank,
    out_quot
);

  `include "ms_defs.vh"

  localparam QW = MS_SPAN_SLOT_W;

  input wire clk;
  input wire in_valid;
  input wire [LANES*QW-1:0] in_quot;
  input wire [MS_SPAN_RADIX_W-1:0] in_radix;
  input wire in_force;
  input wire [LANES*REM_W-1:0] in_force_rank;
  output wire [LANES*REM_W-1:0] out_rank;
  output wire [LANES*QW-1:0] out_quot;

  // Restoring division of a six-bit quotient by the radix. The radix is 1
  // to 16 on a spanned level and P + 1 (up to 17) on a root level, so the
  // remainder fits REM_W when that is at least the radix width.
  function [QW+REM_W-1:0] digit_divide;
    input [QW-1:0] dividend;
    input [MS_SPAN_RADIX_W-1:0] radix;
    reg [QW-1:0] quotient;
    reg [MS_SPAN_RADIX_W:0] remainder;
    integer bit_index;
    begin
      quotient  = {QW{1'b0}};
      remainder = {(MS_SPAN_RADIX_W + 1) {1'b0}};
      for (bit_index = QW - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        remainder = {remainder[MS_SPAN_RADIX_W-1:0], dividend[bit_index]};
        if (remainder >= {1'b0, radix}) begin
          remainder           = remainder - {1'b0, radix};
          quotient[bit_index] = 1'b1;
        end
      end
      digit_divide = {remainder[REM_W-1:0], quotient};
    end
  endfunction

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg  [REM_W-1:0] lane_rank_q;
      reg  [   QW-1:0] lane_quot_q;
      wire [REM_W-1:0] lane_remainder;
      wire [   QW-1:0] lane_quotient;

      assign {lane_remainder, lane_quotient} = digit_divide(in_quot[lane*QW+:QW], in_radix);

      // A forced rank replaces the remainder, and the quotient still passes
      always @(posedge clk) begin
        if (in_valid) begin
          lane_rank_q <= in_force ? in_force_rank[lane*REM_W+:REM_W] : lane_remainder;
          lane_quot_q <= lane_quotient;
        end
      end

      assign out_rank[lane*REM_W+:REM_W] = lane_rank_q;
      assign out_quot[lane*QW+:QW]       = lane_quot_q;
    end
  endgenerate

endmodule
