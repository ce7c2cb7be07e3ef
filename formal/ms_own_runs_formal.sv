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
    input logic [     3:0] run_half,
    input logic            drain_done
);

  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] FILLING = 3'd1;
  localparam logic [2:0] DRAINING = 3'd3;
  localparam logic [2:0] DRAINED = 3'd4;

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
  // also where the protocol forbids them, and runs may name any half, also
  // one past the last. A drain_done before the last run is the kill of a
  // tile during its fill.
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
      .run_part   (run_half),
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
  logic [     PARTS-1:0] shadow_given;
  logic [     PARTS-1:0] shadow_record;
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
      .run_half        (run_half),
      .drain_done      (drain_done),
      .drain_valid     (drain_valid),
      .shadow_fill     (shadow_fill),
      .shadow_drain    (shadow_drain),
      .expect_ready    (expect_ready),
      .expect_valid    (expect_valid),
      .shadow_head     (shadow_head),
      .shadow_head_runs(shadow_head_runs),
      .shadow_given    (shadow_given),
      .shadow_record   (shadow_record),
      .filler_runs     (filler_runs),
      .drainer_runs    (drainer_runs)
  );

  // --------------------------------------------------------------------------
  // Runs owned in the store
  // --------------------------------------------------------------------------
  // The filler may write the runs not handed over of every part that is not
  // free, the one it fills and those whose runs it still hands over, and
  // the drainer may read the handed-over runs of its part while it is
  // DRAINING.
  logic [RUNS*PARTS-1:0] store_filler_runs;
  logic [RUNS*PARTS-1:0] store_drainer_runs;
  int                    filling_count;

  always_comb begin
    store_filler_runs  = '0;
    store_drainer_runs = '0;
    filling_count      = 0;
    for (int p = 0; p < PARTS; p++) begin
      if (own_state[3*p+:3] != FREE) store_filler_runs[RUNS*p+:RUNS] = ~own_runs[RUNS*p+:RUNS];
      if (own_state[3*p+:3] == FILLING) filling_count++;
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

  a_one_filling :
  assert property (@(posedge clk) !rst_n || filling_count <= 1);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  // With both halves given, the fill pointer names the older one. The first
  // point is a run of the older half after the record of the newer one, the
  // second a run of a half killed during its fill, drained while the filler
  // holds the next half.
`ifdef RUN_COVERS
  logic run_counted;
  logic older;
  logic killed;

  always_comb begin
    run_counted = run_done != '0 && int'(run_half) < PARTS;
    older = 1'b0;
    killed = 1'b0;
    for (int p = 0; p < PARTS; p++) begin
      if (int'(run_half) == p && int'(shadow_fill) == p && shadow_given == '1) older = 1'b1;
      if (int'(run_half) == p && int'(shadow_fill) != p && own_state[3*p+:3] == DRAINED) begin
        killed = 1'b1;
      end
    end
  end

  c_older_runs :
  cover property (@(posedge clk) rst_n && run_counted && older);

  c_killed_runs :
  cover property (@(posedge clk) rst_n && run_counted && killed);
`endif

endmodule
