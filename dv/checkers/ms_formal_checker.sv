// ============================================================================
// ms_formal_checker.sv : formal proof properties in simulation
// ============================================================================

// ----------------------------------------------------------------------------
// Slicer rank order
// ----------------------------------------------------------------------------
module ms_formal_slicer_checker #(
    parameter int LANES = 16
) (
    input logic               clk,
    input logic               rst_n,
    input logic               valid,
    input logic [        1:0] mod,
    input logic [4*LANES-1:0] rank,
    input logic [6*LANES-1:0] eps_int,
    input logic [5*LANES-1:0] x
);

  // Every eps inside one step of eps_int has the same order of points, and
  // the middle of the step ties with none, so the point of rank t is the one
  // with exactly t points closer to that middle.
  function automatic int closer_points(input logic [1:0] mod, input logic [5:0] high,
                                       input logic [4:0] point);
    int pam;
    int middle;
    int own;
    int count;
    pam    = 2 << mod;
    middle = 1024 * int'($signed(high)) + 512;
    own    = middle - 1024 * int'($signed(point));
    own    = (own < 0) ? -own : own;
    count  = 0;
    for (int other = 1 - pam; other < pam; other += 2) begin
      int gap;
      gap = middle - 1024 * other;
      gap = (gap < 0) ? -gap : gap;
      if (gap < own) count++;
    end
    return count;
  endfunction

  function automatic logic legal_point(input logic [1:0] mod, input logic [4:0] point);
    int limit;
    limit = (2 << mod) - 1;
    return point[0] && int'($signed(point)) <= limit && int'($signed(point)) >= -limit;
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wire [3:0] lane_rank = rank[4*lane+:4];
    wire [5:0] lane_eps = eps_int[6*lane+:6];
    wire [4:0] lane_x = x[5*lane+:5];
    wire       lane_check = valid && int'(lane_rank) < (2 << mod);

    a_slicer_inside :
    assert property (@(posedge clk) disable iff (!rst_n) lane_check |-> legal_point(mod, lane_x))
    else $error("slicer lane %0d: point %0d outside the axis", lane, $signed(lane_x));

    a_slicer_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_check |-> closer_points(mod, lane_eps, lane_x) == int'(lane_rank))
    else
      $error(
          "slicer lane %0d: eps step %0d rank %0d gave point %0d",
          lane,
          $signed(
              lane_eps
          ),
          lane_rank,
          $signed(
              lane_x
          )
      );
  end

endmodule

