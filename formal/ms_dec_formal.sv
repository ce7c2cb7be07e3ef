// ============================================================================
// ms_dec_formal.sv : decomposition store ownership proof harness
// ============================================================================

module ms_dec_formal #(
    parameter int PARTS = 12
) (
    input logic       clk,
    input logic       rst_n,
    input logic       fill_take,
    input logic [2:0] fill_count,
    input logic       fill_done,
    input logic       fill_tag,
    input logic       fill_kill,
    input logic       fill_last,
    input logic       drain_done
);

  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] FILLING = 3'd1;
  localparam logic [2:0] FULL = 3'd2;
  localparam logic [2:0] DRAINING = 3'd3;

  // The store copies the records and reads no bit of them but the last part
  // mark, so the proof keeps one tag bit, the kill bit and the mark free and
  // ties the other bits to zero, which leaves their registers constant
  logic [       17:0] fill_info;
  logic               fill_ready;
  logic               drain_valid;
  logic [       17:0] drain_info;
  logic [        2:0] drain_freed;
  logic [        3:0] fill_part;
  logic [        3:0] take_part;
  logic [        3:0] drain_part;
  logic [3*PARTS-1:0] own_state;
  logic               drain_runs;
  logic [  PARTS-1:0] own_runs;

  // The filler takes, hands over and marks at will and the drainer frees at
  // will, also where the protocol forbids it: takes of any count, of parts
  // that are not free, or ahead of earlier parts still open, tiles of one to
  // four parts with a kill on any of them, and a filler that marks no last
  // part within four parts, which finds the store cutting the tile there
  assign fill_info = {fill_last, 3'd0, fill_kill, 12'd0, fill_tag};

  ms_tile_own #(
      .PARTS     (PARTS),
      .RUNS      (0),
      .TILE_DRAIN(1),
      .FILL_TAKE (1)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_take  (fill_take),
      .fill_count (fill_count),
      .fill_done  (fill_done),
      .fill_info  (fill_info),
      .run_done   (1'b0),
      .run_part   (4'd0),
      .drain_done (drain_done),
      .fill_ready (fill_ready),
      .drain_valid(drain_valid),
      .drain_info (drain_info),
      .drain_runs (drain_runs),
      .drain_freed(drain_freed),
      .fill_part  (fill_part),
      .take_part  (take_part),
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
  logic [      3:0] shadow_take;
  logic [      3:0] shadow_fill;
  logic [      3:0] shadow_drain;
  logic [      3:0] shadow_taken;
  logic [      3:0] shadow_held;
  logic             shadow_tile;
  logic [      2:0] shadow_head_size;
  logic [     17:0] shadow_head_info;
  logic [      2:0] shadow_freed;
  logic [PARTS-1:0] shadow_filler;
  logic [PARTS-1:0] shadow_kept;
  logic [PARTS-1:0] shadow_drainer;

  ms_dec_shadow #(
      .PARTS(PARTS)
  ) u_shadow (
      .clk             (clk),
      .rst_n           (rst_n),
      .fill_take       (fill_take),
      .fill_count      (fill_count),
      .fill_done       (fill_done),
      .fill_info       (fill_info),
      .drain_done      (drain_done),
      .shadow_take     (shadow_take),
      .shadow_fill     (shadow_fill),
      .shadow_drain    (shadow_drain),
      .shadow_taken    (shadow_taken),
      .shadow_held     (shadow_held),
      .shadow_tile     (shadow_tile),
      .shadow_head_size(shadow_head_size),
      .shadow_head_info(shadow_head_info),
      .shadow_freed    (shadow_freed),
      .shadow_filler   (shadow_filler),
      .shadow_kept     (shadow_kept),
      .shadow_drainer  (shadow_drainer)
  );


  // --------------------------------------------------------------------------
  // Part states
  // --------------------------------------------------------------------------
  logic [PARTS-1:0] state_filler;
  logic [PARTS-1:0] state_kept;
  logic [PARTS-1:0] state_drainer;
  logic [PARTS-1:0] state_free;

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      state_filler[p]  = own_state[3*p+:3] == FILLING;
      state_kept[p]    = own_state[3*p+:3] == FULL || own_state[3*p+:3] == DRAINING;
      state_drainer[p] = own_state[3*p+:3] == DRAINING;
      state_free[p]    = own_state[3*p+:3] == FREE;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Every part has exactly the owner of the reference: the filler exactly
  // the parts it has taken and not handed over, the drainer exactly the
  // parts of the oldest whole tile, and no one the rest
  a_filler_parts :
  assert property (@(posedge clk) !rst_n || state_filler == shadow_filler);

  a_kept_parts :
  assert property (@(posedge clk) !rst_n || state_kept == shadow_kept);

  a_drainer_parts :
  assert property (@(posedge clk) !rst_n || state_drainer == shadow_drainer);

  a_free_parts :
  assert property (@(posedge clk) !rst_n || state_free == ~(shadow_filler | shadow_kept));

  a_fill_owned :
  assert property (@(posedge clk) !rst_n || fill_ready == (shadow_taken != 4'd0));

  // Nothing is lost: parts pass in rotation, the oldest whole tile is shown
  // with the record of its last part, and one done pulse frees every part
  // of it whatever its records say of a kill
  a_take_rotation :
  assert property (@(posedge clk) !rst_n || take_part == shadow_take);

  a_fill_rotation :
  assert property (@(posedge clk) !rst_n || fill_part == shadow_fill);

  a_drain_rotation :
  assert property (@(posedge clk) !rst_n || drain_part == shadow_drain);

  a_drain_valid :
  assert property (@(posedge clk) !rst_n || drain_valid == shadow_tile);

  a_drain_info :
  assert property (@(posedge clk) !rst_n || !drain_valid || drain_info == shadow_head_info);

  a_freed :
  assert property (@(posedge clk) !rst_n || drain_freed == shadow_freed);

  // --------------------------------------------------------------------------
  // Invariants for the induction
  // --------------------------------------------------------------------------
  // The reference stays in range, the span of the shown tile is its part
  // count, and every held part keeps the record of the reference
  a_shadow_range :
  assert property (@(posedge clk) !rst_n ||
      (shadow_drain < 4'(PARTS) && 5'(shadow_held) + 5'(shadow_taken) <= 5'(PARTS)));

  a_span :
  assert property (@(posedge clk) !rst_n || !drain_valid || u_dut.g_tile.span_q == shadow_head_size);

  for (genvar p = 0; p < PARTS; p++) begin : g_kept
    a_info_kept :
    assert property (@(posedge clk) !rst_n || !shadow_kept[p] ||
        u_dut.g_part[p].info_q == u_shadow.shadow_info[18*p+:18]);
  end

endmodule
