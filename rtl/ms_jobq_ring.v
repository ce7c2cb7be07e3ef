// ============================================================================
// ms_jobq_ring.v : ring indices, abort state and round robin
// ============================================================================

module ms_jobq_ring (
    clk,
    rst_n,
    regs_ring_prod,
    regs_ring_enable,
    regs_ring_weight,
    regs_ring_abort,
    fail_valid,
    fail_ring,
    fail_index,
    ring_busy_next,
    cmpl_halt,
    fetch_free,
    grant_fire,
    grant_ring,
    jobq_ring_fetch,
    jobq_ring_busy,
    jobq_ring_aborting,
    jobq_ring_abort_done
);

  `include "ms_defs.vh"

  localparam IDX_W = MS_RING_IDX_W;
  localparam WEIGHT_W = MS_RC_WEIGHT_W;
  localparam [WEIGHT_W-1:0] WEIGHT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [MS_RINGS*IDX_W-1:0] regs_ring_prod;
  input wire [MS_RINGS-1:0] regs_ring_enable;
  input wire [MS_RINGS*WEIGHT_W-1:0] regs_ring_weight;
  input wire [MS_RINGS-1:0] regs_ring_abort;
  input wire fail_valid;
  input wire [MS_RING_W-1:0] fail_ring;
  input wire [IDX_W-1:0] fail_index;
  input wire [MS_RINGS-1:0] ring_busy_next;
  input wire [MS_RINGS-1:0] cmpl_halt;
  input wire fetch_free;
  output wire grant_fire;
  output wire [MS_RING_W-1:0] grant_ring;
  output wire [MS_RINGS*IDX_W-1:0] jobq_ring_fetch;
  output wire [MS_RINGS-1:0] jobq_ring_busy;
  output wire [MS_RINGS-1:0] jobq_ring_aborting;
  output wire [MS_RINGS-1:0] jobq_ring_abort_done;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg  [MS_RINGS*IDX_W-1:0] ring_fetch_q;
  reg  [MS_RINGS*IDX_W-1:0] ring_fetch_plus_q;
  reg  [      MS_RINGS-1:0] ring_aborting_q;
  reg  [      MS_RINGS-1:0] ring_busy_q;

  reg  [     MS_RING_W-1:0] arb_ring_q;
  reg  [      WEIGHT_W-1:0] arb_count_q;

  wire [      WEIGHT_W-1:0] ring_weight       [0:MS_RINGS-1];
  wire [         IDX_W-1:0] ring_fetch        [0:MS_RINGS-1];

  wire [      MS_RINGS-1:0] ring_open;
  wire [      MS_RINGS-1:0] abort_done;
  reg  [      MS_RINGS-1:0] grant_onehot;

  // ==========================================================================
  // Ring state
  // ==========================================================================
  genvar r;
  generate
    for (r = 0; r < MS_RINGS; r = r + 1) begin : g_ring
      wire [IDX_W-1:0] fetch_index = ring_fetch[r];
      wire ring_work = (fetch_index != regs_ring_prod[r*IDX_W+:IDX_W]);
      wire fail_hit = fail_valid & (fail_ring == r);
      wire grant_hit = grant_fire & grant_onehot[r];
      wire [IDX_W-1:0] fetch_restore = fail_hit ? fail_index : fetch_index;

      assign ring_weight[r] = regs_ring_weight[r*WEIGHT_W+:WEIGHT_W];
      assign ring_fetch[r] = ring_fetch_q[r*IDX_W+:IDX_W];

      assign ring_open[r] = regs_ring_enable[r] & ~ring_aborting_q[r] & ~regs_ring_abort[r] &
                            ~fail_hit & ring_work;
      assign abort_done[r] = ring_aborting_q[r] & ~ring_busy_q[r] & ~regs_ring_abort[r];

      // The incremented index is kept in its own register, so a grant only
      // selects it. It is refreshed in the cycle after every change, and the
      // fetch sequence leaves two cycles between grants.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_fetch_q[r*IDX_W+:IDX_W]      <= {IDX_W{1'b0}};
          ring_fetch_plus_q[r*IDX_W+:IDX_W] <= {{(IDX_W - 1) {1'b0}}, 1'b1};
          ring_aborting_q[r]                <= 1'b0;
          ring_busy_q[r]                    <= 1'b0;
        end else begin
          if (fail_hit) begin
            ring_fetch_q[r*IDX_W+:IDX_W] <= fail_index;
          end else if (grant_hit) begin
            ring_fetch_q[r*IDX_W+:IDX_W] <= ring_fetch_plus_q[r*IDX_W+:IDX_W];
          end
          ring_fetch_plus_q[r*IDX_W+:IDX_W] <= fetch_restore + 1'b1;
          ring_busy_q[r] <= ring_busy_next[r];

          if (regs_ring_abort[r]) begin
            ring_aborting_q[r] <= 1'b1;
          end else if (abort_done[r]) begin
            ring_aborting_q[r] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  assign jobq_ring_fetch      = ring_fetch_q;
  assign jobq_ring_busy       = ring_busy_q;
  assign jobq_ring_aborting   = ring_aborting_q;
  assign jobq_ring_abort_done = abort_done;

  // ==========================================================================
  // Weighted round robin
  // ==========================================================================
  // The current ring keeps the grant for up to its weight in a row, then the
  // next eligible ring after it in ring order takes over.
  //
  // A failed completion record halts its ring in the same cycle, and it
  // arrives late. The grant is therefore worked out for the open rings and
  // for each ring halted in turn, and the halt only selects among them.
  wire [WEIGHT_W-1:0] arb_weight_raw = ring_weight[arb_ring_q];
  wire [WEIGHT_W-1:0] arb_weight = (arb_weight_raw == 0) ? WEIGHT_ONE : arb_weight_raw;
  wire arb_below_weight = (arb_count_q < arb_weight);

  wire [MS_RINGS:0] pick_stay;
  wire [MS_RINGS:0] pick_any;
  wire [MS_RINGS-1:0] pick_ring[0:MS_RINGS];

  genvar k;
  genvar j;
  generate
    for (k = 0; k <= MS_RINGS; k = k + 1) begin : g_pick
      // The last pick halts no ring
      localparam [MS_RINGS:0] HALT_MASK = {{MS_RINGS{1'b0}}, 1'b1} << k;
      wire [MS_RINGS-1:0] eligible = ring_open & ~HALT_MASK[MS_RINGS-1:0];

      assign pick_stay[k] = eligible[arb_ring_q] & arb_below_weight;
      assign pick_any[k]  = |eligible;

      // A ring wins a move when no eligible ring lies after the current ring
      // and before it in ring order
      for (j = 0; j < MS_RINGS; j = j + 1) begin : g_ring_pick
        localparam [MS_RING_W-1:0] RING_ID = j;
        wire [MS_RING_W-1:0] distance = RING_ID - arb_ring_q;
        reg [MS_RINGS-1:0] between;
        integer b;

        always @* begin
          for (b = 0; b < MS_RINGS; b = b + 1) begin
            between[b] = ((b[MS_RING_W-1:0] - arb_ring_q - 1'b1) < (distance - 1'b1));
          end
        end

        assign pick_ring[k][j] = pick_stay[k] ? (arb_ring_q == RING_ID) :
                                 eligible[j] & ~|(eligible & between);
      end
    end
  endgenerate

  reg arb_stay;
  reg grant_any;
  integer i;

  always @* begin
    arb_stay     = pick_stay[MS_RINGS];
    grant_any    = pick_any[MS_RINGS];
    grant_onehot = pick_ring[MS_RINGS];
    for (i = 0; i < MS_RINGS; i = i + 1) begin
      if (cmpl_halt[i]) begin
        arb_stay     = pick_stay[i];
        grant_any    = pick_any[i];
        grant_onehot = pick_ring[i];
      end
    end
  end

  // Ring number of the one-hot grant
  reg [MS_RING_W-1:0] grant_code;

  always @* begin
    grant_code = {MS_RING_W{1'b0}};
    for (i = 0; i < MS_RINGS; i = i + 1) begin
      if (grant_onehot[i]) begin
        grant_code = grant_code | i[MS_RING_W-1:0];
      end
    end
  end

  assign grant_ring = grant_code;
  assign grant_fire = fetch_free & grant_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_ring_q  <= {MS_RING_W{1'b0}};
      arb_count_q <= {WEIGHT_W{1'b0}};
    end else if (grant_fire) begin
      arb_ring_q  <= grant_ring;
      arb_count_q <= arb_stay ? arb_count_q + 1'b1 : WEIGHT_ONE;
    end
  end

endmodule
