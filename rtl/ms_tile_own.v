// ============================================================================
// ms_tile_own.v : part ownership of one tile store
// ============================================================================

module ms_tile_own (
    clk,
    rst_n,
    fill_take,
    fill_count,
    fill_done,
    fill_info,
    run_done,
    run_part,
    drain_done,
    fill_ready,
    drain_valid,
    drain_info,
    drain_runs,
    drain_freed,
    fill_part,
    take_part,
    drain_part,
    own_state,
    own_runs
);

  `include "ms_defs.vh"

  parameter PARTS = 2;
  // Runs per part handed over one by one, 0 for a part handed over whole
  parameter RUNS = 0;
  // 1 to drain tile by tile: the parts from the drain pointer up to the
  // first one marked PART_LAST, at most MS_TILE_PARTS, go together
  parameter TILE_DRAIN = 0;
  // 1 for a filler that takes its parts with fill_take, up to MS_TILE_PARTS
  // at once, where 0 gives it each free part as its fill pointer reaches it
  parameter FILL_TAKE = 0;

  localparam RUN_W = (RUNS > 0) ? RUNS : 1;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire fill_take;
  input wire [MS_DEC_COUNT_W-1:0] fill_count;
  input wire fill_done;
  input wire [MS_TINFO_W-1:0] fill_info;
  input wire [RUN_W-1:0] run_done;
  input wire [MS_PART_W-1:0] run_part;
  input wire drain_done;
  output wire fill_ready;
  output wire drain_valid;
  output wire [MS_TINFO_W-1:0] drain_info;
  output wire [RUN_W-1:0] drain_runs;
  output wire [MS_DEC_COUNT_W-1:0] drain_freed;
  output wire [MS_PART_W-1:0] fill_part;
  output wire [MS_PART_W-1:0] take_part;
  output wire [MS_PART_W-1:0] drain_part;
  output wire [MS_OWN_W*PARTS-1:0] own_state;
  output wire [RUN_W*PARTS-1:0] own_runs;

  localparam [MS_PART_W-1:0] LAST_PART = PARTS - 1;
  localparam [RUN_W-1:0] ALL_RUNS = {RUN_W{1'b1}};

  reg     [       MS_PART_W-1:0] own_fill_part_q;
  reg     [           RUN_W-1:0] own_drain_runs_q;

  wire    [           PARTS-1:0] own_filling;
  wire    [           PARTS-1:0] own_free;
  wire    [           PARTS-1:0] own_take;
  wire    [           PARTS-1:0] own_fill_here;
  wire    [           PARTS-1:0] own_drain_take;
  wire    [           PARTS-1:0] own_drain_free;
  wire    [PARTS*MS_TINFO_W-1:0] own_info_next;
  wire    [     PARTS*RUN_W-1:0] own_runs_next;
  wire                           own_fill_fire;
  wire    [       MS_PART_W-1:0] own_fill_part_d;
  wire    [       MS_PART_W-1:0] own_drain_part_d;
  reg     [           RUN_W-1:0] own_drain_runs_d;

  integer                        next;
  genvar index;

  // --------------------------------------------------------------------------
  // Fill
  // --------------------------------------------------------------------------
  // The filler hands parts over one at a time in rotation, and the fill
  // pointer moves on at fill_done. The runs of a part not yet handed over
  // stay with the filler, so it can hold the part it fills and earlier parts
  // whose runs are still out. A done pulse counts only while its part is
  // owned by the pulsing side, so a protocol fault cannot hand a part to
  // both sides. The checker flags it.
  assign fill_ready = |(own_filling & own_fill_here);
  assign fill_part = own_fill_part_q;
  assign own_fill_fire = fill_done & fill_ready;
  assign own_fill_part_d = !own_fill_fire ? own_fill_part_q :
                           (own_fill_part_q == LAST_PART) ? {MS_PART_W{1'b0}} :
                           own_fill_part_q + 1'b1;

  // The runs of the next drain part leave from a register, as the record does
  always @(*) begin
    own_drain_runs_d = {RUN_W{1'b0}};
    for (next = 0; next < PARTS; next = next + 1) begin
      if (own_drain_part_d == next[MS_PART_W-1:0]) begin
        own_drain_runs_d = own_runs_next[RUN_W*next+:RUN_W];
      end
    end
  end

  assign drain_runs = own_drain_runs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_fill_part_q  <= {MS_PART_W{1'b0}};
      own_drain_runs_q <= {RUN_W{1'b0}};
    end else begin
      own_fill_part_q  <= own_fill_part_d;
      own_drain_runs_q <= own_drain_runs_d;
    end
  end

  // --------------------------------------------------------------------------
  // Take
  // --------------------------------------------------------------------------
  // A take covers fill_count parts from the take pointer and counts only if
  // every one of them is free, so a filler that miscounts its parts can
  // never take one that is still full. The checker flags such a take.
  generate
    if (FILL_TAKE != 0) begin : g_take
      localparam SUM_W = MS_PART_W + 1;
      localparam [SUM_W-1:0] PART_COUNT = PARTS;
      localparam [MS_DEC_COUNT_W-1:0] MOST_PARTS = MS_TILE_PARTS;

      reg  [MS_PART_W-1:0] take_part_q;
      wire [    PARTS-1:0] take_window;
      wire                 take_size_ok;
      wire                 take_fire;
      wire [    SUM_W-1:0] take_sum;
      wire [MS_PART_W-1:0] take_after;

      for (index = 0; index < PARTS; index = index + 1) begin : g_window
        localparam [SUM_W-1:0] PART_ID = index;

        wire [SUM_W-1:0] offset;

        // Distance from the take pointer in rotation
        assign offset = (PART_ID >= {1'b0, take_part_q}) ? PART_ID - {1'b0, take_part_q} :
                                                           PART_ID + PART_COUNT - {1'b0, take_part_q};
        assign take_window[index] = offset < {{(SUM_W - MS_DEC_COUNT_W) {1'b0}}, fill_count};
      end

      assign take_size_ok = (fill_count != {MS_DEC_COUNT_W{1'b0}}) && (fill_count <= MOST_PARTS);
      assign take_fire = fill_take & take_size_ok & ((take_window & ~own_free) == {PARTS{1'b0}});
      assign own_take = take_window & {PARTS{take_fire}};

      assign take_sum = {1'b0, take_part_q} + {{(SUM_W - MS_DEC_COUNT_W) {1'b0}}, fill_count};
      assign take_after = (take_sum >= PART_COUNT) ? take_sum[MS_PART_W-1:0] - PART_COUNT[MS_PART_W-1:0] :
                                                     take_sum[MS_PART_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          take_part_q <= {MS_PART_W{1'b0}};
        end else if (take_fire) begin
          take_part_q <= take_after;
        end
      end

      assign take_part = take_part_q;

    end else begin : g_no_take
      // Parts pass to the filler at its fill pointer, so the take inputs
      // and the free parts go unread
      /* verilator lint_off UNUSEDSIGNAL */
      // slang lint_off unused-but-set-net
      wire [MS_DEC_COUNT_W+PARTS:0] take_unused;
      // slang lint_on unused-but-set-net
      /* verilator lint_on UNUSEDSIGNAL */

      assign take_unused = {fill_take, fill_count, own_free};
      assign own_take    = {PARTS{1'b0}};
      assign take_part    = own_fill_part_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Drain
  // --------------------------------------------------------------------------
  // Each branch gives the parts that the drainer takes next (own_drain_take)
  // and the parts that its done pulse frees (own_drain_free). The record,
  // valid and count of the next drain leave from registers, so the drainer
  // sees its next part or tile in the cycle after its done pulse.
  generate
    if (TILE_DRAIN == 0) begin : g_rotation
      localparam [MS_DEC_COUNT_W-1:0] ONE_PART = 1;

      reg     [     MS_PART_W-1:0] drain_part_q;
      reg     [    MS_TINFO_W-1:0] drain_info_d;
      reg     [    MS_TINFO_W-1:0] drain_info_q;
      reg     [MS_DEC_COUNT_W-1:0] freed_q;
      wire    [         PARTS-1:0] draining;
      wire    [         PARTS-1:0] drain_here;
      wire                         drain_fire;
      integer                      entry;

      for (index = 0; index < PARTS; index = index + 1) begin : g_drain_part
        localparam [MS_PART_W-1:0] PART_ID = index;

        assign drain_here[index]     = (drain_part_q == PART_ID);
        assign draining[index]       = (own_state[MS_OWN_W*index+:MS_OWN_W] == MS_OWN_DRAINING);
        assign own_drain_take[index] = (own_drain_part_d == PART_ID);
        assign own_drain_free[index] = drain_fire & drain_here[index];
      end

      assign drain_valid = |(draining & drain_here);
      assign drain_fire = drain_done & drain_valid;
      assign own_drain_part_d = !drain_fire ? drain_part_q :
                                (drain_part_q == LAST_PART) ? {MS_PART_W{1'b0}} :
                                drain_part_q + 1'b1;

      always @(*) begin
        drain_info_d = {MS_TINFO_W{1'b0}};
        for (entry = 0; entry < PARTS; entry = entry + 1) begin
          if (own_drain_part_d == entry[MS_PART_W-1:0]) begin
            drain_info_d = own_info_next[MS_TINFO_W*entry+:MS_TINFO_W];
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drain_part_q <= {MS_PART_W{1'b0}};
          drain_info_q <= {MS_TINFO_W{1'b0}};
          freed_q      <= {MS_DEC_COUNT_W{1'b0}};
        end else begin
          drain_part_q <= own_drain_part_d;
          drain_info_q <= drain_info_d;
          freed_q      <= drain_fire ? ONE_PART : {MS_DEC_COUNT_W{1'b0}};
        end
      end

      assign drain_part  = drain_part_q;
      assign drain_info  = drain_info_q;
      assign drain_freed = freed_q;

    end else begin : g_tile
      localparam SUM_W = MS_PART_W + 1;
      localparam [SUM_W-1:0] PART_COUNT = PARTS;
      localparam [MS_PART_W-1:0] PART_WRAP = PARTS;
      localparam WINDOW = MS_TILE_PARTS;
      localparam [MS_DEC_COUNT_W-1:0] FULL_SPAN = WINDOW;
      localparam STARTS = 2;

      reg  [     MS_PART_W-1:0] drain_part_q;
      reg                       drain_valid_q;
      reg  [    MS_TINFO_W-1:0] drain_info_q;
      reg  [MS_DEC_COUNT_W-1:0] span_q;
      reg  [MS_DEC_COUNT_W-1:0] freed_q;
      wire [         PARTS-1:0] held_kept;
      wire [         PARTS-1:0] last_next;
      wire                      drain_fire;
      wire [         SUM_W-1:0] drain_sum;
      wire [     MS_PART_W-1:0] drain_wrap;
      wire [     MS_PART_W-1:0] drain_after;

      for (index = 0; index < PARTS; index = index + 1) begin : g_drain_part
        wire [MS_OWN_W-1:0] state;

        assign state = own_state[MS_OWN_W*index+:MS_OWN_W];
        assign held_kept[index]      = (own_fill_fire & own_fill_here[index]) |
                                       (state == MS_OWN_FULL) | (state == MS_OWN_DRAINING);
        assign last_next[index] = own_info_next[MS_TINFO_W*index+MS_TINFO_PART_LAST];
        assign own_drain_free[index] = drain_fire & (state == MS_OWN_DRAINING);
      end

      assign drain_valid = drain_valid_q;
      assign drain_fire = drain_done & drain_valid_q;

      assign drain_sum = {1'b0, drain_part_q} + {{(SUM_W - MS_DEC_COUNT_W) {1'b0}}, span_q};
      assign drain_wrap = drain_sum[MS_PART_W-1:0] - PART_WRAP;
      assign drain_after = (drain_sum >= PART_COUNT) ? drain_wrap : drain_sum[MS_PART_W-1:0];
      assign own_drain_part_d = drain_fire ? drain_after : drain_part_q;

      // Next tile
      // The tile is found from the next state of every part, so that its
      // valid, record and span leave from registers. The window is searched
      // both from the drain pointer and from the part past the shown tile,
      // and drain_done only picks one of the two at the end, because it
      // arrives late in the cycle. The second window never meets the parts
      // that the pulse frees.
      reg     [           MS_TINFO_W-1:0] tile_info_d;
      reg     [       MS_DEC_COUNT_W-1:0] tile_span_d;
      reg                                 tile_valid_d;
      reg     [                PARTS-1:0] tile_parts_d;
      reg     [    STARTS*MS_TINFO_W-1:0] start_info;
      reg     [STARTS*MS_DEC_COUNT_W-1:0] start_span;
      reg     [               STARTS-1:0] start_valid;
      reg     [         STARTS*PARTS-1:0] start_parts;
      reg     [            MS_PART_W-1:0] window_start;
      reg     [                SUM_W-1:0] window_sum;
      reg                                 window_held;
      reg                                 window_last;
      reg     [           MS_TINFO_W-1:0] window_info;
      reg                                 window_reach;
      reg                                 window_found;

      integer                             start;
      integer                             slot;
      integer                             entry;

      always @(*) begin
        start_info  = {(STARTS * MS_TINFO_W) {1'b0}};
        start_span  = {STARTS{FULL_SPAN}};
        start_valid = {STARTS{1'b0}};
        start_parts = {(STARTS * PARTS) {1'b0}};
        for (start = 0; start < STARTS; start = start + 1) begin
          window_start = (start == 0) ? drain_part_q : drain_after;
          window_reach = 1'b1;
          window_found = 1'b0;
          for (slot = 0; slot < WINDOW; slot = slot + 1) begin
            window_sum  = {1'b0, window_start} + slot[SUM_W-1:0];
            window_held = 1'b0;
            window_last = 1'b0;
            window_info = {MS_TINFO_W{1'b0}};
            for (entry = 0; entry < PARTS; entry = entry + 1) begin
              if (window_sum == entry[SUM_W-1:0] ||
                  window_sum == entry[SUM_W-1:0] + PART_COUNT) begin
                window_held = held_kept[entry];
                window_last = last_next[entry];
                window_info = own_info_next[MS_TINFO_W*entry+:MS_TINFO_W];
                if (!window_found) begin
                  start_parts[start*PARTS+entry] = 1'b1;
                end
              end
            end

            // A tile that shows no PART_LAST within the window ends at its
            // last part, so a faulty filler cannot stall the store. The
            // checker flags it.
            if (!window_found) begin
              window_reach = window_reach & window_held;
              if (window_last || slot == WINDOW - 1) begin
                window_found = 1'b1;
                start_valid[start] = window_reach;
                start_span[start*MS_DEC_COUNT_W+:MS_DEC_COUNT_W] = slot[MS_DEC_COUNT_W-1:0] + 1'b1;
                start_info[start*MS_TINFO_W+:MS_TINFO_W] = window_info;
              end
            end
          end
        end

        if (drain_fire) begin
          tile_valid_d = start_valid[1];
          tile_span_d  = start_span[MS_DEC_COUNT_W+:MS_DEC_COUNT_W];
          tile_info_d  = start_info[MS_TINFO_W+:MS_TINFO_W];
          tile_parts_d = start_parts[PARTS+:PARTS];
        end else begin
          tile_valid_d = start_valid[0];
          tile_span_d  = start_span[0+:MS_DEC_COUNT_W];
          tile_info_d  = start_info[0+:MS_TINFO_W];
          tile_parts_d = start_parts[0+:PARTS];
        end
        if (!tile_valid_d) begin
          tile_parts_d = {PARTS{1'b0}};
        end
      end

      assign own_drain_take = tile_parts_d;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drain_part_q  <= {MS_PART_W{1'b0}};
          drain_valid_q <= 1'b0;
          drain_info_q  <= {MS_TINFO_W{1'b0}};
          span_q        <= FULL_SPAN;
          freed_q       <= {MS_DEC_COUNT_W{1'b0}};
        end else begin
          drain_part_q  <= own_drain_part_d;
          drain_valid_q <= tile_valid_d;
          drain_info_q  <= tile_info_d;
          span_q        <= tile_span_d;
          freed_q       <= drain_fire ? span_q : {MS_DEC_COUNT_W{1'b0}};
        end
      end

      assign drain_part  = drain_part_q;
      assign drain_info  = drain_info_q;
      assign drain_freed = freed_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Part states
  // --------------------------------------------------------------------------
  // A free part becomes the filler's as soon as the fill counter reaches it
  // (or as the filler takes it, with FILL_TAKE), and a full part the
  // drainer's as soon as the drain side takes it. A part that is drained
  // while the filler still owns some of its runs waits in DRAINED until the
  // last of them is handed over.
  generate
    for (index = 0; index < PARTS; index = index + 1) begin : g_part
      localparam [MS_PART_W-1:0] PART_ID = index;
      localparam [MS_OWN_W-1:0] RESET_STATE = (index == 0 && FILL_TAKE == 0) ? MS_OWN_FILLING :
                                                                                  MS_OWN_FREE;

      reg  [  MS_OWN_W-1:0] state_q;
      reg  [  MS_OWN_W-1:0] state_d;
      reg  [MS_TINFO_W-1:0] info_q;
      wire [MS_TINFO_W-1:0] info_d;
      wire [     RUN_W-1:0] runs_held;
      wire [     RUN_W-1:0] runs_taken;
      wire [     RUN_W-1:0] runs_d;
      wire                  filled;
      wire                  released;

      assign own_fill_here[index] = (own_fill_part_q == PART_ID);
      assign own_filling[index]   = (state_q == MS_OWN_FILLING);
      assign own_free[index]      = (state_q == MS_OWN_FREE);
      assign filled               = own_fill_fire & own_fill_here[index];
      assign released             = (runs_taken == ALL_RUNS);
      assign info_d               = filled ? fill_info : info_q;

      always @(*) begin
        state_d = state_q;
        if (filled) begin
          state_d = MS_OWN_FULL;
        end
        if (own_drain_free[index]) begin
          state_d = released ? MS_OWN_FREE : MS_OWN_DRAINED;
        end
        if (state_q == MS_OWN_DRAINED && released) begin
          state_d = MS_OWN_FREE;
        end
        if (FILL_TAKE == 0 && state_d == MS_OWN_FREE && own_fill_part_d == PART_ID) begin
          state_d = MS_OWN_FILLING;
        end
        if (own_take[index]) begin
          state_d = MS_OWN_FILLING;
        end
        if (state_d == MS_OWN_FULL && own_drain_take[index]) begin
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

        // The runs of a part stay clear while it is free or filling, so a run
        // pulse counts only once the record has been given, at the latest
        // with the pulse
        assign runs_held = runs_q;
        assign runs_taken = runs_q | (run_done & {RUN_W{run_part == PART_ID}});
        assign runs_d = (state_d == MS_OWN_FREE || state_d == MS_OWN_FILLING) ? {RUN_W{1'b0}} :
                                                                                runs_taken;
      end else begin : g_whole
        // Handed over whole, so the run pulse and its part go unread
        /* verilator lint_off UNUSEDSIGNAL */
        // slang lint_off unused-but-set-net
        wire [RUN_W+MS_PART_W-1:0] runs_unused;
        // slang lint_on unused-but-set-net
        /* verilator lint_on UNUSEDSIGNAL */

        assign runs_unused = {run_done, run_part};
        assign runs_held   = ALL_RUNS;
        assign runs_taken  = ALL_RUNS;
        assign runs_d      = ALL_RUNS;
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

      assign own_runs_next[RUN_W*index+:RUN_W]           = runs_d;
      assign own_info_next[MS_TINFO_W*index+:MS_TINFO_W] = info_d;
      assign own_state[MS_OWN_W*index+:MS_OWN_W]         = state_q;
      assign own_runs[RUN_W*index+:RUN_W]                = runs_held;
    end
  endgenerate

endmodule
