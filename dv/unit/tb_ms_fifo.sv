// ============================================================================
// tb_ms_fifo.sv : random traffic through ms_fifo and ms_skid
// ============================================================================

module tb_ms_fifo;

  localparam int WIDTH = 16;
  localparam int DEPTH = 8;
  localparam int SMALL_DEPTH = 2;
  localparam int STREAM_CYCLES = 200;
  localparam int DRAIN_CYCLES = 1000;
  localparam int ERROR_LIMIT = 20;

  // --------------------------------------------------------------------------
  // Clock, reset and chain
  // --------------------------------------------------------------------------
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;

  logic                             src_valid = 1'b0;
  logic                             src_ready;
  logic [                WIDTH-1:0] src_data;
  logic                             fifo_valid;
  logic                             fifo_ready;
  logic [                WIDTH-1:0] fifo_data;
  logic [      $clog2(DEPTH+1)-1:0] fifo_count;
  logic                             skid_valid;
  logic                             skid_ready;
  logic [                WIDTH-1:0] skid_data;
  logic                             sink_valid;
  logic                             sink_ready = 1'b0;
  logic [                WIDTH-1:0] sink_data;
  logic [$clog2(SMALL_DEPTH+1)-1:0] small_count;

  always #1 clk = ~clk;

  ms_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(src_valid),
      .push_ready(src_ready),
      .push_data (src_data),
      .pop_valid (fifo_valid),
      .pop_ready (fifo_ready),
      .pop_data  (fifo_data),
      .count     (fifo_count)
  );

  ms_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_valid),
      .in_ready (fifo_ready),
      .in_data  (fifo_data),
      .out_valid(skid_valid),
      .out_ready(skid_ready),
      .out_data (skid_data)
  );

  ms_fifo #(
      .DEPTH(SMALL_DEPTH),
      .WIDTH(WIDTH)
  ) u_small (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(skid_valid),
      .push_ready(skid_ready),
      .push_data (skid_data),
      .pop_valid (sink_valid),
      .pop_ready (sink_ready),
      .pop_data  (sink_data),
      .count     (small_count)
  );

  // --------------------------------------------------------------------------
  // Models
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] fifo_model        [$];
  logic [WIDTH-1:0] chain_model       [$];

  int               errors = 0;
  int               sent = 0;
  int               received = 0;
  int               streamed = 0;
  int               src_percent = 50;
  int               sink_percent = 50;
  bit               src_enable = 1'b0;
  bit               streaming = 1'b0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // --------------------------------------------------------------------------
  // Source and sink
  // --------------------------------------------------------------------------
  // Every handshake is sampled on the clock edge and the stimulus for the
  // next cycle is driven with nonblocking writes, so there is no race with
  // the design.
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(fifo_count) != fifo_model.size()) begin
        fail($sformatf("fifo count %0d, model holds %0d", fifo_count, fifo_model.size()));
      end

      if (src_valid && src_ready) begin
        fifo_model.push_back(src_data);
        chain_model.push_back(src_data);
        sent++;
      end

      if (fifo_valid && fifo_ready) begin
        if (fifo_model.size() == 0) begin
          fail("fifo popped while its model is empty");
        end else if (fifo_data !== fifo_model.pop_front()) begin
          fail($sformatf("fifo pop_data %h out of order", fifo_data));
        end
      end

      if (sink_valid && sink_ready) begin
        received++;
        if (streaming) begin
          streamed++;
        end
        if (chain_model.size() == 0) begin
          fail("sink took a beat that was never sent");
        end else if (sink_data !== chain_model.pop_front()) begin
          fail($sformatf("sink data %h out of order", sink_data));
        end
      end
    end

    // The source keeps driving through reset, so the first cycle after
    // release already offers a beat.
    if (!src_valid || (src_ready && rst_n)) begin
      src_valid <= src_enable && ($urandom_range(99) < src_percent);
      src_data  <= WIDTH'($urandom);
    end
    sink_ready <= $urandom_range(99) < sink_percent;
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic random_traffic(input int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (i % 64 == 0) begin
        src_percent  = $urandom_range(100, 10);
        sink_percent = $urandom_range(100, 10);
      end
      @(negedge clk);
    end
  endtask

  task automatic drain();
    int waited;
    src_enable   = 1'b0;
    sink_percent = 100;
    waited       = 0;
    while (chain_model.size() != 0 && waited < DRAIN_CYCLES) begin
      @(negedge clk);
      waited++;
    end
    if (chain_model.size() != 0) begin
      fail($sformatf("%0d beats still in the chain after draining", chain_model.size()));
    end
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (src_ready || fifo_valid || fifo_ready || skid_valid || skid_ready || sink_valid) begin
        fail("a handshake output is high during reset");
      end
    end
    fifo_model.delete();
    chain_model.delete();
    rst_n = 1'b1;
  endtask

  initial begin
    int cycles;

    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 5000;
    end

    apply_reset(4);

    // Random valid and ready on both ends
    src_enable = 1'b1;
    random_traffic(cycles);

    // Reset in mid-traffic, then traffic from the first cycle after it
    apply_reset(3);
    random_traffic(cycles / 2);
    drain();

    // Full throughput with both ends always ready
    src_enable   = 1'b1;
    src_percent  = 100;
    sink_percent = 100;
    repeat (20) @(negedge clk);
    streaming = 1'b1;
    repeat (STREAM_CYCLES) @(negedge clk);
    streaming = 1'b0;
    if (streamed != STREAM_CYCLES) begin
      fail($sformatf("%0d beats in %0d streaming cycles", streamed, STREAM_CYCLES));
    end
    drain();

    $display("tb_ms_fifo: %0d sent, %0d received, %0d errors", sent, received, errors);
    if (errors == 0 && received > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
