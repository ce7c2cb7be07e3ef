// ============================================================================
// ms_jobq_ring_checker.sv : grant and ring abort assertions
// ============================================================================

module ms_jobq_ring_checker (
    clk,
    rst_n,
    regs_ring_enable,
    regs_ring_abort,
    regs_ring_prod,
    fail_valid,
    fail_ring,
    cmpl_halt,
    ring_fetch_q,
    ring_fetch_plus_q,
    ring_aborting_q,
    grant_fire,
    grant_ring,
    jobq_ring_busy,
    jobq_ring_abort_done
);

  `include "ms_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [MS_RINGS-1:0] regs_ring_enable;
  input logic [MS_RINGS-1:0] regs_ring_abort;
  input logic [MS_RINGS*MS_RING_IDX_W-1:0] regs_ring_prod;
  input logic fail_valid;
  input logic [MS_RING_W-1:0] fail_ring;
  input logic [MS_RINGS-1:0] cmpl_halt;
  input logic [MS_RINGS*MS_RING_IDX_W-1:0] ring_fetch_q;
  input logic [MS_RINGS*MS_RING_IDX_W-1:0] ring_fetch_plus_q;
  input logic [MS_RINGS-1:0] ring_aborting_q;
  input logic grant_fire;
  input logic [MS_RING_W-1:0] grant_ring;
  input logic [MS_RINGS-1:0] jobq_ring_busy;
  input logic [MS_RINGS-1:0] jobq_ring_abort_done;

  localparam int IDX_W = MS_RING_IDX_W;

  int failures = 0;

  function automatic void fail(input string name);
    failures++;
    $error("%s", name);
  endfunction

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  a_grant_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> regs_ring_enable[grant_ring])
  else fail("a_grant_enabled");

  a_no_grant_aborting :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> !ring_aborting_q[grant_ring] && !regs_ring_abort[grant_ring])
  else fail("a_no_grant_aborting");

  a_no_grant_halting :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> !cmpl_halt[grant_ring] && !(fail_valid && fail_ring == grant_ring))
  else fail("a_no_grant_halting");

  a_grant_has_work :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> ring_fetch_q[grant_ring*IDX_W+:IDX_W] != regs_ring_prod[grant_ring*IDX_W+:IDX_W])
  else fail("a_grant_has_work");

  a_grant_plus_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> ring_fetch_plus_q[grant_ring*IDX_W+:IDX_W] == ring_fetch_q[grant_ring*IDX_W+:IDX_W] + 1'b1)
  else fail("a_grant_plus_one");

  // --------------------------------------------------------------------------
  // Abort
  // --------------------------------------------------------------------------
  a_abort_done_when_aborting :
  assert property (@(posedge clk) disable iff (!rst_n)
      (jobq_ring_abort_done & ~ring_aborting_q) == '0)
  else fail("a_abort_done_when_aborting");

  a_abort_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (jobq_ring_abort_done & jobq_ring_busy) == '0)
  else fail("a_abort_done_idle");

endmodule

bind ms_jobq_ring ms_jobq_ring_checker u_ms_jobq_ring_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .regs_ring_enable    (regs_ring_enable),
    .regs_ring_abort     (regs_ring_abort),
    .regs_ring_prod      (regs_ring_prod),
    .fail_valid          (fail_valid),
    .fail_ring           (fail_ring),
    .cmpl_halt           (cmpl_halt),
    .ring_fetch_q        (ring_fetch_q),
    .ring_fetch_plus_q   (ring_fetch_plus_q),
    .ring_aborting_q     (ring_aborting_q),
    .grant_fire          (grant_fire),
    .grant_ring          (grant_ring),
    .jobq_ring_busy      (jobq_ring_busy),
    .jobq_ring_abort_done(jobq_ring_abort_done)
);
