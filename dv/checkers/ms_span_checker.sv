// ============================================================================
// ms_span_checker.sv : search pipeline, level and queue assertions
// ============================================================================

// ----------------------------------------------------------------------------
// Search pipeline
// ----------------------------------------------------------------------------
module ms_span_checker #(
    parameter int LATENCY   = 34,
    parameter int SIDE_READ = 31
) (
    clk,
    rst_n,
    rot_vec_valid,
    rot_vec_marker,
    span_leaf_valid,
    span_leaf_group,
    span_leaf_ok,
    span_vec_marker,
    span_vec_info,
    span_vec_index,
    span_vec_side,
    span_side_read
);

  `include "ms_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rot_vec_valid;
  input logic rot_vec_marker;
  input logic span_leaf_valid;
  input logic [MS_SPAN_GROUP_W-1:0] span_leaf_group;
  input logic [MS_LANES-1:0] span_leaf_ok;
  input logic span_vec_marker;
  input logic [MS_TINFO_W-1:0] span_vec_info;
  input logic [MS_VEC_IDX_W-1:0] span_vec_index;
  input logic [MS_VSIDE_W-1:0] span_vec_side;
  input logic span_side_read;

  localparam logic [MS_SPAN_GROUP_W-1:0] GROUP_FIRST = '0;
  localparam logic [MS_SPAN_GROUP_W-1:0] GROUP_LAST = '1;

  logic [7:0] since_reset;
  logic       first_group;
  logic       settled;

  // Cycles since reset, so that $past never looks across a reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != '1) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign first_group = span_leaf_valid && span_leaf_group == GROUP_FIRST;
  assign settled     = since_reset >= 8'(LATENCY);

  // --------------------------------------------------------------------------
  // Launches
  // --------------------------------------------------------------------------
  a_launch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && since_reset >= 8'd3 |->
      !$past(
      rot_vec_valid, 1
  ) && !$past(
      rot_vec_valid, 2
  ) && !$past(
      rot_vec_valid, 3
  ));

  a_launch_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rot_vec_valid));

  // --------------------------------------------------------------------------
  // Fixed latency and group order
  // --------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> first_group == $past(
      rot_vec_valid, LATENCY
  ));

  a_no_leaf_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset < 8'(LATENCY) |-> !span_leaf_valid);

  a_side_read_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset > 8'(SIDE_READ) |-> span_side_read == $past(
      rot_vec_valid, SIDE_READ + 1
  ));

  a_group_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_leaf_group != GROUP_LAST |=>
      span_leaf_valid && span_leaf_group == $past(
      span_leaf_group
  ) + 1'b1);

  a_group_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    !span_leaf_valid || span_leaf_group == GROUP_LAST |=>
      !span_leaf_valid || span_leaf_group == GROUP_FIRST);

  a_leaf_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      span_leaf_valid
  ) && (!span_leaf_valid || !$isunknown(
      {span_leaf_group, span_leaf_ok, span_vec_marker}
  )));

  // --------------------------------------------------------------------------
  // Side band
  // --------------------------------------------------------------------------
  a_side_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_leaf_group != GROUP_FIRST |->
      $stable(
      {span_vec_marker, span_vec_info, span_vec_index, span_vec_side}
  ));

  // --------------------------------------------------------------------------
  // Leaf slots
  // --------------------------------------------------------------------------
  a_slot0_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_group && !span_vec_marker |-> span_leaf_ok[0]);

  a_marker_no_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_vec_marker |-> span_leaf_ok == '0);

  // Valid slots are the ones below the leaf count, so they form a prefix
  a_ok_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid |-> (span_leaf_ok & (span_leaf_ok + 1'b1)) == '0);

  a_ok_prefix_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_leaf_group != GROUP_FIRST && $past(
      span_leaf_ok
  ) != '1 |-> span_leaf_ok == '0);

  c_marker :
  cover property (@(posedge clk) disable iff (!rst_n) first_group && span_vec_marker);

  c_full_list :
  cover property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_leaf_group == GROUP_LAST && span_leaf_ok == '1);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rot_vec_valid && $past(rot_vec_valid, 4));

endmodule

// ----------------------------------------------------------------------------
// One level
// ----------------------------------------------------------------------------
module ms_span_level_checker (
    clk,
    rst_n,
    acc_valid,
    in_dist,
    out_dist,
    x_valid,
    x_active,
    x_mod,
    out_x
);

  `include "ms_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic acc_valid;
  input logic [MS_LANES*MS_DIST_W-1:0] in_dist;
  input logic [MS_LANES*MS_DIST_W-1:0] out_dist;
  input logic x_valid;
  input logic x_active;
  input logic [MS_D_MOD_W-1:0] x_mod;
  input logic [MS_LANES*MS_SYM_X_W-1:0] out_x;

  // The slicer's modulation is one stage ahead of its symbol
  logic        [MS_D_MOD_W-1:0] x_mod_q;
  logic signed [  MS_SYM_X_W:0] x_limit;

  always_ff @(posedge clk) begin
    x_mod_q <= x_mod;
  end

  assign x_limit = (MS_SYM_X_W + 1)'((2 << x_mod_q) - 1);

  genvar lane;
  generate
    for (lane = 0; lane < MS_LANES; lane++) begin : g_lane
      // Distances never decrease along a path
      a_dist_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n)
        acc_valid |=> out_dist[lane*MS_DIST_W+:MS_DIST_W] >= $past(
          in_dist[lane*MS_DIST_W+:MS_DIST_W]
      ));

      a_x_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
        x_valid && x_active |-> out_x[lane*MS_SYM_X_W] && $signed(
          out_x[lane*MS_SYM_X_W+:MS_SYM_X_W]
      ) <= x_limit && $signed(
          out_x[lane*MS_SYM_X_W+:MS_SYM_X_W]
      ) >= -x_limit);

      a_x_inactive :
      assert property (@(posedge clk) disable iff (!rst_n)
        x_valid && !x_active |-> out_x[lane*MS_SYM_X_W+:MS_SYM_X_W] == '0);
    end
  endgenerate

endmodule

// ----------------------------------------------------------------------------
// Vector field queue
// ----------------------------------------------------------------------------
module ms_span_ring_checker #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   pop,
    input logic                   head_valid,
    input logic [$clog2(DEPTH):0] count,
    input logic [      WIDTH-1:0] head_data,
    input logic [      WIDTH-1:0] read_data
);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= ($clog2(DEPTH) + 1)'(DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count < ($clog2(
      DEPTH
  ) + 1)'(DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // The registered head is chosen a cycle early and must match the entry
  // at the read pointer
  a_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_data === read_data)
  else $error("ms_span_ring: registered head differs from the entry at the read pointer");

endmodule

bind ms_span ms_span_checker #(
    .LATENCY  (MS_SPAN_LATENCY),
    .SIDE_READ(SIDE_READ_STAGE)
) u_ms_span_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .rot_vec_valid  (rot_vec_valid),
    .rot_vec_marker (rot_vec_marker),
    .span_leaf_valid(span_leaf_valid),
    .span_leaf_group(span_leaf_group),
    .span_leaf_ok   (span_leaf_ok),
    .span_vec_marker(span_vec_marker),
    .span_vec_info  (span_vec_info),
    .span_vec_index (span_vec_index),
    .span_vec_side  (span_vec_side),
    .span_side_read (span_side_read)
);

bind ms_span_level ms_span_level_checker u_ms_span_level_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .acc_valid(level_valid_q[LAST_STAGE-1]),
    .in_dist  (in_dist),
    .out_dist (out_dist),
    .x_valid  (level_valid_q[MS_LEVEL_X_LAT]),
    .x_active (level_active_s5),
    .x_mod    (level_mod_s4),
    .out_x    (out_x)
);

bind ms_span_ring ms_span_ring_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ms_span_ring_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .count     (ring_count_q),
    .head_data (ring_head_q),
    .read_data (ring_data_q[ring_rd_q])
);
