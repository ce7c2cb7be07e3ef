// ============================================================================
// ms_fifo_checker.sv : ms_fifo handshake and occupancy assertions
// ============================================================================

module ms_fifo_checker #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       push_ready,
    input logic                       pop_valid,
    input logic                       pop_ready,
    input logic [          WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] EMPTY = '0;

  logic               push_fire;
  logic               pop_fire;
  logic               pop_stall;
  logic [COUNT_W-1:0] count_next;

  // Checks start at the first reset, because a random start state is
  // arbitrary until then. They also skip the edge on which a synchronized
  // reset releases, where sampling races the release.
  logic reset_seen = 1'b0;
  logic settled;
  logic checks_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
      settled    <= 1'b0;
    end else begin
      settled    <= 1'b1;
    end
  end

  assign checks_off = !rst_n || !reset_seen || !settled;

  assign push_fire  = push_valid && push_ready;
  assign pop_fire   = pop_valid && pop_ready;
  assign pop_stall  = pop_valid && !pop_ready;
  assign count_next = count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  initial begin
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin
      $error("ms_fifo DEPTH %0d is not a power of two of at least 2", DEPTH);
    end
  end

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  a_count_range :
  assert property (@(posedge clk) disable iff (checks_off) count <= FULL);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (checks_off) push_fire |-> count < FULL);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (checks_off) pop_fire |-> count != EMPTY);

  a_full_not_ready :
  assert property (@(posedge clk) disable iff (checks_off) count == FULL |-> !push_ready);

  // push_ready rises one cycle after reset, so the check starts there
  a_push_ready :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> push_ready == (count != FULL));

  a_pop_valid :
  assert property (@(posedge clk) disable iff (checks_off) pop_valid == (count != EMPTY));

  a_count_step :
  assert property (@(posedge clk) disable iff (checks_off) 1'b1 |=> count == $past(count_next));

  // --------------------------------------------------------------------------
  // Output handshake
  // --------------------------------------------------------------------------
  a_pop_held :
  assert property (@(posedge clk) disable iff (checks_off) pop_stall |=> pop_valid);

  a_pop_data_held :
  assert property (@(posedge clk) disable iff (checks_off) pop_stall |=> $stable(pop_data));

  a_known :
  assert property (@(posedge clk) disable iff (checks_off) !$isunknown({push_ready, pop_valid, count}));

endmodule

bind ms_fifo ms_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ms_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);
