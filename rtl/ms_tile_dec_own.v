// ============================================================================
// ms_tile_dec_own.v : decomposition part ownership, drained by tile
// ============================================================================

module ms_tile_dec_own (
    clk,
    rst_n,
    fill_done,
    fill_info,
    drain_done,
    fill_ready,
    drain_valid,
    drain_info,
    drain_freed,
    fill_part,
    drain_part,
    own_state
);

  `include "ms_defs.vh"

  parameter PARTS = MS_DEC_PARTS;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire fill_done;
  input wire [MS_TINFO_W-1:0] fill_info;
  input wire drain_done;
  output wire fill_ready;
  output wire drain_valid;
  output wire [MS_TINFO_W-1:0] drain_info;
  output wire [MS_DEC_COUNT_W-1:0] drain_freed;
  output wire [MS_PART_W-1:0] fill_part;
  output wire [MS_PART_W-1:0] drain_part;
  output wire [MS_OWN_W*PARTS-1:0] own_state;

  localparam [MS_PART_W-1:0] LAST_PART = PARTS - 1;
  localparam SUM_W = MS_PART_W + 1;
  localparam [SUM_W-1:0] PART_COUNT = PARTS;
  localparam [MS_PART_W-1:0] PART_WRAP = PARTS;
  localparam WINDOW = MS_TILE_PARTS;
  localparam [MS_DEC_COUNT_W-1:0] FULL_SPAN = WINDOW;

  reg  [       MS_PART_W-1:0] own_fill_part_q;
  reg  [       MS_PART_W-1:0] own_drain_part_q;
  reg                         own_drain_valid_q;
  reg  [      MS_TINFO_W-1:0] own_drain_info_q;
  reg  [  MS_DEC_COUNT_W-1:0] own_span_q;
  reg  [  MS_DEC_COUNT_W-1:0] own_freed_q;

  wire [           PARTS-1:0] own_filling;
  wire [           PARTS-1:0] own_fill_here;
  wire [           PARTS-1:0] own_last_next;
  wire [PARTS*MS_TINFO_W-1:0] own_info_next;
  wire                        own_fill_fire;
  wire                        own_drain_fire;
  wire [       MS_PART_W-1:0] own_fill_part_d;
  wire [       MS_PART_W-1:0] own_drain_part_d;
  wire [           SUM_W-1:0] own_drain_sum;
  wire [       MS_PART_W-1:0] own_drain_wrap;
  wire [       MS_PART_W-1:0] own_drain_after;
  wire [           PARTS-1:0] own_held_kept;

  // --------------------------------------------------------------------------
  // Handovers
  // --------------------------------------------------------------------------
  // The filler takes parts one at a time in rotation. The drainer takes the
  // parts from its pointer up to the first one marked PART_LAST, at most
  // MS_TILE_PARTS of them, once all are full, and frees them with one done
  // pulse. A done pulse counts only while its side owns a part, so a
  // protocol fault cannot hand a part to both sides.
  assign fill_ready = |(own_filling & own_fill_here);
  assign drain_valid = own_drain_valid_q;
  assign drain_info = own_drain_info_q;
  assign drain_freed = own_freed_q;
  assign fill_part = own_fill_part_q;
  assign drain_part = own_drain_part_q;

  assign own_fill_fire = fill_done & fill_ready;
  assign own_drain_fire = drain_done & own_drain_valid_q;
  assign own_fill_part_d  = !own_fill_fire ? own_fill_part_q :
                            (own_fill_part_q == LAST_PART) ? {MS_PART_W{1'b0}} :
                            own_fill_part_q + 1'b1;

  assign own_drain_sum = {1'b0, own_drain_part_q} + {{(SUM_W - MS_DEC_COUNT_W) {1'b0}}, own_span_q};
  assign own_drain_wrap = own_drain_sum[MS_PART_W-1:0] - PART_WRAP;
  assign own_drain_after  = (own_drain_sum >= PART_COUNT) ? own_drain_wrap :
                            own_drain_sum[MS_PART_W-1:0];
  assign own_drain_part_d = own_drain_fire ? own_drain_after : own_drain_part_q;

  // --------------------------------------------------------------------------
  // Next tile
  // --------------------------------------------------------------------------
  // The tile is found from the next state of every part, so that its valid,
  // record and span leave from registers and the drainer sees the next tile
  // in the cycle after its done pulse. The window is searched both from the
  // drain pointer and from the part past the shown tile, and drain_done only
  // picks one of the two at the end, because it arrives late in the cycle.
  // The second window never meets the parts that the pulse frees.
  localparam STARTS = 2;

  reg     [           MS_TINFO_W-1:0] own_tile_info_d;
  reg     [       MS_DEC_COUNT_W-1:0] own_tile_span_d;
  reg                                 own_tile_valid_d;
  reg     [                PARTS-1:0] own_tile_parts_d;
  reg     [    STARTS*MS_TINFO_W-1:0] own_start_info;
  reg     [STARTS*MS_DEC_COUNT_W-1:0] own_start_span;
  reg     [               STARTS-1:0] own_start_valid;
  reg     [         STARTS*PARTS-1:0] own_start_parts;
  reg     [            MS_PART_W-1:0] own_window_start;
  reg     [                SUM_W-1:0] own_window_sum;
  reg                                 own_window_held;
  reg                                 own_window_last;
  reg     [           MS_TINFO_W-1:0] own_window_info;
  reg                                 own_window_reach;
  reg                                 own_window_found;

  integer                             start;
  integer                             slot;
  integer                             part;

  always @(*) begin
    own_start_info  = {(STARTS * MS_TINFO_W) {1'b0}};
    own_start_span  = {STARTS{FULL_SPAN}};
    own_start_valid = {STARTS{1'b0}};
    own_start_parts = {(STARTS * PARTS) {1'b0}};
    for (start = 0; start < STARTS; start = start + 1) begin
      own_window_start = (start == 0) ? own_drain_part_q : own_drain_after;
      own_window_reach = 1'b1;
      own_window_found = 1'b0;
      for (slot = 0; slot < WINDOW; slot = slot + 1) begin
        own_window_sum  = {1'b0, own_window_start} + slot[SUM_W-1:0];
        own_window_held = 1'b0;
        own_window_last = 1'b0;
        own_window_info = {MS_TINFO_W{1'b0}};
        for (part = 0; part < PARTS; part = part + 1) begin
          if (own_window_sum == part[SUM_W-1:0] ||
              own_window_sum == part[SUM_W-1:0] + PART_COUNT) begin
            own_window_held = own_held_kept[part];
            own_window_last = own_last_next[part];
            own_window_info = own_info_next[MS_TINFO_W*part+:MS_TINFO_W];
            if (!own_window_found) begin
              own_start_parts[start*PARTS+part] = 1'b1;
            end
          end
        end

        // A tile that shows no PART_LAST within the window ends at its last
        // part, so a faulty filler cannot stall the store. The checker flags
        // it.
        if (!own_window_found) begin
          own_window_reach = own_window_reach & own_window_held;
          if (own_window_last || slot == WINDOW - 1) begin
            own_window_found = 1'b1;
            own_start_valid[start] = own_window_reach;
            own_start_span[start*MS_DEC_COUNT_W+:MS_DEC_COUNT_W] = slot[MS_DEC_COUNT_W-1:0] + 1'b1;
            own_start_info[start*MS_TINFO_W+:MS_TINFO_W] = own_window_info;
          end
        end
      end
    end

    if (own_drain_fire) begin
      own_tile_valid_d = own_start_valid[1];
      own_tile_span_d  = own_start_span[MS_DEC_COUNT_W+:MS_DEC_COUNT_W];
      own_tile_info_d  = own_start_info[MS_TINFO_W+:MS_TINFO_W];
      own_tile_parts_d = own_start_parts[PARTS+:PARTS];
    end else begin
      own_tile_valid_d = own_start_valid[0];
      own_tile_span_d  = own_start_span[0+:MS_DEC_COUNT_W];
      own_tile_info_d  = own_start_info[0+:MS_TINFO_W];
      own_tile_parts_d = own_start_parts[0+:PARTS];
    end
    if (!own_tile_valid_d) begin
      own_tile_parts_d = {PARTS{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_fill_part_q   <= {MS_PART_W{1'b0}};
      own_drain_part_q  <= {MS_PART_W{1'b0}};
      own_drain_valid_q <= 1'b0;
      own_drain_info_q  <= {MS_TINFO_W{1'b0}};
      own_span_q        <= FULL_SPAN;
      own_freed_q       <= {MS_DEC_COUNT_W{1'b0}};
    end else begin
      own_fill_part_q   <= own_fill_part_d;
      own_drain_part_q  <= own_drain_part_d;
      own_drain_valid_q <= own_tile_valid_d;
      own_drain_info_q  <= own_tile_info_d;
      own_span_q        <= own_tile_span_d;
      own_freed_q       <= own_drain_fire ? own_span_q : {MS_DEC_COUNT_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Part states
  // --------------------------------------------------------------------------
  // A free part becomes the filler's as soon as the fill counter reaches it,
  // and a full part the drainer's as soon as its whole tile is full.
  genvar index;
  generate
    for (index = 0; index < PARTS; index = index + 1) begin : g_part
      localparam [MS_PART_W-1:0] PART_ID = index;
      localparam [MS_OWN_W-1:0] RESET_STATE = (index == 0) ? MS_OWN_FILLING : MS_OWN_FREE;

      reg  [  MS_OWN_W-1:0] state_q;
      reg  [  MS_OWN_W-1:0] state_d;
      reg  [MS_TINFO_W-1:0] info_q;
      wire [MS_TINFO_W-1:0] info_d;
      wire                  filled;
      wire                  drained;
      wire                  held;

      assign own_fill_here[index] = (own_fill_part_q == PART_ID);
      assign own_filling[index]   = (state_q == MS_OWN_FILLING);
      assign filled               = own_fill_fire & own_fill_here[index];
      assign drained              = own_drain_fire & (state_q == MS_OWN_DRAINING);
      assign held                 = (state_q == MS_OWN_FULL) | (state_q == MS_OWN_DRAINING);
      assign info_d               = filled ? fill_info : info_q;

      assign own_held_kept[index] = filled | held;
      assign own_last_next[index] = info_d[MS_TINFO_PART_LAST];

      always @(*) begin
        state_d = state_q;
        if (filled) begin
          state_d = MS_OWN_FULL;
        end
        if (drained) begin
          state_d = MS_OWN_FREE;
        end
        if (state_d == MS_OWN_FREE && own_fill_part_d == PART_ID) begin
          state_d = MS_OWN_FILLING;
        end
        if (state_d == MS_OWN_FULL && own_tile_parts_d[index]) begin
          state_d = MS_OWN_DRAINING;
        end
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

      assign own_info_next[MS_TINFO_W*index+:MS_TINFO_W] = info_d;
      assign own_state[MS_OWN_W*index+:MS_OWN_W]         = state_q;
    end
  endgenerate

endmodule
