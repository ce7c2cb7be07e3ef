// ============================================================================
// ms_rot_checker.sv : ms_rot ownership, credit, launch and spill assertions
// ============================================================================

module ms_rot_checker (
    clk,
    rst_n,
    regs_slot_desc,
    rot_vec_valid,
    rot_vec_marker,
    rot_vec_info,
    rot_vec_index,
    rot_vec_pass,
    rot_vec_pass_last,
    issue,
    launch,
    launch_ready,
    launch_present,
    wide_load,
    wide_launch,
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

  parameter int ITERATIVE = 0;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input logic rot_vec_valid;
  input logic rot_vec_marker;
  input logic [MS_TINFO_W-1:0] rot_vec_info;
  input logic [MS_VEC_IDX_W-1:0] rot_vec_index;
  input logic [MS_PASS_W-1:0] rot_vec_pass;
  input logic rot_vec_pass_last;
  input logic issue;
  input logic launch;
  input logic launch_ready;
  input logic launch_present;
  input logic wide_load;
  input logic wide_launch;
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
  logic tile_permute;
  logic tile_known;
  int launch_layers;
  logic launch_permute;

  // N of the launch's job, for the pass count of a PERMUTE vector
  always_comb begin
    launch_layers = int'(regs_slot_desc[MS_DESC_W*rot_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W]+
                                        MS_D_N_LSB+:MS_D_N_W]);
    launch_permute = rot_vec_valid && !rot_vec_marker && rot_vec_info[MS_TINFO_PERMUTE];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset  <= '0;
      next_index   <= '0;
      tile_info    <= '0;
      tile_permute <= 1'b0;
      tile_known   <= 1'b0;
    end else begin
      if (since_reset != '1) begin
        since_reset <= since_reset + 1'b1;
      end
      if (rot_vec_valid && rot_vec_pass_last) begin
        next_index <= (rot_vec_marker || rot_vec_index == LAST_INDEX) ? 8'd0 : rot_vec_index + 8'd1;
      end
      if (rot_vec_valid) begin
        tile_info    <= rot_vec_info;
        tile_permute <= launch_permute;
        tile_known   <= 1'b1;
      end
    end
  end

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

  // The records of 8-layer vectors in flight, loaded two slots after their
  // issue and taken at their launch, fit the queue of two
  int wide_records;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_records <= 0;
    end else begin
      wide_records <= wide_records + int'(wide_load) - int'(wide_launch);
    end
  end

  a_wide_records :
  assert property (@(posedge clk) disable iff (!rst_n)
    wide_records <= 2 && (!wide_launch || wide_records + int'(wide_load) >= 1));

  // Split launch gap: a launch of four-cycle slots, a pass or a marker
  // included, trails the last joined launch by MS_SPAN_SPLIT_GAP or more
  localparam int SINCE_MAX = 1 << 16;

  int   since_wide;
  logic after_wide;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_wide <= SINCE_MAX;
      after_wide <= 1'b0;
    end else begin
      if (wide_launch) begin
        since_wide <= 1;
      end else if (since_wide < SINCE_MAX) begin
        since_wide <= since_wide + 1;
      end
      if (launch) begin
        after_wide <= wide_launch;
      end
    end
  end

  a_split_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch && !wide_launch |-> since_wide >= MS_SPAN_SPLIT_GAP);

  c_split_gap_least :
  cover property (@(posedge clk) disable iff (!rst_n)
    launch && !wide_launch && after_wide && since_wide == MS_SPAN_SPLIT_GAP);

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
      {rot_vec_marker, rot_vec_info, rot_vec_index, rot_vec_pass, rot_vec_pass_last}
  )));

  // Vectors of a tile launch in order from 0, and a tile ends with vector
  // 167 or with a marker. Every pass of a vector carries its index.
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

  // --------------------------------------------------------------------------
  // Passes
  // --------------------------------------------------------------------------
  // A normal vector and a marker are one launch. Pass rho + 1 of a PERMUTE
  // vector follows pass rho by exactly one slot, so a kill never splits a
  // vector, and the last pass is N - 1.
  a_pass_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && !launch_permute |-> rot_vec_pass == '0 && rot_vec_pass_last);

  a_pass_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_permute |-> rot_vec_pass_last == (int'(rot_vec_pass) == launch_layers - 1) &&
      int'(rot_vec_pass) < launch_layers);

  a_pass_next :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 8'd4 && $past(
      rot_vec_valid && !rot_vec_pass_last, 4
  ) |-> rot_vec_valid && !rot_vec_marker && rot_vec_pass == $past(
      rot_vec_pass, 4
  ) + 1'b1 && rot_vec_index == $past(
      rot_vec_index, 4
  ) && rot_vec_info == $past(
      rot_vec_info, 4
  ));

  a_pass_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && rot_vec_pass != '0 |-> since_reset >= 8'd4 && $past(
      rot_vec_valid && !rot_vec_pass_last, 4
  ));

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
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

  for (genvar n = 1; n <= MS_MAX_LAYERS; n++) begin : g_layers
    c_permute_tile :
    cover property (@(posedge clk) disable iff (!rst_n)
      launch_permute && rot_vec_pass_last && rot_vec_index == LAST_INDEX && launch_layers == n);
  end

  c_mode_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && !rot_vec_marker && rot_vec_index == 8'd0 && rot_vec_pass == '0 &&
    tile_known && launch_permute != tile_permute);

  c_permute_switch_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n)
    launch_permute && rot_vec_index == 8'd0 && rot_vec_pass == '0 && $past(
      rot_vec_valid, 4
  ) && $past(
      rot_vec_index, 4
  ) == LAST_INDEX);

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

