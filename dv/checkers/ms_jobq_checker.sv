// ============================================================================
// ms_jobq_checker.sv : ring, prefetch, slot and completion assertions
// ============================================================================

module ms_jobq_checker (
    clk,
    rst_n,
    grant_fire,
    grant_ring,
    jobq_ring_busy,
    jobq_ring_abort_done,
    ent_alloc_q,
    ent_dropped_q,
    ent_failed_q,
    ent_aborted_q,
    tail_q,
    head_aborted_q,
    head_ring_onehot_q,
    queue_count_q,
    queue_pop,
    head_q,
    head_ready,
    check_done,
    start_slot_q,
    ent_ring_q,
    ent_index_q,
    ent_addr_q,
    ent_desc_q,
    head_ring_q,
    head_index_q,
    head_desc_q,
    beat_error,
    fail_entry_q,
    jobq_fetch_err_valid,
    jobq_fetch_err_ring,
    jobq_fetch_err_addr,
    jobq_fetch_valid,
    dma_fetch_ready,
    jobq_fetch_addr,
    jobq_fetch_entry,
    dma_desc_valid,
    dma_desc_entry,
    dma_desc_beat,
    regs_slot_desc,
    regs_slot_valid,
    regs_slot_ring,
    slot_busy_q,
    slot_ring_q,
    jobq_start_valid,
    jobq_start_slot,
    jobq_start_status,
    jobq_slot_kill,
    jobq_slot_free,
    jobq_tile_valid,
    dma_tile_ready,
    jobq_tile_info,
    jobq_cmpl_valid,
    dma_cmpl_ready,
    jobq_cmpl_addr,
    jobq_cmpl_data,
    dma_cmpl_done,
    dma_end_valid,
    dma_end_tag,
    dma_wr_busy,
    dma_rd_busy,
    llr_apri_busy
);

  `include "ms_defs.vh"

  input logic clk;
  input logic rst_n;

  // rings
  input logic grant_fire;
  input logic [MS_RING_W-1:0] grant_ring;
  input logic [MS_RINGS-1:0] jobq_ring_busy;
  input logic [MS_RINGS-1:0] jobq_ring_abort_done;

  // prefetch queue
  input logic [MS_PREFETCH-1:0] ent_alloc_q;
  input logic [MS_PREFETCH-1:0] ent_dropped_q;
  input logic [MS_PREFETCH-1:0] ent_failed_q;
  input logic [MS_PREFETCH-1:0] ent_aborted_q;
  input logic [MS_PREFETCH_W-1:0] tail_q;
  input logic head_aborted_q;
  input logic [MS_RINGS-1:0] head_ring_onehot_q;
  input logic [MS_PREFETCH_COUNT_W-1:0] queue_count_q;
  input logic queue_pop;
  input logic [MS_PREFETCH_W-1:0] head_q;
  input logic head_ready;
  input logic check_done;
  input logic [MS_TAG_W-1:0] start_slot_q;
  input logic [MS_PREFETCH*MS_RING_W-1:0] ent_ring_q;
  input logic [MS_PREFETCH*MS_RING_IDX_W-1:0] ent_index_q;
  input logic [MS_PREFETCH*MS_AXI_AW-1:0] ent_addr_q;
  input logic [MS_PREFETCH*MS_DESC_W-1:0] ent_desc_q;
  input logic [MS_RING_W-1:0] head_ring_q;
  input logic [MS_RING_IDX_W-1:0] head_index_q;
  input logic [MS_DESC_W-1:0] head_desc_q;
  input logic beat_error;
  input logic [MS_PREFETCH_W-1:0] fail_entry_q;
  input logic jobq_fetch_err_valid;
  input logic [MS_RING_W-1:0] jobq_fetch_err_ring;
  input logic [MS_AXI_AW-1:0] jobq_fetch_err_addr;
  input logic jobq_fetch_valid;
  input logic dma_fetch_ready;
  input logic [MS_AXI_AW-1:0] jobq_fetch_addr;
  input logic [MS_PREFETCH_W-1:0] jobq_fetch_entry;
  input logic dma_desc_valid;
  input logic [MS_PREFETCH_W-1:0] dma_desc_entry;
  input logic dma_desc_beat;

  // slots
  input logic [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input logic [MS_SLOTS-1:0] regs_slot_valid;
  input logic [MS_SLOTS*MS_RING_W-1:0] regs_slot_ring;
  input logic [MS_SLOTS-1:0] slot_busy_q;
  input logic [MS_SLOTS*MS_RING_W-1:0] slot_ring_q;
  input logic jobq_start_valid;
  input logic [MS_TAG_W-1:0] jobq_start_slot;
  input logic [MS_STATUS_W-1:0] jobq_start_status;
  input logic [MS_SLOTS-1:0] jobq_slot_kill;
  input logic [MS_SLOTS-1:0] jobq_slot_free;

  // tiles
  input logic jobq_tile_valid;
  input logic dma_tile_ready;
  input logic [MS_TINFO_W-1:0] jobq_tile_info;

  // completions
  input logic jobq_cmpl_valid;
  input logic dma_cmpl_ready;
  input logic [MS_AXI_AW-1:0] jobq_cmpl_addr;
  input logic [MS_CMPL_W-1:0] jobq_cmpl_data;
  input logic dma_cmpl_done;
  input logic dma_end_valid;
  input logic [MS_TAG_W-1:0] dma_end_tag;
  input logic [MS_SLOTS-1:0] dma_wr_busy;
  input logic [MS_SLOTS-1:0] dma_rd_busy;
  input logic [MS_SLOTS-1:0] llr_apri_busy;

  localparam int SLOTS = MS_SLOTS;
  localparam int ENTRIES = MS_PREFETCH;
  localparam int IDX_W = MS_RING_IDX_W;

  int failures = 0;

  function automatic void fail(input string name);
    failures++;
    $error("%s", name);
  endfunction

  // --------------------------------------------------------------------------
  // Shadow state
  // --------------------------------------------------------------------------
  logic [ ENTRIES-1:0] fetch_issued;
  logic [ ENTRIES-1:0] beat0_seen;
  logic [ ENTRIES-1:0] beat1_seen;
  logic [   SLOTS-1:0] end_seen;
  logic [   SLOTS-1:0] start_ok;
  logic [MS_TAG_W-1:0] start_count;
  logic [MS_TAG_W-1:0] free_count;
  logic [MS_TAG_W-1:0] tile_slot;
  logic [         1:0] cmpl_outstanding;
  logic                beat_failed;

  wire                 fetch_fire = jobq_fetch_valid && dma_fetch_ready;
  wire                 tile_fire = jobq_tile_valid && dma_tile_ready;
  wire                 cmpl_fire = jobq_cmpl_valid && dma_cmpl_ready;
  wire  [MS_TAG_W-1:0] tile_tag = jobq_tile_info[MS_TINFO_TAG_LSB+:MS_TAG_W];
  wire  [MS_TAG_W-1:0] cmpl_slot = jobq_cmpl_data[MS_C_SLOT_LSB+:MS_TAG_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_issued     <= '0;
      beat0_seen       <= '0;
      beat1_seen       <= '0;
      end_seen         <= '0;
      start_ok         <= '0;
      start_count      <= '0;
      free_count       <= '0;
      tile_slot        <= '0;
      cmpl_outstanding <= '0;
      beat_failed      <= 1'b0;
    end else begin
      beat_failed <= beat_error;
      if (fetch_fire) fetch_issued[jobq_fetch_entry] <= 1'b1;
      if (dma_desc_valid && !dma_desc_beat) beat0_seen[dma_desc_entry] <= 1'b1;
      if (dma_desc_valid && dma_desc_beat) beat1_seen[dma_desc_entry] <= 1'b1;
      if (queue_pop) begin
        fetch_issued[head_q] <= 1'b0;
        beat0_seen[head_q]   <= 1'b0;
        beat1_seen[head_q]   <= 1'b0;
      end
      if (dma_end_valid) end_seen[dma_end_tag] <= 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (jobq_slot_free[s]) end_seen[s] <= 1'b0;
      end
      if (jobq_start_valid) begin
        start_count               <= start_count + 1'b1;
        start_ok[jobq_start_slot] <= (jobq_start_status == MS_ST_OK);
      end
      if (|jobq_slot_free) free_count <= free_count + 1'b1;
      if (tile_fire && jobq_tile_info[MS_TINFO_LAST]) tile_slot <= tile_slot + 1'b1;
      cmpl_outstanding <= cmpl_outstanding + 2'(cmpl_fire) - 2'(dma_cmpl_done);
    end
  end

  // --------------------------------------------------------------------------
  // Grants and ring state
  // --------------------------------------------------------------------------
  a_grant_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> queue_count_q < MS_PREFETCH_COUNT_W'(ENTRIES))
  else fail("a_grant_has_entry");

  // The registered busy flag of a ring matches its live entries and started
  // jobs
  logic [MS_RINGS-1:0] ring_busy_now;

  always_comb begin
    ring_busy_now = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (ent_alloc_q[e] && !ent_dropped_q[e] && !ent_failed_q[e]) begin
        ring_busy_now[ent_ring_q[e*MS_RING_W+:MS_RING_W]] = 1'b1;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_busy_q[s]) ring_busy_now[slot_ring_q[s*MS_RING_W+:MS_RING_W]] = 1'b1;
    end
  end

  a_ring_busy :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_ring_busy == ring_busy_now)
  else fail("a_ring_busy");

  // --------------------------------------------------------------------------
  // Prefetch queue
  // --------------------------------------------------------------------------
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q == MS_PREFETCH_COUNT_W'($countones(
      ent_alloc_q
  )))
  else fail("a_queue_count");

  a_fetch_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_fetch_valid && !dma_fetch_ready |=> jobq_fetch_valid && $stable(
      jobq_fetch_addr
  ) && $stable(
      jobq_fetch_entry
  ))
  else fail("a_fetch_held");

  a_fetch_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_fetch_valid |-> jobq_fetch_addr[MS_DESC_ALIGN_W-1:0] == '0)
  else fail("a_fetch_aligned");

  a_one_fetch_per_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_fire |-> ent_alloc_q[jobq_fetch_entry] && !fetch_issued[jobq_fetch_entry])
  else fail("a_one_fetch_per_entry");

  a_beat_after_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_desc_valid |-> fetch_issued[dma_desc_entry] && ent_alloc_q[dma_desc_entry])
  else fail("a_beat_after_fetch");

  a_one_beat_each :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_desc_valid |-> dma_desc_beat ? !beat1_seen[dma_desc_entry] : !beat0_seen[dma_desc_entry])
  else fail("a_one_beat_each");

  a_pop_landed :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> ent_alloc_q[head_q] && beat0_seen[head_q] && beat1_seen[head_q])
  else fail("a_pop_landed");

  // The head registers hold the head entry, and the fetch error outputs the
  // failing entry, in every cycle
  a_head_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ring_q == ent_ring_q[head_q*MS_RING_W+:MS_RING_W] &&
      head_index_q == ent_index_q[head_q*IDX_W+:IDX_W])
  else fail("a_head_ring");

  a_head_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_aborted_q == ent_aborted_q[head_q] && head_ring_onehot_q == MS_RINGS'(1) << head_ring_q)
  else fail("a_head_aborted");

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> !ent_alloc_q[tail_q])
  else fail("a_alloc_free");

  a_head_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ready |-> head_desc_q == ent_desc_q[head_q*MS_DESC_W+:MS_DESC_W])
  else fail("a_head_desc");

  a_fetch_err_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_fetch_err_valid == (beat_failed && !ent_dropped_q[fail_entry_q]))
  else fail("a_fetch_err_valid");

  a_fetch_err_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_fetch_err_ring == ent_ring_q[fail_entry_q*MS_RING_W+:MS_RING_W] &&
      jobq_fetch_err_addr == ent_addr_q[fail_entry_q*MS_AXI_AW+:MS_AXI_AW])
  else fail("a_fetch_err_entry");

  a_start_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_start_valid |-> !ent_dropped_q[head_q])
  else fail("a_start_not_dropped");

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  // The registered start and the slot copy match their definitions on the
  // present state
  a_start_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_start_valid == (head_ready && check_done && !regs_slot_valid[start_slot_q]))
  else fail("a_start_ready");

  a_slot_copy :
  assert property (@(posedge clk) disable iff (!rst_n) slot_busy_q == regs_slot_valid)
  else fail("a_slot_copy");

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_ring
    a_slot_ring_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        regs_slot_valid[s] |->
        slot_ring_q[s*MS_RING_W+:MS_RING_W] == regs_slot_ring[s*MS_RING_W+:MS_RING_W])
    else fail("a_slot_ring_copy");
  end

  a_start_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_start_valid |-> !regs_slot_valid[jobq_start_slot])
  else fail("a_start_free_slot");

  a_start_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_start_valid |-> jobq_start_slot == start_count)
  else fail("a_start_rotation");

  // Units behind ms_jobq read N from bits 3:0 and M from bits 7:4 alone, so
  // a job that starts OK must have M bit 4 clear
  wire [MS_D_N_W-1:0] start_n = head_desc_q[MS_D_N_LSB+:MS_D_N_W];
  wire [MS_D_M_W:0] start_m = {head_desc_q[MS_D_M_HI], head_desc_q[MS_D_M_LSB+:MS_D_M_W]};
  wire start_shape_ok = (start_n >= 1) && (start_n <= MS_JOB_MAX_LAYERS) &&
      (start_m >= (MS_D_M_W + 1)'(start_n)) && (start_m <= MS_JOB_MAX_PORTS);

  a_start_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_start_valid && jobq_start_status == MS_ST_OK |-> start_shape_ok)
  else fail("a_start_shape");

  a_start_shape_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_start_valid && !start_shape_ok |-> jobq_start_status != MS_ST_OK)
  else fail("a_start_shape_invalid");

  // PERMUTE keeps to one part's shape at every layer limit
  a_start_permute_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_start_valid && jobq_start_status == MS_ST_OK && head_desc_q[MS_D_FLAG_PERMUTE] |->
      start_n <= MS_PART_LAYERS && start_m <= MS_PART_PORTS)
  else fail("a_start_permute_shape");

  a_free_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(jobq_slot_free))
  else fail("a_free_onehot");

  a_free_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (jobq_slot_free & ~regs_slot_valid) == '0)
  else fail("a_free_valid");

  a_free_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      |jobq_slot_free |-> jobq_slot_free[free_count])
  else fail("a_free_in_order");

  a_kill_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (jobq_slot_kill & ~regs_slot_valid) == '0)
  else fail("a_kill_valid");

  a_free_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) (jobq_slot_free & ~end_seen) == '0)
  else fail("a_free_after_end");

  // --------------------------------------------------------------------------
  // Tiles
  // --------------------------------------------------------------------------
  a_tile_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_tile_valid && !dma_tile_ready |=> jobq_tile_valid && $stable(
      jobq_tile_info
  ))
  else fail("a_tile_held");

  a_tile_started_slot :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_tile_valid |-> regs_slot_valid[tile_tag])
  else fail("a_tile_started_slot");

  a_tile_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_tile_valid |-> tile_tag == tile_slot)
  else fail("a_tile_in_order");

  a_tile_before_end :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_tile_valid |-> !end_seen[tile_tag])
  else fail("a_tile_before_end");

  // Every tile of a job that started OK with PERMUTE carries the flag, and
  // no other tile does. Only ms_sqrd marks the last part of a tile.
  a_tile_permute :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_tile_valid |-> jobq_tile_info[MS_TINFO_PERMUTE] ==
      (start_ok[tile_tag] && regs_slot_desc[tile_tag*MS_DESC_W+MS_D_FLAG_PERMUTE]))
  else fail("a_tile_permute");

  a_tile_part_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_tile_valid |-> !jobq_tile_info[MS_TINFO_PART_LAST])
  else fail("a_tile_part_last");

  // --------------------------------------------------------------------------
  // Completions
  // --------------------------------------------------------------------------
  a_end_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_end_valid |-> regs_slot_valid[dma_end_tag] && !end_seen[dma_end_tag])
  else fail("a_end_valid_slot");

  a_cmpl_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_cmpl_valid && !dma_cmpl_ready |=> jobq_cmpl_valid && $stable(
      jobq_cmpl_addr
  ) && $stable(
      jobq_cmpl_data
  ))
  else fail("a_cmpl_held");

  a_cmpl_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_cmpl_valid |-> jobq_cmpl_addr[MS_CMPL_ALIGN_W-1:0] == '0)
  else fail("a_cmpl_aligned");

  a_cmpl_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_cmpl_valid |-> cmpl_slot == free_count)
  else fail("a_cmpl_oldest");

  a_cmpl_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_cmpl_valid |-> end_seen[cmpl_slot] && regs_slot_valid[cmpl_slot])
  else fail("a_cmpl_after_end");

  a_cmpl_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      jobq_cmpl_valid
  ) |-> !dma_wr_busy[cmpl_slot] && !dma_rd_busy[cmpl_slot] && !llr_apri_busy[cmpl_slot])
  else fail("a_cmpl_drained");

  a_cmpl_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmpl_outstanding <= 2'd1 && !(cmpl_fire && cmpl_outstanding != 2'd0))
  else fail("a_cmpl_one_outstanding");

  a_cmpl_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmpl_done |-> cmpl_outstanding == 2'd1)
  else fail("a_cmpl_done_expected");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        jobq_fetch_valid,
        jobq_tile_valid,
        jobq_cmpl_valid,
        jobq_start_valid,
        jobq_slot_kill,
        jobq_slot_free,
        jobq_ring_busy,
        jobq_ring_abort_done
      }
  ))
  else fail("a_known");

endmodule

bind ms_jobq ms_jobq_checker u_ms_jobq_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .grant_fire          (grant_fire),
    .grant_ring          (grant_ring),
    .jobq_ring_busy      (jobq_ring_busy),
    .jobq_ring_abort_done(jobq_ring_abort_done),
    .ent_alloc_q         (ent_alloc_q),
    .ent_dropped_q       (ent_dropped_q),
    .ent_failed_q        (ent_failed_q),
    .ent_aborted_q       (ent_aborted_q),
    .tail_q              (tail_q),
    .head_aborted_q      (head_aborted_q),
    .head_ring_onehot_q  (head_ring_onehot_q),
    .queue_count_q       (queue_count_q),
    .queue_pop           (queue_pop),
    .head_q              (head_q),
    .head_ready          (head_ready),
    .check_done          (check_done),
    .start_slot_q        (start_slot_q),
    .ent_ring_q          (ent_ring_q),
    .ent_index_q         (ent_index_q),
    .ent_addr_q          (ent_addr_q),
    .ent_desc_q          (ent_desc_q),
    .head_ring_q         (head_ring_q),
    .head_index_q        (head_index_q),
    .head_desc_q         (head_desc_q),
    .beat_error          (beat_error),
    .fail_entry_q        (fail_entry_q),
    .jobq_fetch_err_valid(jobq_fetch_err_valid),
    .jobq_fetch_err_ring (jobq_fetch_err_ring),
    .jobq_fetch_err_addr (jobq_fetch_err_addr),
    .jobq_fetch_valid    (jobq_fetch_valid),
    .dma_fetch_ready     (dma_fetch_ready),
    .jobq_fetch_addr     (jobq_fetch_addr),
    .jobq_fetch_entry    (jobq_fetch_entry),
    .dma_desc_valid      (dma_desc_valid),
    .dma_desc_entry      (dma_desc_entry),
    .dma_desc_beat       (dma_desc_beat),
    .regs_slot_desc      (regs_slot_desc),
    .regs_slot_valid     (regs_slot_valid),
    .regs_slot_ring      (regs_slot_ring),
    .slot_busy_q         (slot_busy_q),
    .slot_ring_q         (slot_ring_q),
    .jobq_start_valid    (jobq_start_valid),
    .jobq_start_slot     (jobq_start_slot),
    .jobq_start_status   (jobq_start_status),
    .jobq_slot_kill      (jobq_slot_kill),
    .jobq_slot_free      (jobq_slot_free),
    .jobq_tile_valid     (jobq_tile_valid),
    .dma_tile_ready      (dma_tile_ready),
    .jobq_tile_info      (jobq_tile_info),
    .jobq_cmpl_valid     (jobq_cmpl_valid),
    .dma_cmpl_ready      (dma_cmpl_ready),
    .jobq_cmpl_addr      (jobq_cmpl_addr),
    .jobq_cmpl_data      (jobq_cmpl_data),
    .dma_cmpl_done       (dma_cmpl_done),
    .dma_end_valid       (dma_end_valid),
    .dma_end_tag         (dma_end_tag),
    .dma_wr_busy         (dma_wr_busy),
    .dma_rd_busy         (dma_rd_busy),
    .llr_apri_busy       (llr_apri_busy)
);
