// ============================================================================
// ms_dma_arb.v : three-way round robin at burst granularity
// ============================================================================

module ms_dma_arb (
    clk,
    rst_n,
    arb_req,
    arb_pick,
    arb_take
);

  `include "ms_defs.vh"

  localparam SOURCES = 3;

  input wire clk;
  input wire rst_n;
  input wire [SOURCES-1:0] arb_req;
  output reg [SOURCES-1:0] arb_pick;
  input wire arb_take;

  reg [SOURCES-1:0] arb_last_q;

  // The source after the last one taken goes first
  always @(*) begin
    case (arb_last_q)
      3'b001: begin
        arb_pick = arb_req[1] ? 3'b010 : arb_req[2] ? 3'b100 : arb_req[0] ? 3'b001 : 3'b000;
      end
      3'b010: begin
        arb_pick = arb_req[2] ? 3'b100 : arb_req[0] ? 3'b001 : arb_req[1] ? 3'b010 : 3'b000;
      end
      default: begin
        arb_pick = arb_req[0] ? 3'b001 : arb_req[1] ? 3'b010 : arb_req[2] ? 3'b100 : 3'b000;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_q <= 3'b100;
    end else if (arb_take && (arb_pick != {SOURCES{1'b0}})) begin
      arb_last_q <= arb_pick;
    end
  end

endmodule
