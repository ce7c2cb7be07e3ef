// ============================================================================
// ms_dec_shadow.sv : reference of the decomposition store, drained by tile
// ============================================================================

module ms_dec_shadow #(
    parameter int PARTS = 9
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        fill_done,
    input  logic [17:0] fill_info,
    input  logic        fill_ready,
    input  logic        drain_done,
    input  logic        drain_valid,
    output logic [ 3:0] shadow_fill,
    output logic [ 3:0] shadow_drain,
    output logic [ 3:0] shadow_held,
    output logic        shadow_tile,
    output logic [ 2:0] shadow_head_size,
    output logic [17:0] shadow_head_info,
    output logic [ 2:0] shadow_freed
);

  localparam int PART_LAST = 17;
  localparam int TILE_PARTS = 4;

  // Records in fill order and a count of the parts held from the drain
  // pointer on. The oldest tile runs from the drain pointer to the first part
  // marked PART_LAST, or to its fourth part, and is whole once its last part
  // is held.
  logic [18*PARTS-1:0] shadow_info;
  logic                fill_fire;
  logic                drain_fire;

  assign fill_fire  = fill_done && fill_ready;
  assign drain_fire = drain_done && drain_valid;

  function automatic logic [3:0] wrap(input logic [4:0] value);
    return (int'(value) >= PARTS) ? 4'(int'(value) - PARTS) : value[3:0];
  endfunction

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_fill  <= '0;
      shadow_drain <= '0;
      shadow_held  <= '0;
      shadow_freed <= '0;
      shadow_info  <= '0;
    end else begin
      if (fill_fire) begin
        shadow_fill <= wrap({1'b0, shadow_fill} + 5'd1);
        for (int p = 0; p < PARTS; p++) begin
          if (int'(shadow_fill) == p) shadow_info[18*p+:18] <= fill_info;
        end
      end
      if (drain_fire) begin
        shadow_drain <= wrap({1'b0, shadow_drain} + 5'(shadow_head_size));
      end
      shadow_held  <= shadow_held + 4'(fill_fire) - (drain_fire ? 4'(shadow_head_size) : 4'd0);
      shadow_freed <= drain_fire ? shadow_head_size : 3'd0;
    end
  end

endmodule
