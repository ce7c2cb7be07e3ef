// ============================================================================
// ms_rot.v : vector rotation, real split and launch against credits
// ============================================================================

module ms_rot (
    clk,
    rst_n,
    regs_slot_desc,
    regs_slot_kill,
    tile_vec_drain_valid,
    tile_vec_drain_info,
    tile_vec_run_full,
    rot_vec_drain_done,
    rot_vec_rd_en,
    rot_vec_rd_half,
    rot_vec_rd_row,
    rot_vec_rd_sym,
    tile_vec_rd_data,
    tile_dec_drain_valid,
    tile_dec_drain_info,
    tile_dec_drain_part,
    rot_dec_drain_done,
    rot_q_rd_en,
    rot_q_rd_part,
    rot_q_rd_addr,
    tile_q_rd_data,
    rot_r_rd_en,
    rot_r_rd_part,
    rot_r_rd_addr,
    tile_r_rd_data,
    pack_credit,
    rot_vec_valid,
    rot_vec_marker,
    rot_vec_info,
    rot_vec_index,
    rot_vec_pass,
    rot_vec_pass_last,
    rot_vec_y,
    rot_vec_r,
    rot_spill_valid,
    dma_spill_ready,
    rot_spill_end,
    rot_spill_first,
    rot_spill_last,
    rot_spill_tag,
    rot_spill_addr,
    rot_spill_data,
    rot_spill_strb,
    rot_spill_stats,
    llr_apri_avail,
    rot_apri_next
);

  `include "ms_defs.vh"

  parameter ITERATIVE = 0;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire [MS_SLOTS-1:0] regs_slot_kill;
  input wire tile_vec_drain_valid;
  input wire [MS_TINFO_W-1:0] tile_vec_drain_info;
  input wire [MS_SYMBOLS-1:0] tile_vec_run_full;
  output wire rot_vec_drain_done;
  output wire rot_vec_rd_en;
  output wire rot_vec_rd_half;
  output wire [MS_BANKS*MS_VEC_ROW_W-1:0] rot_vec_rd_row;
  output wire [MS_SYM_W-1:0] rot_vec_rd_sym;
  input wire [MS_BANKS*MS_BANK_DW-1:0] tile_vec_rd_data;
  input wire tile_dec_drain_valid;
  input wire [MS_TINFO_W-1:0] tile_dec_drain_info;
  input wire [MS_PART_W-1:0] tile_dec_drain_part;
  output wire rot_dec_drain_done;
  output wire [MS_QH_READ_PARTS-1:0] rot_q_rd_en;
  output wire [MS_PART_W-1:0] rot_q_rd_part;
  output wire [MS_QH_ADDR_W-1:0] rot_q_rd_addr;
  input wire [MS_QH_READ_W-1:0] tile_q_rd_data;
  output wire [MS_RREC_PARTS-1:0] rot_r_rd_en;
  output wire [MS_PART_W-1:0] rot_r_rd_part;
  output wire [MS_RREC_ADDR_W-1:0] rot_r_rd_addr;
  input wire [MS_RREC8_W-1:0] tile_r_rd_data;
  input wire pack_credit;
  output wire rot_vec_valid;
  output wire rot_vec_marker;
  output wire [MS_TINFO_W-1:0] rot_vec_info;
  output wire [MS_VEC_IDX_W-1:0] rot_vec_index;
  output wire [MS_PASS_W-1:0] rot_vec_pass;
  output wire rot_vec_pass_last;
  output wire [MS_MAX_LEVELS*MS_YP_W-1:0] rot_vec_y;
  output wire [MS_RREC8_W-1:0] rot_vec_r;
  output wire rot_spill_valid;
  input wire dma_spill_ready;
  output wire rot_spill_end;
  output wire rot_spill_first;
  output wire rot_spill_last;
  output wire [MS_TAG_W-1:0] rot_spill_tag;
  output wire [MS_AXI_AW-1:0] rot_spill_addr;
  output wire [MS_AXI_DW-1:0] rot_spill_data;
  output wire [MS_AXI_SW-1:0] rot_spill_strb;
  output wire [MS_DMA_STATS_W-1:0] rot_spill_stats;
  input wire [MS_VEC_IDX_W-1:0] llr_apri_avail;
  output wire rot_apri_next;

  // The launch follows the issue by MS_ROT_LATENCY cycles, or by
  // MS_ROT_LATENCY8 for a vector of more than four layers
  localparam INFO_W = MS_TINFO_W;
  localparam INDEX_W = MS_VEC_IDX_W;
  localparam Y_W = MS_MAX_LEVELS * MS_YP_W;
  localparam R_W = MS_RR8_USED_W;
  localparam PORTS_W = MS_ROT_PORTS_W;
  localparam RECORDS = MS_ROT_RECORDS;
  localparam RECORD_PTR_W = $clog2(RECORDS);
  localparam LAUNCH_DEPTH = 4;
  localparam LAUNCH_COUNT_W = $clog2(LAUNCH_DEPTH + 1);
  localparam LAUNCH_W = 2 + INFO_W + INDEX_W + MS_SC_W + MS_PASS_W + 1 + MS_D_N_W;

  // --------------------------------------------------------------------------
  // Issue and store reads
  // --------------------------------------------------------------------------
  wire                      rot_issue;
  wire                      rot_issue_marker;
  wire [        INFO_W-1:0] rot_issue_info;
  wire [       INDEX_W-1:0] rot_issue_index;
  wire [       MS_SC_W-1:0] rot_issue_sc;
  wire [     MS_PASS_W-1:0] rot_issue_pass;
  wire                      rot_issue_pass_last;
  wire [      MS_D_N_W-1:0] rot_issue_layers;
  wire                      rot_issue_wide;
  wire                      rot_need_y;
  wire                      rot_need_r;
  wire                      rot_need_order;
  wire                      rot_room_y;
  wire                      rot_room_r;
  wire                      rot_room_order;
  wire                      rot_read_y;
  wire [ MS_BANK_SEL_W-1:0] rot_read_shift;
  wire [       PORTS_W-1:0] rot_read_ports;
  wire                      rot_read_q;
  wire [MS_ROT_LAYER_W-1:0] rot_read_layer;
  wire [       PORTS_W-1:0] rot_read_q_ports;
  wire                      rot_record_read;
  wire                      rot_record_data;
  wire                      rot_record_reload;
  wire                      rot_record_wide;
  wire                      rot_launch;

  ms_rot_issue #(
      .ITERATIVE(ITERATIVE)
  ) u_issue (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_slot_desc      (regs_slot_desc),
      .regs_slot_kill      (regs_slot_kill),
      .tile_vec_drain_valid(tile_vec_drain_valid),
      .tile_vec_drain_info (tile_vec_drain_info),
      .tile_vec_run_full   (tile_vec_run_full),
      .rot_vec_drain_done  (rot_vec_drain_done),
      .rot_vec_rd_en       (rot_vec_rd_en),
      .rot_vec_rd_half     (rot_vec_rd_half),
      .rot_vec_rd_row      (rot_vec_rd_row),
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
      .llr_apri_avail      (llr_apri_avail),
      .rot_apri_next       (rot_apri_next),
      .room_y              (rot_room_y),
      .room_r              (rot_room_r),
      .room_order          (rot_room_order),
      .take_y              (rot_need_y),
      .take_r              (rot_need_r),
      .take_order          (rot_need_order),
      .issue_valid         (rot_issue),
      .issue_marker        (rot_issue_marker),
      .issue_info          (rot_issue_info),
      .issue_index         (rot_issue_index),
      .issue_sc            (rot_issue_sc),
      .issue_pass          (rot_issue_pass),
      .issue_pass_last     (rot_issue_pass_last),
      .issue_layers        (rot_issue_layers),
      .issue_wide          (rot_issue_wide),
      .read_y              (rot_read_y),
      .read_shift          (rot_read_shift),
      .read_ports          (rot_read_ports),
      .read_q              (rot_read_q),
      .read_layer          (rot_read_layer),
      .read_q_ports        (rot_read_q_ports),
      .record_read         (rot_record_read),
      .record_data         (rot_record_data),
      .record_reload       (rot_record_reload),
      .record_wide         (rot_record_wide)
  );

  // --------------------------------------------------------------------------
  // Rotation
  // --------------------------------------------------------------------------
  // Store read data arrives two cycles after its read. The read flags, the
  // layer and the port count of each Q^H row are carried through both
  // cycles, and the flags of the second cycle qualify the data.
  reg                       rot_y_read_q;
  reg                       rot_y_stage_q;
  reg                       rot_y_load_q;
  reg                       rot_q_read_q;
  reg                       rot_q_load_q;
  reg                       rot_record_read_q;
  reg                       rot_record_load_q;
  reg  [MS_ROT_LAYER_W-1:0] rot_q_layer_q;
  reg  [       PORTS_W-1:0] rot_q_ports_q;
  reg  [MS_ROT_LAYER_W-1:0] rot_qh_layer_q;
  reg  [       PORTS_W-1:0] rot_qh_ports_q;
  reg                       rot_r_data_q;
  reg                       rot_r_reload_q;
  reg                       rot_r_wide_q;
  wire [           Y_W-1:0] rot_y;
  wire [           Y_W-1:0] rot_direct_y;
  wire [   MS_RR_EXP_W-1:0] rot_exp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_y_read_q      <= 1'b0;
      rot_y_stage_q     <= 1'b0;
      rot_y_load_q      <= 1'b0;
      rot_q_read_q      <= 1'b0;
      rot_q_load_q      <= 1'b0;
      rot_record_read_q <= 1'b0;
      rot_record_load_q <= 1'b0;
    end else begin
      rot_y_read_q      <= rot_read_y;
      rot_y_stage_q     <= rot_y_read_q;
      rot_y_load_q      <= rot_y_stage_q;
      rot_q_read_q      <= rot_read_q;
      rot_q_load_q      <= rot_q_read_q;
      rot_record_read_q <= rot_record_read;
      rot_record_load_q <= rot_record_read_q;
    end
  end

  // The layer of a Q^H read is taken in every cycle and used only after a
  // read, which keeps rot_q_rd_en free of register enables
  always @(posedge clk) begin
    rot_q_layer_q <= rot_read_layer;
    rot_q_ports_q <= rot_read_q_ports;
    if (rot_q_read_q) begin
      rot_qh_layer_q <= rot_q_layer_q;
      rot_qh_ports_q <= rot_q_ports_q;
    end
    if (rot_record_read) begin
      rot_r_data_q   <= rot_record_data;
      rot_r_reload_q <= rot_record_reload;
      rot_r_wide_q   <= rot_record_wide;
    end
  end

  assign rot_exp = rot_r_wide_q ? tile_r_rd_data[MS_RR8_EXP_LSB+:MS_RR_EXP_W] :
                                  tile_r_rd_data[MS_RR_EXP_LSB+:MS_RR_EXP_W];

  ms_rot_mac u_mac (
      .clk       (clk),
      .rst_n     (rst_n),
      .y_stage   (rot_y_stage_q),
      .y_load    (rot_y_load_q),
      .y_shift   (rot_read_shift),
      .y_ports   (rot_read_ports),
      .y_data    (tile_vec_rd_data),
      .q_load    (rot_q_load_q),
      .q_layer   (rot_qh_layer_q),
      .q_ports   (rot_qh_ports_q),
      .q_data    (tile_q_rd_data),
      .exp_load  (rot_record_load_q & rot_r_data_q),
      .exp_value (rot_exp),
      .out_y     (rot_y),
      .out_levels(rot_direct_y)
  );

  // --------------------------------------------------------------------------
  // R records in flight
  // --------------------------------------------------------------------------
  // Each slot leaves one entry, zero for a marker, so entries and launches
  // stay in order. The record of a vector waits at most three slots. A
  // reloaded vector's y' levels, the low 20 bits of each word, wait in the
  // same entry. A record of four layers takes bits 511:0 and clears the
  // rest, which the store does not read. Bits 1279:0 hold every field of
  // the 8-layer record, and the bits above them are zero, so only those
  // are kept. The upper part of the record and levels 8 to 15 are queued
  // apart, because slots of eight layers are eight cycles long, so that no
  // more than two of them are in flight.
  localparam LOW_R_W = MS_RREC_W;
  localparam HIGH_R_W = R_W - MS_RREC_W;
  localparam HALF_Y_W = Y_W / 2;
  localparam WIDE_RECORDS = 2;

  reg  [ LOW_R_W+HALF_Y_W-1:0] rot_low_q         [     0:RECORDS-1];
  reg  [HIGH_R_W+HALF_Y_W-1:0] rot_high_q        [0:WIDE_RECORDS-1];
  reg  [          RECORDS-1:0] rot_direct_flag_q;
  reg  [     RECORD_PTR_W-1:0] rot_record_wr_q;
  reg  [     RECORD_PTR_W-1:0] rot_record_rd_q;
  reg                          rot_high_wr_q;
  reg                          rot_high_rd_q;
  wire [              R_W-1:0] rot_record_in;
  wire                         rot_head_wide;
  wire [ LOW_R_W+HALF_Y_W-1:0] rot_low_head;
  wire [HIGH_R_W+HALF_Y_W-1:0] rot_high_head;
  wire [              Y_W-1:0] rot_entry_y;
  wire [              R_W-1:0] rot_entry_r;
  wire                         rot_head_direct;

  // slang lint_off unused-but-set-net
  wire                         unused_rot_record;
  // slang lint_on unused-but-set-net

  assign rot_record_in = rot_r_data_q ? tile_r_rd_data[R_W-1:0] : {R_W{1'b0}};
  assign unused_rot_record = ^tile_r_rd_data[MS_RREC8_W-1:R_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_record_wr_q   <= {RECORD_PTR_W{1'b0}};
      rot_record_rd_q   <= {RECORD_PTR_W{1'b0}};
      rot_high_wr_q     <= 1'b0;
      rot_high_rd_q     <= 1'b0;
      rot_direct_flag_q <= {RECORDS{1'b0}};
    end else begin
      if (rot_record_load_q) begin
        rot_record_wr_q                    <= rot_record_wr_q + 1'b1;
        rot_direct_flag_q[rot_record_wr_q] <= rot_r_reload_q;
      end
      if (rot_record_load_q && rot_r_wide_q) begin
        rot_high_wr_q <= ~rot_high_wr_q;
      end
      if (rot_launch) begin
        rot_record_rd_q <= rot_record_rd_q + 1'b1;
      end
      if (rot_launch && rot_head_wide) begin
        rot_high_rd_q <= ~rot_high_rd_q;
      end
    end
  end

  always @(posedge clk) begin
    if (rot_record_load_q) begin
      rot_low_q[rot_record_wr_q] <= {rot_direct_y[HALF_Y_W-1:0], rot_record_in[LOW_R_W-1:0]};
    end
    if (rot_record_load_q && rot_r_wide_q) begin
      rot_high_q[rot_high_wr_q] <= {rot_direct_y[Y_W-1:HALF_Y_W], rot_record_in[R_W-1:LOW_R_W]};
    end
  end

  // A record of four layers leaves its upper bits and levels as zero
  assign rot_low_head = rot_low_q[rot_record_rd_q];
  assign rot_high_head = rot_head_wide ? rot_high_q[rot_high_rd_q] : {(HIGH_R_W + HALF_Y_W) {1'b0}};
  assign rot_entry_y = {rot_high_head[HIGH_R_W+:HALF_Y_W], rot_low_head[LOW_R_W+:HALF_Y_W]};
  assign rot_entry_r = {rot_high_head[HIGH_R_W-1:0], rot_low_head[LOW_R_W-1:0]};
  assign rot_head_direct = rot_direct_flag_q[rot_record_rd_q];

  // --------------------------------------------------------------------------
  // Launch
  // --------------------------------------------------------------------------
  // A vector of eight-cycle slots launches four cycles later than one of
  // four-cycle slots, so a launch never passes an earlier one and launches
  // stay four cycles apart
  reg  [ MS_ROT_LATENCY-2:0] rot_launch_q;
  reg  [MS_ROT_LATENCY8-2:0] rot_launch8_q;
  wire [       LAUNCH_W-1:0] rot_launch_push;
  wire [       LAUNCH_W-1:0] rot_launch_head;
  wire                       rot_launch_ready;
  wire                       rot_launch_present;
  wire [ LAUNCH_COUNT_W-1:0] rot_launch_count;
  wire [        MS_SC_W-1:0] rot_launch_sc;
  // slang lint_off unused-but-set-net
  wire                       unused_rot_launch;
  // slang lint_on unused-but-set-net

  // rot_launch loads the output registers, so the vector leaves the unit one
  // cycle later
  assign rot_launch = rot_launch_q[MS_ROT_LATENCY-2] | rot_launch8_q[MS_ROT_LATENCY8-2];
  assign rot_launch_push = {
    rot_issue_marker,
    rot_issue_info,
    rot_issue_index,
    rot_issue_sc,
    rot_issue_pass,
    rot_issue_pass_last,
    rot_issue_layers,
    rot_issue_wide
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_launch_q  <= {(MS_ROT_LATENCY - 1) {1'b0}};
      rot_launch8_q <= {(MS_ROT_LATENCY8 - 1) {1'b0}};
    end else begin
      rot_launch_q  <= {rot_launch_q[MS_ROT_LATENCY-3:0], rot_issue & ~rot_issue_wide};
      rot_launch8_q <= {rot_launch8_q[MS_ROT_LATENCY8-3:0], rot_issue & rot_issue_wide};
    end
  end

  // At most four slots are between issue and launch, so the FIFO of four
  // never refuses a push. The checker asserts it.
  ms_fifo #(
      .DEPTH(LAUNCH_DEPTH),
      .WIDTH(LAUNCH_W)
  ) u_launch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rot_issue),
      .push_ready(rot_launch_ready),
      .push_data (rot_launch_push),
      .pop_valid (rot_launch_present),
      .pop_ready (rot_launch),
      .pop_data  (rot_launch_head),
      .count     (rot_launch_count)
  );

  // Output registers
  reg                  rot_out_valid_q;
  reg                  rot_out_marker_q;
  reg  [   INFO_W-1:0] rot_out_info_q;
  reg  [  INDEX_W-1:0] rot_out_index_q;
  reg  [  MS_SC_W-1:0] rot_out_sc_q;
  reg  [MS_PASS_W-1:0] rot_out_pass_q;
  reg                  rot_out_pass_last_q;
  reg                  rot_out_wide_q;
  reg  [      Y_W-1:0] rot_out_y_q;
  reg  [      R_W-1:0] rot_out_r_q;
  wire                 rot_head_marker;
  wire [   INFO_W-1:0] rot_head_info;
  wire [  INDEX_W-1:0] rot_head_index;
  wire [  MS_SC_W-1:0] rot_head_sc;
  wire [MS_PASS_W-1:0] rot_head_pass;
  wire                 rot_head_pass_last;
  wire [ MS_D_N_W-1:0] rot_head_layers;
  wire [      Y_W-1:0] rot_head_y;
  wire [      Y_W-1:0] rot_level_mask;

  assign {rot_head_marker, rot_head_info, rot_head_index, rot_head_sc, rot_head_pass,
          rot_head_pass_last, rot_head_layers, rot_head_wide} = rot_launch_head;
  assign unused_rot_launch = ^{rot_launch_ready, rot_launch_present, rot_launch_count};

  // Levels at or above 2N are zero
  genvar layer;
  generate
    for (layer = 0; layer < MS_MAX_LAYERS; layer = layer + 1) begin : g_level_mask
      localparam [MS_D_N_W-1:0] LAYER_ID = layer;
      assign rot_level_mask[2*layer*MS_YP_W+:2*MS_YP_W] = {(2 * MS_YP_W) {LAYER_ID < rot_head_layers}};
    end
  endgenerate

  assign rot_head_y = rot_head_direct ? rot_entry_y : rot_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_out_valid_q     <= 1'b0;
      rot_out_marker_q    <= 1'b0;
      rot_out_info_q      <= {INFO_W{1'b0}};
      rot_out_index_q     <= {INDEX_W{1'b0}};
      rot_out_sc_q        <= {MS_SC_W{1'b0}};
      rot_out_pass_q      <= {MS_PASS_W{1'b0}};
      rot_out_pass_last_q <= 1'b0;
      rot_out_wide_q      <= 1'b0;
    end else begin
      rot_out_valid_q <= rot_launch;
      if (rot_launch) begin
        rot_out_marker_q    <= rot_head_marker;
        rot_out_info_q      <= rot_head_info;
        rot_out_index_q     <= rot_head_index;
        rot_out_sc_q        <= rot_head_sc;
        rot_out_pass_q      <= rot_head_pass;
        rot_out_pass_last_q <= rot_head_pass_last;
        rot_out_wide_q      <= rot_head_wide;
      end
    end
  end

  always @(posedge clk) begin
    if (rot_launch) begin
      rot_out_y_q <= rot_head_marker ? {Y_W{1'b0}} : (rot_head_y & rot_level_mask);
      rot_out_r_q <= rot_entry_r;
    end
  end

  assign rot_vec_valid     = rot_out_valid_q;
  assign rot_vec_marker    = rot_out_marker_q;
  assign rot_vec_info      = rot_out_info_q;
  assign rot_vec_index     = rot_out_index_q;
  assign rot_vec_pass      = rot_out_pass_q;
  assign rot_vec_pass_last = rot_out_pass_last_q;
  assign rot_launch_sc     = rot_out_sc_q;
  assign rot_vec_y         = rot_out_y_q;
  assign rot_vec_r         = {{(MS_RREC8_W - R_W) {1'b0}}, rot_out_r_q};

  // --------------------------------------------------------------------------
  // Spill queue
  // --------------------------------------------------------------------------
  // The spill queue sees one launch per vector, its last pass, so that
  // vector 167 ends the job once
  generate
    if (ITERATIVE != 0) begin : g_spill
      wire spill_launch;

      assign spill_launch = rot_vec_valid & rot_vec_pass_last;

      ms_rot_spill u_spill (
          .clk            (clk),
          .rst_n          (rst_n),
          .regs_slot_desc (regs_slot_desc),
          .take_valid     (rot_issue),
          .take_y         (rot_need_y),
          .take_r         (rot_need_r),
          .take_order     (rot_need_order),
          .room_y         (rot_room_y),
          .room_r         (rot_room_r),
          .room_order     (rot_room_order),
          .launch_valid   (spill_launch),
          .launch_marker  (rot_vec_marker),
          .launch_info    (rot_vec_info),
          .launch_index   (rot_vec_index),
          .launch_sc      (rot_launch_sc),
          .launch_wide    (rot_out_wide_q),
          .launch_y       (rot_vec_y),
          .launch_r       (rot_vec_r),
          .rot_spill_valid(rot_spill_valid),
          .dma_spill_ready(dma_spill_ready),
          .rot_spill_end  (rot_spill_end),
          .rot_spill_first(rot_spill_first),
          .rot_spill_last (rot_spill_last),
          .rot_spill_tag  (rot_spill_tag),
          .rot_spill_addr (rot_spill_addr),
          .rot_spill_data (rot_spill_data),
          .rot_spill_strb (rot_spill_strb),
          .rot_spill_stats(rot_spill_stats)
      );
    end else begin : g_no_spill
      // The uplink build has no spill queue and no a-priori input
      // slang lint_off unused-but-set-net
      wire unused_rot_iterative;
      // slang lint_on unused-but-set-net

      assign unused_rot_iterative = ^{dma_spill_ready, llr_apri_avail, rot_need_y, rot_need_r,
                                      rot_need_order, rot_launch_sc, rot_out_wide_q};

      assign rot_room_y = 1'b1;
      assign rot_room_r = 1'b1;
      assign rot_room_order = 1'b1;
      assign rot_spill_valid = 1'b0;
      assign rot_spill_end = 1'b0;
      assign rot_spill_first = 1'b0;
      assign rot_spill_last = 1'b0;
      assign rot_spill_tag = {MS_TAG_W{1'b0}};
      assign rot_spill_addr = {MS_AXI_AW{1'b0}};
      assign rot_spill_data = {MS_AXI_DW{1'b0}};
      assign rot_spill_strb = {MS_AXI_SW{1'b0}};
      assign rot_spill_stats = {MS_DMA_STATS_W{1'b0}};
    end
  endgenerate

endmodule
