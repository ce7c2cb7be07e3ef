// ============================================================================
// asap7_macros.v : simulation models of the ASAP7 RAM macros
// ============================================================================

// The platform's own models OR new data into the old word, so these models
// stand in for them. Read data is X after a cycle without a read, which is
// what the wrappers' holding register must cover. A read of the word being
// written in the same cycle returns the old word, as the behavioral wrapper
// assumes.

// ----------------------------------------------------------------------------
// Single-port RAM
// ----------------------------------------------------------------------------
module asap7_fakeram_model #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output reg  [        WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= {WIDTH{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule

// ----------------------------------------------------------------------------
// One-read one-write register file
// ----------------------------------------------------------------------------
module asap7_fakeregfile_model #(
    parameter DEPTH = 32,
    parameter WIDTH = 46
) (
    input  wire                     rclk,
    input  wire                     wclk,
    input  wire                     ren_in,
    input  wire [$clog2(DEPTH)-1:0] raddr_in,
    output reg  [        WIDTH-1:0] rdata_out,
    input  wire                     wen_in,
    input  wire [$clog2(DEPTH)-1:0] waddr_in,
    input  wire [        WIDTH-1:0] wdata_in,
    input  wire [        WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    rdata_out <= ren_in ? mem[raddr_in] : {WIDTH{1'bx}};
  end

endmodule

// ----------------------------------------------------------------------------
// Macros by name
// ----------------------------------------------------------------------------
`define ASAP7_FAKERAM(name, depth, width)                                     \
module name (                                                                 \
    input  wire                     clk,                                      \
    input  wire                     ce_in,                                    \
    input  wire                     we_in,                                    \
    input  wire [$clog2(depth)-1:0] addr_in,                                  \
    input  wire [        width-1:0] wd_in,                                    \
    output wire [        width-1:0] rd_out                                    \
);                                                                            \
  asap7_fakeram_model #(.DEPTH(depth), .WIDTH(width)) u_model (               \
      .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in),             \
      .wd_in(wd_in), .rd_out(rd_out));                                        \
endmodule

`define ASAP7_FAKEREGFILE(name, depth, width)                                 \
module name (                                                                 \
    input  wire                     rclk,                                     \
    input  wire                     wclk,                                     \
    input  wire                     ren_in,                                   \
    input  wire [$clog2(depth)-1:0] raddr_in,                                 \
    output wire [        width-1:0] rdata_out,                                \
    input  wire                     wen_in,                                   \
    input  wire [$clog2(depth)-1:0] waddr_in,                                 \
    input  wire [        width-1:0] wdata_in,                                 \
    input  wire [        width-1:0] wmask_in                                  \
);                                                                            \
  asap7_fakeregfile_model #(.DEPTH(depth), .WIDTH(width)) u_model (           \
      .rclk(rclk), .wclk(wclk), .ren_in(ren_in), .raddr_in(raddr_in),         \
      .rdata_out(rdata_out), .wen_in(wen_in), .waddr_in(waddr_in),            \
      .wdata_in(wdata_in), .wmask_in(wmask_in));                              \
endmodule

`ASAP7_FAKERAM(fakeram7_256x32, 256, 32)
`ASAP7_FAKERAM(fakeram7_128x64, 128, 64)
`ASAP7_FAKERAM(fakeram7_64x256, 64, 256)
`ASAP7_FAKERAM(fakeram7_256x256, 256, 256)
`ASAP7_FAKERAM(fakeram7_2048x39, 2048, 39)
`ASAP7_FAKEREGFILE(fakeregfile_32x46, 32, 46)
`ASAP7_FAKEREGFILE(fakeregfile_64x64, 64, 64)
