// ============================================================================
// ms_span_ring.v : vector field queue read at a fixed stage
// ============================================================================

module ms_span_ring #(
    parameter DEPTH = 4,
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    output wire             head_valid,
    output wire [WIDTH-1:0] head_data
);

  // Launches are pulses with no back-pressure, so the queue always takes a
  // push, including in the first cycle after reset. DEPTH covers every
  // vector between launch and the stage that pops it, which the checker
  // asserts.
  localparam ADDR_W = $clog2(DEPTH);

  reg  [ADDR_W-1:0] ring_wr_q;
  reg  [ADDR_W-1:0] ring_rd_q;
  reg  [  ADDR_W:0] ring_count_q;
  reg  [ WIDTH-1:0] ring_data_q  [0:DEPTH-1];
  reg  [ WIDTH-1:0] ring_head_q;
  wire [ADDR_W-1:0] ring_rd_next;

  assign ring_rd_next = pop ? ring_rd_q + 1'b1 : ring_rd_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_q    <= {ADDR_W{1'b0}};
      ring_rd_q    <= {ADDR_W{1'b0}};
      ring_count_q <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end
      if (pop) begin
        ring_rd_q <= ring_rd_q + 1'b1;
      end
      ring_count_q <= ring_count_q + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      ring_data_q[ring_wr_q] <= push_data;
    end
  end

  // The head is selected a cycle early, with a push written through when it
  // lands on the next read slot, so that the ring multiplexer stays out of
  // the cancellation products that head_data feeds.
  always @(posedge clk) begin
    if (push && (ring_wr_q == ring_rd_next)) begin
      ring_head_q <= push_data;
    end else begin
      ring_head_q <= ring_data_q[ring_rd_next];
    end
  end

  assign head_valid = |ring_count_q;
  assign head_data  = ring_head_q;

endmodule
