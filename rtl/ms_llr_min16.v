// ============================================================================
// ms_llr_min16.v : two-stage minimum of sixteen signed values
// ============================================================================

module ms_llr_min16 #(
    parameter WIDTH = 22
) (
    input  wire                clk,
    input  wire [16*WIDTH-1:0] din,
    output wire [   WIDTH-1:0] dout
);

  // Two compare levels per stage. A level is a WIDTH-bit compare and select,
  // about a third of a 32-bit add.
  localparam QUADS = 4;

  genvar quad;

  function [WIDTH-1:0] smaller;
    input [WIDTH-1:0] a;
    input [WIDTH-1:0] b;
    begin
      smaller = ($signed(b) < $signed(a)) ? b : a;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Levels 1 and 2
  // --------------------------------------------------------------------------
  reg [QUADS*WIDTH-1:0] llr_quad_q;

  generate
    for (quad = 0; quad < QUADS; quad = quad + 1) begin : g_quad
      wire [WIDTH-1:0] pair_low;
      wire [WIDTH-1:0] pair_high;

      assign pair_low  = smaller(din[WIDTH*(4*quad)+:WIDTH], din[WIDTH*(4*quad+1)+:WIDTH]);
      assign pair_high = smaller(din[WIDTH*(4*quad+2)+:WIDTH], din[WIDTH*(4*quad+3)+:WIDTH]);

      always @(posedge clk) begin
        llr_quad_q[WIDTH*quad+:WIDTH] <= smaller(pair_low, pair_high);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Levels 3 and 4
  // --------------------------------------------------------------------------
  reg  [WIDTH-1:0] llr_min_q;
  wire [WIDTH-1:0] llr_half_low;
  wire [WIDTH-1:0] llr_half_high;

  assign llr_half_low  = smaller(llr_quad_q[0+:WIDTH], llr_quad_q[WIDTH+:WIDTH]);
  assign llr_half_high = smaller(llr_quad_q[2*WIDTH+:WIDTH], llr_quad_q[3*WIDTH+:WIDTH]);

  always @(posedge clk) begin
    llr_min_q <= smaller(llr_half_low, llr_half_high);
  end

  assign dout = llr_min_q;

endmodule
