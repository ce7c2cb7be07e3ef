// ============================================================================
// tb_ms_ram_macro.sv : macro-tiled RAM wrappers against the behavioral ones
// ============================================================================

// ----------------------------------------------------------------------------
// Single-port pair
// ----------------------------------------------------------------------------
module tb_ram_1rw_pair #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32
) (
    input  logic clk,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int AW = $clog2(DEPTH);

  logic             en = 1'b0;
  logic             we = 1'b0;
  logic [   AW-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] model_rdata;
  logic [WIDTH-1:0] macro_rdata;
  bit               read_seen = 1'b0;

  ms_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(model_rdata)
  );

  ms_ram_1rw_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_macro (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(macro_rdata)
  );

  initial begin
    done   = 1'b0;
    errors = 0;
    wait (cycles > 0);

    // Every word is written first, because a two-state simulator fills the
    // two arrays with different values
    for (int word = 0; word < DEPTH; word++) begin
      @(posedge clk);
      en    <= 1'b1;
      we    <= 1'b1;
      addr  <= AW'(word);
      wdata <= {(WIDTH + 31) / 32{$urandom}};
    end

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (read_seen && macro_rdata !== model_rdata) begin
        errors++;
        if (errors <= 5) begin
          $error("1rw %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, macro_rdata, model_rdata);
        end
      end
      if (en && !we) begin
        read_seen = 1'b1;
      end
      en    <= ($urandom_range(99) < 70);
      we    <= ($urandom_range(99) < 40);
      addr  <= AW'($urandom_range(DEPTH - 1));
      wdata <= {(WIDTH + 31) / 32{$urandom}};
    end
    done = 1'b1;
  end

endmodule

// ----------------------------------------------------------------------------
// One-read one-write pair
// ----------------------------------------------------------------------------
module tb_ram_1r1w_pair #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 46,
    parameter int HOLD  = 1
) (
    input  logic clk,
    input  int   cycles,
    output logic done,
    output int   errors
);

  localparam int AW = $clog2(DEPTH);

  logic             re = 1'b0;
  logic [   AW-1:0] raddr = '0;
  logic             we = 1'b0;
  logic [   AW-1:0] waddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  logic [WIDTH-1:0] model_rdata;
  logic [WIDTH-1:0] macro_rdata;
  bit               read_seen = 1'b0;
  bit               read_last = 1'b0;
  int               idle_checks = 0;

  ms_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (HOLD)
  ) u_model (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(model_rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  ms_ram_1r1w_macro #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .HOLD (HOLD)
  ) u_macro (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(macro_rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Set where the simulator keeps X
  logic x_probe;
  bit   four_state;

  initial begin
    x_probe    = 1'bx;
    four_state = $isunknown(x_probe);
  end

  // Same-address reads and writes are drawn often, to check the old word.
  // Without HOLD the read data is compared only after a read, and must be
  // all X in both wrappers after a cycle without one.
  initial begin
    done   = 1'b0;
    errors = 0;
    wait (cycles > 0);

    for (int word = 0; word < DEPTH; word++) begin
      @(posedge clk);
      we    <= 1'b1;
      waddr <= AW'(word);
      wdata <= {(WIDTH + 31) / 32{$urandom}};
    end

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      if (read_seen && (HOLD != 0 || read_last) && macro_rdata !== model_rdata) begin
        errors++;
        if (errors <= 5) begin
          $error("1r1w %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, macro_rdata, model_rdata);
        end
      end
      // A two-state simulator has no X to compare, so it skips the check and
      // the four-state run of make test makes it
      if (read_seen && HOLD == 0 && !read_last && four_state) begin
        idle_checks++;
        if (model_rdata !== {WIDTH{1'bx}} || macro_rdata !== {WIDTH{1'bx}}) begin
          errors++;
          if (errors <= 5) begin
            $error("1r1w %0dx%0d without hold: read data %h and %h after no read, expected X",
                   DEPTH, WIDTH, model_rdata, macro_rdata);
          end
        end
      end
      read_last = re;
      if (re) begin
        read_seen = 1'b1;
      end
      re    <= ($urandom_range(99) < 60);
      we    <= ($urandom_range(99) < 60);
      raddr <= AW'($urandom_range(DEPTH - 1));
      waddr <= ($urandom_range(99) < 20) ? raddr : AW'($urandom_range(DEPTH - 1));
      wdata <= {(WIDTH + 31) / 32{$urandom}};
    end
    if (HOLD == 0 && four_state && idle_checks == 0) begin
      errors++;
      $error("1r1w %0dx%0d without hold: no cycle without a read was checked", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule

// ----------------------------------------------------------------------------
// Shapes of the block and odd tilings
// ----------------------------------------------------------------------------
module tb_ms_ram_macro;

  localparam int SHAPES_1RW = 6;
  localparam int SHAPES_1R1W = 9;
  localparam int DEPTH_1RW[SHAPES_1RW] = '{193, 48, 12, 300, 2048, 4100};
  localparam int WIDTH_1RW[SHAPES_1RW] = '{32, 256, 512, 70, 39, 3};
  localparam int DEPTH_1R1W[SHAPES_1R1W] = '{16, 8, 64, 32, 200, 64, 64, 200, 336};
  localparam int WIDTH_1R1W[SHAPES_1R1W] = '{560, 600, 90, 46, 130, 64, 256, 130, 32};
  localparam int HOLD_1R1W[SHAPES_1R1W] = '{1, 1, 1, 1, 1, 1, 0, 0, 0};

  logic clk = 1'b0;
  int   cycles = 0;
  logic [SHAPES_1RW+SHAPES_1R1W-1:0] done;
  int   errors[SHAPES_1RW+SHAPES_1R1W];

  always #1 clk = ~clk;

  genvar shape;

  generate
    for (shape = 0; shape < SHAPES_1RW; shape++) begin : g_1rw
      tb_ram_1rw_pair #(
          .DEPTH(DEPTH_1RW[shape]),
          .WIDTH(WIDTH_1RW[shape])
      ) u_pair (
          .clk   (clk),
          .cycles(cycles),
          .done  (done[shape]),
          .errors(errors[shape])
      );
    end

    for (shape = 0; shape < SHAPES_1R1W; shape++) begin : g_1r1w
      tb_ram_1r1w_pair #(
          .DEPTH(DEPTH_1R1W[shape]),
          .WIDTH(WIDTH_1R1W[shape]),
          .HOLD (HOLD_1R1W[shape])
      ) u_pair (
          .clk   (clk),
          .cycles(cycles),
          .done  (done[SHAPES_1RW+shape]),
          .errors(errors[SHAPES_1RW+shape])
      );
    end
  endgenerate

  // Run and verdict
  initial begin
    int total;
    int limit;

    if (!$value$plusargs("cycles=%d", limit)) begin
      limit = 20000;
    end
    #10;
    cycles = limit;
    wait (&done);
    total = 0;
    foreach (errors[index]) begin
      total += errors[index];
    end
    $display("tb_ms_ram_macro: %0d shapes, %0d cycles each, %0d read mismatches",
             SHAPES_1RW + SHAPES_1R1W, limit, total);
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Watchdog
  initial begin
    wait (cycles > 0);
    repeat (cycles + 5000) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

endmodule
