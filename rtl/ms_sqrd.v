// ============================================================================
// ms_sqrd.v : sorted MMSE QR decomposition of the tile channels
// ============================================================================

module ms_sqrd (
    clk,
    rst_n,
    regs_slot_desc,
    regs_slot_kill,
    tile_chn_drain_valid,
    tile_chn_drain_info,
    sqrd_chn_rd_en,
    sqrd_chn_rd_half,
    sqrd_chn_rd_row,
    tile_chn_rd_data,
    sqrd_chn_drain_done,
    tile_dec_fill_ready,
    sqrd_q_wr_en,
    sqrd_q_wr_part,
    sqrd_q_wr_addr,
    sqrd_q_wr_data,
    sqrd_r_wr_en,
    sqrd_r_wr_part,
    sqrd_r_wr_addr,
    sqrd_r_wr_data,
    sqrd_dec_fill_take,
    sqrd_dec_fill_count,
    sqrd_dec_fill_done,
    sqrd_dec_fill_info,
    tile_dec_freed
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // Slot table
  // Only N, M, MOD and PERMUTE of each descriptor are used here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MS_SLOTS-1:0] regs_slot_kill;

  // Channel store drain
  input wire tile_chn_drain_valid;
  input wire [MS_TINFO_W-1:0] tile_chn_drain_info;
  output wire sqrd_chn_rd_en;
  output wire sqrd_chn_rd_half;
  output wire [MS_BANKS*MS_CHN_ROW_W-1:0] sqrd_chn_rd_row;
  input wire [MS_BANKS*MS_BANK_DW-1:0] tile_chn_rd_data;
  output wire sqrd_chn_drain_done;

  // Decomposition store fill
  // Part ownership follows from the part count below, so the ready is
  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-port
  input wire tile_dec_fill_ready;
  // slang lint_on unused-port
  /* verilator lint_on UNUSEDSIGNAL */
  output wire sqrd_q_wr_en;
  output wire [MS_PART_W-1:0] sqrd_q_wr_part;
  output wire [MS_QH_ADDR_W-1:0] sqrd_q_wr_addr;
  output wire [MS_QH_W-1:0] sqrd_q_wr_data;
  output wire sqrd_r_wr_en;
  output wire [MS_PART_W-1:0] sqrd_r_wr_part;
  output wire [MS_RREC_ADDR_W-1:0] sqrd_r_wr_addr;
  output wire [MS_RREC_W-1:0] sqrd_r_wr_data;
  output wire sqrd_dec_fill_take;
  output wire [MS_DEC_COUNT_W-1:0] sqrd_dec_fill_count;
  output wire sqrd_dec_fill_done;
  output wire [MS_TINFO_W-1:0] sqrd_dec_fill_info;
  input wire [MS_DEC_COUNT_W-1:0] tile_dec_freed;

  localparam OFS_W = MS_SQRD_OFS_W;
  localparam RES_W = MS_SQRD_RES_W;
  localparam SLOT_W = MS_SQRD_SLOT_W;
  localparam TASK_W = MS_SQRD_TASK_W;
  localparam AGES = MS_SQRD_AGES;
  localparam W = MS_QR_W;
  localparam NUS_W = MS_SQRD_NUS_W;
  localparam KIND_W = MS_SQRD_KIND_W;
  localparam K_W = MS_SQRD_K_W;
  localparam M_W = MS_D_M_W + 1;
  localparam COUNT_W = MS_DEC_COUNT_W;
  localparam integer OFS_LAST = MS_SQRD_INTERVAL - 1;
  localparam integer RES_LAST = MS_SQRD_LANE_WINDOW - 1;
  localparam integer RES_TASK = MS_SQRD_LANE_WINDOW - 2;
  localparam [RES_W-1:0] LANE1_RES_AFTER_RESET = MS_SQRD_WINDOW;
  localparam [MS_SC_W-1:0] SC_LAST = MS_SUBCARRIERS - 1;
  localparam [MS_SC_W-1:0] FIRST_SC_NEXT = 1;
  localparam [MS_SC_W-1:0] FIRST_ROW_NEXT = 1;
  localparam [K_W-1:0] FIRST_ROOT_NEXT = 1;
  localparam [MS_TINFO_W-1:0] NO_FLAG = 0;
  localparam [MS_TINFO_W-1:0] KILL_FLAG = 1 << MS_TINFO_KILL;
  localparam [MS_TINFO_W-1:0] PART_LAST_FLAG = 1 << MS_TINFO_PART_LAST;
  localparam [MS_D_N_W-1:0] ONE_LAYER = 1;
  localparam [MS_D_N_W-1:0] MAX_LAYERS = MS_MAX_LAYERS;
  localparam [MS_D_N_W-1:0] PART_LAYERS = MS_PART_LAYERS;
  localparam [M_W-1:0] MAX_PORTS = MS_MAX_PORTS;
  localparam [M_W-1:0] PART_PORTS = MS_PART_PORTS;
  localparam [COUNT_W-1:0] ONE_PART = 1;
  localparam [COUNT_W-1:0] TWO_PARTS = 2;
  localparam [COUNT_W-1:0] FOUR_PARTS = 4;
  localparam [MS_PART_W:0] ALL_PARTS = MS_DEC_PARTS;

  // Interval offsets and the age of a subcarrier at its end
  localparam [OFS_W-1:0] OFS_ADMIT = 0;
  localparam [OFS_W-1:0] OFS_DRAIN = 22;
  localparam [OFS_W-1:0] OFS_CONTEXT = 41;
  localparam [OFS_W-1:0] OFS_CONTEXT8 = 1;
  localparam [SLOT_W-1:0] END_BACK = 15;
  localparam [SLOT_W-1:0] END_BACK8 = 29;
  localparam integer OUT_RESV_W = 30;
  localparam integer OUT_CHECK = 16;
  localparam integer OUT_LATER_W = OUT_RESV_W - OUT_CHECK;
  localparam LIST_W = MS_SQRD_LIST_AW - MS_SQRD_PORT_W;
  localparam LW_W = MS_SQRD_TASK_AW;
  localparam integer TASK_WINDOWS = 1 << LW_W;
  localparam integer STEP0_WINDOWS = 3;
  localparam integer STEP_WINDOWS = 7;

  // ==========================================================================
  // Schedule counters
  // ==========================================================================
  // Offset within the interval of one subcarrier, the residue of each lane
  // window and the slot of the subcarrier admitted in this interval. Lane 1
  // runs half a lane window behind lane 0. They run freely from reset.
  reg [ OFS_W-1:0] sqrd_ofs_q;
  reg [ RES_W-1:0] sqrd_res0_q;
  reg [ RES_W-1:0] sqrd_res1_q;
  reg [SLOT_W-1:0] sqrd_slot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqrd_ofs_q  <= {OFS_W{1'b0}};
      sqrd_res0_q <= {RES_W{1'b0}};
      sqrd_res1_q <= LANE1_RES_AFTER_RESET;
      sqrd_slot_q <= {SLOT_W{1'b0}};
    end else begin
      sqrd_ofs_q  <= (sqrd_ofs_q == OFS_LAST[OFS_W-1:0]) ? {OFS_W{1'b0}} : sqrd_ofs_q + 1'b1;
      sqrd_res0_q <= (sqrd_res0_q == RES_LAST[RES_W-1:0]) ? {RES_W{1'b0}} : sqrd_res0_q + 1'b1;
      sqrd_res1_q <= (sqrd_res1_q == RES_LAST[RES_W-1:0]) ? {RES_W{1'b0}} : sqrd_res1_q + 1'b1;
      if (sqrd_ofs_q == OFS_LAST[OFS_W-1:0]) begin
        sqrd_slot_q <= sqrd_slot_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================
  // One decomposition is admitted per interval. A tile is taken when its
  // channel half is full, and its part count is fixed then. The parts of a
  // wide tile are taken together with its first decomposition, those of a
  // PERMUTE tile one by one with the first decomposition of each. Parts are
  // taken only while the held parts leave room for them, so that a part is
  // always free before its first write and nothing in the pipeline waits.
  // A decomposition of more than 4 layers takes two intervals, so the
  // interval after its admission is a rest that admits nothing. Each
  // decomposition also reserves the lane windows of its steps, and its
  // output interval, before it is admitted.
  wire [       MS_TAG_W-1:0] adm_tag;
  wire [     MS_D_MOD_W-1:0] adm_desc_mod;
  wire [       MS_D_N_W-1:0] adm_desc_n;
  wire [            M_W-1:0] adm_desc_m;
  wire [       MS_D_N_W-1:0] adm_new_n;
  wire [            M_W-1:0] adm_new_m;
  wire                       adm_kill;
  wire [     MS_TINFO_W-1:0] adm_record;
  wire                       adm_permute;
  wire                       adm_new_roots;
  wire                       adm_new_reload;
  wire                       adm_one_part;
  wire [        COUNT_W-1:0] adm_new_width;
  wire [        COUNT_W-1:0] adm_new_parts;
  wire                       adm_room_start;
  wire                       adm_room_part;
  wire                       adm_start;
  wire                       adm_wait;
  wire                       adm_step;
  wire                       adm_part_admit;
  wire [        COUNT_W-1:0] adm_admit_count;
  wire [MS_SQRD_WORDS_W-1:0] adm_words;
  wire [MS_SQRD_WORDS_W-1:0] adm_new_words;
  reg  [      MS_PART_W-1:0] adm_held_q;
  reg                        adm_take_q;
  reg  [        COUNT_W-1:0] adm_take_count_q;

  reg                        adm_active_q;
  reg  [        MS_SC_W-1:0] adm_next_sc_q;
  reg  [            K_W-1:0] adm_next_root_q;
  reg  [        MS_SC_W-1:0] adm_next_row_q;
  reg  [            K_W-1:0] adm_next_part_q;
  reg  [ MS_SQRD_BASE_W-1:0] adm_next_base_q;
  reg  [     MS_TINFO_W-1:0] adm_tile_info_q;
  reg  [       MS_D_N_W-1:0] adm_tile_n_q;
  reg  [            M_W-1:0] adm_tile_m_q;
  reg  [     MS_D_MOD_W-1:0] adm_tile_mod_q;
  reg  [        COUNT_W-1:0] adm_tile_width_q;
  wire                       adm_tile_permute;
  wire                       adm_tile_reload;
  wire                       adm_root_last;
  wire                       adm_row_last;
  wire                       adm_tile_last;
  wire                       adm_part_final;
  wire [  MS_MAX_LAYERS-1:0] adm_root_mask;

  reg  [         KIND_W-1:0] adm_kind_q;
  reg  [        MS_SC_W-1:0] adm_sc_q;
  reg  [        MS_SC_W-1:0] adm_row_q;
  reg  [ MS_SQRD_BASE_W-1:0] adm_base_q;
  reg                        adm_last_q;
  reg                        adm_part_end_q;
  reg  [        COUNT_W-1:0] adm_parts_q;
  reg  [     MS_TINFO_W-1:0] adm_info_q;
  reg  [       MS_D_N_W-1:0] adm_n_q;
  reg  [            M_W-1:0] adm_m_q;
  reg  [     MS_D_MOD_W-1:0] adm_mod_q;
  reg  [  MS_MAX_LAYERS-1:0] adm_exclude_q;
  reg                        adm_half_q;
  reg                        adm_drain_q;
  wire                       adm_admit_normal;
  wire [ MS_SQRD_BASE_W-1:0] adm_admit_base;

  reg                        adm_rest_q;
  reg                        adm_second_q;
  reg                        adm_eight_q;
  reg                        adm_lane_q;
  reg                        adm_sub_lane_q;
  reg  [         LIST_W-1:0] adm_list_q       [0:MS_SQRD_LANES-1];
  reg  [         LIST_W-1:0] adm_sub_list_q;
  // Bit i marks the output interval i after the current one. Only the bits
  // past the output interval of a new decomposition are read.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [     OUT_RESV_W-1:0] adm_out_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                       adm_new_eight;
  wire                       adm_tile_eight;
  wire                       adm_cand_normal;
  wire                       adm_cand_eight;
  wire [       MS_D_N_W-1:0] adm_cand_n;
  wire                       adm_lane_free;
  wire                       adm_out_free;
  wire                       adm_slot_ok;
  wire                       adm_admit_lane;
  wire                       adm_pick_lane;
  wire                       adm_hold_lane;
  reg                        adm_recent_q;
  wire [  MS_SQRD_LANES-1:0] lane_free;

  assign adm_tag = tile_chn_drain_info[MS_TINFO_TAG_LSB+:MS_TAG_W];
  assign adm_desc_n = regs_slot_desc[adm_tag*MS_DESC_W+MS_D_N_LSB+:MS_D_N_W];
  assign adm_desc_m = {
    regs_slot_desc[adm_tag*MS_DESC_W+MS_D_M_HI],
    regs_slot_desc[adm_tag*MS_DESC_W+MS_D_M_LSB+:MS_D_M_W]
  };
  assign adm_desc_mod = regs_slot_desc[adm_tag*MS_DESC_W+MS_D_MOD_LSB+:MS_D_MOD_W];
  assign adm_kill   = tile_chn_drain_info[MS_TINFO_KILL] | tile_chn_drain_info[MS_TINFO_EMPTY] |
                      regs_slot_kill[adm_tag];

  // The record carries the kill seen at the take, and PART_LAST is set per
  // decomposition below
  assign adm_record = (tile_chn_drain_info | (adm_kill ? KILL_FLAG : NO_FLAG)) & ~PART_LAST_FLAG;

  // Valid jobs have 1 <= N <= 8 and N <= M <= 16. The clamps only keep a
  // corrupt slot from driving the schedule out of range.
  assign adm_new_n  = (adm_desc_n == {MS_D_N_W{1'b0}}) ? ONE_LAYER :
                      (adm_desc_n > MAX_LAYERS) ? MAX_LAYERS : adm_desc_n;
  assign adm_new_m  = ({1'b0, adm_new_n} > adm_desc_m) ? {1'b0, adm_new_n} :
                      (adm_desc_m > MAX_PORTS) ? MAX_PORTS : adm_desc_m;
  assign adm_words = adm_tile_n_q * adm_tile_m_q;
  assign adm_new_words = adm_new_n * adm_new_m;

  // A PERMUTE tile runs N roots per subcarrier. RELOAD is never valid with
  // PERMUTE, and a record that has both is decomposed from H so that its
  // part count stays N.
  assign adm_permute = tile_chn_drain_info[MS_TINFO_PERMUTE] && !adm_kill;
  assign adm_new_roots = adm_permute && (adm_new_n != ONE_LAYER);
  assign adm_new_reload = tile_chn_drain_info[MS_TINFO_RELOAD] && !adm_permute;
  assign adm_one_part = !adm_permute || (adm_new_n == ONE_LAYER);

  // Parts of the take: one when killed, N one by one for PERMUTE, otherwise
  // the column groups of 4 layers by 8 ports
  assign adm_new_width = (adm_kill || adm_permute) ? ONE_PART :
                         (adm_new_n > PART_LAYERS) ? FOUR_PARTS :
                         (adm_new_m > PART_PORTS) ? TWO_PARTS : ONE_PART;
  assign adm_new_parts = adm_new_width;

  // Lanes and output interval. A decomposition runs on the lane after that
  // of the last one, or on the same lane when that one is busy and the last
  // one is at least two intervals old, since only then has the last one
  // read its rows from the lane's row buffer. Decompositions of more than 4
  // layers write their output 29 intervals after their admission and the
  // others 15. Outputs must leave in admission order, because the parts are
  // filled in that order, so the others wait until every output interval
  // reserved by the former lies before their own.
  assign adm_new_eight = (adm_new_n > PART_LAYERS) && !adm_kill && !adm_new_reload;
  assign adm_tile_eight = (adm_tile_n_q > PART_LAYERS) && !adm_tile_reload;
  assign adm_cand_normal = adm_active_q ? !adm_tile_reload : !adm_kill && !adm_new_reload;
  assign adm_cand_eight = adm_active_q ? adm_tile_eight : adm_new_eight;
  assign adm_cand_n = adm_active_q ? adm_tile_n_q : adm_new_n;
  assign adm_pick_lane = lane_free[adm_lane_q] ? adm_lane_q : !adm_lane_q;
  assign adm_hold_lane = adm_cand_eight && (adm_active_q || tile_chn_drain_valid);
  assign adm_lane_free = !adm_cand_normal || lane_free[adm_lane_q] ||
                         (lane_free[!adm_lane_q] && !adm_recent_q);
  assign adm_out_free = adm_cand_eight || (adm_out_q[OUT_RESV_W-1:OUT_CHECK] == {OUT_LATER_W{1'b0}});
  assign adm_slot_ok = !adm_rest_q && adm_lane_free && adm_out_free;
  assign adm_admit_lane = (adm_start || adm_step) && adm_cand_normal;

  // Held parts
  assign adm_room_start = ({1'b0, adm_held_q} + {{(MS_PART_W - COUNT_W + 1) {1'b0}}, adm_new_parts} <= ALL_PARTS);
  assign adm_room_part = (adm_held_q != MS_DEC_PARTS[MS_PART_W-1:0]);
  assign adm_start = (sqrd_ofs_q == OFS_ADMIT) && !adm_active_q && tile_chn_drain_valid &&
                     adm_room_start && adm_slot_ok;
  assign adm_wait = adm_active_q &&
                    (((adm_next_row_q == {MS_SC_W{1'b0}}) && !adm_room_part) || !adm_slot_ok);
  assign adm_step = (sqrd_ofs_q == OFS_ADMIT) && adm_active_q && !adm_wait;
  assign adm_part_admit = adm_start || (adm_step && (adm_next_row_q == {MS_SC_W{1'b0}}));
  assign adm_admit_count = adm_start ? adm_new_parts : ONE_PART;

  // Next decomposition of the active tile, d = N sc + root in row d mod 12
  // of part d div 12
  assign adm_tile_permute = adm_tile_info_q[MS_TINFO_PERMUTE];
  assign adm_tile_reload = adm_tile_info_q[MS_TINFO_RELOAD] && !adm_tile_permute;
  assign adm_root_last = !adm_tile_permute || ({{(MS_D_N_W - K_W) {1'b0}}, adm_next_root_q} == adm_tile_n_q - ONE_LAYER);
  assign adm_row_last = (adm_next_row_q == SC_LAST);
  assign adm_tile_last = (adm_next_sc_q == SC_LAST) && adm_root_last;
  assign adm_part_final = !adm_tile_permute || ({{(MS_D_N_W - K_W) {1'b0}}, adm_next_part_q} == adm_tile_n_q - ONE_LAYER);
  assign adm_root_mask    = (adm_tile_permute && (adm_tile_n_q != ONE_LAYER)) ?
                            {{(MS_MAX_LAYERS - 1) {1'b0}}, 1'b1} << adm_next_root_q :
                            {MS_MAX_LAYERS{1'b0}};

  // Kind and base that the admission offset loads, for the channel read
  // issued in the same cycle
  assign adm_admit_normal = adm_active_q ? adm_step && !adm_tile_reload :
                            adm_start && !adm_kill && !adm_new_reload;
  assign adm_admit_base = adm_active_q ? adm_next_base_q : {MS_SQRD_BASE_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_active_q     <= 1'b0;
      adm_kind_q       <= MS_SQRD_BUBBLE;
      adm_last_q       <= 1'b0;
      adm_part_end_q   <= 1'b0;
      adm_held_q       <= {MS_PART_W{1'b0}};
      adm_take_q       <= 1'b0;
      adm_take_count_q <= {COUNT_W{1'b0}};
      adm_next_sc_q    <= {MS_SC_W{1'b0}};
      adm_next_root_q  <= {K_W{1'b0}};
      adm_next_row_q   <= {MS_SC_W{1'b0}};
      adm_next_part_q  <= {K_W{1'b0}};
      adm_half_q       <= 1'b0;
      adm_drain_q      <= 1'b0;
      adm_rest_q       <= 1'b0;
      adm_second_q     <= 1'b0;
      adm_eight_q      <= 1'b0;
      adm_lane_q       <= 1'b0;
      adm_recent_q     <= 1'b0;
      adm_sub_lane_q   <= 1'b0;
      adm_sub_list_q   <= {LIST_W{1'b0}};
      adm_list_q[0]    <= {LIST_W{1'b0}};
      adm_list_q[1]    <= {LIST_W{1'b0}};
      adm_out_q        <= {OUT_RESV_W{1'b0}};
    end else begin
      if (adm_step) begin
        adm_kind_q      <= adm_tile_reload ? MS_SQRD_RELOAD : MS_SQRD_NORMAL;
        adm_last_q      <= adm_tile_last;
        adm_part_end_q  <= adm_row_last;
        adm_active_q    <= !adm_tile_last;
        adm_next_sc_q   <= adm_next_sc_q + {{(MS_SC_W - 1) {1'b0}}, adm_root_last};
        adm_next_root_q <= adm_root_last ? {K_W{1'b0}} : adm_next_root_q + 1'b1;
        adm_next_row_q  <= adm_row_last ? {MS_SC_W{1'b0}} : adm_next_row_q + 1'b1;
        adm_next_part_q <= adm_next_part_q + {{(K_W - 1) {1'b0}}, adm_row_last};
      end else if (adm_start) begin
        adm_kind_q <= adm_kill ? MS_SQRD_MARKER : adm_new_reload ? MS_SQRD_RELOAD : MS_SQRD_NORMAL;
        adm_last_q <= adm_kill;
        adm_part_end_q <= adm_kill;
        adm_active_q <= !adm_kill;
        adm_next_sc_q <= adm_new_roots ? {MS_SC_W{1'b0}} : FIRST_SC_NEXT;
        adm_next_root_q <= adm_new_roots ? FIRST_ROOT_NEXT : {K_W{1'b0}};
        adm_next_row_q <= FIRST_ROW_NEXT;
        adm_next_part_q <= {K_W{1'b0}};
      end else if ((sqrd_ofs_q == OFS_ADMIT) && !adm_rest_q) begin
        adm_kind_q     <= MS_SQRD_BUBBLE;
        adm_last_q     <= 1'b0;
        adm_part_end_q <= 1'b0;
      end
      // The rest interval starts with the offset, so its mark is set in the
      // last cycle of the interval before
      if (sqrd_ofs_q == OFS_LAST[OFS_W-1:0]) begin
        adm_second_q <= adm_rest_q;
      end
      if (sqrd_ofs_q == OFS_ADMIT) begin
        adm_rest_q <= (adm_start || adm_step) && adm_cand_eight;
        adm_out_q  <= {(adm_start || adm_step) && adm_cand_eight, adm_out_q[OUT_RESV_W-1:1]};
        if (!adm_rest_q) begin
          adm_eight_q <= (adm_start || adm_step) && adm_cand_eight;
        end
      end
      if (sqrd_ofs_q == OFS_ADMIT) begin
        adm_recent_q <= adm_admit_lane;
      end
      // An interval that admits nothing to a lane also passes the turn on.
      // Decompositions of up to 4 layers then keep each lane on one interval
      // parity, and two of them 7 intervals apart, whose steps would meet,
      // never share a lane. The rest interval and the wait of an 8-layer
      // decomposition keep the turn, so that those stay on alternate lanes.
      if ((sqrd_ofs_q == OFS_ADMIT) && !adm_admit_lane && !adm_rest_q && !adm_hold_lane) begin
        adm_lane_q <= !adm_lane_q;
      end
      if (adm_admit_lane) begin
        adm_lane_q                <= !adm_pick_lane;
        adm_sub_lane_q            <= adm_pick_lane;
        adm_sub_list_q            <= adm_list_q[adm_pick_lane];
        adm_list_q[adm_pick_lane] <= adm_list_q[adm_pick_lane] + 1'b1;
      end
      adm_held_q <= adm_held_q +
                    (adm_part_admit ? {{(MS_PART_W - COUNT_W) {1'b0}}, adm_admit_count} : {MS_PART_W{1'b0}}) -
                    {{(MS_PART_W - COUNT_W) {1'b0}}, tile_dec_freed};
      adm_take_q <= adm_part_admit;
      adm_take_count_q <= adm_part_admit ? adm_admit_count : {COUNT_W{1'b0}};
      adm_drain_q <= (sqrd_ofs_q == OFS_DRAIN) && adm_last_q && (adm_kind_q != MS_SQRD_BUBBLE) &&
                     !adm_second_q;
      if (adm_drain_q) begin
        adm_half_q <= !adm_half_q;
      end
    end
  end

  always @(posedge clk) begin
    if (adm_step) begin
      adm_sc_q <= adm_next_sc_q;
      adm_row_q <= adm_next_row_q;
      adm_base_q <= adm_next_base_q;
      adm_info_q <= adm_tile_info_q | (adm_part_final ? PART_LAST_FLAG : NO_FLAG);
      adm_parts_q <= adm_tile_width_q;
      adm_n_q <= adm_tile_n_q;
      adm_m_q <= adm_tile_m_q;
      adm_mod_q <= adm_tile_mod_q;
      adm_exclude_q <= adm_root_mask;
      if (adm_root_last) begin
        adm_next_base_q <= adm_next_base_q + {{(MS_SQRD_BASE_W - MS_SQRD_WORDS_W) {1'b0}}, adm_words};
      end
    end else if (adm_start) begin
      adm_sc_q <= {MS_SC_W{1'b0}};
      adm_row_q <= {MS_SC_W{1'b0}};
      adm_base_q <= {MS_SQRD_BASE_W{1'b0}};
      adm_info_q <= adm_record | (adm_one_part ? PART_LAST_FLAG : NO_FLAG);
      adm_parts_q <= adm_new_width;
      adm_n_q <= adm_new_n;
      adm_m_q <= adm_new_m;
      adm_mod_q <= adm_desc_mod;
      adm_exclude_q <= {{(MS_MAX_LAYERS - 1) {1'b0}}, adm_new_roots};
      adm_tile_info_q <= adm_record;
      adm_tile_n_q <= adm_new_n;
      adm_tile_m_q <= adm_new_m;
      adm_tile_mod_q <= adm_desc_mod;
      adm_tile_width_q <= adm_new_width;
      adm_next_base_q <= adm_new_roots ? {MS_SQRD_BASE_W{1'b0}} :
                                         {{(MS_SQRD_BASE_W - MS_SQRD_WORDS_W) {1'b0}}, adm_new_words};
    end
  end

  assign sqrd_chn_drain_done = adm_drain_q;
  assign sqrd_dec_fill_take  = adm_take_q;
  assign sqrd_dec_fill_count = adm_take_count_q;

  // ==========================================================================
  // Subcarrier contexts
  // ==========================================================================
  reg     [        KIND_W-1:0] ctx_kind_q    [  0:MS_SQRD_SLOTS-1];
  reg                          ctx_part_end_q[  0:MS_SQRD_SLOTS-1];
  reg     [       COUNT_W-1:0] ctx_parts_q   [  0:MS_SQRD_SLOTS-1];
  reg     [       MS_SC_W-1:0] ctx_row_q     [  0:MS_SQRD_SLOTS-1];
  reg     [    MS_TINFO_W-1:0] ctx_info_q    [  0:MS_SQRD_SLOTS-1];
  reg     [      MS_D_N_W-1:0] ctx_n_q       [  0:MS_SQRD_SLOTS-1];
  reg     [           M_W-1:0] ctx_m_q       [  0:MS_SQRD_SLOTS-1];
  reg     [      MS_EXP_W-1:0] ctx_exp_q     [  0:MS_SQRD_SLOTS-1];
  reg     [     MS_SIG2_W-1:0] ctx_sig2_q    [  0:MS_SQRD_SLOTS-1];
  reg     [    MS_BANK_DW-1:0] ctx_noise_q   [  0:MS_SQRD_SLOTS-1];
  reg     [             W-1:0] ctx_sigma_q   [  0:MS_SQRD_SLOTS-1];
  // The norms are kept in two banks by slot parity, so that each bank stays
  // within the size that synthesis builds from flip-flops
  reg     [         NUS_W-1:0] ctx_nu_even_q [0:MS_SQRD_SLOTS/2-1];
  reg     [         NUS_W-1:0] ctx_nu_odd_q  [0:MS_SQRD_SLOTS/2-1];
  reg     [ MS_MAX_LAYERS-1:0] ctx_mask_q    [  0:MS_SQRD_SLOTS-1];
  reg     [ MS_MAX_LAYERS-1:0] ctx_exclude_q [  0:MS_SQRD_SLOTS-1];
  reg     [MS_SQRD_PERM_W-1:0] ctx_perm_q    [  0:MS_SQRD_SLOTS-1];
  reg                          ctx_eight_q   [  0:MS_SQRD_SLOTS-1];
  reg     [        LIST_W-1:0] ctx_list_q    [  0:MS_SQRD_SLOTS-1];

  wire    [        SLOT_W-1:0] ctx_in_slot;
  wire                         ctx_in_en;
  wire    [      MS_EXP_W-1:0] in_exp;
  wire    [     MS_SIG2_W-1:0] in_sig2;
  wire    [    MS_BANK_DW-1:0] in_noise;
  wire    [             W-1:0] in_sigma;
  wire    [         NUS_W-1:0] in_nu;
  wire    [           K_W-1:0] in_pivot;

  wire    [        SLOT_W-1:0] pv_rd_slot;
  wire                         pv_wr_en;
  wire    [        SLOT_W-1:0] pv_wr_slot;
  wire    [           K_W-1:0] pv_wr_k;
  wire    [           K_W-1:0] pv_wr_pivot;
  wire    [         NUS_W-1:0] pv_wr_nu;
  wire    [ MS_MAX_LAYERS-1:0] pv_wr_mask;

  integer                      slot;

  // A decomposition of more than 4 layers writes its context at offset 1 of
  // its rest interval, into the slot of the interval before, and the rest
  // interval's own slot stays a bubble
  wire                         ctx_rest_en;

  assign ctx_in_en = ((sqrd_ofs_q == OFS_CONTEXT) && !adm_eight_q && !adm_second_q) ||
                     ((sqrd_ofs_q == OFS_CONTEXT8) && adm_second_q);
  assign ctx_rest_en = (sqrd_ofs_q == OFS_CONTEXT) && adm_second_q;
  assign ctx_in_slot = adm_second_q ? sqrd_slot_q - 1'b1 : sqrd_slot_q;

  // Only the kind is control state. The other fields are written before a
  // subcarrier of any other kind can read them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < MS_SQRD_SLOTS; slot = slot + 1) begin
        ctx_kind_q[slot]     <= MS_SQRD_BUBBLE;
        ctx_part_end_q[slot] <= 1'b0;
        ctx_eight_q[slot]    <= 1'b0;
      end
    end else if (ctx_in_en) begin
      ctx_kind_q[ctx_in_slot]     <= adm_kind_q;
      ctx_part_end_q[ctx_in_slot] <= adm_part_end_q;
      ctx_eight_q[ctx_in_slot]    <= adm_eight_q;
    end else if (ctx_rest_en) begin
      ctx_kind_q[sqrd_slot_q]     <= MS_SQRD_BUBBLE;
      ctx_part_end_q[sqrd_slot_q] <= 1'b0;
      ctx_eight_q[sqrd_slot_q]    <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ctx_in_en) begin
      ctx_list_q[ctx_in_slot]  <= adm_sub_list_q;
      ctx_parts_q[ctx_in_slot] <= adm_parts_q;
      ctx_row_q[ctx_in_slot]   <= adm_row_q;
      ctx_info_q[ctx_in_slot]  <= adm_info_q;
      ctx_n_q[ctx_in_slot]     <= adm_n_q;
      ctx_m_q[ctx_in_slot]     <= adm_m_q;
      ctx_exp_q[ctx_in_slot]   <= in_exp;
      ctx_sig2_q[ctx_in_slot]  <= in_sig2;
      ctx_noise_q[ctx_in_slot] <= in_noise;
      ctx_sigma_q[ctx_in_slot] <= in_sigma;
      if (ctx_in_slot[0]) begin
        ctx_nu_odd_q[ctx_in_slot[SLOT_W-1:1]] <= in_nu;
      end else begin
        ctx_nu_even_q[ctx_in_slot[SLOT_W-1:1]] <= in_nu;
      end
      ctx_mask_q[ctx_in_slot]    <= {{(MS_MAX_LAYERS - 1) {1'b0}}, 1'b1} << in_pivot;
      ctx_exclude_q[ctx_in_slot] <= adm_exclude_q;
      ctx_perm_q[ctx_in_slot]    <= {{(MS_SQRD_PERM_W - K_W) {1'b0}}, in_pivot};
    end
    if (pv_wr_en) begin
      if (pv_wr_slot[0]) begin
        ctx_nu_odd_q[pv_wr_slot[SLOT_W-1:1]] <= pv_wr_nu;
      end else begin
        ctx_nu_even_q[pv_wr_slot[SLOT_W-1:1]] <= pv_wr_nu;
      end
      ctx_mask_q[pv_wr_slot]                   <= pv_wr_mask;
      ctx_perm_q[pv_wr_slot][K_W*pv_wr_k+:K_W] <= pv_wr_pivot;
    end
  end

  // ==========================================================================
  // Step tasks
  // ==========================================================================
  // Each lane keeps a table of its next 64 lane windows. A decomposition
  // admitted on a lane enters step k in the window 3 + 7 k windows after the
  // lane's current one, which leaves time for the input before step 0 and
  // for five tree rounds, the downdate and the next pivot between steps. It
  // is admitted only while all of its windows are free. At 4 lane windows
  // per decomposition of up to 4 layers, or 8 per decomposition of more, no
  // two steps ever ask for one window, because 7 has no common factor with
  // either. The task of the next window of a lane is looked up two cycles
  // before it starts.
  wire [     TASK_W-1:0] task_word  [0:MS_SQRD_LANES-1];
  reg  [     TASK_W-1:0] task_next_q[0:MS_SQRD_LANES-1];
  reg  [AGES*TASK_W-1:0] task_q     [0:MS_SQRD_LANES-1];
  wire [      RES_W-1:0] lane_res   [0:MS_SQRD_LANES-1];

  assign lane_res[0] = sqrd_res0_q;
  assign lane_res[1] = sqrd_res1_q;

  genvar lane;

  generate
    for (lane = 0; lane < MS_SQRD_LANES; lane = lane + 1) begin : g_task
      reg     [         LW_W-1:0] window_q;
      reg     [ TASK_WINDOWS-1:0] booked_q;
      reg     [       SLOT_W-1:0] booked_slot_q[0:TASK_WINDOWS-1];
      reg     [          K_W-1:0] booked_step_q[0:TASK_WINDOWS-1];
      reg     [MS_MAX_LAYERS-1:0] step_free;
      wire    [         LW_W-1:0] next_window;
      wire                        admit;
      wire    [       SLOT_W-1:0] task_slot;
      wire    [          K_W-1:0] step;
      wire    [     MS_D_N_W-1:0] task_n;
      wire                        task_valid;
      integer                     index;

      // Windows asked for by a decomposition admitted now
      always @(*) begin
        for (index = 0; index < MS_MAX_LAYERS; index = index + 1) begin
          step_free[index] = !booked_q[window_q+STEP0_WINDOWS[LW_W-1:0]+
                                       (STEP_WINDOWS[LW_W-1:0]*index[LW_W-1:0])] ||
                             (index[MS_D_N_W-1:0] >= adm_cand_n);
        end
      end

      assign lane_free[lane] = &step_free;
      assign admit = adm_admit_lane && (adm_pick_lane == lane);
      assign next_window = window_q + 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          window_q <= {LW_W{1'b0}};
          booked_q <= {TASK_WINDOWS{1'b0}};
        end else begin
          if (lane_res[lane] == RES_LAST[RES_W-1:0]) begin
            window_q <= next_window;
          end
          if (lane_res[lane] == RES_TASK[RES_W-1:0]) begin
            booked_q[next_window] <= 1'b0;
          end
          if (admit) begin
            for (index = 0; index < MS_MAX_LAYERS; index = index + 1) begin
              if (index[MS_D_N_W-1:0] < adm_cand_n) begin
                booked_q[window_q+STEP0_WINDOWS[LW_W-1:0]+(STEP_WINDOWS[LW_W-1:0]*index[LW_W-1:0])] <= 1'b1;
              end
            end
          end
        end
      end

      always @(posedge clk) begin
        if (admit) begin
          for (index = 0; index < MS_MAX_LAYERS; index = index + 1) begin
            booked_slot_q[window_q+STEP0_WINDOWS[LW_W-1:0]+(STEP_WINDOWS[LW_W-1:0]*index[LW_W-1:0])] <=
                sqrd_slot_q;
            booked_step_q[window_q+STEP0_WINDOWS[LW_W-1:0]+(STEP_WINDOWS[LW_W-1:0]*index[LW_W-1:0])] <=
                index[K_W-1:0];
          end
        end
      end

      assign task_slot = booked_slot_q[next_window];
      assign step = booked_step_q[next_window];
      assign task_n = ctx_n_q[task_slot];
      assign task_valid = booked_q[next_window] && (ctx_kind_q[task_slot] == MS_SQRD_NORMAL);
      assign task_word[lane] = {
        ctx_sigma_q[task_slot],
        ctx_list_q[task_slot],
        next_window[0],
        ({{(MS_D_N_W - K_W) {1'b0}}, step} == task_n - ONE_LAYER),
        ctx_perm_q[task_slot][K_W*step+:K_W],
        ctx_m_q[task_slot],
        step,
        task_slot,
        task_valid
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          task_next_q[lane] <= {TASK_W{1'b0}};
          task_q[lane]      <= {(AGES * TASK_W) {1'b0}};
        end else begin
          if (lane_res[lane] == RES_TASK[RES_W-1:0]) begin
            task_next_q[lane] <= task_word[lane];
          end
          if (lane_res[lane] == RES_LAST[RES_W-1:0]) begin
            task_q[lane] <= {task_q[lane][(AGES-1)*TASK_W-1:0], task_next_q[lane]};
          end
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Units
  // ==========================================================================
  wire [MS_SQRD_LANES*MS_SQRD_HNORM_ROWS_W-1:0] in_hn_rows;
  wire                                          in_reload_en;
  wire [                               K_W-1:0] in_reload_row;
  wire [               MS_BANKS*MS_BANK_DW-1:0] in_reload_data;

  ms_sqrd_input #(
      .OFS_W    (OFS_W),
      .HN_ROWS_W(MS_SQRD_HNORM_ROWS_W),
      .NUS_W    (NUS_W),
      .WORD_W   (W)
  ) u_input (
      .clk             (clk),
      .rst_n           (rst_n),
      .ofs             (sqrd_ofs_q),
      .adm_kind        (adm_kind_q),
      .adm_sc          (adm_sc_q),
      .adm_base        (adm_base_q),
      .adm_n           (adm_n_q),
      .adm_m           (adm_m_q),
      .adm_mod         (adm_mod_q),
      .adm_exclude     (adm_exclude_q),
      .adm_half        (adm_half_q),
      .adm_lane        (adm_sub_lane_q),
      .adm_eight       (adm_eight_q),
      .adm_second      (adm_second_q),
      .admit_normal    (adm_admit_normal),
      .admit_base      (adm_admit_base),
      .sqrd_chn_rd_en  (sqrd_chn_rd_en),
      .sqrd_chn_rd_half(sqrd_chn_rd_half),
      .sqrd_chn_rd_row (sqrd_chn_rd_row),
      .tile_chn_rd_data(tile_chn_rd_data),
      .reload_wr_en    (in_reload_en),
      .reload_wr_row   (in_reload_row),
      .reload_wr_data  (in_reload_data),
      .hn_rows         (in_hn_rows),
      .ctx_exp         (in_exp),
      .ctx_sig2        (in_sig2),
      .ctx_noise       (in_noise),
      .ctx_sigma       (in_sigma),
      .ctx_nu          (in_nu),
      .ctx_pivot       (in_pivot)
  );

  // Survivors of the two lanes never meet in one cycle, which the checker
  // asserts, so the pivot unit takes whichever is valid
  wire [MS_SQRD_LANES-1:0] lane_surv_valid;
  wire [MS_SQRD_ROW_W-1:0] lane_surv_row   [0:MS_SQRD_LANES-1];
  wire [       SLOT_W-1:0] lane_surv_slot  [0:MS_SQRD_LANES-1];
  wire [          K_W-1:0] lane_surv_k     [0:MS_SQRD_LANES-1];
  wire [MS_SQRD_LANES-1:0] lane_surv_last;

  generate
    for (lane = 0; lane < MS_SQRD_LANES; lane = lane + 1) begin : g_lane
      ms_sqrd_array #(
          .RES_W    (RES_W),
          .TASK_W   (TASK_W),
          .AGES     (AGES),
          .ROW_W    (MS_SQRD_ROW_W),
          .HN_ROWS_W(MS_SQRD_HNORM_ROWS_W)
      ) u_array (
          .clk       (clk),
          .rst_n     (rst_n),
          .res       (lane_res[lane]),
          .task_next (task_next_q[lane]),
          .tasks     (task_q[lane]),
          .hn_rows   (in_hn_rows[lane*MS_SQRD_HNORM_ROWS_W+:MS_SQRD_HNORM_ROWS_W]),
          .surv_valid(lane_surv_valid[lane]),
          .surv_row  (lane_surv_row[lane]),
          .surv_slot (lane_surv_slot[lane]),
          .surv_k    (lane_surv_k[lane]),
          .surv_last (lane_surv_last[lane])
      );
    end
  endgenerate

  wire                     surv_valid;
  wire [MS_SQRD_ROW_W-1:0] surv_row;
  wire [       SLOT_W-1:0] surv_slot;
  wire [          K_W-1:0] surv_k;
  wire                     surv_last;

  assign surv_valid = |lane_surv_valid;
  assign surv_row   = lane_surv_valid[1] ? lane_surv_row[1] : lane_surv_row[0];
  assign surv_slot  = lane_surv_valid[1] ? lane_surv_slot[1] : lane_surv_slot[0];
  assign surv_k     = lane_surv_valid[1] ? lane_surv_k[1] : lane_surv_k[0];
  assign surv_last  = lane_surv_valid[1] ? lane_surv_last[1] : lane_surv_last[0];

  wire                       pv_rbuf_en;
  wire [MS_SQRD_RBUF_AW-1:0] pv_rbuf_addr;
  wire [ MS_SQRD_RBUF_W-1:0] pv_rbuf_data;

  ms_sqrd_pivot #(
      .ROW_W (MS_SQRD_ROW_W),
      .RBUF_W(MS_SQRD_RBUF_W),
      .NUS_W (NUS_W)
  ) u_pivot (
      .clk(clk),
      .rst_n(rst_n),
      .surv_valid(surv_valid),
      .surv_row(surv_row),
      .surv_slot(surv_slot),
      .surv_k(surv_k),
      .surv_last(surv_last),
      .rbuf_wr_en(pv_rbuf_en),
      .rbuf_wr_addr(pv_rbuf_addr),
      .rbuf_wr_data(pv_rbuf_data),
      .ctx_rd_slot(pv_rd_slot),
      .ctx_nu      (pv_rd_slot[0] ? ctx_nu_odd_q[pv_rd_slot[SLOT_W-1:1]] :
                                     ctx_nu_even_q[pv_rd_slot[SLOT_W-1:1]]),
      .ctx_mask(ctx_mask_q[pv_rd_slot]),
      .ctx_exclude(ctx_exclude_q[pv_rd_slot]),
      .ctx_n(ctx_n_q[pv_rd_slot]),
      .ctx_wr_en(pv_wr_en),
      .ctx_wr_slot(pv_wr_slot),
      .ctx_wr_k(pv_wr_k),
      .ctx_wr_pivot(pv_wr_pivot),
      .ctx_wr_nu(pv_wr_nu),
      .ctx_wr_mask(pv_wr_mask)
  );

  // The subcarrier whose output runs in the next interval: one of more
  // than 4 layers admitted 29 intervals before it, or any other admitted 15
  // before it. The admission keeps the two from meeting. The choice is
  // registered in the last cycle of the interval before, which keeps the
  // context reads of the choice off the record paths.
  wire [SLOT_W-1:0] next_slot;
  wire [SLOT_W-1:0] short_slot;
  wire [SLOT_W-1:0] long_slot;
  wire              long_end;
  reg  [SLOT_W-1:0] end_slot_q;
  reg  [KIND_W-1:0] end_kind_q;

  assign next_slot  = sqrd_slot_q + 1'b1;
  assign short_slot = next_slot - END_BACK;
  assign long_slot  = next_slot - END_BACK8;
  assign long_end   = (ctx_kind_q[long_slot] == MS_SQRD_NORMAL) && ctx_eight_q[long_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_slot_q <= {SLOT_W{1'b0}};
      end_kind_q <= MS_SQRD_BUBBLE;
    end else if (sqrd_ofs_q == OFS_LAST[OFS_W-1:0]) begin
      end_slot_q <= long_end ? long_slot : short_slot;
      end_kind_q <= long_end ? MS_SQRD_NORMAL :
                    ctx_eight_q[short_slot] ? MS_SQRD_BUBBLE : ctx_kind_q[short_slot];
    end
  end

  ms_sqrd_output #(
      .OFS_W (OFS_W),
      .RBUF_W(MS_SQRD_RBUF_W)
  ) u_output (
      .clk               (clk),
      .rst_n             (rst_n),
      .ofs               (sqrd_ofs_q),
      .end_slot          (end_slot_q),
      .pivot_wr_en       (pv_rbuf_en),
      .pivot_wr_addr     (pv_rbuf_addr),
      .pivot_wr_data     (pv_rbuf_data),
      .reload_wr_en      (in_reload_en),
      .reload_wr_addr    ({sqrd_slot_q, in_reload_row}),
      .reload_wr_data    (in_reload_data),
      .ctx_kind          (end_kind_q),
      .ctx_part_end      (ctx_part_end_q[end_slot_q]),
      .ctx_parts         (ctx_parts_q[end_slot_q]),
      .ctx_row           (ctx_row_q[end_slot_q]),
      .ctx_info          (ctx_info_q[end_slot_q]),
      .ctx_n             (ctx_n_q[end_slot_q]),
      .ctx_m             (ctx_m_q[end_slot_q]),
      .ctx_perm          (ctx_perm_q[end_slot_q]),
      .ctx_exp           (ctx_exp_q[end_slot_q]),
      .ctx_sig2          (ctx_sig2_q[end_slot_q]),
      .ctx_noise         (ctx_noise_q[end_slot_q]),
      .sqrd_q_wr_en      (sqrd_q_wr_en),
      .sqrd_q_wr_part    (sqrd_q_wr_part),
      .sqrd_q_wr_addr    (sqrd_q_wr_addr),
      .sqrd_q_wr_data    (sqrd_q_wr_data),
      .sqrd_r_wr_en      (sqrd_r_wr_en),
      .sqrd_r_wr_part    (sqrd_r_wr_part),
      .sqrd_r_wr_addr    (sqrd_r_wr_addr),
      .sqrd_r_wr_data    (sqrd_r_wr_data),
      .sqrd_dec_fill_done(sqrd_dec_fill_done),
      .sqrd_dec_fill_info(sqrd_dec_fill_info)
  );

endmodule
