// ============================================================================
// ms_rot_mac.v : Q^H y one layer per cycle and exponent
// ============================================================================

module ms_rot_mac (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         y_load,
    input  wire [  2:0] y_shift,
    input  wire [  3:0] y_ports,
    input  wire [255:0] y_data,
    input  wire         q_load,
    input  wire [  1:0] q_layer,
    input  wire [  2:0] q_layers,
    input  wire [255:0] q_data,
    input  wire         exp_load,
    input  wire [  4:0] exp_value,
    output wire [159:0] out_y
);

  `include "ms_defs.vh"

  // y is loaded in the cycle its words leave the vector store and is used by
  // the products of the four layers in the next four cycles. Layer k of Q^H
  // arrives in the cycle after its read and reaches the collect register
  // MAC_DEPTH cycles later. The exponent is loaded once per vector before
  // the first layer needs it.
  localparam WORD_W = MS_BANK_DW;
  localparam PART_W = MS_SAMPLE_W;
  localparam PROD_W = 2 * PART_W;
  localparam SUM1_W = PROD_W + 1;
  localparam SUM2_W = PROD_W + 2;
  localparam SUM3_W = PROD_W + 3;
  localparam ACC_W = MS_ACC_W;
  localparam ROUND_W = ACC_W + 1;
  localparam SHIFT_W = ACC_W + 2;
  localparam signed [SHIFT_W-1:0] YP_MAX = (1 << (MS_YP_W - 1)) - 1;
  localparam signed [SHIFT_W-1:0] YP_MIN = -(1 << (MS_YP_W - 1));

  // --------------------------------------------------------------------------
  // Vector words
  // --------------------------------------------------------------------------
  // Word m of the vector sits in bank (shift + m) mod 8. Ports at or above
  // M read words of the next vector and are cleared.
  reg  [255:0] mac_y_q;
  wire [511:0] mac_y_double;
  wire [255:0] mac_y_rotated;
  wire [255:0] mac_y_aligned;

  assign mac_y_double  = {y_data, y_data};
  assign mac_y_rotated = mac_y_double[{1'b0, y_shift, 5'd0}+:256];

  genvar port;
  generate
    for (port = 0; port < MS_MAX_PORTS; port = port + 1) begin : g_align
      localparam [3:0] PORT_ID = port;
      assign mac_y_aligned[port*WORD_W+:WORD_W] = (PORT_ID < y_ports) ? mac_y_rotated[port*WORD_W+:WORD_W]
                                                                       : {WORD_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (y_load) begin
      mac_y_q <= mac_y_aligned;
    end
  end

  // --------------------------------------------------------------------------
  // Layer control
  // --------------------------------------------------------------------------
  // Stage names follow the register they qualify: q (Q^H row), p (products),
  // a1 to a3 (adder tree), acc, rnd (rounded).
  reg       mac_valid_q;
  reg       mac_valid_p;
  reg       mac_valid_a1;
  reg       mac_valid_a2;
  reg       mac_valid_a3;
  reg       mac_valid_acc;
  reg       mac_valid_rnd;
  reg [1:0] mac_layer_q;
  reg [1:0] mac_layer_p;
  reg [1:0] mac_layer_a1;
  reg [1:0] mac_layer_a2;
  reg [1:0] mac_layer_a3;
  reg [1:0] mac_layer_acc;
  reg [1:0] mac_layer_rnd;
  reg       mac_used_q;
  reg       mac_used_p;
  reg       mac_used_a1;
  reg       mac_used_a2;
  reg       mac_used_a3;
  reg       mac_used_acc;
  reg       mac_used_rnd;
  reg [4:0] mac_exp_q;
  reg [4:0] mac_exp_a3;
  reg [4:0] mac_exp_acc;
  reg [4:0] mac_exp_rnd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_valid_q   <= 1'b0;
      mac_valid_p   <= 1'b0;
      mac_valid_a1  <= 1'b0;
      mac_valid_a2  <= 1'b0;
      mac_valid_a3  <= 1'b0;
      mac_valid_acc <= 1'b0;
      mac_valid_rnd <= 1'b0;
    end else begin
      mac_valid_q   <= q_load;
      mac_valid_p   <= mac_valid_q;
      mac_valid_a1  <= mac_valid_p;
      mac_valid_a2  <= mac_valid_a1;
      mac_valid_a3  <= mac_valid_a2;
      mac_valid_acc <= mac_valid_a3;
      mac_valid_rnd <= mac_valid_acc;
    end
  end

  always @(posedge clk) begin
    if (q_load) begin
      mac_layer_q <= q_layer;
      mac_used_q  <= {1'b0, q_layer} < q_layers;
    end
    if (mac_valid_q) begin
      mac_layer_p <= mac_layer_q;
      mac_used_p  <= mac_used_q;
    end
    if (mac_valid_p) begin
      mac_layer_a1 <= mac_layer_p;
      mac_used_a1  <= mac_used_p;
    end
    if (mac_valid_a1) begin
      mac_layer_a2 <= mac_layer_a1;
      mac_used_a2  <= mac_used_a1;
    end
    if (mac_valid_a2) begin
      mac_layer_a3 <= mac_layer_a2;
      mac_used_a3  <= mac_used_a2;
      mac_exp_a3   <= mac_exp_q;
    end
    if (mac_valid_a3) begin
      mac_layer_acc <= mac_layer_a3;
      mac_used_acc  <= mac_used_a3;
      mac_exp_acc   <= mac_exp_a3;
    end
    if (mac_valid_acc) begin
      mac_layer_rnd <= mac_layer_acc;
      mac_used_rnd  <= mac_used_acc;
      mac_exp_rnd   <= mac_exp_acc;
    end
    if (exp_load) begin
      mac_exp_q <= exp_value;
    end
  end

  // --------------------------------------------------------------------------
  // Products and adder tree
  // --------------------------------------------------------------------------
  reg        [        255:0] mac_q_q;
  reg        [32*PROD_W-1:0] mac_prod_p;
  reg        [16*SUM1_W-1:0] mac_sum_a1;
  reg        [ 8*SUM2_W-1:0] mac_sum_a2;
  reg        [ 4*SUM3_W-1:0] mac_sum_a3;
  reg signed [    ACC_W-1:0] mac_acc_real;
  reg signed [    ACC_W-1:0] mac_acc_imag;

  always @(posedge clk) begin
    if (q_load) begin
      mac_q_q <= q_data;
    end
  end

  genvar index;
  generate
    for (index = 0; index < MS_MAX_PORTS; index = index + 1) begin : g_port
      wire signed [PART_W-1:0] q_real;
      wire signed [PART_W-1:0] q_imag;
      wire signed [PART_W-1:0] y_real;
      wire signed [PART_W-1:0] y_imag;
      wire signed [PROD_W-1:0] prod_rr;
      wire signed [PROD_W-1:0] prod_ii;
      wire signed [PROD_W-1:0] prod_ri;
      wire signed [PROD_W-1:0] prod_ir;

      assign q_real  = $signed(mac_q_q[index*WORD_W+:PART_W]);
      assign q_imag  = $signed(mac_q_q[index*WORD_W+PART_W+:PART_W]);
      assign y_real  = $signed(mac_y_q[index*WORD_W+:PART_W]);
      assign y_imag  = $signed(mac_y_q[index*WORD_W+PART_W+:PART_W]);

      // One 16x16 multiply per product
      assign prod_rr = q_real * y_real;
      assign prod_ii = q_imag * y_imag;
      assign prod_ri = q_real * y_imag;
      assign prod_ir = q_imag * y_real;

      always @(posedge clk) begin
        if (mac_valid_q) begin
          mac_prod_p[(4*index+0)*PROD_W+:PROD_W] <= $unsigned(prod_rr);
          mac_prod_p[(4*index+1)*PROD_W+:PROD_W] <= $unsigned(prod_ii);
          mac_prod_p[(4*index+2)*PROD_W+:PROD_W] <= $unsigned(prod_ri);
          mac_prod_p[(4*index+3)*PROD_W+:PROD_W] <= $unsigned(prod_ir);
        end
      end

      // Complex product: re = rr - ii, im = ri + ir
      wire signed [PROD_W-1:0] p_rr = $signed(mac_prod_p[(4*index+0)*PROD_W+:PROD_W]);
      wire signed [PROD_W-1:0] p_ii = $signed(mac_prod_p[(4*index+1)*PROD_W+:PROD_W]);
      wire signed [PROD_W-1:0] p_ri = $signed(mac_prod_p[(4*index+2)*PROD_W+:PROD_W]);
      wire signed [PROD_W-1:0] p_ir = $signed(mac_prod_p[(4*index+3)*PROD_W+:PROD_W]);

      always @(posedge clk) begin
        if (mac_valid_p) begin
          mac_sum_a1[(2*index+0)*SUM1_W+:SUM1_W] <= {p_rr[PROD_W-1], p_rr} - {p_ii[PROD_W-1], p_ii};
          mac_sum_a1[(2*index+1)*SUM1_W+:SUM1_W] <= {p_ri[PROD_W-1], p_ri} + {p_ir[PROD_W-1], p_ir};
        end
      end
    end

    // Pairs of ports, real and imaginary kept apart
    for (index = 0; index < 4; index = index + 1) begin : g_pair
      wire signed [SUM1_W-1:0] real_even = $signed(mac_sum_a1[(4*index+0)*SUM1_W+:SUM1_W]);
      wire signed [SUM1_W-1:0] imag_even = $signed(mac_sum_a1[(4*index+1)*SUM1_W+:SUM1_W]);
      wire signed [SUM1_W-1:0] real_odd = $signed(mac_sum_a1[(4*index+2)*SUM1_W+:SUM1_W]);
      wire signed [SUM1_W-1:0] imag_odd = $signed(mac_sum_a1[(4*index+3)*SUM1_W+:SUM1_W]);

      always @(posedge clk) begin
        if (mac_valid_a1) begin
          mac_sum_a2[(2*index+0)*SUM2_W+:SUM2_W] <= {real_even[SUM1_W-1], real_even}
                                                   + {real_odd[SUM1_W-1], real_odd};
          mac_sum_a2[(2*index+1)*SUM2_W+:SUM2_W] <= {imag_even[SUM1_W-1], imag_even}
                                                   + {imag_odd[SUM1_W-1], imag_odd};
        end
      end
    end

    for (index = 0; index < 2; index = index + 1) begin : g_quad
      wire signed [SUM2_W-1:0] real_even = $signed(mac_sum_a2[(4*index+0)*SUM2_W+:SUM2_W]);
      wire signed [SUM2_W-1:0] imag_even = $signed(mac_sum_a2[(4*index+1)*SUM2_W+:SUM2_W]);
      wire signed [SUM2_W-1:0] real_odd = $signed(mac_sum_a2[(4*index+2)*SUM2_W+:SUM2_W]);
      wire signed [SUM2_W-1:0] imag_odd = $signed(mac_sum_a2[(4*index+3)*SUM2_W+:SUM2_W]);

      always @(posedge clk) begin
        if (mac_valid_a2) begin
          mac_sum_a3[(2*index+0)*SUM3_W+:SUM3_W] <= {real_even[SUM2_W-1], real_even}
                                                   + {real_odd[SUM2_W-1], real_odd};
          mac_sum_a3[(2*index+1)*SUM3_W+:SUM3_W] <= {imag_even[SUM2_W-1], imag_even}
                                                   + {imag_odd[SUM2_W-1], imag_odd};
        end
      end
    end
  endgenerate

  wire signed [SUM3_W-1:0] mac_real_low = $signed(mac_sum_a3[0*SUM3_W+:SUM3_W]);
  wire signed [SUM3_W-1:0] mac_imag_low = $signed(mac_sum_a3[1*SUM3_W+:SUM3_W]);
  wire signed [SUM3_W-1:0] mac_real_high = $signed(mac_sum_a3[2*SUM3_W+:SUM3_W]);
  wire signed [SUM3_W-1:0] mac_imag_high = $signed(mac_sum_a3[3*SUM3_W+:SUM3_W]);

  always @(posedge clk) begin
    if (mac_valid_a3) begin
      mac_acc_real <= $signed(
          {mac_real_low[SUM3_W-1], mac_real_low}
      ) + $signed(
          {mac_real_high[SUM3_W-1], mac_real_high}
      );
      mac_acc_imag <= $signed(
          {mac_imag_low[SUM3_W-1], mac_imag_low}
      ) + $signed(
          {mac_imag_high[SUM3_W-1], mac_imag_high}
      );
    end
  end

  // --------------------------------------------------------------------------
  // Block exponent
  // --------------------------------------------------------------------------
  // y' = sat20(rnd(acc, s - 2)) for s >= 2, else sat20(acc << (2 - s))
  reg signed [ROUND_W-1:0] mac_rnd_real;
  reg signed [ROUND_W-1:0] mac_rnd_imag;
  wire                     mac_exp_right;
  wire       [        4:0] mac_exp_shift;
  wire       [ROUND_W-1:0] mac_round;

  assign mac_exp_right = mac_exp_acc >= 5'd2;
  assign mac_exp_shift = mac_exp_acc - 5'd2;
  assign mac_round = (mac_exp_right && mac_exp_shift != 5'd0) ?
      ({{(ROUND_W - 1) {1'b0}}, 1'b1} << (mac_exp_shift - 5'd1)) : {ROUND_W{1'b0}};

  always @(posedge clk) begin
    if (mac_valid_acc) begin
      mac_rnd_real <= $signed({mac_acc_real[ACC_W-1], mac_acc_real}) + $signed(mac_round);
      mac_rnd_imag <= $signed({mac_acc_imag[ACC_W-1], mac_acc_imag}) + $signed(mac_round);
    end
  end

  function [MS_YP_W-1:0] mac_scale;
    input signed [ROUND_W-1:0] value;
    input [4:0] exponent;
    reg signed [SHIFT_W-1:0] wide;
    reg signed [SHIFT_W-1:0] scaled;
    begin
      wide = $signed({value[ROUND_W-1], value});
      if (exponent >= 5'd2) begin
        scaled = wide >>> (exponent - 5'd2);
      end else begin
        scaled = wide <<< (5'd2 - exponent);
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
  // Level 2k + 1 takes Re y'_k and level 2k takes Im y'_k. Layers at or
  // above N are written as zero.
  reg [159:0] mac_collect;
  wire [MS_YP_W-1:0] mac_y_real;
  wire [MS_YP_W-1:0] mac_y_imag;

  assign mac_y_real = mac_used_rnd ? mac_scale(mac_rnd_real, mac_exp_rnd) : {MS_YP_W{1'b0}};
  assign mac_y_imag = mac_used_rnd ? mac_scale(mac_rnd_imag, mac_exp_rnd) : {MS_YP_W{1'b0}};

  genvar layer;
  generate
    for (layer = 0; layer < MS_MAX_LAYERS; layer = layer + 1) begin : g_collect
      localparam [1:0] LAYER_ID = layer;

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
