// ============================================================================
// ms_span.v : sixteen-level spanning search, split or joined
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
  // Widths
  // --------------------------------------------------------------------------
  // The upper half takes the upper 8 lanes. A split vector runs in both
  // halves side by side. A joined vector runs through the upper half and
  // then the lower one, which it enters MS_SPAN_CROSS_LAT stages after the
  // upper half's early output, once the top layer of the lower half has
  // cancelled the upper half's symbols.
  localparam LANES = MS_LANES / 2;
  localparam LAYERS = MS_HALF_LAYERS;
  localparam TOP_LAYER = LAYERS - 1;
  localparam GROUP_W = MS_SPAN_GROUP_W;
  localparam SLOT_W = MS_SPAN_SLOT_W;
  localparam LANE_W = SLOT_W - GROUP_W;
  localparam RADIX_W = MS_SPAN_RADIX_W;
  localparam PAIR_W = 2 * MS_SYM_X_W;
  localparam X_BUS_W = LANES * LAYERS * PAIR_W;
  localparam E_BUS_W = LANES * MS_E_W;
  localparam DIST_BUS_W = LANES * MS_DIST_W;
  localparam QUOT_BUS_W = LANES * SLOT_W;
  localparam DIGIT_W = 1 + 2 * RADIX_W;
  localparam LEVEL_W = 1 + MS_D_MOD_W + MS_R_W + MS_RECIP_W + MS_LZ_W;
  localparam OFFS = LAYERS * (LAYERS - 1) / 2;
  localparam OFF_BUS_W = OFFS * MS_RR_OFF_W;
  localparam CROSS_W = LAYERS * MS_RR_OFF_W;
  localparam HALF_Y_W = MS_HALF_LEVELS * MS_YP_W;
  localparam SIDE_W = 2 + MS_TINFO_W + MS_VEC_IDX_W + MS_PASS_W + 1 + MS_VSIDE_W;
  localparam SIDE_AW = $clog2(MS_SPAN_SIDE_DEPTH);
  localparam BRIDGE_DEPTH = 8;
  localparam BRIDGE_W = CROSS_W + 2 * MS_YP_W;
  localparam [GROUP_W-1:0] SPLIT_LAST = (1 << (GROUP_W - 1)) - 1;
  localparam [GROUP_W-1:0] JOINED_LAST = (1 << GROUP_W) - 1;
  localparam [MS_D_N_W-1:0] HALF_COUNT = MS_HALF_LAYERS;
  localparam [RADIX_W-1:0] ROOT_QPSK = 3;
  localparam [RADIX_W-1:0] ROOT_QAM16 = 5;
  localparam [RADIX_W-1:0] ROOT_QAM64 = 9;
  localparam [RADIX_W-1:0] ROOT_QAM256 = 17;
  localparam [RADIX_W-1:0] RADIX_ONE = 1;

  // --------------------------------------------------------------------------
  // Job parameters of the launch
  // --------------------------------------------------------------------------
  wire [ MS_DESC_W-1:0] span_desc;
  wire [  MS_D_N_W-1:0] span_layers;
  wire [MS_D_MOD_W-1:0] span_mod;
  wire                  span_permute;
  wire                  span_joined;
  reg  [   RADIX_W-1:0] span_root_radix;
  // slang lint_off unused-but-set-net
  wire                  unused_span_desc;
  // slang lint_on unused-but-set-net

  assign span_desc = regs_slot_desc[MS_DESC_W*rot_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W]+:MS_DESC_W];
  assign span_layers = span_desc[MS_D_N_LSB+:MS_D_N_W];
  assign span_mod = span_desc[MS_D_MOD_LSB+:MS_D_MOD_W];

  // The slot bus carries every descriptor field, and only N, MOD and SPAN
  // are needed here. Bits of the record beyond its format are zero.
  assign unused_span_desc = ^{span_desc, rot_vec_r[MS_RREC8_W-1:MS_RR8_USED_W]};

  // The root cross follows the PERMUTE bit of the launch's own record, so
  // launches of jobs in either mode can follow each other. A marker of a
  // PERMUTE tile searches nothing.
  assign span_permute = rot_vec_info[MS_TINFO_PERMUTE] & ~rot_vec_marker;

  // A marker takes the four groups of a split vector
  assign span_joined = (span_layers > HALF_COUNT) & ~rot_vec_marker;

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
  // Vector fields of the halves
  // --------------------------------------------------------------------------
  wire [   LAYERS*LEVEL_W-1:0] upper_push_level;
  wire [   LAYERS*DIGIT_W-1:0] upper_push_digit;
  wire [         HALF_Y_W-1:0] upper_push_y;
  wire [        OFF_BUS_W-1:0] upper_push_off;
  wire [   LAYERS*LEVEL_W-1:0] lower_push_level;
  wire [   LAYERS*DIGIT_W-1:0] lower_push_digit;
  wire [        OFF_BUS_W-1:0] lower_push_off;
  wire [TOP_LAYER*CROSS_W-1:0] lower_push_cross;
  wire [         BRIDGE_W-1:0] bridge_push_data;

  assign upper_push_y = span_joined ? rot_vec_y[HALF_Y_W+:HALF_Y_W] : rot_vec_y[HALF_Y_W-1:0];

  genvar layer;
  genvar index;
  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_fields
      localparam [MS_D_N_W-1:0] LAYER_INDEX = layer;
      localparam [MS_D_N_W-1:0] LAYER_COUNT = layer + 1;
      localparam [MS_D_N_W-1:0] UPPER_INDEX = layer + MS_HALF_LAYERS;
      // First off-diagonal entry of the row in 4-layer and 8-layer order,
      // for this layer and its layer in the upper half
      localparam ROW = (layer * (2 * LAYERS - 1 - layer)) / 2;
      localparam ROW8 = (layer * (2 * MS_MAX_LAYERS - 1 - layer)) / 2;
      localparam UPPER_ROW8 = ((layer + LAYERS) * (2 * MS_MAX_LAYERS - 1 - layer - LAYERS)) / 2;

      wire               upper_active;
      wire               lower_active;
      wire               lower_root;
      wire [RADIX_W-1:0] upper_radix_real;
      wire [RADIX_W-1:0] upper_radix_imag;
      wire [RADIX_W-1:0] lower_radix_real;
      wire [RADIX_W-1:0] lower_radix_imag;
      wire [LEVEL_W-1:0] split_level;
      wire [LEVEL_W-1:0] upper_level;
      wire [LEVEL_W-1:0] lower_level;

      // A marker computes nothing, so every layer of it passes through. In
      // split mode both halves search layer layer of the vector.
      assign lower_active = (LAYER_INDEX < span_layers) && !rot_vec_marker;
      assign upper_active = span_joined ? (UPPER_INDEX < span_layers) : lower_active;

      // The root layer of a PERMUTE launch takes the root index r = q mod
      // (P + 1) as the real digit and passes the quotient through the
      // imaginary one. Its SPAN bytes are not read.
      assign lower_root = span_permute && !span_joined && (span_layers == LAYER_COUNT);
      assign lower_radix_real = lower_root ? span_root_radix
          : lower_active ? span_desc[MS_D_SPAN_LSB+(2*layer+1)*MS_D_SPAN_W+:RADIX_W] : RADIX_ONE;
      assign lower_radix_imag = (lower_active && !lower_root) ?
          span_desc[MS_D_SPAN_LSB+(2*layer)*MS_D_SPAN_W+:RADIX_W] : RADIX_ONE;
      assign upper_radix_real = !span_joined ? lower_radix_real
          : upper_active ? span_desc[MS_D_SPAN_HI_LSB+(2*layer+1)*MS_D_SPAN_W+:RADIX_W]
          : RADIX_ONE;
      assign upper_radix_imag = !span_joined ? lower_radix_imag
          : upper_active ? span_desc[MS_D_SPAN_HI_LSB+(2*layer)*MS_D_SPAN_W+:RADIX_W]
          : RADIX_ONE;

      assign split_level = {
        lower_active,
        span_mod,
        rot_vec_r[MS_RR_DIAG_LSB+layer*MS_R_W+:MS_R_W],
        rot_vec_r[MS_RR_RECIP_LSB+layer*MS_RECIP_W+:MS_RECIP_W],
        rot_vec_r[MS_RR_LZ_LSB+layer*MS_LZ_W+:MS_LZ_W]
      };
      assign upper_level = span_joined ? {
        upper_active,
        span_mod,
        rot_vec_r[MS_RR8_DIAG_LSB+(layer+LAYERS)*MS_R_W+:MS_R_W],
        rot_vec_r[MS_RR8_RECIP_LSB+(layer+LAYERS)*MS_RECIP_W+:MS_RECIP_W],
        rot_vec_r[MS_RR8_LZ_LSB+(layer+LAYERS)*MS_LZ_W+:MS_LZ_W]
      } : split_level;
      assign lower_level = span_joined ? {
        lower_active,
        span_mod,
        rot_vec_r[MS_RR8_DIAG_LSB+layer*MS_R_W+:MS_R_W],
        rot_vec_r[MS_RR8_RECIP_LSB+layer*MS_RECIP_W+:MS_RECIP_W],
        rot_vec_r[MS_RR8_LZ_LSB+layer*MS_LZ_W+:MS_LZ_W]
      } : split_level;

      assign upper_push_level[layer*LEVEL_W+:LEVEL_W] = upper_level;
      assign lower_push_level[layer*LEVEL_W+:LEVEL_W] = lower_level;
      assign upper_push_digit[layer*DIGIT_W+:DIGIT_W] = {
        lower_root, upper_radix_real, upper_radix_imag
      };
      assign lower_push_digit[layer*DIGIT_W+:DIGIT_W] = {
        lower_root, lower_radix_real, lower_radix_imag
      };

      // Off-diagonal entries of the row within the half, then for the lower
      // half the entries that reach into the upper half
      for (index = 0; index < TOP_LAYER - layer; index = index + 1) begin : g_off
        localparam SLOT = ROW + index;
        localparam UPPER_SLOT = UPPER_ROW8 + index;
        localparam LOWER_SLOT = ROW8 + index;

        assign upper_push_off[SLOT*MS_RR_OFF_W+:MS_RR_OFF_W] = span_joined ?
            rot_vec_r[MS_RR8_OFF_LSB+UPPER_SLOT*MS_RR_OFF_W+:MS_RR_OFF_W]
            : rot_vec_r[MS_RR_OFF_LSB+SLOT*MS_RR_OFF_W+:MS_RR_OFF_W];
        assign lower_push_off[SLOT*MS_RR_OFF_W+:MS_RR_OFF_W] = span_joined ?
            rot_vec_r[MS_RR8_OFF_LSB+LOWER_SLOT*MS_RR_OFF_W+:MS_RR_OFF_W]
            : rot_vec_r[MS_RR_OFF_LSB+SLOT*MS_RR_OFF_W+:MS_RR_OFF_W];
      end

      if (layer < TOP_LAYER) begin : g_cross
        localparam CROSS_SLOT = ROW8 + TOP_LAYER - layer;

        assign lower_push_cross[layer*CROSS_W+:CROSS_W] =
            rot_vec_r[MS_RR8_OFF_LSB+CROSS_SLOT*MS_RR_OFF_W+:CROSS_W];
      end else begin : g_bridge
        assign bridge_push_data = {
          rot_vec_r[MS_RR8_OFF_LSB+ROW8*MS_RR_OFF_W+:CROSS_W],
          rot_vec_y[(2*layer+1)*MS_YP_W+:MS_YP_W],
          rot_vec_y[(2*layer)*MS_YP_W+:MS_YP_W]
        };
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Group sequencer
  // --------------------------------------------------------------------------
  reg  [GROUP_W-1:0] seq_group_q;
  wire               seq_valid;
  wire               seq_marker;
  wire               seq_joined;
  wire               seq_last;

  assign seq_last = seq_valid & (seq_group_q == (seq_joined ? JOINED_LAST : SPLIT_LAST));

  ms_span_ring #(
      .DEPTH(2),
      .WIDTH(2)
  ) u_launches (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rot_vec_valid),
      .push_data ({rot_vec_marker, span_joined}),
      .pop       (seq_last),
      .head_valid(seq_valid),
      .head_data ({seq_marker, seq_joined})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_group_q <= {GROUP_W{1'b0}};
    end else if (seq_last) begin
      seq_group_q <= {GROUP_W{1'b0}};
    end else if (seq_valid) begin
      seq_group_q <= seq_group_q + 1'b1;
    end
  end

  // Slot of each lane: 16 g + 8 + j (split, upper), 16 g + j (split, lower)
  // and 8 g + j (joined)
  wire [QUOT_BUS_W-1:0] upper_quot;
  wire [QUOT_BUS_W-1:0] lower_split_quot;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_slot
      localparam [LANE_W-1:0] LANE_INDEX = lane;

      assign upper_quot[lane*SLOT_W+:SLOT_W] = seq_joined ? {seq_group_q, LANE_INDEX}
          : {seq_group_q[GROUP_W-2:0], 1'b1, LANE_INDEX};
      assign lower_split_quot[lane*SLOT_W+:SLOT_W] = {seq_group_q[GROUP_W-2:0], 1'b0, LANE_INDEX};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Upper half
  // --------------------------------------------------------------------------
  wire                  upper_early_valid;
  wire [   GROUP_W-1:0] upper_early_group;
  wire                  upper_early_joined;
  wire [   X_BUS_W-1:0] upper_early_x;
  wire [QUOT_BUS_W-1:0] upper_early_quot;
  wire                  upper_out_valid;
  wire [   GROUP_W-1:0] upper_out_group;
  wire                  upper_out_marker;
  wire                  upper_out_joined;
  wire                  upper_out_side_read;
  wire                  upper_out_side_load;
  wire [   X_BUS_W-1:0] upper_out_x;
  wire [   X_BUS_W-1:0] upper_out_upper_x;
  wire [DIST_BUS_W-1:0] upper_out_dist;
  wire [     LANES-1:0] upper_out_ok;
  // slang lint_off unused-but-set-net
  wire                  unused_upper;
  // slang lint_on unused-but-set-net

  // The lower half's control pipeline stands for both halves
  assign unused_upper = ^{
    upper_out_valid,
    upper_out_group,
    upper_out_marker,
    upper_out_joined,
    upper_out_side_read,
    upper_out_side_load,
    upper_out_upper_x
  };

  ms_span_half #(
      .JOIN (0),
      .LANES(LANES)
  ) u_upper (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (rot_vec_valid),
      .push_level   (upper_push_level),
      .push_digit   (upper_push_digit),
      .push_y       (upper_push_y),
      .push_off     (upper_push_off),
      .push_cross   ({(TOP_LAYER * CROSS_W) {1'b0}}),
      .in_valid     (seq_valid),
      .in_group     (seq_group_q),
      .in_marker    (seq_marker),
      .in_joined    (seq_joined),
      .in_quot      (upper_quot),
      .in_upper_x   ({X_BUS_W{1'b0}}),
      .in_top_real  ({E_BUS_W{1'b0}}),
      .in_top_imag  ({E_BUS_W{1'b0}}),
      .in_dist      ({DIST_BUS_W{1'b0}}),
      .early_valid  (upper_early_valid),
      .early_group  (upper_early_group),
      .early_joined (upper_early_joined),
      .early_x      (upper_early_x),
      .early_quot   (upper_early_quot),
      .out_valid    (upper_out_valid),
      .out_group    (upper_out_group),
      .out_marker   (upper_out_marker),
      .out_joined   (upper_out_joined),
      .out_side_read(upper_out_side_read),
      .out_side_load(upper_out_side_load),
      .out_x        (upper_out_x),
      .out_upper_x  (upper_out_upper_x),
      .out_dist     (upper_out_dist),
      .out_ok       (upper_out_ok)
  );

  // --------------------------------------------------------------------------
  // Bridge: top layer of the lower half against the upper half
  // --------------------------------------------------------------------------
  reg  [MS_SPAN_CROSS_LAT:1] bridge_valid_q;
  wire                       bridge_in_valid;
  wire                       bridge_last;
  wire                       bridge_head_valid;
  wire [       BRIDGE_W-1:0] bridge_entry;
  wire [        CROSS_W-1:0] bridge_off;
  wire [        MS_YP_W-1:0] bridge_y_real;
  wire [        MS_YP_W-1:0] bridge_y_imag;
  wire [        E_BUS_W-1:0] bridge_base_real;
  wire [        E_BUS_W-1:0] bridge_base_imag;
  wire [        E_BUS_W-1:0] bridge_top_real;
  wire [        E_BUS_W-1:0] bridge_top_imag;
  wire [        GROUP_W-1:0] bridge_group;
  wire [     QUOT_BUS_W-1:0] bridge_quot;
  wire [        X_BUS_W-1:0] bridge_x;
  wire                       bridge_valid;
  // slang lint_off unused-but-set-net
  wire                       unused_bridge;
  // slang lint_on unused-but-set-net

  assign unused_bridge   = bridge_head_valid;
  assign bridge_in_valid = upper_early_valid & upper_early_joined;
  assign bridge_last     = bridge_in_valid & (upper_early_group == JOINED_LAST);

  ms_span_ring #(
      .DEPTH(BRIDGE_DEPTH),
      .WIDTH(BRIDGE_W)
  ) u_bridge_fields (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rot_vec_valid & span_joined),
      .push_data (bridge_push_data),
      .pop       (bridge_last),
      .head_valid(bridge_head_valid),
      .head_data (bridge_entry)
  );

  assign {bridge_off, bridge_y_real, bridge_y_imag} = bridge_entry;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bridge_base
      assign bridge_base_real[lane*MS_E_W+:MS_E_W] = {
        {(MS_E_W - MS_YP_W) {bridge_y_real[MS_YP_W-1]}}, bridge_y_real
      };
      assign bridge_base_imag[lane*MS_E_W+:MS_E_W] = {
        {(MS_E_W - MS_YP_W) {bridge_y_imag[MS_YP_W-1]}}, bridge_y_imag
      };
    end
  endgenerate

  ms_span_cancel #(
      .HIGHER(LAYERS),
      .LANES (LANES)
  ) u_bridge (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (bridge_in_valid),
      .in_x        (upper_early_x),
      .in_off      (bridge_off),
      .in_base_real(bridge_base_real),
      .in_base_imag(bridge_base_imag),
      .out_e_real  (bridge_top_real),
      .out_e_imag  (bridge_top_imag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bridge_valid_q <= {MS_SPAN_CROSS_LAT{1'b0}};
    end else begin
      bridge_valid_q <= {bridge_valid_q[MS_SPAN_CROSS_LAT-1:1], bridge_in_valid};
    end
  end

  assign bridge_valid = bridge_valid_q[MS_SPAN_CROSS_LAT];

  ms_span_delay #(
      .WIDTH(GROUP_W + QUOT_BUS_W + X_BUS_W),
      .DEPTH(MS_SPAN_CROSS_LAT)
  ) u_bridge_group (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(bridge_in_valid),
      .in_data ({upper_early_group, upper_early_quot, upper_early_x}),
      .out_data({bridge_group, bridge_quot, bridge_x})
  );

  // --------------------------------------------------------------------------
  // Lower half
  // --------------------------------------------------------------------------
  // A split group enters with the upper half, a joined one from the bridge.
  // They never meet because a split launch keeps MS_SPAN_SPLIT_GAP from the
  // last joined one.
  wire                  lower_in_valid;
  wire                  lower_early_valid;
  wire [   GROUP_W-1:0] lower_early_group;
  wire                  lower_early_joined;
  wire [   X_BUS_W-1:0] lower_early_x;
  wire [QUOT_BUS_W-1:0] lower_early_quot;
  wire                  lower_out_valid;
  wire [   GROUP_W-1:0] lower_out_group;
  wire                  lower_out_marker;
  wire                  lower_out_joined;
  wire                  span_side_read;
  wire                  span_side_load;
  wire [   X_BUS_W-1:0] lower_out_x;
  wire [   X_BUS_W-1:0] lower_out_upper_x;
  wire [DIST_BUS_W-1:0] lower_out_dist;
  wire [     LANES-1:0] lower_out_ok;
  // slang lint_off unused-but-set-net
  wire                  unused_lower;
  // slang lint_on unused-but-set-net

  assign unused_lower = ^{
    lower_early_valid, lower_early_group, lower_early_joined, lower_early_x, lower_early_quot
  };

  assign lower_in_valid = (seq_valid & ~seq_joined) | bridge_valid;

  ms_span_half #(
      .JOIN (1),
      .LANES(LANES)
  ) u_lower (
      .clk          (clk),
      .rst_n        (rst_n),
      .push         (rot_vec_valid),
      .push_level   (lower_push_level),
      .push_digit   (lower_push_digit),
      .push_y       (rot_vec_y[HALF_Y_W-1:0]),
      .push_off     (lower_push_off),
      .push_cross   (lower_push_cross),
      .in_valid     (lower_in_valid),
      .in_group     (bridge_valid ? bridge_group : seq_group_q),
      .in_marker    (~bridge_valid & seq_marker),
      .in_joined    (bridge_valid),
      .in_quot      (bridge_valid ? bridge_quot : lower_split_quot),
      .in_upper_x   (bridge_x),
      .in_top_real  (bridge_top_real),
      .in_top_imag  (bridge_top_imag),
      .in_dist      (upper_out_dist),
      .early_valid  (lower_early_valid),
      .early_group  (lower_early_group),
      .early_joined (lower_early_joined),
      .early_x      (lower_early_x),
      .early_quot   (lower_early_quot),
      .out_valid    (lower_out_valid),
      .out_group    (lower_out_group),
      .out_marker   (lower_out_marker),
      .out_joined   (lower_out_joined),
      .out_side_read(span_side_read),
      .out_side_load(span_side_load),
      .out_x        (lower_out_x),
      .out_upper_x  (lower_out_upper_x),
      .out_dist     (lower_out_dist),
      .out_ok       (lower_out_ok)
  );

  // --------------------------------------------------------------------------
  // Leaf outputs
  // --------------------------------------------------------------------------
  // A joined leaf leaves on lane j with levels 0 to 7 and on lane 8 + j with
  // levels 8 to 15, both with its distance and ok bit. The lanes are chosen
  // ahead of an output register, so that every output leaves a register as
  // in release 1.1.
  reg                                           span_leaf_valid_q;
  reg  [                           GROUP_W-1:0] span_leaf_group_q;
  reg  [MS_LANES*MS_HALF_LEVELS*MS_SYM_X_W-1:0] span_leaf_x_q;
  reg  [                MS_LANES*MS_DIST_W-1:0] span_leaf_dist_q;
  reg  [                          MS_LANES-1:0] span_leaf_ok_q;
  // slang lint_off unused-but-set-net
  wire                                          unused_out_marker;
  // slang lint_on unused-but-set-net

  assign unused_out_marker = lower_out_marker;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_leaf_valid_q <= 1'b0;
    end else begin
      span_leaf_valid_q <= lower_out_valid;
    end
  end

  always @(posedge clk) begin
    if (lower_out_valid) begin
      span_leaf_group_q <= lower_out_group;
      span_leaf_x_q <= {lower_out_joined ? lower_out_upper_x : upper_out_x, lower_out_x};
      span_leaf_dist_q <= {lower_out_joined ? lower_out_dist : upper_out_dist, lower_out_dist};
      span_leaf_ok_q <= {lower_out_joined ? lower_out_ok : upper_out_ok, lower_out_ok};
    end
  end

  assign span_leaf_valid = span_leaf_valid_q;
  assign span_leaf_group = span_leaf_group_q;
  assign span_leaf_x     = span_leaf_x_q;
  assign span_leaf_dist  = span_leaf_dist_q;
  assign span_leaf_ok    = span_leaf_ok_q;

  // --------------------------------------------------------------------------
  // Side-band record
  // --------------------------------------------------------------------------
  reg  [   SIDE_AW-1:0] span_side_wr_q;
  reg  [   SIDE_AW-1:0] span_side_rd_q;
  reg  [    SIDE_W-1:0] span_side_q;
  wire [    SIDE_W-1:0] span_side_rdata;
  wire [    SIDE_W-1:0] span_side_wdata;
  wire [MS_VSIDE_W-1:0] span_side_fields;

  // R record fields for ms_llr
  assign span_side_fields[MS_VSIDE_SIG2_LSB+:MS_SIG2_W] = span_joined ?
      rot_vec_r[MS_RR8_SIG2_LSB+:MS_SIG2_W] : rot_vec_r[MS_RR_SIG2_LSB+:MS_SIG2_W];
  assign span_side_fields[MS_VSIDE_IMANT_LSB+:MS_NW_IMANT_W] = span_joined ?
      rot_vec_r[MS_RR8_NOISE_LSB+MS_NW_IMANT_LSB+:MS_NW_IMANT_W]
      : rot_vec_r[MS_RR_NOISE_LSB+MS_NW_IMANT_LSB+:MS_NW_IMANT_W];
  assign span_side_fields[MS_VSIDE_IEXP_LSB+:MS_NW_IEXP_W] = span_joined ?
      rot_vec_r[MS_RR8_NOISE_LSB+MS_NW_IEXP_LSB+:MS_NW_IEXP_W]
      : rot_vec_r[MS_RR_NOISE_LSB+MS_NW_IEXP_LSB+:MS_NW_IEXP_W];
  assign span_side_fields[MS_VSIDE_EXP_LSB+:MS_EXP_W] = span_joined ?
      rot_vec_r[MS_RR8_EXP_LSB+:MS_EXP_W] : rot_vec_r[MS_RR_EXP_LSB+:MS_EXP_W];

  // Codeword layer of each position, zero at and above N
  generate
    for (layer = 0; layer < MS_MAX_LAYERS; layer = layer + 1) begin : g_perm
      localparam [MS_D_N_W-1:0] LAYER_INDEX = layer;

      wire [MS_RR8_PERM_W-1:0] perm_split;

      if (layer < LAYERS) begin : g_split
        assign perm_split = {1'b0, rot_vec_r[MS_RR_PERM_LSB+2*layer+:2]};
      end else begin : g_none
        assign perm_split = {MS_RR8_PERM_W{1'b0}};
      end

      assign span_side_fields[MS_VSIDE_PERM_LSB+layer*MS_RR8_PERM_W+:MS_RR8_PERM_W] =
          (LAYER_INDEX >= span_layers) ? {MS_RR8_PERM_W{1'b0}}
          : span_joined ? rot_vec_r[MS_RR8_PERM_LSB+layer*MS_RR8_PERM_W+:MS_RR8_PERM_W]
          : perm_split;
    end
  endgenerate

  assign span_side_wdata = {
    rot_vec_marker,
    span_joined,
    rot_vec_info,
    rot_vec_index,
    rot_vec_pass,
    rot_vec_pass_last,
    span_side_fields
  };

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
          span_vec_joined,
          span_vec_info,
          span_vec_index,
          span_vec_pass,
          span_vec_pass_last,
          span_vec_side} = span_side_q;

endmodule
