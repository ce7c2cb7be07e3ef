// ============================================================================
// ms_own_shadow.sv : reference rotation of one tile store
// ============================================================================

module ms_own_shadow #(
    parameter int PARTS = 2
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        fill_done,
    input  logic [17:0] fill_info,
    input  logic        fill_ready,
    input  logic        drain_done,
    input  logic        drain_valid,
    input  logic [17:0] drain_info,
    output logic [ 3:0] shadow_fill,
    output logic [ 3:0] shadow_drain,
    output logic [ 2:0] shadow_held
);

  logic [18*PARTS-1:0] shadow_info;
  logic [        17:0] shadow_head;
  logic                fill_fire;
  logic                drain_fire;

  assign fill_fire  = fill_done && fill_ready;
  assign drain_fire = drain_done && drain_valid;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_fill  <= '0;
      shadow_drain <= '0;
      shadow_held  <= '0;
    end else begin
      if (fill_fire) begin
        shadow_fill <= (int'(shadow_fill) == PARTS - 1) ? 4'd0 : shadow_fill + 4'd1;
      end
      if (drain_fire) begin
        shadow_drain <= (int'(shadow_drain) == PARTS - 1) ? 4'd0 : shadow_drain + 4'd1;
      end
      shadow_held <= shadow_held + 3'(fill_fire) - 3'(drain_fire);
    end
  end

  // --------------------------------------------------------------------------
  // Tile records in fill order
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int p = 0; p < PARTS; p++) begin
      if (rst_n && fill_fire && int'(shadow_fill) == p) begin
        shadow_info[18*p+:18] <= fill_info;
      end
    end
  end

  always_comb begin
    shadow_head = '0;
    for (int p = 0; p < PARTS; p++) begin
      if (int'(shadow_drain) == p) shadow_head = shadow_info[18*p+:18];
    end
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  // A part is offered to the filler exactly while one is free, and to the
  // drainer exactly while one is full, so none is lost or offered twice.
  a_fill_ready :
  assert property (@(posedge clk) !rst_n || fill_ready == (int'(shadow_held) < PARTS));

  a_drain_valid :
  assert property (@(posedge clk) !rst_n || drain_valid == (shadow_held != 3'd0));

  a_drain_info :
  assert property (@(posedge clk) !rst_n || !drain_valid || drain_info == shadow_head);

endmodule
