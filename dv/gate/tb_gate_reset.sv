// ============================================================================
// tb_gate_reset.sv : netlist control outputs through reset from X
// ============================================================================

// MS_TB_ITERATIVE selects the iterative build and adds its stream ports

module tb_gate_reset;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 64;
`ifdef MS_TB_ITERATIVE
  localparam int CONTROLS = 12;
  localparam int ACTIVES = 9;
`else
  localparam int CONTROLS = 9;
  localparam int ACTIVES = 7;
`endif

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n;

  logic [ 31:0] apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;
  logic [  4:0] axi_awid;
  logic [ 39:0] axi_awaddr;
  logic [  7:0] axi_awlen;
  logic [  2:0] axi_awsize;
  logic [  1:0] axi_awburst;
  logic [  3:0] axi_awcache;
  logic [  2:0] axi_awprot;
  logic         axi_awvalid;
  logic [255:0] axi_wdata;
  logic [ 31:0] axi_wstrb;
  logic         axi_wlast;
  logic         axi_wvalid;
  logic         axi_bready;
  logic [  4:0] axi_arid;
  logic [ 39:0] axi_araddr;
  logic [  7:0] axi_arlen;
  logic [  2:0] axi_arsize;
  logic [  1:0] axi_arburst;
  logic [  3:0] axi_arcache;
  logic [  2:0] axi_arprot;
  logic         axi_arvalid;
  logic         axi_rready;
  logic         irq;
  logic         apri_tready;
  logic         extr_tvalid;
  logic [ 63:0] extr_tdata;
  logic         extr_tlast;

  always #1 clk = ~clk;

  // Every input is held idle and known, so an unknown output can only come
  // from the netlist's own start state.
`ifdef MS_TB_ITERATIVE
  ms_top_iterative dut (
`else
  ms_top_uplink dut (
`endif
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (1'b0),
      .apb_penable(1'b0),
      .apb_pwrite (1'b0),
      .apb_paddr  (12'd0),
      .apb_pwdata (32'd0),
      .apb_pstrb  (4'd0),
      .apb_pprot  (3'd0),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(1'b0),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (1'b0),
      .axi_bid    (5'd0),
      .axi_bresp  (2'd0),
      .axi_bvalid (1'b0),
      .axi_bready (axi_bready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(1'b0),
      .axi_rid    (5'd0),
      .axi_rdata  (256'd0),
      .axi_rresp  (2'd0),
      .axi_rlast  (1'b0),
      .axi_rvalid (1'b0),
      .axi_rready (axi_rready),
`ifdef MS_TB_ITERATIVE
      .apri_tvalid(1'b0),
      .apri_tready(apri_tready),
      .apri_tdata (64'd0),
      .apri_tlast (1'b0),
      .extr_tvalid(extr_tvalid),
      .extr_tready(1'b0),
      .extr_tdata (extr_tdata),
      .extr_tlast (extr_tlast),
`endif
      .irq        (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  wire [8:0] block_control = {
    apb_pready,
    apb_pslverr,
    axi_awvalid,
    axi_wvalid,
    axi_wlast,
    axi_bready,
    axi_arvalid,
    axi_rready,
    irq
  };

  // Outputs that stay low while rst_n is low
  wire [6:0] block_active = {
    apb_pready, axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready, irq
  };

`ifdef MS_TB_ITERATIVE
  wire [CONTROLS-1:0] control = {extr_tlast, extr_tvalid, apri_tready, block_control};
  wire [ ACTIVES-1:0] active = {extr_tvalid, apri_tready, block_active};
`else
  wire [CONTROLS-1:0] control = block_control;
  wire [ ACTIVES-1:0] active = block_active;
`endif

  string control_name[12] = '{
      "irq",
      "axi_rready",
      "axi_arvalid",
      "axi_bready",
      "axi_wlast",
      "axi_wvalid",
      "axi_awvalid",
      "apb_pslverr",
      "apb_pready",
      "apri_tready",
      "extr_tvalid",
      "extr_tlast"
  };

  int checks = 0;
  int errors = 0;

  task automatic check_controls(string phase, bit quiet);
    for (int i = 0; i < CONTROLS; i++) begin
      checks++;
      if ($isunknown(control[i])) begin
        errors++;
        $error("%s is %b %s", control_name[i], control[i], phase);
      end
    end
    if (quiet) begin
      checks++;
      if (active !== '0) begin
        errors++;
        $error("pready, valids, readies or irq active %s (%b)", phase, active);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // rst_n falls before the first clock edge, as in the top-level testbench.
  // The first edge under reset is not checked, because the netlist is still
  // at X until its asynchronous resets have settled.
  initial begin
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    @(negedge clk);

    repeat (RESET_CYCLES) begin
      @(negedge clk);
      check_controls("under reset", 1'b1);
    end

    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(negedge clk);
      check_controls("after reset", 1'b0);
    end

    $display("gate reset: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks == (CONTROLS + 1) * RESET_CYCLES + CONTROLS * RUN_CYCLES) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
