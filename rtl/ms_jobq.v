// ============================================================================
// ms_jobq.v : descriptor rings, prefetch queue, job start and abort
// ============================================================================

module ms_jobq #(
    parameter ITERATIVE = 0
) (
    clk,
    rst_n,
    regs_ring_base,
    regs_ring_size,
    regs_ring_cmpl,
    regs_ring_prod,
    regs_ring_enable,
    regs_ring_weight,
    regs_ring_abort,
    regs_slot_desc,
    regs_slot_valid,
    regs_slot_kill,
    regs_slot_ring,
    regs_slot_index,
    regs_slot_status,
    regs_slot_err_addr,
    regs_slot_err_resp,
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
    llr_apri_busy
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  localparam IDX_W = MS_RING_IDX_W;
  localparam ST_W = MS_STATUS_W;
  localparam RESP_W = MS_RESP_W;
  localparam SIZE_W = MS_RING_SIZE_W;
  localparam WEIGHT_W = MS_RC_WEIGHT_W;
  localparam STATS_W = MS_DMA_STATS_W;
  localparam ENT_W = MS_PREFETCH_W;
  localparam COUNT_W = MS_PREFETCH_COUNT_W;
  localparam BEATS = MS_DESC_BEATS;
  localparam DESC_LSB = MS_DESC_ALIGN_W;
  localparam DESC_BASE_W = MS_AXI_AW - DESC_LSB;
  localparam REC_LSB = MS_CMPL_ALIGN_W;
  localparam REC_BASE_W = MS_AXI_AW - REC_LSB;
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] CHECK_STAGES = MS_CHECK_STAGES;
  localparam [COUNT_W-1:0] QUEUE_FULL = MS_PREFETCH;

  localparam FETCH_STATE_W = 2;
  localparam [FETCH_STATE_W-1:0] F_IDLE = 0;
  localparam [FETCH_STATE_W-1:0] F_ADDR = 1;
  localparam [FETCH_STATE_W-1:0] F_REQ = 2;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // The ring bases are aligned, so their low bits are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [MS_RINGS*MS_AXI_AW-1:0] regs_ring_base;
  input wire [MS_RINGS*MS_AXI_AW-1:0] regs_ring_cmpl;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [MS_RINGS*SIZE_W-1:0] regs_ring_size;
  input wire [MS_RINGS*IDX_W-1:0] regs_ring_prod;
  input wire [MS_RINGS-1:0] regs_ring_enable;
  input wire [MS_RINGS*WEIGHT_W-1:0] regs_ring_weight;
  input wire [MS_RINGS-1:0] regs_ring_abort;
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire [MS_SLOTS-1:0] regs_slot_valid;
  input wire [MS_SLOTS-1:0] regs_slot_kill;
  input wire [MS_SLOTS*MS_RING_W-1:0] regs_slot_ring;
  input wire [MS_SLOTS*IDX_W-1:0] regs_slot_index;
  input wire [MS_SLOTS*ST_W-1:0] regs_slot_status;
  input wire [MS_SLOTS*MS_AXI_AW-1:0] regs_slot_err_addr;
  input wire [MS_SLOTS*RESP_W-1:0] regs_slot_err_resp;

  output wire [MS_RINGS*IDX_W-1:0] jobq_ring_fetch;
  output wire [MS_RINGS*IDX_W-1:0] jobq_ring_done;
  output wire [MS_RINGS-1:0] jobq_ring_busy;
  output wire [MS_RINGS-1:0] jobq_ring_aborting;
  output wire [MS_RINGS-1:0] jobq_ring_abort_done;
  output wire [MS_RINGS-1:0] jobq_ring_done_irq;
  output wire jobq_start_valid;
  output wire [MS_TAG_W-1:0] jobq_start_slot;
  output wire [MS_RING_W-1:0] jobq_start_ring;
  output wire [IDX_W-1:0] jobq_start_index;
  output wire [MS_DESC_W-1:0] jobq_start_desc;
  output wire [ST_W-1:0] jobq_start_status;
  output wire [MS_SLOTS-1:0] jobq_slot_kill;
  output wire [MS_SLOTS-1:0] jobq_slot_free;
  output wire jobq_fetch_err_valid;
  output wire [MS_RING_W-1:0] jobq_fetch_err_ring;
  output wire [MS_AXI_AW-1:0] jobq_fetch_err_addr;
  output wire [RESP_W-1:0] jobq_fetch_err_resp;
  output wire jobq_cmpl_err_valid;
  output wire [MS_TAG_W-1:0] jobq_cmpl_err_slot;
  output wire [MS_AXI_AW-1:0] jobq_cmpl_err_addr;
  output wire [RESP_W-1:0] jobq_cmpl_err_resp;

  output wire jobq_fetch_valid;
  input wire dma_fetch_ready;
  output wire [MS_AXI_AW-1:0] jobq_fetch_addr;
  output wire [ENT_W-1:0] jobq_fetch_entry;
  input wire dma_desc_valid;
  input wire [ENT_W-1:0] dma_desc_entry;
  input wire dma_desc_beat;
  input wire [MS_AXI_DW-1:0] dma_desc_data;
  input wire [RESP_W-1:0] dma_desc_resp;
  output wire jobq_tile_valid;
  input wire dma_tile_ready;
  output wire [MS_TINFO_W-1:0] jobq_tile_info;
  output wire jobq_cmpl_valid;
  input wire dma_cmpl_ready;
  output wire [MS_AXI_AW-1:0] jobq_cmpl_addr;
  output wire [MS_CMPL_W-1:0] jobq_cmpl_data;
  input wire dma_cmpl_done;
  input wire [RESP_W-1:0] dma_cmpl_resp;
  input wire dma_end_valid;
  input wire [MS_TAG_W-1:0] dma_end_tag;
  input wire [STATS_W-1:0] dma_end_stats;
  input wire [MS_SLOTS-1:0] dma_wr_busy;
  input wire [MS_SLOTS-1:0] dma_rd_busy;
  input wire [MS_SLOTS-1:0] llr_apri_busy;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [        FETCH_STATE_W-1:0] fetch_state_q;
  reg  [                ENT_W-1:0] fetch_entry_q;
  reg  [            MS_AXI_AW-1:0] fetch_addr_q;
  reg  [          DESC_BASE_W-1:0] fetch_base_q;
  reg  [                IDX_W-1:0] fetch_offset_q;

  reg  [          MS_PREFETCH-1:0] ent_alloc_q;
  reg  [          MS_PREFETCH-1:0] ent_aborted_q;
  reg  [          MS_PREFETCH-1:0] ent_failed_q;
  reg  [          MS_PREFETCH-1:0] ent_dropped_q;
  reg  [    MS_PREFETCH*BEATS-1:0] ent_beats_q;
  reg  [MS_PREFETCH*MS_RING_W-1:0] ent_ring_q;
  reg  [    MS_PREFETCH*IDX_W-1:0] ent_index_q;
  reg  [MS_PREFETCH*MS_AXI_AW-1:0] ent_addr_q;
  reg  [MS_PREFETCH*MS_DESC_W-1:0] ent_desc_q;
  reg  [                ENT_W-1:0] head_q;
  reg  [                ENT_W-1:0] tail_q;
  reg  [              COUNT_W-1:0] queue_count_q;

  reg                              fail_valid_q;
  reg  [                ENT_W-1:0] fail_entry_q;
  reg  [            MS_RING_W-1:0] fail_ring_q;
  reg  [            MS_AXI_AW-1:0] fail_addr_q;
  reg  [               RESP_W-1:0] fail_resp_q;

  reg  [            MS_DESC_W-1:0] head_desc_q;
  reg  [            MS_RING_W-1:0] head_ring_q;
  reg  [             MS_RINGS-1:0] head_ring_onehot_q;
  reg                              head_aborted_q;
  reg  [                IDX_W-1:0] head_index_q;
  reg                              start_ready_q;

  reg  [             MS_SLOTS-1:0] slot_busy_q;
  reg  [   MS_SLOTS*MS_RING_W-1:0] slot_ring_q;

  reg  [                AGE_W-1:0] check_age_q;
  reg  [             MS_TAG_W-1:0] start_slot_q;
  reg  [           REC_BASE_W-1:0] rec_base_q;
  reg  [                IDX_W-1:0] rec_offset_q;
  reg  [           REC_BASE_W-1:0] rec_addr_q;

  wire [             MS_TAG_W-1:0] cmpl_slot;
  wire [             MS_SLOTS-1:0] cmpl_active;
  wire [             MS_RINGS-1:0] cmpl_halt;
  wire                             grant_fire;
  wire [            MS_RING_W-1:0] grant_ring;

  // --------------------------------------------------------------------------
  // Unpacked views
  // --------------------------------------------------------------------------
  wire [          DESC_BASE_W-1:0] ring_base          [   0:MS_RINGS-1];
  wire [           REC_BASE_W-1:0] ring_cmpl          [   0:MS_RINGS-1];
  wire [                IDX_W-1:0] ring_mask          [   0:MS_RINGS-1];
  wire [                IDX_W-1:0] ring_fetch         [   0:MS_RINGS-1];
  wire [            MS_RING_W-1:0] ent_ring           [0:MS_PREFETCH-1];
  wire [                IDX_W-1:0] ent_index          [0:MS_PREFETCH-1];
  wire [            MS_AXI_AW-1:0] ent_addr           [0:MS_PREFETCH-1];
  wire [            MS_DESC_W-1:0] ent_desc           [0:MS_PREFETCH-1];
  wire [                BEATS-1:0] ent_beats          [0:MS_PREFETCH-1];
  wire [            MS_RING_W-1:0] slot_ring          [   0:MS_SLOTS-1];

  // Next state of the entries and slots, for the registers that follow them
  wire [          MS_PREFETCH-1:0] ent_alloc_next;
  wire [          MS_PREFETCH-1:0] ent_failed_next;
  wire [          MS_PREFETCH-1:0] ent_dropped_next;
  wire [          MS_PREFETCH-1:0] ent_aborted_next;
  wire [          MS_PREFETCH-1:0] ent_ready_next;
  wire [            MS_RING_W-1:0] ent_ring_next      [0:MS_PREFETCH-1];
  wire [            MS_AXI_AW-1:0] ent_addr_next      [0:MS_PREFETCH-1];
  wire [             MS_SLOTS-1:0] slot_busy_next;
  wire [            MS_RING_W-1:0] slot_ring_next     [   0:MS_SLOTS-1];

  genvar r;
  genvar e;
  genvar s;
  generate
    for (r = 0; r < MS_RINGS; r = r + 1) begin : g_ring_view
      assign ring_base[r]  = regs_ring_base[r*MS_AXI_AW+DESC_LSB+:DESC_BASE_W];
      assign ring_cmpl[r]  = regs_ring_cmpl[r*MS_AXI_AW+REC_LSB+:REC_BASE_W];
      assign ring_mask[r]  = ~({IDX_W{1'b1}} << regs_ring_size[r*SIZE_W+:SIZE_W]);
      assign ring_fetch[r] = jobq_ring_fetch[r*IDX_W+:IDX_W];
    end

    for (e = 0; e < MS_PREFETCH; e = e + 1) begin : g_entry_view
      assign ent_ring[e]  = ent_ring_q[e*MS_RING_W+:MS_RING_W];
      assign ent_index[e] = ent_index_q[e*IDX_W+:IDX_W];
      assign ent_addr[e]  = ent_addr_q[e*MS_AXI_AW+:MS_AXI_AW];
      assign ent_desc[e]  = ent_desc_q[e*MS_DESC_W+:MS_DESC_W];
      assign ent_beats[e] = ent_beats_q[e*BEATS+:BEATS];
    end

    for (s = 0; s < MS_SLOTS; s = s + 1) begin : g_slot_view
      assign slot_ring[s] = slot_ring_q[s*MS_RING_W+:MS_RING_W];
    end
  endgenerate

  // ==========================================================================
  // Descriptor fetch error
  // ==========================================================================
  // A failing beat marks its entry at once so the entry never starts. The
  // halt is taken one cycle later, against the queue order of that cycle,
  // and is skipped if an older failure of the ring has dropped the entry.
  // The halt, its ring and the entry address are registered from the next
  // state of the entries, so the error outputs leave flops.
  wire beat_entry_live = ent_alloc_q[dma_desc_entry] & ~ent_failed_q[dma_desc_entry] &
                         ~ent_dropped_q[dma_desc_entry];
  // EXOKAY counts as OKAY, so only SLVERR and DECERR fail a beat
  wire beat_error = dma_desc_valid & dma_desc_resp[MS_RESP_ERR_BIT] & beat_entry_live;
  wire fail_now = fail_valid_q;
  wire [MS_RING_W-1:0] fail_ring = fail_ring_q;
  wire [ENT_W-1:0] fail_age = fail_entry_q - head_q;

  wire [ENT_W-1:0] fail_entry_next = beat_error ? dma_desc_entry : fail_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid_q <= 1'b0;
      fail_entry_q <= {ENT_W{1'b0}};
      fail_ring_q  <= {MS_RING_W{1'b0}};
      fail_addr_q  <= {MS_AXI_AW{1'b0}};
      fail_resp_q  <= {RESP_W{1'b0}};
    end else begin
      fail_valid_q <= beat_error & ~ent_dropped_next[dma_desc_entry];
      fail_ring_q  <= ent_ring_next[fail_entry_next];
      fail_addr_q  <= ent_addr_next[fail_entry_next];
      if (beat_error) begin
        fail_entry_q <= dma_desc_entry;
        fail_resp_q  <= dma_desc_resp;
      end
    end
  end

  // ==========================================================================
  // Rings and round robin
  // ==========================================================================
  // A ring is busy while it owns a live entry or a started job. The flag is
  // registered from the next state of the entries and slots.
  wire [MS_RINGS-1:0] ring_busy_next;

  generate
    for (r = 0; r < MS_RINGS; r = r + 1) begin : g_ring
      wire [MS_PREFETCH-1:0] ent_hit_next;
      wire [MS_SLOTS-1:0] slot_hit_next;

      for (e = 0; e < MS_PREFETCH; e = e + 1) begin : g_ring_entry
        assign ent_hit_next[e] = ent_alloc_next[e] & ~ent_dropped_next[e] & ~ent_failed_next[e] &
                                 (ent_ring_next[e] == r);
      end

      for (s = 0; s < MS_SLOTS; s = s + 1) begin : g_ring_slot
        assign slot_hit_next[s] = slot_busy_next[s] & (slot_ring_next[s] == r);
      end

      assign ring_busy_next[r] = (|ent_hit_next) | (|slot_hit_next);
    end
  endgenerate

  ms_jobq_ring u_ring (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_ring_prod      (regs_ring_prod),
      .regs_ring_enable    (regs_ring_enable),
      .regs_ring_weight    (regs_ring_weight),
      .regs_ring_abort     (regs_ring_abort),
      .fail_valid          (fail_now),
      .fail_ring           (fail_ring),
      .fail_index          (ent_index[fail_entry_q]),
      .ring_busy_next      (ring_busy_next),
      .cmpl_halt           (cmpl_halt),
      .fetch_free          ((fetch_state_q == F_IDLE) & (queue_count_q != QUEUE_FULL)),
      .grant_fire          (grant_fire),
      .grant_ring          (grant_ring),
      .jobq_ring_fetch     (jobq_ring_fetch),
      .jobq_ring_busy      (jobq_ring_busy),
      .jobq_ring_aborting  (jobq_ring_aborting),
      .jobq_ring_abort_done(jobq_ring_abort_done)
  );

  // ==========================================================================
  // Fetch request
  // ==========================================================================
  // The base and the masked index are taken with the grant. A ring's base
  // and size can only be written while the ring is disabled and idle, so
  // they cannot change between the grant and the address cycle.
  wire [DESC_BASE_W-1:0] fetch_desc_addr = fetch_base_q +
                                           {{(DESC_BASE_W - IDX_W) {1'b0}}, fetch_offset_q};
  wire fetch_fire = (fetch_state_q == F_REQ) & dma_fetch_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_state_q  <= F_IDLE;
      fetch_entry_q  <= {ENT_W{1'b0}};
      fetch_addr_q   <= {MS_AXI_AW{1'b0}};
      fetch_base_q   <= {DESC_BASE_W{1'b0}};
      fetch_offset_q <= {IDX_W{1'b0}};
    end else begin
      case (fetch_state_q)
        F_IDLE: begin
          if (grant_fire) begin
            fetch_state_q  <= F_ADDR;
            fetch_entry_q  <= tail_q;
            fetch_base_q   <= ring_base[grant_ring];
            fetch_offset_q <= ring_fetch[grant_ring] & ring_mask[grant_ring];
          end
        end
        F_ADDR: begin
          fetch_state_q <= F_REQ;
          fetch_addr_q  <= {fetch_desc_addr, {DESC_LSB{1'b0}}};
        end
        default: begin
          if (fetch_fire) begin
            fetch_state_q <= F_IDLE;
          end
        end
      endcase
    end
  end

  assign jobq_fetch_valid = (fetch_state_q == F_REQ);
  assign jobq_fetch_addr  = fetch_addr_q;
  assign jobq_fetch_entry = fetch_entry_q;

  // ==========================================================================
  // Prefetch queue
  // ==========================================================================
  wire [MS_DESC_W-1:0] head_desc = head_desc_q;
  wire [MS_RING_W-1:0] head_ring = head_ring_q;
  wire [IDX_W-1:0] head_index = head_index_q;
  wire head_full = (ent_beats[head_q] == {BEATS{1'b1}});
  wire head_bad = ent_failed_q[head_q] | ent_dropped_q[head_q];
  wire head_ready = ent_alloc_q[head_q] & head_full & ~head_bad;
  wire head_discard = ent_alloc_q[head_q] & head_full & head_bad;
  wire start_fire;
  wire queue_pop = start_fire | head_discard;
  wire [ENT_W-1:0] head_next = head_q + {{(ENT_W - 1) {1'b0}}, queue_pop};

  generate
    for (e = 0; e < MS_PREFETCH; e = e + 1) begin : g_entry
      localparam [ENT_W-1:0] ENT_ID = e;
      wire [ENT_W-1:0] ent_age = ENT_ID - head_q;
      wire alloc_hit = grant_fire & (tail_q == ENT_ID);
      wire pop_hit = queue_pop & (head_q == ENT_ID);
      wire beat_hit = dma_desc_valid & (dma_desc_entry == ENT_ID);
      wire beat_low = beat_hit & ~dma_desc_beat;
      wire beat_high = beat_hit & dma_desc_beat;
      wire drop_hit = fail_now & ent_alloc_q[e] & (ent_ring[e] == fail_ring) &
                      (ent_age >= fail_age);
      wire abort_hit = ent_alloc_q[e] & regs_ring_abort[ent_ring[e]];
      wire addr_hit = (fetch_state_q == F_ADDR) & (fetch_entry_q == ENT_ID);
      wire full_next = ((ent_beats[e] | {beat_high, beat_low}) == {BEATS{1'b1}});
      wire bad_next = ent_failed_q[e] | (beat_hit & beat_error) | ent_dropped_q[e] | drop_hit;

      // Next state
      assign ent_alloc_next[e] = alloc_hit | (ent_alloc_q[e] & ~pop_hit);
      assign ent_failed_next[e] = ~alloc_hit & (ent_failed_q[e] | (beat_hit & beat_error));
      assign ent_dropped_next[e] = ~alloc_hit & (ent_dropped_q[e] | drop_hit);
      assign ent_aborted_next[e] = ~alloc_hit & (ent_aborted_q[e] | abort_hit);

      // An allocation only takes a free entry, so it is left out of the ready
      // flag, which then does not wait for the grant
      assign ent_ready_next[e] = ent_alloc_q[e] & ~pop_hit & full_next & ~bad_next;
      assign ent_ring_next[e] = alloc_hit ? grant_ring : ent_ring[e];
      assign ent_addr_next[e] = addr_hit ? {fetch_desc_addr, {DESC_LSB{1'b0}}} : ent_addr[e];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ent_alloc_q[e]                     <= 1'b0;
          ent_aborted_q[e]                   <= 1'b0;
          ent_failed_q[e]                    <= 1'b0;
          ent_dropped_q[e]                   <= 1'b0;
          ent_beats_q[e*BEATS+:BEATS]        <= {BEATS{1'b0}};
          ent_ring_q[e*MS_RING_W+:MS_RING_W] <= {MS_RING_W{1'b0}};
          ent_index_q[e*IDX_W+:IDX_W]        <= {IDX_W{1'b0}};
          ent_addr_q[e*MS_AXI_AW+:MS_AXI_AW] <= {MS_AXI_AW{1'b0}};
        end else if (alloc_hit) begin
          ent_alloc_q[e]                     <= 1'b1;
          ent_aborted_q[e]                   <= 1'b0;
          ent_failed_q[e]                    <= 1'b0;
          ent_dropped_q[e]                   <= 1'b0;
          ent_beats_q[e*BEATS+:BEATS]        <= {BEATS{1'b0}};
          ent_ring_q[e*MS_RING_W+:MS_RING_W] <= grant_ring;
          ent_index_q[e*IDX_W+:IDX_W]        <= ring_fetch[grant_ring];
        end else begin
          if (pop_hit) begin
            ent_alloc_q[e] <= 1'b0;
          end
          if (abort_hit) begin
            ent_aborted_q[e] <= 1'b1;
          end
          if (beat_hit & beat_error) begin
            ent_failed_q[e] <= 1'b1;
          end
          if (drop_hit) begin
            ent_dropped_q[e] <= 1'b1;
          end
          if (beat_low) begin
            ent_beats_q[e*BEATS] <= 1'b1;
          end
          if (beat_high) begin
            ent_beats_q[e*BEATS+1] <= 1'b1;
          end
          if (addr_hit) begin
            ent_addr_q[e*MS_AXI_AW+:MS_AXI_AW] <= {fetch_desc_addr, {DESC_LSB{1'b0}}};
          end
        end
      end

      always @(posedge clk) begin
        if (beat_low) begin
          ent_desc_q[e*MS_DESC_W+:MS_AXI_DW] <= dma_desc_data;
        end
        if (beat_high) begin
          ent_desc_q[e*MS_DESC_W+MS_AXI_DW+:MS_AXI_DW] <= dma_desc_data;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q        <= {ENT_W{1'b0}};
      tail_q        <= {ENT_W{1'b0}};
      queue_count_q <= {COUNT_W{1'b0}};
    end else begin
      if (grant_fire) begin
        tail_q <= tail_q + 1'b1;
      end
      if (queue_pop) begin
        head_q <= head_q + 1'b1;
      end
      queue_count_q <= queue_count_q + {{(COUNT_W - 1) {1'b0}}, grant_fire} -
                       {{(COUNT_W - 1) {1'b0}}, queue_pop};
    end
  end

  // Head registers, loaded with the next state of the next head entry
  wire head_alloc = grant_fire & (tail_q == head_next);
  wire head_beat = dma_desc_valid & (dma_desc_entry == head_next);
  wire [MS_DESC_W-1:0] head_desc_stored = ent_desc[head_next];
  wire [MS_DESC_W-1:0] head_desc_next = {
    (head_beat & dma_desc_beat) ? dma_desc_data : head_desc_stored[MS_DESC_W-1:MS_AXI_DW],
    (head_beat & ~dma_desc_beat) ? dma_desc_data : head_desc_stored[MS_AXI_DW-1:0]
  };

  always @(posedge clk) begin
    head_desc_q <= head_desc_next;
  end

  // The start status takes a one-hot copy of the head ring, because a ring
  // abort reaches it from the port in the same cycle
  wire [MS_RING_W-1:0] head_ring_next = ent_ring_next[head_next];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_ring_q        <= {MS_RING_W{1'b0}};
      head_ring_onehot_q <= {{(MS_RINGS - 1) {1'b0}}, 1'b1};
      head_index_q       <= {IDX_W{1'b0}};
      head_aborted_q     <= 1'b0;
    end else begin
      head_ring_q        <= head_ring_next;
      head_ring_onehot_q <= {{(MS_RINGS - 1) {1'b0}}, 1'b1} << head_ring_next;
      head_index_q       <= head_alloc ? ring_fetch[grant_ring] : ent_index[head_next];
      head_aborted_q     <= ent_aborted_next[head_next];
    end
  end

  assign jobq_fetch_err_valid = fail_valid_q;
  assign jobq_fetch_err_ring  = fail_ring_q;
  assign jobq_fetch_err_addr  = fail_addr_q;
  assign jobq_fetch_err_resp  = fail_resp_q;

  // ==========================================================================
  // Job start
  // ==========================================================================
  // The check pipeline runs on the head entry all the time, and its answer
  // belongs to the head once the head has been ready for CHECK_STAGES cycles.
  wire check_ok;

  ms_jobq_check #(
      .ITERATIVE(ITERATIVE)
  ) u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .check_desc(head_desc),
      .check_ring(head_ring),
      .check_ok  (check_ok)
  );

  wire check_done = (check_age_q == CHECK_STAGES);
  wire head_aborted = head_aborted_q | (|(regs_ring_abort & head_ring_onehot_q));
  wire head_stream = check_ok & (head_desc[MS_D_FLAG_APRIORI] | head_desc[MS_D_FLAG_STREAM]);

  // A job starts once its head entry has been ready for CHECK_STAGES cycles
  // and its slot is free. The start is registered from the next state of the
  // head entry, the check count and the slot, so jobq_start_valid leaves a
  // flop. A pop clears the count, so only the present head matters.
  wire check_done_next = ~queue_pop &
                         (check_done | (head_ready & (check_age_q == CHECK_STAGES - 1'b1)));

  assign start_fire = start_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_age_q   <= {AGE_W{1'b0}};
      start_slot_q  <= {MS_TAG_W{1'b0}};
      start_ready_q <= 1'b0;
    end else begin
      if (queue_pop) begin
        check_age_q <= {AGE_W{1'b0}};
      end else if (head_ready & ~check_done) begin
        check_age_q <= check_age_q + 1'b1;
      end
      if (start_fire) begin
        start_slot_q <= start_slot_q + 1'b1;
      end
      start_ready_q <= check_done_next & ent_ready_next[head_q] & ~slot_busy_next[start_slot_q];
    end
  end

  // Started jobs by slot, kept as ms_regs keeps its slot table, which sets a
  // slot on jobq_start_valid and clears it on jobq_slot_free
  generate
    for (s = 0; s < MS_SLOTS; s = s + 1) begin : g_slot
      localparam [MS_TAG_W-1:0] SLOT_ID = s;
      wire start_hit = start_fire & (start_slot_q == SLOT_ID);

      assign slot_busy_next[s] = start_hit | (slot_busy_q[s] & ~jobq_slot_free[s]);
      assign slot_ring_next[s] = start_hit ? head_ring : slot_ring[s];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_busy_q[s]                      <= 1'b0;
          slot_ring_q[s*MS_RING_W+:MS_RING_W] <= {MS_RING_W{1'b0}};
        end else begin
          slot_busy_q[s]                      <= slot_busy_next[s];
          slot_ring_q[s*MS_RING_W+:MS_RING_W] <= slot_ring_next[s];
        end
      end
    end
  endgenerate

  // Completion record address of the head job, ready within the check cycles
  wire [REC_BASE_W-1:0] head_cmpl_base = ring_cmpl[head_ring];
  wire [IDX_W-1:0] head_offset = head_index & ring_mask[head_ring];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_base_q   <= {REC_BASE_W{1'b0}};
      rec_offset_q <= {IDX_W{1'b0}};
      rec_addr_q   <= {REC_BASE_W{1'b0}};
    end else begin
      rec_base_q   <= head_cmpl_base;
      rec_offset_q <= head_offset;
      rec_addr_q   <= rec_base_q + {{(REC_BASE_W - IDX_W) {1'b0}}, rec_offset_q};
    end
  end

  assign jobq_start_valid  = start_fire;
  assign jobq_start_slot   = start_slot_q;
  assign jobq_start_ring   = head_ring;
  assign jobq_start_index  = head_index;
  assign jobq_start_desc   = head_desc;
  assign jobq_start_status = head_aborted ? MS_ST_ABORTED : check_ok ? MS_ST_OK : MS_ST_INVALID;

  // ==========================================================================
  // Abort kill of started jobs
  // ==========================================================================
  // A job whose record is already formed keeps the status in that record.
  generate
    for (s = 0; s < MS_SLOTS; s = s + 1) begin : g_kill
      assign jobq_slot_kill[s] = slot_busy_q[s] & regs_ring_abort[slot_ring[s]] & ~cmpl_active[s];
    end
  endgenerate

  // ==========================================================================
  // Tile commands
  // ==========================================================================
  ms_jobq_tile u_tile (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (start_fire),
      .start_slot     (start_slot_q),
      .start_rb_count (head_desc[MS_D_RB_COUNT_LSB+:MS_RB_W]),
      .start_reload   (check_ok & head_desc[MS_D_FLAG_RELOAD]),
      .start_spill    (check_ok & head_desc[MS_D_FLAG_SPILL]),
      .start_permute  (check_ok & ~head_aborted & head_desc[MS_D_FLAG_PERMUTE]),
      .start_fence    (head_desc[MS_D_FLAG_FENCE]),
      .start_empty    (~check_ok | (head_aborted & ~head_stream)),
      .start_stream   (head_stream),
      .cmpl_slot      (cmpl_slot),
      .regs_slot_kill (regs_slot_kill),
      .jobq_tile_valid(jobq_tile_valid),
      .dma_tile_ready (dma_tile_ready),
      .jobq_tile_info (jobq_tile_info)
  );

  // ==========================================================================
  // Completions
  // ==========================================================================
  ms_jobq_cmpl u_cmpl (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_valid        (start_fire),
      .start_slot         (start_slot_q),
      .start_cmpl_addr    ({rec_addr_q, {REC_LSB{1'b0}}}),
      .regs_ring_abort    (regs_ring_abort),
      .regs_slot_desc     (regs_slot_desc),
      .regs_slot_valid    (regs_slot_valid),
      .regs_slot_ring     (regs_slot_ring),
      .regs_slot_index    (regs_slot_index),
      .regs_slot_status   (regs_slot_status),
      .regs_slot_err_addr (regs_slot_err_addr),
      .regs_slot_err_resp (regs_slot_err_resp),
      .dma_end_valid      (dma_end_valid),
      .dma_end_tag        (dma_end_tag),
      .dma_end_stats      (dma_end_stats),
      .dma_wr_busy        (dma_wr_busy),
      .dma_rd_busy        (dma_rd_busy),
      .llr_apri_busy      (llr_apri_busy),
      .jobq_cmpl_valid    (jobq_cmpl_valid),
      .dma_cmpl_ready     (dma_cmpl_ready),
      .jobq_cmpl_addr     (jobq_cmpl_addr),
      .jobq_cmpl_data     (jobq_cmpl_data),
      .dma_cmpl_done      (dma_cmpl_done),
      .dma_cmpl_resp      (dma_cmpl_resp),
      .jobq_slot_free     (jobq_slot_free),
      .jobq_ring_done     (jobq_ring_done),
      .jobq_ring_done_irq (jobq_ring_done_irq),
      .jobq_cmpl_err_valid(jobq_cmpl_err_valid),
      .jobq_cmpl_err_slot (jobq_cmpl_err_slot),
      .jobq_cmpl_err_addr (jobq_cmpl_err_addr),
      .jobq_cmpl_err_resp (jobq_cmpl_err_resp),
      .cmpl_slot          (cmpl_slot),
      .cmpl_active        (cmpl_active),
      .cmpl_halt          (cmpl_halt)
  );

endmodule
