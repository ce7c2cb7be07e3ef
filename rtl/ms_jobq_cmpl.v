// ============================================================================
// ms_jobq_cmpl.v : completion records in start order
// ============================================================================

module ms_jobq_cmpl (
    clk,
    rst_n,
    start_valid,
    start_slot,
    start_cmpl_addr,
    regs_ring_abort,
    regs_slot_desc,
    regs_slot_valid,
    regs_slot_ring,
    regs_slot_index,
    regs_slot_status,
    regs_slot_err_addr,
    regs_slot_err_resp,
    dma_end_valid,
    dma_end_tag,
    dma_end_stats,
    dma_wr_busy,
    dma_rd_busy,
    llr_apri_busy,
    jobq_cmpl_valid,
    dma_cmpl_ready,
    jobq_cmpl_addr,
    jobq_cmpl_data,
    dma_cmpl_done,
    dma_cmpl_resp,
    jobq_slot_free,
    jobq_ring_done,
    jobq_ring_done_irq,
    jobq_cmpl_err_valid,
    jobq_cmpl_err_slot,
    jobq_cmpl_err_addr,
    jobq_cmpl_err_resp,
    cmpl_slot,
    cmpl_active,
    cmpl_halt
);

  `include "ms_defs.vh"

  localparam IDX_W = MS_RING_IDX_W;
  localparam ST_W = MS_STATUS_W;
  localparam RESP_W = MS_RESP_W;
  localparam WORD_W = MS_DESC_W / MS_DESC_WORDS;
  localparam STATS_W = MS_DMA_STATS_W;
  localparam HI_W = MS_AXI_AW - WORD_W;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] C_IDLE = 0;
  localparam [STATE_W-1:0] C_REQ = 1;
  localparam [STATE_W-1:0] C_WAIT = 2;

  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire [MS_TAG_W-1:0] start_slot;
  input wire [MS_AXI_AW-1:0] start_cmpl_addr;
  input wire [MS_RINGS-1:0] regs_ring_abort;
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire [MS_SLOTS-1:0] regs_slot_valid;
  input wire [MS_SLOTS*MS_RING_W-1:0] regs_slot_ring;
  input wire [MS_SLOTS*IDX_W-1:0] regs_slot_index;
  input wire [MS_SLOTS*ST_W-1:0] regs_slot_status;
  input wire [MS_SLOTS*MS_AXI_AW-1:0] regs_slot_err_addr;
  input wire [MS_SLOTS*RESP_W-1:0] regs_slot_err_resp;
  input wire dma_end_valid;
  input wire [MS_TAG_W-1:0] dma_end_tag;
  input wire [STATS_W-1:0] dma_end_stats;
  input wire [MS_SLOTS-1:0] dma_wr_busy;
  input wire [MS_SLOTS-1:0] dma_rd_busy;
  input wire [MS_SLOTS-1:0] llr_apri_busy;
  output wire jobq_cmpl_valid;
  input wire dma_cmpl_ready;
  output wire [MS_AXI_AW-1:0] jobq_cmpl_addr;
  output wire [MS_CMPL_W-1:0] jobq_cmpl_data;
  input wire dma_cmpl_done;
  input wire [RESP_W-1:0] dma_cmpl_resp;
  output wire [MS_SLOTS-1:0] jobq_slot_free;
  output wire [MS_RINGS*IDX_W-1:0] jobq_ring_done;
  output wire [MS_RINGS-1:0] jobq_ring_done_irq;
  output wire jobq_cmpl_err_valid;
  output wire [MS_TAG_W-1:0] jobq_cmpl_err_slot;
  output wire [MS_AXI_AW-1:0] jobq_cmpl_err_addr;
  output wire [RESP_W-1:0] jobq_cmpl_err_resp;
  output wire [MS_TAG_W-1:0] cmpl_slot;
  output wire [MS_SLOTS-1:0] cmpl_active;
  output wire [MS_RINGS-1:0] cmpl_halt;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [          MS_SLOTS-1:0] end_seen_q;
  reg  [  MS_SLOTS*STATS_W-1:0] end_stats_q;
  reg  [MS_SLOTS*MS_AXI_AW-1:0] rec_addr_q;

  reg  [           STATE_W-1:0] state_q;
  reg  [          MS_TAG_W-1:0] slot_q;
  reg  [         MS_RING_W-1:0] ring_q;
  reg  [             IDX_W-1:0] index_q;
  reg                           irq_q;
  reg  [         MS_AXI_AW-1:0] addr_q;
  reg  [         MS_CMPL_W-1:0] data_q;
  reg  [    MS_RINGS*IDX_W-1:0] done_q;

  // --------------------------------------------------------------------------
  // Job-end flags and statistics
  // --------------------------------------------------------------------------
  wire                          cmpl_fire = (state_q == C_WAIT) & dma_cmpl_done;
  wire                          cmpl_ok = ~dma_cmpl_resp[MS_RESP_ERR_BIT];

  genvar s;
  generate
    for (s = 0; s < MS_SLOTS; s = s + 1) begin : g_slot
      wire end_hit = dma_end_valid & (dma_end_tag == s);
      wire free_hit = cmpl_fire & (slot_q == s);
      wire start_hit = start_valid & (start_slot == s);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          end_seen_q[s] <= 1'b0;
        end else if (end_hit) begin
          end_seen_q[s] <= 1'b1;
        end else if (free_hit) begin
          end_seen_q[s] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (end_hit) begin
          end_stats_q[s*STATS_W+:STATS_W] <= dma_end_stats;
        end
        if (start_hit) begin
          rec_addr_q[s*MS_AXI_AW+:MS_AXI_AW] <= start_cmpl_addr;
        end
      end

      assign jobq_slot_free[s] = free_hit;
      assign cmpl_active[s]    = (state_q != C_IDLE) & (slot_q == s);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Record of the oldest job
  // --------------------------------------------------------------------------
  wire [WORD_W-1:0] slot_cookie[0:MS_SLOTS-1];
  wire [MS_SLOTS-1:0] slot_irq;
  wire [MS_RING_W-1:0] slot_ring[0:MS_SLOTS-1];
  wire [IDX_W-1:0] slot_index[0:MS_SLOTS-1];
  wire [ST_W-1:0] slot_status[0:MS_SLOTS-1];
  wire [MS_AXI_AW-1:0] slot_err_addr[0:MS_SLOTS-1];
  wire [RESP_W-1:0] slot_err_resp[0:MS_SLOTS-1];
  wire [STATS_W-1:0] slot_stats[0:MS_SLOTS-1];
  wire [MS_AXI_AW-1:0] slot_rec_addr[0:MS_SLOTS-1];

  generate
    for (s = 0; s < MS_SLOTS; s = s + 1) begin : g_view
      assign slot_cookie[s]   = regs_slot_desc[s*MS_DESC_W+MS_D_COOKIE_LSB+:WORD_W];
      assign slot_irq[s]      = regs_slot_desc[s*MS_DESC_W+MS_D_FLAG_IRQ];
      assign slot_ring[s]     = regs_slot_ring[s*MS_RING_W+:MS_RING_W];
      assign slot_index[s]    = regs_slot_index[s*IDX_W+:IDX_W];
      assign slot_status[s]   = regs_slot_status[s*ST_W+:ST_W];
      assign slot_err_addr[s] = regs_slot_err_addr[s*MS_AXI_AW+:MS_AXI_AW];
      assign slot_err_resp[s] = regs_slot_err_resp[s*RESP_W+:RESP_W];
      assign slot_stats[s]    = end_stats_q[s*STATS_W+:STATS_W];
      assign slot_rec_addr[s] = rec_addr_q[s*MS_AXI_AW+:MS_AXI_AW];
    end
  endgenerate

  wire [MS_RING_W-1:0] job_ring = slot_ring[slot_q];
  wire [IDX_W-1:0] job_index = slot_index[slot_q];
  wire [ST_W-1:0] job_status = slot_status[slot_q];
  wire [MS_AXI_AW-1:0] job_err_addr = slot_err_addr[slot_q];
  wire [RESP_W-1:0] job_err_resp = slot_err_resp[slot_q];
  wire [STATS_W-1:0] job_stats = slot_stats[slot_q];
  wire job_has_err = (job_status == MS_ST_RD_ERR) | (job_status == MS_ST_WR_ERR) |
                     (job_status == MS_ST_FRAME_ERR);
  wire [MS_AXI_AW-1:0] job_rec_addr = slot_rec_addr[slot_q];

  // An abort of the job's ring in this cycle holds the record back one cycle,
  // so the record carries the ABORTED status that the kill writes. A job that
  // still owes a-priori frames waits for them, because its killed tiles pass
  // ms_rot without them.
  wire job_drained = ~dma_wr_busy[slot_q] & ~llr_apri_busy[slot_q];
  wire job_ready = regs_slot_valid[slot_q] & end_seen_q[slot_q] & job_drained &
                   ~dma_rd_busy[slot_q] & ~regs_ring_abort[job_ring];

  reg [MS_CMPL_W-1:0] job_record;

  always @* begin
    job_record                            = {MS_CMPL_W{1'b0}};
    job_record[MS_C_COOKIE_LSB+:WORD_W]   = slot_cookie[slot_q];
    job_record[MS_C_STATUS_LSB+:ST_W]     = job_status;
    job_record[MS_C_RING_LSB+:MS_RING_W]  = job_ring;
    job_record[MS_C_SLOT_LSB+:MS_TAG_W]   = slot_q;
    job_record[MS_C_INDEX_LSB+:IDX_W]     = job_index;
    job_record[MS_C_VECTORS_LSB+:STATS_W] = job_stats;
    if (job_has_err) begin
      job_record[MS_C_ERR_LO_LSB+:WORD_W]   = job_err_addr[WORD_W-1:0];
      job_record[MS_C_ERR_HI_LSB+:HI_W]     = job_err_addr[MS_AXI_AW-1:WORD_W];
      job_record[MS_C_ERR_RESP_LSB+:RESP_W] = job_err_resp;
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= C_IDLE;
      slot_q  <= {MS_TAG_W{1'b0}};
      ring_q  <= {MS_RING_W{1'b0}};
      index_q <= {IDX_W{1'b0}};
      irq_q   <= 1'b0;
      addr_q  <= {MS_AXI_AW{1'b0}};
      data_q  <= {MS_CMPL_W{1'b0}};
    end else begin
      case (state_q)
        C_IDLE: begin
          if (job_ready) begin
            state_q <= C_REQ;
            ring_q  <= job_ring;
            index_q <= job_index;
            irq_q   <= slot_irq[slot_q];
            addr_q  <= job_rec_addr;
            data_q  <= job_record;
          end
        end
        C_REQ: begin
          if (dma_cmpl_ready) begin
            state_q <= C_WAIT;
          end
        end
        default: begin
          if (dma_cmpl_done) begin
            state_q <= C_IDLE;
            slot_q  <= slot_q + 1'b1;
          end
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Completion index
  // --------------------------------------------------------------------------
  // DONE takes the index after the job rather than counting, so a record lost
  // to a write error leaves DONE at that job.
  wire [IDX_W-1:0] done_next = index_q + 1'b1;

  genvar r;
  generate
    for (r = 0; r < MS_RINGS; r = r + 1) begin : g_ring
      wire ring_hit = cmpl_fire & (ring_q == r);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          done_q[r*IDX_W+:IDX_W] <= {IDX_W{1'b0}};
        end else if (ring_hit & cmpl_ok) begin
          done_q[r*IDX_W+:IDX_W] <= done_next;
        end
      end

      assign jobq_ring_done_irq[r] = ring_hit & cmpl_ok & irq_q;
      assign cmpl_halt[r]          = ring_hit & ~cmpl_ok;
    end
  endgenerate

  assign jobq_cmpl_valid     = (state_q == C_REQ);
  assign jobq_cmpl_addr      = addr_q;
  assign jobq_cmpl_data      = data_q;
  assign jobq_ring_done      = done_q;
  assign jobq_cmpl_err_valid = cmpl_fire & ~cmpl_ok;
  assign jobq_cmpl_err_slot  = slot_q;
  assign jobq_cmpl_err_addr  = addr_q;
  assign jobq_cmpl_err_resp  = dma_cmpl_resp;
  assign cmpl_slot           = slot_q;

endmodule
