// ============================================================================
// ms_span.v : eight-level spanning search over sixteen path lanes
// ============================================================================

module ms_span (
    clk,
    rst_n,
    regs_slot_desc,
    rot_vec_valid,
    rot_vec_marker,
    rot_vec_info,
    rot_vec_index,
    rot_vec_pass,
    rot_vec_pass_last,
    rot_vec_y,
    rot_vec_r,
    span_leaf_valid,
    span_leaf_group,
    span_leaf_x,
    span_leaf_dist,
    span_leaf_ok,
    span_vec_marker,
    span_vec_joined,
    span_vec_info,
    span_vec_index,
    span_vec_pass,
    span_vec_pass_last,
    span_vec_side
);

  `include "ms_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire rot_vec_valid;
  input wire rot_vec_marker;
  input wire [MS_TINFO_W-1:0] rot_vec_info;
  input wire [MS_VEC_IDX_W-1:0] rot_vec_index;
  input wire [MS_PASS_W-1:0] rot_vec_pass;
  input wire rot_vec_pass_last;
  input wire [MS_MAX_LEVELS*MS_YP_W-1:0] rot_vec_y;
  input wire [MS_RREC8_W-1:0] rot_vec_r;
  output wire span_leaf_valid;
  output wire [MS_SPAN_GROUP_W-1:0] span_leaf_group;
  output wire [MS_LANES*MS_HALF_LEVELS*MS_SYM_X_W-1:0] span_leaf_x;
  output wire [MS_LANES*MS_DIST_W-1:0] span_leaf_dist;
  output wire [MS_LANES-1:0] span_leaf_ok;
  output wire span_vec_marker;
  output wire span_vec_joined;
  output wire [MS_TINFO_W-1:0] span_vec_info;
  output wire [MS_VEC_IDX_W-1:0] span_vec_index;
  output wire [MS_PASS_W-1:0] span_vec_pass;
  output wire span_vec_pass_last;
  output wire [MS_VSIDE_W-1:0] span_vec_side;

  // --------------------------------------------------------------------------
  // Pipeline plan
  // --------------------------------------------------------------------------
  // Stage 0 is the cycle in which a group leaves the sequencer. Layer h
  // starts at LAYER_START(h) with the symbols of the layers above it,
  // cancels for CANCEL_DEPTH(h) stages, and its two levels then take the
  // stage offsets of ms_span_level. The levels of one layer run side by side
  // because the real form of R has no coupling inside a layer.
  localparam LANES = MS_LANES;
  localparam LAYERS = MS_HALF_LAYERS;
  localparam TOP_LAYER = LAYERS - 1;
  localparam GROUP_W = MS_SPAN_GROUP_W;
  localparam SLOT_W = MS_SPAN_SLOT_W;
  localparam RADIX_W = MS_SPAN_RADIX_W;
  localparam RANK_W = MS_SPAN_RANK_W;
  localparam PAIR_W = 2 * MS_SYM_X_W;
  localparam LANE_PAIRS_W = LANES * PAIR_W;
  localparam E_BUS_W = LANES * MS_E_W;
  localparam DIST_BUS_W = LANES * MS_DIST_W;
  localparam QUOT_BUS_W = LANES * SLOT_W;
  localparam RANK_BUS_W = LANES * RANK_W;
  localparam ROOT_BUS_W = LANES * MS_ROOT_W;
  localparam DIGIT_W = 1 + 2 * RADIX_W;
  localparam LEVEL_W = 1 + MS_D_MOD_W + MS_R_W + MS_RECIP_W + MS_LZ_W;
  localparam SIDE_W = 1 + MS_TINFO_W + MS_VEC_IDX_W + MS_PASS_W + 1 + MS_VSIDE_W;
  localparam SIDE_AW = $clog2(MS_SPAN_SIDE_DEPTH);
  localparam [GROUP_W-1:0] SPLIT_LAST = 3;
  localparam [RADIX_W-1:0] ROOT_QPSK = 3;
  localparam [RADIX_W-1:0] ROOT_QAM16 = 5;
  localparam [RADIX_W-1:0] ROOT_QAM64 = 9;
  localparam [RADIX_W-1:0] ROOT_QAM256 = 17;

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

  // First register of the side-band record of a vector, the symbols and
  // distances of layer 0 and so every output
  localparam OUT_STAGE = layer_start(0) + cancel_depth(0) + MS_LEVEL_DIST_LAT + 2;
  localparam SIDE_READ_STAGE = OUT_STAGE - 2;

  // --------------------------------------------------------------------------
  // Job parameters of the launch
  // --------------------------------------------------------------------------
  wire [ MS_DESC_W-1:0] span_desc;
  wire [  MS_D_N_W-1:0] span_layers;
  wire [MS_D_MOD_W-1:0] span_mod;
  wire                  span_permute;
  reg  [   RADIX_W-1:0] span_root_radix;
  // slang lint_off unused-but-set-net
  wire                  unused_span_desc;
  // slang lint_on unused-but-set-net

  assign span_desc = regs_slot_desc[MS_DESC_W*rot_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W]+:MS_DESC_W];
  assign span_layers = span_desc[MS_D_N_LSB+:MS_D_N_W];
  assign span_mod = span_desc[MS_D_MOD_LSB+:MS_D_MOD_W];

  // The slot bus carries every descriptor field, and only N, MOD and SPAN
  // are needed here.
  assign unused_span_desc = ^{span_desc, rot_vec_y[MS_MAX_LEVELS*MS_YP_W-1:MS_HALF_LEVELS*MS_YP_W],
                              rot_vec_r[MS_RREC8_W-1:MS_RREC_W]};

  // The root cross follows the PERMUTE bit of the launch's own record, so
  // launches of jobs in either mode can follow each other. A marker of a
  // PERMUTE tile searches nothing.
  assign span_permute = rot_vec_info[MS_TINFO_PERMUTE] & ~rot_vec_marker;

  // Root candidates P + 1
  always @(*) begin
    case (span_mod)
      MS_MOD_QPSK:  span_root_radix = ROOT_QPSK;
      MS_MOD_QAM16: span_root_radix = ROOT_QAM16;
      MS_MOD_QAM64: span_root_radix = ROOT_QAM64;
      default:      span_root_radix = ROOT_QAM256;
    endcase
  end

  // --------------------------------------------------------------------------
  // Group sequencer and control pipeline
  // --------------------------------------------------------------------------
  reg  [GROUP_W-1:0] span_seq_group_q;
  reg  [OUT_STAGE:1] span_valid_q;
  reg  [GROUP_W-1:0] span_group_q     [1:OUT_STAGE];
  reg  [OUT_STAGE:1] span_marker_q;
  wire [OUT_STAGE:0] span_valid;
  wire [GROUP_W-1:0] span_group       [0:OUT_STAGE];
  wire [OUT_STAGE:0] span_marker;
  wire [OUT_STAGE:0] span_last_group;
  wire               span_seq_marker;

  assign span_group[0]  = span_seq_group_q;
  assign span_marker[0] = span_seq_marker;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_seq_group_q <= {GROUP_W{1'b0}};
      span_valid_q     <= {OUT_STAGE{1'b0}};
    end else begin
      if (span_last_group[0]) begin
        span_seq_group_q <= {GROUP_W{1'b0}};
      end else if (span_valid[0]) begin
        span_seq_group_q <= span_seq_group_q + 1'b1;
      end
      span_valid_q <= span_valid[OUT_STAGE-1:0];
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage <= OUT_STAGE; stage = stage + 1) begin : g_ctrl
      always @(posedge clk) begin
        if (span_valid[stage-1]) begin
          span_group_q[stage]  <= span_group[stage-1];
          span_marker_q[stage] <= span_marker[stage-1];
        end
      end

      assign span_valid[stage]  = span_valid_q[stage];
      assign span_group[stage]  = span_group_q[stage];
      assign span_marker[stage] = span_marker_q[stage];
    end

    for (stage = 0; stage <= OUT_STAGE; stage = stage + 1) begin : g_last
      assign span_last_group[stage] = span_valid[stage] & (span_group[stage] == SPLIT_LAST);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Layers
  // --------------------------------------------------------------------------
  // Symbol pairs of layer p at the start of layer j (j < p) and at the
  // output stage, which takes index OUT_TAP.
  localparam OUT_TAP = LAYERS;

  wire [LANE_PAIRS_W-1:0] span_pairs      [0:TOP_LAYER] [0:OUT_TAP];
  wire [  QUOT_BUS_W-1:0] span_quot_out   [0:TOP_LAYER];
  wire [  DIST_BUS_W-1:0] span_dist_out   [0:TOP_LAYER];
  wire [  QUOT_BUS_W-1:0] span_first_quot;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_slot
      localparam [3:0] LANE_INDEX = lane;

      assign span_first_quot[lane*SLOT_W+:SLOT_W] = {span_seq_group_q[1:0], LANE_INDEX};
    end
  endgenerate

  genvar layer;
  genvar upper;
  genvar hop;
  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer

      localparam HIGHER = TOP_LAYER - layer;
      localparam [MS_D_N_W-1:0] LAYER_INDEX = layer;
      localparam [MS_D_N_W-1:0] LAYER_COUNT = layer + 1;
      localparam START = layer_start(layer);
      localparam DEPTH = cancel_depth(layer);
      localparam LEVEL_START = START + DEPTH;
      localparam OFF_W = (HIGHER > 0) ? HIGHER * MS_RR_OFF_W : 1;
      localparam OFF_BASE = (layer * (2 * LAYERS - 1 - layer)) / 2;
      localparam ENTRY_W = DIGIT_W + 2 * MS_YP_W + LEVEL_W + OFF_W;
      localparam FIFO_DEPTH = (layer == TOP_LAYER) ? 2 : ((layer == TOP_LAYER - 1) ? 4 : 8);
      localparam X_STAGE = LEVEL_START + MS_LEVEL_X_LAT;
      localparam DIGIT_STAGE = LEVEL_START + MS_LEVEL_RANK_LAT - 2;
      localparam QUOT_SOURCE = (layer == TOP_LAYER) ? 0 : (layer_start(
          layer + 1
      ) + cancel_depth(
          layer + 1
      ) + MS_LEVEL_RANK_LAT);

      // ----------------------------------------------------------------------
      // Vector fields of the layer, read at its start
      // ----------------------------------------------------------------------
      wire               layer_active;
      wire               layer_root;
      wire [RADIX_W-1:0] layer_radix_real;
      wire [RADIX_W-1:0] layer_radix_imag;
      wire [  OFF_W-1:0] layer_off;
      wire [ENTRY_W-1:0] layer_push_data;
      wire [ENTRY_W-1:0] layer_entry;
      wire               layer_entry_valid;
      wire [RADIX_W-1:0] layer_entry_radix_real;
      wire [RADIX_W-1:0] layer_entry_radix_imag;
      wire [MS_YP_W-1:0] layer_entry_y_real;
      wire [MS_YP_W-1:0] layer_entry_y_imag;
      wire [LEVEL_W-1:0] layer_entry_level;
      wire [  OFF_W-1:0] layer_entry_off;
      wire               layer_entry_root;
      // slang lint_off unused-but-set-net
      wire               unused_layer;
      // slang lint_on unused-but-set-net

      // A marker computes nothing, so every layer of it passes through
      assign layer_active = (LAYER_INDEX < span_layers) && !rot_vec_marker;

      // The root layer of a PERMUTE launch takes the root index r = q mod
      // (P + 1) as the real digit and passes the quotient through the
      // imaginary one. Its SPAN bytes are not read.
      assign layer_root = span_permute && (span_layers == LAYER_COUNT);
      assign layer_radix_real = layer_root ? span_root_radix
          : layer_active ? span_desc[MS_D_SPAN_LSB+(2*layer+1)*MS_D_SPAN_W+:RADIX_W]
          : {{(RADIX_W - 1) {1'b0}}, 1'b1};
      assign layer_radix_imag = (layer_active && !layer_root) ?
          span_desc[MS_D_SPAN_LSB+(2*layer)*MS_D_SPAN_W+:RADIX_W] : {{(RADIX_W - 1) {1'b0}}, 1'b1};

      if (HIGHER > 0) begin : g_off
        assign layer_off = rot_vec_r[MS_RR_OFF_LSB+OFF_BASE*MS_RR_OFF_W+:OFF_W];
      end else begin : g_no_off
        // The top layer cancels nothing, so its entry carries the marker
        assign layer_off = rot_vec_marker;
      end

      assign layer_push_data = {
        layer_off,
        layer_active,
        span_mod,
        rot_vec_r[MS_RR_DIAG_LSB+layer*MS_R_W+:MS_R_W],
        rot_vec_r[MS_RR_RECIP_LSB+layer*MS_RECIP_W+:MS_RECIP_W],
        rot_vec_r[MS_RR_LZ_LSB+layer*MS_LZ_W+:MS_LZ_W],
        rot_vec_y[(2*layer+1)*MS_YP_W+:MS_YP_W],
        rot_vec_y[(2*layer)*MS_YP_W+:MS_YP_W],
        layer_root,
        layer_radix_real,
        layer_radix_imag
      };

      ms_span_ring #(
          .DEPTH(FIFO_DEPTH),
          .WIDTH(ENTRY_W)
      ) u_fields (
          .clk       (clk),
          .rst_n     (rst_n),
          .push      (rot_vec_valid),
          .push_data (layer_push_data),
          .pop       (span_last_group[START]),
          .head_valid(layer_entry_valid),
          .head_data (layer_entry)
      );

      assign {layer_entry_off,
              layer_entry_level,
              layer_entry_y_real,
              layer_entry_y_imag,
              layer_entry_root,
              layer_entry_radix_real,
              layer_entry_radix_imag} = layer_entry;

      // Only the top layer starts groups, so the other heads are not watched
      assign unused_layer = layer_entry_valid;

      // ----------------------------------------------------------------------
      // Cancellation
      // ----------------------------------------------------------------------
      wire [E_BUS_W-1:0] layer_e_real;
      wire [E_BUS_W-1:0] layer_e_imag;
      wire [LEVEL_W-1:0] layer_level;

      if (HIGHER == 0) begin : g_top
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          assign layer_e_real[lane*MS_E_W+:MS_E_W] = {
            {(MS_E_W - MS_YP_W) {layer_entry_y_real[MS_YP_W-1]}}, layer_entry_y_real
          };
          assign layer_e_imag[lane*MS_E_W+:MS_E_W] = {
            {(MS_E_W - MS_YP_W) {layer_entry_y_imag[MS_YP_W-1]}}, layer_entry_y_imag
          };
        end

        assign span_seq_marker = layer_entry_off;
        assign span_valid[0] = layer_entry_valid;
        assign layer_level = layer_entry_level;

      end else begin : g_cancel
        wire [HIGHER*LANE_PAIRS_W-1:0] cancel_x;

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          for (upper = 0; upper < HIGHER; upper = upper + 1) begin : g_upper
            assign cancel_x[(lane*HIGHER+upper)*PAIR_W+:PAIR_W] =
                span_pairs[layer+1+upper][layer][lane*PAIR_W+:PAIR_W];
          end
        end

        ms_span_cancel #(
            .HIGHER(HIGHER)
        ) u_cancel (
            .clk       (clk),
            .rst_n     (rst_n),
            .in_valid  (span_valid[START]),
            .in_x      (cancel_x),
            .in_off    (layer_entry_off),
            .in_y_real (layer_entry_y_real),
            .in_y_imag (layer_entry_y_imag),
            .out_e_real(layer_e_real),
            .out_e_imag(layer_e_imag)
        );

        ms_span_delay #(
            .WIDTH(LEVEL_W),
            .DEPTH(DEPTH)
        ) u_level_fields (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_valid(span_valid[START]),
            .in_data (layer_entry_level),
            .out_data(layer_level)
        );
      end

      // ----------------------------------------------------------------------
      // Ranks
      // ----------------------------------------------------------------------
      wire [QUOT_BUS_W-1:0] layer_quot_in;
      wire [QUOT_BUS_W-1:0] layer_quot_mid;
      wire [RANK_BUS_W-1:0] layer_rank_real;
      wire [ROOT_BUS_W-1:0] layer_rank_real_early;
      wire [RANK_BUS_W-1:0] layer_rank_real_next;
      wire [RANK_BUS_W-1:0] layer_rank_imag;
      wire [RANK_BUS_W-1:0] layer_rank_imag_root;
      wire [   DIGIT_W-1:0] layer_radix;
      wire [QUOT_BUS_W-1:0] layer_quot_source;

      if (layer == TOP_LAYER) begin : g_first_quot
        assign layer_quot_source = span_first_quot;
      end else begin : g_chain_quot
        assign layer_quot_source = span_quot_out[layer+1];
      end

      ms_span_delay #(
          .WIDTH(QUOT_BUS_W),
          .DEPTH(DIGIT_STAGE - QUOT_SOURCE)
      ) u_quot (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(span_valid[QUOT_SOURCE]),
          .in_data (layer_quot_source),
          .out_data(layer_quot_in)
      );

      ms_span_delay #(
          .WIDTH(DIGIT_W),
          .DEPTH(DIGIT_STAGE - START)
      ) u_radix (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(span_valid[START]),
          .in_data ({layer_entry_root, layer_entry_radix_real, layer_entry_radix_imag}),
          .out_data(layer_radix)
      );

      // The imaginary level's radix is used one stage after the real one.
      // On a root layer the real radix is P + 1, so its upper bits give P/2.
      reg                  layer_root_q;
      reg [    RANK_W-1:0] layer_half_q;
      reg [   RADIX_W-1:0] layer_radix_imag_q;
      reg [RANK_BUS_W-1:0] layer_rank_real_q;

      always @(posedge clk) begin
        if (span_valid[DIGIT_STAGE]) begin
          layer_root_q       <= layer_radix[2*RADIX_W];
          layer_half_q       <= layer_radix[2*RADIX_W-1:RADIX_W+1];
          layer_radix_imag_q <= layer_radix[RADIX_W-1:0];
        end
        if (span_valid[DIGIT_STAGE+1]) begin
          layer_rank_real_q <= layer_rank_real_next;
        end
      end

      assign layer_rank_real = layer_rank_real_q;

      ms_span_digit #(
          .REM_W(MS_ROOT_W)
      ) u_digit_real (
          .clk          (clk),
          .in_valid     (span_valid[DIGIT_STAGE]),
          .in_quot      (layer_quot_in),
          .in_radix     (layer_radix[2*RADIX_W-1:RADIX_W]),
          .in_force     (1'b0),
          .in_force_rank({ROOT_BUS_W{1'b0}}),
          .out_rank     (layer_rank_real_early),
          .out_quot     (layer_quot_mid)
      );

      // Root cross. Index r of 1 to P/2 is a rank on the real level, and
      // index r above P/2 the rank r - P/2 on the imaginary level. A spanned
      // level's remainder is below 16 and passes unchanged.
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_cross
        wire [MS_ROOT_W-1:0] lane_index;
        wire [   RANK_W-1:0] lane_offset;
        wire                 lane_imag_side;

        assign lane_index = layer_rank_real_early[lane*MS_ROOT_W+:MS_ROOT_W];
        assign lane_offset = lane_index[RANK_W-1:0] - layer_half_q;
        assign lane_imag_side = lane_index > {1'b0, layer_half_q};

        assign layer_rank_real_next[lane*RANK_W+:RANK_W] =
            (layer_root_q && lane_imag_side) ? {RANK_W{1'b0}} : lane_index[RANK_W-1:0];
        assign layer_rank_imag_root[lane*RANK_W+:RANK_W] =
            lane_imag_side ? lane_offset : {RANK_W{1'b0}};
      end

      ms_span_digit #(
          .REM_W(RANK_W)
      ) u_digit_imag (
          .clk          (clk),
          .in_valid     (span_valid[DIGIT_STAGE+1]),
          .in_quot      (layer_quot_mid),
          .in_radix     (layer_radix_imag_q),
          .in_force     (layer_root_q),
          .in_force_rank(layer_rank_imag_root),
          .out_rank     (layer_rank_imag),
          .out_quot     (span_quot_out[layer])
      );

      // ----------------------------------------------------------------------
      // Levels 2 layer + 1 and 2 layer
      // ----------------------------------------------------------------------
      wire [DIST_BUS_W-1:0] layer_dist_in;
      wire [DIST_BUS_W-1:0] layer_dist_mid;
      wire [LANES*MS_SYM_X_W-1:0] layer_x_real;
      wire [LANES*MS_SYM_X_W-1:0] layer_x_imag;

      if (layer == TOP_LAYER) begin : g_first_dist
        assign layer_dist_in = {DIST_BUS_W{1'b0}};
      end else begin : g_chain_dist
        ms_span_delay #(
            .WIDTH(DIST_BUS_W),
            .DEPTH(DEPTH + MS_LEVEL_DIST_LAT - MS_LEVEL_X_LAT)
        ) u_dist (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_valid(span_valid[START+MS_LEVEL_X_LAT]),
            .in_data (span_dist_out[layer+1]),
            .out_data(layer_dist_in)
        );
      end

      ms_span_level #(
          .ACC_DELAY(0)
      ) u_level_real (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (span_valid[LEVEL_START]),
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
          .ACC_DELAY(1)
      ) u_level_imag (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (span_valid[LEVEL_START]),
          .in_active(layer_level[LEVEL_W-1]),
          .in_mod   (layer_level[LEVEL_W-2-:MS_D_MOD_W]),
          .in_diag  (layer_level[MS_RECIP_W+MS_LZ_W+:MS_R_W]),
          .in_recip (layer_level[MS_LZ_W+:MS_RECIP_W]),
          .in_lz    (layer_level[MS_LZ_W-1:0]),
          .in_e     (layer_e_imag),
          .in_rank  (layer_rank_imag),
          .in_dist  (layer_dist_mid),
          .out_x    (layer_x_imag),
          .out_dist (span_dist_out[layer])
      );

      // ----------------------------------------------------------------------
      // Symbol pairs for the layers below and the output
      // ----------------------------------------------------------------------
      localparam LINE = OUT_STAGE - X_STAGE;

      wire [LANE_PAIRS_W-1:0] layer_pairs;
      wire [LINE*LANE_PAIRS_W-1:0] layer_line;
      // slang lint_off unused-but-set-net
      wire unused_layer_line;
      // slang lint_on unused-but-set-net

      // Only the registers at a layer start and the last one are tapped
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
          .in_valid(span_valid[X_STAGE]),
          .in_data (layer_pairs),
          .out_taps(layer_line)
      );

      // Layer layer - 1 starts at X_STAGE and takes the pairs directly
      if (layer > 0) begin : g_next
        assign span_pairs[layer][layer-1] = layer_pairs;
      end

      for (hop = 0; hop + 2 <= layer; hop = hop + 1) begin : g_tap
        assign span_pairs[layer][hop] = layer_line[(layer_start(
            hop
        )-X_STAGE-1)*LANE_PAIRS_W+:LANE_PAIRS_W];
      end

      assign span_pairs[layer][OUT_TAP] = layer_line[(LINE-1)*LANE_PAIRS_W+:LANE_PAIRS_W];

    end
  endgenerate

  // --------------------------------------------------------------------------
  // Leaf outputs
  // --------------------------------------------------------------------------
  localparam OK_STAGE = layer_start(0) + cancel_depth(0) + MS_LEVEL_RANK_LAT;

  wire [LANES-1:0] span_ok_early;
  wire [LANES-1:0] span_ok;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ok
      assign span_ok_early[lane] = ~|span_quot_out[0][lane*SLOT_W+:SLOT_W] & ~span_marker[OK_STAGE];

      for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_leaf_x
        assign span_leaf_x[(lane*LAYERS+layer)*PAIR_W+:PAIR_W] =
            span_pairs[layer][OUT_TAP][lane*PAIR_W+:PAIR_W];
      end
    end
  endgenerate

  ms_span_delay #(
      .WIDTH(LANES),
      .DEPTH(OUT_STAGE - OK_STAGE)
  ) u_ok (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(span_valid[OK_STAGE]),
      .in_data (span_ok_early),
      .out_data(span_ok)
  );

  assign span_leaf_valid = span_valid[OUT_STAGE];
  assign span_leaf_group = span_group[OUT_STAGE];
  assign span_leaf_dist  = span_dist_out[0];
  assign span_leaf_ok    = span_ok;

  // --------------------------------------------------------------------------
  // Side-band record
  // --------------------------------------------------------------------------
  reg  [   SIDE_AW-1:0] span_side_wr_q;
  reg  [   SIDE_AW-1:0] span_side_rd_q;
  reg  [    SIDE_W-1:0] span_side_q;
  wire [    SIDE_W-1:0] span_side_rdata;
  wire [    SIDE_W-1:0] span_side_wdata;
  wire [MS_VSIDE_W-1:0] span_side_fields;
  wire                  span_side_read;
  wire                  span_side_load;

  // R record fields for ms_llr
  assign span_side_fields[MS_VSIDE_SIG2_LSB+:MS_SIG2_W] = rot_vec_r[MS_RR_SIG2_LSB+:MS_SIG2_W];
  assign span_side_fields[MS_VSIDE_IMANT_LSB+:MS_NW_IMANT_W] =
      rot_vec_r[MS_RR_NOISE_LSB+MS_NW_IMANT_LSB+:MS_NW_IMANT_W];
  assign span_side_fields[MS_VSIDE_IEXP_LSB+:MS_NW_IEXP_W] =
      rot_vec_r[MS_RR_NOISE_LSB+MS_NW_IEXP_LSB+:MS_NW_IEXP_W];
  assign span_side_fields[MS_VSIDE_EXP_LSB+:MS_EXP_W] = rot_vec_r[MS_RR_EXP_LSB+:MS_EXP_W];
  generate
    for (layer = 0; layer < MS_MAX_LAYERS; layer = layer + 1) begin : g_perm
      if (layer < LAYERS) begin : g_used
        assign span_side_fields[MS_VSIDE_PERM_LSB+layer*MS_RR8_PERM_W+:MS_RR8_PERM_W] = {
          1'b0, rot_vec_r[MS_RR_PERM_LSB+layer*2+:2]
        };
      end else begin : g_unused
        assign span_side_fields[MS_VSIDE_PERM_LSB+layer*MS_RR8_PERM_W+:MS_RR8_PERM_W] = 3'd0;
      end
    end
  endgenerate

  assign span_side_wdata = {
    rot_vec_marker, rot_vec_info, rot_vec_index, rot_vec_pass, rot_vec_pass_last, span_side_fields
  };

  assign span_side_read = span_valid[SIDE_READ_STAGE] & ~|span_group[SIDE_READ_STAGE];
  assign span_side_load = span_valid[SIDE_READ_STAGE+1] & ~|span_group[SIDE_READ_STAGE+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_side_wr_q <= {SIDE_AW{1'b0}};
      span_side_rd_q <= {SIDE_AW{1'b0}};
    end else begin
      if (rot_vec_valid) begin
        span_side_wr_q <= span_side_wr_q + 1'b1;
      end
      if (span_side_read) begin
        span_side_rd_q <= span_side_rd_q + 1'b1;
      end
    end
  end

  ms_ram_1r1w #(
      .DEPTH(MS_SPAN_SIDE_DEPTH),
      .WIDTH(SIDE_W)
  ) u_side (
      .clk  (clk),
      .re   (span_side_read),
      .raddr(span_side_rd_q),
      .rdata(span_side_rdata),
      .we   (rot_vec_valid),
      .waddr(span_side_wr_q),
      .wdata(span_side_wdata)
  );

  always @(posedge clk) begin
    if (span_side_load) begin
      span_side_q <= span_side_rdata;
    end
  end

  assign {span_vec_marker,
          span_vec_info,
          span_vec_index,
          span_vec_pass,
          span_vec_pass_last,
          span_vec_side} = span_side_q;

  assign span_vec_joined = 1'b0;

endmodule
