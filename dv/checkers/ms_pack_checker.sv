// ============================================================================
// ms_pack_checker.sv : ms_pack credit, run and stream assertions
// ============================================================================

module ms_pack_checker (
    clk,
    rst_n,
    regs_slot_desc,
    llr_vec_valid,
    llr_vec_marker,
    llr_vec_info,
    llr_vec_index,
    pack_credit,
    pack_buffered,
    pack_wr_valid,
    dma_wr_ready,
    pack_wr_end,
    pack_wr_first,
    pack_wr_last,
    pack_wr_tag,
    pack_wr_addr,
    pack_wr_data,
    pack_wr_strb,
    pack_wr_stats,
    extr_tvalid,
    extr_tready,
    extr_tdata,
    extr_tlast
);

  `include "ms_defs.vh"

  parameter int ITERATIVE = 0;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input logic llr_vec_valid;
  input logic llr_vec_marker;
  input logic [MS_TINFO_W-1:0] llr_vec_info;
  input logic [MS_VEC_IDX_W-1:0] llr_vec_index;
  input logic pack_credit;
  input logic [$clog2(MS_PACK_SLOTS+1)-1:0] pack_buffered;
  input logic pack_wr_valid;
  input logic dma_wr_ready;
  input logic pack_wr_end;
  input logic pack_wr_first;
  input logic pack_wr_last;
  input logic [MS_TAG_W-1:0] pack_wr_tag;
  input logic [MS_AXI_AW-1:0] pack_wr_addr;
  input logic [MS_AXI_DW-1:0] pack_wr_data;
  input logic [MS_AXI_SW-1:0] pack_wr_strb;
  input logic [MS_DMA_STATS_W-1:0] pack_wr_stats;
  input logic extr_tvalid;
  input logic extr_tready;
  input logic [MS_STREAM_DW-1:0] extr_tdata;
  input logic extr_tlast;

  localparam int SLOTS = MS_PACK_SLOTS;
  localparam int VECTORS = MS_TILE_VECTORS;
  localparam int BEAT_AW = MS_AXI_AW - MS_DMA_BYTE_W;
  localparam int TILE_ID_W = MS_TINFO_TILE_LSB + MS_RB_W;
  localparam int COUNT_W = MS_PACK_COUNT_W;
  localparam int BEAT_BYTES = MS_AXI_SW;

  // --------------------------------------------------------------------------
  // Shadow state
  // --------------------------------------------------------------------------
  int                      outstanding;
  logic                    in_run;
  logic [     BEAT_AW-1:0] run_next_beat;
  logic [    MS_TAG_W-1:0] run_tag;
  int                      run_beats;
  int                      run_bytes;
  int                      run_bytes_now;
  int                      run_bytes_whole;
  int                      run_beats_most;
  logic                    vector_seen;
  logic [   TILE_ID_W-1:0] vector_tile;
  logic [MS_VEC_IDX_W-1:0] vector_next;
  logic                    complete_seen;
  logic [   TILE_ID_W-1:0] complete_tile;

  logic                    wr_fire;
  logic                    wr_data_beat;

  assign wr_fire      = pack_wr_valid && dma_wr_ready;
  assign wr_data_beat = wr_fire && !pack_wr_end;

  // Bytes of a whole run, 12 vectors of N Q bytes of the job on the tag
  always_comb begin
    logic [MS_DESC_W-1:0] desc;
    desc = regs_slot_desc[MS_DESC_W*pack_wr_tag+:MS_DESC_W];
    run_bytes_now = (pack_wr_first ? 0 : run_bytes) + $countones(pack_wr_strb);
    run_bytes_whole = MS_SUBCARRIERS * 2 * int'(desc[MS_D_N_LSB+:MS_D_N_W]) *
                      (int'(desc[MS_D_MOD_LSB+:MS_D_MOD_W]) + 1);
    // Whole run from the last byte of a beat, 25 beats at 8 layers of 256-QAM
    run_beats_most = (run_bytes_whole + 2 * BEAT_BYTES - 2) / BEAT_BYTES;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding   <= 0;
      in_run        <= 1'b0;
      run_beats     <= 0;
      run_bytes     <= 0;
      vector_seen   <= 1'b0;
      complete_seen <= 1'b0;
    end else begin
      outstanding <= outstanding + int'(llr_vec_valid) - int'(pack_credit);
      if (wr_data_beat) begin
        in_run        <= !pack_wr_last;
        run_next_beat <= pack_wr_addr[MS_AXI_AW-1:MS_DMA_BYTE_W] + 1'b1;
        run_tag       <= pack_wr_tag;
        run_beats     <= pack_wr_first ? 1 : run_beats + 1;
        run_bytes     <= run_bytes_now;
      end
      if (llr_vec_valid) begin
        vector_seen   <= !llr_vec_marker && (llr_vec_index != MS_VEC_IDX_W'(VECTORS - 1));
        vector_tile   <= llr_vec_info[TILE_ID_W-1:0];
        vector_next   <= llr_vec_index + 1'b1;
        complete_seen <= !llr_vec_marker && llr_vec_index == MS_VEC_IDX_W'(VECTORS - 1);
        complete_tile <= llr_vec_info[TILE_ID_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credits and buffer
  // --------------------------------------------------------------------------
  a_credit_budget :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= SLOTS)
  else $error("%0d vectors held against %0d credits", outstanding, SLOTS);

  a_credit_taken :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding >= 0)
  else $error("pack_credit returned a credit that was never taken");

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pack_buffered) <= outstanding)
  else $error("buffer holds %0d entries for %0d launched", pack_buffered, outstanding);

  // --------------------------------------------------------------------------
  // LLR vectors in
  // --------------------------------------------------------------------------
  // Vectors of a tile arrive in index order from 0. A marker may cut a tile
  // short but never directly follows its vector 167. A later job on the same
  // slot reuses the tag and tile number, so only the next launch is compared.
  a_vector_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_vec_valid && !llr_vec_marker |->
      (llr_vec_index == '0 && !vector_seen) ||
      (vector_seen && llr_vec_index == vector_next &&
       llr_vec_info[TILE_ID_W-1:0] == vector_tile))
  else
    $error(
        "vector %0d of tile %h out of order",
        llr_vec_index,
        llr_vec_info[MS_TINFO_TILE_LSB+:MS_RB_W]
    );

  a_vector_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_vec_valid && !llr_vec_marker |-> int'(llr_vec_index) < VECTORS)
  else $error("vector index %0d past the tile", llr_vec_index);

  a_marker_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_vec_valid && llr_vec_marker && vector_seen |->
      llr_vec_info[TILE_ID_W-1:0] == vector_tile)
  else $error("marker of tile %h cuts a different tile", llr_vec_info[MS_TINFO_TILE_LSB+:MS_RB_W]);

  a_marker_after_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_vec_valid && llr_vec_marker && complete_seen |->
      llr_vec_info[TILE_ID_W-1:0] != complete_tile)
  else
    $error(
        "marker follows the last vector of its own tile %h",
        llr_vec_info[MS_TINFO_TILE_LSB+:MS_RB_W]
    );

  // --------------------------------------------------------------------------
  // Write engine handshake
  // --------------------------------------------------------------------------
  a_wr_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_wr_valid && !dma_wr_ready |=> pack_wr_valid)
  else $error("pack_wr_valid dropped before it was taken");

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pack_wr_valid && !dma_wr_ready |=> $stable(
      {
        pack_wr_end,
        pack_wr_first,
        pack_wr_last,
        pack_wr_tag,
        pack_wr_addr,
        pack_wr_data,
        pack_wr_strb,
        pack_wr_stats
      }
  ))
  else $error("write entry changed while stalled");

  a_wr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({pack_wr_valid, pack_credit}))
  else $error("unknown pack_wr_valid or pack_credit");

  a_wr_entry_known :
  assert property (@(posedge clk) disable iff (!rst_n) pack_wr_valid |-> !$isunknown(
      {pack_wr_end, pack_wr_first, pack_wr_last, pack_wr_tag, pack_wr_addr, pack_wr_strb}
  ))
  else $error("unknown write entry");

  // --------------------------------------------------------------------------
  // Runs
  // --------------------------------------------------------------------------
  a_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_beat |-> pack_wr_addr[MS_DMA_BYTE_W-1:0] == '0)
  else $error("beat address %h not aligned", pack_wr_addr);

  a_first_outside_run :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_beat && pack_wr_first |-> !in_run)
  else $error("first beat inside an open run");

  a_beat_inside_run :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_beat && !pack_wr_first |-> in_run)
  else $error("beat outside a run");

  a_beat_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_beat && !pack_wr_first |->
      pack_wr_addr[MS_AXI_AW-1:MS_DMA_BYTE_W] == run_next_beat && pack_wr_tag == run_tag)
  else $error("beat %h does not follow its run", pack_wr_addr);

  a_first_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wr_data_beat && pack_wr_first |-> pack_wr_strb != 0)
  else $error("first beat of a run has no strobes");

  a_run_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_beat && !pack_wr_first |-> run_beats < run_beats_most)
  else $error("run of slot %0d longer than %0d beats", pack_wr_tag, run_beats_most);

  a_end_between_runs :
  assert property (@(posedge clk) disable iff (!rst_n) wr_fire && pack_wr_end |-> !in_run)
  else $error("job end inside a run");

  a_end_no_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire && pack_wr_end |-> pack_wr_strb == 0 && !pack_wr_first && !pack_wr_last)
  else $error("job end entry carries strobes or run flags");

  a_end_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_fire && pack_wr_end |->
      pack_wr_stats[COUNT_W+:COUNT_W] <= MS_PACK_BITS * pack_wr_stats[0+:COUNT_W] &&
      pack_wr_stats[2*COUNT_W+:COUNT_W] <= MS_PACK_BITS * pack_wr_stats[0+:COUNT_W])
  else $error("job end counts more flags than %0d per written vector", MS_PACK_BITS);

  // A run reaches the write engine only whole, whatever killed its job
  a_run_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_beat && pack_wr_last |-> run_bytes_now == run_bytes_whole)
  else
    $error(
        "run of slot %0d ending at %h holds %0d of its %0d bytes",
        pack_wr_tag,
        pack_wr_addr,
        run_bytes_now,
        run_bytes_whole
    );

  c_wr_stall :
  cover property (@(posedge clk) disable iff (!rst_n) pack_wr_valid && !dma_wr_ready);

  // --------------------------------------------------------------------------
  // Extrinsic stream
  // --------------------------------------------------------------------------
  if (ITERATIVE != 0) begin : g_stream
    a_stream_held :
    assert property (@(posedge clk) disable iff (!rst_n) extr_tvalid && !extr_tready |=> extr_tvalid)
    else $error("extr_tvalid dropped before it was taken");

    a_stream_stable :
    assert property (@(posedge clk) disable iff (!rst_n) extr_tvalid && !extr_tready |=> $stable(
        {extr_tdata, extr_tlast}
    ))
    else $error("stream beat changed while stalled");

    a_stream_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(extr_tvalid))
    else $error("unknown extr_tvalid");

    a_stream_known :
    assert property (@(posedge clk) disable iff (!rst_n) extr_tvalid |-> !$isunknown(
        {extr_tdata, extr_tlast}
    ))
    else $error("unknown stream beat");

    // The port offers nothing while ms_pack is in reset. The check starts at
    // the second edge in reset, because a reset held from time zero has no
    // falling edge and reaches the flops only at the first clock.
    logic reset_held_q = 1'b0;

    always @(posedge clk) reset_held_q <= !rst_n;

    a_stream_reset_idle :
    assert property (@(posedge clk) !rst_n && reset_held_q |-> !extr_tvalid)
    else $error("extr_tvalid while in reset");

    c_stream_stall :
    cover property (@(posedge clk) disable iff (!rst_n) extr_tvalid && !extr_tready);
  end else begin : g_no_stream
    a_stream_idle :
    assert property (@(posedge clk) extr_tvalid == 1'b0)
    else $error("extr_tvalid in the uplink build");
  end

endmodule

bind ms_pack ms_pack_checker #(
    .ITERATIVE(ITERATIVE)
) u_ms_pack_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .regs_slot_desc(regs_slot_desc),
    .llr_vec_valid (llr_vec_valid),
    .llr_vec_marker(llr_vec_marker),
    .llr_vec_info  (llr_vec_info),
    .llr_vec_index (llr_vec_index),
    .pack_credit   (pack_credit),
    .pack_buffered (pack_buffered),
    .pack_wr_valid (pack_wr_valid),
    .dma_wr_ready  (dma_wr_ready),
    .pack_wr_end   (pack_wr_end),
    .pack_wr_first (pack_wr_first),
    .pack_wr_last  (pack_wr_last),
    .pack_wr_tag   (pack_wr_tag),
    .pack_wr_addr  (pack_wr_addr),
    .pack_wr_data  (pack_wr_data),
    .pack_wr_strb  (pack_wr_strb),
    .pack_wr_stats (pack_wr_stats),
    .extr_tvalid   (extr_tvalid),
    .extr_tready   (extr_tready),
    .extr_tdata    (extr_tdata),
    .extr_tlast    (extr_tlast)
);
