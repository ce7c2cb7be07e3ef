// ============================================================================
// ms_rot_issue.v : ms_rot launch sequencer and store reads
// ============================================================================

module ms_rot_issue (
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
    llr_apri_avail,
    rot_apri_next,
    room_y,
    room_r,
    room_order,
    take_y,
    take_r,
    take_order,
    issue_valid,
    issue_marker,
    issue_info,
    issue_index,
    issue_sc,
    issue_pass,
    issue_pass_last,
    issue_layers,
    issue_wide,
    read_y,
    read_shift,
    read_ports,
    read_q,
    read_layer,
    read_q_ports,
    record_read,
    record_data,
    record_reload,
    record_wide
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
  input wire tile_dec_drain_valid;
  input wire [MS_TINFO_W-1:0] tile_dec_drain_info;
  input wire [MS_PART_W-1:0] tile_dec_drain_part;
  output wire rot_dec_drain_done;
  output wire [MS_QH_READ_PARTS-1:0] rot_q_rd_en;
  output wire [MS_PART_W-1:0] rot_q_rd_part;
  output wire [MS_QH_ADDR_W-1:0] rot_q_rd_addr;
  output wire [MS_RREC_PARTS-1:0] rot_r_rd_en;
  output wire [MS_PART_W-1:0] rot_r_rd_part;
  output wire [MS_RREC_ADDR_W-1:0] rot_r_rd_addr;
  input wire pack_credit;
  input wire [MS_VEC_IDX_W-1:0] llr_apri_avail;
  output wire rot_apri_next;
  input wire room_y;
  input wire room_r;
  input wire room_order;
  output wire take_y;
  output wire take_r;
  output wire take_order;
  output wire issue_valid;
  output wire issue_marker;
  output wire [MS_TINFO_W-1:0] issue_info;
  output wire [MS_VEC_IDX_W-1:0] issue_index;
  output wire [MS_SC_W-1:0] issue_sc;
  output wire [MS_PASS_W-1:0] issue_pass;
  output wire issue_pass_last;
  output wire [MS_D_N_W-1:0] issue_layers;
  output wire issue_wide;
  output wire read_y;
  output wire [MS_BANK_SEL_W-1:0] read_shift;
  output wire [MS_ROT_PORTS_W-1:0] read_ports;
  output wire read_q;
  output wire [MS_ROT_LAYER_W-1:0] read_layer;
  output wire [MS_ROT_PORTS_W-1:0] read_q_ports;
  output wire record_read;
  output wire record_data;
  output wire record_reload;
  output wire record_wide;

  // --------------------------------------------------------------------------
  // Slot plan
  // --------------------------------------------------------------------------
  // Every launch, vector, pass or marker, owns a slot of four cycles, or of
  // eight for a vector of more than four layers. In phase 0 (the issue
  // cycle) the first eight y words and layer 0 of Q^H are read, in phase 1
  // the second eight words when the vector has more than eight, and in
  // phase k layer k of Q^H, from the two parts of the layer's row group side
  // by side. The R record is read in phase 3 of every slot, from four parts
  // for a record of eight layers. The last slot of a tile frees the vector
  // half in phase 1 and the decomposition parts in its last phase, so the
  // next tile can issue in the following cycle. A reloaded vector reads its
  // y' record as 8 or 16 words in phases 0 and 1, like a received vector,
  // and no Q^H. A vector of a PERMUTE tile takes N slots in a row, pass rho
  // reading the same y words and the Q^H rows and R record of decomposition
  // N sc + rho.
  localparam INFO_W = MS_TINFO_W;
  localparam INDEX_W = MS_VEC_IDX_W;
  localparam WORD_W = MS_ROT_WORD_W;
  localparam PHASE_W = MS_ROT_PHASE_W;
  localparam PORTS_W = MS_ROT_PORTS_W;
  localparam ROW_W = MS_RREC_ADDR_W;
  localparam SUM_W = MS_PART_W + 1;
  localparam CREDIT_W = $clog2(MS_PACK_SLOTS + 1);
  localparam [INDEX_W-1:0] LAST_INDEX = MS_TILE_VECTORS - 1;
  localparam [INDEX_W-1:0] FIRST_SYMBOL_END = MS_SUBCARRIERS;
  localparam [MS_SC_W-1:0] LAST_SC = MS_SUBCARRIERS - 1;
  localparam [MS_SYM_W-1:0] SYM_ONE = 1;
  localparam RUN_BITS = 1 << MS_SYM_W;
  localparam [ROW_W-1:0] LAST_ROW = MS_SUBCARRIERS - 1;
  localparam [SUM_W-1:0] PART_COUNT = MS_DEC_PARTS;
  localparam [MS_PART_W-1:0] PART_WRAP = MS_DEC_PARTS;
  localparam [MS_D_N_W-1:0] ONE_PART = 1;
  localparam [MS_D_N_W-1:0] TWO_PARTS = 2;
  localparam [MS_D_N_W-1:0] FOUR_PARTS = MS_RREC_PARTS;
  localparam [MS_D_N_W-1:0] PART_LAYERS = MS_PART_LAYERS;
  localparam [PORTS_W-1:0] PART_PORTS = MS_PART_PORTS;
  localparam [PORTS_W-1:0] WIDE_WORDS = MS_YREC8_WORDS;
  localparam [INFO_W-1:0] KILL_BIT = 1 << MS_TINFO_KILL;

  // Phases of a slot: the issue, the second y read and the vector half
  // freed, the R record read, and the last phase of either slot length
  localparam [PHASE_W-1:0] PHASE_ISSUE = 0;
  localparam [PHASE_W-1:0] PHASE_VEC_DONE = 1;
  localparam [PHASE_W-1:0] PHASE_RECORD = 3;
  localparam LAST_CYCLE = MS_VECTOR_CYCLES - 1;
  localparam LAST_CYCLE8 = MS_VECTOR_CYCLES8 - 1;
  localparam [PHASE_W-1:0] PHASE_LAST = LAST_CYCLE[PHASE_W-1:0];
  localparam [PHASE_W-1:0] PHASE_LAST8 = LAST_CYCLE8[PHASE_W-1:0];
  localparam [CREDIT_W-1:0] CREDIT_RESET = MS_PACK_SLOTS;

  // Least distance from an 8-cycle issue to the next 4-cycle issue
  localparam GAP_HOLD = MS_SPAN_SPLIT_GAP + MS_ROT_LATENCY8 - MS_ROT_LATENCY;
  localparam GAP_W = $clog2(GAP_HOLD + 1);
  localparam [GAP_W-1:0] GAP_LOAD = GAP_HOLD - 1;
  localparam [GAP_W-1:0] GAP_ONE = 1;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg                      rot_run_q;
  reg                      rot_tile_q;
  reg  [       INFO_W-1:0] rot_tile_info_q;
  reg  [      PORTS_W-1:0] rot_tile_ports_q;
  reg  [     MS_D_N_W-1:0] rot_tile_layers_q;
  reg                      rot_tile_apri_q;
  reg  [      INDEX_W-1:0] rot_index_q;
  reg  [      MS_SC_W-1:0] rot_sc_q;
  reg  [     MS_SYM_W-1:0] rot_sym_q;
  reg                      rot_run_full_q;
  reg  [    MS_PASS_W-1:0] rot_pass_q;
  reg  [        ROW_W-1:0] rot_row_q;
  reg  [    MS_PART_W-1:0] rot_part_q;
  reg  [    MS_PART_W-1:0] rot_first_q;
  reg                      rot_part_lost_q;
  reg  [       WORD_W-1:0] rot_word_q;
  reg                      rot_half_q;
  reg  [     CREDIT_W-1:0] rot_credit_q;
  reg                      rot_slot_q;
  reg  [      PHASE_W-1:0] rot_phase_q;
  reg                      rot_slot_data_q;
  reg                      rot_slot_reload_q;
  reg                      rot_slot_final_q;
  reg                      rot_slot_wide_q;
  reg                      rot_slot_pair_q;
  reg  [        ROW_W-1:0] rot_slot_row_q;
  reg  [    MS_PART_W-1:0] rot_slot_part_q;
  reg  [    MS_PART_W-1:0] rot_slot_upper_q;
  reg  [     MS_SYM_W-1:0] rot_slot_sym_q;
  reg  [MS_BANK_SEL_W-1:0] rot_slot_shift_q;
  reg  [      PORTS_W-1:0] rot_slot_words_q;
  reg  [      PORTS_W-1:0] rot_slot_ports_q;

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
  reg  [      PORTS_W-1:0] rot_new_ports_q;
  reg  [     MS_D_N_W-1:0] rot_new_layers_q;
  reg                      rot_new_apri_q;
  wire [    MS_DESC_W-1:0] rot_drain_desc;
  wire [       INFO_W-1:0] rot_new_info;
  wire [       INFO_W-1:0] rot_info;
  wire [     MS_TAG_W-1:0] rot_tag;
  wire [      PORTS_W-1:0] rot_ports;
  wire [     MS_D_N_W-1:0] rot_layers;
  wire [      PORTS_W-1:0] rot_words;
  wire [     MS_D_N_W-1:0] rot_parts;
  wire                     rot_wide;
  wire                     rot_pair;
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
      rot_new_ports_q  <= {PORTS_W{1'b0}};
      rot_new_layers_q <= {MS_D_N_W{1'b0}};
      rot_new_apri_q   <= 1'b0;
    end else begin
      rot_kill_q       <= regs_slot_kill;
      rot_new_seen_q   <= tile_vec_drain_valid & ~rot_vec_drain_done;
      rot_new_info_q   <= tile_vec_drain_info;
      rot_new_ports_q  <= {rot_drain_desc[MS_D_M_HI], rot_drain_desc[MS_D_M_LSB+:MS_D_M_W]};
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

  // Slot length, words per vector and parts of the tile. A vector of more
  // than four layers takes an eight-cycle slot, and a y' record on reload
  // is 8 words, or 16 for more than four layers. A tile reads Q^H from two
  // parts when it has more than eight ports or more than four layers.
  assign rot_wide = (rot_layers > PART_LAYERS);
  assign rot_pair = ~rot_info[MS_TINFO_PERMUTE] & (rot_wide | (rot_ports > PART_PORTS));
  assign rot_words = ~rot_reload ? rot_ports : rot_wide ? WIDE_WORDS : PART_PORTS;
  assign rot_parts = rot_info[MS_TINFO_PERMUTE] ? rot_layers :
                     rot_wide ? FOUR_PARTS : rot_pair ? TWO_PARTS : ONE_PART;

  // The decomposition record only adds its kill bit, and only N, M and the
  // APRIORI flag of the descriptor are used.
  assign unused_rot_inputs = ^{rot_drain_desc, tile_dec_drain_info};

  // --------------------------------------------------------------------------
  // Split launch gap
  // --------------------------------------------------------------------------
  // A launch of four-cycle slots must trail the last joined launch by
  // MS_SPAN_SPLIT_GAP, because the lower search half is still busy with it.
  // The hold is applied at the issue so that the reads keep their phase, and
  // the flag is registered to keep the count off the store read enables.
  reg [GAP_W-1:0] rot_gap_q;
  reg             rot_gap_clear_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_gap_q       <= {GAP_W{1'b0}};
      rot_gap_clear_q <= 1'b1;
    end else begin
      if (issue_valid && issue_wide) begin
        rot_gap_q <= GAP_LOAD;
      end else if (rot_gap_q != {GAP_W{1'b0}}) begin
        rot_gap_q <= rot_gap_q - 1'b1;
      end
      rot_gap_clear_q <= ~(issue_valid & issue_wide) & (rot_gap_q <= GAP_ONE);
    end
  end

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------
  wire rot_issue;
  wire rot_issue_final;
  wire rot_issue_open;
  wire rot_issue_live;
  wire rot_issue_marker;
  wire rot_issue_first;
  wire rot_next_pass;
  wire rot_pass_end;
  wire rot_stop;
  wire rot_vector_end;
  wire rot_row_restart;
  wire rot_apri_word;
  wire rot_live_room;
  wire rot_read_word;
  wire rot_read_free;
  wire rot_read_pass;
  wire rot_read_first;
  wire rot_read_q_first;
  wire rot_slot_q_read;
  wire rot_last_index;
  wire rot_live_y;
  wire rot_live_r;
  wire rot_live_order;
  wire rot_need_y;
  wire rot_need_r;
  wire rot_need_order;
  wire rot_slot_end;
  wire [WORD_W-1:0] rot_word_d;
  wire [MS_D_N_W-1:0] rot_pass_count;

  // The issue of a new vector is formed once for a data vector and once for
  // a marker, and the kill only selects between them. The kill comes from
  // the slot flags of ms_regs and reaches the store read enables and
  // rot_apri_next through logic, so it is kept to the last gates of that
  // path. Passes 1 to N - 1 of a PERMUTE vector follow pass 0 with no test,
  // since every launch condition, the kill included, was met at pass 0.
  assign rot_last_index = (rot_index_q == LAST_INDEX);
  assign rot_next_pass = (rot_pass_q != {MS_PASS_W{1'b0}});
  assign rot_pass_count = {{(MS_D_N_W - MS_PASS_W) {1'b0}}, rot_pass_q} + 1'b1;
  assign rot_pass_end = ~rot_info[MS_TINFO_PERMUTE] | (rot_pass_count >= rot_layers);
  assign rot_stop = ~rot_next_pass & rot_killed;

  // rot_run_q keeps the issue closed while rst_n is asserted
  assign rot_issue_open = rot_run_q & ~rot_slot_q & tile_vec_drain_valid & tile_dec_drain_valid &
                          (rot_tile_q | rot_new_seen_q) & ~rot_part_lost_q & (|rot_credit_q);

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

  assign rot_live_room = rot_issue_open & rot_run_full_q & (~rot_live_y | room_y) &
                         (~rot_live_r | room_r) & (~rot_live_order | room_order) &
                         (rot_wide | rot_gap_clear_q);
  assign rot_issue_live = rot_live_room & (~rot_apri | rot_apri_word);
  assign rot_issue_marker = rot_issue_open & rot_gap_clear_q & (~rot_info[MS_TINFO_LAST] | room_order);

  assign rot_issue = rot_next_pass ? ~rot_slot_q : rot_killed ? rot_issue_marker : rot_issue_live;
  assign rot_issue_first = rot_issue & ~rot_next_pass;
  assign rot_issue_final = rot_stop | (rot_last_index & rot_pass_end);
  assign rot_vector_end = rot_stop | rot_pass_end;
  assign rot_row_restart = rot_issue_final | (rot_pass_end & (rot_sc_q == LAST_SC));
  assign rot_slot_end = rot_slot_q & (rot_phase_q == (rot_slot_wide_q ? PHASE_LAST8 : PHASE_LAST));

  // First word of the next vector
  assign rot_word_d = !rot_issue ? rot_word_q :
                      rot_issue_final ? {WORD_W{1'b0}} :
                      !rot_vector_end ? rot_word_q :
                      rot_word_q + {{(WORD_W - PORTS_W) {1'b0}}, rot_words};

  // A later pass takes no room, since its vector took room once
  assign rot_need_y = ~rot_killed & rot_live_y;
  assign rot_need_r = ~rot_killed & rot_live_r;
  assign rot_need_order = rot_killed ? rot_info[MS_TINFO_LAST] : rot_live_order;
  assign take_y = ~rot_next_pass & rot_need_y;
  assign take_r = ~rot_next_pass & rot_need_r;
  assign take_order = ~rot_next_pass & rot_need_order;

  // --------------------------------------------------------------------------
  // Vector runs
  // --------------------------------------------------------------------------
  // A vector issues only once the run of its symbol is handed over. The bit
  // of the next issue is registered, which costs one cycle when a run lands
  // late. It is cleared with drain_done, because in the next cycle the store
  // still shows the old half, and the next tile issues two cycles after
  // drain_done at the earliest. Markers wait for no run.
  wire [RUN_BITS-1:0] rot_run_bits;

  assign rot_run_bits = {{(RUN_BITS - MS_SYMBOLS) {1'b0}}, tile_vec_run_full};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_run_full_q <= 1'b0;
    end else begin
      rot_run_full_q <= rot_run_bits[rot_sym_q] & ~rot_vec_drain_done;
    end
  end

  // --------------------------------------------------------------------------
  // Decomposition parts
  // --------------------------------------------------------------------------
  // The decomposition of the next issue is d = N sc + rho, in row d mod 12
  // of part d div 12 of the tile, counted on from the tile's first part.
  // rot_part_q holds the part of the next issue, so that the part port
  // leaves from registers. Between tiles it follows tile_dec_drain_part.
  // At the final issue of a tile it moves past the tile's parts (1, 2 or
  // 4 by N and M, or N for PERMUTE), because the next tile can issue in the
  // cycle after drain_done, before the store's pointer reaches a register
  // here. A tile of more than one part that is killed before its first
  // vector may own one part or all of them, so its marker leaves the part
  // unknown and the next tile waits one cycle for the store's pointer. An
  // EMPTY tile always owns one part.
  function [MS_PART_W-1:0] rot_part_add;
    input [MS_PART_W-1:0] part;
    input [MS_D_N_W-1:0] count;
    reg [SUM_W-1:0] sum;
    begin
      sum = {1'b0, part} + {{(SUM_W - MS_D_N_W) {1'b0}}, count};
      rot_part_add = (sum >= PART_COUNT) ? sum[MS_PART_W-1:0] - PART_WRAP : sum[MS_PART_W-1:0];
    end
  endfunction

  reg [MS_PART_W-1:0] rot_part_d;
  reg                 rot_part_lost_d;

  always @(*) begin
    rot_part_d      = rot_part_q;
    rot_part_lost_d = rot_part_lost_q;
    if (rot_issue) begin
      if (rot_issue_final && !rot_tile_q && !rot_info[MS_TINFO_EMPTY] && rot_parts != ONE_PART) begin
        rot_part_lost_d = 1'b1;
      end else if (rot_issue_final && !rot_tile_q) begin
        rot_part_d = rot_part_add(rot_part_q, ONE_PART);
      end else if (rot_issue_final) begin
        rot_part_d = rot_part_add(rot_first_q, rot_parts);
      end else if (!rot_row_restart && rot_row_q == LAST_ROW) begin
        rot_part_d = rot_part_add(rot_part_q, ONE_PART);
      end else if (rot_row_restart) begin
        rot_part_d = rot_tile_q ? rot_first_q : rot_part_q;
      end
    end else if (!rot_tile_q && !rot_slot_q) begin
      rot_part_d      = tile_dec_drain_part;
      rot_part_lost_d = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_part_q      <= {MS_PART_W{1'b0}};
      rot_part_lost_q <= 1'b0;
    end else begin
      rot_part_q      <= rot_part_d;
      rot_part_lost_q <= rot_part_lost_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_run_q         <= 1'b0;
      rot_tile_q        <= 1'b0;
      rot_index_q       <= {INDEX_W{1'b0}};
      rot_sc_q          <= {MS_SC_W{1'b0}};
      rot_sym_q         <= {MS_SYM_W{1'b0}};
      rot_pass_q        <= {MS_PASS_W{1'b0}};
      rot_row_q         <= {ROW_W{1'b0}};
      rot_word_q        <= {WORD_W{1'b0}};
      rot_slot_q        <= 1'b0;
      rot_phase_q       <= PHASE_ISSUE;
      rot_slot_data_q   <= 1'b0;
      rot_slot_reload_q <= 1'b0;
      rot_slot_final_q  <= 1'b0;
      rot_slot_wide_q   <= 1'b0;
    end else begin
      rot_run_q  <= 1'b1;
      rot_word_q <= rot_word_d;
      if (rot_issue) begin
        rot_tile_q        <= ~rot_issue_final;
        rot_slot_q        <= 1'b1;
        rot_phase_q       <= PHASE_ISSUE + 1'b1;
        rot_slot_data_q   <= ~rot_stop;
        rot_slot_reload_q <= rot_reload & ~rot_stop;
        rot_slot_final_q  <= rot_issue_final;
        rot_slot_wide_q   <= rot_wide & ~rot_stop;

        // Vector and pass
        if (rot_issue_final) begin
          rot_index_q <= {INDEX_W{1'b0}};
          rot_sc_q    <= {MS_SC_W{1'b0}};
          rot_sym_q   <= {MS_SYM_W{1'b0}};
          rot_pass_q  <= {MS_PASS_W{1'b0}};
        end else if (rot_vector_end) begin
          rot_index_q <= rot_index_q + 1'b1;
          rot_sc_q    <= (rot_sc_q == LAST_SC) ? {MS_SC_W{1'b0}} : rot_sc_q + 1'b1;
          rot_sym_q   <= (rot_sc_q == LAST_SC) ? rot_sym_q + SYM_ONE : rot_sym_q;
          rot_pass_q  <= {MS_PASS_W{1'b0}};
        end else begin
          rot_pass_q <= rot_pass_q + 1'b1;
        end

        // Decomposition row
        if (rot_row_restart || rot_row_q == LAST_ROW) begin
          rot_row_q <= {ROW_W{1'b0}};
        end else begin
          rot_row_q <= rot_row_q + 1'b1;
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
    if (rot_issue && !rot_tile_q) begin
      rot_first_q <= rot_part_q;
    end
    if (rot_issue) begin
      rot_tile_info_q   <= rot_info;
      rot_tile_ports_q  <= rot_ports;
      rot_tile_layers_q <= rot_layers;
      rot_tile_apri_q   <= rot_apri;
      rot_slot_pair_q   <= rot_pair;
      rot_slot_row_q    <= rot_row_q;
      rot_slot_part_q   <= rot_part_q;
      rot_slot_upper_q  <= rot_part_add(rot_part_q, TWO_PARTS);
      rot_slot_sym_q    <= rot_sym_q;
      rot_slot_shift_q  <= rot_word_q[MS_BANK_SEL_W-1:0];
      rot_slot_words_q  <= rot_words;
      rot_slot_ports_q  <= rot_ports;
    end
  end

  // The a-priori input moves to the next frame on the final issue of a tile
  // that owns one, the last pass of vector 167 or the marker
  assign rot_apri_next = rot_next_pass ? rot_apri & rot_read_pass & rot_last_index & rot_pass_end :
                         rot_killed ? rot_apri & rot_issue_marker :
                         rot_apri_word & rot_apri & rot_live_room & rot_last_index & rot_pass_end;

  // Launch record
  assign issue_valid = rot_issue;
  assign issue_marker = rot_stop;
  assign issue_info = rot_stop ? (rot_info | KILL_BIT) : rot_info;
  assign issue_index = rot_index_q;
  assign issue_sc = rot_sc_q;
  assign issue_pass = rot_pass_q;
  assign issue_pass_last = rot_vector_end;
  assign issue_layers = rot_layers;
  assign issue_wide = rot_wide & ~rot_stop;

  // --------------------------------------------------------------------------
  // Parts and credits
  // --------------------------------------------------------------------------
  // The credit is taken once per vector, at pass 0 or the marker
  assign rot_vec_drain_done = rot_slot_q & rot_slot_final_q & (rot_phase_q == PHASE_VEC_DONE);
  assign rot_dec_drain_done = rot_slot_end & rot_slot_final_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_half_q   <= 1'b0;
      rot_credit_q <= CREDIT_RESET;
    end else begin
      if (rot_vec_drain_done) begin
        rot_half_q <= ~rot_half_q;
      end
      rot_credit_q <= rot_credit_q - {{(CREDIT_W - 1) {1'b0}}, rot_issue_first}
                                   + {{(CREDIT_W - 1) {1'b0}}, pack_credit};
    end
  end

  // --------------------------------------------------------------------------
  // Store reads
  // --------------------------------------------------------------------------
  // Word w of the vector lies in bank w mod 8 at row w div 8, so bank b
  // reads row (w + 7 - b) div 8 for the first word w, and one row more for
  // the second read. The rows are kept in registers beside rot_word_q, so
  // that the read ports leave through one multiplexer. A y' record of 8
  // words fills one row of the eight banks, and one of 16 words two rows.
  reg [MS_BANKS*MS_VEC_ROW_W-1:0] rot_bank_row_q;
  reg [MS_BANKS*MS_VEC_ROW_W-1:0] rot_second_row_q;
  reg                             rot_second_read_q;

  genvar bank;
  generate
    for (bank = 0; bank < MS_BANKS; bank = bank + 1) begin : g_bank
      localparam [WORD_W-1:0] BANK_OFFSET = MS_BANKS - 1 - bank;

      // The bank row drops the bank bits of the word
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WORD_W-1:0] word;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MS_VEC_ROW_W-1:0] row;

      assign word = rot_word_d + BANK_OFFSET;
      assign row  = rot_bank_row_q[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rot_bank_row_q[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W]   <= {MS_VEC_ROW_W{1'b0}};
          rot_second_row_q[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W] <= {MS_VEC_ROW_W{1'b0}};
        end else begin
          rot_bank_row_q[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W] <= word[WORD_W-1:MS_BANK_SEL_W];
          if (rot_issue) begin
            rot_second_row_q[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W] <= row + 1'b1;
          end
        end
      end
    end
  endgenerate

  assign rot_vec_rd_row = rot_second_read_q ? rot_second_row_q : rot_bank_row_q;

  // The R record is read in phase 3, so its read enable is registered in
  // phase 2
  reg rot_r_rd_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_r_rd_en_q     <= 1'b0;
      rot_second_read_q <= 1'b0;
    end else begin
      rot_r_rd_en_q     <= rot_slot_q & (rot_phase_q == PHASE_RECORD - 1'b1) & rot_slot_data_q;
      rot_second_read_q <= rot_read_first & (rot_words > PART_PORTS);
    end
  end

  // The a-priori count reaches the read enables through logic, so its
  // compare selects between the reads with and without the word on chip in
  // the last gate. A later pass reads as soon as the slot before it ends.
  assign rot_read_word = ~rot_killed & rot_live_room;
  assign rot_read_free = rot_read_word & ~rot_apri;
  assign rot_read_pass = rot_next_pass & ~rot_slot_q;
  assign rot_read_first = rot_apri_word ? rot_read_word | rot_read_pass :
                                          rot_read_free | rot_read_pass;
  assign rot_read_q_first = rot_apri_word ? (rot_read_word & ~rot_reload) | rot_read_pass :
                                            (rot_read_free & ~rot_reload) | rot_read_pass;

  // A reloaded vector reads no Q^H
  assign rot_slot_q_read = rot_slot_q & rot_slot_data_q & ~rot_slot_reload_q;

  assign rot_vec_rd_en = rot_read_first | rot_second_read_q;
  assign rot_vec_rd_half = rot_half_q;
  assign rot_vec_rd_sym = rot_second_read_q ? rot_slot_sym_q : rot_sym_q;
  assign rot_r_rd_en = {{(MS_RREC_PARTS - 1) {rot_r_rd_en_q & rot_slot_wide_q}}, rot_r_rd_en_q};
  assign rot_r_rd_part = rot_slot_part_q;
  assign rot_r_rd_addr = rot_slot_row_q;

  // Layer k of a wide tile lies in the row group k div 4, two parts on
  assign rot_q_rd_part = !rot_slot_q ? rot_part_q :
                         rot_phase_q[MS_ROT_PHASE_W-1] ? rot_slot_upper_q : rot_slot_part_q;
  assign rot_q_rd_addr = rot_slot_q ? {rot_slot_row_q, rot_phase_q[1:0]} : {rot_row_q, 2'b00};

  wire rot_q_read;
  wire rot_q_pair;

  assign rot_q_read = rot_read_q_first | rot_slot_q_read;
  assign rot_q_pair = rot_slot_q ? rot_slot_pair_q : rot_pair;
  assign rot_q_rd_en = {rot_q_read & rot_q_pair, rot_q_read};

  // --------------------------------------------------------------------------
  // Rotation controls
  // --------------------------------------------------------------------------
  // The layer of a Q^H read follows the slot phase. Each slot leaves one
  // record entry, read in phase 3.
  assign read_y = rot_read_first;
  assign read_shift = rot_slot_shift_q;
  assign read_ports = rot_slot_words_q;
  assign read_q = rot_q_read;
  assign read_layer = rot_slot_q ? rot_phase_q : {MS_ROT_LAYER_W{1'b0}};
  assign read_q_ports = rot_slot_q ? rot_slot_ports_q : rot_ports;
  assign record_read = rot_slot_q & (rot_phase_q == PHASE_RECORD);
  assign record_data = rot_slot_data_q;
  assign record_reload = rot_slot_data_q & rot_slot_reload_q;
  assign record_wide = rot_slot_wide_q;

endmodule
