// ============================================================================
// ms_sqrd_comp.v : CORDIC gain compensation of one word
// ============================================================================

module ms_sqrd_comp #(
    parameter WORD_W = 22
) (
    input  wire              clk,
    input  wire [WORD_W-1:0] in_word,
    output wire [WORD_W-1:0] out_word
);

  `include "ms_defs.vh"

  // out = (v * 39797 + 2^15) >> 16, taken as two short products so that no
  // stage holds more than a 16x16 multiply or a 32-bit add. The low product
  // carries its rounding term, and only its bits above LOW_W reach the sum.
  localparam LOW_W = 11;
  localparam HIGH_W = WORD_W - LOW_W;
  localparam GAIN_W = 17;
  localparam HIGH_PROD_W = HIGH_W + GAIN_W;
  localparam LOW_PROD_W = LOW_W + GAIN_W;
  localparam CARRY_W = LOW_PROD_W - LOW_W;
  localparam SUM_W = HIGH_PROD_W + 1;
  localparam FINAL_SHIFT = MS_CORDIC_ITER - LOW_W;
  localparam [GAIN_W-1:0] GAIN = MS_CORDIC_KINV;
  localparam [LOW_PROD_W-1:0] ROUND = 1 << (MS_CORDIC_ITER - 1);

  reg signed  [HIGH_PROD_W-1:0] comp_high_q;
  reg         [    CARRY_W-1:0] comp_carry_q;
  reg         [     WORD_W-1:0] comp_out_q;

  wire signed [HIGH_PROD_W-1:0] comp_high;

  // Bits below the rounding point and above the result are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [ LOW_PROD_W-1:0] comp_low;
  wire signed [      SUM_W-1:0] comp_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  assign comp_high = $signed(in_word[WORD_W-1:LOW_W]) * $signed(GAIN);
  assign comp_low  = in_word[LOW_W-1:0] * GAIN + ROUND;

  always @(posedge clk) begin
    comp_high_q  <= comp_high;
    comp_carry_q <= comp_low[LOW_PROD_W-1:LOW_W];
  end

  // --------------------------------------------------------------------------
  // Sum and final shift
  // --------------------------------------------------------------------------
  assign comp_sum = $signed(
      {comp_high_q[HIGH_PROD_W-1], comp_high_q}
  ) + $signed(
      {{(SUM_W - CARRY_W) {1'b0}}, comp_carry_q}
  );

  always @(posedge clk) begin
    comp_out_q <= comp_sum[FINAL_SHIFT+WORD_W-1:FINAL_SHIFT];
  end

  assign out_word = comp_out_q;

endmodule
