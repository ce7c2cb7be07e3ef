// ============================================================================
// ms_tile_formal.sv : tile store handshake proof harness
// ============================================================================

module ms_tile_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] dma_vec_wr_en,
    input logic         dma_vec_wr_half,
    input logic [ 71:0] dma_vec_wr_row,
    input logic [255:0] dma_vec_wr_data,
    input logic [  3:0] dma_vec_wr_sym,
    input logic         dma_vec_fill_done,
    input logic [ 17:0] dma_vec_fill_info,
    input logic [ 13:0] dma_vec_run_done,
    input logic         dma_vec_run_half,
    input logic         rot_vec_rd_en,
    input logic         rot_vec_rd_half,
    input logic [ 71:0] rot_vec_rd_row,
    input logic [  3:0] rot_vec_rd_sym,
    input logic         rot_vec_drain_done,
    input logic [  7:0] dma_chn_wr_en,
    input logic         dma_chn_wr_half,
    input logic [ 63:0] dma_chn_wr_row,
    input logic [255:0] dma_chn_wr_data,
    input logic         dma_chn_fill_done,
    input logic [ 17:0] dma_chn_fill_info,
    input logic         sqrd_chn_rd_en,
    input logic         sqrd_chn_rd_half,
    input logic [ 63:0] sqrd_chn_rd_row,
    input logic         sqrd_chn_drain_done,
    input logic         sqrd_q_wr_en,
    input logic [  3:0] sqrd_q_wr_part,
    input logic [  5:0] sqrd_q_wr_addr,
    input logic [255:0] sqrd_q_wr_data,
    input logic         sqrd_r_wr_en,
    input logic [  3:0] sqrd_r_wr_part,
    input logic [  3:0] sqrd_r_wr_addr,
    input logic [511:0] sqrd_r_wr_data,
    input logic         sqrd_dec_fill_take,
    input logic [  2:0] sqrd_dec_fill_count,
    input logic         sqrd_dec_fill_done,
    input logic [ 17:0] sqrd_dec_fill_info,
    input logic [  1:0] rot_q_rd_en,
    input logic [  3:0] rot_q_rd_part,
    input logic [  5:0] rot_q_rd_addr,
    input logic [  3:0] rot_r_rd_en,
    input logic [  3:0] rot_r_rd_part,
    input logic [  3:0] rot_r_rd_addr,
    input logic         rot_dec_drain_done
);

  logic [ 255:0] tile_vec_rd_data;
  logic [ 255:0] tile_chn_rd_data;
  logic [ 511:0] tile_q_rd_data;
  logic [2047:0] tile_r_rd_data;
  logic          tile_vec_fill_ready;
  logic          tile_vec_drain_valid;
  logic [  17:0] tile_vec_drain_info;
  logic [  13:0] tile_vec_run_full;
  logic          tile_chn_fill_ready;
  logic          tile_chn_drain_valid;
  logic [  17:0] tile_chn_drain_info;
  logic          tile_dec_fill_ready;
  logic          tile_dec_drain_valid;
  logic [  17:0] tile_dec_drain_info;
  logic [   3:0] tile_dec_drain_part;
  logic [   2:0] tile_dec_freed;

  // RAMs are black boxes here, so only the handshakes are in the proof
  ms_tile u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dma_vec_wr_en       (dma_vec_wr_en),
      .dma_vec_wr_half     (dma_vec_wr_half),
      .dma_vec_wr_row      (dma_vec_wr_row),
      .dma_vec_wr_data     (dma_vec_wr_data),
      .dma_vec_wr_sym      (dma_vec_wr_sym),
      .tile_vec_fill_ready (tile_vec_fill_ready),
      .dma_vec_fill_done   (dma_vec_fill_done),
      .dma_vec_fill_info   (dma_vec_fill_info),
      .dma_vec_run_done    (dma_vec_run_done),
      .dma_vec_run_half    (dma_vec_run_half),
      .rot_vec_rd_en       (rot_vec_rd_en),
      .rot_vec_rd_half     (rot_vec_rd_half),
      .rot_vec_rd_row      (rot_vec_rd_row),
      .rot_vec_rd_sym      (rot_vec_rd_sym),
      .tile_vec_rd_data    (tile_vec_rd_data),
      .tile_vec_drain_valid(tile_vec_drain_valid),
      .tile_vec_drain_info (tile_vec_drain_info),
      .tile_vec_run_full   (tile_vec_run_full),
      .rot_vec_drain_done  (rot_vec_drain_done),
      .dma_chn_wr_en       (dma_chn_wr_en),
      .dma_chn_wr_half     (dma_chn_wr_half),
      .dma_chn_wr_row      (dma_chn_wr_row),
      .dma_chn_wr_data     (dma_chn_wr_data),
      .tile_chn_fill_ready (tile_chn_fill_ready),
      .dma_chn_fill_done   (dma_chn_fill_done),
      .dma_chn_fill_info   (dma_chn_fill_info),
      .sqrd_chn_rd_en      (sqrd_chn_rd_en),
      .sqrd_chn_rd_half    (sqrd_chn_rd_half),
      .sqrd_chn_rd_row     (sqrd_chn_rd_row),
      .tile_chn_rd_data    (tile_chn_rd_data),
      .tile_chn_drain_valid(tile_chn_drain_valid),
      .tile_chn_drain_info (tile_chn_drain_info),
      .sqrd_chn_drain_done (sqrd_chn_drain_done),
      .sqrd_q_wr_en        (sqrd_q_wr_en),
      .sqrd_q_wr_part      (sqrd_q_wr_part),
      .sqrd_q_wr_addr      (sqrd_q_wr_addr),
      .sqrd_q_wr_data      (sqrd_q_wr_data),
      .sqrd_r_wr_en        (sqrd_r_wr_en),
      .sqrd_r_wr_part      (sqrd_r_wr_part),
      .sqrd_r_wr_addr      (sqrd_r_wr_addr),
      .sqrd_r_wr_data      (sqrd_r_wr_data),
      .tile_dec_fill_ready (tile_dec_fill_ready),
      .sqrd_dec_fill_take  (sqrd_dec_fill_take),
      .sqrd_dec_fill_count (sqrd_dec_fill_count),
      .sqrd_dec_fill_done  (sqrd_dec_fill_done),
      .sqrd_dec_fill_info  (sqrd_dec_fill_info),
      .rot_q_rd_en         (rot_q_rd_en),
      .rot_q_rd_part       (rot_q_rd_part),
      .rot_q_rd_addr       (rot_q_rd_addr),
      .tile_q_rd_data      (tile_q_rd_data),
      .rot_r_rd_en         (rot_r_rd_en),
      .rot_r_rd_part       (rot_r_rd_part),
      .rot_r_rd_addr       (rot_r_rd_addr),
      .tile_r_rd_data      (tile_r_rd_data),
      .tile_dec_drain_valid(tile_dec_drain_valid),
      .tile_dec_drain_info (tile_dec_drain_info),
      .tile_dec_drain_part (tile_dec_drain_part),
      .tile_dec_freed      (tile_dec_freed),
      .rot_dec_drain_done  (rot_dec_drain_done)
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

  // The stores copy their records and read no bit of them but the last
  // part mark, so the proof keeps one tag bit, the kill bit and the mark
  // free and the other bits zero
  localparam logic [17:0] FREE_BITS = (18'd1 << 17) | (18'd1 << 13) | 18'd1;

  a_vec_info :
  assume property (@(posedge clk) (dma_vec_fill_info & ~FREE_BITS) == '0);

  a_chn_info :
  assume property (@(posedge clk) (dma_chn_fill_info & ~FREE_BITS) == '0);

  a_dec_info :
  assume property (@(posedge clk) (sqrd_dec_fill_info & ~FREE_BITS) == '0);

  // --------------------------------------------------------------------------
  // One shadow rotation per store
  // --------------------------------------------------------------------------
  logic [ 3:0] vec_fill;
  logic [ 3:0] vec_drain;
  logic        vec_ready;
  logic        vec_valid;
  logic [17:0] vec_head;
  logic [13:0] vec_head_runs;
  logic [ 1:0] vec_given;
  logic [ 1:0] vec_record;
  logic [27:0] vec_filler_runs;
  logic [27:0] vec_drainer_runs;
  logic [ 3:0] chn_fill;
  logic [ 3:0] chn_drain;
  logic [ 2:0] chn_held;
  logic [ 3:0] dec_take;
  logic [ 3:0] dec_fill;
  logic [ 3:0] dec_drain;
  logic [ 3:0] dec_taken;
  logic [ 3:0] dec_held;
  logic        dec_tile;
  logic [ 2:0] dec_head_size;
  logic [17:0] dec_head_info;
  logic [ 2:0] dec_freed;
  logic [11:0] dec_filler;
  logic [11:0] dec_kept;
  logic [11:0] dec_drainer;

  ms_own_run_shadow #(
      .PARTS(2),
      .RUNS (14)
  ) u_vec (
      .clk             (clk),
      .rst_n           (rst_n),
      .fill_done       (dma_vec_fill_done),
      .fill_info       (dma_vec_fill_info),
      .fill_ready      (tile_vec_fill_ready),
      .run_done        (dma_vec_run_done),
      .run_half        ({3'd0, dma_vec_run_half}),
      .drain_done      (rot_vec_drain_done),
      .drain_valid     (tile_vec_drain_valid),
      .shadow_fill     (vec_fill),
      .shadow_drain    (vec_drain),
      .expect_ready    (vec_ready),
      .expect_valid    (vec_valid),
      .shadow_head     (vec_head),
      .shadow_head_runs(vec_head_runs),
      .shadow_given    (vec_given),
      .shadow_record   (vec_record),
      .filler_runs     (vec_filler_runs),
      .drainer_runs    (vec_drainer_runs)
  );

  ms_own_shadow #(
      .PARTS(2)
  ) u_chn (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_done   (dma_chn_fill_done),
      .fill_info   (dma_chn_fill_info),
      .fill_ready  (tile_chn_fill_ready),
      .drain_done  (sqrd_chn_drain_done),
      .drain_valid (tile_chn_drain_valid),
      .drain_info  (tile_chn_drain_info),
      .shadow_fill (chn_fill),
      .shadow_drain(chn_drain),
      .shadow_held (chn_held)
  );

  ms_dec_shadow #(
      .PARTS(12)
  ) u_dec (
      .clk             (clk),
      .rst_n           (rst_n),
      .fill_take       (sqrd_dec_fill_take),
      .fill_count      (sqrd_dec_fill_count),
      .fill_done       (sqrd_dec_fill_done),
      .fill_info       (sqrd_dec_fill_info),
      .drain_done      (rot_dec_drain_done),
      .shadow_take     (dec_take),
      .shadow_fill     (dec_fill),
      .shadow_drain    (dec_drain),
      .shadow_taken    (dec_taken),
      .shadow_held     (dec_held),
      .shadow_tile     (dec_tile),
      .shadow_head_size(dec_head_size),
      .shadow_head_info(dec_head_info),
      .shadow_freed    (dec_freed),
      .shadow_filler   (dec_filler),
      .shadow_kept     (dec_kept),
      .shadow_drainer  (dec_drainer)
  );

  // Runs that the vector store gives each side, from its half states
  logic [27:0] vec_store_filler_runs;
  logic [27:0] vec_store_drainer_runs;

  always_comb begin
    vec_store_filler_runs  = '0;
    vec_store_drainer_runs = '0;
    for (int h = 0; h < 2; h++) begin
      if (u_dut.tile_vec_state[3*h+:3] != 3'd0) begin
        vec_store_filler_runs[14*h+:14] = ~u_dut.tile_vec_runs[14*h+:14];
      end
      if (int'(u_dut.tile_vec_drain_part) == h && u_dut.tile_vec_state[3*h+:3] == 3'd3) begin
        vec_store_drainer_runs[14*h+:14] = u_dut.tile_vec_runs[14*h+:14];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Part counters inside the store
  // --------------------------------------------------------------------------
  a_vec_parts :
  assert property (@(posedge clk) !rst_n ||
      (u_dut.tile_vec_fill_part == vec_fill && u_dut.tile_vec_drain_part == vec_drain));

  // The vector store hands its halves over run by run. A write names a run
  // that the filler still owns in the reference, and a read a run shown on
  // tile_vec_run_full, so the two never meet on one run.
  a_vec_handshake :
  assert property (@(posedge clk) !rst_n ||
      (tile_vec_fill_ready == vec_ready && tile_vec_drain_valid == vec_valid &&
       (!tile_vec_drain_valid || (tile_vec_drain_info == vec_head &&
                                  tile_vec_run_full == vec_head_runs))));

  a_vec_runs_apart :
  assert property (@(posedge clk) !rst_n || (vec_store_filler_runs & vec_store_drainer_runs) == '0);

  a_vec_filler_runs :
  assert property (@(posedge clk) !rst_n || vec_store_filler_runs == vec_filler_runs);

  a_vec_drainer_runs :
  assert property (@(posedge clk) !rst_n || vec_store_drainer_runs == vec_drainer_runs);

  a_chn_parts :
  assert property (@(posedge clk) !rst_n ||
      (u_dut.tile_chn_fill_part == chn_fill && u_dut.tile_chn_drain_part == chn_drain));

  a_dec_parts :
  assert property (@(posedge clk) !rst_n ||
      (u_dut.tile_dec_take_part == dec_take && u_dut.tile_dec_fill_part == dec_fill &&
       tile_dec_drain_part == dec_drain));

  // The decomposition store shows the oldest whole tile with the record of
  // its last part, and frees all of its parts at once
  a_dec_tile :
  assert property (@(posedge clk) !rst_n ||
      (tile_dec_drain_valid == dec_tile &&
       (!tile_dec_drain_valid || tile_dec_drain_info == dec_head_info) &&
       tile_dec_freed == dec_freed &&
       tile_dec_fill_ready == (dec_taken != 4'd0)));

  // Every decomposition part has exactly the owner of the reference
  logic dec_owners_ok;

  always_comb begin
    dec_owners_ok = 1'b1;
    for (int p = 0; p < 12; p++) begin
      if ((u_dut.tile_dec_state[3*p+:3] == 3'd1) != dec_filler[p] ||
          (u_dut.tile_dec_state[3*p+:3] == 3'd3) != dec_drainer[p] ||
          (u_dut.tile_dec_state[3*p+:3] == 3'd2 || u_dut.tile_dec_state[3*p+:3] == 3'd3) !=
          dec_kept[p] ||
          (u_dut.tile_dec_state[3*p+:3] == 3'd0) != !(dec_filler[p] || dec_kept[p]))
        dec_owners_ok = 1'b0;
    end
  end

  a_dec_owners :
  assert property (@(posedge clk) !rst_n || dec_owners_ok);

  // A read lane selects at most one part, and none for a first part past
  // the last, which then gives zero, never a RAM
  logic        dec_lanes_ok;
  logic [11:0] dec_lane;

  always_comb begin
    dec_lanes_ok = 1'b1;
    for (int g = 0; g < 2; g++) begin
      dec_lane = u_dut.tile_q_lane_part_q[12*g+:12];
      if ((dec_lane & (dec_lane - 12'd1)) != '0 ||
          (dec_lane == '0 && u_dut.tile_q_rd_select[256*g+:256] != '0))
        dec_lanes_ok = 1'b0;
    end
    for (int j = 0; j < 4; j++) begin
      dec_lane = u_dut.tile_r_lane_part_q[12*j+:12];
      if ((dec_lane & (dec_lane - 12'd1)) != '0 ||
          (dec_lane == '0 && u_dut.tile_r_rd_select[512*j+:512] != '0))
        dec_lanes_ok = 1'b0;
    end
  end

  a_dec_select :
  assert property (@(posedge clk) !rst_n || dec_lanes_ok);

  // --------------------------------------------------------------------------
  // Invariants for the induction
  // --------------------------------------------------------------------------
  // Each store's part states, runs and records follow its reference, the
  // vector halves recorded and not drained lie from the drain pointer up to
  // the fill pointer, and the span of the shown decomposition tile is its
  // part count
  logic [7:0] vec_state_ok;
  logic [1:0] chn_state_ok;
  logic [1:0] vec_recorded;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic [2:0] state;
      logic [2:0] vec_expect;
      logic [2:0] chn_expect;
      logic       chn_kept;
      state = u_dut.tile_vec_state[3*h+:3];
      if (vec_record[h]) vec_expect = (int'(vec_drain) == h) ? 3'd3 : 3'd2;
      else if (vec_given[h]) vec_expect = 3'd4;
      else if (int'(vec_fill) == h) vec_expect = 3'd1;
      else vec_expect = 3'd0;
      vec_state_ok[4*h] = state == vec_expect;
      vec_state_ok[4*h+1] = u_dut.tile_vec_runs[14*h+:14] == u_vec.shadow_runs[14*h+:14];
      vec_state_ok[4*h+3] = vec_given[h] || (!vec_record[h] && u_vec.shadow_runs[14*h+:14] == '0);
      vec_state_ok[4*h+2] = !vec_record[h] ||
          (h == 0 ? u_dut.u_vec_own.g_part[0].info_q : u_dut.u_vec_own.g_part[1].info_q) ==
          u_vec.shadow_info[18*h+:18];
      chn_kept = (h >= int'(chn_drain) ? h - int'(chn_drain) : h + 2 - int'(chn_drain)) <
          int'(chn_held);
      if (chn_kept) chn_expect = (int'(chn_drain) == h) ? 3'd3 : 3'd2;
      else chn_expect = (int'(chn_fill) == h) ? 3'd1 : 3'd0;
      chn_state_ok[h] = u_dut.tile_chn_state[3*h+:3] == chn_expect && (!chn_kept ||
          (h == 0 ? u_dut.u_chn_own.g_part[0].info_q : u_dut.u_chn_own.g_part[1].info_q) ==
          u_chn.shadow_info[18*h+:18]);
    end
  end

  assign vec_recorded = 2'(vec_record[0]) + 2'(vec_record[1]);

  a_vec_states :
  assert property (@(posedge clk) !rst_n ||
      (vec_state_ok == '1 && vec_fill < 4'd2 && vec_drain < 4'd2 &&
       int'(vec_fill) == (int'(vec_drain) + int'(vec_recorded)) % 2));

  a_chn_states :
  assert property (@(posedge clk) !rst_n ||
      (chn_state_ok == '1 && chn_held <= 3'd2 &&
       chn_drain < 4'd2 &&
       int'(chn_fill) == (int'(chn_drain) + int'(chn_held)) % 2));

  a_dec_range :
  assert property (@(posedge clk) !rst_n ||
      (dec_drain < 4'd12 && 5'(dec_held) + 5'(dec_taken) <= 5'd12 &&
       (!tile_dec_drain_valid || u_dut.u_dec_own.g_tile.span_q == dec_head_size)));

  for (genvar p = 0; p < 12; p++) begin : g_dec_kept
    a_dec_info_kept :
    assert property (@(posedge clk) !rst_n || !dec_kept[p] ||
        u_dut.u_dec_own.g_part[p].info_q == u_dec.shadow_info[18*p+:18]);
  end

endmodule
