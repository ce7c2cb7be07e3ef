// ============================================================================
// ms_cmpl_formal.sv : completion order proof harness
// ============================================================================

module ms_cmpl_formal (
    input logic           clk,
    input logic           rst_n,
    input logic           start_valid,
    input logic [    1:0] start_slot,
    input logic [    1:0] start_ring,
    input logic [   15:0] start_index,
    input logic [   39:0] start_cmpl_addr,
    input logic [    3:0] regs_ring_abort,
    input logic [2047:0] regs_slot_desc,
    input logic [   31:0] regs_slot_status,
    input logic [  159:0] regs_slot_err_addr,
    input logic [    7:0] regs_slot_err_resp,
    input logic           dma_end_valid,
    input logic [    1:0] dma_end_tag,
    input logic [   95:0] dma_end_stats,
    input logic [    3:0] dma_wr_busy,
    input logic [    3:0] dma_rd_busy,
    input logic           dma_cmpl_ready,
    input logic           dma_cmpl_done,
    input logic [    1:0] dma_cmpl_resp
);

  localparam int SLOTS = 4;
  localparam int RINGS = 4;
  localparam int C_RING_LSB = 40;
  localparam int C_SLOT_LSB = 42;
  localparam int C_INDEX_LSB = 48;

  logic           cmpl_valid;
  logic [   39:0] cmpl_addr;
  logic [  255:0] cmpl_data;
  logic [   63:0] ring_done;
  logic [    3:0] ring_done_irq;
  logic           cmpl_err_valid;
  logic [    1:0] cmpl_err_slot;
  logic [   39:0] cmpl_err_addr;
  logic [    1:0] cmpl_err_resp;
  logic [    1:0] cmpl_slot;
  logic [    3:0] cmpl_active;
  logic [    3:0] cmpl_halt;

  // --------------------------------------------------------------------------
  // Reset at the start
  // --------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  a_reset_first : assume property (@(posedge clk) started || !rst_n);

  // --------------------------------------------------------------------------
  // Slot table and started jobs
  // --------------------------------------------------------------------------
  // The slot table behaves as ms_regs keeps it. Jobs start into the slots
  // in rotation, so the oldest job not yet completed is in slot oldest and
  // count jobs are pending.
  logic [ 3:0] slot_valid;
  logic [ 7:0] slot_ring;
  logic [63:0] slot_index;
  logic [ 3:0] slot_free;
  logic [ 1:0] oldest;
  logic [ 2:0] count;
  logic [ 1:0] next_slot;
  logic [63:0] next_index;
  logic [63:0] recorded;
  logic [ 3:0] ring_clean;
  logic [ 3:0] end_seen;
  logic        outstanding;
  logic [ 1:0] head_ring;
  logic [15:0] head_index;
  logic [15:0] ring_next;
  logic        record_fire;
  logic        record_done;
  logic        record_ok;

  assign next_slot   = oldest + count[1:0];
  assign record_fire = cmpl_valid && dma_cmpl_ready;
  assign record_done = dma_cmpl_done && outstanding;
  assign record_ok   = record_done && !dma_cmpl_resp[1];

  always_comb begin
    head_ring  = '0;
    head_index = '0;
    ring_next  = '0;
    for (int q = 0; q < SLOTS; q++) begin
      if (int'(oldest) == q) begin
        head_ring  = slot_ring[2*q+:2];
        head_index = slot_index[16*q+:16];
      end
    end
    for (int r = 0; r < RINGS; r++) begin
      if (int'(start_ring) == r) ring_next = next_index[16*r+:16];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid  <= '0;
      slot_ring   <= '0;
      slot_index  <= '0;
      oldest      <= '0;
      count       <= '0;
      next_index  <= '0;
      recorded    <= '0;
      ring_clean  <= '1;
      end_seen    <= '0;
      outstanding <= 1'b0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (start_valid && int'(start_slot) == s) begin
          slot_valid[s]        <= 1'b1;
          slot_ring[2*s+:2]    <= start_ring;
          slot_index[16*s+:16] <= start_index;
        end else if (slot_free[s]) begin
          slot_valid[s] <= 1'b0;
        end
        if (dma_end_valid && int'(dma_end_tag) == s) begin
          end_seen[s] <= 1'b1;
        end else if (record_done && int'(oldest) == s) begin
          end_seen[s] <= 1'b0;
        end
      end
      for (int r = 0; r < RINGS; r++) begin
        if (start_valid && int'(start_ring) == r) begin
          next_index[16*r+:16] <= ring_next + 16'd1;
        end
        if (record_done && int'(head_ring) == r) begin
          recorded[16*r+:16] <= head_index + 16'd1;
          ring_clean[r]      <= record_ok;
        end
      end
      if (record_done) begin
        oldest <= oldest + 2'd1;
      end
      count <= count + 3'(start_valid) - 3'(record_done);
      if (record_fire) begin
        outstanding <= 1'b1;
      end else if (record_done) begin
        outstanding <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------
  ms_jobq_cmpl u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_valid        (start_valid),
      .start_slot         (start_slot),
      .start_cmpl_addr    (start_cmpl_addr),
      .regs_ring_abort    (regs_ring_abort),
      .regs_slot_desc     (regs_slot_desc),
      .regs_slot_valid    (slot_valid),
      .regs_slot_ring     (slot_ring),
      .regs_slot_index    (slot_index),
      .regs_slot_status   (regs_slot_status),
      .regs_slot_err_addr (regs_slot_err_addr),
      .regs_slot_err_resp (regs_slot_err_resp),
      .dma_end_valid      (dma_end_valid),
      .dma_end_tag        (dma_end_tag),
      .dma_end_stats      (dma_end_stats),
      .dma_wr_busy        (dma_wr_busy),
      .dma_rd_busy        (dma_rd_busy),
      .jobq_cmpl_valid    (cmpl_valid),
      .dma_cmpl_ready     (dma_cmpl_ready),
      .jobq_cmpl_addr     (cmpl_addr),
      .jobq_cmpl_data     (cmpl_data),
      .dma_cmpl_done      (dma_cmpl_done),
      .dma_cmpl_resp      (dma_cmpl_resp),
      .jobq_slot_free     (slot_free),
      .jobq_ring_done     (ring_done),
      .jobq_ring_done_irq (ring_done_irq),
      .jobq_cmpl_err_valid(cmpl_err_valid),
      .jobq_cmpl_err_slot (cmpl_err_slot),
      .jobq_cmpl_err_addr (cmpl_err_addr),
      .jobq_cmpl_err_resp (cmpl_err_resp),
      .cmpl_slot          (cmpl_slot),
      .cmpl_active        (cmpl_active),
      .cmpl_halt          (cmpl_halt)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // Jobs start into free slots in rotation, a ring's jobs carry consecutive
  // descriptor indices, each job ends once, and a write response follows
  // an accepted record.
  a_start_slot :
  assume property (@(posedge clk) !start_valid || (start_slot == next_slot && !slot_valid[start_slot]));

  a_start_index : assume property (@(posedge clk) !start_valid || start_index == ring_next);

  a_end_once :
  assume property (@(posedge clk) !dma_end_valid || (slot_valid[dma_end_tag] && !end_seen[dma_end_tag]));

  a_done_after_write : assume property (@(posedge clk) !dma_cmpl_done || outstanding);

  // --------------------------------------------------------------------------
  // Completion order
  // --------------------------------------------------------------------------
  // The record on offer is that of the oldest job not yet completed
  a_record_job : assert property (@(posedge clk) !rst_n || !cmpl_valid || count != 3'd0);

  a_record_slot :
  assert property (@(posedge clk) !rst_n || !cmpl_valid || cmpl_data[C_SLOT_LSB+:2] == oldest);

  a_record_ring :
  assert property (@(posedge clk) !rst_n || !cmpl_valid || cmpl_data[C_RING_LSB+:2] == head_ring);

  a_record_index :
  assert property (@(posedge clk) !rst_n || !cmpl_valid || cmpl_data[C_INDEX_LSB+:16] == head_index);

  a_record_after_end : assert property (@(posedge clk) !rst_n || !cmpl_valid || end_seen[oldest]);

  // One record in flight, and none offered while it is
  a_one_record : assert property (@(posedge clk) !rst_n || !(cmpl_valid && outstanding));

  // The slot is freed exactly at its record's response
  a_slot_free :
  assert property (@(posedge clk) !rst_n || slot_free == (record_done ? 4'd1 << oldest : 4'd0));

  // --------------------------------------------------------------------------
  // Completion index
  // --------------------------------------------------------------------------
  logic [63:0] done_before;
  logic        ok_before;
  logic [ 1:0] ring_before;
  logic [15:0] index_before;
  logic        clean_before;
  logic [15:0] index_after;
  logic [63:0] done_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_before  <= '0;
      ok_before    <= 1'b0;
      ring_before  <= '0;
      index_before <= '0;
      clean_before <= 1'b0;
    end else begin
      done_before  <= ring_done;
      ok_before    <= record_ok;
      ring_before  <= head_ring;
      index_before <= head_index;
      clean_before <= ring_clean[head_ring];
    end
  end

  always_comb begin
    index_after = index_before + 16'd1;
    done_expect = done_before;
    for (int r = 0; r < RINGS; r++) begin
      if (int'(ring_before) == r) done_expect[16*r+:16] = index_after;
    end
  end

  // DONE moves only on a good response of its own ring, to the index after
  // the job
  a_done_step :
  assert property (@(posedge clk) !rst_n || ring_done == done_before ||
      (ok_before && ring_done == done_expect));

  // After a good record, with the ring's earlier records all written, DONE
  // has advanced by exactly one
  a_done_by_one :
  assert property (@(posedge clk) !rst_n || !ok_before || !clean_before ||
      ring_done[16*ring_before+:16] == done_before[16*ring_before+:16] + 16'd1);

  // --------------------------------------------------------------------------
  // Inductive strengthening
  // --------------------------------------------------------------------------
  // These hold in every reachable state and make the properties above
  // inductive at a small depth.
  logic [ 3:0] pending;
  logic [ 1:0] age_of       [SLOTS];
  logic [15:0] expect_index [SLOTS];
  logic [15:0] expect_next  [RINGS];
  logic        index_chain;
  logic        next_chain;
  logic        clean_chain;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      age_of[s]  = 2'(s) - oldest;
      pending[s] = {1'b0, age_of[s]} < count;
    end
    index_chain = 1'b1;
    next_chain  = 1'b1;
    clean_chain = 1'b1;
    for (int r = 0; r < RINGS; r++) begin
      expect_next[r] = recorded[16*r+:16];
    end
    for (int age = 0; age < SLOTS; age++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (age_of[s] == 2'(age) && pending[s]) begin
          for (int r = 0; r < RINGS; r++) begin
            if (int'(slot_ring[2*s+:2]) == r) begin
              if (slot_index[16*s+:16] != expect_next[r]) index_chain = 1'b0;
              expect_next[r] = expect_next[r] + 16'd1;
            end
          end
        end
      end
    end
    for (int r = 0; r < RINGS; r++) begin
      if (next_index[16*r+:16] != expect_next[r]) next_chain = 1'b0;
      if (ring_clean[r] && ring_done[16*r+:16] != recorded[16*r+:16]) clean_chain = 1'b0;
    end
  end

  a_pending_valid : assert property (@(posedge clk) !rst_n || (slot_valid == pending && count <= 3'd4));

  a_end_valid : assert property (@(posedge clk) !rst_n || (end_seen & ~slot_valid) == 4'd0);

  a_slot_oldest : assert property (@(posedge clk) !rst_n || u_dut.slot_q == oldest);

  a_end_mirror : assert property (@(posedge clk) !rst_n || u_dut.end_seen_q == end_seen);

  a_state_legal :
  assert property (@(posedge clk) !rst_n ||
      (u_dut.state_q != 2'd3 && outstanding == (u_dut.state_q == 2'd2)));

  a_record_held :
  assert property (@(posedge clk) !rst_n || u_dut.state_q == 2'd0 || (count != 3'd0 && end_seen[oldest] &&
      u_dut.ring_q == head_ring && u_dut.index_q == head_index &&
      u_dut.data_q[C_SLOT_LSB+:2] == oldest && u_dut.data_q[C_RING_LSB+:2] == head_ring &&
      u_dut.data_q[C_INDEX_LSB+:16] == head_index));

  a_index_chain : assert property (@(posedge clk) !rst_n || (index_chain && next_chain));

  a_clean_chain : assert property (@(posedge clk) !rst_n || clean_chain);

endmodule
