// ============================================================================
// ms_pack.v : LLR reorder, output buffer, write beats and streams
// ============================================================================

module ms_pack (
    clk,
    rst_n,
    regs_slot_desc,
    regs_slot_kill,
    llr_vec_valid,
    llr_vec_marker,
    llr_vec_info,
    llr_vec_index,
    llr_vec_llr,
    llr_vec_clip,
    llr_vec_miss,
    llr_vec_perm,
    pack_credit,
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
    extr_tvalid,
    extr_tready,
    extr_tdata,
    extr_tlast
);

  `include "ms_defs.vh"

  parameter ITERATIVE = 0;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // Job slots
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire [MS_SLOTS-1:0] regs_slot_kill;

  // LLR vectors
  input wire llr_vec_valid;
  input wire llr_vec_marker;
  input wire [MS_TINFO_W-1:0] llr_vec_info;
  input wire [MS_VEC_IDX_W-1:0] llr_vec_index;
  input wire [MS_PACK_LLR_W-1:0] llr_vec_llr;
  input wire [MS_PACK_BITS-1:0] llr_vec_clip;
  input wire [MS_PACK_BITS-1:0] llr_vec_miss;
  input wire [MS_VSIDE_PERM_W-1:0] llr_vec_perm;
  output reg pack_credit;

  // Write engine
  output wire pack_wr_valid;
  input wire dma_wr_ready;
  output wire pack_wr_end;
  output wire pack_wr_first;
  output wire pack_wr_last;
  output wire [MS_TAG_W-1:0] pack_wr_tag;
  output wire [MS_AXI_AW-1:0] pack_wr_addr;
  output wire [MS_AXI_DW-1:0] pack_wr_data;
  output wire [MS_AXI_SW-1:0] pack_wr_strb;
  output wire [MS_DMA_STATS_W-1:0] pack_wr_stats;

  // Extrinsic stream, iterative build only
  output wire extr_tvalid;
  input wire extr_tready;
  output wire [MS_STREAM_DW-1:0] extr_tdata;
  output wire extr_tlast;

  localparam BYTES_W = MS_PACK_BYTES_W;
  localparam DATA_W = MS_PACK_LLR_W;
  // Entry: marker, info, index, subcarrier, stream, bytes, data, address,
  // clipped and missing counts
  localparam ENTRY_W = 1 + MS_TINFO_W + MS_VEC_IDX_W + MS_SC_W + 1 + BYTES_W + DATA_W +
                       MS_AXI_AW + 2 * BYTES_W;
  localparam COUNT_W = $clog2(MS_PACK_SLOTS + 1);

  // --------------------------------------------------------------------------
  // Layer reorder and addresses
  // --------------------------------------------------------------------------
  wire                    order_valid;
  wire                    order_marker;
  wire [  MS_TINFO_W-1:0] order_info;
  wire [MS_VEC_IDX_W-1:0] order_index;
  wire [     MS_SC_W-1:0] order_subcarrier;
  wire                    order_stream;
  wire [     BYTES_W-1:0] order_bytes;
  wire [      DATA_W-1:0] order_data;
  wire [   MS_AXI_AW-1:0] order_addr;
  wire [     BYTES_W-1:0] order_clipped;
  wire [     BYTES_W-1:0] order_missing;

  ms_pack_order u_order (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_slot_desc  (regs_slot_desc),
      .llr_vec_valid   (llr_vec_valid),
      .llr_vec_marker  (llr_vec_marker),
      .llr_vec_info    (llr_vec_info),
      .llr_vec_index   (llr_vec_index),
      .llr_vec_llr     (llr_vec_llr),
      .llr_vec_clip    (llr_vec_clip),
      .llr_vec_miss    (llr_vec_miss),
      .llr_vec_perm    (llr_vec_perm),
      .order_valid     (order_valid),
      .order_marker    (order_marker),
      .order_info      (order_info),
      .order_index     (order_index),
      .order_subcarrier(order_subcarrier),
      .order_stream    (order_stream),
      .order_bytes     (order_bytes),
      .order_data      (order_data),
      .order_addr      (order_addr),
      .order_clipped   (order_clipped),
      .order_missing   (order_missing)
  );

  // --------------------------------------------------------------------------
  // Output buffer
  // --------------------------------------------------------------------------
  // One entry per launched vector or marker. ms_rot launches only against a
  // credit, so the buffer never overflows and the pipeline never stalls.
  wire                    head_valid;
  wire                    head_pop;
  wire [     ENTRY_W-1:0] head_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-net
  // slang lint_off unused-net
  wire [     COUNT_W-1:0] pack_buffered;
  // slang lint_on unused-net
  // slang lint_on unused-but-set-net
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    head_marker;
  wire [  MS_TINFO_W-1:0] head_info;
  wire [MS_VEC_IDX_W-1:0] head_index;
  wire [     MS_SC_W-1:0] head_subcarrier;
  wire                    head_stream;
  wire                    head_stream_out;
  wire [     BYTES_W-1:0] head_bytes;
  wire [      DATA_W-1:0] head_data;
  wire [   MS_AXI_AW-1:0] head_addr;
  wire [     BYTES_W-1:0] head_clipped;
  wire [     BYTES_W-1:0] head_missing;
  wire                    beat_ready;
  wire                    stream_ready;
  wire                    stream_idle;

  ms_pack_buf #(
      .DEPTH(MS_PACK_SLOTS),
      .WIDTH(ENTRY_W)
  ) u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(order_valid),
      .push_data({
        order_marker,
        order_info,
        order_index,
        order_subcarrier,
        order_stream,
        order_bytes,
        order_data,
        order_addr,
        order_clipped,
        order_missing
      }),
      .pop_valid(head_valid),
      .pop_ready(beat_ready & stream_ready),
      .pop_data(head_entry),
      .count(pack_buffered)
  );

  assign {head_marker, head_info, head_index, head_subcarrier, head_stream, head_bytes,
          head_data, head_addr, head_clipped, head_missing} = head_entry;

  // Both consumers take the head in the same cycle
  assign head_pop = head_valid & beat_ready & stream_ready;

  // The uplink build rejects stream jobs as INVALID, so none reaches here
  assign head_stream_out = (ITERATIVE != 0) & head_stream;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_credit <= 1'b0;
    end else begin
      pack_credit <= head_pop;
    end
  end

  // --------------------------------------------------------------------------
  // Write beats
  // --------------------------------------------------------------------------
  ms_pack_beat u_beat (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_slot_kill  (regs_slot_kill),
      .entry_load      (head_pop),
      .entry_ready     (beat_ready),
      .entry_marker    (head_marker),
      .entry_stream    (head_stream_out),
      .entry_info      (head_info),
      .entry_index     (head_index),
      .entry_subcarrier(head_subcarrier),
      .entry_bytes     (head_bytes),
      .entry_data      (head_data),
      .entry_addr      (head_addr),
      .entry_clipped   (head_clipped),
      .entry_missing   (head_missing),
      .end_ready       (stream_idle),
      .pack_wr_valid   (pack_wr_valid),
      .dma_wr_ready    (dma_wr_ready),
      .pack_wr_end     (pack_wr_end),
      .pack_wr_first   (pack_wr_first),
      .pack_wr_last    (pack_wr_last),
      .pack_wr_tag     (pack_wr_tag),
      .pack_wr_addr    (pack_wr_addr),
      .pack_wr_data    (pack_wr_data),
      .pack_wr_strb    (pack_wr_strb),
      .pack_wr_stats   (pack_wr_stats)
  );

  // --------------------------------------------------------------------------
  // Extrinsic stream
  // --------------------------------------------------------------------------
  generate
    if (ITERATIVE != 0) begin : g_stream
      ms_pack_stream u_stream (
          .clk         (clk),
          .rst_n       (rst_n),
          .entry_load  (head_pop),
          .entry_ready (stream_ready),
          .entry_marker(head_marker),
          .entry_empty (head_info[MS_TINFO_EMPTY]),
          .entry_index (head_index),
          .entry_stream(head_stream),
          .entry_bytes (head_bytes),
          .entry_data  (head_data),
          .extr_tvalid (extr_tvalid),
          .extr_tready (extr_tready),
          .extr_tdata  (extr_tdata),
          .extr_tlast  (extr_tlast),
          .stream_idle (stream_idle)
      );
    end else begin : g_no_stream
      /* verilator lint_off UNUSEDSIGNAL */
      // slang lint_off unused-but-set-net
      // slang lint_off unused-net
      wire stream_unused = extr_tready;
      // slang lint_on unused-net
      // slang lint_on unused-but-set-net
      /* verilator lint_on UNUSEDSIGNAL */

      assign stream_ready = 1'b1;
      assign stream_idle  = 1'b1;
      assign extr_tvalid  = 1'b0;
      assign extr_tdata   = {MS_STREAM_DW{1'b0}};
      assign extr_tlast   = 1'b0;
    end
  endgenerate

endmodule
