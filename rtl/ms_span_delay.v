// ============================================================================
// ms_span_delay.v : enabled shift register for search side data
// ============================================================================

module ms_span_delay #(
    parameter WIDTH = 8,
    parameter DEPTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data
);

  // Each register loads only when a valid group passes it, so a field that
  // is constant over the four groups of a vector still lines up with them.
  wire [DEPTH-1:0] delay_enable;
  reg  [WIDTH-1:0] delay_data_q [0:DEPTH-1];

  generate
    if (DEPTH == 1) begin : g_single

      // A single register needs no valid flop and so no reset
      // slang lint_off unused-but-set-net
      wire unused_rst_n;
      // slang lint_on unused-but-set-net

      assign unused_rst_n = rst_n;
      assign delay_enable = in_valid;

    end else begin : g_valid
      reg [DEPTH-2:0] delay_valid_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delay_valid_q <= {(DEPTH - 1) {1'b0}};
        end else begin
          delay_valid_q <= delay_enable[DEPTH-2:0];
        end
      end

      assign delay_enable = {delay_valid_q, in_valid};

    end
  endgenerate

  always @(posedge clk) begin
    if (delay_enable[0]) begin
      delay_data_q[0] <= in_data;
    end
  end

  genvar stage;
  generate
    for (stage = 1; stage < DEPTH; stage = stage + 1) begin : g_stage
      always @(posedge clk) begin
        if (delay_enable[stage]) begin
          delay_data_q[stage] <= delay_data_q[stage-1];
        end
      end
    end
  endgenerate

  assign out_data = delay_data_q[DEPTH-1];

endmodule
