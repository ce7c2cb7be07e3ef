// ============================================================================
// ms_dma.v : AXI4 master for tile gathers and result writes
// ============================================================================

module ms_dma (
    clk,
    rst_n,
    regs_slot_desc,
    regs_slot_kill,
    jobq_fetch_valid,
    dma_fetch_ready,
    jobq_fetch_addr,
    jobq_fetch_entry,
    dma_desc_valid,
    dma_desc_entry,
    dma_desc_beat,
    dma_desc_data,
    dma_desc_resp,
    jobq_tile_valid,
    dma_tile_ready,
    jobq_tile_info,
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
    dma_rd_busy,
    dma_vec_wr_en,
    dma_vec_wr_half,
    dma_vec_wr_row,
    dma_vec_wr_data,
    dma_vec_wr_sym,
    dma_chn_wr_en,
    dma_chn_wr_half,
    dma_chn_wr_row,
    dma_chn_wr_data,
    tile_vec_fill_ready,
    dma_vec_fill_done,
    dma_vec_fill_info,
    dma_vec_run_done,
    dma_vec_run_half,
    tile_chn_fill_ready,
    dma_chn_fill_done,
    dma_chn_fill_info,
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
    dma_err_valid,
    dma_err_code,
    dma_err_tag,
    dma_err_addr,
    dma_err_resp,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awcache,
    axi_awprot,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arcache,
    axi_arprot,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready
);

  `include "ms_defs.vh"

  parameter ITERATIVE = 0;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // Slot table
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire [MS_SLOTS-1:0] regs_slot_kill;

  // Job queue
  input wire jobq_fetch_valid;
  output wire dma_fetch_ready;
  input wire [MS_AXI_AW-1:0] jobq_fetch_addr;
  input wire [MS_TAG_W-1:0] jobq_fetch_entry;
  output wire dma_desc_valid;
  output wire [MS_TAG_W-1:0] dma_desc_entry;
  output wire dma_desc_beat;
  output wire [MS_AXI_DW-1:0] dma_desc_data;
  output wire [MS_DMA_RESP_W-1:0] dma_desc_resp;
  input wire jobq_tile_valid;
  output wire dma_tile_ready;
  input wire [MS_TINFO_W-1:0] jobq_tile_info;
  input wire jobq_cmpl_valid;
  output wire dma_cmpl_ready;
  input wire [MS_AXI_AW-1:0] jobq_cmpl_addr;
  input wire [MS_CMPL_W-1:0] jobq_cmpl_data;
  output wire dma_cmpl_done;
  output wire [MS_DMA_RESP_W-1:0] dma_cmpl_resp;
  output wire dma_end_valid;
  output wire [MS_TAG_W-1:0] dma_end_tag;
  output wire [MS_DMA_STATS_W-1:0] dma_end_stats;
  output wire [MS_SLOTS-1:0] dma_wr_busy;
  output wire [MS_SLOTS-1:0] dma_rd_busy;

  // Tile stores
  output wire [MS_BANKS-1:0] dma_vec_wr_en;
  output wire dma_vec_wr_half;
  output wire [MS_BANKS*MS_VEC_ROW_W-1:0] dma_vec_wr_row;
  output wire [MS_AXI_DW-1:0] dma_vec_wr_data;
  output wire [MS_SYM_W-1:0] dma_vec_wr_sym;
  output wire [MS_BANKS-1:0] dma_chn_wr_en;
  output wire dma_chn_wr_half;
  output wire [MS_BANKS*MS_CHN_ROW_W-1:0] dma_chn_wr_row;
  output wire [MS_AXI_DW-1:0] dma_chn_wr_data;
  input wire tile_vec_fill_ready;
  output wire dma_vec_fill_done;
  output wire [MS_TINFO_W-1:0] dma_vec_fill_info;
  output wire [MS_SYMBOLS-1:0] dma_vec_run_done;
  output wire dma_vec_run_half;
  input wire tile_chn_fill_ready;
  output wire dma_chn_fill_done;
  output wire [MS_TINFO_W-1:0] dma_chn_fill_info;

  // LLR and spill queues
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

  // Errors
  output wire dma_err_valid;
  output wire [MS_DMA_ERR_CODE_W-1:0] dma_err_code;
  output wire [MS_TAG_W-1:0] dma_err_tag;
  output wire [MS_AXI_AW-1:0] dma_err_addr;
  output wire [MS_DMA_RESP_W-1:0] dma_err_resp;

  // AXI4 master
  output wire [MS_AXI_IDW-1:0] axi_awid;
  output wire [MS_AXI_AW-1:0] axi_awaddr;
  output wire [MS_DMA_AXLEN_W-1:0] axi_awlen;
  output wire [MS_DMA_AXSIZE_W-1:0] axi_awsize;
  output wire [MS_DMA_AXBURST_W-1:0] axi_awburst;
  output wire [MS_DMA_AXCACHE_W-1:0] axi_awcache;
  output wire [MS_DMA_AXPROT_W-1:0] axi_awprot;
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [MS_AXI_DW-1:0] axi_wdata;
  output wire [MS_AXI_SW-1:0] axi_wstrb;
  output wire axi_wlast;
  output wire axi_wvalid;
  input wire axi_wready;
  // Every write uses AWID 0, so the response ID carries nothing
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-port
  input wire [MS_AXI_IDW-1:0] axi_bid;
  // slang lint_on unused-port
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MS_DMA_RESP_W-1:0] axi_bresp;
  input wire axi_bvalid;
  output wire axi_bready;
  output wire [MS_AXI_IDW-1:0] axi_arid;
  output wire [MS_AXI_AW-1:0] axi_araddr;
  output wire [MS_DMA_AXLEN_W-1:0] axi_arlen;
  output wire [MS_DMA_AXSIZE_W-1:0] axi_arsize;
  output wire [MS_DMA_AXBURST_W-1:0] axi_arburst;
  output wire [MS_DMA_AXCACHE_W-1:0] axi_arcache;
  output wire [MS_DMA_AXPROT_W-1:0] axi_arprot;
  output wire axi_arvalid;
  input wire axi_arready;
  input wire [MS_AXI_IDW-1:0] axi_rid;
  input wire [MS_AXI_DW-1:0] axi_rdata;
  input wire [MS_DMA_RESP_W-1:0] axi_rresp;
  input wire axi_rlast;
  input wire axi_rvalid;
  output wire axi_rready;

  // --------------------------------------------------------------------------
  // Nets
  // --------------------------------------------------------------------------
  wire                         dma_rd_err_valid;
  wire [         MS_TAG_W-1:0] dma_rd_err_tag;
  wire [        MS_AXI_AW-1:0] dma_rd_err_addr;
  wire [    MS_DMA_RESP_W-1:0] dma_rd_err_resp;
  wire                         dma_wr_err_valid;
  wire [         MS_TAG_W-1:0] dma_wr_err_tag;
  wire [        MS_AXI_AW-1:0] dma_wr_err_addr;
  wire [    MS_DMA_RESP_W-1:0] dma_wr_err_resp;

  wire [         MS_SLOTS-1:0] dma_rd_busy_count;
  wire [         MS_SLOTS-1:0] dma_wr_busy_count;
  wire [         MS_SLOTS-1:0] dma_err_pending;

  reg                          dma_hold_q;
  reg  [         MS_TAG_W-1:0] dma_hold_tag_q;
  reg  [        MS_AXI_AW-1:0] dma_hold_addr_q;
  reg  [    MS_DMA_RESP_W-1:0] dma_hold_resp_q;
  reg                          dma_err_valid_q;
  reg  [MS_DMA_ERR_CODE_W-1:0] dma_err_code_q;
  reg  [         MS_TAG_W-1:0] dma_err_tag_q;
  reg  [        MS_AXI_AW-1:0] dma_err_addr_q;
  reg  [    MS_DMA_RESP_W-1:0] dma_err_resp_q;

  // --------------------------------------------------------------------------
  // Fixed AXI attributes
  // --------------------------------------------------------------------------
  assign axi_awid    = {MS_AXI_IDW{1'b0}};
  assign axi_awsize  = MS_AXI_SIZE;
  assign axi_awburst = MS_AXI_INCR;
  assign axi_awcache = MS_AXI_CACHE;
  assign axi_awprot  = MS_AXI_PROT;
  assign axi_arsize  = MS_AXI_SIZE;
  assign axi_arburst = MS_AXI_INCR;
  assign axi_arcache = MS_AXI_CACHE;
  assign axi_arprot  = MS_AXI_PROT;

  // --------------------------------------------------------------------------
  // Read engine
  // --------------------------------------------------------------------------
  ms_dma_rd #(
      .ITERATIVE(ITERATIVE)
  ) u_rd (
      .clk                (clk),
      .rst_n              (rst_n),
      .jobq_tile_valid    (jobq_tile_valid),
      .dma_tile_ready     (dma_tile_ready),
      .jobq_tile_info     (jobq_tile_info),
      .jobq_fetch_valid   (jobq_fetch_valid),
      .dma_fetch_ready    (dma_fetch_ready),
      .jobq_fetch_addr    (jobq_fetch_addr),
      .jobq_fetch_entry   (jobq_fetch_entry),
      .regs_slot_desc     (regs_slot_desc),
      .regs_slot_kill     (regs_slot_kill),
      .tile_chn_fill_ready(tile_chn_fill_ready),
      .dma_chn_fill_done  (dma_chn_fill_done),
      .dma_chn_fill_info  (dma_chn_fill_info),
      .tile_vec_fill_ready(tile_vec_fill_ready),
      .dma_vec_fill_done  (dma_vec_fill_done),
      .dma_vec_fill_info  (dma_vec_fill_info),
      .dma_vec_run_done   (dma_vec_run_done),
      .dma_vec_run_half   (dma_vec_run_half),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_rid            (axi_rid),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready),
      .dma_vec_wr_en      (dma_vec_wr_en),
      .dma_vec_wr_half    (dma_vec_wr_half),
      .dma_vec_wr_row     (dma_vec_wr_row),
      .dma_vec_wr_data    (dma_vec_wr_data),
      .dma_vec_wr_sym     (dma_vec_wr_sym),
      .dma_chn_wr_en      (dma_chn_wr_en),
      .dma_chn_wr_half    (dma_chn_wr_half),
      .dma_chn_wr_row     (dma_chn_wr_row),
      .dma_chn_wr_data    (dma_chn_wr_data),
      .dma_desc_valid     (dma_desc_valid),
      .dma_desc_entry     (dma_desc_entry),
      .dma_desc_beat      (dma_desc_beat),
      .dma_desc_data      (dma_desc_data),
      .dma_desc_resp      (dma_desc_resp),
      .dma_rd_busy        (dma_rd_busy_count),
      .rd_err_valid       (dma_rd_err_valid),
      .rd_err_tag         (dma_rd_err_tag),
      .rd_err_addr        (dma_rd_err_addr),
      .rd_err_resp        (dma_rd_err_resp)
  );

  // --------------------------------------------------------------------------
  // Write engine
  // --------------------------------------------------------------------------
  ms_dma_wr #(
      .ITERATIVE(ITERATIVE)
  ) u_wr (
      .clk            (clk),
      .rst_n          (rst_n),
      .pack_wr_valid  (pack_wr_valid),
      .dma_wr_ready   (dma_wr_ready),
      .pack_wr_end    (pack_wr_end),
      .pack_wr_first  (pack_wr_first),
      .pack_wr_last   (pack_wr_last),
      .pack_wr_tag    (pack_wr_tag),
      .pack_wr_addr   (pack_wr_addr),
      .pack_wr_data   (pack_wr_data),
      .pack_wr_strb   (pack_wr_strb),
      .pack_wr_stats  (pack_wr_stats),
      .rot_spill_valid(rot_spill_valid),
      .dma_spill_ready(dma_spill_ready),
      .rot_spill_end  (rot_spill_end),
      .rot_spill_first(rot_spill_first),
      .rot_spill_last (rot_spill_last),
      .rot_spill_tag  (rot_spill_tag),
      .rot_spill_addr (rot_spill_addr),
      .rot_spill_data (rot_spill_data),
      .rot_spill_strb (rot_spill_strb),
      .rot_spill_stats(rot_spill_stats),
      .jobq_cmpl_valid(jobq_cmpl_valid),
      .dma_cmpl_ready (dma_cmpl_ready),
      .jobq_cmpl_addr (jobq_cmpl_addr),
      .jobq_cmpl_data (jobq_cmpl_data),
      .dma_cmpl_done  (dma_cmpl_done),
      .dma_cmpl_resp  (dma_cmpl_resp),
      .dma_end_valid  (dma_end_valid),
      .dma_end_tag    (dma_end_tag),
      .dma_end_stats  (dma_end_stats),
      .dma_wr_busy    (dma_wr_busy_count),
      .regs_slot_kill (regs_slot_kill),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_bresp      (axi_bresp),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .err_hold       (dma_hold_q),
      .wr_err_valid   (dma_wr_err_valid),
      .wr_err_tag     (dma_wr_err_tag),
      .wr_err_addr    (dma_wr_err_addr),
      .wr_err_resp    (dma_wr_err_resp)
  );

  // --------------------------------------------------------------------------
  // Error port
  // --------------------------------------------------------------------------
  // A read error goes first. A write error in the same cycle waits in the
  // hold register, and bready stays low until it has gone out, so no second
  // write error can arrive behind it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dma_hold_q      <= 1'b0;
      dma_err_valid_q <= 1'b0;
      dma_err_code_q  <= MS_ERR_NONE;
    end else begin
      dma_hold_q      <= dma_rd_err_valid & (dma_hold_q | dma_wr_err_valid);
      dma_err_valid_q <= dma_rd_err_valid | dma_hold_q | dma_wr_err_valid;
      if (dma_rd_err_valid) begin
        dma_err_code_q <= MS_ERR_READ;
      end else if (dma_hold_q || dma_wr_err_valid) begin
        dma_err_code_q <= MS_ERR_WRITE;
      end
    end
  end

  always @(posedge clk) begin
    if (dma_wr_err_valid) begin
      dma_hold_tag_q  <= dma_wr_err_tag;
      dma_hold_addr_q <= dma_wr_err_addr;
      dma_hold_resp_q <= dma_wr_err_resp;
    end
    if (dma_rd_err_valid) begin
      dma_err_tag_q  <= dma_rd_err_tag;
      dma_err_addr_q <= dma_rd_err_addr;
      dma_err_resp_q <= dma_rd_err_resp;
    end else if (dma_hold_q) begin
      dma_err_tag_q  <= dma_hold_tag_q;
      dma_err_addr_q <= dma_hold_addr_q;
      dma_err_resp_q <= dma_hold_resp_q;
    end else if (dma_wr_err_valid) begin
      dma_err_tag_q  <= dma_wr_err_tag;
      dma_err_addr_q <= dma_wr_err_addr;
      dma_err_resp_q <= dma_wr_err_resp;
    end
  end

  assign dma_err_valid = dma_err_valid_q;
  assign dma_err_code  = dma_err_code_q;
  assign dma_err_tag   = dma_err_tag_q;
  assign dma_err_addr  = dma_err_addr_q;
  assign dma_err_resp  = dma_err_resp_q;

  // --------------------------------------------------------------------------
  // Busy per slot
  // --------------------------------------------------------------------------
  // A slot stays busy while its error is still on the way to the slot status,
  // so the completion record of a job whose last response failed is taken
  // after the status has turned to the error.
  genvar slot;
  generate
    for (slot = 0; slot < MS_SLOTS; slot = slot + 1) begin : g_pending
      localparam [MS_TAG_W-1:0] SLOT_ID = slot;

      assign dma_err_pending[slot] = (dma_err_valid_q & (dma_err_tag_q == SLOT_ID)) |
                                     (dma_hold_q & (dma_hold_tag_q == SLOT_ID));
    end
  endgenerate

  assign dma_rd_busy = dma_rd_busy_count | dma_err_pending;
  assign dma_wr_busy = dma_wr_busy_count | dma_err_pending;

endmodule