endmodule

module ms_rot_issue_checker (
    clk,
    rst_n,
    tile_vec_drain_valid,
    tile_vec_drain_info,
    tile_vec_run_full,
    rot_vec_drain_done,
    rot_vec_rd_en,
    rot_vec_rd_sym,
    tile_dec_drain_valid,
    tile_dec_drain_info,
    tile_dec_drain_part,
    rot_dec_drain_done,
    rot_q_rd_en,
    rot_q_rd_part,
    rot_q_rd_addr,
    rot_r_rd_en,
    rot_r_rd_part,
    rot_r_rd_addr,
    pack_credit,
    credit,
    issue,
    issue_marker,
    issue_pass_last,
    next_pass,
    slot_busy,
    pass,
    sc,
    layers,
    ports,
    permute,
    tile_taken,
    killed,
    reload,
    apri_tile,
    index,
    llr_apri_avail,
    rot_apri_next,
    part_lost
);

  `include "ms_defs.vh"

  parameter int SLOTS = 32;
  parameter int CREDIT_W = 6;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic tile_vec_drain_valid;
  input logic [MS_TINFO_W-1:0] tile_vec_drain_info;
  input logic [MS_SYMBOLS-1:0] tile_vec_run_full;
  input logic rot_vec_drain_done;
  input logic rot_vec_rd_en;
  input logic [MS_SYM_W-1:0] rot_vec_rd_sym;
  input logic tile_dec_drain_valid;
  input logic [MS_TINFO_W-1:0] tile_dec_drain_info;
  input logic [MS_PART_W-1:0] tile_dec_drain_part;
  input logic rot_dec_drain_done;
  input logic [MS_QH_READ_PARTS-1:0] rot_q_rd_en;
  input logic [MS_PART_W-1:0] rot_q_rd_part;
  input logic [MS_QH_ADDR_W-1:0] rot_q_rd_addr;
  input logic [MS_RREC_PARTS-1:0] rot_r_rd_en;
  input logic [MS_PART_W-1:0] rot_r_rd_part;
  input logic [MS_RREC_ADDR_W-1:0] rot_r_rd_addr;
  input logic pack_credit;
  input logic [CREDIT_W-1:0] credit;
  input logic issue;
  input logic issue_marker;
  input logic issue_pass_last;
  input logic next_pass;
  input logic slot_busy;
  input logic [MS_PASS_W-1:0] pass;
  input logic [MS_SC_W-1:0] sc;
  input logic [MS_D_N_W-1:0] layers;
  input logic [MS_ROT_PORTS_W-1:0] ports;
  input logic permute;
  input logic tile_taken;
  input logic killed;
  input logic reload;
  input logic apri_tile;
  input logic [MS_VEC_IDX_W-1:0] index;
  input logic [MS_VEC_IDX_W-1:0] llr_apri_avail;
  input logic rot_apri_next;
  input logic part_lost;

  localparam logic [MS_TINFO_W-1:0] KILL = 1 << MS_TINFO_KILL;
  localparam logic [MS_TINFO_W-1:0] PART_LAST = 1 << MS_TINFO_PART_LAST;
  localparam logic [MS_VEC_IDX_W-1:0] LAST_INDEX = MS_TILE_VECTORS - 1;
  localparam int QH_LAYERS = 4;

  logic [7:0] since_reset;
  int         tile_parts;
  int         issue_decomposition;
  int         issue_offset;
  int         q_offset;
  int         r_offset;
  int         issue_symbol;
  int         held_parts;

  // Parts of the held tile, taken at each new vector or marker, and the
  // decomposition and part that the issue reads
  always_comb begin
    issue_decomposition = (permute ? int'(layers) : 1) * int'(sc) + int'(pass);
    issue_offset = issue_decomposition / MS_SUBCARRIERS;
    issue_symbol = int'(index) / MS_SUBCARRIERS;
    q_offset = (int'(rot_q_rd_part) + MS_DEC_PARTS - int'(tile_dec_drain_part)) % MS_DEC_PARTS;
    r_offset = (int'(rot_r_rd_part) + MS_DEC_PARTS - int'(tile_dec_drain_part)) % MS_DEC_PARTS;
    held_parts = (issue && !next_pass) ? live_parts(killed, permute, layers, ports) : tile_parts;
  end

  function automatic int live_parts(logic killed, logic permute, logic [MS_D_N_W-1:0] layers,
                                    logic [MS_ROT_PORTS_W-1:0] ports);
    return killed ? 1 : permute ? int'(layers) : (layers > 4) ? 4 : (ports > 8) ? 2 : 1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
      tile_parts  <= 1;
    end else begin
      if (since_reset != '1) begin
        since_reset <= since_reset + 1'b1;
      end
      if (issue && !next_pass) begin
        tile_parts <= live_parts(killed, permute, layers, ports);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit <= CREDIT_W'(SLOTS));

  a_issue_credit :
  assert property (@(posedge clk) disable iff (!rst_n) issue && !next_pass |-> credit != '0);

  a_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_credit |-> credit < CREDIT_W'(SLOTS) || issue);

  // One credit per vector or marker, taken at its first issue
  a_one_credit :
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= 8'd1 |-> credit == $past(
      credit
  ) - CREDIT_W'($past(
      issue && !next_pass
  )) + CREDIT_W'($past(
      pack_credit
  )));

  // --------------------------------------------------------------------------
  // Ownership
  // --------------------------------------------------------------------------
  a_vec_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rot_vec_rd_en |-> tile_vec_drain_valid);

  // Vector reads and issues fall on runs that the store has handed over
  a_vec_read_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_vec_rd_en |-> rot_vec_rd_sym < MS_SYM_W'(MS_SYMBOLS) && tile_vec_run_full[rot_vec_rd_sym])
  else $error("ms_rot: read of run %0d, runs %h handed over", rot_vec_rd_sym, tile_vec_run_full);

  a_issue_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && !issue_marker |-> tile_vec_run_full[issue_symbol])
  else $error("ms_rot: issue of vector %0d, runs %h handed over", index, tile_vec_run_full);

  a_issue_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && !issue_marker && !reload |-> rot_vec_rd_en && int'(rot_vec_rd_sym) == issue_symbol);

  a_dec_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_q_rd_en != '0 || rot_r_rd_en != '0 |-> tile_dec_drain_valid);

  a_part_enables :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!rot_q_rd_en[1] || rot_q_rd_en[0]) && (rot_r_rd_en[3:1] == '0 || rot_r_rd_en[0]));

  a_vec_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rot_vec_drain_done |-> tile_vec_drain_valid);

  a_dec_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) rot_dec_drain_done |-> tile_dec_drain_valid);

  // Both stores hand over the same tile, and only the kill bit and the last
  // part mark may differ
  a_same_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && !tile_taken |->
      (tile_vec_drain_info & ~KILL) == (tile_dec_drain_info & ~(KILL | PART_LAST)));

  // Reads fall on the parts of the held tile, counted from the tile's first
  // part: N parts of a PERMUTE tile, 4 for more than four layers, 2 for
  // more than eight ports and one otherwise. A second Q^H part and the
  // upper parts of the R record are read only from a tile that has them.
  a_q_part_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_q_rd_en[0] |-> q_offset + (rot_q_rd_en[1] ? 1 : 0) < held_parts)
  else
    $error(
        "ms_rot: Q^H read of part %0d, tile of %0d parts from part %0d",
        rot_q_rd_part,
        held_parts,
        tile_dec_drain_part
    );

  a_r_part_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_r_rd_en[0] |-> r_offset + (rot_r_rd_en[3] ? 3 : 0) < held_parts &&
      (rot_r_rd_en == 4'b0001 || rot_r_rd_en == 4'b1111))
  else
    $error(
        "ms_rot: R read of part %0d, tile of %0d parts from part %0d",
        rot_r_rd_part,
        held_parts,
        tile_dec_drain_part
    );

  // The issue reads layer 0 of decomposition N sc + rho
  a_issue_decomposition :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && !issue_marker && !reload |-> rot_q_rd_en[0] &&
      int'(rot_q_rd_addr) == QH_LAYERS * (issue_decomposition % MS_SUBCARRIERS) &&
      int'(rot_q_rd_part) == (int'(tile_dec_drain_part) + issue_offset) % MS_DEC_PARTS)
  else
    $error(
        "ms_rot: issue of sc %0d pass %0d read part %0d row %0d",
        sc,
        pass,
        rot_q_rd_part,
        rot_q_rd_addr
    );

  a_reads_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rot_vec_rd_en, rot_q_rd_en, rot_r_rd_en, rot_vec_drain_done, rot_dec_drain_done}
  ));

  // --------------------------------------------------------------------------
  // Passes
  // --------------------------------------------------------------------------
  // A later pass issues in the cycle after the slot before it, whatever the
  // credits, the a-priori count or the kill flags say
  a_pass_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n) next_pass && !slot_busy |-> issue);

  // --------------------------------------------------------------------------
  // A-priori gating
  // --------------------------------------------------------------------------
  a_apri_word_on_chip :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue && !next_pass && apri_tile && !killed |-> index < llr_apri_avail);

  // The frame moves on only at the final launch of a tile
  a_apri_next_final :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_apri_next |-> issue && issue_pass_last && (issue_marker || index == LAST_INDEX));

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

  c_apri_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    apri_tile && !killed && !issue && !rot_apri_next && index >= llr_apri_avail &&
    tile_vec_drain_valid && tile_dec_drain_valid && credit != '0 && !next_pass);

  c_run_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
    tile_vec_drain_valid && tile_dec_drain_valid && !slot_busy && !next_pass && !killed &&
      credit != '0 && !tile_vec_run_full[issue_symbol]);

  c_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n)
    credit == '0 && tile_vec_drain_valid && tile_dec_drain_valid);


  // A PERMUTE tile killed before its first vector leaves its part count to
  // the store
  c_part_lost :
  cover property (@(posedge clk) disable iff (!rst_n) part_lost && tile_dec_drain_valid);

  c_pass_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) issue && next_pass && credit == '0);

endmodule

bind ms_rot ms_rot_checker #(
    .ITERATIVE(ITERATIVE)
) u_ms_rot_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_slot_desc   (regs_slot_desc),
    .rot_vec_valid    (rot_vec_valid),
    .rot_vec_marker   (rot_vec_marker),
    .rot_vec_info     (rot_vec_info),
    .rot_vec_index    (rot_vec_index),
    .rot_vec_pass     (rot_vec_pass),
    .rot_vec_pass_last(rot_vec_pass_last),
    .issue            (rot_issue),
    .launch           (rot_launch),
    .launch_ready     (rot_launch_ready),
    .launch_present   (rot_launch_present),
    .wide_load        (rot_record_load_q && rot_r_wide_q),
    .wide_launch      (rot_launch && rot_head_wide),
    .rot_apri_next    (rot_apri_next),
    .rot_spill_valid  (rot_spill_valid),
    .dma_spill_ready  (dma_spill_ready),
    .rot_spill_end    (rot_spill_end),
    .rot_spill_first  (rot_spill_first),
    .rot_spill_last   (rot_spill_last),
    .rot_spill_tag    (rot_spill_tag),
    .rot_spill_addr   (rot_spill_addr),
    .rot_spill_data   (rot_spill_data),
    .rot_spill_strb   (rot_spill_strb),
    .rot_spill_stats  (rot_spill_stats)
);

bind ms_rot_issue ms_rot_issue_checker #(
    .SLOTS   (MS_PACK_SLOTS),
    .CREDIT_W(CREDIT_W)
) u_ms_rot_issue_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tile_vec_drain_valid(tile_vec_drain_valid),
    .tile_vec_drain_info (tile_vec_drain_info),
    .tile_vec_run_full   (tile_vec_run_full),
    .rot_vec_drain_done  (rot_vec_drain_done),
    .rot_vec_rd_en       (rot_vec_rd_en),
    .rot_vec_rd_sym      (rot_vec_rd_sym),
    .tile_dec_drain_valid(tile_dec_drain_valid),
    .tile_dec_drain_info (tile_dec_drain_info),
    .tile_dec_drain_part (tile_dec_drain_part),
    .rot_dec_drain_done  (rot_dec_drain_done),
    .rot_q_rd_en         (rot_q_rd_en),
    .rot_q_rd_part       (rot_q_rd_part),
    .rot_q_rd_addr       (rot_q_rd_addr),
    .rot_r_rd_en         (rot_r_rd_en),
    .rot_r_rd_part       (rot_r_rd_part),
    .rot_r_rd_addr       (rot_r_rd_addr),
    .pack_credit         (pack_credit),
    .credit              (rot_credit_q),
    .issue               (rot_issue),
    .issue_marker        (rot_stop),
    .issue_pass_last     (rot_vector_end),
    .next_pass           (rot_next_pass),
    .slot_busy           (rot_slot_q),
    .pass                (rot_pass_q),
    .sc                  (rot_sc_q),
    .layers              (rot_layers),
    .ports               (rot_ports),
    .permute             (rot_info[MS_TINFO_PERMUTE]),
    .tile_taken          (rot_tile_q),
    .killed              (rot_killed),
    .reload              (rot_reload),
    .apri_tile           (rot_apri),
    .index               (rot_index_q),
    .llr_apri_avail      (llr_apri_avail),
    .rot_apri_next       (rot_apri_next),
    .part_lost           (rot_part_lost_q)
);
