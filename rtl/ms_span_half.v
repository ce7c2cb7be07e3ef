// ============================================================================
// ms_span_half.v : four search layers over eight path lanes
// ============================================================================

module ms_span_half #(
    parameter JOIN  = 0,
    parameter LANES = 8
) (
    clk,
    rst_n,
    push,
    push_level,
    push_digit,
    push_y,
    push_off,
    push_cross,
    in_valid,
    in_group,
    in_marker,
    in_joined,
    in_quot,
    in_upper_x,
    in_top_real,
    in_top_imag,
    in_dist,
    early_valid,
    early_group,
    early_joined,
    early_x,
    early_quot,
    out_valid,
    out_group,
    out_marker,
    out_joined,
    out_side_read,
    out_side_load,
    out_x,
    out_upper_x,
    out_dist,
    out_ok
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Pipeline plan
  // --------------------------------------------------------------------------
  // Stage 0 is the cycle in which a group enters the half. Layer h starts at
  // LAYER_START(h) with the symbols of the layers above it, cancels for
  // CANCEL_DEPTH(h) stages, and its two levels then take the stage offsets
  // of ms_span_level. The levels of one layer run side by side because the
  // real form of R has no coupling inside a layer. A joined half (JOIN)
  // also cancels the four layers of the other half, which arrive with the
  // group, for every layer but the top one in MS_SPAN_CROSS_LAT stages ahead
  // of its start.
  localparam LAYERS = MS_HALF_LAYERS;
  localparam TOP_LAYER = LAYERS - 1;
  localparam GROUP_W = MS_SPAN_GROUP_W;
  localparam SLOT_W = MS_SPAN_SLOT_W;
  localparam RADIX_W = MS_SPAN_RADIX_W;
  localparam RANK_W = MS_SPAN_RANK_W;
  localparam PAIR_W = 2 * MS_SYM_X_W;
  localparam LANE_PAIRS_W = LANES * PAIR_W;
  localparam LANE_X_W = LAYERS * PAIR_W;
  localparam X_BUS_W = LANES * LANE_X_W;
  localparam E_BUS_W = LANES * MS_E_W;
  localparam DIST_BUS_W = LANES * MS_DIST_W;
  localparam QUOT_BUS_W = LANES * SLOT_W;
  localparam RANK_BUS_W = LANES * RANK_W;
  localparam DIGIT_W = 1 + 2 * RADIX_W;
  localparam LEVEL_W = 1 + MS_D_MOD_W + MS_R_W + MS_RECIP_W + MS_LZ_W;
  localparam OFFS = LAYERS * (LAYERS - 1) / 2;
  localparam CROSS_W = LAYERS * MS_RR_OFF_W;
  localparam [GROUP_W-1:0] SPLIT_LAST = (1 << (GROUP_W - 1)) - 1;
  localparam [GROUP_W-1:0] JOINED_LAST = (1 << GROUP_W) - 1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [LAYERS*LEVEL_W-1:0] push_level;
  input wire [LAYERS*DIGIT_W-1:0] push_digit;
  input wire [MS_HALF_LEVELS*MS_YP_W-1:0] push_y;
  input wire [OFFS*MS_RR_OFF_W-1:0] push_off;
  input wire [TOP_LAYER*CROSS_W-1:0] push_cross;
  input wire in_valid;
  input wire [GROUP_W-1:0] in_group;
  input wire in_marker;
  input wire in_joined;
  input wire [QUOT_BUS_W-1:0] in_quot;
  input wire [X_BUS_W-1:0] in_upper_x;
  input wire [E_BUS_W-1:0] in_top_real;
  input wire [E_BUS_W-1:0] in_top_imag;
  input wire [DIST_BUS_W-1:0] in_dist;
  output wire early_valid;
  output wire [GROUP_W-1:0] early_group;
  output wire early_joined;
  output wire [X_BUS_W-1:0] early_x;
  output wire [QUOT_BUS_W-1:0] early_quot;
  output wire out_valid;
  output wire [GROUP_W-1:0] out_group;
  output wire out_marker;
  output wire out_joined;
  output wire out_side_read;
  output wire out_side_load;
  output wire [X_BUS_W-1:0] out_x;
  output wire [X_BUS_W-1:0] out_upper_x;
  output wire [DIST_BUS_W-1:0] out_dist;
  output wire [LANES-1:0] out_ok;

  function integer cancel_depth;
    input integer index;
    begin
      cancel_depth = (index == TOP_LAYER) ? 0 : ((index == TOP_LAYER - 1) ? 2 : 3);
    end
  endfunction

  function integer layer_start;
    input integer index;
    integer above;
    begin
      layer_start = 0;
      for (above = TOP_LAYER; above > index; above = above - 1) begin
        layer_start = layer_start + cancel_depth(above) + MS_LEVEL_X_LAT;
      end
    end
  endfunction

  localparam OUT_STAGE = layer_start(0) + cancel_depth(0) + MS_LEVEL_DIST_LAT + 2;
  localparam EARLY_STAGE = layer_start(0) + cancel_depth(0) + MS_LEVEL_X_LAT;
  localparam DIST_STAGE = MS_LEVEL_DIST_LAT;
  localparam DIST_IN_STAGE = OUT_STAGE - EARLY_STAGE - MS_SPAN_CROSS_LAT;
  localparam OK_STAGE = layer_start(0) + cancel_depth(0) + MS_LEVEL_RANK_LAT;

  // --------------------------------------------------------------------------
  // Control pipeline
  // --------------------------------------------------------------------------
  reg  [OUT_STAGE:1] half_valid_q;
  reg  [GROUP_W-1:0] half_group_q     [1:OUT_STAGE];
  reg  [OUT_STAGE:1] half_marker_q;
  reg  [OUT_STAGE:1] half_joined_q;
  wire [OUT_STAGE:0] half_valid;
  wire [GROUP_W-1:0] half_group       [0:OUT_STAGE];
  wire [OUT_STAGE:0] half_marker;
  wire [OUT_STAGE:0] half_joined;
  wire [OUT_STAGE:0] half_last_group;
  wire [OUT_STAGE:0] half_first_group;

  assign half_valid[0]  = in_valid;
  assign half_group[0]  = in_group;
  assign half_marker[0] = in_marker;
  assign half_joined[0] = in_joined;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q <= {OUT_STAGE{1'b0}};
    end else begin
      half_valid_q <= half_valid[OUT_STAGE-1:0];
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage <= OUT_STAGE; stage = stage + 1) begin : g_ctrl
      always @(posedge clk) begin
        if (half_valid[stage-1]) begin
          half_group_q[stage]  <= half_group[stage-1];
          half_marker_q[stage] <= half_marker[stage-1];
          half_joined_q[stage] <= half_joined[stage-1];
        end
      end

      assign half_valid[stage]  = half_valid_q[stage];
      assign half_group[stage]  = half_group_q[stage];
      assign half_marker[stage] = half_marker_q[stage];
      assign half_joined[stage] = half_joined_q[stage];
    end

    for (stage = 0; stage <= OUT_STAGE; stage = stage + 1) begin : g_last
      assign half_last_group[stage] = half_valid[stage]
          & (half_group[stage] == (half_joined[stage] ? JOINED_LAST : SPLIT_LAST));
      assign half_first_group[stage] = half_valid[stage] & ~|half_group[stage];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Symbols of the other half
  // --------------------------------------------------------------------------
  localparam LINE_W = (JOIN != 0) ? OUT_STAGE * X_BUS_W : 1;

  wire [LINE_W-1:0] half_upper_line;
  // slang lint_off unused-but-set-net
  wire              unused_upper_line;
  // slang lint_on unused-but-set-net

  // Only the stages ahead of each layer start and the last one are tapped
  assign unused_upper_line = ^half_upper_line;

  generate
    if (JOIN != 0) begin : g_other
      ms_span_taps #(
          .WIDTH(X_BUS_W),
          .DEPTH(OUT_STAGE)
      ) u_upper_line (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(half_valid[0]),
          .in_data (in_upper_x),
          .out_taps(half_upper_line)
      );

      assign out_upper_x = half_upper_line[(OUT_STAGE-1)*X_BUS_W+:X_BUS_W];
    end else begin : g_no_other
      // slang lint_off unused-but-set-net
      wire unused_other;
      // slang lint_on unused-but-set-net

      assign unused_other = ^{in_upper_x, in_top_real, in_top_imag, in_dist, push_cross};
      assign half_upper_line = 1'b0;
      assign out_upper_x = {X_BUS_W{1'b0}};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Layers
  // --------------------------------------------------------------------------
  // Symbol pairs of layer p at the start of layer j (j < p), at the early
  // output (index EARLY_TAP) and at the output stage (index OUT_TAP)
  localparam EARLY_TAP = LAYERS;
  localparam OUT_TAP = LAYERS + 1;

  wire [LANE_PAIRS_W-1:0] half_pairs   [0:TOP_LAYER] [0:OUT_TAP];
  wire [  QUOT_BUS_W-1:0] half_quot_out[0:TOP_LAYER];
  wire [  DIST_BUS_W-1:0] half_dist_out[0:TOP_LAYER];

  genvar layer;
  genvar upper;
  genvar hop;
  genvar lane;
  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer

      localparam HIGHER = TOP_LAYER - layer;
      localparam START = layer_start(layer);
      localparam DEPTH = cancel_depth(layer);
      localparam LEVEL_START = START + DEPTH;
      localparam OFF_W = (HIGHER > 0) ? HIGHER * MS_RR_OFF_W : 1;
      localparam OFF_BASE = (layer * (2 * LAYERS - 1 - layer)) / 2;
      localparam ENTRY_W = DIGIT_W + 2 * MS_YP_W + LEVEL_W + OFF_W;
      localparam X_STAGE = LEVEL_START + MS_LEVEL_X_LAT;
      localparam DIGIT_STAGE = LEVEL_START + MS_LEVEL_RANK_LAT - 2;
      // The field queues cover the vectors between launch and the stage that
      // pops them, for the lower half behind the upper one in joined mode
      localparam RING_DEPTH = (JOIN != 0) ? ((layer >= TOP_LAYER - 1) ? 8 : 16)
          : ((layer == TOP_LAYER) ? 2 : ((layer == TOP_LAYER - 1) ? 4 : 8));
      localparam QUOT_SOURCE = (layer == TOP_LAYER) ? 0 : (layer_start(
          layer + 1
      ) + cancel_depth(
          layer + 1
      ) + MS_LEVEL_RANK_LAT);

      // ----------------------------------------------------------------------
      // Vector fields of the layer, read at its start
      // ----------------------------------------------------------------------
      wire [  OFF_W-1:0] layer_off;
      wire [ENTRY_W-1:0] layer_push_data;
      wire [ENTRY_W-1:0] layer_entry;
      wire [RADIX_W-1:0] layer_entry_radix_real;
      wire [RADIX_W-1:0] layer_entry_radix_imag;
      wire [MS_YP_W-1:0] layer_entry_y_real;
      wire [MS_YP_W-1:0] layer_entry_y_imag;
      wire [LEVEL_W-1:0] layer_entry_level;
      wire [  OFF_W-1:0] layer_entry_off;
      wire               layer_entry_root;
      wire [E_BUS_W-1:0] layer_y_real;
      wire [E_BUS_W-1:0] layer_y_imag;
      wire               layer_head_valid;
      // slang lint_off unused-but-set-net
      wire               unused_layer;
      // slang lint_on unused-but-set-net

      if (HIGHER > 0) begin : g_off
        assign layer_off = push_off[OFF_BASE*MS_RR_OFF_W+:OFF_W];
      end else begin : g_no_off
        assign layer_off = 1'b0;
      end

      assign layer_push_data = {
        layer_off,
        push_level[layer*LEVEL_W+:LEVEL_W],
        push_y[(2*layer+1)*MS_YP_W+:MS_YP_W],
        push_y[(2*layer)*MS_YP_W+:MS_YP_W],
        push_digit[layer*DIGIT_W+:DIGIT_W]
      };

      ms_span_ring #(
          .DEPTH(RING_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_fields (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (push),
          .push_data (layer_push_data),
          .pop       (half_last_group[START]),
          .head_valid(layer_head_valid),
          .head_data (layer_entry)
      );

      assign {layer_entry_off,
              layer_entry_level,
              layer_entry_y_real,
              layer_entry_y_imag,
              layer_entry_root,
              layer_entry_radix_real,
              layer_entry_radix_imag} = layer_entry;

      // The top entry carries no offsets, and the checker watches the heads
      if (HIGHER > 0) begin : g_off_used
        assign unused_layer = layer_head_valid;
      end else begin : g_off_unused
        assign unused_layer = ^{layer_head_valid, layer_entry_off};
      end

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_y
        assign layer_y_real[lane*MS_E_W+:MS_E_W] = {
          {(MS_E_W - MS_YP_W) {layer_entry_y_real[MS_YP_W-1]}}, layer_entry_y_real
        };
        assign layer_y_imag[lane*MS_E_W+:MS_E_W] = {
          {(MS_E_W - MS_YP_W) {layer_entry_y_imag[MS_YP_W-1]}}, layer_entry_y_imag
        };
      end

      // ----------------------------------------------------------------------
      // Cancellation of the other half
      // ----------------------------------------------------------------------
      wire [E_BUS_W-1:0] layer_base_real;
      wire [E_BUS_W-1:0] layer_base_imag;

      if (JOIN != 0 && HIGHER > 0) begin : g_cross
        localparam CROSS_STAGE = START - MS_SPAN_CROSS_LAT;
        localparam CROSS_ENTRY_W = CROSS_W + 2 * MS_YP_W;

        wire [CROSS_ENTRY_W-1:0] cross_entry;
        wire [      CROSS_W-1:0] cross_off;
        wire [      MS_YP_W-1:0] cross_y_real;
        wire [      MS_YP_W-1:0] cross_y_imag;
        wire [      E_BUS_W-1:0] cross_base_real;
        wire [      E_BUS_W-1:0] cross_base_imag;
        wire [      E_BUS_W-1:0] cross_e_real;
        wire [      E_BUS_W-1:0] cross_e_imag;
        wire [      X_BUS_W-1:0] cross_x;
        wire                     cross_head_valid;
        // slang lint_off unused-but-set-net
        wire                     unused_cross;
        // slang lint_on unused-but-set-net

        assign unused_cross = cross_head_valid;

        ms_span_ring #(
            .DEPTH(RING_DEPTH),
            .WIDTH(CROSS_ENTRY_W)
        ) u_cross_fields (
            .clk(clk),
            .rst_n(rst_n),
            .push(push),
            .push_data({
              push_cross[layer*CROSS_W+:CROSS_W],
              push_y[(2*layer+1)*MS_YP_W+:MS_YP_W],
              push_y[(2*layer)*MS_YP_W+:MS_YP_W]
            }),
            .pop(half_last_group[CROSS_STAGE]),
            .head_valid(cross_head_valid),
            .head_data(cross_entry)
        );

        assign {cross_off, cross_y_real, cross_y_imag} = cross_entry;

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          assign cross_base_real[lane*MS_E_W+:MS_E_W] = {
            {(MS_E_W - MS_YP_W) {cross_y_real[MS_YP_W-1]}}, cross_y_real
          };
          assign cross_base_imag[lane*MS_E_W+:MS_E_W] = {
            {(MS_E_W - MS_YP_W) {cross_y_imag[MS_YP_W-1]}}, cross_y_imag
          };
        end

        if (CROSS_STAGE == 0) begin : g_direct
          assign cross_x = in_upper_x;
        end else begin : g_tapped
          assign cross_x = half_upper_line[(CROSS_STAGE-1)*X_BUS_W+:X_BUS_W];
        end

        ms_span_cancel #(
            .HIGHER(LAYERS),
            .LANES (LANES)
        ) u_cross (
            .clk         (clk),
            .rst_n       (rst_n),
            .in_valid    (half_valid[CROSS_STAGE]),
            .in_x        (cross_x),
            .in_off      (cross_off),
            .in_base_real(cross_base_real),
            .in_base_imag(cross_base_imag),
            .out_e_real  (cross_e_real),
            .out_e_imag  (cross_e_imag)
        );

        // A split vector in this half cancels only its own layers
        assign layer_base_real = half_joined[START] ? cross_e_real : layer_y_real;
        assign layer_base_imag = half_joined[START] ? cross_e_imag : layer_y_imag;

      end else if (JOIN != 0) begin : g_cross_top
        assign layer_base_real = half_joined[START] ? in_top_real : layer_y_real;
        assign layer_base_imag = half_joined[START] ? in_top_imag : layer_y_imag;
      end else begin : g_no_cross
        assign layer_base_real = layer_y_real;
        assign layer_base_imag = layer_y_imag;
      end

      // ----------------------------------------------------------------------
      // Cancellation
      // ----------------------------------------------------------------------
      wire [E_BUS_W-1:0] layer_e_real;
      wire [E_BUS_W-1:0] layer_e_imag;
      wire [LEVEL_W-1:0] layer_level;

      if (HIGHER == 0) begin : g_top
        assign layer_e_real = layer_base_real;
        assign layer_e_imag = layer_base_imag;
        assign layer_level  = layer_entry_level;

      end else begin : g_cancel
        wire [HIGHER*LANE_PAIRS_W-1:0] cancel_x;

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          for (upper = 0; upper < HIGHER; upper = upper + 1) begin : g_upper
            assign cancel_x[(lane*HIGHER+upper)*PAIR_W+:PAIR_W] =
                half_pairs[layer+1+upper][layer][lane*PAIR_W+:PAIR_W];
          end
        end

        ms_span_cancel #(
            .HIGHER(HIGHER),
            .LANES (LANES)
        ) u_cancel (
            .clk         (clk),
            .rst_n       (rst_n),
            .in_valid    (half_valid[START]),
            .in_x        (cancel_x),
            .in_off      (layer_entry_off),
            .in_base_real(layer_base_real),
            .in_base_imag(layer_base_imag),
            .out_e_real  (layer_e_real),
            .out_e_imag  (layer_e_imag)
        );

        ms_span_delay #(
            .WIDTH(LEVEL_W),
            .DEPTH(DEPTH)
        ) u_level_fields (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_valid(half_valid[START]),
            .in_data (layer_entry_level),
            .out_data(layer_level)
        );
      end

      // ----------------------------------------------------------------------
      // Ranks
      // ----------------------------------------------------------------------
      wire [QUOT_BUS_W-1:0] layer_quot_in;
      wire [RANK_BUS_W-1:0] layer_rank_real;
      wire [RANK_BUS_W-1:0] layer_rank_imag;
      wire [   DIGIT_W-1:0] layer_radix;
      wire [QUOT_BUS_W-1:0] layer_quot_source;

      if (layer == TOP_LAYER) begin : g_first_quot
        assign layer_quot_source = in_quot;
      end else begin : g_chain_quot
        assign layer_quot_source = half_quot_out[layer+1];
      end

      ms_span_delay #(
          .WIDTH(QUOT_BUS_W),
          .DEPTH(DIGIT_STAGE - QUOT_SOURCE)
      ) u_quot (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(half_valid[QUOT_SOURCE]),
          .in_data (layer_quot_source),
          .out_data(layer_quot_in)
      );

      ms_span_delay #(
          .WIDTH(DIGIT_W),
          .DEPTH(DIGIT_STAGE - START)
      ) u_radix (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(half_valid[START]),
          .in_data ({layer_entry_root, layer_entry_radix_real, layer_entry_radix_imag}),
          .out_data(layer_radix)
      );

      ms_span_ranks #(
          .LANES(LANES)
      ) u_ranks (
          .clk          (clk),
          .in_valid     (half_valid[DIGIT_STAGE]),
          .in_valid_next(half_valid[DIGIT_STAGE+1]),
          .in_quot      (layer_quot_in),
          .in_digit     (layer_radix),
          .out_rank_real(layer_rank_real),
          .out_rank_imag(layer_rank_imag),
          .out_quot     (half_quot_out[layer])
      );

      // ----------------------------------------------------------------------
      // Levels 2 layer + 1 and 2 layer
      // ----------------------------------------------------------------------
      wire [DIST_BUS_W-1:0] layer_dist_in;
      wire [DIST_BUS_W-1:0] layer_dist_mid;
      wire [LANES*MS_SYM_X_W-1:0] layer_x_real;
      wire [LANES*MS_SYM_X_W-1:0] layer_x_imag;

      if (layer == TOP_LAYER && JOIN != 0) begin : g_start_dist
        // A joined group brings the distance of the other half, which the
        // other half finishes after this one has started
        ms_span_delay #(
            .WIDTH(DIST_BUS_W),
            .DEPTH(LEVEL_START + DIST_STAGE - DIST_IN_STAGE)
        ) u_dist (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_valid(half_valid[DIST_IN_STAGE]),
            .in_data (half_joined[DIST_IN_STAGE] ? in_dist : {DIST_BUS_W{1'b0}}),
            .out_data(layer_dist_in)
        );
      end else if (layer == TOP_LAYER) begin : g_first_dist
        assign layer_dist_in = {DIST_BUS_W{1'b0}};
      end else begin : g_chain_dist
        ms_span_delay #(
            .WIDTH(DIST_BUS_W),
            .DEPTH(DEPTH + MS_LEVEL_DIST_LAT - MS_LEVEL_X_LAT)
        ) u_dist (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_valid(half_valid[START+MS_LEVEL_X_LAT]),
            .in_data (half_dist_out[layer+1]),
            .out_data(layer_dist_in)
        );
      end

      ms_span_level #(
          .ACC_DELAY(0),
          .LANES    (LANES)
      ) u_level_real (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (half_valid[LEVEL_START]),
          .in_active(layer_level[LEVEL_W-1]),
          .in_mod   (layer_level[LEVEL_W-2-:MS_D_MOD_W]),
          .in_diag  (layer_level[MS_RECIP_W+MS_LZ_W+:MS_R_W]),
          .in_recip (layer_level[MS_LZ_W+:MS_RECIP_W]),
          .in_lz    (layer_level[MS_LZ_W-1:0]),
          .in_e     (layer_e_real),
          .in_rank  (layer_rank_real),
          .in_dist  (layer_dist_in),
          .out_x    (layer_x_real),
          .out_dist (layer_dist_mid)
      );

      ms_span_level #(
          .ACC_DELAY(1),
          .LANES    (LANES)
      ) u_level_imag (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (half_valid[LEVEL_START]),
          .in_active(layer_level[LEVEL_W-1]),
          .in_mod   (layer_level[LEVEL_W-2-:MS_D_MOD_W]),
          .in_diag  (layer_level[MS_RECIP_W+MS_LZ_W+:MS_R_W]),
          .in_recip (layer_level[MS_LZ_W+:MS_RECIP_W]),
          .in_lz    (layer_level[MS_LZ_W-1:0]),
          .in_e     (layer_e_imag),
          .in_rank  (layer_rank_imag),
          .in_dist  (layer_dist_mid),
          .out_x    (layer_x_imag),
          .out_dist (half_dist_out[layer])
      );

      // ----------------------------------------------------------------------
      // Symbol pairs for the layers below and the outputs
      // ----------------------------------------------------------------------
      localparam LINE = OUT_STAGE - X_STAGE;

      wire [LANE_PAIRS_W-1:0] layer_pairs;
      wire [LINE*LANE_PAIRS_W-1:0] layer_line;
      // slang lint_off unused-but-set-net
      wire unused_layer_line;
      // slang lint_on unused-but-set-net

      // Only the registers at a layer start, the early output and the last
      // one are tapped
      assign unused_layer_line = ^layer_line;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_pair
        assign layer_pairs[lane*PAIR_W+:PAIR_W] = {
          layer_x_real[lane*MS_SYM_X_W+:MS_SYM_X_W], layer_x_imag[lane*MS_SYM_X_W+:MS_SYM_X_W]
        };
      end

      ms_span_taps #(
          .WIDTH(LANE_PAIRS_W),
          .DEPTH(LINE)
      ) u_line (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(half_valid[X_STAGE]),
          .in_data (layer_pairs),
          .out_taps(layer_line)
      );

      // Layer layer - 1 starts at X_STAGE and takes the pairs directly
      if (layer > 0) begin : g_next
        assign half_pairs[layer][layer-1] = layer_pairs;
      end

      for (hop = 0; hop + 2 <= layer; hop = hop + 1) begin : g_tap
        assign half_pairs[layer][hop] = layer_line[(layer_start(
            hop
        )-X_STAGE-1)*LANE_PAIRS_W+:LANE_PAIRS_W];
      end

      if (layer == 0) begin : g_early_direct
        assign half_pairs[layer][EARLY_TAP] = layer_pairs;
      end else begin : g_early_tap
        assign half_pairs[layer][EARLY_TAP] =
            layer_line[(EARLY_STAGE-X_STAGE-1)*LANE_PAIRS_W+:LANE_PAIRS_W];
      end

      assign half_pairs[layer][OUT_TAP] = layer_line[(LINE-1)*LANE_PAIRS_W+:LANE_PAIRS_W];

    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire [LANES-1:0] half_ok_early;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_out
      assign half_ok_early[lane] = ~|half_quot_out[0][lane*SLOT_W+:SLOT_W] & ~half_marker[OK_STAGE];

      for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_x
        assign out_x[(lane*LAYERS+layer)*PAIR_W+:PAIR_W] =
            half_pairs[layer][OUT_TAP][lane*PAIR_W+:PAIR_W];
        assign early_x[(lane*LAYERS+layer)*PAIR_W+:PAIR_W] =
            half_pairs[layer][EARLY_TAP][lane*PAIR_W+:PAIR_W];
      end
    end
  endgenerate

  ms_span_delay #(
      .WIDTH(LANES),
      .DEPTH(OUT_STAGE - OK_STAGE)
  ) u_ok (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(half_valid[OK_STAGE]),
      .in_data (half_ok_early),
      .out_data(out_ok)
  );

  ms_span_delay #(
      .WIDTH(QUOT_BUS_W),
      .DEPTH(EARLY_STAGE - OK_STAGE)
  ) u_early_quot (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(half_valid[OK_STAGE]),
      .in_data (half_quot_out[0]),
      .out_data(early_quot)
  );

  assign early_valid   = half_valid[EARLY_STAGE];
  assign early_group   = half_group[EARLY_STAGE];
  assign early_joined  = half_joined[EARLY_STAGE];
  assign out_valid     = half_valid[OUT_STAGE];
  assign out_group     = half_group[OUT_STAGE];
  assign out_marker    = half_marker[OUT_STAGE];
  assign out_joined    = half_joined[OUT_STAGE];
  assign out_side_read = half_first_group[OUT_STAGE-1];
  assign out_side_load = half_first_group[OUT_STAGE];
  assign out_dist      = half_dist_out[0];

endmodule
