// ============================================================================
// ms_top_uplink.v : uplink build of muleshoe-lsd
// ============================================================================

module ms_top_uplink (
    input wire clk,
    input wire rst_n,

    // APB4 registers
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [11:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    input  wire [ 2:0] apb_pprot,
    output wire [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,

    // AXI4 write
    output wire [  4:0] axi_awid,
    output wire [ 39:0] axi_awaddr,
    output wire [  7:0] axi_awlen,
    output wire [  2:0] axi_awsize,
    output wire [  1:0] axi_awburst,
    output wire [  3:0] axi_awcache,
    output wire [  2:0] axi_awprot,
    output wire         axi_awvalid,
    input  wire         axi_awready,
    output wire [255:0] axi_wdata,
    output wire [ 31:0] axi_wstrb,
    output wire         axi_wlast,
    output wire         axi_wvalid,
    input  wire         axi_wready,
    input  wire [  4:0] axi_bid,
    input  wire [  1:0] axi_bresp,
    input  wire         axi_bvalid,
    output wire         axi_bready,

    // AXI4 read
    output wire [  4:0] axi_arid,
    output wire [ 39:0] axi_araddr,
    output wire [  7:0] axi_arlen,
    output wire [  2:0] axi_arsize,
    output wire [  1:0] axi_arburst,
    output wire [  3:0] axi_arcache,
    output wire [  2:0] axi_arprot,
    output wire         axi_arvalid,
    input  wire         axi_arready,
    input  wire [  4:0] axi_rid,
    input  wire [255:0] axi_rdata,
    input  wire [  1:0] axi_rresp,
    input  wire         axi_rlast,
    input  wire         axi_rvalid,
    output wire         axi_rready,

    output wire irq
);

  `include "ms_defs.vh"

  // The stream ports of ms_top stay idle in this build
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-net
  // slang lint_off unused-net
  wire                    apri_tready;
  wire                    extr_tvalid;
  wire [MS_STREAM_DW-1:0] extr_tdata;
  wire                    extr_tlast;
  // slang lint_on unused-net
  // slang lint_on unused-but-set-net
  /* verilator lint_on UNUSEDSIGNAL */

  ms_top #(
      .ITERATIVE(0)
  ) u_top (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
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
      .axi_bid    (axi_bid),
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
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .apri_tvalid(1'b0),
      .apri_tready(apri_tready),
      .apri_tdata ({MS_STREAM_DW{1'b0}}),
      .apri_tlast (1'b0),
      .extr_tvalid(extr_tvalid),
      .extr_tready(1'b0),
      .extr_tdata (extr_tdata),
      .extr_tlast (extr_tlast),
      .irq        (irq)
  );

endmodule
