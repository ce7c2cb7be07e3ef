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
    rot_vec_drain_done,
    rot_vec_rd_en,
    rot_vec_rd_half,
    rot_vec_rd_row,
    tile_vec_rd_data,
    tile_dec_drain_valid,
    tile_dec_drain_info,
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
  output wire rot_vec_drain_done;
  output wire rot_vec_rd_en;
  output wire rot_vec_rd_half;
  output wire [MS_BANKS*MS_VEC_ROW_W-1:0] rot_vec_rd_row;
  input wire [MS_BANKS*MS_BANK_DW-1:0] tile_vec_rd_data;
  input wire tile_dec_drain_valid;
  input wire [MS_TINFO_W-1:0] tile_dec_drain_info;
  output wire rot_dec_drain_done;
  output wire rot_q_rd_en;
  output wire [MS_PART_W-1:0] rot_q_rd_part;
  output wire [MS_QH_ADDR_W-1:0] rot_q_rd_addr;
  input wire [MS_QH_W-1:0] tile_q_rd_data;
  output wire rot_r_rd_en;
  output wire [MS_PART_W-1:0] rot_r_rd_part;
  output wire [MS_RREC_ADDR_W-1:0] rot_r_rd_addr;
  input wire [MS_RREC_W-1:0] tile_r_rd_data;
  input wire pack_credit;
  output wire rot_vec_valid;
  output wire rot_vec_marker;
  output wire [MS_TINFO_W-1:0] rot_vec_info;
  output wire [MS_VEC_IDX_W-1:0] rot_vec_index;
  output wire [MS_MAX_LEVELS*MS_YP_W-1:0] rot_vec_y;
  output wire [MS_RREC_W-1:0] rot_vec_r;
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

  // --------------------------------------------------------------------------
  // Slot plan
  // --------------------------------------------------------------------------
  // Every launch, vector or marker, owns a slot of four cycles. In phase 0
  // (the issue cycle) the y words and layer 0 of Q^H are read, in phases 1
  // to 3 layers 1 to 3, and in phase 3 the R record. The launch follows the
  // issue by MS_ROT_LATENCY cycles. The last slot of a tile frees the vector
  // half in phase 1 and the decomposition part in phase 3, so the next tile
  // can issue in the following cycle. A reloaded vector reads no Q^H and
  // takes its y' record from the vector half in phase 2, which is kept with
  // the R record, so its half is freed in phase 2.
  localparam INFO_W = MS_TINFO_W;
  localparam INDEX_W = MS_VEC_IDX_W;
  localparam WORD_W = MS_ROT_WORD_W;
  localparam PHASE_W = MS_ROT_PHASE_W;
  localparam Y_W = MS_MAX_LEVELS * MS_YP_W;
  localparam RECORDS = 2;
  localparam LAUNCH_DEPTH = 4;
  localparam LAUNCH_COUNT_W = $clog2(LAUNCH_DEPTH + 1);
  localparam CREDIT_W = $clog2(MS_PACK_SLOTS + 1);
  localparam LAUNCH_W = 1 + INFO_W + INDEX_W + MS_SC_W;
  localparam [INDEX_W-1:0] LAST_INDEX = MS_TILE_VECTORS - 1;
  localparam [INDEX_W-1:0] FIRST_SYMBOL_END = MS_SUBCARRIERS;
  localparam [MS_SC_W-1:0] LAST_SC = MS_SUBCARRIERS - 1;
  localparam [MS_PART_W-1:0] LAST_PART = MS_DEC_PARTS - 1;
  localparam [INFO_W-1:0] KILL_BIT = 1 << MS_TINFO_KILL;

  // Phases of a slot: the issue, the vector half freed, the reload read and
  // the R record read
  localparam [PHASE_W-1:0] PHASE_ISSUE = 0;
  localparam [PHASE_W-1:0] PHASE_VEC_DONE = 1;
  localparam [PHASE_W-1:0] PHASE_RELOAD = 2;
  localparam [PHASE_W-1:0] PHASE_RECORD = 3;
  localparam [CREDIT_W-1:0] CREDIT_RESET = MS_PACK_SLOTS;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg                      rot_run_q;
  reg                      rot_tile_q;
  reg  [       INFO_W-1:0] rot_tile_info_q;
  reg  [     MS_D_M_W-1:0] rot_tile_ports_q;
  reg  [     MS_D_N_W-1:0] rot_tile_layers_q;
  reg                      rot_tile_apri_q;
  reg  [      INDEX_W-1:0] rot_index_q;
  reg  [      MS_SC_W-1:0] rot_sc_q;
  reg  [       WORD_W-1:0] rot_word_q;
  reg                      rot_half_q;
  reg  [    MS_PART_W-1:0] rot_part_q;
  reg  [     CREDIT_W-1:0] rot_credit_q;
  reg                      rot_slot_q;
  reg  [      PHASE_W-1:0] rot_phase_q;
  reg                      rot_slot_data_q;
  reg                      rot_slot_reload_q;
  reg                      rot_slot_final_q;
  reg  [      MS_SC_W-1:0] rot_slot_sc_q;
  reg  [      INDEX_W-1:0] rot_slot_index_q;
  reg  [MS_BANK_SEL_W-1:0] rot_slot_shift_q;
  reg  [     MS_D_M_W-1:0] rot_slot_ports_q;
  reg  [     MS_D_N_W-1:0] rot_slot_layers_q;

  // --------------------------------------------------------------------------
  // Tile and its job
  // --------------------------------------------------------------------------
  // A tile is taken at its first issue. Until then its record and the N, M
  // and APRIORI of its job come from copies taken every cycle from the
  // vector store's drain record and the slot it names. The copies hold the
  // shown tile when the store showed a tile in the last cycle and no
  // drain_done was given, and a new tile waits for that, so neither the
  // record nor the descriptor reaches a store read enable through logic.
  // The next tile is shown two cycles before its first issue at full rate,
  // so the wait costs no cycle there. A slot's descriptor holds while its
  // tiles are in flight.
  reg  [     MS_SLOTS-1:0] rot_kill_q;
  reg                      rot_new_seen_q;
  reg  [       INFO_W-1:0] rot_new_info_q;
  reg  [     MS_D_M_W-1:0] rot_new_ports_q;
  reg  [     MS_D_N_W-1:0] rot_new_layers_q;
  reg                      rot_new_apri_q;
  wire [    MS_DESC_W-1:0] rot_drain_desc;
  wire [       INFO_W-1:0] rot_new_info;
  wire [       INFO_W-1:0] rot_info;
  wire [     MS_TAG_W-1:0] rot_tag;
  wire [     MS_D_M_W-1:0] rot_ports;
  wire [     MS_D_N_W-1:0] rot_layers;
  wire                     rot_apri;
  wire                     rot_killed;
  wire                     rot_reload;
  // slang lint_off unused-but-set-net
  wire                     unused_rot_inputs;
  // slang lint_on unused-but-set-net

  assign rot_drain_desc = regs_slot_desc[tile_vec_drain_info[MS_TINFO_TAG_LSB+:MS_TAG_W]*MS_DESC_W+:MS_DESC_W];

  // The slot kill flags are registered, so a kill is tested one cycle after
  // ms_regs raises it. Taken straight, they would reach the store read
  // enables through the issue logic. A tile owns an a-priori frame when its
  // job has APRIORI and it is not EMPTY.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_kill_q       <= {MS_SLOTS{1'b0}};
      rot_new_seen_q   <= 1'b0;
      rot_new_info_q   <= {INFO_W{1'b0}};
      rot_new_ports_q  <= {MS_D_M_W{1'b0}};
      rot_new_layers_q <= {MS_D_N_W{1'b0}};
      rot_new_apri_q   <= 1'b0;
    end else begin
      rot_kill_q       <= regs_slot_kill;
      rot_new_seen_q   <= tile_vec_drain_valid & ~rot_vec_drain_done;
      rot_new_info_q   <= tile_vec_drain_info;
      rot_new_ports_q  <= rot_drain_desc[MS_D_M_LSB+:MS_D_M_W];
      rot_new_layers_q <= rot_drain_desc[MS_D_N_LSB+:MS_D_N_W];
      rot_new_apri_q   <= rot_drain_desc[MS_D_FLAG_APRIORI] & ~tile_vec_drain_info[MS_TINFO_EMPTY];
    end
  end

  assign rot_new_info = rot_new_info_q | (tile_dec_drain_info & KILL_BIT);
  assign rot_info = rot_tile_q ? rot_tile_info_q : rot_new_info;
  assign rot_tag = rot_info[MS_TINFO_TAG_LSB+:MS_TAG_W];
  assign rot_ports = rot_tile_q ? rot_tile_ports_q : rot_new_ports_q;
  assign rot_layers = rot_tile_q ? rot_tile_layers_q : rot_new_layers_q;
  assign rot_killed = rot_info[MS_TINFO_KILL] | rot_info[MS_TINFO_EMPTY] | rot_kill_q[rot_tag];
  assign rot_apri = (ITERATIVE != 0) & (rot_tile_q ? rot_tile_apri_q : rot_new_apri_q);
  assign rot_reload = (ITERATIVE != 0) & rot_info[MS_TINFO_RELOAD];

  // The decomposition record only adds its kill bit, and only N, M and the
  // APRIORI flag of the descriptor are used.
  assign unused_rot_inputs = ^{rot_drain_desc, tile_dec_drain_info};

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  wire rot_issue;
  wire rot_issue_final;
  wire rot_issue_open;
  wire rot_issue_live;
  wire rot_issue_marker;
  wire rot_apri_word;
  wire rot_live_room;
  wire rot_read_word;
  wire rot_read_free;
  wire rot_slot_q_read;
  wire rot_last_index;
  wire rot_room_y;
  wire rot_room_r;
  wire rot_room_order;
  wire rot_live_y;
  wire rot_live_r;
  wire rot_live_order;
  wire rot_need_y;
  wire rot_need_r;
  wire rot_need_order;
  wire rot_slot_end;
  wire rot_launch;
  wire [WORD_W-1:0] rot_word_d;

  // The issue is formed once for a data vector and once for a marker, and
  // the kill only selects between them. The kill comes from the slot flags
  // of ms_regs and reaches the store read enables and rot_apri_next through
  // logic, so it is kept to the last gates of that path.
  assign rot_last_index = (rot_index_q == LAST_INDEX);

  // rot_run_q keeps the issue closed while rst_n is asserted
  assign rot_issue_open = rot_run_q & ~rot_slot_q & tile_vec_drain_valid & tile_dec_drain_valid &
                          (rot_tile_q | rot_new_seen_q) & (|rot_credit_q);

  // A vector of a tile that owns a frame waits for its a-priori word. A
  // marker needs none.
  assign rot_apri_word = (rot_index_q < llr_apri_avail);

  // Spill room taken by the issue: a y' record, the R record on the first
  // symbol, and a queue entry for each run that ends and for the job end. A
  // marker takes only the job end.
  assign rot_live_y = rot_info[MS_TINFO_SPILL];
  assign rot_live_r = rot_live_y & (rot_index_q < FIRST_SYMBOL_END);
  assign rot_live_order = (rot_live_r | (rot_live_y & (rot_sc_q == LAST_SC))) |
                          (rot_last_index & rot_info[MS_TINFO_LAST]);

  assign rot_live_room = rot_issue_open & (~rot_live_y | rot_room_y) & (~rot_live_r | rot_room_r) &
                         (~rot_live_order | rot_room_order);
  assign rot_issue_live = rot_live_room & (~rot_apri | rot_apri_word);
  assign rot_issue_marker = rot_issue_open & (~rot_info[MS_TINFO_LAST] | rot_room_order);

  assign rot_issue = rot_killed ? rot_issue_marker : rot_issue_live;
  assign rot_issue_final = rot_killed | rot_last_index;
  assign rot_slot_end = rot_slot_q & (&rot_phase_q);

  // First word of the next vector
  assign rot_word_d = !rot_issue ? rot_word_q :
                      rot_issue_final ? {WORD_W{1'b0}} :
                      rot_word_q + {{(WORD_W - MS_D_M_W) {1'b0}}, rot_ports};

  assign rot_need_y = ~rot_killed & rot_live_y;
  assign rot_need_r = ~rot_killed & rot_live_r;
  assign rot_need_order = rot_killed ? rot_info[MS_TINFO_LAST] : rot_live_order;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_run_q         <= 1'b0;
      rot_tile_q        <= 1'b0;
      rot_index_q       <= {INDEX_W{1'b0}};
      rot_sc_q          <= {MS_SC_W{1'b0}};
      rot_word_q        <= {WORD_W{1'b0}};
      rot_slot_q        <= 1'b0;
      rot_phase_q       <= PHASE_ISSUE;
      rot_slot_data_q   <= 1'b0;
      rot_slot_reload_q <= 1'b0;
      rot_slot_final_q  <= 1'b0;
    end else begin
      rot_run_q  <= 1'b1;
      rot_word_q <= rot_word_d;
      if (rot_issue) begin
        rot_tile_q        <= ~rot_issue_final;
        rot_slot_q        <= 1'b1;
        rot_phase_q       <= PHASE_ISSUE + 1'b1;
        rot_slot_data_q   <= ~rot_killed;
        rot_slot_reload_q <= rot_reload & ~rot_killed;
        rot_slot_final_q  <= rot_issue_final;
        if (rot_issue_final) begin
          rot_index_q <= {INDEX_W{1'b0}};
          rot_sc_q    <= {MS_SC_W{1'b0}};
        end else begin
          rot_index_q <= rot_index_q + 1'b1;
          rot_sc_q    <= (rot_sc_q == LAST_SC) ? {MS_SC_W{1'b0}} : rot_sc_q + 1'b1;
        end
      end else if (rot_slot_q) begin
        rot_phase_q <= rot_phase_q + 1'b1;
        if (rot_slot_end) begin
          rot_slot_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rot_issue) begin
      rot_tile_info_q   <= rot_info;
      rot_tile_ports_q  <= rot_ports;
      rot_tile_layers_q <= rot_layers;
      rot_tile_apri_q   <= rot_apri;
      rot_slot_sc_q     <= rot_sc_q;
      rot_slot_index_q  <= rot_index_q;
      rot_slot_shift_q  <= rot_word_q[MS_BANK_SEL_W-1:0];
      rot_slot_ports_q  <= rot_ports;
      rot_slot_layers_q <= rot_layers;
    end
  end

  // The a-priori input moves to the next frame on the final issue of a tile
  // that owns one.
  assign rot_apri_next = rot_killed ? rot_apri & rot_issue_marker :
                         rot_apri_word & rot_apri & rot_live_room & rot_last_index;

  // --------------------------------------------------------------------------
  // Parts and credits
  // --------------------------------------------------------------------------
  assign rot_vec_drain_done = rot_slot_q & rot_slot_final_q &
                              (rot_phase_q == (rot_slot_reload_q ? PHASE_RELOAD : PHASE_VEC_DONE));
  assign rot_dec_drain_done = rot_slot_end & rot_slot_final_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_half_q   <= 1'b0;
      rot_part_q   <= {MS_PART_W{1'b0}};
      rot_credit_q <= CREDIT_RESET;
    end else begin
      if (rot_vec_drain_done) begin
        rot_half_q <= ~rot_half_q;
      end
      if (rot_dec_drain_done) begin
        rot_part_q <= (rot_part_q == LAST_PART) ? {MS_PART_W{1'b0}} : rot_part_q + 1'b1;
      end
      rot_credit_q <= rot_credit_q - {{(CREDIT_W - 1) {1'b0}}, rot_issue}
                                   + {{(CREDIT_W - 1) {1'b0}}, pack_credit};
    end
  end

  // --------------------------------------------------------------------------
  // Store reads
  // --------------------------------------------------------------------------
  // Word w of the vector lies in bank w mod 8 at row w div 8, so bank b
  // reads row (w + 7 - b) div 8 for the first word w. The rows are kept in
  // registers beside rot_word_q, and the reload read is registered in phase
  // 1, so that the read ports leave through one multiplexer. The y' record
  // of a reloaded vector fills one row of the eight banks.
  reg  [MS_BANKS*MS_VEC_ROW_W-1:0] rot_bank_row_q;
  reg                              rot_reload_read_q;
  wire                             rot_reload_read;

  genvar bank;
  generate
    for (bank = 0; bank < MS_BANKS; bank = bank + 1) begin : g_bank
      localparam [WORD_W-1:0] BANK_OFFSET = MS_BANKS - 1 - bank;

      // The bank row drops the bank bits of the word
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W-1:0] word;
      /* verilator lint_on UNUSEDSIGNAL */

      assign word = rot_word_d + BANK_OFFSET;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rot_bank_row_q[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W] <= {MS_VEC_ROW_W{1'b0}};
        end else begin
          rot_bank_row_q[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W] <= word[WORD_W-1:3];
        end
      end

      assign rot_vec_rd_row[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W] = rot_reload_read ? rot_slot_index_q :
          rot_bank_row_q[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_reload_read_q <= 1'b0;
    end else begin
      rot_reload_read_q <= rot_slot_q & (rot_phase_q == PHASE_RELOAD - 1'b1) & rot_slot_data_q &
                           rot_slot_reload_q;
    end
  end

  assign rot_reload_read = rot_reload_read_q;

  // The R record is read in phase 3, so its read enable is registered in
  // phase 2
  reg rot_r_rd_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_r_rd_en_q <= 1'b0;
    end else begin
      rot_r_rd_en_q <= rot_slot_q & (rot_phase_q == PHASE_RECORD - 1'b1) & rot_slot_data_q;
    end
  end

  // The a-priori count reaches the read enables through logic, so its
  // compare selects between the reads with and without the word on chip in
  // the last gate
  assign rot_read_word = ~rot_killed & ~rot_reload & rot_live_room;
  assign rot_read_free = rot_read_word & ~rot_apri;

  // A reloaded vector reads no Q^H
  assign rot_slot_q_read = rot_slot_q & rot_slot_data_q & ~rot_slot_reload_q;

  assign rot_vec_rd_en = rot_apri_word ? rot_read_word | rot_reload_read :
                                         rot_read_free | rot_reload_read;
  assign rot_vec_rd_half = rot_half_q;
  assign rot_r_rd_en = rot_r_rd_en_q;
  assign rot_r_rd_part = rot_part_q;
  assign rot_r_rd_addr = rot_slot_sc_q;
  assign rot_q_rd_part = rot_part_q;
  assign rot_q_rd_addr = rot_slot_q ? {rot_slot_sc_q, rot_phase_q} : {rot_sc_q, PHASE_ISSUE};

  assign rot_q_rd_en = rot_apri_word ? rot_read_word | rot_slot_q_read :
                                       rot_read_free | rot_slot_q_read;

  // --------------------------------------------------------------------------
  // Rotation
  // --------------------------------------------------------------------------
  // Store read data arrives two cycles after its read. The read flags and
  // the layer of each Q^H row are carried through both cycles, and the
  // load flags of the second cycle qualify the data.
  reg                       rot_vec_read_q;
  reg                       rot_q_read_q;
  reg                       rot_r_read_q;
  reg                       rot_r_slot_q;
  reg                       rot_y_load_q;
  reg                       rot_qh_load_q;
  reg                       rot_exp_load_q;
  reg                       rot_record_load_q;
  reg  [MS_ROT_LAYER_W-1:0] rot_q_layer_q;
  reg  [      MS_D_N_W-1:0] rot_q_layers_q;
  reg  [MS_ROT_LAYER_W-1:0] rot_qh_layer_q;
  reg  [      MS_D_N_W-1:0] rot_qh_layers_q;
  reg                       rot_r_data_q;
  reg                       rot_r_reload_q;
  wire [           Y_W-1:0] rot_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_vec_read_q    <= 1'b0;
      rot_q_read_q      <= 1'b0;
      rot_r_read_q      <= 1'b0;
      rot_r_slot_q      <= 1'b0;
      rot_y_load_q      <= 1'b0;
      rot_qh_load_q     <= 1'b0;
      rot_exp_load_q    <= 1'b0;
      rot_record_load_q <= 1'b0;
    end else begin
      rot_vec_read_q    <= rot_vec_rd_en & ~rot_reload_read;
      rot_q_read_q      <= rot_q_rd_en;
      rot_r_read_q      <= rot_r_rd_en;
      rot_r_slot_q      <= rot_slot_end;
      rot_y_load_q      <= rot_vec_read_q;
      rot_qh_load_q     <= rot_q_read_q;
      rot_exp_load_q    <= rot_r_read_q;
      rot_record_load_q <= rot_r_slot_q;
    end
  end

  // The layer of a Q^H read is taken in every cycle and used only after a
  // read, which keeps rot_q_rd_en free of register enables
  always @(posedge clk) begin
    rot_q_layer_q  <= rot_slot_q ? rot_phase_q : {MS_ROT_LAYER_W{1'b0}};
    rot_q_layers_q <= rot_slot_q ? rot_slot_layers_q : rot_layers;
    if (rot_q_read_q) begin
      rot_qh_layer_q  <= rot_q_layer_q;
      rot_qh_layers_q <= rot_q_layers_q;
    end
    if (rot_slot_end) begin
      rot_r_data_q   <= rot_slot_data_q;
      rot_r_reload_q <= rot_slot_data_q & rot_slot_reload_q;
    end
  end

  ms_rot_mac u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .y_load   (rot_y_load_q),
      .y_shift  (rot_slot_shift_q),
      .y_ports  (rot_slot_ports_q),
      .y_data   (tile_vec_rd_data),
      .q_load   (rot_qh_load_q),
      .q_layer  (rot_qh_layer_q),
      .q_layers (rot_qh_layers_q),
      .q_data   (tile_q_rd_data),
      .exp_load (rot_exp_load_q),
      .exp_value(tile_r_rd_data[MS_RR_EXP_LSB+:MS_RR_EXP_W]),
      .out_y    (rot_y)
  );

  // --------------------------------------------------------------------------
  // R records in flight
  // --------------------------------------------------------------------------
  // Each slot leaves one entry, zero for a marker, so entries and launches
  // stay in order. The record of a vector waits at most two slots. A
  // reloaded vector's y' levels, the low 20 bits of each bank word, wait in
  // the same entry.
  reg  [MS_RREC_W-1:0] rot_record_q      [0:RECORDS-1];
  reg  [      Y_W-1:0] rot_direct_q      [0:RECORDS-1];
  reg  [  RECORDS-1:0] rot_direct_flag_q;
  reg                  rot_record_wr_q;
  reg                  rot_record_rd_q;
  wire [      Y_W-1:0] rot_direct_y;

  genvar level;
  generate
    for (level = 0; level < MS_MAX_LEVELS; level = level + 1) begin : g_direct
      assign rot_direct_y[level*MS_YP_W+:MS_YP_W] = tile_vec_rd_data[level*MS_BANK_DW+:MS_YP_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_record_wr_q   <= 1'b0;
      rot_record_rd_q   <= 1'b0;
      rot_direct_flag_q <= {RECORDS{1'b0}};
    end else begin
      if (rot_record_load_q) begin
        rot_record_wr_q                    <= ~rot_record_wr_q;
        rot_direct_flag_q[rot_record_wr_q] <= rot_r_reload_q;
      end
      if (rot_launch) begin
        rot_record_rd_q <= ~rot_record_rd_q;
      end
    end
  end

  always @(posedge clk) begin
    if (rot_record_load_q) begin
      rot_record_q[rot_record_wr_q] <= rot_r_data_q ? tile_r_rd_data : {MS_RREC_W{1'b0}};
    end
    if (rot_record_load_q && rot_r_reload_q) begin
      rot_direct_q[rot_record_wr_q] <= rot_direct_y;
    end
  end

  // --------------------------------------------------------------------------
  // Launch
  // --------------------------------------------------------------------------
  reg  [MS_ROT_LATENCY-2:0] rot_launch_q;
  wire [      LAUNCH_W-1:0] rot_launch_push;
  wire [      LAUNCH_W-1:0] rot_launch_head;
  wire                      rot_launch_ready;
  wire                      rot_launch_present;
  wire [LAUNCH_COUNT_W-1:0] rot_launch_count;
  wire [       MS_SC_W-1:0] rot_launch_sc;
  // slang lint_off unused-but-set-net
  wire                      unused_rot_launch;
  // slang lint_on unused-but-set-net

  // rot_launch loads the output registers, so the vector leaves the unit one
  // cycle later
  assign rot_launch = rot_launch_q[MS_ROT_LATENCY-2];
  assign rot_launch_push = {
    rot_killed, rot_killed ? (rot_info | KILL_BIT) : rot_info, rot_index_q, rot_sc_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_launch_q <= {(MS_ROT_LATENCY - 1) {1'b0}};
    end else begin
      rot_launch_q <= {rot_launch_q[MS_ROT_LATENCY-3:0], rot_issue};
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

  assign unused_rot_launch = ^{rot_launch_ready, rot_launch_present, rot_launch_count};

  // Output registers
  reg                  rot_out_valid_q;
  reg                  rot_out_marker_q;
  reg  [   INFO_W-1:0] rot_out_info_q;
  reg  [  INDEX_W-1:0] rot_out_index_q;
  reg  [  MS_SC_W-1:0] rot_out_sc_q;
  reg  [      Y_W-1:0] rot_out_y_q;
  reg  [MS_RREC_W-1:0] rot_out_r_q;
  wire                 rot_head_marker;
  wire [   INFO_W-1:0] rot_head_info;
  wire [  INDEX_W-1:0] rot_head_index;
  wire [  MS_SC_W-1:0] rot_head_sc;

  assign {rot_head_marker, rot_head_info, rot_head_index, rot_head_sc} = rot_launch_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_out_valid_q  <= 1'b0;
      rot_out_marker_q <= 1'b0;
      rot_out_info_q   <= {INFO_W{1'b0}};
      rot_out_index_q  <= {INDEX_W{1'b0}};
      rot_out_sc_q     <= {MS_SC_W{1'b0}};
    end else begin
      rot_out_valid_q <= rot_launch;
      if (rot_launch) begin
        rot_out_marker_q <= rot_head_marker;
        rot_out_info_q   <= rot_head_info;
        rot_out_index_q  <= rot_head_index;
        rot_out_sc_q     <= rot_head_sc;
      end
    end
  end

  always @(posedge clk) begin
    if (rot_launch) begin
      rot_out_y_q <= rot_head_marker ? {Y_W{1'b0}} :
                     rot_direct_flag_q[rot_record_rd_q] ? rot_direct_q[rot_record_rd_q] : rot_y;
      rot_out_r_q <= rot_record_q[rot_record_rd_q];
    end
  end

  assign rot_vec_valid  = rot_out_valid_q;
  assign rot_vec_marker = rot_out_marker_q;
  assign rot_vec_info   = rot_out_info_q;
  assign rot_vec_index  = rot_out_index_q;
  assign rot_launch_sc  = rot_out_sc_q;
  assign rot_vec_y      = rot_out_y_q;
  assign rot_vec_r      = rot_out_r_q;

  // --------------------------------------------------------------------------
  // Spill queue
  // --------------------------------------------------------------------------
  generate
    if (ITERATIVE != 0) begin : g_spill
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
          .launch_valid   (rot_vec_valid),
          .launch_marker  (rot_vec_marker),
          .launch_info    (rot_vec_info),
          .launch_index   (rot_vec_index),
          .launch_sc      (rot_launch_sc),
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
                                      rot_need_order, rot_launch_sc};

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
