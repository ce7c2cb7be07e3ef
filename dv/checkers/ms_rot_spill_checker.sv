// ============================================================================
// ms_rot_spill_checker.sv : spill buffer room and queue assertions
// ============================================================================

module ms_rot_spill_checker (
    clk,
    rst_n,
    y_credit,
    r_credit,
    order_credit,
    launch_valid,
    launch_marker,
    y_wr_ptr,
    y_commit,
    y_dropped,
    order_push,
    order_ready,
    out_push,
    out_ready,
    r_load,
    r_left
);

  `include "ms_defs.vh"

  parameter int Y_DEPTH = 32;
  parameter int R_DEPTH = 8;
  parameter int ORDER_DEPTH = 8;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic [$clog2(Y_DEPTH + 1)-1:0] y_credit;
  input logic [$clog2(R_DEPTH + 1)-1:0] r_credit;
  input logic [$clog2(ORDER_DEPTH + 1)-1:0] order_credit;
  input logic launch_valid;
  input logic launch_marker;
  input logic [$clog2(Y_DEPTH)-1:0] y_wr_ptr;
  input logic [$clog2(Y_DEPTH)-1:0] y_commit;
  input logic [$clog2(Y_DEPTH)-1:0] y_dropped;
  input logic order_push;
  input logic order_ready;
  input logic out_push;
  input logic out_ready;
  input logic r_load;
  input logic [2:0] r_left;

  // --------------------------------------------------------------------------
  // Room
  // --------------------------------------------------------------------------
  a_y_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) y_credit <= 6'(Y_DEPTH));

  a_r_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) r_credit <= $bits(r_credit)'(R_DEPTH));

  a_order_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) order_credit <= $bits(
      order_credit
  )'(ORDER_DEPTH));

  // --------------------------------------------------------------------------
  // Buffers
  // --------------------------------------------------------------------------
  // The run being built lies between the commit and the write pointer
  a_y_partial_run :
  assert property (@(posedge clk) disable iff (!rst_n) 5'(y_wr_ptr - y_commit) < 5'd12);

  a_y_drop_marker :
  assert property (@(posedge clk) disable iff (!rst_n)
    y_dropped != 5'd0 |-> launch_valid && launch_marker);

  a_order_push :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_ready);

  a_out_push :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_ready);

  // An R record is staged only once the one before it has been written,
  // up to its last beat in the same cycle
  a_r_stage_free :
  assert property (@(posedge clk) disable iff (!rst_n) r_load |-> r_left <= 3'd1);

  c_y_drop :
  cover property (@(posedge clk) disable iff (!rst_n) y_dropped != 5'd0);

  c_y_no_room :
  cover property (@(posedge clk) disable iff (!rst_n) y_credit == 6'd0);

endmodule

bind ms_rot_spill ms_rot_spill_checker #(
    .Y_DEPTH    (Y_DEPTH),
    .R_DEPTH    (R_DEPTH),
    .ORDER_DEPTH(ORDER_DEPTH)
) u_ms_rot_spill_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .y_credit     (spill_y_credit_q),
    .r_credit     (spill_r_credit_q),
    .order_credit (spill_order_credit_q),
    .launch_valid (launch_valid),
    .launch_marker(launch_marker),
    .y_wr_ptr     (spill_y_wr_ptr_q),
    .y_commit     (spill_y_commit_q),
    .y_dropped    (spill_y_dropped),
    .order_push   (spill_s3_valid),
    .order_ready  (spill_order_ready),
    .out_push     (spill_d_valid),
    .out_ready    (unused_spill_out_ready),
    .r_load       (spill_r_load),
    .r_left       (spill_r_left_q)
);
