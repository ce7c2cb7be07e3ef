// ============================================================================
// ms_rot_mac.v : Q^H y one layer per cycle and exponent
// ============================================================================

module ms_rot_mac (
    clk,
    rst_n,
    y_stage,
    y_load,
    y_shift,
    y_ports,
    y_data,
    q_load,
    q_layer,
    q_ports,
    q_data,
    exp_load,
    exp_value,
    out_y,
    out_levels
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire y_stage;
  input wire y_load;
  input wire [MS_BANK_SEL_W-1:0] y_shift;
  input wire [MS_ROT_PORTS_W-1:0] y_ports;
  input wire [MS_BANKS*MS_BANK_DW-1:0] y_data;
  input wire q_load;
  input wire [MS_ROT_LAYER_W-1:0] q_layer;
  input wire [MS_ROT_PORTS_W-1:0] q_ports;
  input wire [MS_QH_READ_W-1:0] q_data;
  input wire exp_load;
  input wire [MS_RR_EXP_W-1:0] exp_value;
  output wire [MS_MAX_LEVELS*MS_YP_W-1:0] out_y;
  output wire [MS_MAX_LEVELS*MS_YP_W-1:0] out_levels;

  // The first read of a vector (words 0 to 7) is staged when it leaves the
  // store, and the second read (words 8 to 15) joins it a cycle later, when
  // y is loaded. Each Q^H layer is staged for one cycle as well, so layer k
  // meets y in the cycle after the second read. The exponent is loaded once
  // per vector and sampled by each layer on its way into the a2 stage.
  localparam WORD_W = MS_BANK_DW;
  localparam READ_W = MS_BANKS * MS_BANK_DW;
  localparam Y_W = MS_MAX_PORTS * MS_BANK_DW;
  localparam OUT_W = MS_MAX_LEVELS * MS_YP_W;
  localparam [MS_RR_EXP_W-1:0] EXP_BIAS = 2;
  localparam PART_W = MS_SAMPLE_W;
  localparam PROD_W = 2 * PART_W;
  localparam ACC_W = MS_ACC_W;
  localparam ROUND_W = ACC_W + 1;
  localparam SHIFT_W = ACC_W + 2;
  localparam LOW1_W = PART_W + 2;
  localparam LOW2_W = PART_W + 3;
  localparam LOW3_W = PART_W + 4;
  localparam LOW4_W = PART_W + 5;
  localparam LOW_ACC_W = PART_W + 7;
  localparam HIGH1_W = PART_W + 1;
  localparam HIGH2_W = PART_W + 2;
  localparam HIGH3_W = PART_W + 3;
  localparam HIGH4_W = PART_W + 4;
  localparam HIGH_ACC_W = ROUND_W - PART_W;
  localparam signed [SHIFT_W-1:0] YP_MAX = (1 << (MS_YP_W - 1)) - 1;
  localparam signed [SHIFT_W-1:0] YP_MIN = -(1 << (MS_YP_W - 1));

  // --------------------------------------------------------------------------
  // Vector words
  // --------------------------------------------------------------------------
  // Word m of the vector sits in bank (shift + m) mod 8 of the first read for
  // m below 8 and of the second read for m from 8. Ports at or above M hold
  // words of the next vector and are cleared.
  // y and Q^H are each held twice, one copy for the rr and ii products and
  // one for the ri and ir products, so that every register bit drives one
  // multiplier. keep stops synthesis from joining the copies.
  reg  [  READ_W-1:0] mac_y_first_q;
  (* keep *)
  reg  [     Y_W-1:0] mac_y_q;
  (* keep *)
  reg  [     Y_W-1:0] mac_y_cross_q;
  wire [2*READ_W-1:0] mac_first_double;
  wire [2*READ_W-1:0] mac_second_double;
  wire [     Y_W-1:0] mac_y_rotated;
  wire [     Y_W-1:0] mac_y_aligned;

  always @(posedge clk) begin
    if (y_stage) begin
      mac_y_first_q <= y_data;
    end
  end

  assign mac_first_double = {mac_y_first_q, mac_y_first_q};
  assign mac_second_double = {y_data, y_data};
  assign mac_y_rotated = {
    mac_second_double[y_shift*WORD_W+:READ_W], mac_first_double[y_shift*WORD_W+:READ_W]
  };

  genvar port;
  generate
    for (port = 0; port < MS_MAX_PORTS; port = port + 1) begin : g_align
      localparam [MS_ROT_PORTS_W-1:0] PORT_ID = port;
      assign mac_y_aligned[port*WORD_W+:WORD_W] = (PORT_ID < y_ports) ?
          mac_y_rotated[port*WORD_W+:WORD_W] : {WORD_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (y_load) begin
      mac_y_q       <= mac_y_aligned;
      mac_y_cross_q <= mac_y_aligned;
    end
  end

  // A reloaded vector's y' record, level l in the low bits of word l
  generate
    for (port = 0; port < MS_MAX_LEVELS; port = port + 1) begin : g_levels
      assign out_levels[port*MS_YP_W+:MS_YP_W] = mac_y_q[port*WORD_W+:MS_YP_W];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Layer control
  // --------------------------------------------------------------------------
  // Stage names follow the register they qualify: s (staged Q^H row), q,
  // p (products), a1 to a4 (adder tree), acc, rnd (rounded).
  reg                      mac_valid_s;
  reg                      mac_valid_q;
  reg                      mac_valid_p;
  reg                      mac_valid_a1;
  reg                      mac_valid_a2;
  reg                      mac_valid_a3;
  reg                      mac_valid_a4;
  reg                      mac_valid_acc;
  reg                      mac_valid_rnd;
  reg [MS_ROT_LAYER_W-1:0] mac_layer_s;
  reg [MS_ROT_LAYER_W-1:0] mac_layer_q;
  reg [MS_ROT_LAYER_W-1:0] mac_layer_p;
  reg [MS_ROT_LAYER_W-1:0] mac_layer_a1;
  reg [MS_ROT_LAYER_W-1:0] mac_layer_a2;
  reg [MS_ROT_LAYER_W-1:0] mac_layer_a3;
  reg [MS_ROT_LAYER_W-1:0] mac_layer_a4;
  reg [MS_ROT_LAYER_W-1:0] mac_layer_acc;
  reg [MS_ROT_LAYER_W-1:0] mac_layer_rnd;
  reg [   MS_RR_EXP_W-1:0] mac_exp_q;
  reg [   MS_RR_EXP_W-1:0] mac_exp_a2;
  reg [   MS_RR_EXP_W-1:0] mac_exp_a3;
  reg [   MS_RR_EXP_W-1:0] mac_exp_a4;
  reg [   MS_RR_EXP_W-1:0] mac_exp_acc;
  reg [   MS_RR_EXP_W-1:0] mac_exp_rnd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_valid_s   <= 1'b0;
      mac_valid_q   <= 1'b0;
      mac_valid_p   <= 1'b0;
      mac_valid_a1  <= 1'b0;
      mac_valid_a2  <= 1'b0;
      mac_valid_a3  <= 1'b0;
      mac_valid_a4  <= 1'b0;
      mac_valid_acc <= 1'b0;
      mac_valid_rnd <= 1'b0;
    end else begin
      mac_valid_s   <= q_load;
      mac_valid_q   <= mac_valid_s;
      mac_valid_p   <= mac_valid_q;
      mac_valid_a1  <= mac_valid_p;
      mac_valid_a2  <= mac_valid_a1;
      mac_valid_a3  <= mac_valid_a2;
      mac_valid_a4  <= mac_valid_a3;
      mac_valid_acc <= mac_valid_a4;
      mac_valid_rnd <= mac_valid_acc;
    end
  end

  always @(posedge clk) begin
    if (q_load) begin
      mac_layer_s <= q_layer;
    end
    if (mac_valid_s) begin
      mac_layer_q <= mac_layer_s;
    end
    if (mac_valid_q) begin
      mac_layer_p <= mac_layer_q;
    end
    if (mac_valid_p) begin
      mac_layer_a1 <= mac_layer_p;
    end
    if (mac_valid_a1) begin
      mac_layer_a2 <= mac_layer_a1;
      mac_exp_a2   <= mac_exp_q;
    end
    if (mac_valid_a2) begin
      mac_layer_a3 <= mac_layer_a2;
      mac_exp_a3   <= mac_exp_a2;
    end
    if (mac_valid_a3) begin
      mac_layer_a4 <= mac_layer_a3;
      mac_exp_a4   <= mac_exp_a3;
    end
    if (mac_valid_a4) begin
      mac_layer_acc <= mac_layer_a4;
      mac_exp_acc   <= mac_exp_a4;
    end
    if (mac_valid_acc) begin
      mac_layer_rnd <= mac_layer_acc;
      mac_exp_rnd   <= mac_exp_acc;
    end
    if (exp_load) begin
      mac_exp_q <= exp_value;
    end
  end

  // --------------------------------------------------------------------------
  // Products and adder tree
  // --------------------------------------------------------------------------
  // Each product is split at bit 16 into an unsigned low half and a signed
  // high half, and the halves are summed in two trees, so that no add is
  // wider than 23 bits. The rounding term joins the last level and the
  // halves are joined in the rnd stage, which gives acc + round exactly.
  reg  [MS_QH_READ_W-1:0] mac_q_s;
  (* keep *)
  reg  [MS_QH_READ_W-1:0] mac_q_q;
  (* keep *)
  reg  [MS_QH_READ_W-1:0] mac_q_cross_q;
  reg  [   64*PROD_W-1:0] mac_prod_p;
  reg  [   32*LOW1_W-1:0] mac_low_a1;
  reg  [  32*HIGH1_W-1:0] mac_high_a1;
  reg  [   16*LOW2_W-1:0] mac_low_a2;
  reg  [  16*HIGH2_W-1:0] mac_high_a2;
  reg  [    8*LOW3_W-1:0] mac_low_a3;
  reg  [   8*HIGH3_W-1:0] mac_high_a3;
  reg  [    4*LOW4_W-1:0] mac_low_a4;
  reg  [   4*HIGH4_W-1:0] mac_high_a4;
  reg  [     ROUND_W-1:0] mac_round_a4;
  reg  [   LOW_ACC_W-1:0] mac_real_low_acc;
  reg  [   LOW_ACC_W-1:0] mac_imag_low_acc;
  reg  [  HIGH_ACC_W-1:0] mac_real_high_acc;
  reg  [  HIGH_ACC_W-1:0] mac_imag_high_acc;

  // Ports at or above M are cleared in Q^H as well, because a part read
  // alone leaves the other part's data register as it was and a store row
  // may hold unwritten words there
  wire [MS_QH_READ_W-1:0] mac_q_aligned;

  generate
    for (port = 0; port < MS_MAX_PORTS; port = port + 1) begin : g_q_align
      localparam [MS_ROT_PORTS_W-1:0] PORT_ID = port;
      assign mac_q_aligned[port*WORD_W+:WORD_W] = (PORT_ID < q_ports) ?
          q_data[port*WORD_W+:WORD_W] : {WORD_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (q_load) begin
      mac_q_s <= mac_q_aligned;
    end
    if (mac_valid_s) begin
      mac_q_q       <= mac_q_s;
      mac_q_cross_q <= mac_q_s;
    end
  end

  genvar index;
  genvar part;
  generate
    for (index = 0; index < MS_MAX_PORTS; index = index + 1) begin : g_port
      wire signed [PART_W-1:0] q_real;
      wire signed [PART_W-1:0] q_imag;
      wire signed [PART_W-1:0] y_real;
      wire signed [PART_W-1:0] y_imag;
      wire signed [PART_W-1:0] q_cross_real;
      wire signed [PART_W-1:0] q_cross_imag;
      wire signed [PART_W-1:0] y_cross_real;
      wire signed [PART_W-1:0] y_cross_imag;
      wire signed [PROD_W-1:0] prod_rr;
      wire signed [PROD_W-1:0] prod_ii;
      wire signed [PROD_W-1:0] prod_ri;
      wire signed [PROD_W-1:0] prod_ir;

      assign q_real = $signed(mac_q_q[index*WORD_W+:PART_W]);
      assign q_imag = $signed(mac_q_q[index*WORD_W+PART_W+:PART_W]);
      assign y_real = $signed(mac_y_q[index*WORD_W+:PART_W]);
      assign y_imag = $signed(mac_y_q[index*WORD_W+PART_W+:PART_W]);
      assign q_cross_real = $signed(mac_q_cross_q[index*WORD_W+:PART_W]);
      assign q_cross_imag = $signed(mac_q_cross_q[index*WORD_W+PART_W+:PART_W]);
      assign y_cross_real = $signed(mac_y_cross_q[index*WORD_W+:PART_W]);
      assign y_cross_imag = $signed(mac_y_cross_q[index*WORD_W+PART_W+:PART_W]);

      // One 16x16 multiply per product
      assign prod_rr = q_real * y_real;
      assign prod_ii = q_imag * y_imag;
      assign prod_ri = q_cross_real * y_cross_imag;
      assign prod_ir = q_cross_imag * y_cross_real;

      // The product registers load in every cycle, because a load enable
      // on them would lengthen the multiply stage, the slowest of the unit.
      // Only mac_valid_p qualifies them.
      always @(posedge clk) begin
        mac_prod_p[(4*index+0)*PROD_W+:PROD_W] <= $unsigned(prod_rr);
        mac_prod_p[(4*index+1)*PROD_W+:PROD_W] <= $unsigned(prod_ii);
        mac_prod_p[(4*index+2)*PROD_W+:PROD_W] <= $unsigned(prod_ri);
        mac_prod_p[(4*index+3)*PROD_W+:PROD_W] <= $unsigned(prod_ir);
      end

      // Complex product: re = rr - ii, im = ri + ir, per half
      wire [PART_W-1:0] rr_low = mac_prod_p[(4*index+0)*PROD_W+:PART_W];
      wire [PART_W-1:0] ii_low = mac_prod_p[(4*index+1)*PROD_W+:PART_W];
      wire [PART_W-1:0] ri_low = mac_prod_p[(4*index+2)*PROD_W+:PART_W];
      wire [PART_W-1:0] ir_low = mac_prod_p[(4*index+3)*PROD_W+:PART_W];
      wire [PART_W-1:0] rr_high = mac_prod_p[(4*index+0)*PROD_W+PART_W+:PART_W];
      wire [PART_W-1:0] ii_high = mac_prod_p[(4*index+1)*PROD_W+PART_W+:PART_W];
      wire [PART_W-1:0] ri_high = mac_prod_p[(4*index+2)*PROD_W+PART_W+:PART_W];
      wire [PART_W-1:0] ir_high = mac_prod_p[(4*index+3)*PROD_W+PART_W+:PART_W];

      always @(posedge clk) begin
        if (mac_valid_p) begin
          mac_low_a1[(2*index+0)*LOW1_W+:LOW1_W] <= {2'b00, rr_low} - {2'b00, ii_low};
          mac_low_a1[(2*index+1)*LOW1_W+:LOW1_W] <= {2'b00, ri_low} + {2'b00, ir_low};
          mac_high_a1[(2*index+0)*HIGH1_W+:HIGH1_W] <= {rr_high[PART_W-1], rr_high} -
                                                       {ii_high[PART_W-1], ii_high};
          mac_high_a1[(2*index+1)*HIGH1_W+:HIGH1_W] <= {ri_high[PART_W-1], ri_high} +
                                                       {ir_high[PART_W-1], ir_high};
        end
      end
    end

    // Pairs of ports, part 0 real and part 1 imaginary
    for (index = 0; index < 8; index = index + 1) begin : g_pair
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [ LOW1_W-1:0] low_even = mac_low_a1[(4*index+part)*LOW1_W+:LOW1_W];
        wire [ LOW1_W-1:0] low_odd = mac_low_a1[(4*index+2+part)*LOW1_W+:LOW1_W];
        wire [HIGH1_W-1:0] high_even = mac_high_a1[(4*index+part)*HIGH1_W+:HIGH1_W];
        wire [HIGH1_W-1:0] high_odd = mac_high_a1[(4*index+2+part)*HIGH1_W+:HIGH1_W];

        always @(posedge clk) begin
          if (mac_valid_a1) begin
            mac_low_a2[(2*index+part)*LOW2_W+:LOW2_W] <= {low_even[LOW1_W-1], low_even} +
                                                         {low_odd[LOW1_W-1], low_odd};
            mac_high_a2[(2*index+part)*HIGH2_W+:HIGH2_W] <= {high_even[HIGH1_W-1], high_even} +
                                                            {high_odd[HIGH1_W-1], high_odd};
          end
        end
      end
    end

    for (index = 0; index < 4; index = index + 1) begin : g_quad
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [ LOW2_W-1:0] low_even = mac_low_a2[(4*index+part)*LOW2_W+:LOW2_W];
        wire [ LOW2_W-1:0] low_odd = mac_low_a2[(4*index+2+part)*LOW2_W+:LOW2_W];
        wire [HIGH2_W-1:0] high_even = mac_high_a2[(4*index+part)*HIGH2_W+:HIGH2_W];
        wire [HIGH2_W-1:0] high_odd = mac_high_a2[(4*index+2+part)*HIGH2_W+:HIGH2_W];

        always @(posedge clk) begin
          if (mac_valid_a2) begin
            mac_low_a3[(2*index+part)*LOW3_W+:LOW3_W] <= {low_even[LOW2_W-1], low_even} +
                                                         {low_odd[LOW2_W-1], low_odd};
            mac_high_a3[(2*index+part)*HIGH3_W+:HIGH3_W] <= {high_even[HIGH2_W-1], high_even} +
                                                            {high_odd[HIGH2_W-1], high_odd};
          end
        end
      end
    end

    for (index = 0; index < 2; index = index + 1) begin : g_octet
      for (part = 0; part < 2; part = part + 1) begin : g_part
        wire [ LOW3_W-1:0] low_even = mac_low_a3[(4*index+part)*LOW3_W+:LOW3_W];
        wire [ LOW3_W-1:0] low_odd = mac_low_a3[(4*index+2+part)*LOW3_W+:LOW3_W];
        wire [HIGH3_W-1:0] high_even = mac_high_a3[(4*index+part)*HIGH3_W+:HIGH3_W];
        wire [HIGH3_W-1:0] high_odd = mac_high_a3[(4*index+2+part)*HIGH3_W+:HIGH3_W];

        always @(posedge clk) begin
          if (mac_valid_a3) begin
            mac_low_a4[(2*index+part)*LOW4_W+:LOW4_W] <= {low_even[LOW3_W-1], low_even} +
                                                         {low_odd[LOW3_W-1], low_odd};
            mac_high_a4[(2*index+part)*HIGH4_W+:HIGH4_W] <= {high_even[HIGH3_W-1], high_even} +
                                                            {high_odd[HIGH3_W-1], high_odd};
          end
        end
      end
    end
  endgenerate

  // Rounding term of rnd(acc, s - 2), taken with the a4 sums
  wire                   mac_exp_right;
  wire [MS_RR_EXP_W-1:0] mac_exp_shift;
  wire [    ROUND_W-1:0] mac_round;

  assign mac_exp_right = mac_exp_a3 >= EXP_BIAS;
  assign mac_exp_shift = mac_exp_a3 - EXP_BIAS;
  assign mac_round = (mac_exp_right && mac_exp_shift != {MS_RR_EXP_W{1'b0}}) ?
      ({{(ROUND_W - 1) {1'b0}}, 1'b1} << (mac_exp_shift - 1'b1)) : {ROUND_W{1'b0}};

  always @(posedge clk) begin
    if (mac_valid_a3) begin
      mac_round_a4 <= mac_round;
    end
  end

  // Last level, with the rounding term split over the two halves
  function [LOW_ACC_W-1:0] mac_low_extend;
    input [LOW4_W-1:0] value;
    begin
      mac_low_extend = {{(LOW_ACC_W - LOW4_W) {value[LOW4_W-1]}}, value};
    end
  endfunction

  function [HIGH_ACC_W-1:0] mac_high_extend;
    input [HIGH4_W-1:0] value;
    begin
      mac_high_extend = {{(HIGH_ACC_W - HIGH4_W) {value[HIGH4_W-1]}}, value};
    end
  endfunction

  wire [ LOW_ACC_W-1:0] mac_real_low_0 = mac_low_extend(mac_low_a4[0*LOW4_W+:LOW4_W]);
  wire [ LOW_ACC_W-1:0] mac_imag_low_0 = mac_low_extend(mac_low_a4[1*LOW4_W+:LOW4_W]);
  wire [ LOW_ACC_W-1:0] mac_real_low_1 = mac_low_extend(mac_low_a4[2*LOW4_W+:LOW4_W]);
  wire [ LOW_ACC_W-1:0] mac_imag_low_1 = mac_low_extend(mac_low_a4[3*LOW4_W+:LOW4_W]);
  wire [HIGH_ACC_W-1:0] mac_real_high_0 = mac_high_extend(mac_high_a4[0*HIGH4_W+:HIGH4_W]);
  wire [HIGH_ACC_W-1:0] mac_imag_high_0 = mac_high_extend(mac_high_a4[1*HIGH4_W+:HIGH4_W]);
  wire [HIGH_ACC_W-1:0] mac_real_high_1 = mac_high_extend(mac_high_a4[2*HIGH4_W+:HIGH4_W]);
  wire [HIGH_ACC_W-1:0] mac_imag_high_1 = mac_high_extend(mac_high_a4[3*HIGH4_W+:HIGH4_W]);
  wire [ LOW_ACC_W-1:0] mac_round_low = {{(LOW_ACC_W - PART_W) {1'b0}}, mac_round_a4[PART_W-1:0]};
  wire [HIGH_ACC_W-1:0] mac_round_high = mac_round_a4[ROUND_W-1:PART_W];

  always @(posedge clk) begin
    if (mac_valid_a4) begin
      mac_real_low_acc  <= mac_real_low_0 + mac_real_low_1 + mac_round_low;
      mac_imag_low_acc  <= mac_imag_low_0 + mac_imag_low_1 + mac_round_low;
      mac_real_high_acc <= mac_real_high_0 + mac_real_high_1 + mac_round_high;
      mac_imag_high_acc <= mac_imag_high_0 + mac_imag_high_1 + mac_round_high;
    end
  end

  // --------------------------------------------------------------------------
  // Block exponent
  // --------------------------------------------------------------------------
  // y' = sat20(rnd(acc, s - 2)) for s >= 2, else sat20(acc << (2 - s)). The
  // carry of the low half goes into the high half here.
  reg signed [ROUND_W-1:0] mac_rnd_real;
  reg signed [ROUND_W-1:0] mac_rnd_imag;

  wire [HIGH_ACC_W-1:0] mac_real_carry = {
    {(HIGH_ACC_W - LOW_ACC_W + PART_W) {mac_real_low_acc[LOW_ACC_W-1]}},
    mac_real_low_acc[LOW_ACC_W-1:PART_W]
  };
  wire [HIGH_ACC_W-1:0] mac_imag_carry = {
    {(HIGH_ACC_W - LOW_ACC_W + PART_W) {mac_imag_low_acc[LOW_ACC_W-1]}},
    mac_imag_low_acc[LOW_ACC_W-1:PART_W]
  };

  always @(posedge clk) begin
    if (mac_valid_acc) begin
      mac_rnd_real <= $signed({mac_real_high_acc + mac_real_carry, mac_real_low_acc[PART_W-1:0]});
      mac_rnd_imag <= $signed({mac_imag_high_acc + mac_imag_carry, mac_imag_low_acc[PART_W-1:0]});
    end
  end

  function [MS_YP_W-1:0] mac_scale;
    input signed [ROUND_W-1:0] value;
    input [MS_RR_EXP_W-1:0] exponent;
    reg signed [SHIFT_W-1:0] wide;
    reg signed [SHIFT_W-1:0] scaled;
    begin
      wide = $signed({value[ROUND_W-1], value});
      if (exponent >= EXP_BIAS) begin
        scaled = wide >>> (exponent - EXP_BIAS);
      end else begin
        scaled = wide <<< (EXP_BIAS - exponent);
      end
      if (scaled > YP_MAX) begin
        mac_scale = YP_MAX[MS_YP_W-1:0];
      end else if (scaled < YP_MIN) begin
        mac_scale = YP_MIN[MS_YP_W-1:0];
      end else begin
        mac_scale = scaled[MS_YP_W-1:0];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Collect
  // --------------------------------------------------------------------------
  // Level 2k + 1 takes Re y'_k and level 2k takes Im y'_k. The launch clears
  // the levels of layers at or above N.
  reg  [  OUT_W-1:0] mac_collect;
  wire [MS_YP_W-1:0] mac_y_real;
  wire [MS_YP_W-1:0] mac_y_imag;

  assign mac_y_real = mac_scale(mac_rnd_real, mac_exp_rnd);
  assign mac_y_imag = mac_scale(mac_rnd_imag, mac_exp_rnd);

  genvar layer;
  generate
    for (layer = 0; layer < MS_MAX_LAYERS; layer = layer + 1) begin : g_collect
      localparam [MS_ROT_LAYER_W-1:0] LAYER_ID = layer;

      always @(posedge clk) begin
        if (mac_valid_rnd && mac_layer_rnd == LAYER_ID) begin
          mac_collect[(2*layer+1)*MS_YP_W+:MS_YP_W] <= mac_y_real;
          mac_collect[(2*layer)*MS_YP_W+:MS_YP_W]   <= mac_y_imag;
        end
      end
    end
  endgenerate

  assign out_y = mac_collect;

endmodule
