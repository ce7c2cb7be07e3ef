// ============================================================================
// ms_span_slicer.v : Schnorr-Euchner slicer on one PAM axis
// ============================================================================

module ms_span_slicer (
    mod,
    eps_int,
    rank,
    x
);

  `include "ms_defs.vh"

  localparam EPS_INT_W = MS_EPS_W - MS_EPS_FRAC;
  localparam INDEX_W = MS_SYM_X_W - 1;
  localparam COUNT_W = MS_SPAN_RANK_W;

  input wire [MS_D_MOD_W-1:0] mod;
  input wire [EPS_INT_W-1:0] eps_int;
  input wire [MS_SPAN_RANK_W-1:0] rank;
  output wire [MS_SYM_X_W-1:0] x;

  // eps_int is eps >> 10. The lower fraction bits never change the point,
  // so they are not carried. Points are indexed as x = 2 i + 1.

  // --------------------------------------------------------------------------
  // Nearest point
  // --------------------------------------------------------------------------
  reg signed  [  INDEX_W-1:0] slicer_top;
  reg signed  [  INDEX_W-1:0] slicer_bottom;
  wire signed [EPS_INT_W-2:0] slicer_raw;
  wire                        slicer_above;
  wire                        slicer_below;
  wire signed [  INDEX_W-1:0] slicer_index;
  wire                        slicer_up;

  always @(*) begin
    case (mod)
      MS_MOD_QPSK: begin
        slicer_top    = 4'sd0;
        slicer_bottom = -4'sd1;
      end
      MS_MOD_QAM16: begin
        slicer_top    = 4'sd1;
        slicer_bottom = -4'sd2;
      end
      MS_MOD_QAM64: begin
        slicer_top    = 4'sd3;
        slicer_bottom = -4'sd4;
      end
      default: begin
        slicer_top    = 4'sd7;
        slicer_bottom = -4'sd8;
      end
    endcase
  end

  assign slicer_raw = $signed(eps_int[EPS_INT_W-1:1]);
  assign slicer_above = slicer_raw > $signed({slicer_top[INDEX_W-1], slicer_top});
  assign slicer_below = slicer_raw < $signed({slicer_bottom[INDEX_W-1], slicer_bottom});
  assign slicer_index = slicer_above ? slicer_top : (slicer_below ? slicer_bottom : $signed(
      slicer_raw[INDEX_W-1:0]
  ));

  // Inside the axis, eps >= 1024 c0 reduces to bit 0 of eps_int
  assign slicer_up = slicer_above | (~slicer_below & eps_int[0]);

  // --------------------------------------------------------------------------
  // Points on each side
  // --------------------------------------------------------------------------
  // Both counts lie in 0 to 15, so four-bit wraparound gives them exactly.
  wire [COUNT_W-1:0] slicer_room_up;
  wire [COUNT_W-1:0] slicer_room_down;
  wire [COUNT_W-1:0] slicer_near;
  wire [COUNT_W-1:0] slicer_far;
  wire [COUNT_W-1:0] slicer_min;
  wire               slicer_near_more;

  assign slicer_room_up   = $unsigned(slicer_top - slicer_index);
  assign slicer_room_down = $unsigned(slicer_index - slicer_bottom);
  assign slicer_near      = slicer_up ? slicer_room_up : slicer_room_down;
  assign slicer_far       = slicer_up ? slicer_room_down : slicer_room_up;
  assign slicer_min       = (slicer_near < slicer_far) ? slicer_near : slicer_far;
  assign slicer_near_more = slicer_near > slicer_far;

  // --------------------------------------------------------------------------
  // Point of the rank
  // --------------------------------------------------------------------------
  // min is at most 7, so a zigzag rank is at most 14 and rank + 1 fits.
  wire                  slicer_zigzag;
  wire [   COUNT_W-1:0] slicer_step;
  wire                  slicer_toward;
  wire [MS_SYM_X_W-1:0] slicer_c0;
  wire [MS_SYM_X_W-1:0] slicer_offset;

  assign slicer_zigzag = {1'b0, rank} <= {slicer_min, 1'b0};
  assign slicer_step = slicer_zigzag ? ((rank + 4'd1) >> 1) : (rank - slicer_min);
  assign slicer_toward = slicer_zigzag ? rank[0] : slicer_near_more;
  assign slicer_c0 = {slicer_index, 1'b1};
  assign slicer_offset = {slicer_step, 1'b0};

  assign x = (slicer_toward == slicer_up) ? (slicer_c0 + slicer_offset) : (slicer_c0 - slicer_offset);

endmodule