// ----------------------------------------------------------------------------
// Tile part ownership
// ----------------------------------------------------------------------------
module ms_formal_own_checker (
    clk,
    rst_n,
    fill_ready,
    drain_valid,
    fill_part,
    drain_part
);

  `include "ms_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic fill_ready;
  input logic drain_valid;
  input logic [MS_PART_W-1:0] fill_part;
  input logic [MS_PART_W-1:0] drain_part;

  a_own_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_ready && drain_valid |-> fill_part != drain_part)
  else $error("part %0d offered to the filler and the drainer", fill_part);

endmodule

// ----------------------------------------------------------------------------
// Completion order and index
// ----------------------------------------------------------------------------
module ms_formal_cmpl_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         jobq_start_valid,
    input logic [  1:0] jobq_start_slot,
    input logic [  1:0] jobq_start_ring,
    input logic [ 15:0] jobq_start_index,
    input logic         jobq_cmpl_valid,
    input logic         dma_cmpl_ready,
    input logic [255:0] jobq_cmpl_data,
    input logic         dma_cmpl_done,
    input logic [  1:0] dma_cmpl_resp,
    input logic [ 63:0] jobq_ring_done
);

  localparam int C_RING_LSB = 40;
  localparam int C_SLOT_LSB = 42;
  localparam int C_INDEX_LSB = 48;

  // Started jobs by slot, the record in flight and each ring's last response.
  // The previous cycle is kept in registers rather than taken with $past,
  // which gave false failures under Verilator.
  logic [ 1:0] job_ring         [4];
  logic [15:0] job_index        [4];
  logic [ 1:0] flight_ring;
  logic [15:0] flight_index;
  logic [ 3:0] ring_clean;
  logic [ 3:0] ring_hit;
  logic        settled;
  logic        record_ok;
  logic [63:0] done_before;
  logic [ 3:0] hit_before;
  logic [ 3:0] clean_before;
  logic [15:0] index_before;

  wire  [ 1:0] record_slot = jobq_cmpl_data[C_SLOT_LSB+:2];

  assign record_ok = dma_cmpl_done && !dma_cmpl_resp[1];
  assign ring_hit  = record_ok ? 4'd1 << flight_ring : 4'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_ring  <= '0;
      flight_index <= '0;
      ring_clean   <= '1;
      settled      <= 1'b0;
      done_before  <= '0;
      hit_before   <= '0;
      clean_before <= '0;
      index_before <= '0;
    end else begin
      settled      <= 1'b1;
      done_before  <= jobq_ring_done;
      hit_before   <= ring_hit;
      clean_before <= ring_clean;
      index_before <= flight_index;
      if (jobq_cmpl_valid && dma_cmpl_ready) begin
        flight_ring  <= jobq_cmpl_data[C_RING_LSB+:2];
        flight_index <= jobq_cmpl_data[C_INDEX_LSB+:16];
      end
      if (dma_cmpl_done) begin
        ring_clean[flight_ring] <= record_ok;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (jobq_start_valid) begin
      job_ring[jobq_start_slot]  <= jobq_start_ring;
      job_index[jobq_start_slot] <= jobq_start_index;
    end
  end

  a_record_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_cmpl_valid |->
      jobq_cmpl_data[C_RING_LSB+:2] == job_ring[record_slot] &&
      jobq_cmpl_data[C_INDEX_LSB+:16] == job_index[record_slot])
  else $error("record of slot %0d does not carry the ring and index its job started with", record_slot);

  for (genvar r = 0; r < 4; r++) begin : g_ring
    wire [15:0] done = jobq_ring_done[16*r+:16];
    wire [15:0] done_last = done_before[16*r+:16];

    a_done_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && done != done_last |-> hit_before[r] && done == index_before + 16'd1)
    else $error("ring %0d: DONE moved to %0d without a written record", r, done);

    a_done_by_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && hit_before[r] && clean_before[r] |-> done == done_last + 16'd1)
    else $error("ring %0d: DONE did not advance by one", r);
  end

endmodule

// ----------------------------------------------------------------------------
// Binds
// ----------------------------------------------------------------------------
bind ms_span_level ms_formal_slicer_checker #(
    .LANES(MS_LANES / 2)
) u_ms_formal_slicer_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .valid  (level_valid_q[MS_LEVEL_RANK_LAT] & level_active_s4),
    .mod    (level_mod_s4),
    .rank   (in_rank),
    .eps_int({
      g_lane[7].lane_eps_s4,
      g_lane[6].lane_eps_s4,
      g_lane[5].lane_eps_s4,
      g_lane[4].lane_eps_s4,
      g_lane[3].lane_eps_s4,
      g_lane[2].lane_eps_s4,
      g_lane[1].lane_eps_s4,
      g_lane[0].lane_eps_s4
    }),
    .x      ({
      g_lane[7].lane_slice,
      g_lane[6].lane_slice,
      g_lane[5].lane_slice,
      g_lane[4].lane_slice,
      g_lane[3].lane_slice,
      g_lane[2].lane_slice,
      g_lane[1].lane_slice,
      g_lane[0].lane_slice
    })
);

bind ms_tile_own ms_formal_own_checker u_ms_formal_own_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .fill_ready (fill_ready),
    .drain_valid(drain_valid),
    .fill_part  (fill_part),
    .drain_part (drain_part)
);

bind ms_jobq ms_formal_cmpl_checker u_ms_formal_cmpl_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .jobq_start_valid(jobq_start_valid),
    .jobq_start_slot (jobq_start_slot),
    .jobq_start_ring (jobq_start_ring),
    .jobq_start_index(jobq_start_index),
    .jobq_cmpl_valid (jobq_cmpl_valid),
    .dma_cmpl_ready  (dma_cmpl_ready),
    .jobq_cmpl_data  (jobq_cmpl_data),
    .dma_cmpl_done   (dma_cmpl_done),
    .dma_cmpl_resp   (dma_cmpl_resp),
    .jobq_ring_done  (jobq_ring_done)
);
