// ============================================================================
// ms_sqrd_tree.v : pairing tree slot decode for one step
// ============================================================================

module ms_sqrd_tree (
    slot,
    ports,
    enable,
    lo_sel,
    hi_sel,
    last,
    made
);

  `include "ms_defs.vh"

  localparam TS_W = MS_SQRD_TREE_W;
  localparam M_W = MS_D_M_W + 1;
  localparam SEL_W = 4;

  input wire [TS_W-1:0] slot;
  input wire [M_W-1:0] ports;
  output reg enable;
  output reg [SEL_W-1:0] lo_sel;
  output reg [SEL_W-1:0] hi_sel;
  output reg last;
  output reg [TS_W-1:0] made;

  // Operand sources
  localparam [SEL_W-1:0] LO_PREV = 0;
  localparam [SEL_W-1:0] LO_HOLD1 = 1;
  localparam [SEL_W-1:0] LO_H20 = 2;
  localparam [SEL_W-1:0] LO_H22 = 3;
  localparam [SEL_W-1:0] LO_H30 = 4;
  localparam [SEL_W-1:0] LO_GIVENS = 5;
  localparam [SEL_W-1:0] HI_PHASE = 0;
  localparam [SEL_W-1:0] HI_SIGMA = 1;
  localparam [SEL_W-1:0] HI_GIVENS = 2;
  localparam [SEL_W-1:0] HI_L12 = 3;
  localparam [SEL_W-1:0] HI_H23 = 4;
  localparam [SEL_W-1:0] HI_L16 = 5;
  localparam [SEL_W-1:0] HI_H31 = 6;
  localparam [SEL_W-1:0] HI_H22 = 7;
  localparam [SEL_W-1:0] HI_L14 = 8;

  // --------------------------------------------------------------------------
  // Pairs per round
  // --------------------------------------------------------------------------
  // The list has M + 1 rows and each round halves it, rounding up, so the
  // remainders of round r follow those of the rounds before it.
  wire [M_W-1:0] tree_len1 = ports + 1'b1;
  wire [M_W-1:0] tree_pairs1 = {1'b0, tree_len1[M_W-1:1]};
  wire [M_W-1:0] tree_len2 = tree_len1 - tree_pairs1;
  wire [M_W-1:0] tree_pairs2 = {1'b0, tree_len2[M_W-1:1]};
  // The last round's length only matters above one row
  /* verilator lint_off UNUSEDSIGNAL */
  wire [M_W-1:0] tree_len3 = tree_len2 - tree_pairs2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [M_W-1:0] tree_pairs3 = {1'b0, tree_len3[M_W-1:1]};
  wire [M_W-1:0] tree_base2 = tree_pairs1;
  wire [M_W-1:0] tree_base3 = tree_pairs1 + tree_pairs2;
  wire [M_W-1:0] tree_base4 = tree_base3 + tree_pairs3;

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  // Slots 0 to 7 pair list rows 2p and 2p + 1, slots 8 to 11 the round 1
  // results 2p and 2p + 1, slots 12 and 13 the round 2 results, slot 14 the
  // two round 3 results and slot 15 the round 4 result with the sigma row.
  // A round whose last row has no partner passes that row on, so the sigma
  // row or an older result can meet a later round.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [M_W-1:0] made_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    enable = 1'b0;
    lo_sel = LO_PREV;
    hi_sel = HI_SIGMA;
    last = 1'b0;
    made_wide = {M_W{1'b0}};
    case (slot)
      4'd0, 4'd1, 4'd2, 4'd3, 4'd4, 4'd5, 4'd6, 4'd7: begin
        enable = ({1'b0, slot[2:0], 1'b1} <= ports);
        lo_sel = LO_PREV;
        hi_sel = ({1'b0, slot[2:0], 1'b1} < ports) ? HI_PHASE : HI_SIGMA;
        last = (ports == 5'd1);
        made_wide = {2'b00, slot[2:0]};
      end
      4'd8, 4'd9, 4'd10, 4'd11: begin
        enable = ({1'b0, slot[1:0], 2'b10} <= ports);
        lo_sel = LO_HOLD1;
        hi_sel = ({1'b0, slot[1:0], 2'b11} <= ports) ? HI_GIVENS : HI_SIGMA;
        last = (slot[1:0] == 2'd0) && (ports <= 5'd3);
        made_wide = tree_base2 + {3'b000, slot[1:0]};
      end
      4'd12: begin
        enable = (ports >= 5'd4);
        lo_sel = LO_H20;
        hi_sel = (ports >= 5'd6) ? HI_GIVENS : (ports == 5'd5) ? HI_L12 : HI_SIGMA;
        last = (ports <= 5'd7);
        made_wide = tree_base3;
      end
      4'd13: begin
        enable = (ports >= 5'd12);
        lo_sel = LO_H22;
        hi_sel = (ports >= 5'd14) ? HI_H23 : (ports == 5'd13) ? HI_L16 : HI_SIGMA;
        made_wide = tree_base3 + 1'b1;
      end
      4'd14: begin
        enable = (ports >= 5'd8);
        lo_sel = LO_H30;
        hi_sel = (ports >= 5'd12) ? HI_H31 : (ports >= 5'd10) ? HI_H22 :
                 (ports == 5'd9) ? HI_L14 : HI_SIGMA;
        last = (ports <= 5'd15);
        made_wide = tree_base4;
      end
      default: begin
        enable = (ports == 5'd16);
        lo_sel = LO_GIVENS;
        hi_sel = HI_SIGMA;
        last = 1'b1;
        made_wide = tree_base4 + 1'b1;
      end
    endcase
    made = made_wide[TS_W-1:0];
  end

endmodule
