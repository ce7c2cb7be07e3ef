// ============================================================================
// ms_tile_own.v : part ownership of one tile store
// ============================================================================

module ms_tile_own (
    clk,
    rst_n,
    fill_done,
    fill_info,
    run_done,
    drain_done,
    fill_ready,
    drain_valid,
    drain_info,
    drain_runs,
    fill_part,
    drain_part,
    own_state,
    own_runs
);

  `include "ms_defs.vh"

  parameter PARTS = 2;
  // Runs per part handed over one by one, 0 for a part handed over whole
  parameter RUNS = 0;

  localparam RUN_W = (RUNS > 0) ? RUNS : 1;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire fill_done;
  input wire [MS_TINFO_W-1:0] fill_info;
  input wire [RUN_W-1:0] run_done;
  input wire drain_done;
  output wire fill_ready;
  output wire drain_valid;
  output wire [MS_TINFO_W-1:0] drain_info;
  output wire [RUN_W-1:0] drain_runs;
  output wire [MS_PART_W-1:0] fill_part;
  output wire [MS_PART_W-1:0] drain_part;
  output wire [MS_OWN_W*PARTS-1:0] own_state;
  output wire [RUN_W*PARTS-1:0] own_runs;

  localparam [MS_PART_W-1:0] LAST_PART = PARTS - 1;
  localparam [RUN_W-1:0] ALL_RUNS = {RUN_W{1'b1}};

  reg     [       MS_PART_W-1:0] own_fill_part_q;
  reg     [       MS_PART_W-1:0] own_drain_part_q;
  reg                            own_fill_open_q;

  wire    [           PARTS-1:0] own_filling;
  wire    [           PARTS-1:0] own_draining;
  wire    [           PARTS-1:0] own_fill_here;
  wire    [           PARTS-1:0] own_drain_here;
  wire    [PARTS*MS_TINFO_W-1:0] own_info_next;
  wire    [     PARTS*RUN_W-1:0] own_runs_taken;
  wire    [     PARTS*RUN_W-1:0] own_runs_next;
  wire                           own_fill_fire;
  wire                           own_drain_fire;
  wire                           own_fill_hold;
  // Unused where parts are handed over whole
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [           RUN_W-1:0] own_run_take;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [           RUN_W-1:0] own_fill_runs;
  wire                           own_fill_release;
  wire    [       MS_PART_W-1:0] own_fill_part_d;
  wire    [       MS_PART_W-1:0] own_drain_part_d;
  reg     [      MS_TINFO_W-1:0] own_drain_info_d;
  reg     [      MS_TINFO_W-1:0] own_drain_info_q;
  reg     [           RUN_W-1:0] own_drain_runs_d;
  reg     [           RUN_W-1:0] own_drain_runs_q;

  integer                        part;

  // --------------------------------------------------------------------------
  // Handovers
  // --------------------------------------------------------------------------
  // A done pulse counts only while its part is owned by the pulsing side, so
  // a protocol fault cannot hand a part to both sides. The checker flags it.
  // The drain record and runs are registered from the next drain part and
  // its next state, so they leave the unit from registers with no change in
  // timing.
  assign fill_ready = |(own_filling & own_fill_here);
  assign drain_valid = |(own_draining & own_drain_here);
  assign drain_info = own_drain_info_q;
  assign drain_runs = own_drain_runs_q;
  assign fill_part = own_fill_part_q;
  assign drain_part = own_drain_part_q;

  assign own_fill_fire = fill_done & fill_ready;
  assign own_drain_fire = drain_done & drain_valid;

  // Runs of the filler's part
  // A part handed over run by run stays the filler's after fill_done until
  // every run has gone, and only then does the fill counter move on. With
  // RUNS = 0 every run counts as gone, so the counter moves at fill_done.
  assign own_fill_hold = fill_ready | own_fill_open_q;
  assign own_run_take = run_done & {RUN_W{own_fill_hold}};

  always @(*) begin
    own_fill_runs = {RUN_W{1'b0}};
    for (part = 0; part < PARTS; part = part + 1) begin
      if (own_fill_part_q == part[MS_PART_W-1:0]) begin
        own_fill_runs = own_runs_taken[RUN_W*part+:RUN_W];
      end
    end
  end

  assign own_fill_release = (own_fill_fire | own_fill_open_q) & (own_fill_runs == ALL_RUNS);

  assign own_fill_part_d  = !own_fill_release ? own_fill_part_q :
                            (own_fill_part_q == LAST_PART) ? {MS_PART_W{1'b0}} :
                            own_fill_part_q + 1'b1;
  assign own_drain_part_d = !own_drain_fire ? own_drain_part_q :
                            (own_drain_part_q == LAST_PART) ? {MS_PART_W{1'b0}} :
                            own_drain_part_q + 1'b1;

  always @(*) begin
    own_drain_info_d = {MS_TINFO_W{1'b0}};
    own_drain_runs_d = {RUN_W{1'b0}};
    for (part = 0; part < PARTS; part = part + 1) begin
      if (own_drain_part_d == part[MS_PART_W-1:0]) begin
        own_drain_info_d = own_info_next[MS_TINFO_W*part+:MS_TINFO_W];
        own_drain_runs_d = own_runs_next[RUN_W*part+:RUN_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_fill_part_q  <= {MS_PART_W{1'b0}};
      own_drain_part_q <= {MS_PART_W{1'b0}};
      own_fill_open_q  <= 1'b0;
      own_drain_info_q <= {MS_TINFO_W{1'b0}};
      own_drain_runs_q <= {RUN_W{1'b0}};
    end else begin
      own_fill_part_q  <= own_fill_part_d;
      own_drain_part_q <= own_drain_part_d;
      own_fill_open_q  <= (own_fill_fire | own_fill_open_q) & ~own_fill_release;
      own_drain_info_q <= own_drain_info_d;
      own_drain_runs_q <= own_drain_runs_d;
    end
  end

  // --------------------------------------------------------------------------
  // Part states
  // --------------------------------------------------------------------------
  // A free part becomes the filler's as soon as the fill counter reaches it,
  // and a full part the drainer's as soon as the drain counter does, so each
  // side sees its next part in the cycle after its done pulse. A part that is
  // drained while the filler still owns some of its runs waits in DRAINED
  // until the last of them is handed over.
  genvar index;
  generate
    for (index = 0; index < PARTS; index = index + 1) begin : g_part
      localparam [MS_PART_W-1:0] PART_ID = index;
      localparam [MS_OWN_W-1:0] RESET_STATE = (index == 0) ? MS_OWN_FILLING : MS_OWN_FREE;

      reg  [  MS_OWN_W-1:0] state_q;
      reg  [  MS_OWN_W-1:0] state_d;
      reg  [MS_TINFO_W-1:0] info_q;
      wire [MS_TINFO_W-1:0] info_d;
      wire [     RUN_W-1:0] runs_held;
      wire [     RUN_W-1:0] runs_taken;
      wire [     RUN_W-1:0] runs_d;
      wire                  filled;
      wire                  drained;
      wire                  released;

      assign own_fill_here[index]  = (own_fill_part_q == PART_ID);
      assign own_drain_here[index] = (own_drain_part_q == PART_ID);
      assign own_filling[index]    = (state_q == MS_OWN_FILLING);
      assign own_draining[index]   = (state_q == MS_OWN_DRAINING);
      assign filled                = own_fill_fire & own_fill_here[index];
      assign drained               = own_drain_fire & own_drain_here[index];
      assign released              = (runs_taken == ALL_RUNS);
      assign info_d                = filled ? fill_info : info_q;

      always @(*) begin
        state_d = state_q;
        if (filled) begin
          state_d = MS_OWN_FULL;
        end
        if (drained) begin
          state_d = released ? MS_OWN_FREE : MS_OWN_DRAINED;
        end
        if (state_q == MS_OWN_DRAINED && released) begin
          state_d = MS_OWN_FREE;
        end
        if (state_d == MS_OWN_FREE && own_fill_part_d == PART_ID) begin
          state_d = MS_OWN_FILLING;
        end
        if (state_d == MS_OWN_FULL && own_drain_part_d == PART_ID) begin
          state_d = MS_OWN_DRAINING;
        end
      end

      if (RUNS > 0) begin : g_runs
        reg [RUN_W-1:0] runs_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            runs_q <= {RUN_W{1'b0}};
          end else begin
            runs_q <= runs_d;
          end
        end

        assign runs_held = runs_q;
        assign runs_taken = runs_q | (own_run_take & {RUN_W{own_fill_here[index]}});
        assign runs_d = (state_d == MS_OWN_FREE || state_d == MS_OWN_FILLING) &&
                        state_q != MS_OWN_FILLING ? {RUN_W{1'b0}} : runs_taken;
      end else begin : g_whole
        assign runs_held  = ALL_RUNS;
        assign runs_taken = ALL_RUNS;
        assign runs_d     = ALL_RUNS;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q <= RESET_STATE;
          info_q  <= {MS_TINFO_W{1'b0}};
        end else begin
          state_q <= state_d;
          info_q  <= info_d;
        end
      end

      assign own_runs_taken[RUN_W*index+:RUN_W]          = runs_taken;
      assign own_runs_next[RUN_W*index+:RUN_W]           = runs_d;
      assign own_info_next[MS_TINFO_W*index+:MS_TINFO_W] = info_d;
      assign own_state[MS_OWN_W*index+:MS_OWN_W]         = state_q;
      assign own_runs[RUN_W*index+:RUN_W]                = runs_held;
    end
  endgenerate

endmodule
