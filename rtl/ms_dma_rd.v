// ============================================================================
// ms_dma_rd.v : read engine, tile gathers and descriptor fetches
// ============================================================================

module ms_dma_rd (
    clk,
    rst_n,
    jobq_tile_valid,
    dma_tile_ready,
    jobq_tile_info,
    jobq_fetch_valid,
    dma_fetch_ready,
    jobq_fetch_addr,
    jobq_fetch_entry,
    regs_slot_desc,
    regs_slot_kill,
    tile_chn_fill_ready,
    dma_chn_fill_done,
    dma_chn_fill_info,
    tile_vec_fill_ready,
    dma_vec_fill_done,
    dma_vec_fill_info,
    dma_vec_run_done,
    dma_vec_run_half,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    dma_vec_wr_en,
    dma_vec_wr_half,
    dma_vec_wr_row,
    dma_vec_wr_data,
    dma_vec_wr_sym,
    dma_chn_wr_en,
    dma_chn_wr_half,
    dma_chn_wr_row,
    dma_chn_wr_data,
    dma_desc_valid,
    dma_desc_entry,
    dma_desc_beat,
    dma_desc_data,
    dma_desc_resp,
    dma_rd_busy,
    rd_err_valid,
    rd_err_tag,
    rd_err_addr,
    rd_err_resp
);

  `include "ms_defs.vh"

  parameter ITERATIVE = 0;

  localparam TAG_W = MS_AXI_IDW;
  localparam SOURCES = 3;
  localparam SRC_DESC = 0;
  localparam SRC_CHN = 1;
  localparam SRC_VEC = 2;
  localparam PEND_W = 4;
  localparam FETCH_W = MS_DMA_BEAT_AW + MS_TAG_W;
  localparam AR_W = TAG_W + MS_DMA_BEAT_AW + MS_DMA_BURST_W;

  localparam [MS_DMA_RUN_BEATS_W-1:0] FETCH_BEATS = 2;
  localparam [MS_DMA_OFS_W-1:0] FETCH_HIGH = MS_DESC_WORDS;
  localparam [PEND_W-1:0] PEND_TWO = 2;
  localparam [MS_DMA_BURST_W-1:0] BURST_ONE = 1;
  localparam PACE_W = MS_DMA_LEN_W + 1;
  localparam [PACE_W-1:0] PACE_LIMIT = MS_BURST_BEATS;
  localparam [PACE_W-1:0] PACE_ONE = 1;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire jobq_tile_valid;
  output wire dma_tile_ready;
  input wire [MS_TINFO_W-1:0] jobq_tile_info;
  input wire jobq_fetch_valid;
  output wire dma_fetch_ready;
  // Descriptors are 64-byte aligned, so the low address bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MS_AXI_AW-1:0] jobq_fetch_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MS_TAG_W-1:0] jobq_fetch_entry;
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire [MS_SLOTS-1:0] regs_slot_kill;
  input wire tile_chn_fill_ready;
  output wire dma_chn_fill_done;
  output wire [MS_TINFO_W-1:0] dma_chn_fill_info;
  input wire tile_vec_fill_ready;
  output wire dma_vec_fill_done;
  output wire [MS_TINFO_W-1:0] dma_vec_fill_info;
  output wire [MS_SYMBOLS-1:0] dma_vec_run_done;
  output wire dma_vec_run_half;
  output wire [TAG_W-1:0] axi_arid;
  output wire [MS_AXI_AW-1:0] axi_araddr;
  output wire [MS_DMA_AXLEN_W-1:0] axi_arlen;
  output wire axi_arvalid;
  input wire axi_arready;
  input wire [TAG_W-1:0] axi_rid;
  input wire [MS_AXI_DW-1:0] axi_rdata;
  input wire [MS_DMA_RESP_W-1:0] axi_rresp;
  input wire axi_rlast;
  input wire axi_rvalid;
  output wire axi_rready;
  output wire [MS_BANKS-1:0] dma_vec_wr_en;
  output wire dma_vec_wr_half;
  output wire [MS_BANKS*MS_VEC_ROW_W-1:0] dma_vec_wr_row;
  output wire [MS_AXI_DW-1:0] dma_vec_wr_data;
  output wire [MS_SYM_W-1:0] dma_vec_wr_sym;
  output wire [MS_BANKS-1:0] dma_chn_wr_en;
  output wire dma_chn_wr_half;
  output wire [MS_BANKS*MS_CHN_ROW_W-1:0] dma_chn_wr_row;
  output wire [MS_AXI_DW-1:0] dma_chn_wr_data;
  output wire dma_desc_valid;
  output wire [MS_TAG_W-1:0] dma_desc_entry;
  output wire dma_desc_beat;
  output wire [MS_AXI_DW-1:0] dma_desc_data;
  output wire [MS_DMA_RESP_W-1:0] dma_desc_resp;
  output wire [MS_SLOTS-1:0] dma_rd_busy;
  output wire rd_err_valid;
  output wire [MS_TAG_W-1:0] rd_err_tag;
  output wire [MS_AXI_AW-1:0] rd_err_addr;
  output wire [MS_DMA_RESP_W-1:0] rd_err_resp;

  // --------------------------------------------------------------------------
  // Nets
  // --------------------------------------------------------------------------
  wire                          rd_tile_fire;
  wire                          rd_chn_cmd_valid;
  wire                          rd_vec_cmd_valid;
  wire                          rd_chn_cmd_pop;
  wire                          rd_vec_cmd_pop;
  wire [        MS_TINFO_W-1:0] rd_chn_cmd_info;
  wire [        MS_TINFO_W-1:0] rd_vec_cmd_info;

  wire                          rd_fetch_valid;
  wire [           FETCH_W-1:0] rd_fetch_data;

  wire [           SOURCES-1:0] rd_req;
  wire [           SOURCES-1:0] rd_grant;
  wire [           SOURCES-1:0] rd_pick;
  wire                          rd_can_issue;
  wire                          rd_issue;

  wire [    MS_DMA_BEAT_AW-1:0] rd_chn_addr;
  wire [MS_DMA_RUN_BEATS_W-1:0] rd_chn_remaining;
  wire                          rd_chn_half;
  wire [      MS_DMA_OFS_W-1:0] rd_chn_base;
  wire [      MS_DMA_OFS_W-1:0] rd_chn_low;
  wire [      MS_DMA_OFS_W-1:0] rd_chn_high;
  wire [          MS_TAG_W-1:0] rd_chn_slot;
  wire [    MS_DMA_BEAT_AW-1:0] rd_vec_addr;
  wire [MS_DMA_RUN_BEATS_W-1:0] rd_vec_remaining;
  wire                          rd_vec_half;
  wire [      MS_DMA_OFS_W-1:0] rd_vec_base;
  wire [      MS_DMA_OFS_W-1:0] rd_vec_low;
  wire [      MS_DMA_OFS_W-1:0] rd_vec_high;
  wire [          MS_TAG_W-1:0] rd_vec_slot;
  wire [          MS_SYM_W-1:0] rd_vec_sym;
  wire                          rd_vec_yrec;
  wire                          rd_vec_yrec_wide;
  wire                          rd_vec_end;
  wire [          MS_TAG_W-1:0] rd_vec_end_tag;
  wire                          rd_chn_req;
  wire                          rd_vec_req;
  reg  [            PACE_W-1:0] rd_vec_ahead_q;
  // The channel queue hands its store over whole, and its tag entries carry
  // no run
  // slang lint_off unused-but-set-net
  wire                          unused_rd_chn;
  // slang lint_on unused-but-set-net
  wire [          MS_SYM_W-1:0] rd_chn_sym;
  wire                          rd_chn_yrec;
  wire                          rd_chn_yrec_wide;
  wire                          rd_chn_end;
  wire [          MS_TAG_W-1:0] rd_chn_end_tag;
  wire [        MS_SYMBOLS-1:0] rd_chn_run_done;
  wire                          rd_chn_run_half;

  reg  [    MS_DMA_BEAT_AW-1:0] rd_sel_addr;
  reg  [MS_DMA_RUN_BEATS_W-1:0] rd_sel_remaining;
  reg  [     MS_DMA_DEST_W-1:0] rd_sel_dest;
  reg                           rd_sel_half;
  reg  [      MS_DMA_OFS_W-1:0] rd_sel_base;
  reg  [      MS_DMA_OFS_W-1:0] rd_sel_low;
  reg  [      MS_DMA_OFS_W-1:0] rd_sel_high;
  reg  [          MS_TAG_W-1:0] rd_sel_id;
  reg  [          MS_SYM_W-1:0] rd_sel_sym;
  reg                           rd_sel_yrec;
  reg                           rd_sel_yrec_wide;
  wire [      MS_DMA_LEN_W-1:0] rd_len;
  wire [    MS_DMA_BURST_W-1:0] rd_arlen;
  wire [       MS_DMA_TT_W-1:0] rd_entry;

  wire                          rd_tag_ready;
  wire [             TAG_W-1:0] rd_tag;
  wire                          rd_lookup_en;
  wire [             TAG_W-1:0] rd_lookup_tag;
  wire [       MS_DMA_TT_W-1:0] rd_lookup_entry;
  wire                          rd_free;
  wire [             TAG_W-1:0] rd_free_tag;
  wire                          rd_chn_done;
  wire                          rd_vec_done;
  wire                          rd_burst_half;
  wire [          MS_SYM_W-1:0] rd_burst_sym;
  wire                          rd_burst_error;

  wire                          rd_ar_ready;
  wire [              AR_W-1:0] rd_ar_data;
  wire [              AR_W-1:0] rd_ar_out;

  // --------------------------------------------------------------------------
  // Tile commands
  // --------------------------------------------------------------------------
  // The channel queue may run up to four tiles ahead of the vector queue
  assign rd_tile_fire = jobq_tile_valid & dma_tile_ready;

  ms_dma_cmdq u_cmd (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(jobq_tile_valid),
      .push_ready(dma_tile_ready),
      .push_info (jobq_tile_info),
      .chn_valid (rd_chn_cmd_valid),
      .chn_pop   (rd_chn_cmd_pop),
      .chn_info  (rd_chn_cmd_info),
      .vec_valid (rd_vec_cmd_valid),
      .vec_pop   (rd_vec_cmd_pop),
      .vec_info  (rd_vec_cmd_info)
  );

  // --------------------------------------------------------------------------
  // Reads busy per slot
  // --------------------------------------------------------------------------
  // A tile counts twice from its command until each store's handover, which
  // for the vector store is the handover of its last run.
  genvar slot;
  generate
    for (slot = 0; slot < MS_SLOTS; slot = slot + 1) begin : g_busy
      localparam [MS_TAG_W-1:0] SLOT_ID = slot;
      wire add = rd_tile_fire & (jobq_tile_info[MS_TINFO_TAG_LSB+:MS_TAG_W] == SLOT_ID);
      wire chn_sub = dma_chn_fill_done & (dma_chn_fill_info[MS_TINFO_TAG_LSB+:MS_TAG_W] == SLOT_ID);
      wire vec_sub = rd_vec_end & (rd_vec_end_tag == SLOT_ID);
      wire [PEND_W-1:0] sub = {{(PEND_W - 1) {1'b0}}, chn_sub} + {{(PEND_W - 1) {1'b0}}, vec_sub};
      reg [PEND_W-1:0] pending_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= {PEND_W{1'b0}};
        end else begin
          pending_q <= pending_q + (add ? PEND_TWO : {PEND_W{1'b0}}) - sub;
        end
      end

      assign dma_rd_busy[slot] = (pending_q != {PEND_W{1'b0}});
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Descriptor fetches
  // --------------------------------------------------------------------------
  ms_skid #(
      .WIDTH(FETCH_W)
  ) u_fetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (jobq_fetch_valid),
      .in_ready (dma_fetch_ready),
      .in_data  ({jobq_fetch_entry, jobq_fetch_addr[MS_AXI_AW-1:MS_DMA_BYTE_W]}),
      .out_valid(rd_fetch_valid),
      .out_ready(rd_grant[SRC_DESC]),
      .out_data (rd_fetch_data)
  );

  // --------------------------------------------------------------------------
  // Store queues
  // --------------------------------------------------------------------------
  ms_dma_rdq #(
      .VECTOR   (0),
      .ITERATIVE(ITERATIVE)
  ) u_chn (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (rd_chn_cmd_valid),
      .cmd_pop       (rd_chn_cmd_pop),
      .cmd_info      (rd_chn_cmd_info),
      .regs_slot_desc(regs_slot_desc),
      .regs_slot_kill(regs_slot_kill),
      .fill_ready    (tile_chn_fill_ready),
      .fill_done     (dma_chn_fill_done),
      .fill_info     (dma_chn_fill_info),
      .fill_end      (rd_chn_end),
      .fill_end_tag  (rd_chn_end_tag),
      .run_done      (rd_chn_run_done),
      .run_half      (rd_chn_run_half),
      .req_valid     (rd_chn_req),
      .req_addr      (rd_chn_addr),
      .req_remaining (rd_chn_remaining),
      .req_half      (rd_chn_half),
      .req_base      (rd_chn_base),
      .req_low       (rd_chn_low),
      .req_high      (rd_chn_high),
      .req_slot      (rd_chn_slot),
      .req_sym       (rd_chn_sym),
      .req_yrec      (rd_chn_yrec),
      .req_yrec_wide (rd_chn_yrec_wide),
      .grant         (rd_grant[SRC_CHN]),
      .grant_len     (rd_len),
      .burst_done    (rd_chn_done),
      .burst_half    (1'b0),
      .burst_sym     ({MS_SYM_W{1'b0}}),
      .burst_error   (rd_burst_error)
  );

  ms_dma_rdq #(
      .VECTOR   (1),
      .ITERATIVE(ITERATIVE)
  ) u_vec (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (rd_vec_cmd_valid),
      .cmd_pop       (rd_vec_cmd_pop),
      .cmd_info      (rd_vec_cmd_info),
      .regs_slot_desc(regs_slot_desc),
      .regs_slot_kill(regs_slot_kill),
      .fill_ready    (tile_vec_fill_ready),
      .fill_done     (dma_vec_fill_done),
      .fill_info     (dma_vec_fill_info),
      .fill_end      (rd_vec_end),
      .fill_end_tag  (rd_vec_end_tag),
      .run_done      (dma_vec_run_done),
      .run_half      (dma_vec_run_half),
      .req_valid     (rd_vec_req),
      .req_addr      (rd_vec_addr),
      .req_remaining (rd_vec_remaining),
      .req_half      (rd_vec_half),
      .req_base      (rd_vec_base),
      .req_low       (rd_vec_low),
      .req_high      (rd_vec_high),
      .req_slot      (rd_vec_slot),
      .req_sym       (rd_vec_sym),
      .req_yrec      (rd_vec_yrec),
      .req_yrec_wide (rd_vec_yrec_wide),
      .grant         (rd_grant[SRC_VEC]),
      .grant_len     (rd_len),
      .burst_done    (rd_vec_done),
      .burst_half    (rd_burst_half),
      .burst_sym     (rd_burst_sym),
      .burst_error   (rd_burst_error)
  );

  assign unused_rd_chn = ^{
    rd_chn_sym, rd_chn_yrec, rd_chn_yrec_wide, rd_chn_end, rd_chn_end_tag, rd_chn_run_done,
    rd_chn_run_half
  };

  // --------------------------------------------------------------------------
  // Burst arbitration
  // --------------------------------------------------------------------------
  // Round robin over fetches and store bursts, in which the vector queue goes
  // ahead of the channel queue. The channel queue works a tile or more ahead,
  // and the early runs of a vector half are needed first. A burst needs a
  // free tag and room in the address register.
  //
  // Vector bursts are issued no faster than the read channel returns beats.
  // rd_vec_ahead_q counts the beats granted to the vector queue less one a
  // cycle, and the queue asks only while it is less than a full burst ahead.
  // The reads of a tile then fall due in run order, so a memory that serves
  // its due reads in any order still returns the early runs first.
  assign rd_req[SRC_DESC] = rd_fetch_valid;
  assign rd_req[SRC_VEC] = rd_vec_req & (rd_vec_ahead_q < PACE_LIMIT);
  assign rd_req[SRC_CHN] = rd_chn_req & ~rd_req[SRC_VEC];
  assign rd_can_issue = rd_tag_ready & rd_ar_ready;

  ms_dma_arb u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .arb_req (rd_req),
      .arb_pick(rd_pick),
      .arb_take(rd_can_issue)
  );

  assign rd_grant = rd_can_issue ? rd_pick : {SOURCES{1'b0}};
  assign rd_issue = |rd_grant;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_vec_ahead_q <= {PACE_W{1'b0}};
    end else begin
      rd_vec_ahead_q <= rd_vec_ahead_q -
                        ((rd_vec_ahead_q != {PACE_W{1'b0}}) ? PACE_ONE : {PACE_W{1'b0}}) +
                        (rd_grant[SRC_VEC] ? {1'b0, rd_len} : {PACE_W{1'b0}});
    end
  end

  always @(*) begin
    rd_sel_addr      = rd_fetch_data[MS_DMA_BEAT_AW-1:0];
    rd_sel_remaining = FETCH_BEATS;
    rd_sel_dest      = MS_DMA_DEST_DESC;
    rd_sel_half      = 1'b0;
    rd_sel_base      = {MS_DMA_OFS_W{1'b0}};
    rd_sel_low       = {MS_DMA_OFS_W{1'b0}};
    rd_sel_high      = FETCH_HIGH;
    rd_sel_id        = rd_fetch_data[MS_DMA_BEAT_AW+:MS_TAG_W];
    rd_sel_sym       = {MS_SYM_W{1'b0}};
    rd_sel_yrec      = 1'b0;
    rd_sel_yrec_wide = 1'b0;
    if (rd_pick[SRC_CHN]) begin
      rd_sel_addr      = rd_chn_addr;
      rd_sel_remaining = rd_chn_remaining;
      rd_sel_dest      = MS_DMA_DEST_CHN;
      rd_sel_half      = rd_chn_half;
      rd_sel_base      = rd_chn_base;
      rd_sel_low       = rd_chn_low;
      rd_sel_high      = rd_chn_high;
      rd_sel_id        = rd_chn_slot;
    end
    if (rd_pick[SRC_VEC]) begin
      rd_sel_addr      = rd_vec_addr;
      rd_sel_remaining = rd_vec_remaining;
      rd_sel_dest      = MS_DMA_DEST_VEC;
      rd_sel_half      = rd_vec_half;
      rd_sel_base      = rd_vec_base;
      rd_sel_low       = rd_vec_low;
      rd_sel_high      = rd_vec_high;
      rd_sel_id        = rd_vec_slot;
      rd_sel_sym       = rd_vec_sym;
      rd_sel_yrec      = rd_vec_yrec;
      rd_sel_yrec_wide = rd_vec_yrec_wide;
    end
  end

  ms_dma_split u_split (
      .split_page_beat(rd_sel_addr[MS_DMA_PAGE_BEAT_W-1:0]),
      .split_remaining(rd_sel_remaining),
      .split_len      (rd_len)
  );

  assign rd_arlen = rd_len[MS_DMA_BURST_W-1:0] - BURST_ONE;
  assign rd_entry = {
    rd_sel_yrec_wide,
    rd_sel_yrec,
    rd_sel_sym,
    rd_sel_dest,
    rd_sel_half,
    rd_sel_id,
    rd_sel_base,
    rd_sel_high,
    rd_sel_low,
    rd_sel_addr
  };

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------
  ms_dma_tags u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_ready (rd_tag_ready),
      .alloc_tag   (rd_tag),
      .alloc       (rd_issue),
      .alloc_entry (rd_entry),
      .lookup_en   (rd_lookup_en),
      .lookup_tag  (rd_lookup_tag),
      .lookup_entry(rd_lookup_entry),
      .free        (rd_free),
      .free_tag    (rd_free_tag)
  );

  // --------------------------------------------------------------------------
  // Read address channel
  // --------------------------------------------------------------------------
  assign rd_ar_data = {rd_tag, rd_sel_addr, rd_arlen};

  ms_skid #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_issue),
      .in_ready (rd_ar_ready),
      .in_data  (rd_ar_data),
      .out_valid(axi_arvalid),
      .out_ready(axi_arready),
      .out_data (rd_ar_out)
  );

  assign axi_arid   = rd_ar_out[MS_DMA_BURST_W+MS_DMA_BEAT_AW+:TAG_W];
  assign axi_araddr = {rd_ar_out[MS_DMA_BURST_W+:MS_DMA_BEAT_AW], {MS_DMA_BYTE_W{1'b0}}};
  assign axi_arlen  = {{(MS_DMA_AXLEN_W - MS_DMA_BURST_W) {1'b0}}, rd_ar_out[MS_DMA_BURST_W-1:0]};

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  ms_dma_rret u_ret (
      .clk            (clk),
      .rst_n          (rst_n),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .lookup_en      (rd_lookup_en),
      .lookup_tag     (rd_lookup_tag),
      .lookup_entry   (rd_lookup_entry),
      .free           (rd_free),
      .free_tag       (rd_free_tag),
      .chn_done       (rd_chn_done),
      .vec_done       (rd_vec_done),
      .burst_half     (rd_burst_half),
      .burst_sym      (rd_burst_sym),
      .burst_error    (rd_burst_error),
      .dma_vec_wr_en  (dma_vec_wr_en),
      .dma_vec_wr_half(dma_vec_wr_half),
      .dma_vec_wr_row (dma_vec_wr_row),
      .dma_vec_wr_data(dma_vec_wr_data),
      .dma_vec_wr_sym (dma_vec_wr_sym),
      .dma_chn_wr_en  (dma_chn_wr_en),
      .dma_chn_wr_half(dma_chn_wr_half),
      .dma_chn_wr_row (dma_chn_wr_row),
      .dma_chn_wr_data(dma_chn_wr_data),
      .dma_desc_valid (dma_desc_valid),
      .dma_desc_entry (dma_desc_entry),
      .dma_desc_beat  (dma_desc_beat),
      .dma_desc_data  (dma_desc_data),
      .dma_desc_resp  (dma_desc_resp),
      .rd_err_valid   (rd_err_valid),
      .rd_err_tag     (rd_err_tag),
      .rd_err_addr    (rd_err_addr),
      .rd_err_resp    (rd_err_resp)
  );

endmodule
