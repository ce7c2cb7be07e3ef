// ============================================================================
// ms_dma_wq.v : write beat queue with burst assembly
// ============================================================================

module ms_dma_wq (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_end,
    in_first,
    in_last,
    in_tag,
    in_addr,
    in_data,
    in_strb,
    in_stats,
    head_valid,
    head_end,
    head_tag,
    head_addr,
    head_len,
    head_stats,
    head_pop,
    data_pop,
    data_read,
    data_out
);

  `include "ms_defs.vh"

  localparam DEPTH = MS_DMA_WQ_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = PTR_W + 1;
  localparam ENTRY_W = MS_AXI_SW + MS_AXI_DW;
  localparam BURST_DEPTH = 8;
  localparam BURST_W = 1 + MS_TAG_W + MS_DMA_BEAT_AW + MS_DMA_BURST_W;
  localparam BURST_COUNT_W = $clog2(BURST_DEPTH + 1);
  localparam STATS_DEPTH = 2;
  localparam STATS_COUNT_W = $clog2(STATS_DEPTH + 1);

  localparam [COUNT_W-1:0] FULL = DEPTH;
  localparam [MS_DMA_RUN_BEATS_W-1:0] BURST_MAX = MS_BURST_BEATS;
  localparam [MS_DMA_BURST_W-1:0] BURST_ONE = 1;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire in_end;
  input wire in_first;
  input wire in_last;
  input wire [MS_TAG_W-1:0] in_tag;
  // Beat addresses are 32-byte aligned, so the low bits are not read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MS_AXI_AW-1:0] in_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MS_AXI_DW-1:0] in_data;
  input wire [MS_AXI_SW-1:0] in_strb;
  input wire [MS_DMA_STATS_W-1:0] in_stats;
  output wire head_valid;
  output wire head_end;
  output wire [MS_TAG_W-1:0] head_tag;
  output wire [MS_DMA_BEAT_AW-1:0] head_addr;
  output wire [MS_DMA_BURST_W-1:0] head_len;
  output wire [MS_DMA_STATS_W-1:0] head_stats;
  input wire head_pop;
  input wire data_pop;
  input wire data_read;
  output wire [ENTRY_W-1:0] data_out;

  // --------------------------------------------------------------------------
  // Nets
  // --------------------------------------------------------------------------
  reg                       wq_open_q;
  reg  [MS_DMA_BEAT_AW-1:0] wq_start_q;
  reg  [  MS_DMA_LEN_W-1:0] wq_count_q;
  reg  [  MS_DMA_LEN_W-1:0] wq_max_q;
  reg  [         PTR_W-1:0] wq_wr_ptr_q;
  reg  [         PTR_W-1:0] wq_rd_ptr_q;
  reg  [       COUNT_W-1:0] wq_used_q;
  reg                       wq_room_q;

  wire                      wq_fire;
  wire                      wq_beat;
  wire                      wq_new_burst;
  wire [  MS_DMA_LEN_W-1:0] wq_page_len;
  wire [  MS_DMA_LEN_W-1:0] wq_count;
  wire [MS_DMA_BEAT_AW-1:0] wq_start;
  wire [  MS_DMA_LEN_W-1:0] wq_max;
  wire                      wq_close;
  wire [MS_DMA_BURST_W-1:0] wq_len;
  wire                      wq_burst_push;
  wire                      wq_burst_ready;
  wire [       BURST_W-1:0] wq_burst_in;
  wire [       BURST_W-1:0] wq_burst_out;
  wire                      wq_stats_ready;
  wire [       COUNT_W-1:0] wq_used_next;

  // Occupancy of the record FIFOs is not needed, their ready flags are
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-net
  wire [ BURST_COUNT_W-1:0] wq_burst_count;
  wire [ STATS_COUNT_W-1:0] wq_stats_count;
  wire                      wq_stats_valid;
  // slang lint_on unused-but-set-net
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Burst assembly
  // --------------------------------------------------------------------------
  // A burst closes on the last beat of its run, at 16 beats or on the last
  // beat of a 4 KB page, and is offered only once all its beats are queued.
  assign wq_fire      = in_valid & in_ready;
  assign wq_beat      = wq_fire & ~in_end;
  assign wq_new_burst = in_first | ~wq_open_q;
  assign wq_count     = wq_new_burst ? {{(MS_DMA_LEN_W - 1) {1'b0}}, 1'b1} : wq_count_q + 1'b1;
  assign wq_start     = wq_new_burst ? in_addr[MS_AXI_AW-1:MS_DMA_BYTE_W] : wq_start_q;
  assign wq_max       = wq_new_burst ? wq_page_len : wq_max_q;
  assign wq_close     = in_last | (wq_count == wq_max);
  assign wq_len       = wq_count[MS_DMA_BURST_W-1:0] - BURST_ONE;

  ms_dma_split u_split (
      .split_page_beat(in_addr[MS_DMA_PAGE_W-1:MS_DMA_BYTE_W]),
      .split_remaining(BURST_MAX),
      .split_len      (wq_page_len)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_open_q <= 1'b0;
    end else if (wq_beat) begin
      wq_open_q <= ~wq_close;
    end
  end

  always @(posedge clk) begin
    if (wq_beat) begin
      wq_start_q <= wq_start;
      wq_count_q <= wq_count;
      wq_max_q   <= wq_max;
    end
  end

  assign wq_burst_push = (wq_beat & wq_close) | (wq_fire & in_end);
  assign wq_burst_in   = in_end ? {1'b1, in_tag, {(MS_DMA_BEAT_AW + MS_DMA_BURST_W) {1'b0}}} :
                                  {1'b0, in_tag, wq_start, wq_len};

  ms_fifo #(
      .DEPTH(BURST_DEPTH),
      .WIDTH(BURST_W)
  ) u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wq_burst_push),
      .push_ready(wq_burst_ready),
      .push_data (wq_burst_in),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (wq_burst_out),
      .count     (wq_burst_count)
  );

  ms_fifo #(
      .DEPTH(STATS_DEPTH),
      .WIDTH(MS_DMA_STATS_W)
  ) u_stats (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wq_fire & in_end),
      .push_ready(wq_stats_ready),
      .push_data (in_stats),
      .pop_valid (wq_stats_valid),
      .pop_ready (head_pop & head_end),
      .pop_data  (head_stats),
      .count     (wq_stats_count)
  );

  assign head_end = wq_burst_out[BURST_W-1];
  assign head_tag = wq_burst_out[MS_DMA_BEAT_AW+MS_DMA_BURST_W+:MS_TAG_W];
  assign head_addr = wq_burst_out[MS_DMA_BURST_W+:MS_DMA_BEAT_AW];
  assign head_len = wq_burst_out[MS_DMA_BURST_W-1:0];

  // --------------------------------------------------------------------------
  // Beat storage
  // --------------------------------------------------------------------------
  // Dropped beats advance the read pointer without a RAM read.
  assign wq_used_next = wq_used_q + {{(COUNT_W - 1) {1'b0}}, wq_beat} -
                        {{(COUNT_W - 1) {1'b0}}, data_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_wr_ptr_q <= {PTR_W{1'b0}};
      wq_rd_ptr_q <= {PTR_W{1'b0}};
      wq_used_q   <= {COUNT_W{1'b0}};
      wq_room_q   <= 1'b0;
    end else begin
      if (wq_beat) begin
        wq_wr_ptr_q <= wq_wr_ptr_q + 1'b1;
      end
      if (data_pop) begin
        wq_rd_ptr_q <= wq_rd_ptr_q + 1'b1;
      end
      wq_used_q <= wq_used_next;
      wq_room_q <= (wq_used_next != FULL);
    end
  end

  ms_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_data (
      .clk  (clk),
      .re   (data_read),
      .raddr(wq_rd_ptr_q),
      .rdata(data_out),
      .we   (wq_beat),
      .waddr(wq_wr_ptr_q),
      .wdata({in_strb, in_data})
  );

  assign in_ready = wq_room_q & wq_burst_ready & wq_stats_ready;

endmodule
