// ============================================================================
// ms_llr_min16.v : two-stage minimum of up to sixteen signed values
// ============================================================================

module ms_llr_min16 #(
    parameter WIDTH  = 22,
    parameter INPUTS = 16
) (
    clk,
    din,
    dout
);

  localparam QUAD = 4;
  localparam QUADS = INPUTS / QUAD;

  input wire clk;
  input wire [INPUTS*WIDTH-1:0] din;
  output wire [WIDTH-1:0] dout;

  genvar quad;

  // Minimum of four by all six compares side by side and a one-hot pick, so
  // a stage holds a single compare. A tie goes to the lower index, which
  // keeps the pick one-hot.
  function [WIDTH-1:0] smallest;
    input [QUAD*WIDTH-1:0] values;
    reg [WIDTH-1:0] a;
    reg [WIDTH-1:0] b;
    reg [WIDTH-1:0] c;
    reg [WIDTH-1:0] d;
    reg             b_below_a;
    reg             c_below_a;
    reg             d_below_a;
    reg             c_below_b;
    reg             d_below_b;
    reg             d_below_c;
    begin
      a = values[0+:WIDTH];
      b = values[WIDTH+:WIDTH];
      c = values[2*WIDTH+:WIDTH];
      d = values[3*WIDTH+:WIDTH];
      b_below_a = $signed(b) < $signed(a);
      c_below_a = $signed(c) < $signed(a);
      d_below_a = $signed(d) < $signed(a);
      c_below_b = $signed(c) < $signed(b);
      d_below_b = $signed(d) < $signed(b);
      d_below_c = $signed(d) < $signed(c);
      smallest = ({WIDTH{!b_below_a && !c_below_a && !d_below_a}} & a)
          | ({WIDTH{b_below_a && !c_below_b && !d_below_b}} & b)
          | ({WIDTH{c_below_a && c_below_b && !d_below_c}} & c)
          | ({WIDTH{d_below_a && d_below_b && d_below_c}} & d);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Quad minima
  // --------------------------------------------------------------------------
  reg [QUADS*WIDTH-1:0] llr_quad_q;

  generate
    for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
      always @(posedge clk) begin
        llr_quad_q[WIDTH*quad+:WIDTH] <= smallest(din[QUAD*WIDTH*quad+:QUAD*WIDTH]);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Minimum of the quads
  // --------------------------------------------------------------------------
  // With two quads the missing pair repeats quad 0, which ties and never wins
  reg  [     WIDTH-1:0] llr_min_q;
  wire [QUAD*WIDTH-1:0] llr_quads;

  generate
    if (QUADS == QUAD) begin : g_four
      assign llr_quads = llr_quad_q;
    end else begin : g_two
      assign llr_quads = {llr_quad_q[0+:WIDTH], llr_quad_q[0+:WIDTH], llr_quad_q};
    end
  endgenerate

  always @(posedge clk) begin
    llr_min_q <= smallest(llr_quads);
  end

  assign dout = llr_min_q;

endmodule
