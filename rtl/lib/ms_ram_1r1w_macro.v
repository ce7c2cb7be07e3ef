// ============================================================================
// ms_ram_1r1w_macro.v : one-read one-write RAM built from ASAP7 macros
// ============================================================================

module ms_ram_1r1w_macro #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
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
  localparam MACRO_32X46 = 0;
  localparam MACRO_64X64 = 1;
  localparam MACRO_128X64 = 2;
  localparam MACRO_KINDS = 3;

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        MACRO_32X46: macro_depth = 32;
        MACRO_64X64: macro_depth = 64;
        default:     macro_depth = 128;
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
        MACRO_64X64: macro_cost = 596;
        default:     macro_cost = 665;
      endcase
    end
  endfunction

  function integer tiling_cost;
    input integer kind;
    begin
      tiling_cost = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) * macro_cost(kind);
    end
  endfunction

  function integer cheapest_macro;
    input integer first_kind;
    integer kind;
    begin
      cheapest_macro = first_kind;
      for (kind = first_kind + 1; kind < MACRO_KINDS; kind = kind + 1) begin
        if (tiling_cost(kind) < tiling_cost(cheapest_macro)) begin
          cheapest_macro = kind;
        end
      end
    end
  endfunction

  localparam MACRO = cheapest_macro(0);
  localparam MACRO_DEPTH = macro_depth(MACRO);
  localparam MACRO_WIDTH = macro_width(MACRO);
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam AW = $clog2(DEPTH);
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PADDED_W = COLUMNS * MACRO_WIDTH;
  localparam ROW_SLOTS = 1 << ROW_W;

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
        end else if (MACRO == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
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
  // The macro output is undefined after a cycle without a read, while the
  // wrapper's read data holds until the next read. A holding register keeps
  // the last word read and takes over whenever the last cycle was no read.
  reg                 ram_read_q;
  reg  [   WIDTH-1:0] ram_hold_q;
  reg  [   ROW_W-1:0] ram_row_q;

  // Padding bits of the macro word are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PADDED_W-1:0] ram_row_select;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   WIDTH-1:0] ram_read_word;

  always @(posedge clk) begin
    ram_read_q <= re;
    if (re) begin
      ram_row_q <= ram_read_row;
    end
    if (ram_read_q) begin
      ram_hold_q <= ram_read_word;
    end
  end

  // Rows past the last read as zero, so no select runs off the array
  wire [PADDED_W-1:0] ram_row_word[0:ROW_SLOTS-1];

  genvar slot;

  generate
    for (slot = 0; slot < ROW_SLOTS; slot = slot + 1) begin : g_slot
      if (slot < ROWS) begin : g_used
        assign ram_row_word[slot] = ram_row_rdata[PADDED_W*slot+:PADDED_W];
      end else begin : g_unused
        assign ram_row_word[slot] = {PADDED_W{1'b0}};
      end
    end
  endgenerate

  assign ram_row_select = ram_row_word[ram_row_q];

  assign ram_read_word  = ram_row_select[WIDTH-1:0];
  assign rdata          = ram_read_q ? ram_read_word : ram_hold_q;

endmodule
