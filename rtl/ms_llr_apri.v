// ============================================================================
// ms_llr_apri.v : a-priori term of the leaf metrics
// ============================================================================

module ms_llr_apri (
    clk,
    rst_n,
    llr_in_start,
    llr_in_apri,
    llr_in_bits,
    llr_in_mod,
    llr_in_sig2,
    llr_valid_s1,
    llr_group_s1,
    llr_valid_s2,
    llr_group_s2,
    llr_valid_s3,
    llr_group_s3,
    llr_joined_s3,
    llr_valid_s4,
    llr_group_s4,
    llr_joined_s5,
    llr_ok_s4,
    llr_bits_s4,
    llr_metric_s4,
    llr_tree_valid,
    llr_tree_group,
    llr_tree_ok,
    llr_tree_bits,
    llr_tree_metric
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes and formats
  // --------------------------------------------------------------------------
  localparam LEAVES = MS_LANES;
  localparam HALF = LEAVES / 2;
  localparam LEVELS = MS_HALF_LEVELS;
  localparam POS_BITS = MS_LLR_POS_BITS;
  localparam BITS = MS_LLR_BITS;
  localparam LANE_BITS = MS_LLR_LANE_BITS;
  localparam AXIS_BITS = POS_BITS / 2;
  localparam GROUP_W = MS_SPAN_GROUP_W;
  localparam LLR_W = MS_LLR_W;
  localparam INVA2_W = 8;
  localparam SIG2_LOW_W = MS_SIG2_W / 2;
  localparam SIG2_HIGH_W = MS_SIG2_W - SIG2_LOW_W;
  localparam GAIN_PART_W = SIG2_HIGH_W + INVA2_W;
  localparam GAIN_W = MS_SIG2_W + INVA2_W;
  localparam GAIN_LOW_W = GAIN_W / 2;
  localparam GAIN_HIGH_W = GAIN_W - GAIN_LOW_W;
  localparam RAW_PART_W = GAIN_HIGH_W + LLR_W;
  localparam RAW_W = GAIN_W + LLR_W + 1;
  localparam UPPER_W = RAW_W - GAIN_LOW_W;
  localparam TERM_SHIFT = 6;
  localparam TERM_W = MS_METRIC_W;
  localparam LEVEL_SUM_W = TERM_W + 2;
  localparam TOTAL_W = TERM_W + 7;
  localparam OPERANDS = 2 * LEVELS + 1;
  localparam MW = MS_LLR_CAND_W;
  localparam [GROUP_W-1:0] GROUP_FIRST = {GROUP_W{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire llr_in_start;
  input wire [BITS*LLR_W-1:0] llr_in_apri;
  input wire [BITS-1:0] llr_in_bits;
  input wire [MS_D_MOD_W-1:0] llr_in_mod;
  input wire [MS_SIG2_W-1:0] llr_in_sig2;
  input wire llr_valid_s1;
  input wire [GROUP_W-1:0] llr_group_s1;
  input wire llr_valid_s2;
  input wire [GROUP_W-1:0] llr_group_s2;
  input wire llr_valid_s3;
  input wire [GROUP_W-1:0] llr_group_s3;
  input wire llr_joined_s3;
  input wire llr_valid_s4;
  input wire [GROUP_W-1:0] llr_group_s4;
  input wire llr_joined_s5;
  input wire [LEAVES-1:0] llr_ok_s4;
  input wire [LEAVES*LANE_BITS-1:0] llr_bits_s4;
  input wire [LEAVES*MW-1:0] llr_metric_s4;
  output reg llr_tree_valid;
  output reg [GROUP_W-1:0] llr_tree_group;
  output reg [LEAVES-1:0] llr_tree_ok;
  output reg [LEAVES*LANE_BITS-1:0] llr_tree_bits;
  output reg [LEAVES*MW-1:0] llr_tree_metric;

  genvar leaf;
  genvar level;
  genvar gray;
  genvar b;

  function [INVA2_W-1:0] inverse_scale2;
    input [MS_D_MOD_W-1:0] mod;
    begin
      case (mod)
        MS_MOD_QPSK:  inverse_scale2 = MS_INVA2_QPSK;
        MS_MOD_QAM16: inverse_scale2 = MS_INVA2_QAM16;
        MS_MOD_QAM64: inverse_scale2 = MS_INVA2_QAM64;
        default:      inverse_scale2 = MS_INVA2_QAM256;
      endcase
    end
  endfunction

  // 3:2 compressor, the carry word in the upper half. Bits shifted out at the
  // top are dropped, because the total always fits TOTAL_W bits.
  function [2*TOTAL_W-1:0] compress;
    input [TOTAL_W-1:0] x;
    input [TOTAL_W-1:0] y;
    input [TOTAL_W-1:0] z;
    begin
      compress = {((x & y) | (x & z) | (y & z)) << 1, x ^ y ^ z};
    end
  endfunction

  // --------------------------------------------------------------------------
  // Terms of the vector, one per bit
  // --------------------------------------------------------------------------
  // T = sat21((La SIG2 INVA2) >> 6) for a bit that exists, else zero. Each
  // step is taken when the vector's group 0 passes the matching leaf stage,
  // so the terms are ready beside its first leaf metrics. Both products are
  // split in halves, each within a 16x16 multiply, and the halves are summed
  // in the following step.
  reg  [      BITS*LLR_W-1:0] llr_la_v1;
  reg  [            BITS-1:0] llr_en_v1;
  reg  [     GAIN_PART_W-1:0] llr_gain_high_v1;
  reg  [     GAIN_PART_W-1:0] llr_gain_low_v1;
  reg  [      BITS*LLR_W-1:0] llr_la_v2;
  reg  [            BITS-1:0] llr_en_v2;
  reg  [          GAIN_W-1:0] llr_gain_v2;
  reg  [            BITS-1:0] llr_en_v3;
  reg  [ BITS*RAW_PART_W-1:0] llr_raw_high_v3;
  reg  [ BITS*RAW_PART_W-1:0] llr_raw_low_v3;
  reg  [LANE_BITS*TERM_W-1:0] llr_lower_term_v4;
  reg  [LANE_BITS*TERM_W-1:0] llr_upper_term_v4;
  wire [     BITS*TERM_W-1:0] llr_term_next;
  wire [     GAIN_PART_W-1:0] llr_in_scale;
  wire [     GAIN_PART_W-1:0] llr_in_sig2_high;
  wire [     GAIN_PART_W-1:0] llr_in_sig2_low;
  wire [     GAIN_PART_W-1:0] llr_gain_upper;
  wire                        llr_first_s1;
  wire                        llr_first_s2;
  wire                        llr_first_s3;

  assign llr_in_scale = {{(GAIN_PART_W - INVA2_W) {1'b0}}, inverse_scale2(llr_in_mod)};
  assign llr_in_sig2_high = {
    {(GAIN_PART_W - SIG2_HIGH_W) {1'b0}}, llr_in_sig2[SIG2_LOW_W+:SIG2_HIGH_W]
  };
  assign llr_in_sig2_low = {{(GAIN_PART_W - SIG2_LOW_W) {1'b0}}, llr_in_sig2[0+:SIG2_LOW_W]};
  assign llr_gain_upper = llr_gain_high_v1
      + {{SIG2_LOW_W{1'b0}}, llr_gain_low_v1[GAIN_PART_W-1:SIG2_LOW_W]};

  assign llr_first_s1 = llr_valid_s1 && (llr_group_s1 == GROUP_FIRST);
  assign llr_first_s2 = llr_valid_s2 && (llr_group_s2 == GROUP_FIRST);
  assign llr_first_s3 = llr_valid_s3 && (llr_group_s3 == GROUP_FIRST);

  always @(posedge clk) begin
    if (llr_in_start) begin
      llr_la_v1        <= llr_in_apri;
      llr_en_v1        <= llr_in_bits;
      llr_gain_high_v1 <= llr_in_sig2_high * llr_in_scale;
      llr_gain_low_v1  <= llr_in_sig2_low * llr_in_scale;
    end
    if (llr_first_s1) begin
      llr_la_v2   <= llr_la_v1;
      llr_en_v2   <= llr_en_v1;
      llr_gain_v2 <= {llr_gain_upper, llr_gain_low_v1[SIG2_LOW_W-1:0]};
    end
    if (llr_first_s2) begin
      llr_en_v3 <= llr_en_v2;
    end
  end

  generate
    for (b = 0; b < BITS; b = b + 1) begin : g_term
      wire [RAW_PART_W-1:0] la;
      wire [RAW_PART_W-1:0] gain_high;
      wire [RAW_PART_W-1:0] gain_low;
      wire [RAW_PART_W-1:0] raw_high;
      wire [RAW_PART_W-1:0] raw_low;
      wire [   UPPER_W-1:0] upper;
      wire [     RAW_W-1:0] raw;
      wire                  fits;

      assign la = {{(RAW_PART_W - LLR_W) {llr_la_v2[LLR_W*b+LLR_W-1]}}, llr_la_v2[LLR_W*b+:LLR_W]};
      assign gain_high = {
        {(RAW_PART_W - GAIN_HIGH_W) {1'b0}}, llr_gain_v2[GAIN_LOW_W+:GAIN_HIGH_W]
      };
      assign gain_low = {{(RAW_PART_W - GAIN_LOW_W) {1'b0}}, llr_gain_v2[0+:GAIN_LOW_W]};

      always @(posedge clk) begin
        if (llr_first_s2) begin
          llr_raw_high_v3[RAW_PART_W*b+:RAW_PART_W] <= $unsigned($signed(la) * $signed(gain_high));
          llr_raw_low_v3[RAW_PART_W*b+:RAW_PART_W]  <= $unsigned($signed(la) * $signed(gain_low));
        end
      end

      // Low product bits below GAIN_LOW_W pass through
      assign raw_high = llr_raw_high_v3[RAW_PART_W*b+:RAW_PART_W];
      assign raw_low = llr_raw_low_v3[RAW_PART_W*b+:RAW_PART_W];
      assign upper = {{(UPPER_W - RAW_PART_W) {raw_high[RAW_PART_W-1]}}, raw_high} + {
        {(UPPER_W - RAW_PART_W + GAIN_LOW_W) {raw_low[RAW_PART_W-1]}},
        raw_low[RAW_PART_W-1:GAIN_LOW_W]
      };
      assign raw = {upper, raw_low[GAIN_LOW_W-1:0]};
      assign fits = (&raw[RAW_W-1:TERM_SHIFT+TERM_W-1]) || !(|raw[RAW_W-1:TERM_SHIFT+TERM_W-1]);

      assign llr_term_next[TERM_W*b+:TERM_W] = !llr_en_v3[b] ? {TERM_W{1'b0}}
          : fits ? raw[TERM_SHIFT+:TERM_W] : {raw[RAW_W-1], {(TERM_W - 1) {!raw[RAW_W-1]}}};

    end

    // The lower lanes take the terms of positions 0 to 3. The upper lanes
    // take those of positions 4 to 7 in a joined vector and the same as the
    // lower lanes otherwise.
    for (b = 0; b < LANE_BITS; b = b + 1) begin : g_lane_term
      wire [TERM_W-1:0] lower;
      wire [TERM_W-1:0] upper;

      assign lower = llr_term_next[TERM_W*b+:TERM_W];
      assign upper = llr_term_next[TERM_W*(LANE_BITS+b)+:TERM_W];

      always @(posedge clk) begin
        if (llr_first_s3) begin
          llr_lower_term_v4[TERM_W*b+:TERM_W] <= lower;
          llr_upper_term_v4[TERM_W*b+:TERM_W] <= llr_joined_s3 ? upper : lower;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 5: sum per level
  // --------------------------------------------------------------------------
  // Level l carries the even bits of position l / 2 when odd and the odd
  // bits when even, so each level adds at most four terms.
  reg                                 llr_valid_s5;
  reg [                  GROUP_W-1:0] llr_group_s5;
  reg [                   LEAVES-1:0] llr_ok_s5;
  reg [         LEAVES*LANE_BITS-1:0] llr_bits_s5;
  reg [                LEAVES*MW-1:0] llr_metric_s5;
  reg [LEAVES*LEVELS*LEVEL_SUM_W-1:0] llr_level_sum_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_s5 <= 1'b0;
      llr_group_s5 <= GROUP_FIRST;
    end else begin
      llr_valid_s5 <= llr_valid_s4;
      llr_group_s5 <= llr_group_s4;
    end
  end

  always @(posedge clk) begin
    llr_ok_s5     <= llr_ok_s4;
    llr_bits_s5   <= llr_bits_s4;
    llr_metric_s5 <= llr_metric_s4;
  end

  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_level
      wire [LANE_BITS*TERM_W-1:0] terms;

      if (leaf < HALF) begin : g_lower
        assign terms = llr_lower_term_v4;
      end else begin : g_upper
        assign terms = llr_upper_term_v4;
      end

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        wire [AXIS_BITS*LEVEL_SUM_W-1:0] taken;

        for (gray = 0; gray < AXIS_BITS; gray = gray + 1) begin : g_gray
          localparam INDEX = POS_BITS * (level / 2) + 2 * gray + ((level % 2 == 0) ? 1 : 0);

          wire [TERM_W-1:0] term;

          assign term = terms[TERM_W*INDEX+:TERM_W];
          assign taken[LEVEL_SUM_W*gray+:LEVEL_SUM_W] =
              llr_bits_s4[LANE_BITS*leaf+INDEX] ? {{(LEVEL_SUM_W - TERM_W) {term[TERM_W-1]}}, term}
                                                : {LEVEL_SUM_W{1'b0}};
        end

        always @(posedge clk) begin
          llr_level_sum_s5[LEVEL_SUM_W*(LEVELS*leaf+level)+:LEVEL_SUM_W] <=
              (taken[0+:LEVEL_SUM_W] + taken[LEVEL_SUM_W+:LEVEL_SUM_W])
              + (taken[2*LEVEL_SUM_W+:LEVEL_SUM_W] + taken[3*LEVEL_SUM_W+:LEVEL_SUM_W]);
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 6: carry-save sum of the metric and the level sums
  // --------------------------------------------------------------------------
  // Six levels of 3:2 compressors take the metric, the eight level sums of
  // the lane and the eight of its partner lane to a sum word and a carry
  // word. The partner's sums count only in a joined vector, where both lanes
  // of a leaf then reach the same total. No carry propagates here, so the
  // one add of the total is left to stage 7.
  reg                        llr_valid_s6;
  reg [         GROUP_W-1:0] llr_group_s6;
  reg [          LEAVES-1:0] llr_ok_s6;
  reg [LEAVES*LANE_BITS-1:0] llr_bits_s6;
  reg [  LEAVES*TOTAL_W-1:0] llr_sum_s6;
  reg [  LEAVES*TOTAL_W-1:0] llr_carry_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_s6 <= 1'b0;
      llr_group_s6 <= GROUP_FIRST;
    end else begin
      llr_valid_s6 <= llr_valid_s5;
      llr_group_s6 <= llr_group_s5;
    end
  end

  always @(posedge clk) begin
    llr_ok_s6   <= llr_ok_s5;
    llr_bits_s6 <= llr_bits_s5;
  end

  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_save
      localparam PARTNER = (leaf < HALF) ? leaf + HALF : leaf - HALF;

      wire [OPERANDS*TOTAL_W-1:0] operand;
      wire [      12*TOTAL_W-1:0] first;
      wire [       8*TOTAL_W-1:0] second;
      wire [       6*TOTAL_W-1:0] third;
      wire [       4*TOTAL_W-1:0] fourth;
      wire [       3*TOTAL_W-1:0] fifth;
      wire [       2*TOTAL_W-1:0] sixth;
      wire [              MW-1:0] metric;

      assign metric = llr_metric_s5[MW*leaf+:MW];
      assign operand[0+:TOTAL_W] = {{(TOTAL_W - MW) {metric[MW-1]}}, metric};

      for (level = 0; level < LEVELS; level = level + 1) begin : g_level
        wire [LEVEL_SUM_W-1:0] own;
        wire [LEVEL_SUM_W-1:0] partner;

        assign own = llr_level_sum_s5[LEVEL_SUM_W*(LEVELS*leaf+level)+:LEVEL_SUM_W];
        assign partner = llr_joined_s5 ?
            llr_level_sum_s5[LEVEL_SUM_W*(LEVELS*PARTNER+level)+:LEVEL_SUM_W]
            : {LEVEL_SUM_W{1'b0}};
        assign operand[TOTAL_W*(level+1)+:TOTAL_W] = {
          {(TOTAL_W - LEVEL_SUM_W) {own[LEVEL_SUM_W-1]}}, own
        };
        assign operand[TOTAL_W*(LEVELS+level+1)+:TOTAL_W] = {
          {(TOTAL_W - LEVEL_SUM_W) {partner[LEVEL_SUM_W-1]}}, partner
        };
      end

      // 17 to 12
      assign first[0+:2*TOTAL_W] = compress(
          operand[0+:TOTAL_W], operand[TOTAL_W+:TOTAL_W], operand[2*TOTAL_W+:TOTAL_W]
      );
      assign first[2*TOTAL_W+:2*TOTAL_W] = compress(
          operand[3*TOTAL_W+:TOTAL_W], operand[4*TOTAL_W+:TOTAL_W], operand[5*TOTAL_W+:TOTAL_W]
      );
      assign first[4*TOTAL_W+:2*TOTAL_W] = compress(
          operand[6*TOTAL_W+:TOTAL_W], operand[7*TOTAL_W+:TOTAL_W], operand[8*TOTAL_W+:TOTAL_W]
      );
      assign first[6*TOTAL_W+:2*TOTAL_W] = compress(
          operand[9*TOTAL_W+:TOTAL_W], operand[10*TOTAL_W+:TOTAL_W], operand[11*TOTAL_W+:TOTAL_W]
      );
      assign first[8*TOTAL_W+:2*TOTAL_W] = compress(
          operand[12*TOTAL_W+:TOTAL_W], operand[13*TOTAL_W+:TOTAL_W], operand[14*TOTAL_W+:TOTAL_W]
      );
      assign first[10*TOTAL_W+:2*TOTAL_W] = operand[15*TOTAL_W+:2*TOTAL_W];

      // 12 to 8
      assign second[0+:2*TOTAL_W] = compress(
          first[0+:TOTAL_W], first[TOTAL_W+:TOTAL_W], first[2*TOTAL_W+:TOTAL_W]
      );
      assign second[2*TOTAL_W+:2*TOTAL_W] = compress(
          first[3*TOTAL_W+:TOTAL_W], first[4*TOTAL_W+:TOTAL_W], first[5*TOTAL_W+:TOTAL_W]
      );
      assign second[4*TOTAL_W+:2*TOTAL_W] = compress(
          first[6*TOTAL_W+:TOTAL_W], first[7*TOTAL_W+:TOTAL_W], first[8*TOTAL_W+:TOTAL_W]
      );
      assign second[6*TOTAL_W+:2*TOTAL_W] = compress(
          first[9*TOTAL_W+:TOTAL_W], first[10*TOTAL_W+:TOTAL_W], first[11*TOTAL_W+:TOTAL_W]
      );

      // 8 to 6
      assign third[0+:2*TOTAL_W] = compress(
          second[0+:TOTAL_W], second[TOTAL_W+:TOTAL_W], second[2*TOTAL_W+:TOTAL_W]
      );
      assign third[2*TOTAL_W+:2*TOTAL_W] = compress(
          second[3*TOTAL_W+:TOTAL_W], second[4*TOTAL_W+:TOTAL_W], second[5*TOTAL_W+:TOTAL_W]
      );
      assign third[4*TOTAL_W+:2*TOTAL_W] = second[6*TOTAL_W+:2*TOTAL_W];

      // 6 to 4
      assign fourth[0+:2*TOTAL_W] = compress(
          third[0+:TOTAL_W], third[TOTAL_W+:TOTAL_W], third[2*TOTAL_W+:TOTAL_W]
      );
      assign fourth[2*TOTAL_W+:2*TOTAL_W] = compress(
          third[3*TOTAL_W+:TOTAL_W], third[4*TOTAL_W+:TOTAL_W], third[5*TOTAL_W+:TOTAL_W]
      );

      // 4 to 3 to 2
      assign fifth[0+:2*TOTAL_W] = compress(
          fourth[0+:TOTAL_W], fourth[TOTAL_W+:TOTAL_W], fourth[2*TOTAL_W+:TOTAL_W]
      );
      assign fifth[2*TOTAL_W+:TOTAL_W] = fourth[3*TOTAL_W+:TOTAL_W];
      assign sixth = compress(
          fifth[0+:TOTAL_W], fifth[TOTAL_W+:TOTAL_W], fifth[2*TOTAL_W+:TOTAL_W]
      );

      always @(posedge clk) begin
        llr_sum_s6[TOTAL_W*leaf+:TOTAL_W]   <= sixth[0+:TOTAL_W];
        llr_carry_s6[TOTAL_W*leaf+:TOTAL_W] <= sixth[TOTAL_W+:TOTAL_W];
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 7: metric plus a-priori term, saturated to the metric width
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_tree_valid <= 1'b0;
      llr_tree_group <= GROUP_FIRST;
    end else begin
      llr_tree_valid <= llr_valid_s6;
      llr_tree_group <= llr_group_s6;
    end
  end

  always @(posedge clk) begin
    llr_tree_ok   <= llr_ok_s6;
    llr_tree_bits <= llr_bits_s6;
  end

  generate
    for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_leaf_total
      wire [TOTAL_W-1:0] total;
      wire               fits;

      assign total = llr_sum_s6[TOTAL_W*leaf+:TOTAL_W] + llr_carry_s6[TOTAL_W*leaf+:TOTAL_W];
      assign fits  = (&total[TOTAL_W-1:MS_METRIC_W-1]) || !(|total[TOTAL_W-1:MS_METRIC_W-1]);

      always @(posedge clk) begin
        llr_tree_metric[MW*leaf+:MW] <= fits ? total[MW-1:0]
            : {{2{total[TOTAL_W-1]}}, {(MS_METRIC_W - 1) {!total[TOTAL_W-1]}}};
      end
    end
  endgenerate

endmodule
