// ============================================================================
// ms_llr.v : max-log extrinsic LLRs of the leaf list
// ============================================================================

module ms_llr #(
    parameter ITERATIVE = 0
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire [2047:0] regs_slot_desc,
    input  wire          span_leaf_valid,
    input  wire [   1:0] span_leaf_group,
    input  wire [ 639:0] span_leaf_x,
    input  wire [ 319:0] span_leaf_dist,
    input  wire [  15:0] span_leaf_ok,
    input  wire          span_vec_marker,
    input  wire [  15:0] span_vec_info,
    input  wire [   7:0] span_vec_index,
    input  wire [ 511:0] span_vec_r,
    input  wire [ 255:0] apri_vec_llr,
    output reg           llr_vec_valid,
    output reg           llr_vec_marker,
    output reg  [  15:0] llr_vec_info,
    output reg  [   7:0] llr_vec_index,
    output reg  [ 255:0] llr_vec_llr,
    output reg  [  31:0] llr_vec_clip,
    output reg  [  31:0] llr_vec_miss,
    output reg  [   7:0] llr_vec_perm
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes and formats
  // --------------------------------------------------------------------------
  localparam LEAVES = MS_LANES;
  localparam LEVELS = MS_MAX_LEVELS;
  localparam LAYERS = MS_MAX_LAYERS;
  localparam POS_BITS = 8;
  localparam BITS = LAYERS * POS_BITS;
  localparam CANDIDATES = 2 * BITS;
  localparam GROUP_W = 2;
  localparam GRAY_W = 4;
  localparam X_W = MS_SYM_X_W;
  localparam MAG_W = X_W - 1;
  localparam LEAF_X_W = LEVELS * X_W;
  localparam DIST_W = MS_DIST_W;
  localparam SQ_W = 2 * MAG_W;
  localparam LAYER_SQ_W = SQ_W + 1;
  localparam NX_W = 11;
  localparam SIG2_LOW_W = MS_SIG2_W / 2;
  localparam SIG2_HIGH_W = MS_SIG2_W - SIG2_LOW_W;
  localparam BP_W = MS_SIG2_W + NX_W;
  localparam BP_PART_W = SIG2_HIGH_W + NX_W;
  localparam BIAS_LSB = MS_SIG2_FRAC;
  localparam BP_LOW_W = BP_PART_W - BIAS_LSB;
  localparam BIAS_W = BP_W - BIAS_LSB;
  localparam MW = MS_METRIC_W + 1;
  localparam MANT_W = MS_NW_IMANT_W + 1;
  localparam PROD_W = MW + MANT_W;
  localparam LOW_W = MW / 2;
  localparam HIGH_W = MW - LOW_W;
  localparam PART_W = HIGH_W + MANT_W;
  localparam SHIFT_BIAS = 18;
  localparam WIDE_W = PROD_W + 1 + SHIFT_BIAS;
  localparam AMOUNT_W = 6;
  localparam SH_W = 8;
  localparam ROUND_W = 18;
  localparam LD_W = MS_LLRD_W;
  localparam LLR_W = MS_LLR_W;
  localparam BOUND_W = LLR_W + 2;
  localparam PERM_W = 2 * LAYERS;
  localparam JOB_W = MS_D_N_W + MS_D_MOD_W + MS_D_CLIP_W;
  localparam APRI_W = BITS * LLR_W;
  localparam TREE_STAGES = 2;
  localparam REC_DEPTH = 8;
  localparam REC_AW = $clog2(REC_DEPTH);

  localparam [GROUP_W-1:0] GROUP_FIRST = 2'd0;
  localparam [GROUP_W-1:0] GROUP_LAST = 2'd3;
  localparam [X_W-1:0] GRAY_INNER = 5'd2;
  localparam [MW-1:0] SENTINEL = {2'b01, {(MW - 2) {1'b0}}};
  localparam [DIST_W-1:0] DIST_MAX = {DIST_W{1'b1}};
  localparam [BP_PART_W-1:0] BP_ROUND = {
    {(BP_PART_W - BIAS_LSB) {1'b0}}, 1'b1, {(BIAS_LSB - 1) {1'b0}}
  };
  localparam [SH_W-1:0] SH_OFFSET = 8'd46;
  localparam [AMOUNT_W-1:0] AMOUNT_MAX = WIDE_W;
  localparam [LLR_W-1:0] LLR_MAX = 8'd127;
  localparam [LLR_W-1:0] LLR_MIN = 8'h80;

  // Record of a vector, written at its group 0 and read by the final stages
  localparam REC_MARKER = 0;
  localparam REC_INFO_LSB = REC_MARKER + 1;
  localparam REC_INDEX_LSB = REC_INFO_LSB + MS_TINFO_W;
  localparam REC_PERM_LSB = REC_INDEX_LSB + MS_VEC_IDX_W;
  localparam REC_CLIP_LSB = REC_PERM_LSB + PERM_W;
  localparam REC_N_LSB = REC_CLIP_LSB + MS_D_CLIP_W;
  localparam REC_MOD_LSB = REC_N_LSB + MS_D_N_W;
  localparam REC_EXP_LSB = REC_MOD_LSB + MS_D_MOD_W;
  localparam REC_IEXP_LSB = REC_EXP_LSB + MS_EXP_W;
  localparam REC_MANT_LSB = REC_IEXP_LSB + MS_NW_IEXP_W;
  localparam REC_LA_LSB = REC_MANT_LSB + MANT_W;
  localparam REC_W = REC_LA_LSB + ((ITERATIVE != 0) ? APRI_W : 0);

  genvar leaf;
  genvar level;
  genvar gray;
  genvar b;
  genvar c;
  genvar layer;
  genvar slot;

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------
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
      mag       = x[X_W-1] ? (~x + 5'd1) : x;
      half      = 5'd1 << mod;
      quarter   = half >> 1;
      outer     = (mag > half) ? (mag - half) : (half - mag);
      inner     = (outer > quarter) ? (outer - quarter) : (quarter - outer);
      gray_bits = {inner > GRAY_INNER, outer > quarter, mag > half, x[X_W-1]};
    end
  endfunction

  function [LAYERS-1:0] layer_mask;
    input [MS_D_N_W-1:0] n;
    begin
      case (n)
        3'd1:    layer_mask = 4'b0001;
        3'd2:    layer_mask = 4'b0011;
        3'd3:    layer_mask = 4'b0111;
        3'd4:    layer_mask = 4'b1111;
        default: layer_mask = 4'b0000;
      endcase
    end
  endfunction

  function [POS_BITS-1:0] symbol_mask;
    input [MS_D_MOD_W-1:0] mod;
    begin
      case (mod)
        MS_MOD_QPSK:  symbol_mask = 8'h03;
        MS_MOD_QAM16: symbol_mask = 8'h0F;
        MS_MOD_QAM64: symbol_mask = 8'h3F;
        default:      symbol_mask = 8'hFF;
      endcase
    end
  endfunction

  // Bits that exist for the job, position k bit b at 8 k + b
  function [BITS-1:0] bit_mask;
    input [MS_D_N_W-1:0] n;
    input [MS_D_MOD_W-1:0] mod;
    reg [  LAYERS-1:0] layers;
    reg [POS_BITS-1:0] symbol;
    begin
      layers = layer_mask(n);
      symbol = symbol_mask(mod);
      bit_mask = {
        {POS_BITS{layers[3]}} & symbol,
        {POS_BITS{layers[2]}} & symbol,
        {POS_BITS{layers[1]}} & symbol,
        {POS_BITS{layers[0]}} & symbol
      };
    end
  endfunction

  // --------------------------------------------------------------------------
  // Input sequencer
  // --------------------------------------------------------------------------
  // A marker is taken at its group 0 and then runs as four empty groups, so
  // it works whether the search sends one group for it or four.
  wire                      llr_in_vector;
  wire                      llr_in_marker;
  wire                      llr_in_start;
  reg                       llr_fill_active;
  reg  [       GROUP_W-1:0] llr_fill_group;

  wire [      MS_TAG_W-1:0] llr_in_tag;
  wire [      MS_D_N_W-1:0] llr_in_n;
  wire [    MS_D_MOD_W-1:0] llr_in_mod;
  wire [   MS_D_CLIP_W-1:0] llr_in_clip;
  wire [     MS_SIG2_W-1:0] llr_in_sig2;
  wire [MS_SLOTS*JOB_W-1:0] llr_slot_job;
  reg  [         JOB_W-1:0] llr_in_job;

  assign llr_in_vector = span_leaf_valid && !span_vec_marker;
  assign llr_in_marker = span_leaf_valid && span_vec_marker && (span_leaf_group == GROUP_FIRST);
  assign llr_in_start  = llr_in_marker || (llr_in_vector && (span_leaf_group == GROUP_FIRST));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_fill_active <= 1'b0;
      llr_fill_group  <= GROUP_FIRST;
    end else if (llr_in_marker) begin
      llr_fill_active <= 1'b1;
      llr_fill_group  <= GROUP_FIRST + 2'd1;
    end else if (llr_fill_active) begin
      llr_fill_active <= (llr_fill_group != GROUP_LAST);
      llr_fill_group  <= llr_fill_group + 2'd1;
    end
  end

  // Job parameters of the incoming vector
  generate
    for (slot = 0; slot < MS_SLOTS; slot = slot + 1) begin : g_slot
      assign llr_slot_job[JOB_W*slot+:JOB_W] = {
        regs_slot_desc[MS_DESC_W*slot+MS_D_CLIP_LSB+:MS_D_CLIP_W],
        regs_slot_desc[MS_DESC_W*slot+MS_D_MOD_LSB+:MS_D_MOD_W],
        regs_slot_desc[MS_DESC_W*slot+MS_D_N_LSB+:MS_D_N_W]
      };
    end
  endgenerate

  always @(*) begin
    case (llr_in_tag)
      2'd0:    llr_in_job = llr_slot_job[0+:JOB_W];
      2'd1:    llr_in_job = llr_slot_job[JOB_W+:JOB_W];
      2'd2:    llr_in_job = llr_slot_job[2*JOB_W+:JOB_W];
      default: llr_in_job = llr_slot_job[3*JOB_W+:JOB_W];
    endcase
  end

  assign llr_in_tag = span_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W];
  assign {llr_in_clip, llr_in_mod, llr_in_n} = llr_in_job;
  assign llr_in_sig2 = span_vec_r[MS_RR_SIG2_LSB+:MS_SIG2_W];

  // --------------------------------------------------------------------------
  // Vector records
  // --------------------------------------------------------------------------
  // Each vector or marker writes its record at group 0. The record is read
  // in the cycle after its last group enters the accumulator, and the read
  // word is held for the four cycles from the partial products to final
  // stage 4 that use it. Items are at least 4 cycles apart and at most 5
  // are in flight, so the queue never fills.
  wire [REC_W-1:0] llr_rec_in;
  wire             llr_rec_read;
  wire [REC_W-1:0] llr_rec_head;
  reg  [ REC_AW:0] llr_rec_wr_q;
  reg  [ REC_AW:0] llr_rec_rd_q;

  assign llr_rec_in[REC_LA_LSB-1:0] = {
    1'b1,
    span_vec_r[MS_RR_NOISE_LSB+MS_NW_IMANT_LSB+:MS_NW_IMANT_W],
    span_vec_r[MS_RR_NOISE_LSB+MS_NW_IEXP_LSB+:MS_NW_IEXP_W],
    span_vec_r[MS_RR_EXP_LSB+:MS_EXP_W],
    llr_in_mod,
    llr_in_n,
    llr_in_clip,
    span_vec_r[MS_RR_PERM_LSB+:PERM_W],
    span_vec_index,
    span_vec_info,
    span_vec_marker
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_rec_wr_q <= {(REC_AW + 1) {1'b0}};
      llr_rec_rd_q <= {(REC_AW + 1) {1'b0}};
    end else begin
      if (llr_in_start) begin
        llr_rec_wr_q <= llr_rec_wr_q + 1'b1;
      end
      if (llr_rec_read) begin
        llr_rec_rd_q <= llr_rec_rd_q + 1'b1;
      end
    end
  end

  ms_ram_1r1w #(
      .DEPTH(REC_DEPTH),
      .WIDTH(REC_W)
  ) u_rec (
      .clk  (clk),
      .re   (llr_rec_read),
      .raddr(llr_rec_rd_q[REC_AW-1:0]),
      .rdata(llr_rec_head),
      .we   (llr_in_start),
      .waddr(llr_rec_wr_q[REC_AW-1:0]),
      .wdata(llr_rec_in)
  );

  // --------------------------------------------------------------------------
  // Stage 1: leaf group and symbol energy
  // --------------------------------------------------------------------------
  reg                         llr_valid_s1;
  reg  [         GROUP_W-1:0] llr_group_s1;
  reg  [          LEAVES-1:0] llr_ok_s1;
  reg  [ LEAVES*LEAF_X_W-1:0] llr_x_s1;
  reg  [   LEAVES*DIST_W-1:0] llr_dist_s1;
  reg  [     LEAVES*NX_W-1:0] llr_nx_s1;
  reg  [      MS_D_MOD_W-1:0] llr_mod_v1;
  reg  [LEAVES*MS_SIG2_W-1:0] llr_sig2_v1;
  wire [          LAYERS-1:0] llr_in_layers;

  assign llr_in_layers = layer_mask(llr_in_n);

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
      llr_mod_v1 <= llr_in_mod;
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
  // applied to the layer sums rather than to the squares.
  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_energy
      wire [LEVELS*SQ_W-1:0] square;
      wire [LAYERS*LAYER_SQ_W-1:0] energy;

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        wire [  X_W-1:0] x;
        wire [MAG_W-1:0] mag;

        assign x = span_leaf_x[LEAF_X_W*leaf+X_W*level+:X_W];
        assign mag = x[X_W-1] ? (~x[MAG_W-1:0] + 4'd1) : x[MAG_W-1:0];
        assign square[SQ_W*level+:SQ_W] = {4'd0, mag} * {4'd0, mag};
      end

      for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
        assign energy[LAYER_SQ_W*layer+:LAYER_SQ_W] = llr_in_layers[layer] ?
            ({1'b0, square[SQ_W*(2*layer)+:SQ_W]} + {1'b0, square[SQ_W*(2*layer+1)+:SQ_W]})
            : {LAYER_SQ_W{1'b0}};
      end

      always @(posedge clk) begin
        if (llr_in_vector) begin
          llr_nx_s1[NX_W*leaf+:NX_W] <= ({2'd0, energy[0+:LAYER_SQ_W]}
              + {2'd0, energy[LAYER_SQ_W+:LAYER_SQ_W]})
              + ({2'd0, energy[2*LAYER_SQ_W+:LAYER_SQ_W]} + {2'd0, energy[3*LAYER_SQ_W+:LAYER_SQ_W]});
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 2: Gray bits and bias partial products
  // --------------------------------------------------------------------------
  reg                        llr_valid_s2;
  reg [         GROUP_W-1:0] llr_group_s2;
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
  reg                     llr_valid_s3;
  reg [      GROUP_W-1:0] llr_group_s3;
  reg [       LEAVES-1:0] llr_ok_s3;
  reg [  LEAVES*BITS-1:0] llr_bits_s3;
  reg [LEAVES*BIAS_W-1:0] llr_bias_s3;
  reg [LEAVES*DIST_W-1:0] llr_dist_s3;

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
    llr_bits_s3 <= llr_bits_s2;
    llr_dist_s3 <= llr_dist_s2;
  end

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
  reg                   llr_valid_s4;
  reg [    GROUP_W-1:0] llr_group_s4;
  reg [     LEAVES-1:0] llr_ok_s4;
  reg [LEAVES*BITS-1:0] llr_bits_s4;
  reg [  LEAVES*MW-1:0] llr_metric_s4;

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

      assign bias      = llr_bias_s3[BIAS_W*leaf+:BIAS_W];
      assign distance  = llr_dist_s3[DIST_W*leaf+:DIST_W];
      assign from_bias = {2'b00, distance} - {2'b00, bias[DIST_W-1:0]};
      assign from_max  = {2'b00, distance} - {2'b00, DIST_MAX};

      always @(posedge clk) begin
        llr_metric_s4[MW*leaf+:MW] <= (|bias[BIAS_W-1:DIST_W]) ? from_max : from_bias;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // A-priori term
  // --------------------------------------------------------------------------
  wire                   llr_tree_valid;
  wire [    GROUP_W-1:0] llr_tree_group;
  wire [     LEAVES-1:0] llr_tree_ok;
  wire [LEAVES*BITS-1:0] llr_tree_bits;
  wire [  LEAVES*MW-1:0] llr_tree_metric;

  generate
    if (ITERATIVE != 0) begin : g_apri
      wire [APRI_W-1:0] llr_in_apri;
      wire [  BITS-1:0] llr_in_bits;

      // A-priori LLRs from codeword layer order to position order
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_perm
        wire [         1:0] source;
        reg  [APRI_W/4-1:0] chosen;

        assign source = span_vec_r[MS_RR_PERM_LSB+2*layer+:2];

        always @(*) begin
          case (source)
            2'd0:    chosen = apri_vec_llr[0+:APRI_W/4];
            2'd1:    chosen = apri_vec_llr[APRI_W/4+:APRI_W/4];
            2'd2:    chosen = apri_vec_llr[2*APRI_W/4+:APRI_W/4];
            default: chosen = apri_vec_llr[3*APRI_W/4+:APRI_W/4];
          endcase
        end

        assign llr_in_apri[APRI_W/4*layer+:APRI_W/4] = chosen;
      end

      assign llr_in_bits = bit_mask(llr_in_n, llr_in_mod);
      assign llr_rec_in[REC_W-1:REC_LA_LSB] = llr_in_apri;

      ms_llr_apri u_apri (
          .clk            (clk),
          .rst_n          (rst_n),
          .llr_in_start   (llr_in_start),
          .llr_in_apri    (llr_in_apri),
          .llr_in_bits    (llr_in_bits),
          .llr_in_mod     (llr_in_mod),
          .llr_in_sig2    (llr_in_sig2),
          .llr_valid_s1   (llr_valid_s1),
          .llr_group_s1   (llr_group_s1),
          .llr_valid_s2   (llr_valid_s2),
          .llr_group_s2   (llr_group_s2),
          .llr_valid_s3   (llr_valid_s3),
          .llr_group_s3   (llr_group_s3),
          .llr_valid_s4   (llr_valid_s4),
          .llr_group_s4   (llr_group_s4),
          .llr_ok_s4      (llr_ok_s4),
          .llr_bits_s4    (llr_bits_s4),
          .llr_metric_s4  (llr_metric_s4),
          .llr_tree_valid (llr_tree_valid),
          .llr_tree_group (llr_tree_group),
          .llr_tree_ok    (llr_tree_ok),
          .llr_tree_bits  (llr_tree_bits),
          .llr_tree_metric(llr_tree_metric)
      );
    end else begin : g_no_apri
      assign llr_tree_valid  = llr_valid_s4;
      assign llr_tree_group  = llr_group_s4;
      assign llr_tree_ok     = llr_ok_s4;
      assign llr_tree_bits   = llr_bits_s4;
      assign llr_tree_metric = llr_metric_s4;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Minimum trees, one per bit and hypothesis
  // --------------------------------------------------------------------------
  // Candidate c is bit c / 2 with value c % 2. A leaf that is not valid or
  // has the other value enters as the sentinel, above every metric.
  wire    [CANDIDATES*MW-1:0] llr_min_t;
  reg     [  TREE_STAGES-1:0] llr_valid_t;
  reg     [      GROUP_W-1:0] llr_group_t [0:TREE_STAGES-1];
  integer                     stage;

  generate
    for (c = 0; c < CANDIDATES; c = c + 1) begin : g_tree
      wire [LEAVES*MW-1:0] candidates;

      for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_take
        wire take;

        assign take = llr_tree_ok[leaf] && (llr_tree_bits[BITS*leaf+c/2] == (c % 2 == 1));
        assign candidates[MW*leaf+:MW] = take ? llr_tree_metric[MW*leaf+:MW] : SENTINEL;
      end

      ms_llr_min16 #(
          .WIDTH(MW)
      ) u_min (
          .clk (clk),
          .din (candidates),
          .dout(llr_min_t[MW*c+:MW])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_t <= {TREE_STAGES{1'b0}};
      for (stage = 0; stage < TREE_STAGES; stage = stage + 1) begin
        llr_group_t[stage] <= GROUP_FIRST;
      end
    end else begin
      llr_valid_t    <= {llr_valid_t[TREE_STAGES-2:0], llr_tree_valid};
      llr_group_t[0] <= llr_tree_group;
      for (stage = 1; stage < TREE_STAGES; stage = stage + 1) begin
        llr_group_t[stage] <= llr_group_t[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Minima over the four groups
  // --------------------------------------------------------------------------
  wire                     llr_group_valid;
  wire                     llr_group_first;
  wire                     llr_group_last;
  reg                      llr_valid_a;
  reg  [CANDIDATES*MW-1:0] llr_min_a;

  assign llr_group_valid = llr_valid_t[TREE_STAGES-1];
  assign llr_group_first = llr_group_t[TREE_STAGES-1] == GROUP_FIRST;
  assign llr_group_last  = llr_group_valid && (llr_group_t[TREE_STAGES-1] == GROUP_LAST);
  assign llr_rec_read    = llr_valid_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_a <= 1'b0;
    end else begin
      llr_valid_a <= llr_group_last;
    end
  end

  generate
    for (c = 0; c < CANDIDATES; c = c + 1) begin : g_acc
      wire [MW-1:0] group_min;
      wire [MW-1:0] acc_min;

      assign group_min = llr_min_t[MW*c+:MW];
      assign acc_min   = llr_min_a[MW*c+:MW];

      always @(posedge clk) begin
        if (llr_group_valid) begin
          llr_min_a[MW*c+:MW] <= (llr_group_first || ($signed(group_min) < $signed(acc_min))) ?
              group_min : acc_min;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Final stage 1: difference of the minima
  // --------------------------------------------------------------------------
  reg               llr_valid_f1;
  reg [   BITS-1:0] llr_has0_f1;
  reg [   BITS-1:0] llr_has1_f1;
  reg [BITS*MW-1:0] llr_delta_f1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_f1 <= 1'b0;
    end else begin
      llr_valid_f1 <= llr_valid_a;
    end
  end

  generate
    for (b = 0; b < BITS; b = b + 1) begin : g_delta
      wire [MW-1:0] min0;
      wire [MW-1:0] min1;

      assign min0 = llr_min_a[MW*(2*b)+:MW];
      assign min1 = llr_min_a[MW*(2*b+1)+:MW];

      always @(posedge clk) begin
        llr_has0_f1[b]         <= (min0 != SENTINEL);
        llr_has1_f1[b]         <= (min1 != SENTINEL);
        llr_delta_f1[MW*b+:MW] <= min1 - min0;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Partial products with the 1/sigma^2 mantissa, and the shift amount
  // --------------------------------------------------------------------------
  // The difference is cut into a signed high half and an unsigned low half
  // of 11 bits, so each product stays within a 16x16 multiply.
  reg                     llr_valid_p;
  reg  [        BITS-1:0] llr_has0_p;
  reg  [        BITS-1:0] llr_has1_p;
  reg  [ BITS*PART_W-1:0] llr_high_p;
  reg  [ BITS*PART_W-1:0] llr_low_p;
  reg  [    AMOUNT_W-1:0] llr_amount_p;
  wire [      MANT_W-1:0] llr_head_mant;
  wire [        SH_W-1:0] llr_sh_biased;
  wire [    MS_EXP_W-1:0] llr_head_exp;
  wire [MS_NW_IEXP_W-1:0] llr_head_iexp;

  assign llr_head_mant = llr_rec_head[REC_MANT_LSB+:MANT_W];
  assign llr_head_exp  = llr_rec_head[REC_EXP_LSB+:MS_EXP_W];
  assign llr_head_iexp = llr_rec_head[REC_IEXP_LSB+:MS_NW_IEXP_W];

  // sh + 18 = iexp + 28 - 2 s + 18
  assign llr_sh_biased = ({3'd0, llr_head_iexp} + SH_OFFSET) - {2'd0, llr_head_exp, 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_p <= 1'b0;
    end else begin
      llr_valid_p <= llr_valid_f1;
    end
  end

  always @(posedge clk) begin
    llr_has0_p <= llr_has0_f1;
    llr_has1_p <= llr_has1_f1;
    if (llr_sh_biased[SH_W-1]) begin
      llr_amount_p <= {AMOUNT_W{1'b0}};
    end else if (llr_sh_biased > {2'd0, AMOUNT_MAX}) begin
      llr_amount_p <= AMOUNT_MAX;
    end else begin
      llr_amount_p <= llr_sh_biased[AMOUNT_W-1:0];
    end
  end

  generate
    for (b = 0; b < BITS; b = b + 1) begin : g_part
      wire [PART_W-1:0] high;
      wire [PART_W-1:0] low;
      wire [PART_W-1:0] mant;

      assign high = {
        {(PART_W - HIGH_W) {llr_delta_f1[MW*b+MW-1]}}, llr_delta_f1[MW*b+LOW_W+:HIGH_W]
      };
      assign low = {{(PART_W - LOW_W) {1'b0}}, llr_delta_f1[MW*b+:LOW_W]};
      assign mant = {{(PART_W - MANT_W) {1'b0}}, llr_head_mant};

      always @(posedge clk) begin
        llr_high_p[PART_W*b+:PART_W] <= $unsigned($signed(high) * $signed(mant));
        llr_low_p[PART_W*b+:PART_W]  <= low * mant;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Final stage 2: product as the sum of the partial products
  // --------------------------------------------------------------------------
  reg                   llr_valid_f2;
  reg [       BITS-1:0] llr_has0_f2;
  reg [       BITS-1:0] llr_has1_f2;
  reg [BITS*PROD_W-1:0] llr_prod_f2;
  reg [   AMOUNT_W-1:0] llr_amount_f2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_f2 <= 1'b0;
    end else begin
      llr_valid_f2 <= llr_valid_p;
    end
  end

  always @(posedge clk) begin
    llr_has0_f2   <= llr_has0_p;
    llr_has1_f2   <= llr_has1_p;
    llr_amount_f2 <= llr_amount_p;
  end

  // Bits below LOW_W come from the low product alone
  generate
    for (b = 0; b < BITS; b = b + 1) begin : g_prod
      wire [PART_W-1:0] high;
      wire [PART_W-1:0] low;

      assign high = llr_high_p[PART_W*b+:PART_W];
      assign low  = llr_low_p[PART_W*b+:PART_W];

      always @(posedge clk) begin
        llr_prod_f2[PROD_W*b+:PROD_W] <= {
          high + {{LOW_W{1'b0}}, low[PART_W-1:LOW_W]}, low[LOW_W-1:0]
        };
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Final stage 3: shift by sh
  // --------------------------------------------------------------------------
  // The product is doubled and placed 18 bits up, so one right shift by
  // sh + 18 covers both shift directions. Rounding then adds one and halves.
  // Anything beyond 18 bits saturates 16 bits after rounding and is clamped.
  reg                    llr_valid_f3;
  reg [        BITS-1:0] llr_has0_f3;
  reg [        BITS-1:0] llr_has1_f3;
  reg [BITS*ROUND_W-1:0] llr_scaled_f3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_f3 <= 1'b0;
    end else begin
      llr_valid_f3 <= llr_valid_f2;
    end
  end

  always @(posedge clk) begin
    llr_has0_f3 <= llr_has0_f2;
    llr_has1_f3 <= llr_has1_f2;
  end

  generate
    for (b = 0; b < BITS; b = b + 1) begin : g_shift
      wire [WIDE_W-1:0] wide;
      wire [WIDE_W-1:0] shifted;
      wire              fits;

      assign wide    = {llr_prod_f2[PROD_W*b+:PROD_W], {(SHIFT_BIAS + 1) {1'b0}}};
      assign shifted = $unsigned($signed(wide) >>> llr_amount_f2);
      assign fits    = (&shifted[WIDE_W-1:ROUND_W-1]) || !(|shifted[WIDE_W-1:ROUND_W-1]);

      always @(posedge clk) begin
        llr_scaled_f3[ROUND_W*b+:ROUND_W] <=
            fits ? shifted[ROUND_W-1:0] : {shifted[WIDE_W-1], {(ROUND_W - 1) {!shifted[WIDE_W-1]}}};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Final stage 4: rounding, missing hypotheses and clip bounds
  // --------------------------------------------------------------------------
  reg                     llr_valid_f4;
  reg                     llr_marker_f4;
  reg  [  MS_TINFO_W-1:0] llr_info_f4;
  reg  [MS_VEC_IDX_W-1:0] llr_index_f4;
  reg  [      PERM_W-1:0] llr_perm_f4;
  reg  [        BITS-1:0] llr_en_f4;
  reg  [        BITS-1:0] llr_miss_f4;
  reg  [   BITS*LD_W-1:0] llr_ld_f4;
  reg  [      APRI_W-1:0] llr_la_f4;
  reg  [BITS*BOUND_W-1:0] llr_upper_f4;
  reg  [BITS*BOUND_W-1:0] llr_lower_f4;
  reg  [       LLR_W-1:0] llr_high_f4;
  reg  [       LLR_W-1:0] llr_low_f4;
  wire                    llr_head_marker;
  wire [ MS_D_CLIP_W-1:0] llr_head_clip;
  wire [       LLR_W-1:0] llr_head_high;
  wire [       LLR_W-1:0] llr_head_low;
  wire [      APRI_W-1:0] llr_head_apri;

  assign llr_head_marker = llr_rec_head[REC_MARKER];
  assign llr_head_clip   = llr_rec_head[REC_CLIP_LSB+:MS_D_CLIP_W];
  // The limits are the clip level and the 8-bit range. A clip level above
  // 128 cannot be negated in 8 bits, and -128 has the bit pattern of 128.
  assign llr_head_high   = (llr_head_clip > LLR_MAX) ? LLR_MAX : llr_head_clip;
  assign llr_head_low    = (llr_head_clip > LLR_MIN) ? LLR_MIN : (~llr_head_clip + 8'd1);

  generate
    if (ITERATIVE != 0) begin : g_head_apri
      assign llr_head_apri = llr_rec_head[REC_LA_LSB+:APRI_W];
    end else begin : g_head_no_apri
      assign llr_head_apri = {APRI_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_f4 <= 1'b0;
    end else begin
      llr_valid_f4 <= llr_valid_f3;
    end
  end

  always @(posedge clk) begin
    if (llr_valid_f3) begin
      llr_marker_f4 <= llr_head_marker;
      llr_info_f4 <= llr_rec_head[REC_INFO_LSB+:MS_TINFO_W];
      llr_index_f4 <= llr_rec_head[REC_INDEX_LSB+:MS_VEC_IDX_W];
      llr_perm_f4 <= llr_rec_head[REC_PERM_LSB+:PERM_W];
      llr_en_f4 <= bit_mask(
          llr_rec_head[REC_N_LSB+:MS_D_N_W], llr_rec_head[REC_MOD_LSB+:MS_D_MOD_W]
      ) & {BITS{!llr_head_marker}};
      llr_miss_f4 <= ~(llr_has0_f3 & llr_has1_f3);
      llr_la_f4 <= llr_head_apri;
      llr_high_f4 <= llr_head_high;
      llr_low_f4 <= llr_head_low;
    end
  end

  // A bit with one hypothesis takes the clip value before the a-priori
  // value is subtracted
  generate
    for (b = 0; b < BITS; b = b + 1) begin : g_round
      wire [ROUND_W-1:0] scaled;
      wire [ROUND_W-1:0] rounded;
      wire               fits;
      wire [   LD_W-1:0] ld;
      wire [   LD_W-1:0] clip;
      wire [  LLR_W-1:0] la;

      assign scaled = llr_scaled_f3[ROUND_W*b+:ROUND_W];
      assign rounded = {scaled[ROUND_W-1], scaled[ROUND_W-1:1]}
          + {{(ROUND_W - 1) {1'b0}}, scaled[0]};
      assign fits = (&rounded[ROUND_W-1:LD_W-1]) || !(|rounded[ROUND_W-1:LD_W-1]);
      assign ld      = fits ? rounded[LD_W-1:0]
                            : {rounded[ROUND_W-1], {(LD_W - 1) {!rounded[ROUND_W-1]}}};
      assign clip = {{(LD_W - MS_D_CLIP_W) {1'b0}}, llr_head_clip};
      assign la = llr_head_apri[LLR_W*b+:LLR_W];

      always @(posedge clk) begin
        if (llr_valid_f3) begin
          if (!llr_has1_f3[b]) begin
            llr_ld_f4[LD_W*b+:LD_W] <= clip;
          end else if (!llr_has0_f3[b]) begin
            llr_ld_f4[LD_W*b+:LD_W] <= ~clip + 16'd1;
          end else begin
            llr_ld_f4[LD_W*b+:LD_W] <= ld;
          end
          llr_upper_f4[BOUND_W*b+:BOUND_W] <= {{2{la[LLR_W-1]}}, la} + {2'b00, llr_head_high};
          llr_lower_f4[BOUND_W*b+:BOUND_W] <= {{2{la[LLR_W-1]}}, la}
              + {{2{llr_head_low[LLR_W-1]}}, llr_head_low};
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Output: extrinsic value and clip
  // --------------------------------------------------------------------------
  // Le = Ld - La is limited to [low, high]. Comparing Ld with La + high and
  // La + low keeps the subtraction and the limit checks side by side. An Le
  // inside the limits fits 8 bits, so its low byte is all that is formed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_vec_valid <= 1'b0;
    end else begin
      llr_vec_valid <= llr_valid_f4;
    end
  end

  always @(posedge clk) begin
    if (llr_valid_f4) begin
      llr_vec_marker <= llr_marker_f4;
      llr_vec_info   <= llr_info_f4;
      llr_vec_index  <= llr_index_f4;
      llr_vec_perm   <= llr_perm_f4;
      llr_vec_miss   <= llr_miss_f4 & llr_en_f4;
    end
  end

  generate
    for (b = 0; b < BITS; b = b + 1) begin : g_out
      wire [ LD_W-1:0] ld;
      wire [LLR_W-1:0] la;
      wire [LLR_W-1:0] le;
      wire [ LD_W-1:0] upper;
      wire [ LD_W-1:0] lower;
      wire             above;
      wire             below;

      assign ld = llr_ld_f4[LD_W*b+:LD_W];
      assign la = llr_la_f4[LLR_W*b+:LLR_W];
      assign le = ld[LLR_W-1:0] - la;
      assign upper = {
        {(LD_W - BOUND_W) {llr_upper_f4[BOUND_W*b+BOUND_W-1]}}, llr_upper_f4[BOUND_W*b+:BOUND_W]
      };
      assign lower = {
        {(LD_W - BOUND_W) {llr_lower_f4[BOUND_W*b+BOUND_W-1]}}, llr_lower_f4[BOUND_W*b+:BOUND_W]
      };
      assign above = $signed(ld) > $signed(upper);
      assign below = $signed(ld) < $signed(lower);

      always @(posedge clk) begin
        if (llr_valid_f4) begin
          if (!llr_en_f4[b]) begin
            llr_vec_llr[LLR_W*b+:LLR_W] <= {LLR_W{1'b0}};
          end else if (above) begin
            llr_vec_llr[LLR_W*b+:LLR_W] <= llr_high_f4;
          end else if (below) begin
            llr_vec_llr[LLR_W*b+:LLR_W] <= llr_low_f4;
          end else begin
            llr_vec_llr[LLR_W*b+:LLR_W] <= le;
          end
          llr_vec_clip[b] <= llr_en_f4[b] && (above || below);
        end
      end
    end
  endgenerate

endmodule
