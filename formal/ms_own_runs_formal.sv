// ============================================================================
// ms_own_runs_formal.sv : run ownership proof harness
// ============================================================================

module ms_own_runs_formal #(
    parameter int PARTS = 2,
    parameter int RUNS  = 14
) (
    input logic            clk,
    input logic            rst_n,
    input logic            fill_done,
    input logic [    17:0] fill_info,
    input logic [RUNS-1:0] run_done,
    input logic            drain_done
);

  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] DRAINING = 3'd3;

  logic                  fill_ready;
  logic                  drain_valid;
  logic [          17:0] drain_info;
  logic [      RUNS-1:0] drain_runs;
  logic [           2:0] drain_freed;
  logic [           3:0] fill_part;
  logic [           3:0] take_part;
  logic [           3:0] drain_part;
  logic [   3*PARTS-1:0] own_state;
  logic [RUNS*PARTS-1:0] own_runs;

  // Every pulse is free, so records, runs and drains come in any order and
  // also where the protocol forbids them. A drain_done before the last run
  // is the kill of a tile during its fill.
  ms_tile_own #(
      .PARTS     (PARTS),
      .RUNS      (RUNS),
      .TILE_DRAIN(0)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_take  (1'b0),
      .fill_count (3'd0),
      .fill_done  (fill_done),
      .fill_info  (fill_info),
      .run_done   (run_done),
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
  logic [           3:0] shadow_fill;
  logic [           3:0] shadow_drain;
  logic                  expect_ready;
  logic                  expect_valid;
  logic [          17:0] shadow_head;
  logic [      RUNS-1:0] shadow_head_runs;
  logic [RUNS*PARTS-1:0] filler_runs;
  logic [RUNS*PARTS-1:0] drainer_runs;

  ms_own_run_shadow #(
      .PARTS(PARTS),
      .RUNS (RUNS)
  ) u_shadow (
      .clk             (clk),
      .rst_n           (rst_n),
      .fill_done       (fill_done),
      .fill_info       (fill_info),
      .fill_ready      (fill_ready),
      .run_done        (run_done),
      .drain_done      (drain_done),
      .drain_valid     (drain_valid),
      .shadow_fill     (shadow_fill),
      .shadow_drain    (shadow_drain),
      .expect_ready    (expect_ready),
      .expect_valid    (expect_valid),
      .shadow_head     (shadow_head),
      .shadow_head_runs(shadow_head_runs),
      .filler_runs     (filler_runs),
      .drainer_runs    (drainer_runs)
  );

  // --------------------------------------------------------------------------
  // Runs owned in the store
  // --------------------------------------------------------------------------
  // The filler may write the runs of its part that are not handed over, as
  // long as the part is not free, and the drainer may read the handed-over
  // runs of its part while it is DRAINING.
  logic [RUNS*PARTS-1:0] store_filler_runs;
  logic [RUNS*PARTS-1:0] store_drainer_runs;

  always_comb begin
    store_filler_runs  = '0;
    store_drainer_runs = '0;
    for (int p = 0; p < PARTS; p++) begin
      if (int'(fill_part) == p && own_state[3*p+:3] != FREE) begin
        store_filler_runs[RUNS*p+:RUNS] = ~own_runs[RUNS*p+:RUNS];
      end
      if (int'(drain_part) == p && own_state[3*p+:3] == DRAINING) begin
        store_drainer_runs[RUNS*p+:RUNS] = own_runs[RUNS*p+:RUNS];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  a_run_exclusive :
  assert property (@(posedge clk) !rst_n || (store_filler_runs & store_drainer_runs) == '0);

  a_filler_runs :
  assert property (@(posedge clk) !rst_n || store_filler_runs == filler_runs);

  a_drainer_runs :
  assert property (@(posedge clk) !rst_n || store_drainer_runs == drainer_runs);

  a_run_full :
  assert property (@(posedge clk) !rst_n || !drain_valid || drain_runs == shadow_head_runs);

  // A half is free again only once drained and every run handed over
  a_fill_ready :
  assert property (@(posedge clk) !rst_n || fill_ready == expect_ready);

  a_drain_valid :
  assert property (@(posedge clk) !rst_n || drain_valid == expect_valid);

  a_drain_info :
  assert property (@(posedge clk) !rst_n || !drain_valid || drain_info == shadow_head);

  a_fill_rotation :
  assert property (@(posedge clk) !rst_n || fill_part == shadow_fill);

  a_drain_rotation :
  assert property (@(posedge clk) !rst_n || drain_part == shadow_drain);

endmodule
