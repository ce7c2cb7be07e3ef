// ============================================================================
// ms_own_run_shadow.sv : reference of a tile store handed over by run
// ============================================================================

module ms_own_run_shadow #(
    parameter int PARTS = 2,
    parameter int RUNS  = 14
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  fill_done,
    input  logic [          17:0] fill_info,
    input  logic                  fill_ready,
    input  logic [      RUNS-1:0] run_done,
    input  logic [           3:0] run_half,
    input  logic                  drain_done,
    input  logic                  drain_valid,
    output logic [           3:0] shadow_fill,
    output logic [           3:0] shadow_drain,
    output logic                  expect_ready,
    output logic                  expect_valid,
    output logic [          17:0] shadow_head,
    output logic [      RUNS-1:0] shadow_head_runs,
    output logic [     PARTS-1:0] shadow_given,
    output logic [     PARTS-1:0] shadow_record,
    output logic [RUNS*PARTS-1:0] filler_runs,
    output logic [RUNS*PARTS-1:0] drainer_runs
);

  // A half is given from its record until it is drained and every run has
  // been handed over, and recorded from its record until its drain. The
  // fill pointer moves on at the record. The filler holds the half at its
  // fill pointer while that half is not given, and the runs not yet handed
  // over of every given half. The drainer holds its half while recorded and
  // sees only the runs handed over. Run pulses count only in a half whose
  // record has been given, at the latest with them.
  logic [  18*PARTS-1:0] shadow_info;
  logic [RUNS*PARTS-1:0] shadow_runs;
  logic                  fill_fire;
  logic                  drain_fire;

  assign fill_fire  = fill_done && fill_ready;
  assign drain_fire = drain_done && drain_valid;

  function automatic logic [3:0] next_part(input logic [3:0] part);
    return (int'(part) == PARTS - 1) ? 4'd0 : part + 4'd1;
  endfunction

  // --------------------------------------------------------------------------
  // Owners
  // --------------------------------------------------------------------------
  always_comb begin
    expect_ready     = 1'b0;
    expect_valid     = 1'b0;
    shadow_head      = '0;
    shadow_head_runs = '0;
    filler_runs      = '0;
    drainer_runs     = '0;
    for (int p = 0; p < PARTS; p++) begin
      if (int'(shadow_drain) == p) begin
        expect_valid     = shadow_record[p];
        shadow_head      = shadow_info[18*p+:18];
        shadow_head_runs = shadow_runs[RUNS*p+:RUNS];
        if (shadow_record[p]) drainer_runs[RUNS*p+:RUNS] = shadow_runs[RUNS*p+:RUNS];
      end
      if (int'(shadow_fill) == p) expect_ready = !shadow_given[p];
      if (int'(shadow_fill) == p || shadow_given[p]) begin
        filler_runs[RUNS*p+:RUNS] = ~shadow_runs[RUNS*p+:RUNS];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Handovers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_fill   <= '0;
      shadow_drain  <= '0;
      shadow_given  <= '0;
      shadow_record <= '0;
      shadow_runs   <= '0;
      shadow_info   <= '0;
    end else begin
      logic [     PARTS-1:0] given;
      logic [     PARTS-1:0] record;
      logic [RUNS*PARTS-1:0] runs;

      given  = shadow_given;
      record = shadow_record;
      runs   = shadow_runs;

      for (int p = 0; p < PARTS; p++) begin
        if (fill_fire && int'(shadow_fill) == p) begin
          given[p]  = 1'b1;
          record[p] = 1'b1;
          shadow_info[18*p+:18] <= fill_info;
        end
        if (given[p] && int'(run_half) == p) runs[RUNS*p+:RUNS] = runs[RUNS*p+:RUNS] | run_done;
        if (drain_fire && int'(shadow_drain) == p) record[p] = 1'b0;

        // Free once drained with every run handed over, and then empty
        if (given[p] && !record[p] && runs[RUNS*p+:RUNS] == '1) given[p] = 1'b0;
        if (!given[p]) runs[RUNS*p+:RUNS] = '0;
      end
      if (fill_fire) shadow_fill <= next_part(shadow_fill);
      if (drain_fire) shadow_drain <= next_part(shadow_drain);

      shadow_given  <= given;
      shadow_record <= record;
      shadow_runs   <= runs;
    end
  end

endmodule
