// ============================================================================
// ms_sqrd_cordic.v : pipelined CORDIC with directions from lane 0
// ============================================================================

module ms_sqrd_cordic #(
    parameter LANES  = 1,
    parameter TAG_W  = 1,
    parameter WORD_W = 22
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire [       TAG_W-1:0] in_tag,
    input  wire [LANES*WORD_W-1:0] in_x,
    input  wire [LANES*WORD_W-1:0] in_y,
    output wire                    out_valid,
    output wire [       TAG_W-1:0] out_tag,
    output wire [LANES*WORD_W-1:0] out_x,
    output wire [LANES*WORD_W-1:0] out_y
);

  `include "ms_defs.vh"

  localparam BUS_W = LANES * WORD_W;
  localparam STAGES = MS_CORDIC_ITER + 1;

  // Stage 0 holds the negated inputs, stage i + 1 the pairs after iteration i
  wire    [               BUS_W-1:0] cordic_x       [              0:STAGES-1];
  wire    [               BUS_W-1:0] cordic_y       [              0:STAGES-1];

  reg     [               BUS_W-1:0] cordic_in_x_q;
  reg     [               BUS_W-1:0] cordic_in_y_q;
  reg     [               BUS_W-1:0] cordic_neg_x;
  reg     [               BUS_W-1:0] cordic_neg_y;
  reg     [MS_SQRD_CORDIC_DEPTH-1:0] cordic_valid_q;
  reg     [               TAG_W-1:0] cordic_tag_q   [0:MS_SQRD_CORDIC_DEPTH-1];

  wire                               cordic_negate;

  integer                            in_lane;
  integer                            stage;
  genvar iter;
  genvar word;

  // --------------------------------------------------------------------------
  // Input negation
  // --------------------------------------------------------------------------
  // A negative vectoring x negates every pair, so that x starts in the right
  // half plane where sixteen iterations converge.
  assign cordic_negate = in_x[WORD_W-1];

  always @(*) begin
    for (in_lane = 0; in_lane < LANES; in_lane = in_lane + 1) begin
      cordic_neg_x[in_lane*WORD_W+:WORD_W] = cordic_negate ? -in_x[in_lane*WORD_W+:WORD_W] :
                                                             in_x[in_lane*WORD_W+:WORD_W];
      cordic_neg_y[in_lane*WORD_W+:WORD_W] = cordic_negate ? -in_y[in_lane*WORD_W+:WORD_W] :
                                                             in_y[in_lane*WORD_W+:WORD_W];
    end
  end

  always @(posedge clk) begin
    cordic_in_x_q <= cordic_neg_x;
    cordic_in_y_q <= cordic_neg_y;
  end

  assign cordic_x[0] = cordic_in_x_q;
  assign cordic_y[0] = cordic_in_y_q;

  // --------------------------------------------------------------------------
  // Micro-rotations
  // --------------------------------------------------------------------------
  // Every lane turns in the direction that lane 0 takes in the same stage.
  generate
    for (iter = 0; iter < MS_CORDIC_ITER; iter = iter + 1) begin : g_iter
      wire                 up;
      reg     [ BUS_W-1:0] next_x;
      reg     [ BUS_W-1:0] next_y;
      reg     [ BUS_W-1:0] x_q;
      reg     [ BUS_W-1:0] y_q;
      reg     [WORD_W-1:0] shift_x;
      reg     [WORD_W-1:0] shift_y;
      integer              lane;

      assign up = ~cordic_y[iter][WORD_W-1];

      always @(*) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          shift_x = $unsigned($signed(cordic_x[iter][lane*WORD_W+:WORD_W]) >>> iter);
          shift_y = $unsigned($signed(cordic_y[iter][lane*WORD_W+:WORD_W]) >>> iter);
          next_x[lane*WORD_W+:WORD_W] = up ? cordic_x[iter][lane*WORD_W+:WORD_W] + shift_y :
                                             cordic_x[iter][lane*WORD_W+:WORD_W] - shift_y;
          next_y[lane*WORD_W+:WORD_W] = up ? cordic_y[iter][lane*WORD_W+:WORD_W] - shift_x :
                                             cordic_y[iter][lane*WORD_W+:WORD_W] + shift_x;
        end
      end

      always @(posedge clk) begin
        x_q <= next_x;
        y_q <= next_y;
      end

      assign cordic_x[iter+1] = x_q;
      assign cordic_y[iter+1] = y_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Gain compensation
  // --------------------------------------------------------------------------
  // The compensated y of lane 0 is never used, so it is not built.
  generate
    for (word = 0; word < LANES; word = word + 1) begin : g_comp
      ms_sqrd_comp #(
          .WORD_W(WORD_W)
      ) u_comp_x (
          .clk     (clk),
          .in_word (cordic_x[STAGES-1][word*WORD_W+:WORD_W]),
          .out_word(out_x[word*WORD_W+:WORD_W])
      );

      if (word == 0) begin : g_vector
        assign out_y[WORD_W-1:0] = {WORD_W{1'b0}};
      end else begin : g_rotate
        ms_sqrd_comp #(
            .WORD_W(WORD_W)
        ) u_comp_y (
            .clk     (clk),
            .in_word (cordic_y[STAGES-1][word*WORD_W+:WORD_W]),
            .out_word(out_y[word*WORD_W+:WORD_W])
        );
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Valid and tag
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_valid_q <= {MS_SQRD_CORDIC_DEPTH{1'b0}};
    end else begin
      cordic_valid_q <= {cordic_valid_q[MS_SQRD_CORDIC_DEPTH-2:0], in_valid};
    end
  end

  always @(posedge clk) begin
    cordic_tag_q[0] <= in_tag;
    for (stage = 1; stage < MS_SQRD_CORDIC_DEPTH; stage = stage + 1) begin
      cordic_tag_q[stage] <= cordic_tag_q[stage-1];
    end
  end

  assign out_valid = cordic_valid_q[MS_SQRD_CORDIC_DEPTH-1];
  assign out_tag   = cordic_tag_q[MS_SQRD_CORDIC_DEPTH-1];

endmodule
