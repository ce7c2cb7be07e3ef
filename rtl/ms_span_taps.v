// ============================================================================
// ms_span_taps.v : tapped shift register for the chosen symbols
// ============================================================================

module ms_span_taps #(
    parameter WIDTH = 8,
    parameter DEPTH = 2
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   in_valid,
    input  wire [      WIDTH-1:0] in_data,
    output wire [DEPTH*WIDTH-1:0] out_taps
);

  // Register k (1 to DEPTH) is at bits (k - 1) WIDTH and later, and like
  // ms_span_delay each register loads only when a valid group passes it.
  reg [DEPTH-2:0] taps_valid_q;
  wire [DEPTH-1:0] taps_enable;
  wire [DEPTH*WIDTH-1:0] taps_source;
  reg [DEPTH*WIDTH-1:0] taps_data_q;

  assign taps_enable = {taps_valid_q, in_valid};
  assign taps_source = {taps_data_q[(DEPTH-1)*WIDTH-1:0], in_data};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_valid_q <= {(DEPTH - 1) {1'b0}};
    end else begin
      taps_valid_q <= taps_enable[DEPTH-2:0];
    end
  end

  genvar stage;
  generate
    for (stage = 0; stage < DEPTH; stage = stage + 1) begin : g_stage
      always @(posedge clk) begin
        if (taps_enable[stage]) begin
          taps_data_q[stage*WIDTH+:WIDTH] <= taps_source[stage*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  assign out_taps = taps_data_q;

endmodule
