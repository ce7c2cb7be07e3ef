// ============================================================================
// ms_rot_checker.sv : ms_rot ownership, credit, launch and spill assertions
// ============================================================================

module ms_rot_checker (
    clk,
    rst_n,
    tile_vec_drain_valid,
    tile_vec_drain_info,
    rot_vec_drain_done,
    rot_vec_rd_en,
    tile_dec_drain_valid,
    tile_dec_drain_info,
    rot_dec_drain_done,
    rot_q_rd_en,
    rot_r_rd_en,
    pack_credit,
    rot_vec_valid,
    rot_vec_marker,
    rot_vec_info,
    rot_vec_index,
    credit,
    issue,
    launch,
    tile_taken,
    launch_ready,
    launch_present,
    killed,
    apri_tile,
    index,
    llr_apri_avail,
    rot_apri_next,
    rot_spill_valid,
    dma_spill_ready,
    rot_spill_end,
    rot_spill_first,
    rot_spill_last,
    rot_spill_tag,
    rot_spill_addr,
    rot_spill_data,
    rot_spill_strb,
    rot_spill_stats
);

  `include "ms_defs.vh"

  parameter int SLOTS = 32;
  parameter int CREDIT_W = 6;
  parameter int ITERATIVE = 0;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic tile_vec_drain_valid;
  input logic [MS_TINFO_W-1:0] tile_vec_drain_info;
  input logic rot_vec_drain_done;
  input logic rot_vec_rd_en;
  input logic tile_dec_drain_valid;
  input logic [MS_TINFO_W-1:0] tile_dec_drain_info;
  input logic rot_dec_drain_done;
  input logic rot_q_rd_en;
  input logic rot_r_rd_en;
  input logic pack_credit;
  input logic rot_vec_valid;
  input logic rot_vec_marker;
  input logic [MS_TINFO_W-1:0] rot_vec_info;
  input logic [MS_VEC_IDX_W-1:0] rot_vec_index;
  input logic [CREDIT_W-1:0] credit;
  input logic issue;
  input logic launch;
  input logic tile_taken;
  input logic launch_ready;
  input logic launch_present;
  input logic killed;
  input logic apri_tile;
  input logic [MS_VEC_IDX_W-1:0] index;
  input logic [MS_VEC_IDX_W-1:0] llr_apri_avail;
  input logic rot_apri_next;
  input logic rot_spill_valid;
  input logic dma_spill_ready;
  input logic rot_spill_end;
  input logic rot_spill_first;
  input logic rot_spill_last;
  input logic [MS_TAG_W-1:0] rot_spill_tag;
  input logic [MS_AXI_AW-1:0] rot_spill_addr;
  input logic [MS_AXI_DW-1:0] rot_spill_data;
  input logic [MS_AXI_SW-1:0] rot_spill_strb;
  input logic [MS_DMA_STATS_W-1:0] rot_spill_stats;

  localparam logic [MS_TINFO_W-1:0] KILL = 1 << MS_TINFO_KILL;
  localparam logic [MS_TINFO_W-1:0] EMPTY = 1 << MS_TINFO_EMPTY;
  localparam logic [MS_VEC_IDX_W-1:0] LAST_INDEX = MS_TILE_VECTORS - 1;

  logic [7:0] since_reset;
  logic [MS_VEC_IDX_W-1:0] next_index;
  logic [MS_TINFO_W-1:0] tile_info;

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
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> launch_present);

  // The output registers take the launch
  a_launch_output :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 8'd1 |->
    rot_vec_valid == $past(
      launch
  ));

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

  // --------------------------------------------------------------------------
  // A-priori gating
  // --------------------------------------------------------------------------
  a_apri_word_on_chip :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && apri_tile && !killed |-> index < llr_apri_avail);

  // The count shows the next frame only from the second cycle after the
  // pulse, which the slot of four cycles covers
  a_apri_next_slot :
  assert property (@(posedge clk) disable iff (!rst_n) issue && since_reset >= 8'd3 |-> !$past(
      rot_apri_next, 1
  ) && !$past(
      rot_apri_next, 2
  ) && !$past(
      rot_apri_next, 3
  ));

  // --------------------------------------------------------------------------
  // Spill queue
  // --------------------------------------------------------------------------
  logic                 spill_in_run;
  logic [MS_AXI_AW-1:0] spill_next_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_in_run    <= 1'b0;
      spill_next_addr <= '0;
    end else if (rot_spill_valid && dma_spill_ready && !rot_spill_end) begin
      spill_in_run    <= !rot_spill_last;
      spill_next_addr <= rot_spill_addr + 40'd32;
    end
  end

  a_spill_uplink_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ITERATIVE == 0 |-> !rot_spill_valid && !rot_apri_next);

  a_spill_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      rot_spill_valid
  ) && (!rot_spill_valid || !$isunknown(
      {rot_spill_end, rot_spill_first, rot_spill_last, rot_spill_tag, rot_spill_addr, rot_spill_strb}
  )));

  a_spill_hold :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 8'd1 && $past(
      rot_spill_valid && !dma_spill_ready
  ) |-> rot_spill_valid && $stable(
      {rot_spill_end, rot_spill_first, rot_spill_last, rot_spill_tag,
                                  rot_spill_addr, rot_spill_data, rot_spill_strb}
  ));

  a_spill_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_spill_valid |-> rot_spill_strb == (rot_spill_end ? 32'd0 : '1) && rot_spill_stats == '0);

  a_spill_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_spill_valid && !rot_spill_end |-> rot_spill_addr[4:0] == 5'd0);

  // Runs are whole: a beat that does not open a run follows the previous
  // beat of the run, and a job end never cuts a run
  a_spill_run_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_spill_valid && !rot_spill_end && rot_spill_first |-> !spill_in_run);

  a_spill_run_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_spill_valid && !rot_spill_end && !rot_spill_first |->
      spill_in_run && rot_spill_addr == spill_next_addr);

  a_spill_end_between_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_spill_valid && rot_spill_end |-> !spill_in_run);

  c_spill_stall :
  cover property (@(posedge clk) disable iff (!rst_n) rot_spill_valid && !dma_spill_ready);

  c_apri_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    apri_tile && !killed && !issue && !rot_apri_next && index >= llr_apri_avail &&
    tile_vec_drain_valid && tile_dec_drain_valid && credit != '0);

  c_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
    credit == '0 && tile_vec_drain_valid && tile_dec_drain_valid);

endmodule

bind ms_rot ms_rot_checker #(
    .SLOTS    (MS_PACK_SLOTS),
    .CREDIT_W (CREDIT_W),
    .ITERATIVE(ITERATIVE)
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
    .launch              (rot_launch),
    .tile_taken          (rot_tile_q),
    .launch_ready        (rot_launch_ready),
    .launch_present      (rot_launch_present),
    .killed              (rot_killed),
    .apri_tile           (rot_apri),
    .index               (rot_index_q),
    .llr_apri_avail      (llr_apri_avail),
    .rot_apri_next       (rot_apri_next),
    .rot_spill_valid     (rot_spill_valid),
    .dma_spill_ready     (dma_spill_ready),
    .rot_spill_end       (rot_spill_end),
    .rot_spill_first     (rot_spill_first),
    .rot_spill_last      (rot_spill_last),
    .rot_spill_tag       (rot_spill_tag),
    .rot_spill_addr      (rot_spill_addr),
    .rot_spill_data      (rot_spill_data),
    .rot_spill_strb      (rot_spill_strb),
    .rot_spill_stats     (rot_spill_stats)
);
