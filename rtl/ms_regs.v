// ============================================================================
// ms_regs.v : APB4 registers, job slots, interrupt and error log
// ============================================================================

module ms_regs #(
    parameter ITERATIVE = 0
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    regs_ring_base,
    regs_ring_size,
    regs_ring_cmpl,
    regs_ring_prod,
    regs_ring_enable,
    regs_ring_weight,
    regs_ring_abort,
    jobq_ring_fetch,
    jobq_ring_done,
    jobq_ring_busy,
    jobq_ring_aborting,
    jobq_ring_abort_done,
    jobq_ring_done_irq,
    jobq_start_valid,
    jobq_start_slot,
    jobq_start_ring,
    jobq_start_index,
    jobq_start_desc,
    jobq_start_status,
    jobq_slot_kill,
    jobq_slot_free,
    jobq_fetch_err_valid,
    jobq_fetch_err_ring,
    jobq_fetch_err_addr,
    jobq_fetch_err_resp,
    jobq_cmpl_err_valid,
    jobq_cmpl_err_slot,
    jobq_cmpl_err_addr,
    jobq_cmpl_err_resp,
    dma_err_valid,
    dma_err_code,
    dma_err_tag,
    dma_err_addr,
    dma_err_resp,
    llr_frame_err_valid,
    llr_frame_err_tag,
    regs_slot_desc,
    regs_slot_valid,
    regs_slot_kill,
    regs_slot_ring,
    regs_slot_index,
    regs_slot_status,
    regs_slot_err_addr,
    regs_slot_err_resp
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  localparam IDX_W = MS_RING_IDX_W;
  localparam ST_W = MS_STATUS_W;
  localparam WORD_W = MS_APB_DW;
  localparam CODE_W = MS_ERR_CODE_W;
  localparam RESP_W = MS_RESP_W;
  localparam COUNT_W = MS_ERR_COUNT_W;
  localparam BASE_LSB = MS_DESC_ALIGN_W;
  localparam CMPL_LSB = MS_CMPL_ALIGN_W;
  localparam BASE_W = MS_AXI_AW - BASE_LSB;
  localparam CMPL_W = MS_AXI_AW - CMPL_LSB;
  localparam HI_W = MS_AXI_AW - WORD_W;
  localparam SIZE_W = MS_RING_SIZE_W;
  localparam WEIGHT_W = MS_RC_WEIGHT_W;
  localparam EVENT_W = 3;
  localparam MAX_EVENTS = 4;
  localparam LOW_W = 3;
  localparam SLOT_REGION_W = MS_APB_AW - MS_SLOT_OFS_W - MS_TAG_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [MS_APB_SW-1:0] STRB_FULL = {MS_APB_SW{1'b1}};
  localparam [ST_W-1:0] ERR_STATUS_BASE = MS_ST_RD_ERR - {{(ST_W - CODE_W) {1'b0}}, MS_ERR_READ};

  // ERR_INFO fields
  localparam EI_CODE_LSB = 0;
  localparam EI_RING_LSB = 4;
  localparam EI_SLOT_LSB = 6;
  localparam EI_RESP_LSB = 8;
  localparam EI_COUNT_LSB = 16;

  // Slot status fields
  localparam SS_VALID = 8;
  localparam SS_KILL = 9;
  localparam SS_RING_LSB = 10;

  // Address map regions, decoded from the top bits of paddr
  localparam [MS_REGION_W-1:0] REGION_GLOBAL = 0;
  localparam [MS_REGION_W-1:0] REGION_RING = 1;
  localparam [SLOT_REGION_W-1:0] REGION_SLOT = 2;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [MS_APB_AW-1:0] apb_paddr;
  input wire [WORD_W-1:0] apb_pwdata;
  input wire [MS_APB_SW-1:0] apb_pstrb;
  // Protection attributes are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-port
  input wire [MS_APB_PROT_W-1:0] apb_pprot;
  // slang lint_on unused-port
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [WORD_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;

  output wire [MS_RINGS*MS_AXI_AW-1:0] regs_ring_base;
  output wire [MS_RINGS*SIZE_W-1:0] regs_ring_size;
  output wire [MS_RINGS*MS_AXI_AW-1:0] regs_ring_cmpl;
  output wire [MS_RINGS*IDX_W-1:0] regs_ring_prod;
  output wire [MS_RINGS-1:0] regs_ring_enable;
  output wire [MS_RINGS*WEIGHT_W-1:0] regs_ring_weight;
  output wire [MS_RINGS-1:0] regs_ring_abort;

  input wire [MS_RINGS*IDX_W-1:0] jobq_ring_fetch;
  input wire [MS_RINGS*IDX_W-1:0] jobq_ring_done;
  input wire [MS_RINGS-1:0] jobq_ring_busy;
  input wire [MS_RINGS-1:0] jobq_ring_aborting;
  input wire [MS_RINGS-1:0] jobq_ring_abort_done;
  input wire [MS_RINGS-1:0] jobq_ring_done_irq;

  input wire jobq_start_valid;
  input wire [MS_TAG_W-1:0] jobq_start_slot;
  input wire [MS_RING_W-1:0] jobq_start_ring;
  input wire [IDX_W-1:0] jobq_start_index;
  input wire [MS_DESC_W-1:0] jobq_start_desc;
  input wire [ST_W-1:0] jobq_start_status;
  input wire [MS_SLOTS-1:0] jobq_slot_kill;
  input wire [MS_SLOTS-1:0] jobq_slot_free;

  input wire jobq_fetch_err_valid;
  input wire [MS_RING_W-1:0] jobq_fetch_err_ring;
  input wire [MS_AXI_AW-1:0] jobq_fetch_err_addr;
  input wire [RESP_W-1:0] jobq_fetch_err_resp;
  input wire jobq_cmpl_err_valid;
  input wire [MS_TAG_W-1:0] jobq_cmpl_err_slot;
  input wire [MS_AXI_AW-1:0] jobq_cmpl_err_addr;
  input wire [RESP_W-1:0] jobq_cmpl_err_resp;

  input wire dma_err_valid;
  input wire [CODE_W-1:0] dma_err_code;
  input wire [MS_TAG_W-1:0] dma_err_tag;
  input wire [MS_AXI_AW-1:0] dma_err_addr;
  input wire [RESP_W-1:0] dma_err_resp;
  input wire llr_frame_err_valid;
  input wire [MS_TAG_W-1:0] llr_frame_err_tag;

  output wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  output wire [MS_SLOTS-1:0] regs_slot_valid;
  output wire [MS_SLOTS-1:0] regs_slot_kill;
  output wire [MS_SLOTS*MS_RING_W-1:0] regs_slot_ring;
  output wire [MS_SLOTS*IDX_W-1:0] regs_slot_index;
  output wire [MS_SLOTS*ST_W-1:0] regs_slot_status;
  output wire [MS_SLOTS*MS_AXI_AW-1:0] regs_slot_err_addr;
  output wire [MS_SLOTS*RESP_W-1:0] regs_slot_err_resp;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg apb_ready_q;
  reg apb_write_q;
  reg apb_error_q;
  reg [MS_APB_AW-1:0] apb_addr_q;
  reg [WORD_W-1:0] apb_wdata_q;
  reg [WORD_W-1:0] apb_rdata_q;
  reg [MS_RINGS-1:0] ring_abort_q;

  reg [MS_RINGS*BASE_W-1:0] ring_base_q;
  reg [MS_RINGS*SIZE_W-1:0] ring_size_q;
  reg [MS_RINGS*CMPL_W-1:0] ring_cmpl_q;
  reg [MS_RINGS*IDX_W-1:0] ring_prod_q;
  reg [MS_RINGS-1:0] ring_enable_q;
  reg [MS_RINGS-1:0] ring_halted_q;
  reg [MS_RINGS*WEIGHT_W-1:0] ring_weight_q;

  reg [MS_IRQ_W-1:0] irq_status_q;
  reg [MS_IRQ_W-1:0] irq_enable_q;
  reg irq_q;

  reg [CODE_W-1:0] err_code_q;
  reg [MS_RING_W-1:0] err_ring_q;
  reg [MS_TAG_W-1:0] err_slot_q;
  reg [RESP_W-1:0] err_resp_q;
  reg [MS_AXI_AW-1:0] err_addr_q;
  reg [COUNT_W-1:0] err_count_q;
  reg [CODE_W-1:0] err_recent_code_q;
  reg [MS_RING_W-1:0] err_recent_ring_q;
  reg [MS_TAG_W-1:0] err_recent_slot_q;
  reg [RESP_W-1:0] err_recent_resp_q;
  reg [MS_AXI_AW-1:0] err_recent_addr_q;

  reg [MS_SLOTS*MS_DESC_W-1:0] slot_desc_q;
  reg [MS_SLOTS-1:0] slot_valid_q;
  reg [MS_SLOTS-1:0] slot_kill_q;
  reg [MS_SLOTS*MS_RING_W-1:0] slot_ring_q;
  reg [MS_SLOTS*IDX_W-1:0] slot_index_q;
  reg [MS_SLOTS*ST_W-1:0] slot_status_q;
  reg [MS_SLOTS*MS_AXI_AW-1:0] slot_err_addr_q;
  reg [MS_SLOTS*RESP_W-1:0] slot_err_resp_q;

  // ==========================================================================
  // APB access
  // ==========================================================================
  // The access is sampled at the end of the setup cycle, so the access phase
  // runs from flops. An access that was already in its access phase when the
  // reset released is sampled there and completes one cycle later.
  wire apb_setup = apb_psel & ~apb_penable;
  wire apb_late = apb_psel & apb_penable & ~apb_ready_q;
  wire apb_sample = apb_setup | apb_late;
  wire apb_wr_fire = apb_ready_q & apb_write_q & ~apb_error_q;

  // Decode of the sampled address
  wire [MS_REGION_W-1:0] dec_region = apb_paddr[MS_REGION_LSB+:MS_REGION_W];
  wire [MS_RING_W-1:0] dec_ring = apb_paddr[MS_RING_OFS_W+:MS_RING_W];
  wire [MS_RING_OFS_W-1:0] dec_ring_off = apb_paddr[MS_RING_OFS_W-1:0];
  wire [MS_TAG_W-1:0] dec_slot = apb_paddr[MS_SLOT_OFS_W+:MS_TAG_W];
  wire [MS_SLOT_OFS_W-1:0] dec_slot_off = apb_paddr[MS_SLOT_OFS_W-1:0];
  wire dec_aligned = (apb_paddr[MS_WORD_OFS_W-1:0] == {MS_WORD_OFS_W{1'b0}});
  wire dec_is_global = (dec_region == REGION_GLOBAL);
  wire dec_is_ring = (dec_region == REGION_RING);
  wire dec_is_slot = (apb_paddr[MS_APB_AW-1:MS_SLOT_OFS_W+MS_TAG_W] == REGION_SLOT);

  reg dec_global_rd;
  reg dec_global_wr;
  reg dec_ring_rd;
  reg dec_ring_wr;
  reg dec_ring_locked;

  always @* begin
    dec_global_rd = 1'b0;
    dec_global_wr = 1'b0;
    case (apb_paddr)
      MS_REG_ID, MS_REG_BUILD, MS_REG_ERR_INFO, MS_REG_ERR_ADDR_LO, MS_REG_ERR_ADDR_HI: begin
        dec_global_rd = 1'b1;
      end
      MS_REG_IRQ_STATUS, MS_REG_IRQ_ENABLE, MS_REG_ERR_CLEAR: begin
        dec_global_rd = 1'b1;
        dec_global_wr = 1'b1;
      end
      default: begin
      end
    endcase
  end

  always @* begin
    dec_ring_rd     = 1'b0;
    dec_ring_wr     = 1'b0;
    dec_ring_locked = 1'b0;
    case (dec_ring_off)
      MS_RR_BASE_LO, MS_RR_BASE_HI, MS_RR_SIZE, MS_RR_CMPL_LO, MS_RR_CMPL_HI: begin
        dec_ring_rd     = 1'b1;
        dec_ring_wr     = 1'b1;
        dec_ring_locked = ring_enable_q[dec_ring] | jobq_ring_busy[dec_ring];
      end
      MS_RR_PROD, MS_RR_CTRL: begin
        dec_ring_rd = 1'b1;
        dec_ring_wr = 1'b1;
      end
      MS_RR_FETCH, MS_RR_DONE, MS_RR_STATUS: begin
        dec_ring_rd = 1'b1;
      end
      default: begin
      end
    endcase
  end

  wire dec_slot_rd = (dec_slot_off <= MS_SR_INDEX);
  wire dec_readable = dec_aligned & ((dec_is_global & dec_global_rd) |
                                     (dec_is_ring & dec_ring_rd) |
                                     (dec_is_slot & dec_slot_rd));
  wire dec_writable = dec_aligned & ((dec_is_global & dec_global_wr) |
                                     (dec_is_ring & dec_ring_wr & ~dec_ring_locked));
  wire dec_error = apb_pwrite ? (~dec_writable | (apb_pstrb != STRB_FULL)) : ~dec_readable;

  // The abort strobe is decoded in the setup cycle and registered, so
  // regs_ring_abort leaves a flop in the cycle the CTRL write takes effect.
  // CTRL is never locked, so the decode needs no ring state.
  wire dec_abort = apb_sample & apb_pwrite & (apb_pstrb == STRB_FULL) & dec_is_ring &
                   (dec_ring_off == MS_RR_CTRL) & apb_pwdata[MS_RC_ABORT];

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] ring_rd_word[0:MS_RINGS-1];
  wire [WORD_W-1:0] slot_rd_word[0:MS_SLOTS-1];
  wire [WORD_W-1:0] slot_desc_word[0:MS_SLOTS*MS_DESC_WORDS-1];
  wire [MS_RING_W-1:0] slot_ring[0:MS_SLOTS-1];
  reg [WORD_W-1:0] rd_global;

  always @* begin
    rd_global = {WORD_W{1'b0}};
    case (apb_paddr)
      MS_REG_ID:          rd_global = MS_ID_VALUE;
      MS_REG_BUILD: begin
        rd_global[MS_VERSION_W-1:0]   = MS_VERSION;
        rd_global[MS_BUILD_ITERATIVE] = (ITERATIVE != 0);
      end
      MS_REG_IRQ_STATUS:  rd_global[MS_IRQ_W-1:0] = irq_status_q;
      MS_REG_IRQ_ENABLE:  rd_global[MS_IRQ_W-1:0] = irq_enable_q;
      MS_REG_ERR_INFO: begin
        rd_global[EI_CODE_LSB+:CODE_W]    = err_code_q;
        rd_global[EI_RING_LSB+:MS_RING_W] = err_ring_q;
        rd_global[EI_SLOT_LSB+:MS_TAG_W]  = err_slot_q;
        rd_global[EI_RESP_LSB+:RESP_W]    = err_resp_q;
        rd_global[EI_COUNT_LSB+:COUNT_W]  = err_count_q;
      end
      MS_REG_ERR_ADDR_LO: rd_global = err_addr_q[WORD_W-1:0];
      MS_REG_ERR_ADDR_HI: rd_global[HI_W-1:0] = err_addr_q[MS_AXI_AW-1:WORD_W];
      default: begin
      end
    endcase
  end

  genvar r;
  genvar s;
  genvar w;
  generate
    for (r = 0; r < MS_RINGS; r = r + 1) begin : g_ring_read
      reg [WORD_W-1:0] word;

      always @* begin
        word = {WORD_W{1'b0}};
        case (dec_ring_off)
          MS_RR_BASE_LO: word[WORD_W-1:BASE_LSB] = ring_base_q[r*BASE_W+:WORD_W-BASE_LSB];
          MS_RR_BASE_HI: word[HI_W-1:0] = ring_base_q[r*BASE_W+WORD_W-BASE_LSB+:HI_W];
          MS_RR_SIZE:    word[SIZE_W-1:0] = ring_size_q[r*SIZE_W+:SIZE_W];
          MS_RR_CMPL_LO: word[WORD_W-1:CMPL_LSB] = ring_cmpl_q[r*CMPL_W+:WORD_W-CMPL_LSB];
          MS_RR_CMPL_HI: word[HI_W-1:0] = ring_cmpl_q[r*CMPL_W+WORD_W-CMPL_LSB+:HI_W];
          MS_RR_PROD:    word[IDX_W-1:0] = ring_prod_q[r*IDX_W+:IDX_W];
          MS_RR_FETCH:   word[IDX_W-1:0] = jobq_ring_fetch[r*IDX_W+:IDX_W];
          MS_RR_DONE:    word[IDX_W-1:0] = jobq_ring_done[r*IDX_W+:IDX_W];
          MS_RR_CTRL: begin
            word[MS_RC_ENABLE]               = ring_enable_q[r];
            word[MS_RC_WEIGHT_LSB+:WEIGHT_W] = ring_weight_q[r*WEIGHT_W+:WEIGHT_W];
          end
          MS_RR_STATUS: begin
            word[MS_RS_ENABLED]  = ring_enable_q[r];
            word[MS_RS_ABORTING] = jobq_ring_aborting[r];
            word[MS_RS_HALTED]   = ring_halted_q[r];
            word[MS_RS_BUSY]     = jobq_ring_busy[r];
          end
          default: begin
          end
        endcase
      end

      assign ring_rd_word[r] = word;
    end

    for (s = 0; s < MS_SLOTS; s = s + 1) begin : g_slot_read
      reg [WORD_W-1:0] word;

      for (w = 0; w < MS_DESC_WORDS; w = w + 1) begin : g_word
        assign slot_desc_word[s*MS_DESC_WORDS+w] = slot_desc_q[(s*MS_DESC_WORDS+w)*WORD_W+:WORD_W];
      end

      always @* begin
        word = {WORD_W{1'b0}};
        if (dec_slot_off == MS_SR_STATUS) begin
          word[ST_W-1:0]               = slot_status_q[s*ST_W+:ST_W];
          word[SS_VALID]               = slot_valid_q[s];
          word[SS_KILL]                = slot_kill_q[s];
          word[SS_RING_LSB+:MS_RING_W] = slot_ring_q[s*MS_RING_W+:MS_RING_W];
        end else if (dec_slot_off == MS_SR_INDEX) begin
          word[IDX_W-1:0] = slot_index_q[s*IDX_W+:IDX_W];
        end
      end

      assign slot_rd_word[s] = word;
      assign slot_ring[s]    = slot_ring_q[s*MS_RING_W+:MS_RING_W];
    end
  endgenerate

  wire [WORD_W-1:0] rd_ring = ring_rd_word[dec_ring];
  wire [WORD_W-1:0] rd_slot = dec_slot_off[6] ? slot_rd_word[dec_slot] :
                              slot_desc_word[{dec_slot, dec_slot_off[MS_WORD_OFS_W+:MS_DESC_WORD_W]}];
  wire [WORD_W-1:0] rd_data = dec_is_global ? rd_global :
                              dec_is_ring   ? rd_ring   :
                              dec_is_slot   ? rd_slot   : {WORD_W{1'b0}};

  // --------------------------------------------------------------------------
  // Access registers
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      apb_write_q <= 1'b0;
      apb_error_q <= 1'b0;
      apb_addr_q  <= {MS_APB_AW{1'b0}};
      apb_wdata_q <= {WORD_W{1'b0}};
      apb_rdata_q <= {WORD_W{1'b0}};
    end else begin
      apb_ready_q <= apb_sample;
      if (apb_sample) begin
        apb_write_q <= apb_pwrite;
        apb_error_q <= dec_error;
        apb_addr_q  <= apb_paddr;
        apb_wdata_q <= apb_pwdata;
        apb_rdata_q <= (apb_pwrite || !dec_readable) ? {WORD_W{1'b0}} : rd_data;
      end
    end
  end

  assign apb_pready  = apb_ready_q;
  assign apb_pslverr = apb_ready_q & apb_error_q;
  assign apb_prdata  = apb_rdata_q;

  // --------------------------------------------------------------------------
  // Write strobes, from the sampled access
  // --------------------------------------------------------------------------
  wire wr_irq_status = apb_wr_fire & (apb_addr_q == MS_REG_IRQ_STATUS);
  wire wr_irq_enable = apb_wr_fire & (apb_addr_q == MS_REG_IRQ_ENABLE);
  wire wr_err_clear = apb_wr_fire & (apb_addr_q == MS_REG_ERR_CLEAR) &
                      apb_wdata_q[MS_ERR_CLEAR_BIT];
  wire wr_ring = apb_wr_fire & (apb_addr_q[MS_REGION_LSB+:MS_REGION_W] == REGION_RING);
  wire [MS_RING_W-1:0] wr_ring_index = apb_addr_q[MS_RING_OFS_W+:MS_RING_W];
  wire [MS_RING_OFS_W-1:0] wr_ring_off = apb_addr_q[MS_RING_OFS_W-1:0];

  wire [MS_RINGS-1:0] wr_ring_sel;
  wire [MS_RINGS-1:0] ctrl_write;
  wire [MS_RINGS-1:0] ctrl_abort;
  wire [MS_RINGS-1:0] halt_events;
  wire [MS_RING_W-1:0] cmpl_err_ring = slot_ring[jobq_cmpl_err_slot];

  // ==========================================================================
  // Ring registers
  // ==========================================================================
  generate
    for (r = 0; r < MS_RINGS; r = r + 1) begin : g_ring
      assign wr_ring_sel[r] = wr_ring & (wr_ring_index == r);
      assign ctrl_write[r] = wr_ring_sel[r] & (wr_ring_off == MS_RR_CTRL);
      assign ctrl_abort[r] = ring_abort_q[r];

      // A fetch error of the ring or a completion write error of its job
      // halts it
      assign halt_events[r] = (jobq_fetch_err_valid & (jobq_fetch_err_ring == r)) |
                              (jobq_cmpl_err_valid & (cmpl_err_ring == r));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_base_q[r*BASE_W+:BASE_W]       <= {BASE_W{1'b0}};
          ring_size_q[r*SIZE_W+:SIZE_W]       <= {SIZE_W{1'b0}};
          ring_cmpl_q[r*CMPL_W+:CMPL_W]       <= {CMPL_W{1'b0}};
          ring_prod_q[r*IDX_W+:IDX_W]         <= {IDX_W{1'b0}};
          ring_weight_q[r*WEIGHT_W+:WEIGHT_W] <= {WEIGHT_W{1'b0}};
          ring_enable_q[r]                    <= 1'b0;
          ring_halted_q[r]                    <= 1'b0;
          ring_abort_q[r]                     <= 1'b0;
        end else begin
          ring_abort_q[r] <= dec_abort & (dec_ring == r);
          if (wr_ring_sel[r]) begin
            case (wr_ring_off)
              MS_RR_BASE_LO: begin
                ring_base_q[r*BASE_W+:WORD_W-BASE_LSB] <= apb_wdata_q[WORD_W-1:BASE_LSB];
              end
              MS_RR_BASE_HI: begin
                ring_base_q[r*BASE_W+WORD_W-BASE_LSB+:HI_W] <= apb_wdata_q[HI_W-1:0];
              end
              MS_RR_SIZE: begin
                ring_size_q[r*SIZE_W+:SIZE_W] <= apb_wdata_q[SIZE_W-1:0];
              end
              MS_RR_CMPL_LO: begin
                ring_cmpl_q[r*CMPL_W+:WORD_W-CMPL_LSB] <= apb_wdata_q[WORD_W-1:CMPL_LSB];
              end
              MS_RR_CMPL_HI: begin
                ring_cmpl_q[r*CMPL_W+WORD_W-CMPL_LSB+:HI_W] <= apb_wdata_q[HI_W-1:0];
              end
              MS_RR_PROD: begin
                ring_prod_q[r*IDX_W+:IDX_W] <= apb_wdata_q[IDX_W-1:0];
              end
              MS_RR_CTRL: begin
                ring_weight_q[r*WEIGHT_W+:WEIGHT_W] <= apb_wdata_q[MS_RC_WEIGHT_LSB+:WEIGHT_W];
              end
              default: begin
              end
            endcase
          end

          // A halt or an abort disables the ring whatever the same cycle's
          // CTRL write asks, and enabling is refused while an abort drains.
          if (halt_events[r] | ctrl_abort[r] | jobq_ring_abort_done[r]) begin
            ring_enable_q[r] <= 1'b0;
          end else if (ctrl_write[r]) begin
            ring_enable_q[r] <= apb_wdata_q[MS_RC_ENABLE] & ~jobq_ring_aborting[r];
          end

          if (halt_events[r]) begin
            ring_halted_q[r] <= 1'b1;
          end else if (ctrl_write[r] & apb_wdata_q[MS_RC_ENABLE]) begin
            ring_halted_q[r] <= 1'b0;
          end
        end
      end

      assign regs_ring_base[r*MS_AXI_AW+:MS_AXI_AW] = {
        ring_base_q[r*BASE_W+:BASE_W], {BASE_LSB{1'b0}}
      };
      assign regs_ring_cmpl[r*MS_AXI_AW+:MS_AXI_AW] = {
        ring_cmpl_q[r*CMPL_W+:CMPL_W], {CMPL_LSB{1'b0}}
      };
    end
  endgenerate

  assign regs_ring_size   = ring_size_q;
  assign regs_ring_prod   = ring_prod_q;
  assign regs_ring_enable = ring_enable_q;
  assign regs_ring_weight = ring_weight_q;
  assign regs_ring_abort  = ctrl_abort;

  // ==========================================================================
  // Error log
  // ==========================================================================
  // Errors of one cycle are logged in the order dma, stream framing,
  // descriptor fetch, completion write, and all of them are counted.
  wire [MS_RING_W-1:0] dma_err_ring = slot_ring[dma_err_tag];
  wire [MS_RING_W-1:0] frame_err_ring = slot_ring[llr_frame_err_tag];
  wire frame_err = (ITERATIVE != 0) & llr_frame_err_valid;
  wire [EVENT_W-1:0] err_events_early = {{(EVENT_W - 1) {1'b0}}, dma_err_valid} +
                                        {{(EVENT_W - 1) {1'b0}}, frame_err} +
                                        {{(EVENT_W - 1) {1'b0}}, jobq_fetch_err_valid};
  wire [EVENT_W-1:0] err_events_late = err_events_early + 1'b1;
  wire err_any = dma_err_valid | frame_err | jobq_fetch_err_valid | jobq_cmpl_err_valid;

  reg [CODE_W-1:0] err_new_code;
  reg [MS_RING_W-1:0] err_new_ring;
  reg [MS_TAG_W-1:0] err_new_slot;
  reg [RESP_W-1:0] err_new_resp;
  reg [MS_AXI_AW-1:0] err_new_addr;

  always @* begin
    err_new_code = MS_ERR_CMPL;
    err_new_ring = cmpl_err_ring;
    err_new_slot = jobq_cmpl_err_slot;
    err_new_resp = jobq_cmpl_err_resp;
    err_new_addr = jobq_cmpl_err_addr;
    if (dma_err_valid) begin
      err_new_code = dma_err_code;
      err_new_ring = dma_err_ring;
      err_new_slot = dma_err_tag;
      err_new_resp = dma_err_resp;
      err_new_addr = dma_err_addr;
    end else if (frame_err) begin
      err_new_code = MS_ERR_FRAME;
      err_new_ring = frame_err_ring;
      err_new_slot = llr_frame_err_tag;
      err_new_resp = {RESP_W{1'b0}};
      err_new_addr = {MS_AXI_AW{1'b0}};
    end else if (jobq_fetch_err_valid) begin
      err_new_code = MS_ERR_FETCH;
      err_new_ring = jobq_fetch_err_ring;
      err_new_slot = {MS_TAG_W{1'b0}};
      err_new_resp = jobq_fetch_err_resp;
      err_new_addr = jobq_fetch_err_addr;
    end
  end

  // --------------------------------------------------------------------------
  // Clear by the named count
  // --------------------------------------------------------------------------
  // A named count below COUNT keeps the errors that came after the read, with
  // the most recent one logged. Every other clear empties the log.
  wire [COUNT_W-1:0] clear_named = apb_wdata_q[MS_ERR_CLEAR_COUNT_LSB+:COUNT_W];
  wire clear_all = wr_err_clear & ((clear_named == {COUNT_W{1'b0}}) | (clear_named >= err_count_q));
  wire clear_part = wr_err_clear & ~clear_all;
  wire log_empty = clear_all | (~clear_part & (err_code_q == MS_ERR_NONE));

  // --------------------------------------------------------------------------
  // Count
  // --------------------------------------------------------------------------
  // The error valids arrive late in the cycle from the other units, so every
  // count that a cycle can leave is formed from flops, one per number of
  // errors, and the valids only select. A partial clear adds the complement
  // of the named count with one more error than it counts, which supplies the
  // missing 1. Saturation is decided from the top bits and the low three bits
  // of COUNT and the named count, because the sums ripple too late for it.
  wire count_top_ones = &err_count_q[COUNT_W-1:LOW_W];
  wire named_low_only = (clear_named[COUNT_W-1:LOW_W] == {(COUNT_W - LOW_W) {1'b0}});
  wire [COUNT_W-1:0] count_choice[0:MAX_EVENTS];

  genvar k;
  generate
    for (k = 0; k <= MAX_EVENTS; k = k + 1) begin : g_count
      localparam [COUNT_W-1:0] EVENTS = k;
      localparam [COUNT_W-1:0] EVENTS_AND_ONE = k + 1;
      localparam [LOW_W+1:0] EVENTS_LOW = k;
      localparam [LOW_W+1:0] LOW_OFFSET = 1 << LOW_W;
      wire [COUNT_W-1:0] keep_sum = err_count_q + EVENTS;
      wire [COUNT_W-1:0] part_sum = err_count_q + ~clear_named + EVENTS_AND_ONE;

      // Low bits of COUNT plus k, and of COUNT plus k minus the named count
      // offset by 8 so that they never wrap
      wire [LOW_W+1:0] keep_low = {2'b00, err_count_q[LOW_W-1:0]} + EVENTS_LOW;
      wire [LOW_W+1:0] part_low = {2'b00, err_count_q[LOW_W-1:0]} + EVENTS_LOW + LOW_OFFSET -
                                  {2'b00, clear_named[LOW_W-1:0]};
      wire keep_full = count_top_ones & keep_low[LOW_W];
      wire part_full = count_top_ones & named_low_only & part_low[LOW_W+1];

      assign count_choice[k] = clear_all  ? EVENTS :
                               clear_part ? (part_full ? COUNT_MAX : part_sum) :
                                            (keep_full ? COUNT_MAX : keep_sum);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Logged and most recent error
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_code_q        <= MS_ERR_NONE;
      err_ring_q        <= {MS_RING_W{1'b0}};
      err_slot_q        <= {MS_TAG_W{1'b0}};
      err_resp_q        <= {RESP_W{1'b0}};
      err_addr_q        <= {MS_AXI_AW{1'b0}};
      err_count_q       <= {COUNT_W{1'b0}};
      err_recent_code_q <= MS_ERR_NONE;
      err_recent_ring_q <= {MS_RING_W{1'b0}};
      err_recent_slot_q <= {MS_TAG_W{1'b0}};
      err_recent_resp_q <= {RESP_W{1'b0}};
      err_recent_addr_q <= {MS_AXI_AW{1'b0}};
    end else begin
      if (err_any & log_empty) begin
        err_code_q <= err_new_code;
        err_ring_q <= err_new_ring;
        err_slot_q <= err_new_slot;
        err_resp_q <= err_new_resp;
        err_addr_q <= err_new_addr;
      end else if (clear_all) begin
        err_code_q <= MS_ERR_NONE;
        err_ring_q <= {MS_RING_W{1'b0}};
        err_slot_q <= {MS_TAG_W{1'b0}};
        err_resp_q <= {RESP_W{1'b0}};
        err_addr_q <= {MS_AXI_AW{1'b0}};
      end else if (clear_part) begin
        err_code_q <= err_recent_code_q;
        err_ring_q <= err_recent_ring_q;
        err_slot_q <= err_recent_slot_q;
        err_resp_q <= err_recent_resp_q;
        err_addr_q <= err_recent_addr_q;
      end

      if (err_any) begin
        err_recent_code_q <= err_new_code;
        err_recent_ring_q <= err_new_ring;
        err_recent_slot_q <= err_new_slot;
        err_recent_resp_q <= err_new_resp;
        err_recent_addr_q <= err_new_addr;
      end

      err_count_q <= jobq_cmpl_err_valid ? count_choice[err_events_late] :
                                           count_choice[err_events_early];
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  wire [MS_IRQ_W-1:0] irq_events = {err_any, halt_events, jobq_ring_abort_done, jobq_ring_done_irq};
  wire [MS_IRQ_W-1:0] irq_clear = wr_irq_status ? apb_wdata_q[MS_IRQ_W-1:0] : {MS_IRQ_W{1'b0}};
  wire [MS_IRQ_W-1:0] irq_status_next = (irq_status_q & ~irq_clear) | irq_events;
  wire [MS_IRQ_W-1:0] irq_enable_next = wr_irq_enable ? apb_wdata_q[MS_IRQ_W-1:0] : irq_enable_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {MS_IRQ_W{1'b0}};
      irq_enable_q <= {MS_IRQ_W{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_q        <= |(irq_status_next & irq_enable_next);
    end
  end

  assign irq = irq_q;

  // ==========================================================================
  // Job context slots
  // ==========================================================================
  // A slot error turns a status still at OK into the error's status code. An
  // abort kill only turns OK into ABORTED, so an error in the same cycle wins.
  generate
    for (s = 0; s < MS_SLOTS; s = s + 1) begin : g_slot
      wire start_hit = jobq_start_valid & (jobq_start_slot == s);
      wire dma_hit = dma_err_valid & (dma_err_tag == s);
      wire frame_hit = frame_err & (llr_frame_err_tag == s);
      wire err_hit = dma_hit | frame_hit;
      wire [ST_W-1:0] err_status = dma_hit ? {{(ST_W - CODE_W) {1'b0}}, dma_err_code} + ERR_STATUS_BASE :
                                             MS_ST_FRAME_ERR;
      wire [MS_AXI_AW-1:0] err_addr = dma_hit ? dma_err_addr : {MS_AXI_AW{1'b0}};
      wire [RESP_W-1:0] err_resp = dma_hit ? dma_err_resp : {RESP_W{1'b0}};
      wire status_ok = (slot_status_q[s*ST_W+:ST_W] == MS_ST_OK);
      wire err_first = err_hit & slot_valid_q[s] & status_ok;
      wire abort_first = jobq_slot_kill[s] & slot_valid_q[s] & status_ok & ~err_hit;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_desc_q[s*MS_DESC_W+:MS_DESC_W]     <= {MS_DESC_W{1'b0}};
          slot_valid_q[s]                         <= 1'b0;
          slot_kill_q[s]                          <= 1'b0;
          slot_ring_q[s*MS_RING_W+:MS_RING_W]     <= {MS_RING_W{1'b0}};
          slot_index_q[s*IDX_W+:IDX_W]            <= {IDX_W{1'b0}};
          slot_status_q[s*ST_W+:ST_W]             <= MS_ST_OK;
          slot_err_addr_q[s*MS_AXI_AW+:MS_AXI_AW] <= {MS_AXI_AW{1'b0}};
          slot_err_resp_q[s*RESP_W+:RESP_W]       <= {RESP_W{1'b0}};
        end else if (start_hit) begin
          slot_desc_q[s*MS_DESC_W+:MS_DESC_W]     <= jobq_start_desc;
          slot_valid_q[s]                         <= 1'b1;
          slot_kill_q[s]                          <= (jobq_start_status != MS_ST_OK);
          slot_ring_q[s*MS_RING_W+:MS_RING_W]     <= jobq_start_ring;
          slot_index_q[s*IDX_W+:IDX_W]            <= jobq_start_index;
          slot_status_q[s*ST_W+:ST_W]             <= jobq_start_status;
          slot_err_addr_q[s*MS_AXI_AW+:MS_AXI_AW] <= {MS_AXI_AW{1'b0}};
          slot_err_resp_q[s*RESP_W+:RESP_W]       <= {RESP_W{1'b0}};
        end else begin
          if (jobq_slot_free[s]) begin
            slot_valid_q[s] <= 1'b0;
          end
          if ((err_hit | jobq_slot_kill[s]) & slot_valid_q[s]) begin
            slot_kill_q[s] <= 1'b1;
          end
          if (err_first) begin
            slot_status_q[s*ST_W+:ST_W]             <= err_status;
            slot_err_addr_q[s*MS_AXI_AW+:MS_AXI_AW] <= err_addr;
            slot_err_resp_q[s*RESP_W+:RESP_W]       <= err_resp;
          end else if (abort_first) begin
            slot_status_q[s*ST_W+:ST_W] <= MS_ST_ABORTED;
          end
        end
      end
    end
  endgenerate

  assign regs_slot_desc     = slot_desc_q;
  assign regs_slot_valid    = slot_valid_q;
  assign regs_slot_kill     = slot_kill_q;
  assign regs_slot_ring     = slot_ring_q;
  assign regs_slot_index    = slot_index_q;
  assign regs_slot_status   = slot_status_q;
  assign regs_slot_err_addr = slot_err_addr_q;
  assign regs_slot_err_resp = slot_err_resp_q;

endmodule
