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
    input  logic                  drain_done,
    input  logic                  drain_valid,
    output logic [           3:0] shadow_fill,
    output logic [           3:0] shadow_drain,
    output logic                  expect_ready,
    output logic                  expect_valid,
    output logic [          17:0] shadow_head,
    output logic [      RUNS-1:0] shadow_head_runs,
    output logic [RUNS*PARTS-1:0] filler_runs,
    output logic [RUNS*PARTS-1:0] drainer_runs
);

  // The filler holds its half from the cycle it finds it free until it has
  // given the record and handed over every run. The drainer holds a half
  // from its record until its drain_done, and sees only the runs handed
  // over. A half is free when neither holds it.
  logic [  18*PARTS-1:0] shadow_info;
  logic [     PARTS-1:0] shadow_record;
  logic [RUNS*PARTS-1:0] shadow_runs;
  logic                  shadow_open;
  logic                  fill_fire;
  logic                  drain_fire;
  logic                  fill_held;

  assign fill_fire  = fill_done && fill_ready;
  assign drain_fire = drain_done && drain_valid;

  function automatic logic [3:0] next_part(input logic [3:0] part);
    return (int'(part) == PARTS - 1) ? 4'd0 : part + 4'd1;
  endfunction

  // --------------------------------------------------------------------------
  // Owners
  // --------------------------------------------------------------------------
  always_comb begin
    expect_ready     = !shadow_open && !shadow_record[shadow_fill];
    expect_valid     = shadow_record[shadow_drain];
    fill_held        = expect_ready || shadow_open;
    shadow_head      = '0;
    shadow_head_runs = '0;
    filler_runs      = '0;
    drainer_runs     = '0;
    for (int p = 0; p < PARTS; p++) begin
      if (int'(shadow_drain) == p) begin
        shadow_head      = shadow_info[18*p+:18];
        shadow_head_runs = shadow_runs[RUNS*p+:RUNS];
        if (shadow_record[p]) drainer_runs[RUNS*p+:RUNS] = shadow_runs[RUNS*p+:RUNS];
      end
      if (int'(shadow_fill) == p && fill_held) begin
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
      shadow_open   <= 1'b0;
      shadow_record <= '0;
      shadow_runs   <= '0;
      shadow_info   <= '0;
    end else begin
      logic [           3:0] fill;
      logic                  open;
      logic [     PARTS-1:0] record;
      logic [RUNS*PARTS-1:0] runs;

      fill   = shadow_fill;
      open   = shadow_open;
      record = shadow_record;
      runs   = shadow_runs;

      for (int p = 0; p < PARTS; p++) begin
        if (int'(fill) == p) begin
          if (fill_fire) begin
            record[p] = 1'b1;
            shadow_info[18*p+:18] <= fill_info;
            open = 1'b1;
          end
          if (fill_held) runs[RUNS*p+:RUNS] = runs[RUNS*p+:RUNS] | run_done;
        end
      end

      // Released once the record is given and every run handed over
      for (int p = 0; p < PARTS; p++) begin
        if (int'(shadow_fill) == p && open && runs[RUNS*p+:RUNS] == '1) begin
          open = 1'b0;
          fill = next_part(shadow_fill);
        end
      end

      for (int p = 0; p < PARTS; p++) begin
        if (drain_fire && int'(shadow_drain) == p) record[p] = 1'b0;
        // A half keeps its runs while recorded or held by the filler since
        // an earlier cycle, and a half newly found free starts with none
        if (!record[p] && !(int'(fill) == p && (open || (fill_held && int'(shadow_fill) == p)))) begin
          runs[RUNS*p+:RUNS] = '0;
        end
      end
      if (drain_fire) shadow_drain <= next_part(shadow_drain);

      shadow_fill   <= fill;
      shadow_open   <= open;
      shadow_record <= record;
      shadow_runs   <= runs;
    end
  end

endmodule
