// ============================================================================
// ms_regs_checker.sv : APB, interrupt, error log and slot assertions
// ============================================================================

module ms_regs_checker (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pready,
    apb_pslverr,
    irq,
    irq_status_q,
    irq_enable_q,
    irq_events,
    err_code_q,
    err_count_q,
    err_any,
    wr_err_clear,
    err_ring_q,
    err_slot_q,
    err_resp_q,
    err_addr_q,
    err_recent_code_q,
    err_recent_ring_q,
    err_recent_slot_q,
    err_recent_resp_q,
    err_recent_addr_q,
    err_new_code,
    err_new_ring,
    err_new_slot,
    err_new_resp,
    err_new_addr,
    frame_err,
    jobq_fetch_err_valid,
    jobq_cmpl_err_valid,
    ring_enable_q,
    ctrl_write,
    apb_wdata_q,
    regs_ring_abort,
    jobq_ring_aborting,
    jobq_start_valid,
    jobq_start_slot,
    jobq_slot_kill,
    jobq_slot_free,
    slot_valid_q,
    slot_kill_q,
    slot_status_q,
    dma_err_valid,
    dma_err_code,
    dma_err_tag
);

  `include "ms_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic apb_psel;
  input logic apb_penable;
  input logic apb_pready;
  input logic apb_pslverr;
  input logic irq;
  input logic [MS_IRQ_W-1:0] irq_status_q;
  input logic [MS_IRQ_W-1:0] irq_enable_q;
  input logic [MS_IRQ_W-1:0] irq_events;
  input logic [MS_ERR_CODE_W-1:0] err_code_q;
  input logic [MS_ERR_COUNT_W-1:0] err_count_q;
  input logic err_any;
  input logic wr_err_clear;
  input logic [MS_RING_W-1:0] err_ring_q;
  input logic [MS_TAG_W-1:0] err_slot_q;
  input logic [MS_RESP_W-1:0] err_resp_q;
  input logic [MS_AXI_AW-1:0] err_addr_q;
  input logic [MS_ERR_CODE_W-1:0] err_recent_code_q;
  input logic [MS_RING_W-1:0] err_recent_ring_q;
  input logic [MS_TAG_W-1:0] err_recent_slot_q;
  input logic [MS_RESP_W-1:0] err_recent_resp_q;
  input logic [MS_AXI_AW-1:0] err_recent_addr_q;
  input logic [MS_ERR_CODE_W-1:0] err_new_code;
  input logic [MS_RING_W-1:0] err_new_ring;
  input logic [MS_TAG_W-1:0] err_new_slot;
  input logic [MS_RESP_W-1:0] err_new_resp;
  input logic [MS_AXI_AW-1:0] err_new_addr;
  input logic frame_err;
  input logic jobq_fetch_err_valid;
  input logic jobq_cmpl_err_valid;
  input logic [MS_RINGS-1:0] ring_enable_q;
  input logic [MS_RINGS-1:0] ctrl_write;
  input logic [MS_APB_DW-1:0] apb_wdata_q;
  input logic [MS_RINGS-1:0] regs_ring_abort;
  input logic [MS_RINGS-1:0] jobq_ring_aborting;
  input logic jobq_start_valid;
  input logic [MS_TAG_W-1:0] jobq_start_slot;
  input logic [MS_SLOTS-1:0] jobq_slot_kill;
  input logic [MS_SLOTS-1:0] jobq_slot_free;
  input logic [MS_SLOTS-1:0] slot_valid_q;
  input logic [MS_SLOTS-1:0] slot_kill_q;
  input logic [MS_SLOTS*MS_STATUS_W-1:0] slot_status_q;
  input logic dma_err_valid;
  input logic [MS_ERR_CODE_W-1:0] dma_err_code;
  input logic [MS_TAG_W-1:0] dma_err_tag;

  localparam logic [MS_ERR_COUNT_W-1:0] COUNT_MAX = '1;
  localparam int ERR_FIELDS_W = MS_ERR_CODE_W + MS_RING_W + MS_TAG_W + MS_RESP_W + MS_AXI_AW;

  int failures = 0;

  function automatic void fail(input string name);
    failures++;
    $error("%s", name);
  endfunction

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------
  // Checked without the reset disable, because the port must stay idle
  // through the reset. The first edge of a simulation can come before the
  // asynchronous reset has acted, so checking starts at the second.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
  end

  a_pready_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen |-> !apb_pready)
  else fail("a_pready_low_in_reset");

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pready |-> apb_psel && apb_penable)
  else fail("a_pready_in_access");

  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready)
  else fail("a_pslverr_with_pready");

  a_zero_wait :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_pready)
  else fail("a_zero_wait");

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_q & irq_enable_q))
  else fail("a_irq_level");

  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (irq_status_q & $past(
      irq_events
  )) == $past(
      irq_events
  ))
  else fail("a_irq_set_wins");

  // --------------------------------------------------------------------------
  // Error log
  // --------------------------------------------------------------------------
  a_err_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_count_q == COUNT_MAX && !wr_err_clear |=> err_count_q == COUNT_MAX)
  else fail("a_err_count_saturates");

  a_err_logged :
  assert property (@(posedge clk) disable iff (!rst_n) err_any |=> err_code_q != MS_ERR_NONE)
  else fail("a_err_logged");

  a_err_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_code_q != MS_ERR_NONE && !wr_err_clear |=> $stable(
      err_code_q
  ))
  else fail("a_err_kept");

  a_err_counted :
  assert property (@(posedge clk) disable iff (!rst_n) err_any |=> err_count_q != '0)
  else fail("a_err_counted");

  // --------------------------------------------------------------------------
  // Clear by the named count
  // --------------------------------------------------------------------------
  wire [ERR_FIELDS_W-1:0] err_logged = {err_code_q, err_ring_q, err_slot_q, err_resp_q, err_addr_q};
  wire [ERR_FIELDS_W-1:0] err_recent = {
    err_recent_code_q, err_recent_ring_q, err_recent_slot_q, err_recent_resp_q, err_recent_addr_q
  };
  wire [ERR_FIELDS_W-1:0] err_new = {
    err_new_code, err_new_ring, err_new_slot, err_new_resp, err_new_addr
  };
  wire [MS_ERR_COUNT_W-1:0] clear_named = apb_wdata_q[MS_ERR_CLEAR_COUNT_LSB+:MS_ERR_COUNT_W];
  wire clear_empties = (clear_named == '0) || (clear_named >= err_count_q);
  wire [2:0] err_events = 3'(dma_err_valid) + 3'(frame_err) + 3'(jobq_fetch_err_valid) +
      3'(jobq_cmpl_err_valid);

  function automatic logic [MS_ERR_COUNT_W-1:0] saturate(input int count);
    return (count > int'(COUNT_MAX)) ? COUNT_MAX : MS_ERR_COUNT_W'(count);
  endfunction

  // Outcome of this cycle, checked in the next
  logic                      clear_part_q;
  logic                      clear_all_q;
  logic                      error_q;
  logic [MS_ERR_COUNT_W-1:0] count_expect_q;
  logic [  ERR_FIELDS_W-1:0] logged_expect_q;
  logic [  ERR_FIELDS_W-1:0] recent_expect_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_part_q    <= 1'b0;
      clear_all_q     <= 1'b0;
      error_q         <= 1'b0;
      count_expect_q  <= '0;
      logged_expect_q <= '0;
      recent_expect_q <= '0;
    end else begin
      clear_part_q    <= wr_err_clear && !clear_empties;
      clear_all_q     <= wr_err_clear && clear_empties;
      error_q         <= err_any;
      recent_expect_q <= err_new;
      if (!wr_err_clear) begin
        count_expect_q <= saturate(int'(err_count_q) + int'(err_events));
      end else if (clear_empties) begin
        count_expect_q  <= MS_ERR_COUNT_W'(err_events);
        logged_expect_q <= err_any ? err_new : '0;
      end else begin
        count_expect_q  <= saturate(int'(err_count_q) - int'(clear_named) + int'(err_events));
        logged_expect_q <= err_recent;
      end
    end
  end

  a_err_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) err_count_q == count_expect_q)
  else fail("a_err_count_step");

  a_err_recent :
  assert property (@(posedge clk) disable iff (!rst_n) error_q |-> err_recent == recent_expect_q)
  else fail("a_err_recent");

  // A partial clear takes the most recent error, which exists while COUNT is
  // above zero
  a_err_recent_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_count_q != '0 |-> err_recent_code_q != MS_ERR_NONE)
  else fail("a_err_recent_kept");

  a_err_clear_part :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_part_q |-> err_count_q == count_expect_q && err_logged == logged_expect_q)
  else fail("a_err_clear_part");

  a_err_clear_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_all_q |-> err_count_q == count_expect_q && err_logged == logged_expect_q)
  else fail("a_err_clear_all");

  // --------------------------------------------------------------------------
  // Rings
  // --------------------------------------------------------------------------
  a_no_enable_while_aborting :
  assert property (@(posedge clk) disable iff (!rst_n) (ring_enable_q & jobq_ring_aborting & ~$past(
      ring_enable_q
  )) == '0)
  else fail("a_no_enable_while_aborting");

  // The abort strobe, decoded ahead and registered, is the CTRL write with
  // the abort bit set
  a_abort_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ring_abort == (ctrl_write & {MS_RINGS{apb_wdata_q[MS_RC_ABORT]}}))
  else fail("a_abort_strobe");

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  a_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      jobq_start_valid |-> !slot_valid_q[jobq_start_slot] && !jobq_slot_free[jobq_start_slot])
  else fail("a_start_free");

  a_free_started :
  assert property (@(posedge clk) disable iff (!rst_n) (jobq_slot_free & ~slot_valid_q) == '0)
  else fail("a_free_started");

  a_kill_started :
  assert property (@(posedge clk) disable iff (!rst_n) (jobq_slot_kill & ~slot_valid_q) == '0)
  else fail("a_kill_started");

  a_dma_err_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_err_valid |-> slot_valid_q[dma_err_tag] &&
      (dma_err_code == MS_ERR_READ || dma_err_code == MS_ERR_WRITE))
  else fail("a_dma_err_slot");

  for (genvar s = 0; s < MS_SLOTS; s++) begin : g_slot
    a_failed_is_killed :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_valid_q[s] && slot_status_q[s*MS_STATUS_W+:MS_STATUS_W] != MS_ST_OK |-> slot_kill_q[s])
    else fail("a_failed_is_killed");

    a_status_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(jobq_start_valid && jobq_start_slot == s) && slot_status_q[s*MS_STATUS_W+:MS_STATUS_W] != MS_ST_OK
        |=> $stable(
        slot_status_q[s*MS_STATUS_W+:MS_STATUS_W]
    ))
    else fail("a_status_first");
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {apb_pready, apb_pslverr, irq, slot_valid_q, slot_kill_q}
  ))
  else fail("a_known");

endmodule

bind ms_regs ms_regs_checker u_ms_regs_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .apb_psel            (apb_psel),
    .apb_penable         (apb_penable),
    .apb_pready          (apb_pready),
    .apb_pslverr         (apb_pslverr),
    .irq                 (irq),
    .irq_status_q        (irq_status_q),
    .irq_enable_q        (irq_enable_q),
    .irq_events          (irq_events),
    .err_code_q          (err_code_q),
    .err_count_q         (err_count_q),
    .err_any             (err_any),
    .wr_err_clear        (wr_err_clear),
    .err_ring_q          (err_ring_q),
    .err_slot_q          (err_slot_q),
    .err_resp_q          (err_resp_q),
    .err_addr_q          (err_addr_q),
    .err_recent_code_q   (err_recent_code_q),
    .err_recent_ring_q   (err_recent_ring_q),
    .err_recent_slot_q   (err_recent_slot_q),
    .err_recent_resp_q   (err_recent_resp_q),
    .err_recent_addr_q   (err_recent_addr_q),
    .err_new_code        (err_new_code),
    .err_new_ring        (err_new_ring),
    .err_new_slot        (err_new_slot),
    .err_new_resp        (err_new_resp),
    .err_new_addr        (err_new_addr),
    .frame_err           (frame_err),
    .jobq_fetch_err_valid(jobq_fetch_err_valid),
    .jobq_cmpl_err_valid (jobq_cmpl_err_valid),
    .ring_enable_q       (ring_enable_q),
    .ctrl_write          (ctrl_write),
    .apb_wdata_q         (apb_wdata_q),
    .regs_ring_abort     (regs_ring_abort),
    .jobq_ring_aborting  (jobq_ring_aborting),
    .jobq_start_valid    (jobq_start_valid),
    .jobq_start_slot     (jobq_start_slot),
    .jobq_slot_kill      (jobq_slot_kill),
    .jobq_slot_free      (jobq_slot_free),
    .slot_valid_q        (slot_valid_q),
    .slot_kill_q         (slot_kill_q),
    .slot_status_q       (slot_status_q),
    .dma_err_valid       (dma_err_valid),
    .dma_err_code        (dma_err_code),
    .dma_err_tag         (dma_err_tag)
);
