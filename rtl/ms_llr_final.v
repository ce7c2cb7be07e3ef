// ============================================================================
// ms_llr_final.v : LLR scaling, clipping and extrinsic output
// ============================================================================

module ms_llr_final (
    clk,
    rst_n,
    llr_valid_a,
    llr_min_a,
    llr_head_marker,
    llr_head_info,
    llr_head_index,
    llr_head_perm,
    llr_head_clip,
    llr_head_mant,
    llr_head_exp,
    llr_head_iexp,
    llr_head_bits,
    llr_head_apri,
    llr_vec_valid,
    llr_vec_marker,
    llr_vec_info,
    llr_vec_index,
    llr_vec_llr,
    llr_vec_clip,
    llr_vec_miss,
    llr_vec_perm
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes and formats
  // --------------------------------------------------------------------------
  localparam BITS = MS_LLR_BITS;
  localparam CANDIDATES = 2 * BITS;
  localparam MW = MS_LLR_CAND_W;
  localparam MANT_W = MS_LLR_MANT_W;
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
  localparam BOUND_PAD = BOUND_W - LLR_W;
  localparam PERM_W = MS_VSIDE_PERM_W;
  localparam APRI_W = BITS * LLR_W;

  localparam [MW-1:0] SENTINEL = {2'b01, {(MW - 2) {1'b0}}};
  localparam [SH_W-1:0] SH_OFFSET = 8'd46;
  localparam [AMOUNT_W-1:0] AMOUNT_MAX = WIDE_W;
  localparam [LLR_W-1:0] LLR_MAX = {1'b0, {(LLR_W - 1) {1'b1}}};
  localparam [LLR_W-1:0] LLR_MIN = {1'b1, {(LLR_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire llr_valid_a;
  input wire [CANDIDATES*MW-1:0] llr_min_a;
  input wire llr_head_marker;
  input wire [MS_TINFO_W-1:0] llr_head_info;
  input wire [MS_VEC_IDX_W-1:0] llr_head_index;
  input wire [PERM_W-1:0] llr_head_perm;
  input wire [MS_D_CLIP_W-1:0] llr_head_clip;
  input wire [MANT_W-1:0] llr_head_mant;
  input wire [MS_EXP_W-1:0] llr_head_exp;
  input wire [MS_NW_IEXP_W-1:0] llr_head_iexp;
  input wire [BITS-1:0] llr_head_bits;
  input wire [APRI_W-1:0] llr_head_apri;
  output reg llr_vec_valid;
  output reg llr_vec_marker;
  output reg [MS_TINFO_W-1:0] llr_vec_info;
  output reg [MS_VEC_IDX_W-1:0] llr_vec_index;
  output reg [BITS*LLR_W-1:0] llr_vec_llr;
  output reg [BITS-1:0] llr_vec_clip;
  output reg [BITS-1:0] llr_vec_miss;
  output reg [PERM_W-1:0] llr_vec_perm;

  genvar b;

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
  //
  // The mantissa feeds all 64 multipliers, which one read register cannot
  // drive within the clock. It arrives a cycle ahead of the rest of the
  // record, each bit takes a copy of its own, and the keep attribute stops
  // synthesis from joining the copies again.
  reg  [BITS*MANT_W-1:0] llr_mant_f1;
  reg                    llr_valid_p;
  reg  [       BITS-1:0] llr_has0_p;
  reg  [       BITS-1:0] llr_has1_p;
  reg  [BITS*PART_W-1:0] llr_high_p;
  reg  [BITS*PART_W-1:0] llr_low_p;
  reg  [   AMOUNT_W-1:0] llr_amount_p;
  wire [       SH_W-1:0] llr_sh_biased;

  // sh + 18 = iexp + 28 - 2 s + 18
  assign llr_sh_biased = ({{(SH_W - MS_NW_IEXP_W) {1'b0}}, llr_head_iexp} + SH_OFFSET)
      - {{(SH_W - MS_EXP_W - 1) {1'b0}}, llr_head_exp, 1'b0};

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
    end else if (llr_sh_biased > {{(SH_W - AMOUNT_W) {1'b0}}, AMOUNT_MAX}) begin
      llr_amount_p <= AMOUNT_MAX;
    end else begin
      llr_amount_p <= llr_sh_biased[AMOUNT_W-1:0];
    end
  end

  generate
    for (b = 0; b < BITS; b = b + 1) begin : g_mant
      (* keep *)
      always @(posedge clk) begin
        if (llr_valid_a) begin
          llr_mant_f1[MANT_W*b+:MANT_W] <= llr_head_mant;
        end
      end
    end
  endgenerate

  generate
    for (b = 0; b < BITS; b = b + 1) begin : g_part
      wire [PART_W-1:0] high;
      wire [PART_W-1:0] low;
      wire [PART_W-1:0] mant;

      assign high = {
        {(PART_W - HIGH_W) {llr_delta_f1[MW*b+MW-1]}}, llr_delta_f1[MW*b+LOW_W+:HIGH_W]
      };
      assign low = {{(PART_W - LOW_W) {1'b0}}, llr_delta_f1[MW*b+:LOW_W]};
      assign mant = {{(PART_W - MANT_W) {1'b0}}, llr_mant_f1[MANT_W*b+:MANT_W]};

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
  wire [       LLR_W-1:0] llr_head_high;
  wire [       LLR_W-1:0] llr_head_low;

  // The limits are the clip level and the 8-bit range. A clip level above
  // 128 cannot be negated in 8 bits, and -128 has the bit pattern of 128.
  assign llr_head_high = (llr_head_clip > LLR_MAX) ? LLR_MAX : llr_head_clip;
  assign llr_head_low  = (llr_head_clip > LLR_MIN) ? LLR_MIN : (~llr_head_clip + 1'b1);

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
      llr_info_f4 <= llr_head_info;
      llr_index_f4 <= llr_head_index;
      llr_perm_f4 <= llr_head_perm;
      llr_en_f4 <= llr_head_bits & {BITS{!llr_head_marker}};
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
            llr_ld_f4[LD_W*b+:LD_W] <= ~clip + 1'b1;
          end else begin
            llr_ld_f4[LD_W*b+:LD_W] <= ld;
          end
          llr_upper_f4[BOUND_W*b+:BOUND_W] <= {{BOUND_PAD{la[LLR_W-1]}}, la}
              + {{BOUND_PAD{1'b0}}, llr_head_high};
          llr_lower_f4[BOUND_W*b+:BOUND_W] <= {{BOUND_PAD{la[LLR_W-1]}}, la}
              + {{BOUND_PAD{llr_head_low[LLR_W-1]}}, llr_head_low};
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
