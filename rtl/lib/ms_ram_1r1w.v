// ============================================================================
// ms_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================

module ms_ram_1r1w #(
    parameter DEPTH          = 256,
    parameter WIDTH          = 32,
    parameter MACRO_MIN_BITS = 4096,
    parameter HOLD           = 1
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  // Arrays above MACRO_MIN_BITS go to a PDK macro only in layout builds,
  // which define MS_RAM_MACROS and supply ms_ram_1r1w_macro. HOLD = 0 is for
  // a reader that uses the read data only in the cycle after a read, and
  // spares the macro tiling its holding register.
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
      ms_ram_1r1w_macro #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH),
          .HOLD (HOLD)
      ) u_macro (
          .clk  (clk),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata)
      );

    end else begin : g_model

      // ----------------------------------------------------------------------
      // Behavioral model
      // ----------------------------------------------------------------------
      reg  [WIDTH-1:0] ram_array     [0:DEPTH-1];
      reg  [WIDTH-1:0] ram_rdata_q;
      wire [WIDTH-1:0] ram_read_word;

      localparam ADDR_W = $clog2(DEPTH);
      localparam [ADDR_W:0] LIMIT = DEPTH[ADDR_W:0];

      // A read of the address being written returns the old word. An
      // address past a depth that is not a power of two reads zero.
      assign ram_read_word = ({1'b0, raddr} < LIMIT) ? ram_array[raddr] : {WIDTH{1'b0}};

      always @(posedge clk) begin
        if (we) begin
          ram_array[waddr] <= wdata;
        end
      end

      if (HOLD != 0) begin : g_hold
        always @(posedge clk) begin
          if (re) begin
            ram_rdata_q <= ram_read_word;
          end
        end
      end else begin : g_no_hold
        // Read data goes to X after a cycle without a read, as a macro's
        // does, so that a reader relying on a held word fails in simulation.
        always @(posedge clk) begin
          ram_rdata_q <= re ? ram_read_word : {WIDTH{1'bx}};
        end
      end

      assign rdata = ram_rdata_q;

    end
  endgenerate

endmodule
