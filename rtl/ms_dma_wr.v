// ============================================================================
// ms_dma_wr.v : write engine for LLR, spill and completion bursts
// ============================================================================

module ms_dma_wr (
    clk,
    rst_n,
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
    jobq_cmpl_valid,
    dma_cmpl_ready,
    jobq_cmpl_addr,
    jobq_cmpl_data,
    dma_cmpl_done,
    dma_cmpl_resp,
    dma_end_valid,
    dma_end_tag,
    dma_end_stats,
    dma_wr_busy,
    regs_slot_kill,
    axi_awaddr,
    axi_awlen,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    err_hold,
    wr_err_valid,
    wr_err_tag,
    wr_err_addr,
    wr_err_resp
);

  `include "ms_defs.vh"

  parameter ITERATIVE = 0;

  localparam SOURCES = 3;
  localparam SRC_LLR = 0;
  localparam SRC_SPILL = 1;
  localparam SRC_CMPL = 2;
  localparam ENTRY_W = MS_AXI_SW + MS_AXI_DW;
  localparam ORDER_DEPTH = 16;
  localparam ORDER_W = MS_DMA_SRC_W + MS_DMA_BURST_W + 1;
  localparam ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam RESP_DEPTH = MS_WRITE_OUTSTANDING;
  localparam RESP_W = MS_DMA_SRC_W + MS_TAG_W + MS_DMA_BEAT_AW;
  localparam RESP_COUNT_W = $clog2(RESP_DEPTH + 1);
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam OUT_W = 1 + ENTRY_W;
  localparam AW_W = MS_DMA_BEAT_AW + MS_DMA_BURST_W;
  localparam COUNT_W = $clog2(MS_WRITE_OUTSTANDING + 1);
  localparam [COUNT_W-1:0] OUTSTANDING_MAX = MS_WRITE_OUTSTANDING;
  localparam [COUNT_W-1:0] COUNT_ONE = 1;
  localparam [OUT_COUNT_W-1:0] OUT_LIMIT = OUT_DEPTH - 1;
  localparam [MS_DMA_BURST_W-1:0] BEAT_ONE = 1;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire pack_wr_valid;
  output wire dma_wr_ready;
  input wire pack_wr_end;
  input wire pack_wr_first;
  input wire pack_wr_last;
  input wire [MS_TAG_W-1:0] pack_wr_tag;
  input wire [MS_AXI_AW-1:0] pack_wr_addr;
  input wire [MS_AXI_DW-1:0] pack_wr_data;
  input wire [MS_AXI_SW-1:0] pack_wr_strb;
  input wire [MS_DMA_STATS_W-1:0] pack_wr_stats;
  // The spill queue exists only in the iterative build
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rot_spill_valid;
  output wire dma_spill_ready;
  input wire rot_spill_end;
  input wire rot_spill_first;
  input wire rot_spill_last;
  input wire [MS_TAG_W-1:0] rot_spill_tag;
  input wire [MS_AXI_AW-1:0] rot_spill_addr;
  input wire [MS_AXI_DW-1:0] rot_spill_data;
  input wire [MS_AXI_SW-1:0] rot_spill_strb;
  input wire [MS_DMA_STATS_W-1:0] rot_spill_stats;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire jobq_cmpl_valid;
  output wire dma_cmpl_ready;
  // Records are 32-byte aligned, so the low address bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MS_AXI_AW-1:0] jobq_cmpl_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MS_AXI_DW-1:0] jobq_cmpl_data;
  output wire dma_cmpl_done;
  output wire [MS_DMA_RESP_W-1:0] dma_cmpl_resp;
  output wire dma_end_valid;
  output wire [MS_TAG_W-1:0] dma_end_tag;
  output wire [MS_DMA_STATS_W-1:0] dma_end_stats;
  output wire [MS_SLOTS-1:0] dma_wr_busy;
  input wire [MS_SLOTS-1:0] regs_slot_kill;
  output wire [MS_AXI_AW-1:0] axi_awaddr;
  output wire [MS_DMA_AXLEN_W-1:0] axi_awlen;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [MS_AXI_DW-1:0] axi_wdata;
  output wire [MS_AXI_SW-1:0] axi_wstrb;
  output wire axi_wlast;
  output wire axi_wvalid;
  input wire axi_wready;
  input wire [MS_DMA_RESP_W-1:0] axi_bresp;
  input wire axi_bvalid;
  output wire axi_bready;
  input wire err_hold;
  output wire wr_err_valid;
  output wire [MS_TAG_W-1:0] wr_err_tag;
  output wire [MS_AXI_AW-1:0] wr_err_addr;
  output wire [MS_DMA_RESP_W-1:0] wr_err_resp;

  // --------------------------------------------------------------------------
  // Nets
  // --------------------------------------------------------------------------
  wire [       SOURCES-1:0] wr_head_valid;
  wire [       SOURCES-1:0] wr_head_end;
  wire [       SOURCES-1:0] wr_head_kill;
  wire [       SOURCES-1:0] wr_req;
  wire [       SOURCES-1:0] wr_pick;
  wire [      MS_TAG_W-1:0] wr_llr_tag;
  wire [      MS_TAG_W-1:0] wr_spill_tag;
  wire [MS_DMA_BEAT_AW-1:0] wr_llr_addr;
  wire [MS_DMA_BEAT_AW-1:0] wr_spill_addr;
  wire [MS_DMA_BURST_W-1:0] wr_llr_len;
  wire [MS_DMA_BURST_W-1:0] wr_spill_len;
  wire [MS_DMA_STATS_W-1:0] wr_llr_stats;
  // The spill copy of a job end carries no statistics
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-net
  wire [MS_DMA_STATS_W-1:0] wr_spill_stats;
  // slang lint_on unused-but-set-net
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       ENTRY_W-1:0] wr_llr_data;
  wire [       ENTRY_W-1:0] wr_spill_data;
  wire                      wr_llr_pop;
  wire                      wr_spill_pop;
  wire                      wr_llr_read;
  // Not read in the uplink build, which has no spill queue
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      wr_spill_read;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [  MS_DMA_SRC_W-1:0] wr_sel_src;
  reg  [      MS_TAG_W-1:0] wr_sel_tag;
  reg  [MS_DMA_BEAT_AW-1:0] wr_sel_addr;
  reg  [MS_DMA_BURST_W-1:0] wr_sel_len;
  wire                      wr_take_end;
  wire                      wr_take_drop;
  wire                      wr_take_issue;
  wire                      wr_issue_ok;
  wire                      wr_aw_ready;
  wire [          AW_W-1:0] wr_aw_out;
  wire                      wr_aw_fire;

  reg                       wr_cmpl_full_q;
  reg                       wr_cmpl_aw_q;
  reg  [MS_DMA_BEAT_AW-1:0] wr_cmpl_addr_q;
  reg  [     MS_AXI_DW-1:0] wr_cmpl_data_q;
  wire                      wr_cmpl_accept;

  wire                      wr_order_ready;
  wire                      wr_order_valid;
  wire [       ORDER_W-1:0] wr_order_out;
  wire [  MS_DMA_SRC_W-1:0] wr_order_src;
  wire [MS_DMA_BURST_W-1:0] wr_order_len;
  wire                      wr_order_drop;
  wire                      wr_start;

  reg                       wr_active_q;
  reg  [  MS_DMA_SRC_W-1:0] wr_active_src_q;
  reg  [MS_DMA_BURST_W-1:0] wr_active_len_q;
  reg  [MS_DMA_BURST_W-1:0] wr_active_beat_q;
  reg                       wr_active_drop_q;
  reg  [       COUNT_W-1:0] wr_aw_credit_q;
  wire                      wr_room;
  wire                      wr_step;
  wire                      wr_step_last;
  wire                      wr_step_send;

  reg                       wr_flight_q;
  reg  [  MS_DMA_SRC_W-1:0] wr_flight_src_q;
  reg                       wr_flight_last_q;
  reg  [       ENTRY_W-1:0] wr_flight_entry;
  wire [         OUT_W-1:0] wr_out_data;
  wire [   OUT_COUNT_W-1:0] wr_out_count;

  reg  [       COUNT_W-1:0] wr_outstanding_q;
  wire                      wr_resp_ready;
  wire [        RESP_W-1:0] wr_resp_out;
  wire [  MS_DMA_SRC_W-1:0] wr_resp_src;
  wire [      MS_TAG_W-1:0] wr_resp_tag;
  wire [MS_DMA_BEAT_AW-1:0] wr_resp_addr;
  reg                       wr_run_q;
  wire                      wr_b_fire;
  reg                       wr_cmpl_done_q;
  reg  [ MS_DMA_RESP_W-1:0] wr_cmpl_resp_q;

  reg                       wr_end_valid_q;
  reg  [      MS_TAG_W-1:0] wr_end_tag_q;
  reg  [MS_DMA_STATS_W-1:0] wr_end_stats_q;

  // Occupancy of the order FIFOs is not needed, their ready flags are. The
  // beat FIFO is sized by its count, so its ready flag is never low on push.
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-net
  wire [ ORDER_COUNT_W-1:0] wr_order_count;
  wire [  RESP_COUNT_W-1:0] wr_resp_count;
  wire                      wr_out_ready;
  wire                      wr_resp_valid;
  // slang lint_on unused-but-set-net
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // LLR queue
  // --------------------------------------------------------------------------
  ms_dma_wq u_llr (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (pack_wr_valid),
      .in_ready  (dma_wr_ready),
      .in_end    (pack_wr_end),
      .in_first  (pack_wr_first),
      .in_last   (pack_wr_last),
      .in_tag    (pack_wr_tag),
      .in_addr   (pack_wr_addr),
      .in_data   (pack_wr_data),
      .in_strb   (pack_wr_strb),
      .in_stats  (pack_wr_stats),
      .head_valid(wr_head_valid[SRC_LLR]),
      .head_end  (wr_head_end[SRC_LLR]),
      .head_tag  (wr_llr_tag),
      .head_addr (wr_llr_addr),
      .head_len  (wr_llr_len),
      .head_stats(wr_llr_stats),
      .head_pop  (wr_pick[SRC_LLR]),
      .data_pop  (wr_llr_pop),
      .data_read (wr_llr_read),
      .data_out  (wr_llr_data)
  );

  // --------------------------------------------------------------------------
  // Spill queue
  // --------------------------------------------------------------------------
  generate
    if (ITERATIVE != 0) begin : g_spill
      ms_dma_wq u_spill (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_valid  (rot_spill_valid),
          .in_ready  (dma_spill_ready),
          .in_end    (rot_spill_end),
          .in_first  (rot_spill_first),
          .in_last   (rot_spill_last),
          .in_tag    (rot_spill_tag),
          .in_addr   (rot_spill_addr),
          .in_data   (rot_spill_data),
          .in_strb   (rot_spill_strb),
          .in_stats  (rot_spill_stats),
          .head_valid(wr_head_valid[SRC_SPILL]),
          .head_end  (wr_head_end[SRC_SPILL]),
          .head_tag  (wr_spill_tag),
          .head_addr (wr_spill_addr),
          .head_len  (wr_spill_len),
          .head_stats(wr_spill_stats),
          .head_pop  (wr_pick[SRC_SPILL]),
          .data_pop  (wr_spill_pop),
          .data_read (wr_spill_read),
          .data_out  (wr_spill_data)
      );
    end else begin : g_no_spill
      assign dma_spill_ready          = 1'b0;
      assign wr_head_valid[SRC_SPILL] = 1'b0;
      assign wr_head_end[SRC_SPILL]   = 1'b0;
      assign wr_spill_tag             = {MS_TAG_W{1'b0}};
      assign wr_spill_addr            = {MS_DMA_BEAT_AW{1'b0}};
      assign wr_spill_len             = {MS_DMA_BURST_W{1'b0}};
      assign wr_spill_stats           = {MS_DMA_STATS_W{1'b0}};
      assign wr_spill_data            = {ENTRY_W{1'b0}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Completion entry
  // --------------------------------------------------------------------------
  // One record is held from its acceptance until its beat has been copied to
  // the write data FIFO. wr_run_q keeps the port closed during reset.
  assign dma_cmpl_ready = wr_run_q & ~wr_cmpl_full_q;
  assign wr_cmpl_accept = jobq_cmpl_valid & dma_cmpl_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_cmpl_full_q <= 1'b0;
      wr_cmpl_aw_q   <= 1'b0;
    end else begin
      if (wr_cmpl_accept) begin
        wr_cmpl_full_q <= 1'b1;
        wr_cmpl_aw_q   <= 1'b1;
      end else begin
        if (wr_pick[SRC_CMPL]) begin
          wr_cmpl_aw_q <= 1'b0;
        end
        if (wr_flight_q && (wr_flight_src_q == MS_DMA_SRC_CMPL)) begin
          wr_cmpl_full_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (wr_cmpl_accept) begin
      wr_cmpl_addr_q <= jobq_cmpl_addr[MS_AXI_AW-1:MS_DMA_BYTE_W];
      wr_cmpl_data_q <= jobq_cmpl_data;
    end
  end

  // --------------------------------------------------------------------------
  // Burst arbitration
  // --------------------------------------------------------------------------
  // A job-end entry is taken without a burst. A spill burst of a killed job
  // is dropped: its beats are still popped in order but never reach the bus.
  // LLR bursts are never dropped here, because ms_pack decides run by run
  // and counts what it hands over, so a run is written whole or not at all.
  assign wr_head_valid[SRC_CMPL] = wr_cmpl_aw_q;
  assign wr_head_end[SRC_CMPL] = 1'b0;
  assign wr_head_kill[SRC_LLR] = 1'b0;
  assign wr_head_kill[SRC_SPILL] = regs_slot_kill[wr_spill_tag];
  assign wr_head_kill[SRC_CMPL] = 1'b0;

  assign wr_issue_ok = wr_aw_ready & wr_order_ready & wr_resp_ready &
                       (wr_outstanding_q != OUTSTANDING_MAX);

  genvar source;
  generate
    for (source = 0; source < SOURCES; source = source + 1) begin : g_req
      assign wr_req[source] = wr_head_valid[source] &
                              (wr_head_end[source] |
                               (wr_head_kill[source] ? wr_order_ready : wr_issue_ok));
    end
  endgenerate

  ms_dma_arb u_arb (
      .clk     (clk),
      .rst_n   (rst_n),
      .arb_req (wr_req),
      .arb_pick(wr_pick),
      .arb_take(1'b1)
  );

  always @(*) begin
    wr_sel_src  = MS_DMA_SRC_CMPL;
    wr_sel_tag  = {MS_TAG_W{1'b0}};
    wr_sel_addr = wr_cmpl_addr_q;
    wr_sel_len  = {MS_DMA_BURST_W{1'b0}};
    if (wr_pick[SRC_LLR]) begin
      wr_sel_src  = MS_DMA_SRC_LLR;
      wr_sel_tag  = wr_llr_tag;
      wr_sel_addr = wr_llr_addr;
      wr_sel_len  = wr_llr_len;
    end
    if (wr_pick[SRC_SPILL]) begin
      wr_sel_src  = MS_DMA_SRC_SPILL;
      wr_sel_tag  = wr_spill_tag;
      wr_sel_addr = wr_spill_addr;
      wr_sel_len  = wr_spill_len;
    end
  end

  assign wr_take_end   = |(wr_pick & wr_head_end);
  assign wr_take_drop  = |(wr_pick & wr_head_kill & ~wr_head_end);
  assign wr_take_issue = |(wr_pick & ~wr_head_kill & ~wr_head_end);

  // --------------------------------------------------------------------------
  // Write address channel
  // --------------------------------------------------------------------------
  ms_skid #(
      .WIDTH(AW_W)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_take_issue),
      .in_ready (wr_aw_ready),
      .in_data  ({wr_sel_addr, wr_sel_len}),
      .out_valid(axi_awvalid),
      .out_ready(axi_awready),
      .out_data (wr_aw_out)
  );

  assign axi_awaddr = {wr_aw_out[MS_DMA_BURST_W+:MS_DMA_BEAT_AW], {MS_DMA_BYTE_W{1'b0}}};
  assign axi_awlen  = {{(MS_DMA_AXLEN_W - MS_DMA_BURST_W) {1'b0}}, wr_aw_out[MS_DMA_BURST_W-1:0]};
  assign wr_aw_fire = axi_awvalid & axi_awready;

  // --------------------------------------------------------------------------
  // Burst order
  // --------------------------------------------------------------------------
  ms_fifo #(
      .DEPTH(ORDER_DEPTH),
      .WIDTH(ORDER_W)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_take_drop | wr_take_issue),
      .push_ready(wr_order_ready),
      .push_data ({wr_sel_src, wr_sel_len, wr_take_drop}),
      .pop_valid (wr_order_valid),
      .pop_ready (wr_start),
      .pop_data  (wr_order_out),
      .count     (wr_order_count)
  );

  assign wr_order_src = wr_order_out[ORDER_W-1-:MS_DMA_SRC_W];
  assign wr_order_len = wr_order_out[1+:MS_DMA_BURST_W];
  assign wr_order_drop = wr_order_out[0];

  // --------------------------------------------------------------------------
  // Write data
  // --------------------------------------------------------------------------
  // The data of a burst starts only after its address has been accepted. At
  // most three beats are read ahead of the bus, which the four-entry FIFO
  // holds whatever wready does.
  assign wr_start     = ~wr_active_q & wr_order_valid &
                        (wr_order_drop | (wr_aw_credit_q != {COUNT_W{1'b0}}));
  assign wr_room = ({1'b0, wr_out_count} + {{OUT_COUNT_W{1'b0}}, wr_flight_q}) < {1'b0, OUT_LIMIT};
  assign wr_step = wr_active_q & (wr_active_drop_q | wr_room);
  assign wr_step_last = wr_step & (wr_active_beat_q == wr_active_len_q);
  assign wr_step_send = wr_step & ~wr_active_drop_q;

  assign wr_llr_pop = wr_step & (wr_active_src_q == MS_DMA_SRC_LLR);
  assign wr_spill_pop = wr_step & (wr_active_src_q == MS_DMA_SRC_SPILL);
  assign wr_llr_read = wr_llr_pop & ~wr_active_drop_q;
  assign wr_spill_read = wr_spill_pop & ~wr_active_drop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q      <= 1'b0;
      wr_active_src_q  <= {MS_DMA_SRC_W{1'b0}};
      wr_active_len_q  <= {MS_DMA_BURST_W{1'b0}};
      wr_active_beat_q <= {MS_DMA_BURST_W{1'b0}};
      wr_active_drop_q <= 1'b0;
      wr_aw_credit_q   <= {COUNT_W{1'b0}};
      wr_flight_q      <= 1'b0;
      wr_flight_src_q  <= {MS_DMA_SRC_W{1'b0}};
      wr_flight_last_q <= 1'b0;
    end else begin
      if (wr_start) begin
        wr_active_q      <= 1'b1;
        wr_active_src_q  <= wr_order_src;
        wr_active_len_q  <= wr_order_len;
        wr_active_beat_q <= {MS_DMA_BURST_W{1'b0}};
        wr_active_drop_q <= wr_order_drop;
      end else if (wr_step) begin
        wr_active_beat_q <= wr_active_beat_q + BEAT_ONE;
        if (wr_step_last) begin
          wr_active_q <= 1'b0;
        end
      end

      if (wr_aw_fire != (wr_start & ~wr_order_drop)) begin
        wr_aw_credit_q <= wr_aw_fire ? wr_aw_credit_q + COUNT_ONE : wr_aw_credit_q - COUNT_ONE;
      end

      wr_flight_q      <= wr_step_send;
      wr_flight_src_q  <= wr_active_src_q;
      wr_flight_last_q <= wr_step_last;
    end
  end

  always @(*) begin
    case (wr_flight_src_q)
      MS_DMA_SRC_LLR:   wr_flight_entry = wr_llr_data;
      MS_DMA_SRC_SPILL: wr_flight_entry = wr_spill_data;
      default:          wr_flight_entry = {{MS_AXI_SW{1'b1}}, wr_cmpl_data_q};
    endcase
  end

  ms_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_flight_q),
      .push_ready(wr_out_ready),
      .push_data ({wr_flight_last_q, wr_flight_entry}),
      .pop_valid (axi_wvalid),
      .pop_ready (axi_wready),
      .pop_data  (wr_out_data),
      .count     (wr_out_count)
  );

  // The FIFO array has no reset, so WLAST is gated with WVALID to be known
  // from reset on
  assign axi_wlast = axi_wvalid & wr_out_data[OUT_W-1];
  assign axi_wstrb = wr_out_data[MS_AXI_DW+:MS_AXI_SW];
  assign axi_wdata = wr_out_data[MS_AXI_DW-1:0];

  // --------------------------------------------------------------------------
  // Write responses
  // --------------------------------------------------------------------------
  // Responses return in issue order on the single AWID. bready drops while a
  // write error waits behind a read error for the error port.
  ms_fifo #(
      .DEPTH(RESP_DEPTH),
      .WIDTH(RESP_W)
  ) u_resp (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wr_take_issue),
      .push_ready(wr_resp_ready),
      .push_data ({wr_sel_src, wr_sel_tag, wr_sel_addr}),
      .pop_valid (wr_resp_valid),
      .pop_ready (wr_b_fire),
      .pop_data  (wr_resp_out),
      .count     (wr_resp_count)
  );

  assign wr_resp_src  = wr_resp_out[RESP_W-1-:MS_DMA_SRC_W];
  assign wr_resp_tag  = wr_resp_out[MS_DMA_BEAT_AW+:MS_TAG_W];
  assign wr_resp_addr = wr_resp_out[MS_DMA_BEAT_AW-1:0];
  assign axi_bready   = wr_run_q & ~err_hold;
  assign wr_b_fire    = axi_bvalid & axi_bready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_run_q         <= 1'b0;
      wr_outstanding_q <= {COUNT_W{1'b0}};
      wr_cmpl_done_q   <= 1'b0;
      wr_cmpl_resp_q   <= {MS_DMA_RESP_W{1'b0}};
    end else begin
      wr_run_q    <= 1'b1;
      wr_cmpl_done_q <= wr_b_fire & (wr_resp_src == MS_DMA_SRC_CMPL);
      if (wr_b_fire) begin
        wr_cmpl_resp_q <= axi_bresp;
      end
      if (wr_take_issue != wr_b_fire) begin
        wr_outstanding_q <= wr_take_issue ? wr_outstanding_q + COUNT_ONE :
                                            wr_outstanding_q - COUNT_ONE;
      end
    end
  end

  assign wr_err_valid  = wr_b_fire & (wr_resp_src != MS_DMA_SRC_CMPL) & axi_bresp[1];
  assign wr_err_tag    = wr_resp_tag;
  assign wr_err_addr   = {wr_resp_addr, {MS_DMA_BYTE_W{1'b0}}};
  assign wr_err_resp   = axi_bresp;
  assign dma_cmpl_done = wr_cmpl_done_q;
  assign dma_cmpl_resp = wr_cmpl_resp_q;

  // --------------------------------------------------------------------------
  // Writes busy per slot
  // --------------------------------------------------------------------------
  genvar slot;
  generate
    for (slot = 0; slot < MS_SLOTS; slot = slot + 1) begin : g_busy
      localparam [MS_TAG_W-1:0] SLOT_ID = slot;
      wire add = wr_take_issue & (wr_sel_src != MS_DMA_SRC_CMPL) & (wr_sel_tag == SLOT_ID);
      wire sub = wr_b_fire & (wr_resp_src != MS_DMA_SRC_CMPL) & (wr_resp_tag == SLOT_ID);
      reg [COUNT_W-1:0] busy_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q <= {COUNT_W{1'b0}};
        end else if (add != sub) begin
          busy_q <= add ? busy_q + COUNT_ONE : busy_q - COUNT_ONE;
        end
      end

      assign dma_wr_busy[slot] = (busy_q != {COUNT_W{1'b0}});
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Job ends
  // --------------------------------------------------------------------------
  generate
    if (ITERATIVE != 0) begin : g_end_pair
      // The statistics travel with the LLR copy. A job ends when both copies
      // have been taken, in either order.
      reg  [      MS_SLOTS-1:0] llr_seen_q;
      reg  [      MS_SLOTS-1:0] spill_seen_q;
      reg  [MS_DMA_STATS_W-1:0] stats_q                                           [0:MS_SLOTS-1];
      wire                      llr_end = wr_take_end & wr_pick[SRC_LLR];
      wire                      spill_end = wr_take_end & wr_pick[SRC_SPILL];
      wire                      llr_pair = llr_end & spill_seen_q[wr_llr_tag];
      wire                      spill_pair = spill_end & llr_seen_q[wr_spill_tag];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          llr_seen_q     <= {MS_SLOTS{1'b0}};
          spill_seen_q   <= {MS_SLOTS{1'b0}};
          wr_end_valid_q <= 1'b0;
          wr_end_tag_q   <= {MS_TAG_W{1'b0}};
        end else begin
          wr_end_valid_q <= llr_pair | spill_pair;
          if (llr_end) begin
            llr_seen_q[wr_llr_tag]   <= ~llr_pair;
            spill_seen_q[wr_llr_tag] <= 1'b0;
            wr_end_tag_q             <= wr_llr_tag;
          end
          if (spill_end) begin
            spill_seen_q[wr_spill_tag] <= ~spill_pair;
            llr_seen_q[wr_spill_tag]   <= 1'b0;
            wr_end_tag_q               <= wr_spill_tag;
          end
        end
      end

      always @(posedge clk) begin
        if (llr_end) begin
          stats_q[wr_llr_tag] <= wr_llr_stats;
          wr_end_stats_q      <= wr_llr_stats;
        end
        if (spill_pair) begin
          wr_end_stats_q <= stats_q[wr_spill_tag];
        end
      end
    end else begin : g_end_single
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_end_valid_q <= 1'b0;
          wr_end_tag_q   <= {MS_TAG_W{1'b0}};
        end else begin
          wr_end_valid_q <= wr_take_end;
          if (wr_take_end) begin
            wr_end_tag_q <= wr_llr_tag;
          end
        end
      end

      always @(posedge clk) begin
        if (wr_take_end) begin
          wr_end_stats_q <= wr_llr_stats;
        end
      end
    end
  endgenerate

  assign dma_end_valid = wr_end_valid_q;
  assign dma_end_tag   = wr_end_tag_q;
  assign dma_end_stats = wr_end_stats_q;

endmodule
