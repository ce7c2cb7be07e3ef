// ============================================================================
// ms_dma_rdq.v : tile read queue of one store
// ============================================================================

module ms_dma_rdq (
    clk,
    rst_n,
    cmd_valid,
    cmd_pop,
    cmd_info,
    regs_slot_desc,
    regs_slot_kill,
    fill_ready,
    fill_done,
    fill_info,
    fill_end,
    fill_end_tag,
    run_done,
    run_half,
    req_valid,
    req_addr,
    req_remaining,
    req_half,
    req_base,
    req_low,
    req_high,
    req_slot,
    req_sym,
    req_yrec,
    req_yrec_wide,
    grant,
    grant_len,
    burst_done,
    burst_half,
    burst_sym,
    burst_error
);

  `include "ms_defs.vh"

  parameter VECTOR = 0;
  parameter ITERATIVE = 0;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire cmd_valid;
  output wire cmd_pop;
  input wire [MS_TINFO_W-1:0] cmd_info;
  // The slot table is broadcast whole and only the address fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MS_SLOTS-1:0] regs_slot_kill;
  input wire fill_ready;
  output wire fill_done;
  output wire [MS_TINFO_W-1:0] fill_info;
  output wire fill_end;
  output wire [MS_TAG_W-1:0] fill_end_tag;
  output wire [MS_SYMBOLS-1:0] run_done;
  output wire run_half;
  output wire req_valid;
  output wire [MS_DMA_BEAT_AW-1:0] req_addr;
  output wire [MS_DMA_RUN_BEATS_W-1:0] req_remaining;
  output wire req_half;
  output wire [MS_DMA_OFS_W-1:0] req_base;
  output wire [MS_DMA_OFS_W-1:0] req_low;
  output wire [MS_DMA_OFS_W-1:0] req_high;
  output wire [MS_TAG_W-1:0] req_slot;
  output wire [MS_SYM_W-1:0] req_sym;
  output wire req_yrec;
  output wire req_yrec_wide;
  input wire grant;
  input wire [MS_DMA_LEN_W-1:0] grant_len;
  input wire burst_done;
  input wire burst_half;
  input wire [MS_SYM_W-1:0] burst_sym;
  input wire burst_error;

  // --------------------------------------------------------------------------
  // Local definitions
  // --------------------------------------------------------------------------
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam [STATE_W-1:0] ST_LOAD = 4'd1;
  localparam [STATE_W-1:0] ST_PROD = 4'd2;
  localparam [STATE_W-1:0] ST_SCALE = 4'd3;
  localparam [STATE_W-1:0] ST_ADD_LO = 4'd4;
  localparam [STATE_W-1:0] ST_ADD_HI = 4'd5;
  localparam [STATE_W-1:0] ST_RUN = 4'd6;
  localparam [STATE_W-1:0] ST_OWN = 4'd7;
  localparam [STATE_W-1:0] ST_ISSUE = 4'd8;
  localparam [STATE_W-1:0] ST_NEXT_LO = 4'd9;
  localparam [STATE_W-1:0] ST_NEXT_HI = 4'd10;
  localparam [STATE_W-1:0] ST_DRAIN = 4'd11;
  localparam [STATE_W-1:0] ST_HAND = 4'd12;

  localparam ADDR_LO_W = 32;
  localparam ADDR_HI_W = MS_AXI_AW - ADDR_LO_W;
  localparam PAGE_W = MS_AXI_AW - MS_DMA_PAGE_W;
  localparam WORD_SEL_W = $clog2(MS_BANKS);
  localparam WORDS_W = 12;
  localparam PROD_W = 16;
  localparam MN_W = MS_DMA_M_W + MS_D_N_W;
  localparam CTX_UNIT_W = 8;
  localparam PEND_W = 6;
  localparam RUN_INDEX_W = MS_SYM_W;
  localparam SUM_W = WORDS_W;
  localparam GRANT_PAD_W = MS_DMA_OFS_W - MS_DMA_LEN_W - WORD_SEL_W;

  // Context blocks by N, with the tile stride and the y' record offset in
  // units of 256 bytes
  localparam [WORDS_W-1:0] CHN_RELOAD_WORDS = MS_SUBCARRIERS * MS_RREC_WORDS;
  localparam [WORDS_W-1:0] CHN_RELOAD8_WORDS = MS_SUBCARRIERS * MS_RREC8_WORDS;
  localparam [WORDS_W-1:0] VEC_RELOAD_WORDS = MS_TILE_VECTORS * MS_YREC_WORDS;
  localparam [WORDS_W-1:0] VEC_RELOAD8_WORDS = MS_TILE_VECTORS * MS_YREC8_WORDS;
  localparam [PROD_W-1:0] CTX_STRIDE = MS_CTX_TILE_BYTES >> CTX_UNIT_W;
  localparam [PROD_W-1:0] CTX8_STRIDE = MS_CTX8_TILE_BYTES >> CTX_UNIT_W;
  localparam [PROD_W-1:0] YREC_OFFSET = VECTOR ? (MS_CTX_YREC_OFFSET >> CTX_UNIT_W) : 0;
  localparam [PROD_W-1:0] YREC8_OFFSET = VECTOR ? (MS_CTX8_YREC_OFFSET >> CTX_UNIT_W) : 0;
  localparam [MS_D_N_W-1:0] NARROW_LAYERS = MS_PART_LAYERS;
  localparam [MS_DMA_OFS_W-1:0] NOISE_OFFSET = MS_NOISE_OFFSET;
  localparam [RUN_INDEX_W-1:0] LAST_SYMBOL = MS_SYMBOLS - 1;
  localparam [PEND_W-1:0] PEND_ONE = 1;
  localparam [SUM_W-1:0] BEAT_ROUND = MS_BANKS - 1;

  // Descriptor fields of the tile's slot
  localparam BASE_LO_LSB = VECTOR ? MS_D_Y_LO_LSB : MS_D_H_LO_LSB;
  localparam BASE_HI_LSB = VECTOR ? MS_D_Y_HI_LSB : MS_D_H_HI_LSB;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [           STATE_W-1:0] rdq_state_q;
  reg  [        MS_TINFO_W-1:0] rdq_info_q;
  reg                           rdq_reload_q;
  reg                           rdq_wide_q;
  reg  [        MS_DMA_M_W-1:0] rdq_m_q;
  reg  [              MN_W-1:0] rdq_mn_q;
  reg  [         ADDR_LO_W-1:0] rdq_base_lo_q;
  reg  [         ADDR_HI_W-1:0] rdq_base_hi_q;
  reg  [         ADDR_LO_W-1:0] rdq_second_lo_q;
  reg  [         ADDR_HI_W-1:0] rdq_second_hi_q;
  reg  [         ADDR_LO_W-1:0] rdq_pitch_q;
  reg  [            PROD_W-1:0] rdq_prod_q;
  reg  [         ADDR_LO_W-1:0] rdq_offset_q;
  reg  [         ADDR_LO_W-1:0] rdq_second_offset_q;
  reg                           rdq_carry_q;
  reg                           rdq_second_carry_q;
  reg  [           WORDS_W-1:0] rdq_words_q;
  reg  [         ADDR_LO_W-1:0] rdq_run_lo_q;
  reg  [         ADDR_HI_W-1:0] rdq_run_hi_q;
  reg  [      MS_DMA_OFS_W-1:0] rdq_run_ofs_q;
  reg  [       RUN_INDEX_W-1:0] rdq_run_index_q;
  reg  [            PAGE_W-1:0] rdq_page_q;
  reg  [MS_DMA_PAGE_BEAT_W-1:0] rdq_beat_q;
  reg  [MS_DMA_RUN_BEATS_W-1:0] rdq_left_q;
  reg  [      MS_DMA_OFS_W-1:0] rdq_cur_base_q;
  reg  [      MS_DMA_OFS_W-1:0] rdq_cur_low_q;
  reg  [      MS_DMA_OFS_W-1:0] rdq_cur_high_q;
  reg                           rdq_owned_q;
  reg                           rdq_half_q;
  reg  [            PEND_W-1:0] rdq_pend_q;
  reg                           rdq_error_q;
  reg  [        MS_TINFO_W-1:0] rdq_hand_info_q;
  reg                           rdq_fill_done_q;
  wire                          rdq_start;
  wire                          rdq_issue_run;
  wire                          rdq_issue_all;

  wire [          MS_TAG_W-1:0] rdq_tag;
  wire [           MS_RB_W-1:0] rdq_tile;
  wire                          rdq_kill_now;
  wire                          rdq_skip;
  wire                          rdq_more_runs;
  wire                          rdq_run_end;
  wire [        MS_TINFO_W-1:0] rdq_kill_info;
  wire [        MS_DMA_M_W-1:0] rdq_desc_m;
  wire [          MS_D_N_W-1:0] rdq_desc_n;
  wire [         ADDR_LO_W-1:0] rdq_desc_base_lo;
  wire [         ADDR_HI_W-1:0] rdq_desc_base_hi;
  wire [         ADDR_LO_W-1:0] rdq_desc_ctx_lo;
  wire [         ADDR_HI_W-1:0] rdq_desc_ctx_hi;
  wire [         ADDR_LO_W-1:0] rdq_desc_noise_lo;
  wire [         ADDR_HI_W-1:0] rdq_desc_noise_hi;
  wire [         ADDR_LO_W-1:0] rdq_desc_pitch;
  wire                          rdq_desc_reload;
  wire [        MS_DMA_M_W-1:0] rdq_slot_m          [0:MS_SLOTS-1];
  wire [          MS_D_N_W-1:0] rdq_slot_n          [0:MS_SLOTS-1];
  wire [         ADDR_LO_W-1:0] rdq_slot_base_lo    [0:MS_SLOTS-1];
  wire [         ADDR_HI_W-1:0] rdq_slot_base_hi    [0:MS_SLOTS-1];
  wire [         ADDR_LO_W-1:0] rdq_slot_ctx_lo     [0:MS_SLOTS-1];
  wire [         ADDR_HI_W-1:0] rdq_slot_ctx_hi     [0:MS_SLOTS-1];
  wire [         ADDR_LO_W-1:0] rdq_slot_noise_lo   [0:MS_SLOTS-1];
  wire [         ADDR_HI_W-1:0] rdq_slot_noise_hi   [0:MS_SLOTS-1];
  wire [         ADDR_LO_W-1:0] rdq_slot_pitch      [0:MS_SLOTS-1];
  wire [        WORD_SEL_W-1:0] rdq_word0;
  // Only the beat count above bit 3 of the word sum is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             SUM_W-1:0] rdq_beats_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  MS_DMA_PAGE_BEAT_W:0] rdq_beat_sum;
  wire [      MS_DMA_OFS_W-1:0] rdq_grant_words;
  wire [            PROD_W-1:0] rdq_factor;
  wire [            PROD_W-1:0] rdq_ctx_units;
  wire [         ADDR_LO_W-1:0] rdq_prod_x16;
  wire [         ADDR_LO_W-1:0] rdq_prod_x32;
  wire [            PROD_W-1:0] rdq_m_wide;
  wire [            PROD_W-1:0] rdq_mn_wide;
  wire [            PROD_W-1:0] rdq_tile_wide;

  // --------------------------------------------------------------------------
  // Slot fields
  // --------------------------------------------------------------------------
  assign rdq_tag      = rdq_info_q[MS_TINFO_TAG_LSB+:MS_TAG_W];
  assign rdq_tile     = rdq_info_q[MS_TINFO_TILE_LSB+:MS_RB_W];
  assign rdq_kill_now = regs_slot_kill[rdq_tag];

  genvar slot;
  generate
    for (slot = 0; slot < MS_SLOTS; slot = slot + 1) begin : g_slot
      localparam DESC_LSB = MS_DESC_W * slot;
      assign rdq_slot_m[slot] = {
        regs_slot_desc[DESC_LSB+MS_D_M_HI], regs_slot_desc[DESC_LSB+MS_D_M_LSB+:MS_D_M_W]
      };
      assign rdq_slot_n[slot] = regs_slot_desc[DESC_LSB+MS_D_N_LSB+:MS_D_N_W];
      assign rdq_slot_base_lo[slot] = regs_slot_desc[DESC_LSB+BASE_LO_LSB+:ADDR_LO_W];
      assign rdq_slot_base_hi[slot] = regs_slot_desc[DESC_LSB+BASE_HI_LSB+:ADDR_HI_W];
      assign rdq_slot_ctx_lo[slot] = regs_slot_desc[DESC_LSB+MS_D_CTX_LO_LSB+:ADDR_LO_W];
      assign rdq_slot_ctx_hi[slot] = regs_slot_desc[DESC_LSB+MS_D_CTX_HI_LSB+:ADDR_HI_W];
      assign rdq_slot_noise_lo[slot] = regs_slot_desc[DESC_LSB+MS_D_NOISE_LO_LSB+:ADDR_LO_W];
      assign rdq_slot_noise_hi[slot] = regs_slot_desc[DESC_LSB+MS_D_NOISE_HI_LSB+:ADDR_HI_W];
      assign rdq_slot_pitch[slot] = regs_slot_desc[DESC_LSB+MS_D_Y_PITCH_LSB+:ADDR_LO_W];
    end
  endgenerate

  assign rdq_desc_m = rdq_slot_m[rdq_tag];
  assign rdq_desc_n = rdq_slot_n[rdq_tag];
  assign rdq_desc_base_lo = rdq_slot_base_lo[rdq_tag];
  assign rdq_desc_base_hi = rdq_slot_base_hi[rdq_tag];
  assign rdq_desc_ctx_lo = rdq_slot_ctx_lo[rdq_tag];
  assign rdq_desc_ctx_hi = rdq_slot_ctx_hi[rdq_tag];
  assign rdq_desc_noise_lo = rdq_slot_noise_lo[rdq_tag];
  assign rdq_desc_noise_hi = rdq_slot_noise_hi[rdq_tag];
  assign rdq_desc_pitch = rdq_slot_pitch[rdq_tag];
  assign rdq_desc_reload = (ITERATIVE != 0) & rdq_info_q[MS_TINFO_RELOAD];

  // --------------------------------------------------------------------------
  // Run arithmetic
  // --------------------------------------------------------------------------
  assign rdq_grant_words = {{GRANT_PAD_W{1'b0}}, grant_len, {WORD_SEL_W{1'b0}}};
  assign rdq_prod_x16 = {{(ADDR_LO_W - PROD_W - 4) {1'b0}}, rdq_prod_q, 4'd0};
  assign rdq_prod_x32 = {{(ADDR_LO_W - PROD_W - 5) {1'b0}}, rdq_prod_q, 5'd0};

  // A context tile starts at a multiple of 256 bytes from CTX_BASE
  assign rdq_ctx_units = rdq_prod_q + (rdq_wide_q ? YREC8_OFFSET : YREC_OFFSET);

  assign rdq_m_wide = {{(PROD_W - MS_DMA_M_W) {1'b0}}, rdq_m_q};
  assign rdq_mn_wide = {{(PROD_W - MN_W) {1'b0}}, rdq_mn_q};
  assign rdq_tile_wide = {{(PROD_W - MS_RB_W) {1'b0}}, rdq_tile};
  assign rdq_factor = rdq_reload_q ? (rdq_wide_q ? CTX8_STRIDE : CTX_STRIDE) :
                      VECTOR ? rdq_m_wide : rdq_mn_wide;

  assign rdq_word0 = rdq_run_lo_q[MS_DMA_BYTE_W-1-:WORD_SEL_W];
  assign rdq_beats_sum = {{(SUM_W - WORD_SEL_W) {1'b0}}, rdq_word0} + rdq_words_q + BEAT_ROUND;
  assign rdq_beat_sum  = {1'b0, rdq_beat_q} +
                         {{(MS_DMA_PAGE_BEAT_W + 1 - MS_DMA_LEN_W) {1'b0}}, grant_len};

  // Channel tiles have the H block then the noise word, vector tiles 14 runs
  assign rdq_more_runs = !rdq_reload_q &&
                         (VECTOR ? (rdq_run_index_q != LAST_SYMBOL) : (rdq_run_index_q == 0));
  assign rdq_run_end = (rdq_left_q == {{(MS_DMA_RUN_BEATS_W - MS_DMA_LEN_W) {1'b0}}, grant_len});
  assign rdq_skip = rdq_info_q[MS_TINFO_EMPTY] | rdq_info_q[MS_TINFO_KILL] | rdq_kill_now;

  assign rdq_kill_info = rdq_info_q | ({{(MS_TINFO_W - 1) {1'b0}},
                                        rdq_kill_now | rdq_error_q} << MS_TINFO_KILL);

  // --------------------------------------------------------------------------
  // Tile sequence
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_state_q     <= ST_IDLE;
      rdq_info_q      <= {MS_TINFO_W{1'b0}};
      rdq_owned_q     <= 1'b0;
      rdq_half_q      <= 1'b0;
      rdq_error_q     <= 1'b0;
      rdq_hand_info_q <= {MS_TINFO_W{1'b0}};
      rdq_fill_done_q <= 1'b0;
      rdq_run_index_q <= {RUN_INDEX_W{1'b0}};
      rdq_left_q      <= {MS_DMA_RUN_BEATS_W{1'b0}};
    end else begin
      rdq_fill_done_q <= 1'b0;
      case (rdq_state_q)
        ST_IDLE: begin
          if (cmd_valid) begin
            rdq_info_q  <= cmd_info;
            rdq_error_q <= 1'b0;
            rdq_state_q <= ST_LOAD;
          end
        end
        ST_LOAD:    rdq_state_q <= ST_PROD;
        ST_PROD:    rdq_state_q <= ST_SCALE;
        ST_SCALE:   rdq_state_q <= ST_ADD_LO;
        ST_ADD_LO: begin
          rdq_run_index_q <= {RUN_INDEX_W{1'b0}};
          rdq_state_q     <= ST_ADD_HI;
        end
        ST_ADD_HI:  rdq_state_q <= ST_RUN;
        ST_RUN: begin
          rdq_left_q  <= rdq_beats_sum[WORD_SEL_W+:MS_DMA_RUN_BEATS_W];
          rdq_state_q <= rdq_owned_q ? ST_ISSUE : ST_OWN;
        end
        // The part is free for the whole tile once fill_ready is seen, and
        // fill_ready is not sampled before the eighth cycle after fill_done.
        // A vector half is handed over with its record before its first
        // read, and its runs follow one by one. The vector queue moves on to
        // the next tile once every read of this one has been issued, and the
        // runs of both halves are handed over by ms_dma_runs.
        ST_OWN: begin
          if (fill_ready) begin
            rdq_owned_q     <= 1'b1;
            rdq_hand_info_q <= rdq_kill_info;
            rdq_fill_done_q <= (VECTOR != 0);
            rdq_state_q     <= rdq_skip ? ST_HAND : ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          if (rdq_kill_now) begin
            rdq_state_q <= (VECTOR != 0) ? ST_HAND : ST_DRAIN;
          end else if (grant) begin
            rdq_left_q <= rdq_left_q - {{(MS_DMA_RUN_BEATS_W - MS_DMA_LEN_W) {1'b0}}, grant_len};
            if (rdq_run_end && rdq_more_runs) begin
              rdq_state_q <= ST_NEXT_LO;
            end else if (rdq_run_end) begin
              rdq_state_q <= (VECTOR != 0) ? ST_HAND : ST_DRAIN;
            end
          end
        end
        ST_NEXT_LO: begin
          rdq_run_index_q <= rdq_run_index_q + 1'b1;
          rdq_state_q     <= ST_NEXT_HI;
        end
        ST_NEXT_HI: rdq_state_q <= ST_RUN;
        ST_DRAIN: begin
          if (rdq_pend_q == {PEND_W{1'b0}}) begin
            rdq_hand_info_q <= rdq_kill_info;
            rdq_state_q     <= ST_HAND;
          end
        end
        ST_HAND: begin
          rdq_owned_q <= 1'b0;
          rdq_half_q  <= ~rdq_half_q;
          rdq_state_q <= ST_IDLE;
        end
        default:    rdq_state_q <= ST_IDLE;
      endcase

      // The errors of a vector half are kept with its runs, because the
      // bursts of two vector tiles can be in flight
      if (burst_done && burst_error && (VECTOR == 0)) begin
        rdq_error_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outstanding bursts
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_pend_q <= {PEND_W{1'b0}};
    end else if (grant != burst_done) begin
      rdq_pend_q <= grant ? rdq_pend_q + PEND_ONE : rdq_pend_q - PEND_ONE;
    end
  end

  // --------------------------------------------------------------------------
  // Run handover
  // --------------------------------------------------------------------------
  assign rdq_start = (rdq_state_q == ST_OWN) & fill_ready;
  assign rdq_issue_run = (rdq_state_q == ST_ISSUE) & grant & rdq_run_end & rdq_more_runs;
  assign rdq_issue_all = (rdq_start & rdq_skip) |
                         ((rdq_state_q == ST_ISSUE) &
                          (rdq_kill_now | (grant & rdq_run_end & ~rdq_more_runs)));

  generate
    if (VECTOR != 0) begin : g_runs
      ms_dma_runs u_runs (
          .clk           (clk),
          .rst_n         (rst_n),
          .regs_slot_kill(regs_slot_kill),
          .start         (rdq_start),
          .start_half    (rdq_half_q),
          .start_tag     (rdq_tag),
          .start_reload  (rdq_reload_q),
          .issue_run     (rdq_issue_run),
          .issue_all     (rdq_issue_all),
          .issue_half    (rdq_half_q),
          .issue_sym     (rdq_run_index_q),
          .grant         (grant),
          .grant_half    (rdq_half_q),
          .grant_sym     (rdq_run_index_q),
          .burst_done    (burst_done),
          .burst_half    (burst_half),
          .burst_sym     (burst_sym),
          .burst_error   (burst_error),
          .run_done      (run_done),
          .run_half      (run_half),
          .end_valid     (fill_end),
          .end_tag       (fill_end_tag)
      );
    end else begin : g_no_runs
      // The channel store is handed over whole, with its record, and its
      // bursts name no run
      // slang lint_off unused-but-set-net
      wire unused_runs;
      // slang lint_on unused-but-set-net
      assign unused_runs  = ^{burst_half, burst_sym, rdq_issue_run, rdq_issue_all};
      assign run_done     = {MS_SYMBOLS{1'b0}};
      assign run_half     = 1'b0;
      assign fill_end     = (rdq_state_q == ST_HAND);
      assign fill_end_tag = rdq_tag;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Tile setup and run addresses
  // --------------------------------------------------------------------------
  // Every 40-bit address sum is split over two cycles, low word then carry,
  // to keep one 32-bit add per stage.
  always @(posedge clk) begin
    case (rdq_state_q)
      ST_LOAD: begin
        rdq_reload_q    <= rdq_desc_reload;
        rdq_wide_q      <= (rdq_desc_n > NARROW_LAYERS);
        rdq_m_q         <= rdq_desc_m;
        rdq_mn_q        <= {{MS_D_N_W{1'b0}}, rdq_desc_m} * {{MS_DMA_M_W{1'b0}}, rdq_desc_n};
        rdq_base_lo_q   <= rdq_desc_reload ? rdq_desc_ctx_lo : rdq_desc_base_lo;
        rdq_base_hi_q   <= rdq_desc_reload ? rdq_desc_ctx_hi : rdq_desc_base_hi;
        rdq_second_lo_q <= rdq_desc_noise_lo;
        rdq_second_hi_q <= rdq_desc_noise_hi;
        rdq_pitch_q     <= rdq_desc_pitch;
      end
      ST_PROD: begin
        rdq_prod_q <= rdq_factor * rdq_tile_wide;
        if (rdq_reload_q && rdq_wide_q) begin
          rdq_words_q <= VECTOR ? VEC_RELOAD8_WORDS : CHN_RELOAD8_WORDS;
        end else if (rdq_reload_q) begin
          rdq_words_q <= VECTOR ? VEC_RELOAD_WORDS : CHN_RELOAD_WORDS;
        end else if (VECTOR) begin
          rdq_words_q <= {{(WORDS_W - MS_DMA_M_W - 2) {1'b0}}, rdq_m_q, 2'd0} * 3'd3;
        end else begin
          rdq_words_q <= {{(WORDS_W - MN_W - 2) {1'b0}}, rdq_mn_q, 2'd0} * 3'd3;
        end
        rdq_second_offset_q <= {{(ADDR_LO_W - MS_RB_W - 2) {1'b0}}, rdq_tile, 2'd0};
      end
      ST_SCALE: begin
        if (rdq_reload_q) begin
          rdq_offset_q <= {
            {(ADDR_LO_W - PROD_W - CTX_UNIT_W) {1'b0}}, rdq_ctx_units, {CTX_UNIT_W{1'b0}}
          };
        end else begin
          rdq_offset_q <= rdq_prod_x32 + rdq_prod_x16;
        end
      end
      ST_ADD_LO: begin
        {rdq_carry_q, rdq_run_lo_q} <= {1'b0, rdq_base_lo_q} + {1'b0, rdq_offset_q};
        {rdq_second_carry_q, rdq_second_lo_q}     <= {1'b0, rdq_second_lo_q} +
                                                     {1'b0, rdq_second_offset_q};
        rdq_run_ofs_q <= {MS_DMA_OFS_W{1'b0}};
      end
      ST_ADD_HI: begin
        rdq_run_hi_q    <= rdq_base_hi_q + {{(ADDR_HI_W - 1) {1'b0}}, rdq_carry_q};
        rdq_second_hi_q <= rdq_second_hi_q + {{(ADDR_HI_W - 1) {1'b0}}, rdq_second_carry_q};
      end
      ST_NEXT_LO: begin
        if (VECTOR) begin
          {rdq_carry_q, rdq_run_lo_q} <= {1'b0, rdq_run_lo_q} + {1'b0, rdq_pitch_q};
          rdq_run_ofs_q <= rdq_run_ofs_q + {{(MS_DMA_OFS_W - WORDS_W) {1'b0}}, rdq_words_q};
        end else begin
          rdq_run_lo_q  <= rdq_second_lo_q;
          rdq_run_hi_q  <= rdq_second_hi_q;
          rdq_carry_q   <= 1'b0;
          rdq_words_q   <= {{(WORDS_W - 1) {1'b0}}, 1'b1};
          rdq_run_ofs_q <= NOISE_OFFSET;
        end
      end
      ST_NEXT_HI: begin
        rdq_run_hi_q <= rdq_run_hi_q + {{(ADDR_HI_W - 1) {1'b0}}, rdq_carry_q};
      end
      default: begin
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Burst cursor
  // --------------------------------------------------------------------------
  // Bursts never cross a page, so the page number only steps when a burst
  // ends exactly on the page end.
  always @(posedge clk) begin
    if (rdq_state_q == ST_RUN) begin
      rdq_page_q     <= {rdq_run_hi_q, rdq_run_lo_q[ADDR_LO_W-1:MS_DMA_PAGE_W]};
      rdq_beat_q     <= rdq_run_lo_q[MS_DMA_PAGE_W-1:MS_DMA_BYTE_W];
      rdq_cur_base_q <= rdq_run_ofs_q - {{(MS_DMA_OFS_W - WORD_SEL_W) {1'b0}}, rdq_word0};
      rdq_cur_low_q  <= rdq_run_ofs_q;
      rdq_cur_high_q <= rdq_run_ofs_q + {{(MS_DMA_OFS_W - WORDS_W) {1'b0}}, rdq_words_q};
    end else if (grant) begin
      rdq_beat_q <= rdq_beat_sum[MS_DMA_PAGE_BEAT_W-1:0];
      rdq_page_q <= rdq_page_q + {{(PAGE_W - 1) {1'b0}}, rdq_beat_sum[MS_DMA_PAGE_BEAT_W]};
      rdq_cur_base_q <= rdq_cur_base_q + rdq_grant_words;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign cmd_pop       = (rdq_state_q == ST_IDLE) & cmd_valid;
  assign fill_done     = (VECTOR != 0) ? rdq_fill_done_q : (rdq_state_q == ST_HAND);
  assign fill_info     = rdq_hand_info_q;
  assign req_valid     = (rdq_state_q == ST_ISSUE) & ~rdq_kill_now;
  assign req_addr      = {rdq_page_q, rdq_beat_q};
  assign req_remaining = rdq_left_q;
  assign req_half      = rdq_half_q;
  assign req_base      = rdq_cur_base_q;
  assign req_low       = rdq_cur_low_q;
  assign req_high      = rdq_cur_high_q;
  assign req_slot      = rdq_tag;
  assign req_sym       = rdq_run_index_q;
  assign req_yrec      = (VECTOR != 0) & rdq_reload_q;
  assign req_yrec_wide = (VECTOR != 0) & rdq_reload_q & rdq_wide_q;

endmodule
