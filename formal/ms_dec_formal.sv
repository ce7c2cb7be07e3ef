// ============================================================================
// ms_dec_formal.sv : decomposition store ownership proof harness
// ============================================================================

module ms_dec_formal #(
    parameter int PARTS = 9
) (
    input logic        clk,
    input logic        rst_n,
    input logic        fill_done,
    input logic [17:0] fill_info,
    input logic        drain_done
);

  localparam logic [2:0] FILLING = 3'd1;
  localparam logic [2:0] FULL = 3'd2;
  localparam logic [2:0] DRAINING = 3'd3;

  logic               fill_ready;
  logic               drain_valid;
  logic [       17:0] drain_info;
  logic [        2:0] drain_freed;
  logic [        3:0] fill_part;
  logic [        3:0] drain_part;
  logic [3*PARTS-1:0] own_state;
  logic               drain_runs;
  logic [  PARTS-1:0] own_runs;

  // The filler and drainer pulse at will, also where the protocol forbids
  // it, a kill may mark any part of a tile, and a filler that marks no last
  // part within four parts finds the store cutting the tile there
  ms_tile_own #(
      .PARTS     (PARTS),
      .RUNS      (0),
      .TILE_DRAIN(1)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_done  (fill_done),
      .fill_info  (fill_info),
      .run_done   (1'b0),
      .drain_done (drain_done),
      .fill_ready (fill_ready),
      .drain_valid(drain_valid),
      .drain_info (drain_info),
      .drain_runs (drain_runs),
      .drain_freed(drain_freed),
      .fill_part  (fill_part),
      .drain_part (drain_part),
      .own_state  (own_state),
      .own_runs   (own_runs)
  );

  // --------------------------------------------------------------------------
  // Reset at the start
  // --------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  a_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // --------------------------------------------------------------------------
  // Shadow store
  // --------------------------------------------------------------------------
  logic [ 3:0] shadow_fill;
  logic [ 3:0] shadow_drain;
  logic [ 3:0] shadow_held;
  logic        shadow_tile;
  logic [ 2:0] shadow_head_size;
  logic [17:0] shadow_head_info;
  logic [ 2:0] shadow_freed;

  ms_dec_shadow #(
      .PARTS(PARTS)
  ) u_shadow (
      .clk             (clk),
      .rst_n           (rst_n),
      .fill_done       (fill_done),
      .fill_info       (fill_info),
      .fill_ready      (fill_ready),
      .drain_done      (drain_done),
      .drain_valid     (drain_valid),
      .shadow_fill     (shadow_fill),
      .shadow_drain    (shadow_drain),
      .shadow_held     (shadow_held),
      .shadow_tile     (shadow_tile),
      .shadow_head_size(shadow_head_size),
      .shadow_head_info(shadow_head_info),
      .shadow_freed    (shadow_freed)
  );

  // The store copies the records and reads no bit of them but the last part
  // mark, so the proof keeps one tag bit, the kill bit and the mark free and
  // the other bits zero
  localparam logic [17:0] FREE_BITS = (18'd1 << 17) | (18'd1 << 13) | 18'd1;

  a_info :
  assume property (@(posedge clk) (fill_info & ~FREE_BITS) == '0);

  // --------------------------------------------------------------------------
  // Part states
  // --------------------------------------------------------------------------
  int         filling_count;
  int         draining_count;
  int         held_count;
  logic       head_owned;
  logic [2:0] fill_state;

  always_comb begin
    fill_state     = 3'd0;
    filling_count  = 0;
    draining_count = 0;
    held_count     = 0;
    head_owned     = 1'b1;
    for (int p = 0; p < PARTS; p++) begin
      if (own_state[3*p+:3] == FILLING) filling_count++;
      if (own_state[3*p+:3] == DRAINING) draining_count++;
      if (own_state[3*p+:3] == FULL || own_state[3*p+:3] == DRAINING) held_count++;
      if (int'(fill_part) == p) fill_state = own_state[3*p+:3];
    end
    for (int j = 0; j < 4; j++) begin
      for (int p = 0; p < PARTS; p++) begin
        if (j < int'(shadow_head_size) && (int'(shadow_drain) + j == p || int'(shadow_drain) + j == p + PARTS) &&
            own_state[3*p+:3] != DRAINING) begin
          head_owned = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The filler owns at most its one next part and never a part of the
  // drainer's tile
  a_one_filler :
  assert property (@(posedge clk) !rst_n || filling_count <= 1);

  a_fill_owned :
  assert property (@(posedge clk) !rst_n || fill_ready == (fill_state == FILLING));

  // The drainer owns exactly the parts of the oldest whole tile, and only
  // once every one of them is full
  a_drain_valid :
  assert property (@(posedge clk) !rst_n || drain_valid == shadow_tile);

  a_drain_parts :
  assert property (@(posedge clk) !rst_n ||
      draining_count == (drain_valid ? int'(shadow_head_size) : 0));

  a_drain_owned :
  assert property (@(posedge clk) !rst_n || head_owned);

  a_drain_info :
  assert property (@(posedge clk) !rst_n || !drain_valid || drain_info == shadow_head_info);

  // Parts pass in rotation, none is lost or offered twice, and one done
  // pulse frees every part of the tile whatever its records say of a kill
  a_fill_rotation :
  assert property (@(posedge clk) !rst_n || fill_part == shadow_fill);

  a_drain_rotation :
  assert property (@(posedge clk) !rst_n || drain_part == shadow_drain);

  a_held :
  assert property (@(posedge clk) !rst_n ||
      (held_count == int'(shadow_held) && fill_ready == (int'(shadow_held) < PARTS)));

  a_freed :
  assert property (@(posedge clk) !rst_n || drain_freed == shadow_freed);

endmodule
