// ============================================================================
// ms_ram_1rw.v : single-port RAM wrapper
// ============================================================================

module ms_ram_1rw #(
    parameter DEPTH          = 256,
    parameter WIDTH          = 32,
    parameter MACRO_MIN_BITS = 4096
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // Arrays above MACRO_MIN_BITS go to a PDK macro only in layout builds,
  // which define MS_RAM_MACROS and supply ms_ram_1rw_macro.
`ifdef MS_RAM_MACROS
  localparam MACRO_BUILD = 1;
`else
  localparam MACRO_BUILD = 0;
`endif
  localparam USE_MACRO = MACRO_BUILD && (DEPTH * WIDTH > MACRO_MIN_BITS);

  generate
    if (USE_MACRO) begin : g_macro

      // ----------------------------------------------------------------------
      // PDK macro
      // ----------------------------------------------------------------------
      ms_ram_1rw_macro #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_macro (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );

    end else begin : g_model

      // ----------------------------------------------------------------------
      // Behavioral model
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      localparam ADDR_W = $clog2(DEPTH);
      localparam [ADDR_W:0] LIMIT = DEPTH[ADDR_W:0];

      // Read data holds its last value through a write. An address past a
      // depth that is not a power of two reads zero, so that simulation and
      // netlist agree.
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            ram_array[addr] <= wdata;
          end else if ({1'b0, addr} < LIMIT) begin
            ram_rdata_q <= ram_array[addr];
          end else begin
            ram_rdata_q <= {WIDTH{1'b0}};
          end
        end
      end

      assign rdata = ram_rdata_q;

    end
  endgenerate

endmodule
