// ============================================================================
// ms_dma_runs.v : run handover of both vector halves
// ============================================================================

module ms_dma_runs (
    clk,
    rst_n,
    regs_slot_kill,
    start,
    start_half,
    start_tag,
    start_reload,
    issue_run,
    issue_all,
    issue_half,
    issue_sym,
    grant,
    grant_half,
    grant_sym,
    burst_done,
    burst_half,
    burst_sym,
    burst_error,
    run_done,
    run_half,
    end_valid,
    end_tag
);

  `include "ms_defs.vh"

  localparam HALVES = 2;
  localparam PEND_W = 6;
  localparam [PEND_W-1:0] PEND_ONE = 1;
  localparam [PEND_W-1:0] PEND_ZERO = 0;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MS_SLOTS-1:0] regs_slot_kill;
  input wire start;
  input wire start_half;
  input wire [MS_TAG_W-1:0] start_tag;
  input wire start_reload;
  input wire issue_run;
  input wire issue_all;
  input wire issue_half;
  input wire [MS_SYM_W-1:0] issue_sym;
  input wire grant;
  input wire grant_half;
  input wire [MS_SYM_W-1:0] grant_sym;
  input wire burst_done;
  input wire burst_half;
  input wire [MS_SYM_W-1:0] burst_sym;
  input wire burst_error;
  output wire [MS_SYMBOLS-1:0] run_done;
  output wire run_half;
  output wire end_valid;
  output wire [MS_TAG_W-1:0] end_tag;

  // --------------------------------------------------------------------------
  // Nets
  // --------------------------------------------------------------------------
  reg                   runs_newest_q;
  reg  [MS_SYMBOLS-1:0] runs_done_q;
  reg                   runs_half_q;
  reg                   runs_end_q;
  reg  [  MS_TAG_W-1:0] runs_end_tag_q;

  wire [MS_SYMBOLS-1:0] runs_ready     [0:HALVES-1];
  wire [    HALVES-1:0] runs_active;
  wire [    HALVES-1:0] runs_allowed;
  wire [  MS_TAG_W-1:0] runs_tag       [0:HALVES-1];
  wire [    HALVES-1:0] runs_last;
  wire                  runs_old;
  wire                  runs_pick_old;
  wire                  runs_out_half;
  wire [MS_SYMBOLS-1:0] runs_out;

  // --------------------------------------------------------------------------
  // Halves
  // --------------------------------------------------------------------------
  // Bursts are counted per half and run, since the reads of two tiles can be
  // in flight and return in any order. A run is ready once it has been
  // issued and every burst of it has returned. The y' records of a reloaded
  // tile are read as one block whose bursts cross runs, so its runs all wait
  // for the last burst of the block. After a read error in a half its runs
  // wait for the slot's kill flag, so ms_rot sees the kill before it could
  // read a run that holds the failed beats.
  genvar half;
  genvar run;
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      localparam [0:0] HALF_ID = half;
      wire                  take = start & (start_half == HALF_ID);
      wire                  mark = (issue_run | issue_all) & (issue_half == HALF_ID);
      wire                  add = grant & (grant_half == HALF_ID);
      wire                  sub = burst_done & (burst_half == HALF_ID);
      wire                  hand = (runs_out_half == HALF_ID);
      wire [MS_SYMBOLS-1:0] handed_next;
      reg                   active_q;
      reg  [MS_SYMBOLS-1:0] issued_q;
      reg  [MS_SYMBOLS-1:0] handed_q;
      reg                   error_q;
      reg                   reload_q;
      reg  [  MS_TAG_W-1:0] tag_q;
      reg  [    PEND_W-1:0] total_q;

      assign handed_next = handed_q | (hand ? runs_out : {MS_SYMBOLS{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          active_q <= 1'b0;
          issued_q <= {MS_SYMBOLS{1'b0}};
          handed_q <= {MS_SYMBOLS{1'b0}};
          error_q  <= 1'b0;
          reload_q <= 1'b0;
          tag_q    <= {MS_TAG_W{1'b0}};
          total_q  <= PEND_ZERO;
        end else begin
          if (take) begin
            active_q <= 1'b1;
            handed_q <= {MS_SYMBOLS{1'b0}};
            error_q  <= 1'b0;
            reload_q <= start_reload;
            tag_q    <= start_tag;
          end else begin
            active_q <= active_q & ~(&handed_next);
            handed_q <= handed_next;
            if (sub && burst_error) begin
              error_q <= 1'b1;
            end
          end

          if (mark && issue_all) begin
            issued_q <= {MS_SYMBOLS{1'b1}};
          end else if (mark) begin
            issued_q <= issued_q | ({{(MS_SYMBOLS - 1) {1'b0}}, 1'b1} << issue_sym);
          end else if (take) begin
            issued_q <= {MS_SYMBOLS{1'b0}};
          end

          if (add != sub) begin
            total_q <= add ? total_q + PEND_ONE : total_q - PEND_ONE;
          end
        end
      end

      for (run = 0; run < MS_SYMBOLS; run = run + 1) begin : g_run
        localparam [MS_SYM_W-1:0] RUN_ID = run;
        wire run_add = add & (grant_sym == RUN_ID);
        wire run_sub = sub & (burst_sym == RUN_ID);
        reg [PEND_W-1:0] pend_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pend_q <= PEND_ZERO;
          end else if (run_add != run_sub) begin
            pend_q <= run_add ? pend_q + PEND_ONE : pend_q - PEND_ONE;
          end
        end

        assign runs_ready[half][run] = active_q & issued_q[run] & ~handed_q[run] &
                                       (pend_q == PEND_ZERO) &
                                       (~reload_q | (total_q == PEND_ZERO));
      end

      assign runs_active[half]  = active_q;
      assign runs_allowed[half] = ~error_q | regs_slot_kill[tag_q];
      assign runs_tag[half]     = tag_q;
      assign runs_last[half]    = active_q & (&handed_next) & ~take;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Handover
  // --------------------------------------------------------------------------
  // One half hands over runs in a cycle, the older one first when both have
  // runs ready. The newer half is the one taken last.
  assign runs_old = ~runs_newest_q;
  assign runs_pick_old = runs_active[runs_old] & runs_allowed[runs_old] & (|runs_ready[runs_old]);
  assign runs_out_half = runs_pick_old ? runs_old : runs_newest_q;
  assign runs_out = runs_allowed[runs_out_half] ? runs_ready[runs_out_half] : {MS_SYMBOLS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runs_newest_q  <= 1'b1;
      runs_done_q    <= {MS_SYMBOLS{1'b0}};
      runs_half_q    <= 1'b0;
      runs_end_q     <= 1'b0;
      runs_end_tag_q <= {MS_TAG_W{1'b0}};
    end else begin
      if (start) begin
        runs_newest_q <= start_half;
      end
      runs_done_q    <= runs_out;
      runs_half_q    <= runs_out_half;
      runs_end_q     <= |runs_last;
      runs_end_tag_q <= runs_tag[runs_out_half];
    end
  end

  assign run_done  = runs_done_q;
  assign run_half  = runs_half_q;
  assign end_valid = runs_end_q;
  assign end_tag   = runs_end_tag_q;

endmodule
