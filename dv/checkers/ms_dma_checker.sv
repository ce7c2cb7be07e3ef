// ============================================================================
// ms_dma_checker.sv : ms_dma AXI, ownership and queue assertions
// ============================================================================

module ms_dma_checker (
    clk,
    rst_n,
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
    axi_rlast,
    axi_rvalid,
    axi_rready,
    jobq_tile_valid,
    dma_tile_ready,
    jobq_fetch_valid,
    dma_fetch_ready,
    jobq_cmpl_valid,
    dma_cmpl_ready,
    pack_wr_valid,
    dma_wr_ready,
    pack_wr_end,
    pack_wr_first,
    pack_wr_last,
    pack_wr_addr,
    rot_spill_valid,
    dma_spill_ready,
    rot_spill_end,
    rot_spill_first,
    rot_spill_last,
    rot_spill_addr,
    dma_vec_wr_en,
    dma_vec_wr_half,
    dma_vec_wr_row,
    dma_vec_wr_sym,
    dma_chn_wr_en,
    dma_chn_wr_row,
    tile_vec_fill_ready,
    dma_vec_fill_done,
    dma_vec_run_done,
    dma_vec_run_half,
    tile_chn_fill_ready,
    dma_chn_fill_done,
    dma_desc_valid,
    dma_err_valid,
    dma_err_code,
    dma_end_valid,
    dma_cmpl_done
);

  `include "ms_defs.vh"

  parameter int ITERATIVE = 0;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic [MS_AXI_IDW-1:0] axi_awid;
  input logic [MS_AXI_AW-1:0] axi_awaddr;
  input logic [MS_DMA_AXLEN_W-1:0] axi_awlen;
  input logic [MS_DMA_AXSIZE_W-1:0] axi_awsize;
  input logic [MS_DMA_AXBURST_W-1:0] axi_awburst;
  input logic [MS_DMA_AXCACHE_W-1:0] axi_awcache;
  input logic [MS_DMA_AXPROT_W-1:0] axi_awprot;
  input logic axi_awvalid;
  input logic axi_awready;
  input logic [MS_AXI_DW-1:0] axi_wdata;
  input logic [MS_AXI_SW-1:0] axi_wstrb;
  input logic axi_wlast;
  input logic axi_wvalid;
  input logic axi_wready;
  input logic axi_bvalid;
  input logic axi_bready;
  input logic [MS_AXI_IDW-1:0] axi_arid;
  input logic [MS_AXI_AW-1:0] axi_araddr;
  input logic [MS_DMA_AXLEN_W-1:0] axi_arlen;
  input logic [MS_DMA_AXSIZE_W-1:0] axi_arsize;
  input logic [MS_DMA_AXBURST_W-1:0] axi_arburst;
  input logic [MS_DMA_AXCACHE_W-1:0] axi_arcache;
  input logic [MS_DMA_AXPROT_W-1:0] axi_arprot;
  input logic axi_arvalid;
  input logic axi_arready;
  input logic [MS_AXI_IDW-1:0] axi_rid;
  input logic axi_rlast;
  input logic axi_rvalid;
  input logic axi_rready;
  input logic jobq_tile_valid;
  input logic dma_tile_ready;
  input logic jobq_fetch_valid;
  input logic dma_fetch_ready;
  input logic jobq_cmpl_valid;
  input logic dma_cmpl_ready;
  input logic pack_wr_valid;
  input logic dma_wr_ready;
  input logic pack_wr_end;
  input logic pack_wr_first;
  input logic pack_wr_last;
  input logic [MS_AXI_AW-1:0] pack_wr_addr;
  input logic rot_spill_valid;
  input logic dma_spill_ready;
  input logic rot_spill_end;
  input logic rot_spill_first;
  input logic rot_spill_last;
  input logic [MS_AXI_AW-1:0] rot_spill_addr;
  input logic [MS_BANKS-1:0] dma_vec_wr_en;
  input logic dma_vec_wr_half;
  input logic [MS_BANKS*MS_VEC_ROW_W-1:0] dma_vec_wr_row;
  input logic [MS_SYM_W-1:0] dma_vec_wr_sym;
  input logic [MS_BANKS-1:0] dma_chn_wr_en;
  input logic [MS_BANKS*MS_CHN_ROW_W-1:0] dma_chn_wr_row;
  input logic tile_vec_fill_ready;
  input logic dma_vec_fill_done;
  input logic [MS_SYMBOLS-1:0] dma_vec_run_done;
  input logic dma_vec_run_half;
  input logic tile_chn_fill_ready;
  input logic dma_chn_fill_done;
  input logic dma_desc_valid;
  input logic dma_err_valid;
  input logic [MS_DMA_ERR_CODE_W-1:0] dma_err_code;
  input logic dma_end_valid;
  input logic dma_cmpl_done;

  localparam int TAGS = MS_READ_TAGS;
  localparam int WRITES_MAX = MS_WRITE_OUTSTANDING;
  localparam int PAGE_BEATS = 1 << MS_DMA_PAGE_BEAT_W;
  localparam int BEAT_AW = MS_AXI_AW - MS_DMA_BYTE_W;
  localparam int PTR_W = $clog2(WRITES_MAX) + 1;
  localparam int OPEN_W = PTR_W + 1;

  logic                      out_of_reset;
  logic [          TAGS-1:0] tag_busy;
  logic                      ar_fire;
  logic                      r_fire;
  logic                      aw_fire;
  logic                      w_fire;
  logic                      b_fire;
  logic [MS_DMA_AXLEN_W-1:0] ar_page_end;
  logic [MS_DMA_AXLEN_W-1:0] aw_page_end;

  // Write bursts by address, data and response
  logic [MS_DMA_BURST_W-1:0] aw_len_fifo  [1<<PTR_W];
  logic [         PTR_W-1:0] aw_wr_ptr;
  logic [         PTR_W-1:0] aw_rd_ptr;
  logic [        OPEN_W-1:0] aw_waiting;
  logic [MS_DMA_BURST_W-1:0] w_beat;
  logic [        OPEN_W-1:0] writes_open;

  // LLR and spill beat streams
  logic                      llr_open;
  logic [       BEAT_AW-1:0] llr_next;
  logic                      spill_open;
  logic [       BEAT_AW-1:0] spill_next;

  assign ar_fire     = axi_arvalid && axi_arready;
  assign r_fire      = axi_rvalid && axi_rready;
  assign aw_fire     = axi_awvalid && axi_awready;
  assign w_fire      = axi_wvalid && axi_wready;
  assign b_fire      = axi_bvalid && axi_bready;
  assign ar_page_end = {1'b0, axi_araddr[MS_DMA_PAGE_W-1:MS_DMA_BYTE_W]} + axi_arlen;
  assign aw_page_end = {1'b0, axi_awaddr[MS_DMA_PAGE_W-1:MS_DMA_BYTE_W]} + axi_awlen;

  // --------------------------------------------------------------------------
  // Tracking
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
      tag_busy     <= '0;
      aw_wr_ptr    <= '0;
      aw_rd_ptr    <= '0;
      aw_waiting   <= '0;
      w_beat       <= '0;
      writes_open  <= '0;
      llr_open     <= 1'b0;
      spill_open   <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
      if (r_fire && axi_rlast) begin
        tag_busy[axi_rid] <= 1'b0;
      end
      if (ar_fire) begin
        tag_busy[axi_arid] <= 1'b1;
      end

      if (aw_fire) begin
        aw_len_fifo[aw_wr_ptr] <= axi_awlen[MS_DMA_BURST_W-1:0];
        aw_wr_ptr              <= aw_wr_ptr + 1'b1;
      end
      if (w_fire) begin
        w_beat <= axi_wlast ? '0 : w_beat + 1'b1;
        if (axi_wlast) begin
          aw_rd_ptr <= aw_rd_ptr + 1'b1;
        end
      end
      aw_waiting  <= aw_waiting + OPEN_W'(aw_fire) - OPEN_W'(w_fire && axi_wlast);
      writes_open <= writes_open + OPEN_W'(aw_fire) - OPEN_W'(b_fire);

      if (pack_wr_valid && dma_wr_ready && !pack_wr_end) begin
        llr_open <= !pack_wr_last;
        llr_next <= pack_wr_addr[MS_AXI_AW-1:MS_DMA_BYTE_W] + 1'b1;
      end
      if (rot_spill_valid && dma_spill_ready && !rot_spill_end) begin
        spill_open <= !rot_spill_last;
        spill_next <= rot_spill_addr[MS_AXI_AW-1:MS_DMA_BYTE_W] + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // A reset that is already low when the simulation starts has no falling
  // edge, so the registers clear only at the first clock edge. The check
  // therefore starts one edge into the reset.
  logic reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |->
                   !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_bready && !axi_rready &&
                   !dma_tile_ready && !dma_fetch_ready && !dma_cmpl_ready && !dma_wr_ready &&
                   !dma_spill_ready);

  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> axi_rready);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        axi_arvalid,
        axi_awvalid,
        axi_wvalid,
        axi_bready,
        axi_rready,
        dma_tile_ready,
        dma_fetch_ready,
        dma_cmpl_ready,
        dma_wr_ready,
        dma_spill_ready,
        dma_vec_wr_en,
        dma_chn_wr_en,
        dma_vec_fill_done,
        dma_vec_run_done,
        dma_chn_fill_done,
        dma_desc_valid,
        dma_err_valid,
        dma_end_valid,
        dma_cmpl_done
      }
  ));

  // --------------------------------------------------------------------------
  // Read address channel
  // --------------------------------------------------------------------------
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=> axi_arvalid);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready |=> $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot}
  ));

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> axi_arlen < 8'd16);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_arvalid |-> ar_page_end < MS_DMA_AXLEN_W'(PAGE_BEATS));

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_arvalid |-> axi_araddr[MS_DMA_BYTE_W-1:0] == '0);

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |->
                   axi_arsize == 3'd5 && axi_arburst == 2'b01 && axi_arcache == 4'b0011 &&
                   axi_arprot == 3'b000);

  a_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !tag_busy[axi_arid]);

  // The memory model owns this one, a beat of a tag that is not in flight
  a_r_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> tag_busy[axi_rid]);

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=> axi_awvalid);

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready |=> $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot}
  ));

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> axi_awlen < 8'd16);

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_awvalid |-> aw_page_end < MS_DMA_AXLEN_W'(PAGE_BEATS));

  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_awvalid |-> axi_awaddr[MS_DMA_BYTE_W-1:0] == '0);

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |->
                   axi_awid == '0 && axi_awsize == 3'd5 && axi_awburst == 2'b01 &&
                   axi_awcache == 4'b0011 && axi_awprot == 3'b000);

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid);

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready |=> $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ));

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> aw_waiting != '0);

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid && aw_waiting != '0 |->
                   axi_wlast == (w_beat == aw_len_fifo[aw_rd_ptr]));

  a_writes_open :
  assert property (@(posedge clk) disable iff (!rst_n) writes_open <= OPEN_W'(WRITES_MAX));

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> writes_open != '0);

  // --------------------------------------------------------------------------
  // Vector runs
  // --------------------------------------------------------------------------
  // The halves are filled in rotation. A half whose record went to the
  // drainer stays open until every one of its runs has been handed over, and
  // the next record may come while the other half is still open.
  logic                  vec_fill_half;
  logic [           1:0] vec_open;
  logic [MS_SYMBOLS-1:0] vec_handed     [2];
  logic [MS_SYMBOLS-1:0] vec_handed_next[2];
  logic [MS_SYMBOLS-1:0] vec_run_done   [2];

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      vec_run_done[half] = (dma_vec_run_half == half[0]) ? dma_vec_run_done : '0;
      vec_handed_next[half] = ((dma_vec_fill_done && vec_fill_half == half[0]) ? '0 :
                               vec_handed[half]) | vec_run_done[half];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_fill_half <= 1'b0;
      vec_open      <= '0;
      vec_handed    <= '{default: '0};
    end else begin
      if (dma_vec_fill_done) begin
        vec_fill_half <= ~vec_fill_half;
      end
      for (int half = 0; half < 2; half++) begin
        if ((dma_vec_fill_done && vec_fill_half == half[0]) || vec_open[half]) begin
          vec_open[half]   <= !(&vec_handed_next[half]);
          vec_handed[half] <= vec_handed_next[half];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tile ownership
  // --------------------------------------------------------------------------
  // A vector run is the filler's until its handover, also after the half's
  // record went to the drainer
  a_vec_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) |dma_vec_wr_en |->
                   (vec_open[dma_vec_wr_half] ? !vec_handed[dma_vec_wr_half][dma_vec_wr_sym] :
                                                tile_vec_fill_ready) &&
                   !vec_run_done[dma_vec_wr_half][dma_vec_wr_sym]);

  a_vec_sym_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   |dma_vec_wr_en |-> dma_vec_wr_sym < MS_SYM_W'(MS_SYMBOLS));

  a_run_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   |dma_vec_run_done |-> vec_open[dma_vec_run_half]);

  a_run_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (dma_vec_run_done & vec_handed[dma_vec_run_half]) == '0);

  a_vec_fill_after_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_vec_fill_done |-> !vec_open[vec_fill_half]);

  // Every bank write stays inside its half
  generate
    for (genvar bank = 0; bank < MS_BANKS; bank++) begin : g_rows
      a_vec_row_range :
      assert property (@(posedge clk) disable iff (!rst_n) dma_vec_wr_en[bank] |->
                       dma_vec_wr_row[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W] < MS_VEC_ROW_W'(MS_VEC_ROWS));

      a_chn_row_range :
      assert property (@(posedge clk) disable iff (!rst_n) dma_chn_wr_en[bank] |->
                       dma_chn_wr_row[bank*MS_CHN_ROW_W+:MS_CHN_ROW_W] < MS_CHN_ROW_W'(MS_CHN_ROWS));
    end
  endgenerate

  a_chn_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) |dma_chn_wr_en |-> tile_chn_fill_ready);

  a_vec_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dma_vec_fill_done |-> tile_vec_fill_ready);

  a_chn_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) dma_chn_fill_done |-> tile_chn_fill_ready);

  a_vec_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dma_vec_fill_done |=> !dma_vec_fill_done);

  a_chn_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) dma_chn_fill_done |=> !dma_chn_fill_done);

  // --------------------------------------------------------------------------
  // Error port
  // --------------------------------------------------------------------------
  a_err_code :
  assert property (@(posedge clk) disable iff (!rst_n) dma_err_valid |->
                   dma_err_code == 3'd1 || dma_err_code == 3'd2);

  // --------------------------------------------------------------------------
  // Beat streams from ms_pack and ms_rot
  // --------------------------------------------------------------------------
  // These hold the senders to the run format the burst assembly relies on
  a_llr_first :
  assert property (@(posedge clk) disable iff (!rst_n) pack_wr_valid && !pack_wr_end |->
                   pack_wr_first == !llr_open);

  a_llr_next :
  assert property (@(posedge clk) disable iff (!rst_n) pack_wr_valid && !pack_wr_end && llr_open |->
                   pack_wr_addr[MS_AXI_AW-1:MS_DMA_BYTE_W] == llr_next);

  a_llr_end_closed :
  assert property (@(posedge clk) disable iff (!rst_n) pack_wr_valid && pack_wr_end |-> !llr_open);

  a_spill_first :
  assert property (@(posedge clk) disable iff (!rst_n) rot_spill_valid && !rot_spill_end |->
                   rot_spill_first == !spill_open);

  a_spill_next :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rot_spill_valid && !rot_spill_end && spill_open |->
                   rot_spill_addr[MS_AXI_AW-1:MS_DMA_BYTE_W] == spill_next);

  a_spill_end_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rot_spill_valid && rot_spill_end |-> !spill_open);

  a_spill_tied :
  assert property (@(posedge clk) disable iff (!rst_n) ITERATIVE == 0 |-> !dma_spill_ready);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_tags_full :
  cover property (@(posedge clk) disable iff (!rst_n) &tag_busy);

  c_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready);

  c_writes_full :
  cover property (@(posedge clk) disable iff (!rst_n) writes_open == OPEN_W'(WRITES_MAX));

  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) dma_err_valid && dma_err_code == 3'd1);

  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) dma_err_valid && dma_err_code == 3'd2);

  c_runs_together :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(dma_vec_run_done));

  // A run handed over while an earlier run of its half is still filling
  logic run_overtakes;

  always_comb begin
    run_overtakes = 1'b0;
    for (int late = 1; late < MS_SYMBOLS; late++) begin
      for (int early = 0; early < late; early++) begin
        if (dma_vec_run_done[late] && !vec_handed[dma_vec_run_half][early] &&
            !dma_vec_run_done[early]) begin
          run_overtakes = 1'b1;
        end
      end
    end
  end

  c_run_overtakes :
  cover property (@(posedge clk) disable iff (!rst_n) vec_open[dma_vec_run_half] && run_overtakes);

  // The next half's record while runs of the other half are still open
  c_fill_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) dma_vec_fill_done && vec_open[~vec_fill_half]);

endmodule

bind ms_dma ms_dma_checker #(
    .ITERATIVE(ITERATIVE)
) u_ms_dma_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .axi_awid           (axi_awid),
    .axi_awaddr         (axi_awaddr),
    .axi_awlen          (axi_awlen),
    .axi_awsize         (axi_awsize),
    .axi_awburst        (axi_awburst),
    .axi_awcache        (axi_awcache),
    .axi_awprot         (axi_awprot),
    .axi_awvalid        (axi_awvalid),
    .axi_awready        (axi_awready),
    .axi_wdata          (axi_wdata),
    .axi_wstrb          (axi_wstrb),
    .axi_wlast          (axi_wlast),
    .axi_wvalid         (axi_wvalid),
    .axi_wready         (axi_wready),
    .axi_bvalid         (axi_bvalid),
    .axi_bready         (axi_bready),
    .axi_arid           (axi_arid),
    .axi_araddr         (axi_araddr),
    .axi_arlen          (axi_arlen),
    .axi_arsize         (axi_arsize),
    .axi_arburst        (axi_arburst),
    .axi_arcache        (axi_arcache),
    .axi_arprot         (axi_arprot),
    .axi_arvalid        (axi_arvalid),
    .axi_arready        (axi_arready),
    .axi_rid            (axi_rid),
    .axi_rlast          (axi_rlast),
    .axi_rvalid         (axi_rvalid),
    .axi_rready         (axi_rready),
    .jobq_tile_valid    (jobq_tile_valid),
    .dma_tile_ready     (dma_tile_ready),
    .jobq_fetch_valid   (jobq_fetch_valid),
    .dma_fetch_ready    (dma_fetch_ready),
    .jobq_cmpl_valid    (jobq_cmpl_valid),
    .dma_cmpl_ready     (dma_cmpl_ready),
    .pack_wr_valid      (pack_wr_valid),
    .dma_wr_ready       (dma_wr_ready),
    .pack_wr_end        (pack_wr_end),
    .pack_wr_first      (pack_wr_first),
    .pack_wr_last       (pack_wr_last),
    .pack_wr_addr       (pack_wr_addr),
    .rot_spill_valid    (rot_spill_valid),
    .dma_spill_ready    (dma_spill_ready),
    .rot_spill_end      (rot_spill_end),
    .rot_spill_first    (rot_spill_first),
    .rot_spill_last     (rot_spill_last),
    .rot_spill_addr     (rot_spill_addr),
    .dma_vec_wr_en      (dma_vec_wr_en),
    .dma_vec_wr_half    (dma_vec_wr_half),
    .dma_vec_wr_row     (dma_vec_wr_row),
    .dma_vec_wr_sym     (dma_vec_wr_sym),
    .dma_chn_wr_en      (dma_chn_wr_en),
    .dma_chn_wr_row     (dma_chn_wr_row),
    .tile_vec_fill_ready(tile_vec_fill_ready),
    .dma_vec_fill_done  (dma_vec_fill_done),
    .dma_vec_run_done   (dma_vec_run_done),
    .dma_vec_run_half   (dma_vec_run_half),
    .tile_chn_fill_ready(tile_chn_fill_ready),
    .dma_chn_fill_done  (dma_chn_fill_done),
    .dma_desc_valid     (dma_desc_valid),
    .dma_err_valid      (dma_err_valid),
    .dma_err_code       (dma_err_code),
    .dma_end_valid      (dma_end_valid),
    .dma_cmpl_done      (dma_cmpl_done)
);

// ============================================================================
// Run handover against the bursts of each run
// ============================================================================
module ms_dma_run_checker (
    clk,
    rst_n,
    vec_grant,
    vec_half,
    vec_sym,
    vec_done,
    done_half,
    done_sym,
    run_done,
    run_half
);

  `include "ms_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic vec_grant;
  input logic vec_half;
  input logic [MS_SYM_W-1:0] vec_sym;
  input logic vec_done;
  input logic done_half;
  input logic [MS_SYM_W-1:0] done_sym;
  input logic [MS_SYMBOLS-1:0] run_done;
  input logic run_half;

  localparam int COUNT_W = $clog2(MS_READ_TAGS + 1);

  // Bursts in flight by half and run, since two tiles can be in flight
  logic [COUNT_W-1:0] in_flight[2][MS_SYMBOLS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '{default: '0};
    end else begin
      for (int half = 0; half < 2; half++) begin
        for (int run = 0; run < MS_SYMBOLS; run++) begin
          in_flight[half][run] <= in_flight[half][run] +
              COUNT_W'(vec_grant && vec_half == half[0] && vec_sym == MS_SYM_W'(run)) -
              COUNT_W'(vec_done && done_half == half[0] && done_sym == MS_SYM_W'(run));
        end
      end
    end
  end

  a_burst_sym_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   vec_grant |-> vec_sym < MS_SYM_W'(MS_SYMBOLS));

  a_burst_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   vec_done |-> in_flight[done_half][done_sym] != '0);

  generate
    for (genvar run = 0; run < MS_SYMBOLS; run++) begin : g_run
      a_run_returned :
      assert property (@(posedge clk) disable iff (!rst_n)
                       run_done[run] |-> in_flight[run_half][run] == '0);
    end
  endgenerate

endmodule

bind ms_dma_rd ms_dma_run_checker u_ms_dma_run_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .vec_grant(rd_grant[2]),
    .vec_half (rd_vec_half),
    .vec_sym  (rd_vec_sym),
    .vec_done (rd_vec_done),
    .done_half(rd_burst_half),
    .done_sym (rd_burst_sym),
    .run_done (dma_vec_run_done),
    .run_half (dma_vec_run_half)
);

// ============================================================================
// Vector halves of the run handover
// ============================================================================
module ms_dma_runs_checker (
    clk,
    rst_n,
    start,
    start_half,
    runs_active
);

  input logic clk;
  input logic rst_n;
  input logic start;
  input logic start_half;
  input logic [1:0] runs_active;

  // A tile takes only a half whose runs have all been handed over
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !runs_active[start_half]);

  c_both_active :
  cover property (@(posedge clk) disable iff (!rst_n) &runs_active);

endmodule

bind ms_dma_runs ms_dma_runs_checker u_ms_dma_runs_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (start),
    .start_half (start_half),
    .runs_active(runs_active)
);
