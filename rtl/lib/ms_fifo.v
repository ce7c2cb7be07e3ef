// ============================================================================
// ms_fifo.v : synchronous flop FIFO with valid/ready
// ============================================================================

module ms_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 32
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push_valid,
    output wire                       push_ready,
    input  wire [          WIDTH-1:0] push_data,
    output wire                       pop_valid,
    input  wire                       pop_ready,
    output wire [          WIDTH-1:0] pop_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  // DEPTH must be a power of two and at least 2, so pointers wrap by
  // overflow. A single entry is ms_skid.
  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam [COUNT_W-1:0] FULL = DEPTH[COUNT_W-1:0];

  reg  [  WIDTH-1:0] fifo_array        [0:DEPTH-1];
  reg  [ ADDR_W-1:0] fifo_wr_ptr_q;
  reg  [ ADDR_W-1:0] fifo_rd_ptr_q;
  reg  [COUNT_W-1:0] fifo_count_q;
  reg                fifo_push_ready_q;
  reg                fifo_pop_valid_q;

  wire               fifo_push;
  wire               fifo_pop;
  wire [COUNT_W-1:0] fifo_push_step;
  wire [COUNT_W-1:0] fifo_pop_step;
  wire [COUNT_W-1:0] fifo_count_next;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  // Both sides are driven from flops that reset low, so no transfer is
  // accepted or offered while rst_n is asserted.
  assign push_ready      = fifo_push_ready_q;
  assign pop_valid       = fifo_pop_valid_q;
  assign fifo_push       = push_valid & fifo_push_ready_q;
  assign fifo_pop        = pop_ready & fifo_pop_valid_q;
  assign fifo_push_step  = {{(COUNT_W - 1) {1'b0}}, fifo_push};
  assign fifo_pop_step   = {{(COUNT_W - 1) {1'b0}}, fifo_pop};
  assign fifo_count_next = fifo_count_q + fifo_push_step - fifo_pop_step;

  // --------------------------------------------------------------------------
  // Pointers and occupancy
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q     <= {ADDR_W{1'b0}};
      fifo_rd_ptr_q     <= {ADDR_W{1'b0}};
      fifo_count_q      <= {COUNT_W{1'b0}};
      fifo_push_ready_q <= 1'b0;
      fifo_pop_valid_q  <= 1'b0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
      end
      fifo_count_q      <= fifo_count_next;
      fifo_push_ready_q <= (fifo_count_next != FULL);
      fifo_pop_valid_q  <= (fifo_count_next != 0);
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_array[fifo_wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = fifo_array[fifo_rd_ptr_q];
  assign count    = fifo_count_q;

endmodule
