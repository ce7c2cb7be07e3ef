// ============================================================================
// ms_tb_port_checker.sv : protocol assertions on the ports of the top
// ============================================================================

module ms_tb_port_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         apb_psel,
    input logic         apb_penable,
    input logic         apb_pwrite,
    input logic [ 31:0] apb_prdata,
    input logic         apb_pready,
    input logic         apb_pslverr,
    input logic [  4:0] axi_awid,
    input logic [ 39:0] axi_awaddr,
    input logic [  7:0] axi_awlen,
    input logic [  2:0] axi_awsize,
    input logic [  1:0] axi_awburst,
    input logic [  3:0] axi_awcache,
    input logic [  2:0] axi_awprot,
    input logic         axi_awvalid,
    input logic         axi_awready,
    input logic [255:0] axi_wdata,
    input logic [ 31:0] axi_wstrb,
    input logic         axi_wlast,
    input logic         axi_wvalid,
    input logic         axi_wready,
    input logic [  1:0] axi_bresp,
    input logic         axi_bvalid,
    input logic         axi_bready,
    input logic [  4:0] axi_arid,
    input logic [ 39:0] axi_araddr,
    input logic [  7:0] axi_arlen,
    input logic [  2:0] axi_arsize,
    input logic [  1:0] axi_arburst,
    input logic [  3:0] axi_arcache,
    input logic [  2:0] axi_arprot,
    input logic         axi_arvalid,
    input logic         axi_arready,
    input logic [  1:0] axi_rresp,
    input logic         axi_rlast,
    input logic         axi_rvalid,
    input logic         axi_rready,
    input logic         irq
);

  import ms_tb_pkg::tb_fail;

  localparam logic [1:0] INCR = 2'b01;
  localparam logic [2:0] SIZE = 3'd5;
  localparam logic [3:0] CACHE = 4'b0011;
  localparam int LAST_BEAT = 15;
  localparam int PAGE = 4096;
  localparam int BEAT = 32;

  // --------------------------------------------------------------------------
  // Known values
  // --------------------------------------------------------------------------
  // Outputs during and just after reset are checked in the testbench top,
  // whose counters do not start from the block's random state.
  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {apb_pready, axi_awvalid, axi_wvalid, axi_bready, axi_arvalid, axi_rready, irq}
  ))
  else tb_fail("port checker: a_known_controls");

  // --------------------------------------------------------------------------
  // APB
  // --------------------------------------------------------------------------
  a_apb_response_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready |-> !$isunknown(
      apb_pslverr
  ))
  else tb_fail("port checker: a_apb_response_known");

  a_apb_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready && !apb_pwrite |-> !$isunknown(
      apb_prdata
  ))
  else tb_fail("port checker: a_apb_read_data_known");

  // --------------------------------------------------------------------------
  // Write address
  // --------------------------------------------------------------------------
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid &&
    $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awcache, axi_awprot}
  ))
  else tb_fail("port checker: a_aw_hold");

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> axi_awid == 5'd0 && axi_awsize == SIZE && axi_awburst == INCR &&
    axi_awcache == CACHE && axi_awprot == 3'd0 && axi_awlen <= LAST_BEAT &&
    axi_awaddr[4:0] == 5'd0)
  else tb_fail("port checker: a_aw_fields");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> 32'(axi_awaddr[11:0]) + (32'(axi_awlen) + 1) * BEAT <= PAGE)
  else tb_fail("port checker: a_aw_page");

  a_aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) axi_awvalid |-> !$isunknown(
      {axi_awid, axi_awaddr, axi_awlen}
  ))
  else tb_fail("port checker: a_aw_known");

  // --------------------------------------------------------------------------
  // Write data and response
  // --------------------------------------------------------------------------
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else tb_fail("port checker: a_w_hold");

  a_w_known :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> !$isunknown(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else tb_fail("port checker: a_w_known");

  // --------------------------------------------------------------------------
  // Read address
  // --------------------------------------------------------------------------
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid &&
    $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arcache, axi_arprot}
  ))
  else tb_fail("port checker: a_ar_hold");

  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> axi_arsize == SIZE && axi_arburst == INCR && axi_arcache == CACHE &&
    axi_arprot == 3'd0 && axi_arlen <= LAST_BEAT && axi_araddr[4:0] == 5'd0)
  else tb_fail("port checker: a_ar_fields");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> 32'(axi_araddr[11:0]) + (32'(axi_arlen) + 1) * BEAT <= PAGE)
  else tb_fail("port checker: a_ar_page");

  a_ar_known :
  assert property (@(posedge clk) disable iff (!rst_n) axi_arvalid |-> !$isunknown(
      {axi_arid, axi_araddr, axi_arlen}
  ))
  else tb_fail("port checker: a_ar_known");

  // --------------------------------------------------------------------------
  // Coverage of the handshakes the tests rely on
  // --------------------------------------------------------------------------
  c_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready);

  c_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready);

  c_b_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_bready && !axi_bvalid);

  c_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready);

  c_partial_strobes :
  cover property (@(posedge clk) disable iff (!rst_n) axi_wvalid && axi_wready && axi_wstrb != '1);

  c_write_to_page_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && axi_awready && 32'(axi_awaddr[11:5]) + 32'(axi_awlen) == 127);

  c_read_to_page_end :
  cover property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && axi_arready && 32'(axi_araddr[11:5]) + 32'(axi_arlen) == 127);

  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && axi_rready && axi_rresp != 2'b00);

  c_read_error_mid_burst :
  cover property (@(posedge clk) disable iff (!rst_n)
    axi_rvalid && axi_rready && axi_rresp != 2'b00 && !axi_rlast);

  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) axi_bvalid && axi_bready && axi_bresp != 2'b00);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready && apb_pslverr);

endmodule

`ifdef MS_TB_ITERATIVE
bind ms_top_iterative ms_tb_port_checker u_port_checker (
`else
bind ms_top_uplink ms_tb_port_checker u_port_checker (
`endif
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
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
    .axi_awready(axi_awready),
    .axi_wdata  (axi_wdata),
    .axi_wstrb  (axi_wstrb),
    .axi_wlast  (axi_wlast),
    .axi_wvalid (axi_wvalid),
    .axi_wready (axi_wready),
    .axi_bresp  (axi_bresp),
    .axi_bvalid (axi_bvalid),
    .axi_bready (axi_bready),
    .axi_arid   (axi_arid),
    .axi_araddr (axi_araddr),
    .axi_arlen  (axi_arlen),
    .axi_arsize (axi_arsize),
    .axi_arburst(axi_arburst),
    .axi_arcache(axi_arcache),
    .axi_arprot (axi_arprot),
    .axi_arvalid(axi_arvalid),
    .axi_arready(axi_arready),
    .axi_rresp  (axi_rresp),
    .axi_rlast  (axi_rlast),
    .axi_rvalid (axi_rvalid),
    .axi_rready (axi_rready),
    .irq        (irq)
);
