// ============================================================================
// ms_llr_metric.v : Gray bits and biased metrics of the leaves
// ============================================================================

module ms_llr_metric (
    clk,
    rst_n,
    span_leaf_group,
    span_leaf_x,
    span_leaf_dist,
    span_leaf_ok,
    llr_in_vector,
    llr_in_marker,
    llr_in_start,
    llr_fill_active,
    llr_fill_group,
    llr_in_joined,
    llr_in_layers,
    llr_in_mod,
    llr_in_sig2,
    llr_in_order,
    llr_valid_s1,
    llr_group_s1,
    llr_valid_s2,
    llr_group_s2,
    llr_valid_s3,
    llr_group_s3,
    llr_valid_s4,
    llr_group_s4,
    llr_ok_s4,
    llr_bits_s4,
    llr_metric_s4
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes and formats
  // --------------------------------------------------------------------------
  localparam LEAVES = MS_LANES;
  localparam HALF = LEAVES / 2;
  localparam LEVELS = MS_HALF_LEVELS;
  localparam LAYERS = MS_HALF_LAYERS;
  localparam LAYER_W = $clog2(LAYERS);
  localparam ORDER_W = LAYERS * LAYER_W;
  localparam POS_BITS = MS_LLR_POS_BITS;
  localparam BITS = MS_LLR_LANE_BITS;
  localparam GROUP_W = MS_SPAN_GROUP_W;
  localparam GRAY_W = POS_BITS / 2;
  localparam X_W = MS_SYM_X_W;
  localparam MAG_W = X_W - 1;
  localparam LEAF_X_W = LEVELS * X_W;
  localparam DIST_W = MS_DIST_W;
  localparam SQ_W = 2 * MAG_W;
  localparam LAYER_SQ_W = SQ_W + 1;
  localparam NX_W = MS_LLR_NX_W;
  localparam NX_PAD = NX_W - LAYER_SQ_W;
  localparam SIG2_LOW_W = MS_SIG2_W / 2;
  localparam SIG2_HIGH_W = MS_SIG2_W - SIG2_LOW_W;
  localparam BP_PART_W = SIG2_HIGH_W + NX_W;
  localparam BIAS_LSB = MS_SIG2_FRAC;
  localparam BP_LOW_W = BP_PART_W - BIAS_LSB;
  localparam BIAS_W = MS_SIG2_W + NX_W - BIAS_LSB;
  localparam MW = MS_LLR_CAND_W;
  localparam METRIC_PAD = MW - DIST_W;

  localparam [GROUP_W-1:0] GROUP_FIRST = {GROUP_W{1'b0}};
  localparam [X_W-1:0] GRAY_INNER = 5'd2;
  localparam [DIST_W-1:0] DIST_MAX = {DIST_W{1'b1}};
  localparam [BP_PART_W-1:0] BP_ROUND = {
    {(BP_PART_W - BIAS_LSB) {1'b0}}, 1'b1, {(BIAS_LSB - 1) {1'b0}}
  };
  localparam [X_W-1:0] X_ONE = {{(X_W - 1) {1'b0}}, 1'b1};
  localparam [MAG_W-1:0] MAG_ONE = {{(MAG_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire [GROUP_W-1:0] span_leaf_group;
  input wire [LEAVES*LEAF_X_W-1:0] span_leaf_x;
  input wire [LEAVES*DIST_W-1:0] span_leaf_dist;
  input wire [LEAVES-1:0] span_leaf_ok;
  input wire llr_in_vector;
  input wire llr_in_marker;
  input wire llr_in_start;
  input wire llr_fill_active;
  input wire [GROUP_W-1:0] llr_fill_group;
  input wire llr_in_joined;
  input wire [2*LAYERS-1:0] llr_in_layers;
  input wire [MS_D_MOD_W-1:0] llr_in_mod;
  input wire [MS_SIG2_W-1:0] llr_in_sig2;
  input wire [ORDER_W-1:0] llr_in_order;
  output reg llr_valid_s1;
  output reg [GROUP_W-1:0] llr_group_s1;
  output reg llr_valid_s2;
  output reg [GROUP_W-1:0] llr_group_s2;
  output reg llr_valid_s3;
  output reg [GROUP_W-1:0] llr_group_s3;
  output reg llr_valid_s4;
  output reg [GROUP_W-1:0] llr_group_s4;
  output reg [LEAVES-1:0] llr_ok_s4;
  output reg [LEAVES*BITS-1:0] llr_bits_s4;
  output reg [LEAVES*MW-1:0] llr_metric_s4;

  genvar leaf;
  genvar level;
  genvar gray;
  genvar layer;

  // NR Gray bits of one PAM coordinate, bit j of the axis at index j
  function [GRAY_W-1:0] gray_bits;
    input [X_W-1:0] x;
    input [MS_D_MOD_W-1:0] mod;
    reg [X_W-1:0] mag;
    reg [X_W-1:0] half;
    reg [X_W-1:0] quarter;
    reg [X_W-1:0] outer;
    reg [X_W-1:0] inner;
    begin
      mag       = x[X_W-1] ? (~x + X_ONE) : x;
      half      = X_ONE << mod;
      quarter   = half >> 1;
      outer     = (mag > half) ? (mag - half) : (half - mag);
      inner     = (outer > quarter) ? (outer - quarter) : (quarter - outer);
      gray_bits = {inner > GRAY_INNER, outer > quarter, mag > half, x[X_W-1]};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: leaf group and symbol energy
  // --------------------------------------------------------------------------
  reg [          LEAVES-1:0] llr_ok_s1;
  reg [ LEAVES*LEAF_X_W-1:0] llr_x_s1;
  reg [   LEAVES*DIST_W-1:0] llr_dist_s1;
  reg [     LEAVES*NX_W-1:0] llr_nx_s1;
  reg [      MS_D_MOD_W-1:0] llr_mod_v1;
  reg [LEAVES*MS_SIG2_W-1:0] llr_sig2_v1;
  reg [         ORDER_W-1:0] llr_order_v1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_s1 <= 1'b0;
      llr_group_s1 <= GROUP_FIRST;
    end else begin
      llr_valid_s1 <= llr_in_vector || llr_in_marker || llr_fill_active;
      llr_group_s1 <= llr_fill_active ? llr_fill_group : span_leaf_group;
    end
  end

  always @(posedge clk) begin
    llr_ok_s1 <= llr_in_vector ? span_leaf_ok : {LEAVES{1'b0}};
    if (llr_in_vector) begin
      llr_x_s1    <= span_leaf_x;
      llr_dist_s1 <= span_leaf_dist;
    end
    if (llr_in_start) begin
      llr_mod_v1   <= llr_in_mod;
      llr_order_v1 <= llr_in_order;
    end
  end

  // Every leaf's bias products read a copy of sigma^2 of its own, because
  // one register driving all 16 leaves misses the clock. The keep attribute
  // stops synthesis from joining the copies again.
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_sig2
      (* keep *)
      always @(posedge clk) begin
        if (llr_in_start) begin
          llr_sig2_v1[MS_SIG2_W*leaf+:MS_SIG2_W] <= llr_in_sig2;
        end
      end
    end
  endgenerate

  // Eight 4x4 squares and their sum form one array of 128 partial-product
  // bits, smaller than a 16x16 multiply, so the energy is taken here. The
  // layer mask arrives late through the job slot multiplexer, so it is
  // applied to the layer sums rather than to the squares. A joined leaf adds
  // the sum of its upper lane, which puts one more 12-bit add in this stage.
  wire [LEAVES*NX_W-1:0] llr_lane_nx;

  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_energy
      wire [LEVELS*SQ_W-1:0] square;
      wire [LAYERS*LAYER_SQ_W-1:0] energy;
      wire [LAYERS-1:0] layers;

      if (leaf < HALF) begin : g_lower
        assign layers = llr_in_layers[LAYERS-1:0];
      end else begin : g_upper
        assign layers = llr_in_joined ? llr_in_layers[2*LAYERS-1:LAYERS]
                                      : llr_in_layers[LAYERS-1:0];
      end

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        wire [  X_W-1:0] x;
        wire [MAG_W-1:0] mag;

        assign x = span_leaf_x[LEAF_X_W*leaf+X_W*level+:X_W];
        assign mag = x[X_W-1] ? (~x[MAG_W-1:0] + MAG_ONE) : x[MAG_W-1:0];
        assign square[SQ_W*level+:SQ_W] = {{MAG_W{1'b0}}, mag} * {{MAG_W{1'b0}}, mag};
      end

      for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
        assign energy[LAYER_SQ_W*layer+:LAYER_SQ_W] = layers[layer] ?
            ({1'b0, square[SQ_W*(2*layer)+:SQ_W]} + {1'b0, square[SQ_W*(2*layer+1)+:SQ_W]})
            : {LAYER_SQ_W{1'b0}};
      end

      assign llr_lane_nx[NX_W*leaf+:NX_W] = ({{NX_PAD{1'b0}}, energy[0+:LAYER_SQ_W]}
          + {{NX_PAD{1'b0}}, energy[LAYER_SQ_W+:LAYER_SQ_W]})
          + ({{NX_PAD{1'b0}}, energy[2*LAYER_SQ_W+:LAYER_SQ_W]}
          + {{NX_PAD{1'b0}}, energy[3*LAYER_SQ_W+:LAYER_SQ_W]});
    end

    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_nx
      localparam PARTNER = (leaf < HALF) ? leaf + HALF : leaf - HALF;

      wire [NX_W-1:0] own;
      wire [NX_W-1:0] partner;

      assign own     = llr_lane_nx[NX_W*leaf+:NX_W];
      assign partner = llr_in_joined ? llr_lane_nx[NX_W*PARTNER+:NX_W] : {NX_W{1'b0}};

      always @(posedge clk) begin
        if (llr_in_vector) begin
          llr_nx_s1[NX_W*leaf+:NX_W] <= own + partner;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 2: Gray bits and bias partial products
  // --------------------------------------------------------------------------
  reg [          LEAVES-1:0] llr_ok_s2;
  reg [     LEAVES*BITS-1:0] llr_bits_s2;
  reg [   LEAVES*DIST_W-1:0] llr_dist_s2;
  reg [LEAVES*BP_PART_W-1:0] llr_bias_high_s2;
  reg [ LEAVES*BP_LOW_W-1:0] llr_bias_low_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_s2 <= 1'b0;
      llr_group_s2 <= GROUP_FIRST;
    end else begin
      llr_valid_s2 <= llr_valid_s1;
      llr_group_s2 <= llr_group_s1;
    end
  end

  always @(posedge clk) begin
    llr_ok_s2   <= llr_ok_s1;
    llr_dist_s2 <= llr_dist_s1;
  end

  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_bits
      wire [BITS-1:0] bits;

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        wire [GRAY_W-1:0] axis;

        assign axis = gray_bits(llr_x_s1[LEAF_X_W*leaf+X_W*level+:X_W], llr_mod_v1);

        // Even bits come from the real level 2k + 1, odd bits from 2k
        for (gray = 0; gray < GRAY_W; gray = gray + 1) begin : g_gray
          assign bits[POS_BITS*(level/2)+2*gray+((level%2==0)?1 : 0)] = axis[gray];
        end
      end

      always @(posedge clk) begin
        llr_bits_s2[BITS*leaf+:BITS] <= bits;
      end
    end
  endgenerate

  // sigma^2 is cut into two 10-bit halves, so each product with the 11-bit
  // energy stays within a 16x16 multiply. The rounding constant of the bias
  // is folded into the low product.
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_part
      wire [BP_PART_W-1:0] sig2_high;
      wire [BP_PART_W-1:0] sig2_low;
      wire [BP_PART_W-1:0] energy;
      wire [BP_PART_W-1:0] bias_product;

      assign sig2_high = {
        {(BP_PART_W - SIG2_HIGH_W) {1'b0}}, llr_sig2_v1[MS_SIG2_W*leaf+SIG2_LOW_W+:SIG2_HIGH_W]
      };
      assign sig2_low = {
        {(BP_PART_W - SIG2_LOW_W) {1'b0}}, llr_sig2_v1[MS_SIG2_W*leaf+:SIG2_LOW_W]
      };
      assign energy = {{(BP_PART_W - NX_W) {1'b0}}, llr_nx_s1[NX_W*leaf+:NX_W]};
      assign bias_product = (sig2_low * energy) + BP_ROUND;

      always @(posedge clk) begin
        llr_bias_high_s2[BP_PART_W*leaf+:BP_PART_W] <= sig2_high * energy;
        llr_bias_low_s2[BP_LOW_W*leaf+:BP_LOW_W]    <= bias_product[BP_PART_W-1:BIAS_LSB];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 3: MMSE bias
  // --------------------------------------------------------------------------
  reg  [        LEAVES-1:0] llr_ok_s3;
  reg  [   LEAVES*BITS-1:0] llr_bits_s3;
  reg  [ LEAVES*BIAS_W-1:0] llr_bias_s3;
  reg  [ LEAVES*DIST_W-1:0] llr_dist_s3;
  reg  [LEAVES*ORDER_W-1:0] llr_order_v2;
  wire                      llr_first_s1;

  assign llr_first_s1 = llr_valid_s1 && (llr_group_s1 == GROUP_FIRST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_s3 <= 1'b0;
      llr_group_s3 <= GROUP_FIRST;
    end else begin
      llr_valid_s3 <= llr_valid_s2;
      llr_group_s3 <= llr_group_s2;
    end
  end

  always @(posedge clk) begin
    llr_ok_s3   <= llr_ok_s2;
    llr_dist_s3 <= llr_dist_s2;
  end

  // Bit slot n takes the bits of position order[n], which puts the bits of
  // a PERMUTE pass in codeword layer order. Each leaf reads a copy of the
  // order of its own to keep the fan-out of the selects low, and the keep
  // attribute stops synthesis from joining the copies again.
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_order
      (* keep *)
      always @(posedge clk) begin
        if (llr_first_s1) begin
          llr_order_v2[ORDER_W*leaf+:ORDER_W] <= llr_order_v1;
        end
      end

      for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_slot
        wire [LAYER_W-1:0] source;

        assign source = llr_order_v2[ORDER_W*leaf+LAYER_W*layer+:LAYER_W];

        always @(posedge clk) begin
          llr_bits_s3[BITS*leaf+POS_BITS*layer+:POS_BITS] <=
              llr_bits_s2[BITS*leaf+POS_BITS*source+:POS_BITS];
        end
      end
    end
  endgenerate

  // Low product bits below SIG2_LOW_W pass beside the add
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_bias
      wire [BP_PART_W-1:0] high;
      wire [ BP_LOW_W-1:0] low;
      wire [BP_PART_W-1:0] upper;

      assign high  = llr_bias_high_s2[BP_PART_W*leaf+:BP_PART_W];
      assign low   = llr_bias_low_s2[BP_LOW_W*leaf+:BP_LOW_W];
      assign upper = high + {{SIG2_LOW_W{1'b0}}, low[BP_LOW_W-1:SIG2_LOW_W-BIAS_LSB]};

      always @(posedge clk) begin
        llr_bias_s3[BIAS_W*leaf+:BIAS_W] <= {upper, low[SIG2_LOW_W-BIAS_LSB-1:0]};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 4: metric without the bias
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_s4 <= 1'b0;
      llr_group_s4 <= GROUP_FIRST;
    end else begin
      llr_valid_s4 <= llr_valid_s3;
      llr_group_s4 <= llr_group_s3;
    end
  end

  always @(posedge clk) begin
    llr_ok_s4   <= llr_ok_s3;
    llr_bits_s4 <= llr_bits_s3;
  end

  // Both differences are formed and the saturation picks one, to keep a
  // single add on the path.
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_metric
      wire [BIAS_W-1:0] bias;
      wire [DIST_W-1:0] distance;
      wire [    MW-1:0] from_bias;
      wire [    MW-1:0] from_max;

      assign bias = llr_bias_s3[BIAS_W*leaf+:BIAS_W];
      assign distance = llr_dist_s3[DIST_W*leaf+:DIST_W];
      assign from_bias = {{METRIC_PAD{1'b0}}, distance} - {{METRIC_PAD{1'b0}}, bias[DIST_W-1:0]};
      assign from_max = {{METRIC_PAD{1'b0}}, distance} - {{METRIC_PAD{1'b0}}, DIST_MAX};

      always @(posedge clk) begin
        llr_metric_s4[MW*leaf+:MW] <= (|bias[BIAS_W-1:DIST_W]) ? from_max : from_bias;
      end
    end
  endgenerate

endmodule
