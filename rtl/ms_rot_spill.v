// ============================================================================
// ms_rot_spill.v : spill buffer and spill queue source
// ============================================================================

module ms_rot_spill (
    clk,
    rst_n,
    regs_slot_desc,
    take_valid,
    take_y,
    take_r,
    take_order,
    room_y,
    room_r,
    room_order,
    launch_valid,
    launch_marker,
    launch_info,
    launch_index,
    launch_sc,
    launch_wide,
    launch_y,
    launch_r,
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

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire take_valid;
  input wire take_y;
  input wire take_r;
  input wire take_order;
  output wire room_y;
  output wire room_r;
  output wire room_order;
  input wire launch_valid;
  input wire launch_marker;
  input wire [MS_TINFO_W-1:0] launch_info;
  input wire [MS_VEC_IDX_W-1:0] launch_index;
  input wire [MS_SC_W-1:0] launch_sc;
  input wire launch_wide;
  input wire [MS_MAX_LEVELS*MS_YP_W-1:0] launch_y;
  input wire [MS_RREC8_W-1:0] launch_r;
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

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  // Room is taken at issue and returned when a record leaves for the queue,
  // so the buffers never overflow. The y' buffer holds the run being built,
  // the run being sent and the vectors between issue and launch. Records
  // are kept at the size of eight layers, 2 beats of y' and 8 beats of R.
  // Only bits 1279:0 of an R record are stored, because the rest is zero.
  localparam Y_DEPTH = 32;
  localparam Y_PTR_W = 5;
  localparam Y_CREDIT_W = 6;
  localparam R_DEPTH = 16;
  localparam R_PTR_W = 4;
  localparam R_CREDIT_W = 5;
  localparam ORDER_DEPTH = 16;
  localparam ORDER_CREDIT_W = 5;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam BEAT_AW = MS_DMA_BEAT_AW;
  localparam YREC_W = MS_MAX_LEVELS * MS_YP_W;
  localparam RREC_W = MS_RR8_USED_W;
  localparam ORDER_W = MS_TAG_W + 2 * BEAT_AW + 4;
  localparam OUT_W = 3 + MS_TAG_W + BEAT_AW + MS_AXI_DW;
  localparam TILE3_W = MS_RB_W + 2;
  localparam TILE27_W = MS_RB_W + 5;
  localparam TILE_BEATS_W = TILE27_W + 4;
  localparam FLAGS_W = 4;
  localparam BEAT_W = 5;
  localparam R_OFFSET_W = MS_SC_W + 3;
  localparam Y_OFFSET_W = MS_VEC_IDX_W + 1;
  localparam ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam BYTE_W = MS_AXI_AW - BEAT_AW;
  localparam DESC_WORD_W = MS_DESC_W / MS_DESC_WORDS;
  localparam CTX_HI_W = MS_AXI_AW - DESC_WORD_W;
  localparam LEVELS_PER_BEAT = MS_AXI_DW / MS_BANK_DW;

  localparam [Y_CREDIT_W-1:0] Y_CREDIT_RESET = Y_DEPTH;
  localparam [R_CREDIT_W-1:0] R_CREDIT_RESET = R_DEPTH;
  localparam [ORDER_CREDIT_W-1:0] ORDER_CREDIT_RESET = ORDER_DEPTH;
  localparam [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_DEPTH;
  localparam [MS_VEC_IDX_W-1:0] LAST_INDEX = MS_TILE_VECTORS - 1;
  localparam [MS_VEC_IDX_W-1:0] FIRST_SYMBOL_END = MS_SUBCARRIERS;
  localparam [MS_SC_W-1:0] LAST_SC = MS_SUBCARRIERS - 1;

  // The y' run of symbol t starts at beat 24 + 12 t of the tile for N up to
  // 4, which is the index of its last vector plus 13, and at beat 96 + 24 t
  // for N above 4, twice that index plus 74
  localparam RUN_OFFSET = MS_CTX_YREC_OFFSET / 32 - (MS_SUBCARRIERS - 1);
  localparam RUN_OFFSET8 = MS_CTX8_YREC_OFFSET / 32 - 2 * (MS_SUBCARRIERS - 1);
  localparam [Y_OFFSET_W-1:0] Y_RUN_OFFSET = RUN_OFFSET[Y_OFFSET_W-1:0];
  localparam [Y_OFFSET_W-1:0] Y_RUN_OFFSET8 = RUN_OFFSET8[Y_OFFSET_W-1:0];

  // Beats of a run: an R record is 2 beats (8 for N above 4) and the y' run
  // of a symbol 12 beats (24)
  localparam R_BEATS = MS_RREC_W / MS_AXI_DW;
  localparam R_BEATS8 = MS_RREC8_W / MS_AXI_DW;
  localparam [BEAT_W-1:0] R_LAST = R_BEATS[BEAT_W-1:0] - 1'b1;
  localparam [BEAT_W-1:0] R_LAST8 = R_BEATS8[BEAT_W-1:0] - 1'b1;
  localparam [BEAT_W-1:0] Y_LAST = MS_SUBCARRIERS - 1;
  localparam [BEAT_W-1:0] Y_LAST8 = 2 * MS_SUBCARRIERS - 1;

  // Stages of one queue entry: its R record, its y' run and its job end
  localparam [1:0] STAGE_R = 2'd0;
  localparam [1:0] STAGE_Y = 2'd1;
  localparam [1:0] STAGE_END = 2'd2;

  // --------------------------------------------------------------------------
  // Room
  // --------------------------------------------------------------------------
  reg [    Y_CREDIT_W-1:0] spill_y_credit_q;
  reg [    R_CREDIT_W-1:0] spill_r_credit_q;
  reg [ORDER_CREDIT_W-1:0] spill_order_credit_q;

  // ms_rot weighs the room against what the issue takes
  assign room_y     = (spill_y_credit_q != {Y_CREDIT_W{1'b0}});
  assign room_r     = (spill_r_credit_q != {R_CREDIT_W{1'b0}});
  assign room_order = (spill_order_credit_q != {ORDER_CREDIT_W{1'b0}});

  // --------------------------------------------------------------------------
  // Launch
  // --------------------------------------------------------------------------
  // A data vector of a SPILL tile leaves its y' record, and on the first
  // symbol its R record. The run of a tile killed part way through is
  // dropped at the tile's marker by moving the write pointer back to the
  // last whole run.
  wire                spill_vec;
  wire                spill_first_symbol;
  wire                spill_run_end;
  wire                spill_job_end;
  wire                spill_entry;
  wire                spill_rollback;
  wire [MS_TAG_W-1:0] spill_launch_tag;
  wire [ MS_RB_W-1:0] spill_launch_tile;

  reg  [ Y_PTR_W-1:0] spill_y_wr_ptr_q;
  reg  [ Y_PTR_W-1:0] spill_y_commit_q;
  reg  [ R_PTR_W-1:0] spill_r_wr_ptr_q;
  wire [ Y_PTR_W-1:0] spill_y_dropped;

  assign spill_vec = launch_valid & ~launch_marker & launch_info[MS_TINFO_SPILL];
  assign spill_first_symbol = launch_index < FIRST_SYMBOL_END;
  assign spill_run_end = launch_sc == LAST_SC;
  assign spill_job_end      = launch_valid & launch_info[MS_TINFO_LAST] &
                              (launch_marker | (launch_index == LAST_INDEX));
  assign spill_entry = (spill_vec & (spill_first_symbol | spill_run_end)) | spill_job_end;
  assign spill_rollback = launch_valid & launch_marker;
  assign spill_y_dropped = spill_rollback ? spill_y_wr_ptr_q - spill_y_commit_q : {Y_PTR_W{1'b0}};
  assign spill_launch_tag = launch_info[MS_TINFO_TAG_LSB+:MS_TAG_W];
  assign spill_launch_tile = launch_info[MS_TINFO_TILE_LSB+:MS_RB_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_y_wr_ptr_q <= {Y_PTR_W{1'b0}};
      spill_y_commit_q <= {Y_PTR_W{1'b0}};
      spill_r_wr_ptr_q <= {R_PTR_W{1'b0}};
    end else begin
      if (spill_vec) begin
        spill_y_wr_ptr_q <= spill_y_wr_ptr_q + 1'b1;
        if (spill_run_end) begin
          spill_y_commit_q <= spill_y_wr_ptr_q + 1'b1;
        end
        if (spill_first_symbol) begin
          spill_r_wr_ptr_q <= spill_r_wr_ptr_q + 1'b1;
        end
      end else if (spill_rollback) begin
        spill_y_wr_ptr_q <= spill_y_commit_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Run addresses
  // --------------------------------------------------------------------------
  // Tile j starts at beat 192 j of the context area for N up to 4 and at
  // beat 432 j for N above 4. 3 j, then 27 j = 3 j + 24 j, the tile term
  // and the base are formed in separate stages, then each run start in a
  // fourth.
  reg                     spill_s1_valid;
  reg  [    MS_TAG_W-1:0] spill_s1_tag;
  reg  [     TILE3_W-1:0] spill_s1_tile3;
  reg  [     BEAT_AW-1:0] spill_s1_ctx;
  reg  [     FLAGS_W-1:0] spill_s1_flags;
  reg  [  R_OFFSET_W-1:0] spill_s1_r_offset;
  reg  [  Y_OFFSET_W-1:0] spill_s1_y_offset;
  reg                     spill_s2_valid;
  reg  [    MS_TAG_W-1:0] spill_s2_tag;
  reg  [TILE_BEATS_W-1:0] spill_s2_tile;
  reg  [     BEAT_AW-1:0] spill_s2_ctx;
  reg  [     FLAGS_W-1:0] spill_s2_flags;
  reg  [  R_OFFSET_W-1:0] spill_s2_r_offset;
  reg  [  Y_OFFSET_W-1:0] spill_s2_y_offset;
  reg                     spill_s3_valid;
  reg  [    MS_TAG_W-1:0] spill_s3_tag;
  reg  [     BEAT_AW-1:0] spill_s3_base;
  reg  [     FLAGS_W-1:0] spill_s3_flags;
  reg  [  R_OFFSET_W-1:0] spill_s3_r_offset;
  reg  [  Y_OFFSET_W-1:0] spill_s3_y_offset;
  wire [   MS_DESC_W-1:0] spill_desc;
  wire [     BEAT_AW-1:0] spill_ctx;
  wire [     BEAT_AW-1:0] spill_r_addr;
  wire [     BEAT_AW-1:0] spill_y_addr;
  wire [    TILE27_W-1:0] spill_s1_tile27;
  wire                    spill_s1_wide;
  // Only CTX_BASE of the descriptor is used
  // slang lint_off unused-but-set-net
  wire                    unused_spill_desc;
  // slang lint_on unused-but-set-net

  assign spill_desc = regs_slot_desc[spill_launch_tag*MS_DESC_W+:MS_DESC_W];
  assign spill_ctx = {
    spill_desc[MS_D_CTX_HI_LSB+:CTX_HI_W], spill_desc[MS_D_CTX_LO_LSB+BYTE_W+:DESC_WORD_W-BYTE_W]
  };
  assign unused_spill_desc = ^spill_desc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_s1_valid <= 1'b0;
      spill_s2_valid <= 1'b0;
      spill_s3_valid <= 1'b0;
    end else begin
      spill_s1_valid <= spill_entry;
      spill_s2_valid <= spill_s1_valid;
      spill_s3_valid <= spill_s2_valid;
    end
  end

  assign spill_s1_wide   = spill_s1_flags[0];
  assign spill_s1_tile27 = {3'b000, spill_s1_tile3} + {spill_s1_tile3, 3'b000};

  always @(posedge clk) begin
    if (spill_entry) begin
      spill_s1_tag <= spill_launch_tag;
      spill_s1_tile3 <= {2'b00, spill_launch_tile} + {1'b0, spill_launch_tile, 1'b0};
      spill_s1_ctx <= spill_ctx;
      spill_s1_flags <= {
        spill_vec & spill_first_symbol, spill_vec & spill_run_end, spill_job_end, launch_wide
      };
      spill_s1_r_offset <= launch_wide ? {launch_sc, 3'b000} : {2'b00, launch_sc, 1'b0};
      spill_s1_y_offset <= launch_wide ? {launch_index, 1'b0} + Y_RUN_OFFSET8 :
                                         {1'b0, launch_index} + Y_RUN_OFFSET;
    end
    if (spill_s1_valid) begin
      spill_s2_tag <= spill_s1_tag;
      spill_s2_tile     <= spill_s1_wide ? {spill_s1_tile27, 4'b0000} :
                                           {1'b0, spill_s1_tile3, 6'b000000};
      spill_s2_ctx <= spill_s1_ctx;
      spill_s2_flags <= spill_s1_flags;
      spill_s2_r_offset <= spill_s1_r_offset;
      spill_s2_y_offset <= spill_s1_y_offset;
    end
    if (spill_s2_valid) begin
      spill_s3_tag      <= spill_s2_tag;
      spill_s3_base     <= spill_s2_ctx + {{(BEAT_AW - TILE_BEATS_W) {1'b0}}, spill_s2_tile};
      spill_s3_flags    <= spill_s2_flags;
      spill_s3_r_offset <= spill_s2_r_offset;
      spill_s3_y_offset <= spill_s2_y_offset;
    end
  end

  assign spill_r_addr = spill_s3_base + {{(BEAT_AW - R_OFFSET_W) {1'b0}}, spill_s3_r_offset};
  assign spill_y_addr = spill_s3_base + {{(BEAT_AW - Y_OFFSET_W) {1'b0}}, spill_s3_y_offset};

  // --------------------------------------------------------------------------
  // Queue entries
  // --------------------------------------------------------------------------
  wire                     spill_order_ready;
  wire                     spill_order_valid;
  wire [      ORDER_W-1:0] spill_order_head;
  wire                     spill_order_pop;
  wire [     MS_TAG_W-1:0] spill_head_tag;
  wire [      BEAT_AW-1:0] spill_head_r_addr;
  wire [      BEAT_AW-1:0] spill_head_y_addr;
  wire                     spill_head_r;
  wire                     spill_head_y;
  wire                     spill_head_end;
  wire                     spill_head_wide;
  // Room is counted by the order credit, so only the handshakes are used
  // slang lint_off unused-but-set-net
  wire [ORDER_COUNT_W-1:0] unused_spill_order_count;
  wire                     unused_spill_order_ready;
  // slang lint_on unused-but-set-net

  ms_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(ORDER_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(spill_s3_valid),
      .push_ready(spill_order_ready),
      .push_data ({spill_s3_tag, spill_r_addr, spill_y_addr, spill_s3_flags}),
      .pop_valid (spill_order_valid),
      .pop_ready (spill_order_pop),
      .pop_data  (spill_order_head),
      .count     (unused_spill_order_count)
  );

  assign unused_spill_order_ready = spill_order_ready;
  assign {spill_head_tag, spill_head_r_addr, spill_head_y_addr, spill_head_r, spill_head_y,
          spill_head_end, spill_head_wide} = spill_order_head;

  // --------------------------------------------------------------------------
  // Beat sequencer
  // --------------------------------------------------------------------------
  reg                    spill_started_q;
  reg  [            1:0] spill_stage_q;
  reg  [     BEAT_W-1:0] spill_count_q;
  wire [            1:0] spill_first_stage;
  wire [            1:0] spill_stage;
  wire [     BEAT_W-1:0] spill_count;
  wire [            1:0] spill_next_stage;
  wire                   spill_stage_r;
  wire                   spill_stage_y;
  wire                   spill_stage_end;
  wire                   spill_r_last;
  wire                   spill_y_last;
  wire                   spill_stage_done;
  wire                   spill_step_done;
  wire                   spill_go;
  wire [OUT_COUNT_W-1:0] spill_out_count;
  reg                    spill_d_valid;

  assign spill_first_stage = spill_head_r ? STAGE_R : spill_head_y ? STAGE_Y : STAGE_END;
  assign spill_stage = spill_started_q ? spill_stage_q : spill_first_stage;
  assign spill_count = spill_started_q ? spill_count_q : {BEAT_W{1'b0}};
  assign spill_stage_r = spill_stage == STAGE_R;
  assign spill_stage_y = spill_stage == STAGE_Y;
  assign spill_stage_end = spill_stage == STAGE_END;
  assign spill_r_last = spill_count == (spill_head_wide ? R_LAST8 : R_LAST);
  assign spill_y_last = spill_count == (spill_head_wide ? Y_LAST8 : Y_LAST);
  assign spill_stage_done = spill_stage_end | (spill_stage_r & spill_r_last) |
                            (spill_stage_y & spill_y_last);
  assign spill_step_done  = spill_stage_end |
                            (spill_stage_r & spill_r_last & ~spill_head_y & ~spill_head_end) |
                            (spill_stage_y & spill_y_last & ~spill_head_end);
  assign spill_next_stage = (spill_stage_r && spill_head_y) ? STAGE_Y : STAGE_END;

  // A beat is read only while the output FIFO holds room for it and for the
  // beat already on its way from the buffers.
  assign spill_go = spill_order_valid &
                    ({1'b0, spill_out_count} + {{OUT_COUNT_W{1'b0}}, spill_d_valid} <
                     {1'b0, OUT_LIMIT});
  assign spill_order_pop = spill_go & spill_step_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_started_q <= 1'b0;
      spill_stage_q   <= STAGE_R;
      spill_count_q   <= {BEAT_W{1'b0}};
    end else if (spill_go) begin
      spill_started_q <= ~spill_step_done;
      spill_stage_q   <= spill_stage_done ? spill_next_stage : spill_stage;
      spill_count_q   <= spill_stage_done ? {BEAT_W{1'b0}} : spill_count + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Record buffers
  // --------------------------------------------------------------------------
  // A y' record of eight layers is read twice, once per beat. The R buffer
  // holds one beat per row, eight rows per record, so that it maps to few
  // macros. A record is written from a staging register one beat a cycle
  // after its launch: 2 beats for N up to 4, and 5 for N above 4, since the
  // beats past bit 1279 are zero and are not stored. The next R record is
  // launched 4 cycles later at the earliest, and 8 cycles after a record of
  // eight layers, so the staging register is free again in time.
  localparam STORED_BEATS8 = (RREC_W + MS_AXI_DW - 1) / MS_AXI_DW;
  localparam [2:0] R_STORED = R_BEATS[2:0];
  localparam [2:0] R_STORED8 = STORED_BEATS8[2:0];

  reg  [  Y_PTR_W-1:0] spill_y_rd_ptr_q;
  reg  [  R_PTR_W-1:0] spill_r_rd_ptr_q;
  reg  [   RREC_W-1:0] spill_r_stage_q;
  reg  [          2:0] spill_r_left_q;
  reg  [          2:0] spill_r_beat_q;
  reg  [  R_PTR_W-1:0] spill_r_slot_q;
  wire                 spill_y_read;
  wire                 spill_y_free;
  wire                 spill_r_read;
  wire                 spill_r_free;
  wire                 spill_r_load;
  wire                 spill_r_write;
  wire [   YREC_W-1:0] spill_y_data;
  wire [MS_AXI_DW-1:0] spill_r_data;

  assign spill_y_read  = spill_go & spill_stage_y;
  assign spill_y_free  = spill_y_read & (~spill_head_wide | spill_count[0]);
  assign spill_r_read  = spill_go & spill_stage_r;
  assign spill_r_free  = spill_r_read & spill_r_last;

  assign spill_r_load  = spill_vec & spill_first_symbol;
  assign spill_r_write = (spill_r_left_q != 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_r_left_q <= 3'd0;
      spill_r_beat_q <= 3'd0;
    end else if (spill_r_load) begin
      spill_r_left_q <= launch_wide ? R_STORED8 : R_STORED;
      spill_r_beat_q <= 3'd0;
    end else if (spill_r_write) begin
      spill_r_left_q <= spill_r_left_q - 1'b1;
      spill_r_beat_q <= spill_r_beat_q + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (spill_r_load) begin
      spill_r_stage_q <= launch_r[RREC_W-1:0];
      spill_r_slot_q  <= spill_r_wr_ptr_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_y_rd_ptr_q <= {Y_PTR_W{1'b0}};
      spill_r_rd_ptr_q <= {R_PTR_W{1'b0}};
    end else begin
      if (spill_y_free) begin
        spill_y_rd_ptr_q <= spill_y_rd_ptr_q + 1'b1;
      end
      if (spill_r_free) begin
        spill_r_rd_ptr_q <= spill_r_rd_ptr_q + 1'b1;
      end
    end
  end

  ms_ram_1r1w #(
      .DEPTH(Y_DEPTH),
      .WIDTH(YREC_W)
  ) u_y_buffer (
      .clk  (clk),
      .re   (spill_y_read),
      .raddr(spill_y_rd_ptr_q),
      .rdata(spill_y_data),
      .we   (spill_vec),
      .waddr(spill_y_wr_ptr_q),
      .wdata(launch_y)
  );

  ms_ram_1r1w #(
      .DEPTH(R_DEPTH * 8),
      .WIDTH(MS_AXI_DW)
  ) u_r_buffer (
      .clk  (clk),
      .re   (spill_r_read),
      .raddr({spill_r_rd_ptr_q, spill_count[2:0]}),
      .rdata(spill_r_data),
      .we   (spill_r_write),
      .waddr({spill_r_slot_q, spill_r_beat_q}),
      .wdata(spill_r_stage_q[spill_r_beat_q*MS_AXI_DW+:MS_AXI_DW])
  );

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  wire take_y_used = take_valid & take_y;
  wire take_r_used = take_valid & take_r;
  wire take_order_used = take_valid & take_order;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_y_credit_q     <= Y_CREDIT_RESET;
      spill_r_credit_q     <= R_CREDIT_RESET;
      spill_order_credit_q <= ORDER_CREDIT_RESET;
    end else begin
      spill_y_credit_q <= spill_y_credit_q - {{(Y_CREDIT_W - 1) {1'b0}}, take_y_used}
                                           + {{(Y_CREDIT_W - 1) {1'b0}}, spill_y_free}
                                           + {1'b0, spill_y_dropped};
      spill_r_credit_q <= spill_r_credit_q - {{(R_CREDIT_W - 1) {1'b0}}, take_r_used}
                                           + {{(R_CREDIT_W - 1) {1'b0}}, spill_r_free};
      spill_order_credit_q <= spill_order_credit_q
                              - {{(ORDER_CREDIT_W - 1) {1'b0}}, take_order_used}
                              + {{(ORDER_CREDIT_W - 1) {1'b0}}, spill_order_pop};
    end
  end

  // --------------------------------------------------------------------------
  // Beat assembly
  // --------------------------------------------------------------------------
  reg                  spill_d_r;
  reg                  spill_d_end;
  reg                  spill_d_first;
  reg                  spill_d_last;
  reg  [ MS_TAG_W-1:0] spill_d_tag;
  reg  [  BEAT_AW-1:0] spill_d_start;
  reg  [   BEAT_W-1:0] spill_d_beat;
  reg                  spill_d_upper;
  wire [  BEAT_AW-1:0] spill_d_addr;
  wire [MS_AXI_DW-1:0] spill_d_y_beat;
  wire [MS_AXI_DW-1:0] spill_d_r_beat;
  wire [MS_AXI_DW-1:0] spill_d_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spill_d_valid <= 1'b0;
    end else begin
      spill_d_valid <= spill_go;
    end
  end

  always @(posedge clk) begin
    if (spill_go) begin
      spill_d_r <= spill_stage_r;
      spill_d_end <= spill_stage_end;
      spill_d_first <= ~spill_stage_end & (spill_count == {BEAT_W{1'b0}});
      spill_d_last <= (spill_stage_r & spill_r_last) | (spill_stage_y & spill_y_last);
      spill_d_tag <= spill_head_tag;
      spill_d_start <= spill_stage_end ? {BEAT_AW{1'b0}} :
                       spill_stage_r ? spill_head_r_addr : spill_head_y_addr;
      spill_d_beat <= spill_stage_end ? {BEAT_W{1'b0}} : spill_count;
      spill_d_upper <= spill_head_wide & spill_count[0];
    end
  end

  // The beat's place in its run is added a stage after the run is chosen
  assign spill_d_addr = spill_d_start + {{(BEAT_AW - BEAT_W) {1'b0}}, spill_d_beat};

  // Level l of a y' record goes to word l mod 8 of beat l div 8,
  // sign-extended
  genvar level;
  generate
    for (level = 0; level < LEVELS_PER_BEAT; level = level + 1) begin : g_level
      wire [MS_YP_W-1:0] value;

      assign value = spill_d_upper ? spill_y_data[(LEVELS_PER_BEAT+level)*MS_YP_W+:MS_YP_W] :
                                     spill_y_data[level*MS_YP_W+:MS_YP_W];
      assign spill_d_y_beat[level*MS_BANK_DW+:MS_BANK_DW] = {
        {(MS_BANK_DW - MS_YP_W) {value[MS_YP_W-1]}}, value
      };
    end
  endgenerate

  // The beats past bit 1279 of an 8-layer record are zero. Their rows were
  // never written.
  // slang lint_off unused-but-set-net
  wire unused_spill_r_upper;
  // slang lint_on unused-but-set-net

  assign spill_d_r_beat = (spill_d_beat[2:0] < R_STORED8) ? spill_r_data : {MS_AXI_DW{1'b0}};
  assign unused_spill_r_upper = ^launch_r[MS_RREC8_W-1:RREC_W];
  assign spill_d_data = spill_d_end ? {MS_AXI_DW{1'b0}} :
                        spill_d_r ? spill_d_r_beat : spill_d_y_beat;

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  wire [OUT_W-1:0] spill_out_head;
  wire [BEAT_AW-1:0] spill_out_addr;
  // The sequencer counts the room, so a push is never refused
  // slang lint_off unused-but-set-net
  wire unused_spill_out_ready;
  // slang lint_on unused-but-set-net

  wire spill_out_valid;
  wire spill_out_ready;
  wire [OUT_W-1:0] spill_fifo_head;

  ms_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(spill_d_valid),
      .push_ready(unused_spill_out_ready),
      .push_data({
        spill_d_end, spill_d_first, spill_d_last, spill_d_tag, spill_d_addr, spill_d_data
      }),
      .pop_valid(spill_out_valid),
      .pop_ready(spill_out_ready),
      .pop_data(spill_fifo_head),
      .count(spill_out_count)
  );

  // The queue entry leaves from flops, because the write engine splits the
  // burst at its address in the cycle it takes the entry.
  ms_skid #(
      .WIDTH(OUT_W)
  ) u_out_reg (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spill_out_valid),
      .in_ready (spill_out_ready),
      .in_data  (spill_fifo_head),
      .out_valid(rot_spill_valid),
      .out_ready(dma_spill_ready),
      .out_data (spill_out_head)
  );

  assign {rot_spill_end, rot_spill_first, rot_spill_last, rot_spill_tag, spill_out_addr,
          rot_spill_data} = spill_out_head;
  assign rot_spill_addr = {spill_out_addr, {BYTE_W{1'b0}}};
  assign rot_spill_strb = {MS_AXI_SW{~rot_spill_end}};
  assign rot_spill_stats = {MS_DMA_STATS_W{1'b0}};

endmodule
