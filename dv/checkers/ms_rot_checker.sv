// ============================================================================
// ms_rot_checker.sv : ms_rot ownership, credit and launch assertions
// ============================================================================

module ms_rot_checker #(
    parameter int SLOTS = 32,
    parameter int CREDIT_W = 6
) (
    input logic                clk,
    input logic                rst_n,
    input logic                tile_vec_drain_valid,
    input logic [        15:0] tile_vec_drain_info,
    input logic                rot_vec_drain_done,
    input logic                rot_vec_rd_en,
    input logic                tile_dec_drain_valid,
    input logic [        15:0] tile_dec_drain_info,
    input logic                rot_dec_drain_done,
    input logic                rot_q_rd_en,
    input logic                rot_r_rd_en,
    input logic                pack_credit,
    input logic                rot_vec_valid,
    input logic                rot_vec_marker,
    input logic [        15:0] rot_vec_info,
    input logic [         7:0] rot_vec_index,
    input logic [CREDIT_W-1:0] credit,
    input logic                issue,
    input logic                tile_taken,
    input logic                launch_ready,
    input logic                launch_present
);

  localparam logic [15:0] KILL = 16'h2000;
  localparam logic [15:0] EMPTY = 16'h8000;
  localparam logic [7:0] LAST_INDEX = 8'd167;

  logic [ 7:0] since_reset;
  logic [ 7:0] next_index;
  logic [15:0] tile_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
      next_index  <= '0;
      tile_info   <= '0;
    end else begin
      if (since_reset != '1) begin
        since_reset <= since_reset + 1'b1;
      end
      if (rot_vec_valid) begin
        next_index <= (rot_vec_marker || rot_vec_index == LAST_INDEX) ? 8'd0 : rot_vec_index + 8'd1;
        tile_info <= rot_vec_info;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_W'(SLOTS));

  a_issue_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> credit != '0);

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_credit |-> credit < CREDIT_W'(SLOTS) || issue);

  // --------------------------------------------------------------------------
  // Ownership
  // --------------------------------------------------------------------------
  a_vec_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rot_vec_rd_en |-> tile_vec_drain_valid);

  a_dec_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_q_rd_en || rot_r_rd_en |-> tile_dec_drain_valid);

  a_vec_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rot_vec_drain_done |-> tile_vec_drain_valid);

  a_dec_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rot_dec_drain_done |-> tile_dec_drain_valid);

  // Both stores hand over the same tile, and only the kill bit may differ
  a_same_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && !tile_taken |-> (tile_vec_drain_info & ~KILL) == (tile_dec_drain_info & ~KILL));

  a_reads_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rot_vec_rd_en, rot_q_rd_en, rot_r_rd_en, rot_vec_drain_done, rot_dec_drain_done}
  ));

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

  a_launch_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> launch_ready);

  a_launch_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) rot_vec_valid |-> launch_present);

  a_launch_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      rot_vec_valid
  ) && (!rot_vec_valid || !$isunknown(
      {rot_vec_marker, rot_vec_info, rot_vec_index}
  )));

  // Vectors of a tile launch in order from 0, and a tile ends with vector
  // 167 or with a marker
  a_index_order :
  assert property (@(posedge clk) disable iff (!rst_n) rot_vec_valid |-> rot_vec_index == next_index);

  a_tile_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && next_index != 8'd0 |-> rot_vec_info == tile_info || rot_vec_marker);

  a_marker_killed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && rot_vec_marker |-> (rot_vec_info & KILL) != '0);

  a_data_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && !rot_vec_marker |-> (rot_vec_info & (KILL | EMPTY)) == '0);

  c_tile_switch_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && !rot_vec_marker && rot_vec_index == 8'd0 && $past(
      rot_vec_valid, 4
  ) && $past(
      rot_vec_index, 4
  ) == LAST_INDEX);

  c_marker_mid_tile :
  cover property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && rot_vec_marker && rot_vec_index != 8'd0);

  c_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
    credit == '0 && tile_vec_drain_valid && tile_dec_drain_valid);

endmodule

bind ms_rot ms_rot_checker #(
    .SLOTS   (MS_PACK_SLOTS),
    .CREDIT_W(CREDIT_W)
) u_ms_rot_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tile_vec_drain_valid(tile_vec_drain_valid),
    .tile_vec_drain_info (tile_vec_drain_info),
    .rot_vec_drain_done  (rot_vec_drain_done),
    .rot_vec_rd_en       (rot_vec_rd_en),
    .tile_dec_drain_valid(tile_dec_drain_valid),
    .tile_dec_drain_info (tile_dec_drain_info),
    .rot_dec_drain_done  (rot_dec_drain_done),
    .rot_q_rd_en         (rot_q_rd_en),
    .rot_r_rd_en         (rot_r_rd_en),
    .pack_credit         (pack_credit),
    .rot_vec_valid       (rot_vec_valid),
    .rot_vec_marker      (rot_vec_marker),
    .rot_vec_info        (rot_vec_info),
    .rot_vec_index       (rot_vec_index),
    .credit              (rot_credit_q),
    .issue               (rot_issue),
    .tile_taken          (rot_tile_q),
    .launch_ready        (rot_launch_ready),
    .launch_present      (rot_launch_present)
);
