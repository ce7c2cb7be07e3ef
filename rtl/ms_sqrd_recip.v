// ============================================================================
// ms_sqrd_recip.v : guarded reciprocal of a diagonal entry of R
// ============================================================================

module ms_sqrd_recip #(
    parameter TAG_W = 2
) (
    clk,
    rst_n,
    in_valid,
    in_tag,
    in_r,
    out_valid,
    out_tag,
    out_recip,
    out_lz
);

  `include "ms_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TAG_W-1:0] in_tag;
  input wire [MS_R_W-1:0] in_r;
  output wire out_valid;
  output wire [TAG_W-1:0] out_tag;
  output wire [MS_RECIP_W-1:0] out_recip;
  output wire [MS_LZ_W-1:0] out_lz;

  localparam R_W = MS_R_W;
  localparam SEED_W = 9;
  localparam SEED_INDEX_LSB = 9;
  localparam SEED_INDEX_W = 6;
  localparam OFFSET_W = 11;
  localparam TW_W = SEED_W + 1 + OFFSET_W;
  localparam TU_W = SEED_W + R_W;
  localparam DELTA_W = 3;
  localparam PROD_W = R_W + DELTA_W;
  localparam [R_W-1:0] FLOOR = MS_R_FLOOR;
  localparam [R_W-1:0] RECIP_MAX = {R_W{1'b1}};

  integer                              bit_index;

  // Normalize
  reg        [                R_W-1:0] recip_floor;
  reg        [            MS_LZ_W-1:0] recip_lz;
  reg        [                R_W-1:0] recip_d1_q;
  reg        [            MS_LZ_W-1:0] recip_lz1_q;

  // Seed
  reg        [             SEED_W-1:0] recip_seed;
  reg        [             SEED_W-1:0] recip_seed2_q;
  reg        [                R_W-1:0] recip_d2_q;
  reg        [            MS_LZ_W-1:0] recip_lz2_q;

  // Products keep only the bits the steps shift in
  /* verilator lint_off UNUSEDSIGNAL */
  wire       [         R_W+SEED_W-1:0] recip_dt;
  wire       [               TU_W-1:0] recip_tu;
  wire       [              2*R_W-1:0] recip_dx;
  wire       [             PROD_W-1:0] recip_product;
  /* verilator lint_on UNUSEDSIGNAL */

  // First Newton-Raphson step
  reg        [           OFFSET_W-1:0] recip_t1_q;
  reg signed [               TW_W-1:0] recip_tw_q;
  reg        [                R_W-1:0] recip_x1_q;
  reg        [                R_W-1:0] recip_d3_q;
  reg        [                R_W-1:0] recip_d4_q;
  reg        [             SEED_W-1:0] recip_seed3_q;
  reg        [             SEED_W-1:0] recip_seed4_q;

  // Second Newton-Raphson step
  wire       [                  R_W:0] recip_sum;
  reg        [            DELTA_W-1:0] recip_t2_q;
  reg        [            DELTA_W-1:0] recip_delta_q;
  reg        [            DELTA_W-1:0] recip_correction_q;
  reg        [                R_W-1:0] recip_x1b_q;
  reg        [                R_W-1:0] recip_x1c_q;
  reg        [                R_W-1:0] recip_x1d_q;
  reg        [                R_W-1:0] recip_d5_q;
  reg        [                R_W-1:0] recip_out_q;

  reg        [            MS_LZ_W-1:0] recip_lz_pipe_q    [2:MS_SQRD_RECIP_DEPTH-1];
  reg        [MS_SQRD_RECIP_DEPTH-1:0] recip_valid_q;
  reg        [              TAG_W-1:0] recip_tag_q        [0:MS_SQRD_RECIP_DEPTH-1];

  integer                              stage;

  // --------------------------------------------------------------------------
  // Floor and normalize
  // --------------------------------------------------------------------------
  always @(*) begin
    recip_floor = (in_r < FLOOR) ? FLOOR : in_r;
    recip_lz    = {MS_LZ_W{1'b0}};
    for (bit_index = 0; bit_index < R_W; bit_index = bit_index + 1) begin
      if (recip_floor[bit_index]) begin
        recip_lz = ~bit_index[MS_LZ_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    recip_d1_q  <= recip_floor << recip_lz;
    recip_lz1_q <= recip_lz;
  end

  // --------------------------------------------------------------------------
  // Seed table, round(2^24 / (2^15 + 512 i + 256))
  // --------------------------------------------------------------------------
  always @(*) begin
    case (recip_d1_q[SEED_INDEX_LSB+:SEED_INDEX_W])
      6'd0: recip_seed = 9'd508;
      6'd1: recip_seed = 9'd500;
      6'd2: recip_seed = 9'd493;
      6'd3: recip_seed = 9'd485;
      6'd4: recip_seed = 9'd478;
      6'd5: recip_seed = 9'd471;
      6'd6: recip_seed = 9'd465;
      6'd7: recip_seed = 9'd458;
      6'd8: recip_seed = 9'd452;
      6'd9: recip_seed = 9'd446;
      6'd10: recip_seed = 9'd440;
      6'd11: recip_seed = 9'd434;
      6'd12: recip_seed = 9'd428;
      6'd13: recip_seed = 9'd423;
      6'd14: recip_seed = 9'd417;
      6'd15: recip_seed = 9'd412;
      6'd16: recip_seed = 9'd407;
      6'd17: recip_seed = 9'd402;
      6'd18: recip_seed = 9'd397;
      6'd19: recip_seed = 9'd392;
      6'd20: recip_seed = 9'd388;
      6'd21: recip_seed = 9'd383;
      6'd22: recip_seed = 9'd379;
      6'd23: recip_seed = 9'd374;
      6'd24: recip_seed = 9'd370;
      6'd25: recip_seed = 9'd366;
      6'd26: recip_seed = 9'd362;
      6'd27: recip_seed = 9'd358;
      6'd28: recip_seed = 9'd354;
      6'd29: recip_seed = 9'd350;
      6'd30: recip_seed = 9'd347;
      6'd31: recip_seed = 9'd343;
      6'd32: recip_seed = 9'd340;
      6'd33: recip_seed = 9'd336;
      6'd34: recip_seed = 9'd333;
      6'd35: recip_seed = 9'd329;
      6'd36: recip_seed = 9'd326;
      6'd37: recip_seed = 9'd323;
      6'd38: recip_seed = 9'd320;
      6'd39: recip_seed = 9'd317;
      6'd40: recip_seed = 9'd314;
      6'd41: recip_seed = 9'd311;
      6'd42: recip_seed = 9'd308;
      6'd43: recip_seed = 9'd305;
      6'd44: recip_seed = 9'd302;
      6'd45: recip_seed = 9'd299;
      6'd46: recip_seed = 9'd297;
      6'd47: recip_seed = 9'd294;
      6'd48: recip_seed = 9'd291;
      6'd49: recip_seed = 9'd289;
      6'd50: recip_seed = 9'd286;
      6'd51: recip_seed = 9'd284;
      6'd52: recip_seed = 9'd281;
      6'd53: recip_seed = 9'd279;
      6'd54: recip_seed = 9'd277;
      6'd55: recip_seed = 9'd274;
      6'd56: recip_seed = 9'd272;
      6'd57: recip_seed = 9'd270;
      6'd58: recip_seed = 9'd267;
      6'd59: recip_seed = 9'd265;
      6'd60: recip_seed = 9'd263;
      6'd61: recip_seed = 9'd261;
      6'd62: recip_seed = 9'd259;
      6'd63: recip_seed = 9'd257;
      default: recip_seed = 9'd257;
    endcase
  end

  always @(posedge clk) begin
    recip_seed2_q <= recip_seed;
    recip_d2_q    <= recip_d1_q;
    recip_lz2_q   <= recip_lz1_q;
  end

  // --------------------------------------------------------------------------
  // x1 = T (2^17 - d T / 2^8) / 2^9
  // --------------------------------------------------------------------------
  // t1 lies within 546 of 2^16 for every d, so its low 11 bits, taken as
  // signed, are t1 - 2^16. T u1 is then formed as T 2^16 - T (t1 - 2^16),
  // which keeps the product at 9 by 11 bits and leaves the subtraction to
  // the next stage.
  assign recip_dt = recip_d2_q * recip_seed2_q;

  always @(posedge clk) begin
    recip_t1_q    <= recip_dt[8+:OFFSET_W];
    recip_d3_q    <= recip_d2_q;
    recip_seed3_q <= recip_seed2_q;
  end

  always @(posedge clk) begin
    recip_tw_q    <= $signed({1'b0, recip_seed3_q}) * $signed(recip_t1_q);
    recip_d4_q    <= recip_d3_q;
    recip_seed4_q <= recip_seed3_q;
  end

  assign recip_tu = {recip_seed4_q, {R_W{1'b0}}} -
                    {{(TU_W - TW_W) {recip_tw_q[TW_W-1]}}, recip_tw_q};

  always @(posedge clk) begin
    recip_x1_q <= recip_tu[9+:R_W];
  end

  // --------------------------------------------------------------------------
  // x2 = x1 (2^17 - d x1 / 2^15) / 2^16
  // --------------------------------------------------------------------------
  // The factor is split as 2^16 + delta, so x2 = x1 + x1 delta / 2^16. Delta
  // is 0 to 6 for every d and is held in 3 bits, the low bits of -t2.
  always @(posedge clk) begin
    recip_d5_q <= recip_d4_q;
  end

  assign recip_dx = recip_d5_q * recip_x1_q;

  always @(posedge clk) begin
    recip_t2_q  <= recip_dx[15+:DELTA_W];
    recip_x1b_q <= recip_x1_q;
  end

  always @(posedge clk) begin
    recip_delta_q <= {DELTA_W{1'b0}} - recip_t2_q;
    recip_x1c_q   <= recip_x1b_q;
  end

  assign recip_product = recip_x1c_q * recip_delta_q;

  always @(posedge clk) begin
    recip_correction_q <= recip_product[R_W+:DELTA_W];
    recip_x1d_q        <= recip_x1c_q;
  end

  assign recip_sum = {1'b0, recip_x1d_q} + {{(R_W + 1 - DELTA_W) {1'b0}}, recip_correction_q};

  always @(posedge clk) begin
    recip_out_q <= recip_sum[R_W] ? RECIP_MAX : recip_sum[R_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Valid, tag and lz
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_valid_q <= {MS_SQRD_RECIP_DEPTH{1'b0}};
    end else begin
      recip_valid_q <= {recip_valid_q[MS_SQRD_RECIP_DEPTH-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    recip_tag_q[0] <= in_tag;
    for (stage = 1; stage < MS_SQRD_RECIP_DEPTH; stage = stage + 1) begin
      recip_tag_q[stage] <= recip_tag_q[stage-1];
    end
    recip_lz_pipe_q[2] <= recip_lz2_q;
    for (stage = 3; stage < MS_SQRD_RECIP_DEPTH; stage = stage + 1) begin
      recip_lz_pipe_q[stage] <= recip_lz_pipe_q[stage-1];
    end
  end

  assign out_valid = recip_valid_q[MS_SQRD_RECIP_DEPTH-1];
  assign out_tag   = recip_tag_q[MS_SQRD_RECIP_DEPTH-1];
  assign out_recip = recip_out_q;
  assign out_lz    = recip_lz_pipe_q[MS_SQRD_RECIP_DEPTH-1];

endmodule
