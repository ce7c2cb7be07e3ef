// ============================================================================
// ms_dec_shadow.sv : reference of the decomposition store, taken and drained
// ============================================================================

module ms_dec_shadow #(
    parameter int PARTS = 12
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             fill_take,
    input  logic [      2:0] fill_count,
    input  logic             fill_done,
    input  logic [     17:0] fill_info,
    input  logic             drain_done,
    output logic [      3:0] shadow_take,
    output logic [      3:0] shadow_fill,
    output logic [      3:0] shadow_drain,
    output logic [      3:0] shadow_taken,
    output logic [      3:0] shadow_held,
    output logic             shadow_tile,
    output logic [      2:0] shadow_head_size,
    output logic [     17:0] shadow_head_info,
    output logic [      2:0] shadow_freed,
    output logic [PARTS-1:0] shadow_filler,
    output logic [PARTS-1:0] shadow_kept,
    output logic [PARTS-1:0] shadow_drainer
);

  localparam int PART_LAST = 17;
  localparam int TILE_PARTS = 4;

  // The parts in rotation from the drain pointer: first the held ones, full
  // or in the drainer's tile, then the ones taken and not yet handed over,
  // then the free ones. Only the drain pointer and the two counts are kept,
  // and the fill and take pointers follow from them. A take counts if it
  // asks for one to four parts and that many are free, and a done pulse if
  // a part is taken. The oldest tile runs from the drain pointer to the
  // first part marked PART_LAST, or to its fourth part, and is whole once
  // its last part is held.
  logic [18*PARTS-1:0] shadow_info;
  logic                take_fire;
  logic                fill_fire;
  logic                drain_fire;

  function automatic logic [3:0] wrap(input logic [4:0] value);
    return (int'(value) >= PARTS) ? 4'(int'(value) - PARTS) : value[3:0];
  endfunction

  assign shadow_fill = wrap({1'b0, shadow_drain} + {1'b0, shadow_held});
  assign shadow_take = wrap({1'b0, shadow_fill} + {1'b0, shadow_taken});
  assign take_fire    = fill_take && fill_count != 3'd0 && int'(fill_count) <= TILE_PARTS &&
      int'(fill_count) <= PARTS - int'(shadow_held) - int'(shadow_taken);
  assign fill_fire = fill_done && shadow_taken != 4'd0;
  assign drain_fire = drain_done && shadow_tile;

  always_comb begin
    logic [3:0] part;
    logic       found;
    found            = 1'b0;
    shadow_head_size = '0;
    shadow_head_info = '0;
    for (int j = 0; j < TILE_PARTS; j++) begin
      part = wrap({1'b0, shadow_drain} + 5'(j));
      for (int p = 0; p < PARTS; p++) begin
        if (!found && int'(part) == p && (shadow_info[18*p+PART_LAST] || j == TILE_PARTS - 1)) begin
          found            = 1'b1;
          shadow_head_size = 3'(j + 1);
          shadow_head_info = shadow_info[18*p+:18];
        end
      end
    end
    shadow_tile = int'(shadow_head_size) <= int'(shadow_held);
    if (!shadow_tile) begin
      shadow_head_size = '0;
      shadow_head_info = '0;
    end
  end

  // Owner of every part by its distance from the drain pointer
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      int distance;
      distance          = (p >= int'(shadow_drain)) ? p - int'(shadow_drain) :
          p + PARTS - int'(shadow_drain);
      shadow_kept[p] = distance < int'(shadow_held);
      shadow_drainer[p] = distance < int'(shadow_head_size);
      shadow_filler[p] = !shadow_kept[p] && distance < int'(shadow_held) + int'(shadow_taken);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_drain <= '0;
      shadow_taken <= '0;
      shadow_held  <= '0;
      shadow_freed <= '0;
      shadow_info  <= '0;
    end else begin
      if (fill_fire) begin
        for (int p = 0; p < PARTS; p++) begin
          if (int'(shadow_fill) == p) shadow_info[18*p+:18] <= fill_info;
        end
      end
      if (drain_fire) begin
        shadow_drain <= wrap({1'b0, shadow_drain} + 5'(shadow_head_size));
      end
      shadow_taken <= shadow_taken + (take_fire ? 4'(fill_count) : 4'd0) - 4'(fill_fire);
      shadow_held  <= shadow_held + 4'(fill_fire) - (drain_fire ? 4'(shadow_head_size) : 4'd0);
      shadow_freed <= drain_fire ? shadow_head_size : 3'd0;
    end
  end

endmodule
