// ============================================================================
// ms_top.v : unit wiring, reset release and build options
// ============================================================================

module ms_top #(
    parameter ITERATIVE = 0
) (
    input wire clk,
    input wire rst_n,

    // APB4 registers
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,

    // AXI4 write
    output wire [  4:0] axi_awid,
    output wire [ 39:0] axi_awaddr,
    output wire [  7:0] axi_awlen,
    output wire [  2:0] axi_awsize,
    output wire [  1:0] axi_awburst,
    output wire [  3:0] axi_awcache,
    output wire [  2:0] axi_awprot,
    output wire         axi_awvalid,
    input  wire         axi_awready,
    output wire [255:0] axi_wdata,
    output wire [ 31:0] axi_wstrb,
    output wire         axi_wlast,
    output wire         axi_wvalid,
    input  wire         axi_wready,
    input  wire [  4:0] axi_bid,
    input  wire [  1:0] axi_bresp,
    input  wire         axi_bvalid,
    output wire         axi_bready,

    // AXI4 read
    output wire [  4:0] axi_arid,
    output wire [ 39:0] axi_araddr,
    output wire [  7:0] axi_arlen,
    output wire [  2:0] axi_arsize,
    output wire [  1:0] axi_arburst,
    output wire [  3:0] axi_arcache,
    output wire [  2:0] axi_arprot,
    output wire         axi_arvalid,
    input  wire         axi_arready,
    input  wire [  4:0] axi_rid,
    input  wire [255:0] axi_rdata,
    input  wire [  1:0] axi_rresp,
    input  wire         axi_rlast,
    input  wire         axi_rvalid,
    output wire         axi_rready,

    // A-priori LLR stream
    input  wire        apri_tvalid,
    output wire        apri_tready,
    input  wire [63:0] apri_tdata,
    input  wire        apri_tlast,

    // Extrinsic LLR stream
    output wire        extr_tvalid,
    input  wire        extr_tready,
    output wire [63:0] extr_tdata,
    output wire        extr_tlast,

    output wire irq
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Reset release
  // --------------------------------------------------------------------------
  wire top_rst_n;

  ms_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (top_rst_n)
  );

  // --------------------------------------------------------------------------
  // Nets, by driving unit
  // --------------------------------------------------------------------------
  // ms_regs
  wire [                MS_RINGS*MS_AXI_AW-1:0] regs_ring_base;
  wire [       MS_RINGS*MS_TOP_RING_SIZE_W-1:0] regs_ring_size;
  wire [                MS_RINGS*MS_AXI_AW-1:0] regs_ring_cmpl;
  wire [        MS_RINGS*MS_TOP_RING_IDX_W-1:0] regs_ring_prod;
  wire [                          MS_RINGS-1:0] regs_ring_enable;
  wire [           MS_RINGS*MS_RC_WEIGHT_W-1:0] regs_ring_weight;
  wire [                          MS_RINGS-1:0] regs_ring_abort;
  wire [                MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  wire [                          MS_SLOTS-1:0] regs_slot_valid;
  wire [                          MS_SLOTS-1:0] regs_slot_kill;
  wire [                MS_SLOTS*MS_RING_W-1:0] regs_slot_ring;
  wire [        MS_SLOTS*MS_TOP_RING_IDX_W-1:0] regs_slot_index;
  wire [          MS_SLOTS*MS_TOP_STATUS_W-1:0] regs_slot_status;
  wire [                MS_SLOTS*MS_AXI_AW-1:0] regs_slot_err_addr;
  wire [            MS_SLOTS*MS_DMA_RESP_W-1:0] regs_slot_err_resp;

  // ms_jobq
  wire [        MS_RINGS*MS_TOP_RING_IDX_W-1:0] jobq_ring_fetch;
  wire [        MS_RINGS*MS_TOP_RING_IDX_W-1:0] jobq_ring_done;
  wire [                          MS_RINGS-1:0] jobq_ring_busy;
  wire [                          MS_RINGS-1:0] jobq_ring_aborting;
  wire [                          MS_RINGS-1:0] jobq_ring_abort_done;
  wire [                          MS_RINGS-1:0] jobq_ring_done_irq;
  wire                                          jobq_start_valid;
  wire [                          MS_TAG_W-1:0] jobq_start_slot;
  wire [                         MS_RING_W-1:0] jobq_start_ring;
  wire [                 MS_TOP_RING_IDX_W-1:0] jobq_start_index;
  wire [                         MS_DESC_W-1:0] jobq_start_desc;
  wire [                   MS_TOP_STATUS_W-1:0] jobq_start_status;
  wire [                          MS_SLOTS-1:0] jobq_slot_kill;
  wire [                          MS_SLOTS-1:0] jobq_slot_free;
  wire                                          jobq_fetch_err_valid;
  wire [                         MS_RING_W-1:0] jobq_fetch_err_ring;
  wire [                         MS_AXI_AW-1:0] jobq_fetch_err_addr;
  wire [                     MS_DMA_RESP_W-1:0] jobq_fetch_err_resp;
  wire                                          jobq_cmpl_err_valid;
  wire [                          MS_TAG_W-1:0] jobq_cmpl_err_slot;
  wire [                         MS_AXI_AW-1:0] jobq_cmpl_err_addr;
  wire [                     MS_DMA_RESP_W-1:0] jobq_cmpl_err_resp;
  wire                                          jobq_fetch_valid;
  wire [                         MS_AXI_AW-1:0] jobq_fetch_addr;
  wire [                          MS_TAG_W-1:0] jobq_fetch_entry;
  wire                                          jobq_tile_valid;
  wire [                        MS_TINFO_W-1:0] jobq_tile_info;
  wire                                          jobq_cmpl_valid;
  wire [                         MS_AXI_AW-1:0] jobq_cmpl_addr;
  wire [                         MS_CMPL_W-1:0] jobq_cmpl_data;

  // ms_dma
  wire                                          dma_fetch_ready;
  wire                                          dma_desc_valid;
  wire [                          MS_TAG_W-1:0] dma_desc_entry;
  wire                                          dma_desc_beat;
  wire [                         MS_AXI_DW-1:0] dma_desc_data;
  wire [                     MS_DMA_RESP_W-1:0] dma_desc_resp;
  wire                                          dma_tile_ready;
  wire                                          dma_cmpl_ready;
  wire                                          dma_cmpl_done;
  wire [                     MS_DMA_RESP_W-1:0] dma_cmpl_resp;
  wire                                          dma_end_valid;
  wire [                          MS_TAG_W-1:0] dma_end_tag;
  wire [                    MS_DMA_STATS_W-1:0] dma_end_stats;
  wire [                          MS_SLOTS-1:0] dma_wr_busy;
  wire [                          MS_SLOTS-1:0] dma_rd_busy;
  wire [                          MS_BANKS-1:0] dma_vec_wr_en;
  wire                                          dma_vec_wr_half;
  wire [             MS_BANKS*MS_VEC_ROW_W-1:0] dma_vec_wr_row;
  wire [               MS_BANKS*MS_BANK_DW-1:0] dma_vec_wr_data;
  wire [                          MS_SYM_W-1:0] dma_vec_wr_sym;
  wire [                          MS_BANKS-1:0] dma_chn_wr_en;
  wire                                          dma_chn_wr_half;
  wire [             MS_BANKS*MS_CHN_ROW_W-1:0] dma_chn_wr_row;
  wire [               MS_BANKS*MS_BANK_DW-1:0] dma_chn_wr_data;
  wire                                          dma_vec_fill_done;
  wire [                        MS_TINFO_W-1:0] dma_vec_fill_info;
  wire [                        MS_SYMBOLS-1:0] dma_vec_run_done;
  wire                                          dma_vec_run_half;
  wire                                          dma_chn_fill_done;
  wire [                        MS_TINFO_W-1:0] dma_chn_fill_info;
  wire                                          dma_wr_ready;
  wire                                          dma_spill_ready;
  wire                                          dma_err_valid;
  wire [                 MS_DMA_ERR_CODE_W-1:0] dma_err_code;
  wire [                          MS_TAG_W-1:0] dma_err_tag;
  wire [                         MS_AXI_AW-1:0] dma_err_addr;
  wire [                     MS_DMA_RESP_W-1:0] dma_err_resp;

  // ms_tile
  wire                                          tile_vec_fill_ready;
  wire                                          tile_vec_drain_valid;
  wire [                        MS_TINFO_W-1:0] tile_vec_drain_info;
  wire [                        MS_SYMBOLS-1:0] tile_vec_run_full;
  wire [               MS_BANKS*MS_BANK_DW-1:0] tile_vec_rd_data;
  wire                                          tile_chn_fill_ready;
  wire                                          tile_chn_drain_valid;
  wire [                        MS_TINFO_W-1:0] tile_chn_drain_info;
  wire [               MS_BANKS*MS_BANK_DW-1:0] tile_chn_rd_data;
  wire                                          tile_dec_fill_ready;
  wire                                          tile_dec_drain_valid;
  wire [                        MS_TINFO_W-1:0] tile_dec_drain_info;
  wire [                         MS_PART_W-1:0] tile_dec_drain_part;
  wire [                    MS_DEC_COUNT_W-1:0] tile_dec_freed;
  wire [                      MS_QH_READ_W-1:0] tile_q_rd_data;
  wire [                        MS_RREC8_W-1:0] tile_r_rd_data;

  // ms_sqrd
  wire                                          sqrd_chn_rd_en;
  wire                                          sqrd_chn_rd_half;
  wire [             MS_BANKS*MS_CHN_ROW_W-1:0] sqrd_chn_rd_row;
  wire                                          sqrd_chn_drain_done;
  wire                                          sqrd_q_wr_en;
  wire [                         MS_PART_W-1:0] sqrd_q_wr_part;
  wire [                $clog2(MS_QH_ROWS)-1:0] sqrd_q_wr_addr;
  wire [                           MS_QH_W-1:0] sqrd_q_wr_data;
  wire                                          sqrd_r_wr_en;
  wire [                         MS_PART_W-1:0] sqrd_r_wr_part;
  wire [            $clog2(MS_SUBCARRIERS)-1:0] sqrd_r_wr_addr;
  wire [                         MS_RREC_W-1:0] sqrd_r_wr_data;
  wire                                          sqrd_dec_fill_take;
  wire [                    MS_DEC_COUNT_W-1:0] sqrd_dec_fill_count;
  wire                                          sqrd_dec_fill_done;
  wire [                        MS_TINFO_W-1:0] sqrd_dec_fill_info;

  // ms_rot
  wire                                          rot_vec_drain_done;
  wire                                          rot_vec_rd_en;
  wire                                          rot_vec_rd_half;
  wire [             MS_BANKS*MS_VEC_ROW_W-1:0] rot_vec_rd_row;
  wire [                          MS_SYM_W-1:0] rot_vec_rd_sym;
  wire                                          rot_dec_drain_done;
  wire [                  MS_QH_READ_PARTS-1:0] rot_q_rd_en;
  wire [                         MS_PART_W-1:0] rot_q_rd_part;
  wire [                $clog2(MS_QH_ROWS)-1:0] rot_q_rd_addr;
  wire [                     MS_RREC_PARTS-1:0] rot_r_rd_en;
  wire [                         MS_PART_W-1:0] rot_r_rd_part;
  wire [            $clog2(MS_SUBCARRIERS)-1:0] rot_r_rd_addr;
  wire                                          rot_vec_valid;
  wire                                          rot_vec_marker;
  wire [                        MS_TINFO_W-1:0] rot_vec_info;
  wire [                      MS_VEC_IDX_W-1:0] rot_vec_index;
  wire [                         MS_PASS_W-1:0] rot_vec_pass;
  wire                                          rot_vec_pass_last;
  wire [             MS_MAX_LEVELS*MS_YP_W-1:0] rot_vec_y;
  wire [                        MS_RREC8_W-1:0] rot_vec_r;
  wire                                          rot_spill_valid;
  wire                                          rot_spill_end;
  wire                                          rot_spill_first;
  wire                                          rot_spill_last;
  wire [                          MS_TAG_W-1:0] rot_spill_tag;
  wire [                         MS_AXI_AW-1:0] rot_spill_addr;
  wire [                         MS_AXI_DW-1:0] rot_spill_data;
  wire [                         MS_AXI_SW-1:0] rot_spill_strb;
  wire [                    MS_DMA_STATS_W-1:0] rot_spill_stats;
  wire                                          rot_apri_next;

  // ms_span
  wire                                          span_leaf_valid;
  wire [                   MS_SPAN_GROUP_W-1:0] span_leaf_group;
  wire [MS_LANES*MS_HALF_LEVELS*MS_SYM_X_W-1:0] span_leaf_x;
  wire [                MS_LANES*MS_DIST_W-1:0] span_leaf_dist;
  wire [                          MS_LANES-1:0] span_leaf_ok;
  wire                                          span_vec_marker;
  wire                                          span_vec_joined;
  wire [                        MS_TINFO_W-1:0] span_vec_info;
  wire [                      MS_VEC_IDX_W-1:0] span_vec_index;
  wire [                         MS_PASS_W-1:0] span_vec_pass;
  wire                                          span_vec_pass_last;
  wire [                        MS_VSIDE_W-1:0] span_vec_side;

  // ms_llr
  wire                                          llr_vec_valid;
  wire                                          llr_vec_marker;
  wire [                        MS_TINFO_W-1:0] llr_vec_info;
  wire [                      MS_VEC_IDX_W-1:0] llr_vec_index;
  wire [                     MS_PACK_LLR_W-1:0] llr_vec_llr;
  wire [                      MS_PACK_BITS-1:0] llr_vec_clip;
  wire [                      MS_PACK_BITS-1:0] llr_vec_miss;
  wire [                   MS_VSIDE_PERM_W-1:0] llr_vec_perm;
  wire                                          llr_frame_err_valid;
  wire [                          MS_TAG_W-1:0] llr_frame_err_tag;
  wire [                     MS_PACK_LLR_W-1:0] apri_vec_llr;
  wire [                          MS_SLOTS-1:0] llr_apri_busy;
  wire [                      MS_VEC_IDX_W-1:0] llr_apri_avail;

  // ms_pack
  wire                                          pack_credit;
  wire                                          pack_wr_valid;
  wire                                          pack_wr_end;
  wire                                          pack_wr_first;
  wire                                          pack_wr_last;
  wire [                          MS_TAG_W-1:0] pack_wr_tag;
  wire [                         MS_AXI_AW-1:0] pack_wr_addr;
  wire [                         MS_AXI_DW-1:0] pack_wr_data;
  wire [                         MS_AXI_SW-1:0] pack_wr_strb;
  wire [                    MS_DMA_STATS_W-1:0] pack_wr_stats;

  // --------------------------------------------------------------------------
  // Registers and job slots
  // --------------------------------------------------------------------------
  ms_regs #(
      .ITERATIVE(ITERATIVE)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .regs_ring_base      (regs_ring_base),
      .regs_ring_size      (regs_ring_size),
      .regs_ring_cmpl      (regs_ring_cmpl),
      .regs_ring_prod      (regs_ring_prod),
      .regs_ring_enable    (regs_ring_enable),
      .regs_ring_weight    (regs_ring_weight),
      .regs_ring_abort     (regs_ring_abort),
      .jobq_ring_fetch     (jobq_ring_fetch),
      .jobq_ring_done      (jobq_ring_done),
      .jobq_ring_busy      (jobq_ring_busy),
      .jobq_ring_aborting  (jobq_ring_aborting),
      .jobq_ring_abort_done(jobq_ring_abort_done),
      .jobq_ring_done_irq  (jobq_ring_done_irq),
      .jobq_start_valid    (jobq_start_valid),
      .jobq_start_slot     (jobq_start_slot),
      .jobq_start_ring     (jobq_start_ring),
      .jobq_start_index    (jobq_start_index),
      .jobq_start_desc     (jobq_start_desc),
      .jobq_start_status   (jobq_start_status),
      .jobq_slot_kill      (jobq_slot_kill),
      .jobq_slot_free      (jobq_slot_free),
      .jobq_fetch_err_valid(jobq_fetch_err_valid),
      .jobq_fetch_err_ring (jobq_fetch_err_ring),
      .jobq_fetch_err_addr (jobq_fetch_err_addr),
      .jobq_fetch_err_resp (jobq_fetch_err_resp),
      .jobq_cmpl_err_valid (jobq_cmpl_err_valid),
      .jobq_cmpl_err_slot  (jobq_cmpl_err_slot),
      .jobq_cmpl_err_addr  (jobq_cmpl_err_addr),
      .jobq_cmpl_err_resp  (jobq_cmpl_err_resp),
      .dma_err_valid       (dma_err_valid),
      .dma_err_code        (dma_err_code),
      .dma_err_tag         (dma_err_tag),
      .dma_err_addr        (dma_err_addr),
      .dma_err_resp        (dma_err_resp),
      .llr_frame_err_valid (llr_frame_err_valid),
      .llr_frame_err_tag   (llr_frame_err_tag),
      .regs_slot_desc      (regs_slot_desc),
      .regs_slot_valid     (regs_slot_valid),
      .regs_slot_kill      (regs_slot_kill),
      .regs_slot_ring      (regs_slot_ring),
      .regs_slot_index     (regs_slot_index),
      .regs_slot_status    (regs_slot_status),
      .regs_slot_err_addr  (regs_slot_err_addr),
      .regs_slot_err_resp  (regs_slot_err_resp)
  );

  // --------------------------------------------------------------------------
  // Rings and completions
  // --------------------------------------------------------------------------
  ms_jobq #(
      .ITERATIVE(ITERATIVE)
  ) u_jobq (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .regs_ring_base      (regs_ring_base),
      .regs_ring_size      (regs_ring_size),
      .regs_ring_cmpl      (regs_ring_cmpl),
      .regs_ring_prod      (regs_ring_prod),
      .regs_ring_enable    (regs_ring_enable),
      .regs_ring_weight    (regs_ring_weight),
      .regs_ring_abort     (regs_ring_abort),
      .regs_slot_desc      (regs_slot_desc),
      .regs_slot_valid     (regs_slot_valid),
      .regs_slot_kill      (regs_slot_kill),
      .regs_slot_ring      (regs_slot_ring),
      .regs_slot_index     (regs_slot_index),
      .regs_slot_status    (regs_slot_status),
      .regs_slot_err_addr  (regs_slot_err_addr),
      .regs_slot_err_resp  (regs_slot_err_resp),
      .jobq_ring_fetch     (jobq_ring_fetch),
      .jobq_ring_done      (jobq_ring_done),
      .jobq_ring_busy      (jobq_ring_busy),
      .jobq_ring_aborting  (jobq_ring_aborting),
      .jobq_ring_abort_done(jobq_ring_abort_done),
      .jobq_ring_done_irq  (jobq_ring_done_irq),
      .jobq_start_valid    (jobq_start_valid),
      .jobq_start_slot     (jobq_start_slot),
      .jobq_start_ring     (jobq_start_ring),
      .jobq_start_index    (jobq_start_index),
      .jobq_start_desc     (jobq_start_desc),
      .jobq_start_status   (jobq_start_status),
      .jobq_slot_kill      (jobq_slot_kill),
      .jobq_slot_free      (jobq_slot_free),
      .jobq_fetch_err_valid(jobq_fetch_err_valid),
      .jobq_fetch_err_ring (jobq_fetch_err_ring),
      .jobq_fetch_err_addr (jobq_fetch_err_addr),
      .jobq_fetch_err_resp (jobq_fetch_err_resp),
      .jobq_cmpl_err_valid (jobq_cmpl_err_valid),
      .jobq_cmpl_err_slot  (jobq_cmpl_err_slot),
      .jobq_cmpl_err_addr  (jobq_cmpl_err_addr),
      .jobq_cmpl_err_resp  (jobq_cmpl_err_resp),
      .jobq_fetch_valid    (jobq_fetch_valid),
      .dma_fetch_ready     (dma_fetch_ready),
      .jobq_fetch_addr     (jobq_fetch_addr),
      .jobq_fetch_entry    (jobq_fetch_entry),
      .dma_desc_valid      (dma_desc_valid),
      .dma_desc_entry      (dma_desc_entry),
      .dma_desc_beat       (dma_desc_beat),
      .dma_desc_data       (dma_desc_data),
      .dma_desc_resp       (dma_desc_resp),
      .jobq_tile_valid     (jobq_tile_valid),
      .dma_tile_ready      (dma_tile_ready),
      .jobq_tile_info      (jobq_tile_info),
      .jobq_cmpl_valid     (jobq_cmpl_valid),
      .dma_cmpl_ready      (dma_cmpl_ready),
      .jobq_cmpl_addr      (jobq_cmpl_addr),
      .jobq_cmpl_data      (jobq_cmpl_data),
      .dma_cmpl_done       (dma_cmpl_done),
      .dma_cmpl_resp       (dma_cmpl_resp),
      .dma_end_valid       (dma_end_valid),
      .dma_end_tag         (dma_end_tag),
      .dma_end_stats       (dma_end_stats),
      .dma_wr_busy         (dma_wr_busy),
      .dma_rd_busy         (dma_rd_busy),
      .llr_apri_busy       (llr_apri_busy)
  );

  // --------------------------------------------------------------------------
  // AXI4 master
  // --------------------------------------------------------------------------
  ms_dma #(
      .ITERATIVE(ITERATIVE)
  ) u_dma (
      .clk                (clk),
      .rst_n              (top_rst_n),
      .regs_slot_desc     (regs_slot_desc),
      .regs_slot_kill     (regs_slot_kill),
      .jobq_fetch_valid   (jobq_fetch_valid),
      .dma_fetch_ready    (dma_fetch_ready),
      .jobq_fetch_addr    (jobq_fetch_addr),
      .jobq_fetch_entry   (jobq_fetch_entry),
      .dma_desc_valid     (dma_desc_valid),
      .dma_desc_entry     (dma_desc_entry),
      .dma_desc_beat      (dma_desc_beat),
      .dma_desc_data      (dma_desc_data),
      .dma_desc_resp      (dma_desc_resp),
      .jobq_tile_valid    (jobq_tile_valid),
      .dma_tile_ready     (dma_tile_ready),
      .jobq_tile_info     (jobq_tile_info),
      .jobq_cmpl_valid    (jobq_cmpl_valid),
      .dma_cmpl_ready     (dma_cmpl_ready),
      .jobq_cmpl_addr     (jobq_cmpl_addr),
      .jobq_cmpl_data     (jobq_cmpl_data),
      .dma_cmpl_done      (dma_cmpl_done),
      .dma_cmpl_resp      (dma_cmpl_resp),
      .dma_end_valid      (dma_end_valid),
      .dma_end_tag        (dma_end_tag),
      .dma_end_stats      (dma_end_stats),
      .dma_wr_busy        (dma_wr_busy),
      .dma_rd_busy        (dma_rd_busy),
      .dma_vec_wr_en      (dma_vec_wr_en),
      .dma_vec_wr_half    (dma_vec_wr_half),
      .dma_vec_wr_row     (dma_vec_wr_row),
      .dma_vec_wr_data    (dma_vec_wr_data),
      .dma_vec_wr_sym     (dma_vec_wr_sym),
      .dma_chn_wr_en      (dma_chn_wr_en),
      .dma_chn_wr_half    (dma_chn_wr_half),
      .dma_chn_wr_row     (dma_chn_wr_row),
      .dma_chn_wr_data    (dma_chn_wr_data),
      .tile_vec_fill_ready(tile_vec_fill_ready),
      .dma_vec_fill_done  (dma_vec_fill_done),
      .dma_vec_fill_info  (dma_vec_fill_info),
      .dma_vec_run_done   (dma_vec_run_done),
      .dma_vec_run_half   (dma_vec_run_half),
      .tile_chn_fill_ready(tile_chn_fill_ready),
      .dma_chn_fill_done  (dma_chn_fill_done),
      .dma_chn_fill_info  (dma_chn_fill_info),
      .pack_wr_valid      (pack_wr_valid),
      .dma_wr_ready       (dma_wr_ready),
      .pack_wr_end        (pack_wr_end),
      .pack_wr_first      (pack_wr_first),
      .pack_wr_last       (pack_wr_last),
      .pack_wr_tag        (pack_wr_tag),
      .pack_wr_addr       (pack_wr_addr),
      .pack_wr_data       (pack_wr_data),
      .pack_wr_strb       (pack_wr_strb),
      .pack_wr_stats      (pack_wr_stats),
      .rot_spill_valid    (rot_spill_valid),
      .dma_spill_ready    (dma_spill_ready),
      .rot_spill_end      (rot_spill_end),
      .rot_spill_first    (rot_spill_first),
      .rot_spill_last     (rot_spill_last),
      .rot_spill_tag      (rot_spill_tag),
      .rot_spill_addr     (rot_spill_addr),
      .rot_spill_data     (rot_spill_data),
      .rot_spill_strb     (rot_spill_strb),
      .rot_spill_stats    (rot_spill_stats),
      .dma_err_valid      (dma_err_valid),
      .dma_err_code       (dma_err_code),
      .dma_err_tag        (dma_err_tag),
      .dma_err_addr       (dma_err_addr),
      .dma_err_resp       (dma_err_resp),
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
      .axi_bid            (axi_bid),
      .axi_bresp          (axi_bresp),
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
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready)
  );

  // --------------------------------------------------------------------------
  // Tile stores
  // --------------------------------------------------------------------------
  ms_tile u_tile (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .dma_vec_wr_en       (dma_vec_wr_en),
      .dma_vec_wr_half     (dma_vec_wr_half),
      .dma_vec_wr_row      (dma_vec_wr_row),
      .dma_vec_wr_data     (dma_vec_wr_data),
      .dma_vec_wr_sym      (dma_vec_wr_sym),
      .tile_vec_fill_ready (tile_vec_fill_ready),
      .dma_vec_fill_done   (dma_vec_fill_done),
      .dma_vec_fill_info   (dma_vec_fill_info),
      .dma_vec_run_done    (dma_vec_run_done),
      .dma_vec_run_half    (dma_vec_run_half),
      .rot_vec_rd_en       (rot_vec_rd_en),
      .rot_vec_rd_half     (rot_vec_rd_half),
      .rot_vec_rd_row      (rot_vec_rd_row),
      .rot_vec_rd_sym      (rot_vec_rd_sym),
      .tile_vec_rd_data    (tile_vec_rd_data),
      .tile_vec_drain_valid(tile_vec_drain_valid),
      .tile_vec_drain_info (tile_vec_drain_info),
      .tile_vec_run_full   (tile_vec_run_full),
      .rot_vec_drain_done  (rot_vec_drain_done),
      .dma_chn_wr_en       (dma_chn_wr_en),
      .dma_chn_wr_half     (dma_chn_wr_half),
      .dma_chn_wr_row      (dma_chn_wr_row),
      .dma_chn_wr_data     (dma_chn_wr_data),
      .tile_chn_fill_ready (tile_chn_fill_ready),
      .dma_chn_fill_done   (dma_chn_fill_done),
      .dma_chn_fill_info   (dma_chn_fill_info),
      .sqrd_chn_rd_en      (sqrd_chn_rd_en),
      .sqrd_chn_rd_half    (sqrd_chn_rd_half),
      .sqrd_chn_rd_row     (sqrd_chn_rd_row),
      .tile_chn_rd_data    (tile_chn_rd_data),
      .tile_chn_drain_valid(tile_chn_drain_valid),
      .tile_chn_drain_info (tile_chn_drain_info),
      .sqrd_chn_drain_done (sqrd_chn_drain_done),
      .sqrd_q_wr_en        (sqrd_q_wr_en),
      .sqrd_q_wr_part      (sqrd_q_wr_part),
      .sqrd_q_wr_addr      (sqrd_q_wr_addr),
      .sqrd_q_wr_data      (sqrd_q_wr_data),
      .sqrd_r_wr_en        (sqrd_r_wr_en),
      .sqrd_r_wr_part      (sqrd_r_wr_part),
      .sqrd_r_wr_addr      (sqrd_r_wr_addr),
      .sqrd_r_wr_data      (sqrd_r_wr_data),
      .tile_dec_fill_ready (tile_dec_fill_ready),
      .sqrd_dec_fill_take  (sqrd_dec_fill_take),
      .sqrd_dec_fill_count (sqrd_dec_fill_count),
      .sqrd_dec_fill_done  (sqrd_dec_fill_done),
      .sqrd_dec_fill_info  (sqrd_dec_fill_info),
      .rot_q_rd_en         (rot_q_rd_en),
      .rot_q_rd_part       (rot_q_rd_part),
      .rot_q_rd_addr       (rot_q_rd_addr),
      .tile_q_rd_data      (tile_q_rd_data),
      .rot_r_rd_en         (rot_r_rd_en),
      .rot_r_rd_part       (rot_r_rd_part),
      .rot_r_rd_addr       (rot_r_rd_addr),
      .tile_r_rd_data      (tile_r_rd_data),
      .tile_dec_drain_valid(tile_dec_drain_valid),
      .tile_dec_drain_info (tile_dec_drain_info),
      .tile_dec_drain_part (tile_dec_drain_part),
      .tile_dec_freed      (tile_dec_freed),
      .rot_dec_drain_done  (rot_dec_drain_done)
  );

  // --------------------------------------------------------------------------
  // Decomposition
  // --------------------------------------------------------------------------
  ms_sqrd u_sqrd (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .regs_slot_desc      (regs_slot_desc),
      .regs_slot_kill      (regs_slot_kill),
      .tile_chn_drain_valid(tile_chn_drain_valid),
      .tile_chn_drain_info (tile_chn_drain_info),
      .sqrd_chn_rd_en      (sqrd_chn_rd_en),
      .sqrd_chn_rd_half    (sqrd_chn_rd_half),
      .sqrd_chn_rd_row     (sqrd_chn_rd_row),
      .tile_chn_rd_data    (tile_chn_rd_data),
      .sqrd_chn_drain_done (sqrd_chn_drain_done),
      .tile_dec_fill_ready (tile_dec_fill_ready),
      .sqrd_dec_fill_take  (sqrd_dec_fill_take),
      .sqrd_dec_fill_count (sqrd_dec_fill_count),
      .sqrd_q_wr_en        (sqrd_q_wr_en),
      .sqrd_q_wr_part      (sqrd_q_wr_part),
      .sqrd_q_wr_addr      (sqrd_q_wr_addr),
      .sqrd_q_wr_data      (sqrd_q_wr_data),
      .sqrd_r_wr_en        (sqrd_r_wr_en),
      .sqrd_r_wr_part      (sqrd_r_wr_part),
      .sqrd_r_wr_addr      (sqrd_r_wr_addr),
      .sqrd_r_wr_data      (sqrd_r_wr_data),
      .sqrd_dec_fill_done  (sqrd_dec_fill_done),
      .sqrd_dec_fill_info  (sqrd_dec_fill_info),
      .tile_dec_freed      (tile_dec_freed)
  );

  // --------------------------------------------------------------------------
  // Rotation and launch
  // --------------------------------------------------------------------------
  ms_rot #(
      .ITERATIVE(ITERATIVE)
  ) u_rot (
      .clk                 (clk),
      .rst_n               (top_rst_n),
      .regs_slot_desc      (regs_slot_desc),
      .regs_slot_kill      (regs_slot_kill),
      .tile_vec_drain_valid(tile_vec_drain_valid),
      .tile_vec_drain_info (tile_vec_drain_info),
      .tile_vec_run_full   (tile_vec_run_full),
      .rot_vec_drain_done  (rot_vec_drain_done),
      .rot_vec_rd_en       (rot_vec_rd_en),
      .rot_vec_rd_half     (rot_vec_rd_half),
      .rot_vec_rd_row      (rot_vec_rd_row),
      .rot_vec_rd_sym      (rot_vec_rd_sym),
      .tile_vec_rd_data    (tile_vec_rd_data),
      .tile_dec_drain_valid(tile_dec_drain_valid),
      .tile_dec_drain_info (tile_dec_drain_info),
      .tile_dec_drain_part (tile_dec_drain_part),
      .rot_dec_drain_done  (rot_dec_drain_done),
      .rot_q_rd_en         (rot_q_rd_en),
      .rot_q_rd_part       (rot_q_rd_part),
      .rot_q_rd_addr       (rot_q_rd_addr),
      .tile_q_rd_data      (tile_q_rd_data),
      .rot_r_rd_en         (rot_r_rd_en),
      .rot_r_rd_part       (rot_r_rd_part),
      .rot_r_rd_addr       (rot_r_rd_addr),
      .tile_r_rd_data      (tile_r_rd_data),
      .pack_credit         (pack_credit),
      .rot_vec_valid       (rot_vec_valid),
      .rot_vec_marker      (rot_vec_marker),
      .rot_vec_info        (rot_vec_info),
      .rot_vec_index       (rot_vec_index),
      .rot_vec_pass        (rot_vec_pass),
      .rot_vec_pass_last   (rot_vec_pass_last),
      .rot_vec_y           (rot_vec_y),
      .rot_vec_r           (rot_vec_r),
      .rot_spill_valid     (rot_spill_valid),
      .dma_spill_ready     (dma_spill_ready),
      .rot_spill_end       (rot_spill_end),
      .rot_spill_first     (rot_spill_first),
      .rot_spill_last      (rot_spill_last),
      .rot_spill_tag       (rot_spill_tag),
      .rot_spill_addr      (rot_spill_addr),
      .rot_spill_data      (rot_spill_data),
      .rot_spill_strb      (rot_spill_strb),
      .rot_spill_stats     (rot_spill_stats),
      .llr_apri_avail      (llr_apri_avail),
      .rot_apri_next       (rot_apri_next)
  );

  // --------------------------------------------------------------------------
  // Search
  // --------------------------------------------------------------------------
  ms_span u_span (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .regs_slot_desc    (regs_slot_desc),
      .rot_vec_valid     (rot_vec_valid),
      .rot_vec_marker    (rot_vec_marker),
      .rot_vec_info      (rot_vec_info),
      .rot_vec_index     (rot_vec_index),
      .rot_vec_pass      (rot_vec_pass),
      .rot_vec_pass_last (rot_vec_pass_last),
      .rot_vec_y         (rot_vec_y),
      .rot_vec_r         (rot_vec_r),
      .span_leaf_valid   (span_leaf_valid),
      .span_leaf_group   (span_leaf_group),
      .span_leaf_x       (span_leaf_x),
      .span_leaf_dist    (span_leaf_dist),
      .span_leaf_ok      (span_leaf_ok),
      .span_vec_marker   (span_vec_marker),
      .span_vec_joined   (span_vec_joined),
      .span_vec_info     (span_vec_info),
      .span_vec_index    (span_vec_index),
      .span_vec_pass     (span_vec_pass),
      .span_vec_pass_last(span_vec_pass_last),
      .span_vec_side     (span_vec_side)
  );

  // --------------------------------------------------------------------------
  // A-priori stream input
  // --------------------------------------------------------------------------
  generate
    if (ITERATIVE != 0) begin : g_apri
      ms_llr_apri_in u_apri_in (
          .clk                (clk),
          .rst_n              (top_rst_n),
          .regs_slot_desc     (regs_slot_desc),
          .apri_tvalid        (apri_tvalid),
          .apri_tready        (apri_tready),
          .apri_tdata         (apri_tdata),
          .apri_tlast         (apri_tlast),
          .jobq_tile_valid    (jobq_tile_valid),
          .dma_tile_ready     (dma_tile_ready),
          .jobq_tile_info     (jobq_tile_info),
          .rot_vec_valid      (rot_vec_valid),
          .rot_vec_marker     (rot_vec_marker),
          .rot_vec_info       (rot_vec_info),
          .rot_vec_index      (rot_vec_index),
          .rot_vec_pass_last  (rot_vec_pass_last),
          .rot_apri_next      (rot_apri_next),
          .llr_apri_avail     (llr_apri_avail),
          .apri_vec_llr       (apri_vec_llr),
          .llr_frame_err_valid(llr_frame_err_valid),
          .llr_frame_err_tag  (llr_frame_err_tag),
          .llr_apri_busy      (llr_apri_busy)
      );
    end else begin : g_no_apri
      // The uplink build has no a-priori input, and its wrapper ties the
      // stream inputs low
      /* verilator lint_off UNUSEDSIGNAL */
      // slang lint_off unused-but-set-net
      // slang lint_off unused-net
      wire apri_unused = apri_tvalid | apri_tlast | (|apri_tdata) | rot_apri_next;
      // slang lint_on unused-net
      // slang lint_on unused-but-set-net
      /* verilator lint_on UNUSEDSIGNAL */

      assign apri_tready         = 1'b0;
      assign llr_apri_avail      = {MS_VEC_IDX_W{1'b0}};
      assign apri_vec_llr        = {MS_PACK_LLR_W{1'b0}};
      assign llr_frame_err_valid = 1'b0;
      assign llr_frame_err_tag   = {MS_TAG_W{1'b0}};
      assign llr_apri_busy       = {MS_SLOTS{1'b0}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // LLRs
  // --------------------------------------------------------------------------
  ms_llr #(
      .ITERATIVE(ITERATIVE)
  ) u_llr (
      .clk               (clk),
      .rst_n             (top_rst_n),
      .regs_slot_desc    (regs_slot_desc),
      .span_leaf_valid   (span_leaf_valid),
      .span_leaf_group   (span_leaf_group),
      .span_leaf_x       (span_leaf_x),
      .span_leaf_dist    (span_leaf_dist),
      .span_leaf_ok      (span_leaf_ok),
      .span_vec_marker   (span_vec_marker),
      .span_vec_joined   (span_vec_joined),
      .span_vec_info     (span_vec_info),
      .span_vec_index    (span_vec_index),
      .span_vec_pass     (span_vec_pass),
      .span_vec_pass_last(span_vec_pass_last),
      .span_vec_side     (span_vec_side),
      .apri_vec_llr      (apri_vec_llr),
      .llr_vec_valid     (llr_vec_valid),
      .llr_vec_marker    (llr_vec_marker),
      .llr_vec_info      (llr_vec_info),
      .llr_vec_index     (llr_vec_index),
      .llr_vec_llr       (llr_vec_llr),
      .llr_vec_clip      (llr_vec_clip),
      .llr_vec_miss      (llr_vec_miss),
      .llr_vec_perm      (llr_vec_perm)
  );

  // --------------------------------------------------------------------------
  // Codeword order and output
  // --------------------------------------------------------------------------
  ms_pack #(
      .ITERATIVE(ITERATIVE)
  ) u_pack (
      .clk           (clk),
      .rst_n         (top_rst_n),
      .regs_slot_desc(regs_slot_desc),
      .regs_slot_kill(regs_slot_kill),
      .llr_vec_valid (llr_vec_valid),
      .llr_vec_marker(llr_vec_marker),
      .llr_vec_info  (llr_vec_info),
      .llr_vec_index (llr_vec_index),
      .llr_vec_llr   (llr_vec_llr),
      .llr_vec_clip  (llr_vec_clip),
      .llr_vec_miss  (llr_vec_miss),
      .llr_vec_perm  (llr_vec_perm),
      .pack_credit   (pack_credit),
      .pack_wr_valid (pack_wr_valid),
      .dma_wr_ready  (dma_wr_ready),
      .pack_wr_end   (pack_wr_end),
      .pack_wr_first (pack_wr_first),
      .pack_wr_last  (pack_wr_last),
      .pack_wr_tag   (pack_wr_tag),
      .pack_wr_addr  (pack_wr_addr),
      .pack_wr_data  (pack_wr_data),
      .pack_wr_strb  (pack_wr_strb),
      .pack_wr_stats (pack_wr_stats),
      .extr_tvalid   (extr_tvalid),
      .extr_tready   (extr_tready),
      .extr_tdata    (extr_tdata),
      .extr_tlast    (extr_tlast)
  );

endmodule
