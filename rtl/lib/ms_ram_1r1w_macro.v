// ============================================================================
// ms_ram_1r1w_macro.v : one-read one-write RAM built from ASAP7 macros
// ============================================================================

module ms_ram_1r1w_macro #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter HOLD  = 1
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  // The fakeregfile macros have a read port and a write port of their own, so
  // a read and a write of any two addresses go in the same cycle with no
  // scheduling, as the behavioral model allows. Two single-port macros
  // ping-ponged would need the caller to keep reads and writes apart, which
  // no user of this wrapper does. The cost of a tiling is its footprint with
  // a 2 um halo plus 200 um^2 per macro for pin access.
  //
  // The fakeregfile_128x64 is never chosen. Its left-edge M4 pins lie in line
  // with its own supply straps, so the router cannot land on them without
  // end-of-line and spacing violations, and two rows of fakeregfile_64x64
  // take its place.
  localparam MACRO_32X46 = 0;
  localparam MACRO_64X64 = 1;
  localparam MACRO_KINDS = 2;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        MACRO_32X46: macro_depth = 32;
        default:     macro_depth = 64;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        MACRO_32X46: macro_width = 46;
        default:     macro_width = 64;
      endcase
    end
  endfunction

  // Footprint with halo plus pin access, in um^2
  function integer macro_cost;
    input integer kind;
    begin
      case (kind)
        MACRO_32X46: macro_cost = 410;
        default:     macro_cost = 596;
      endcase
    end
  endfunction

  `include "ms_ram_tiling.vh"

  // --------------------------------------------------------------------------
  // Address split
  // --------------------------------------------------------------------------
  wire [MACRO_AW-1:0] ram_macro_raddr;
  wire [MACRO_AW-1:0] ram_macro_waddr;
  wire [   ROW_W-1:0] ram_read_row;
  wire [   ROW_W-1:0] ram_write_row;
  wire [PADDED_W-1:0] ram_wdata;
  wire [PADDED_W-1:0] ram_wmask;

  generate
    if (ROWS > 1) begin : g_rows
      assign ram_macro_raddr = raddr[MACRO_AW-1:0];
      assign ram_macro_waddr = waddr[MACRO_AW-1:0];
      assign ram_read_row    = raddr[AW-1:MACRO_AW];
      assign ram_write_row   = waddr[AW-1:MACRO_AW];
    end else begin : g_one_row
      // Only the low bits of the widened addresses are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MACRO_AW+AW-1:0] raddr_wide;
      wire [MACRO_AW+AW-1:0] waddr_wide;
      /* verilator lint_on UNUSEDSIGNAL */

      assign raddr_wide      = {{MACRO_AW{1'b0}}, raddr};
      assign waddr_wide      = {{MACRO_AW{1'b0}}, waddr};
      assign ram_macro_raddr = raddr_wide[MACRO_AW-1:0];
      assign ram_macro_waddr = waddr_wide[MACRO_AW-1:0];
      assign ram_read_row    = 1'b0;
      assign ram_write_row   = 1'b0;
    end

    if (PADDED_W > WIDTH) begin : g_pad
      assign ram_wdata = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign ram_wdata = wdata;
    end
  endgenerate

  // Whole words are written, so every mask bit is set
  assign ram_wmask = {PADDED_W{1'b1}};

  // --------------------------------------------------------------------------
  // Macro array
  // --------------------------------------------------------------------------
  wire [ROWS*PADDED_W-1:0] ram_row_rdata;

  genvar row;
  genvar column;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_read;
      wire row_write;

      assign row_read  = re & (ram_read_row == row);
      assign row_write = we & (ram_write_row == row);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        wire [MACRO_WIDTH-1:0] macro_wdata;
        wire [MACRO_WIDTH-1:0] macro_wmask;
        wire [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = ram_wdata[MACRO_WIDTH*column+:MACRO_WIDTH];
        assign macro_wmask = ram_wmask[MACRO_WIDTH*column+:MACRO_WIDTH];
        assign ram_row_rdata[PADDED_W*row+MACRO_WIDTH*column+:MACRO_WIDTH] = macro_rdata;

        if (MACRO == MACRO_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (ram_macro_raddr),
              .rdata_out(macro_rdata),
              .wen_in   (row_write),
              .waddr_in (ram_macro_waddr),
              .wdata_in (macro_wdata),
              .wmask_in (macro_wmask)
          );
        end else if (MACRO == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_read),
              .raddr_in (ram_macro_raddr),
              .rdata_out(macro_rdata),
              .wen_in   (row_write),
              .waddr_in (ram_macro_waddr),
              .wdata_in (macro_wdata),
              .wmask_in (macro_wmask)
          );
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  ms_ram_macro_read #(
      .WIDTH   (WIDTH),
      .ROWS    (ROWS),
      .ROW_W   (ROW_W),
      .PADDED_W(PADDED_W),
      .HOLD    (HOLD)
  ) u_read (
      .clk      (clk),
      .read     (re),
      .row      (ram_read_row),
      .row_rdata(ram_row_rdata),
      .rdata    (rdata)
  );

endmodule
