// ============================================================================
// ms_span_digit.v : one mixed-radix digit of the slot index
// ============================================================================

module ms_span_digit (
    clk,
    in_valid,
    in_quot,
    in_radix,
    out_rank,
    out_quot
);

  `include "ms_defs.vh"

  localparam LANES = MS_LANES;
  localparam QW = MS_SPAN_SLOT_W;
  localparam RW = MS_SPAN_RANK_W;

  input wire clk;
  input wire in_valid;
  input wire [LANES*QW-1:0] in_quot;
  input wire [MS_SPAN_RADIX_W-1:0] in_radix;
  output wire [LANES*RW-1:0] out_rank;
  output wire [LANES*QW-1:0] out_quot;

  // Restoring division of a six-bit quotient by the radix. The radix of a
  // valid level is 1 to 16, so the remainder always fits the rank.
  function [QW+RW-1:0] digit_divide;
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
      digit_divide = {remainder[RW-1:0], quotient};
    end
  endfunction

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg [RW-1:0] lane_rank_q;
      reg [QW-1:0] lane_quot_q;

      always @(posedge clk) begin
        if (in_valid) begin
          {lane_rank_q, lane_quot_q} <= digit_divide(in_quot[lane*QW+:QW], in_radix);
        end
      end

      assign out_rank[lane*RW+:RW] = lane_rank_q;
      assign out_quot[lane*QW+:QW] = lane_quot_q;
    end
  endgenerate

endmodule
