// ============================================================================
// ms_own_formal.sv : tile part ownership proof harness
// ============================================================================

module ms_own_formal #(
    parameter int PARTS = 2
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
  logic [        3:0] fill_part;
  logic [        3:0] take_part;
  logic [        3:0] drain_part;
  logic [3*PARTS-1:0] own_state;
  logic               drain_runs;
  logic [        2:0] drain_freed;
  logic [  PARTS-1:0] own_runs;

  // The filler and drainer pulse at will, also where the protocol forbids it
  ms_tile_own #(
      .PARTS     (PARTS),
      .RUNS      (0),
      .TILE_DRAIN(0)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_take  (1'b0),
      .fill_count (3'd0),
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
  // Shadow rotation
  // --------------------------------------------------------------------------
  logic [3:0] shadow_fill;
  logic [3:0] shadow_drain;
  logic [2:0] shadow_held;

  ms_own_shadow #(
      .PARTS(PARTS)
  ) u_shadow (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_done   (fill_done),
      .fill_info   (fill_info),
      .fill_ready  (fill_ready),
      .drain_done  (drain_done),
      .drain_valid (drain_valid),
      .drain_info  (drain_info),
      .shadow_fill (shadow_fill),
      .shadow_drain(shadow_drain),
      .shadow_held (shadow_held)
  );

  // --------------------------------------------------------------------------
  // Part states
  // --------------------------------------------------------------------------
  int filling_count;
  int draining_count;
  int held_count;

  logic [2:0] fill_state;
  logic [2:0] drain_state;

  always_comb begin
    fill_state     = 3'd0;
    drain_state    = 3'd0;
    filling_count  = 0;
    draining_count = 0;
    held_count     = 0;
    for (int p = 0; p < PARTS; p++) begin
      if (own_state[3*p+:3] == FILLING) filling_count++;
      if (own_state[3*p+:3] == DRAINING) draining_count++;
      if (own_state[3*p+:3] == FULL || own_state[3*p+:3] == DRAINING) held_count++;
      if (int'(fill_part) == p) fill_state = own_state[3*p+:3];
      if (int'(drain_part) == p) drain_state = own_state[3*p+:3];
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_exclusive :
  assert property (@(posedge clk) !rst_n || !(fill_ready && drain_valid && fill_part == drain_part));

  a_one_filler :
  assert property (@(posedge clk) !rst_n || filling_count <= 1);

  a_one_drainer :
  assert property (@(posedge clk) !rst_n || draining_count <= 1);

  a_fill_owned :
  assert property (@(posedge clk) !rst_n || !fill_ready || fill_state == FILLING);

  a_drain_owned :
  assert property (@(posedge clk) !rst_n || !drain_valid || drain_state == DRAINING);

  a_fill_rotation :
  assert property (@(posedge clk) !rst_n || fill_part == shadow_fill);

  a_drain_rotation :
  assert property (@(posedge clk) !rst_n || drain_part == shadow_drain);

  a_held :
  assert property (@(posedge clk) !rst_n || held_count == int'(shadow_held));

endmodule
