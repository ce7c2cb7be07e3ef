// ============================================================================
// ms_ram_1rw_macro.v : single-port RAM built from ASAP7 macros
// ============================================================================

module ms_ram_1rw_macro #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------
  // Candidates are fakeram7 macros, which are single-port without a write
  // mask. The cost of a tiling is its footprint with a 2 um halo plus a fixed
  // 200 um^2 per macro for pin access, so that one large macro wins over a
  // field of small ones of nearly the same area.
  localparam MACRO_256X32 = 0;
  localparam MACRO_128X64 = 1;
  localparam MACRO_64X256 = 2;
  localparam MACRO_256X256 = 3;
  localparam MACRO_2048X39 = 4;
  localparam MACRO_KINDS = 5;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        MACRO_256X32:  macro_depth = 256;
        MACRO_128X64:  macro_depth = 128;
        MACRO_64X256:  macro_depth = 64;
        MACRO_256X256: macro_depth = 256;
        default:       macro_depth = 2048;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        MACRO_256X32:  macro_width = 32;
        MACRO_128X64:  macro_width = 64;
        MACRO_64X256:  macro_width = 256;
        MACRO_256X256: macro_width = 256;
        default:       macro_width = 39;
      endcase
    end
  endfunction

  // Footprint with halo plus pin access, in um^2
  function integer macro_cost;
    input integer kind;
    begin
      case (kind)
        MACRO_256X32:  macro_cost = 769;
        MACRO_128X64:  macro_cost = 731;
        MACRO_64X256:  macro_cost = 2093;
        MACRO_256X256: macro_cost = 3478;
        default:       macro_cost = 4351;
      endcase
    end
  endfunction

  `include "ms_ram_tiling.vh"

  // --------------------------------------------------------------------------
  // Address split
  // --------------------------------------------------------------------------
  wire [MACRO_AW-1:0] ram_macro_addr;
  wire [   ROW_W-1:0] ram_row;
  wire [PADDED_W-1:0] ram_wdata;

  generate
    if (ROWS > 1) begin : g_rows
      assign ram_macro_addr = addr[MACRO_AW-1:0];
      assign ram_row        = addr[AW-1:MACRO_AW];
    end else begin : g_one_row
      // Only the low bits of the widened address are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MACRO_AW+AW-1:0] addr_wide;
      /* verilator lint_on UNUSEDSIGNAL */

      assign addr_wide      = {{MACRO_AW{1'b0}}, addr};
      assign ram_macro_addr = addr_wide[MACRO_AW-1:0];
      assign ram_row        = 1'b0;
    end

    if (PADDED_W > WIDTH) begin : g_pad
      assign ram_wdata = {{(PADDED_W - WIDTH) {1'b0}}, wdata};
    end else begin : g_no_pad
      assign ram_wdata = wdata;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Macro array
  // --------------------------------------------------------------------------
  wire [ROWS*PADDED_W-1:0] ram_row_rdata;

  genvar row;
  genvar column;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire row_enable;

      assign row_enable = en & (ram_row == row);

      for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
        wire [MACRO_WIDTH-1:0] macro_wdata;
        wire [MACRO_WIDTH-1:0] macro_rdata;

        assign macro_wdata = ram_wdata[MACRO_WIDTH*column+:MACRO_WIDTH];
        assign ram_row_rdata[PADDED_W*row+MACRO_WIDTH*column+:MACRO_WIDTH] = macro_rdata;

        if (MACRO == MACRO_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(ram_macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(ram_macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO == MACRO_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(ram_macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO == MACRO_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(ram_macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
          );
        end else if (MACRO == MACRO_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(ram_macro_addr),
              .wd_in  (macro_wdata),
              .rd_out (macro_rdata)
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
      .PADDED_W(PADDED_W)
  ) u_read (
      .clk      (clk),
      .read     (en & ~we),
      .row      (ram_row),
      .row_rdata(ram_row_rdata),
      .rdata    (rdata)
  );

endmodule
