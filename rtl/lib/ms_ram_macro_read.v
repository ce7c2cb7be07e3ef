// ============================================================================
// ms_ram_macro_read.v : read data of a macro-tiled RAM
// ============================================================================

module ms_ram_macro_read #(
    parameter WIDTH    = 32,
    parameter ROWS     = 1,
    parameter ROW_W    = 1,
    parameter PADDED_W = 32,
    parameter HOLD     = 1
) (
    input  wire                     clk,
    input  wire                     read,
    input  wire [        ROW_W-1:0] row,
    input  wire [ROWS*PADDED_W-1:0] row_rdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ROW_SLOTS = 1 << ROW_W;

  reg  [   ROW_W-1:0] ram_row_q;

  // Padding bits of the macro word are never read
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PADDED_W-1:0] ram_row_select;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [   WIDTH-1:0] ram_read_word;

  always @(posedge clk) begin
    if (read) begin
      ram_row_q <= row;
    end
  end

  // Rows past the last read as zero, so no select runs off the array
  wire [PADDED_W-1:0] ram_row_word[0:ROW_SLOTS-1];

  genvar slot;

  generate
    for (slot = 0; slot < ROW_SLOTS; slot = slot + 1) begin : g_slot
      if (slot < ROWS) begin : g_used
        assign ram_row_word[slot] = row_rdata[PADDED_W*slot+:PADDED_W];
      end else begin : g_unused
        assign ram_row_word[slot] = {PADDED_W{1'b0}};
      end
    end
  endgenerate

  assign ram_row_select = ram_row_word[ram_row_q];
  assign ram_read_word  = ram_row_select[WIDTH-1:0];

  generate
    if (HOLD != 0) begin : g_hold

      // The macro output is undefined after a cycle without a read, while
      // the wrapper's read data holds until the next read. A holding
      // register keeps the last word read and takes over whenever the last
      // cycle was no read.
      reg             ram_read_q;
      reg [WIDTH-1:0] ram_hold_q;

      always @(posedge clk) begin
        ram_read_q <= read;
        if (ram_read_q) begin
          ram_hold_q <= ram_read_word;
        end
      end

      assign rdata = ram_read_q ? ram_read_word : ram_hold_q;

    end else begin : g_no_hold

      // Macro output passed through
      assign rdata = ram_read_word;

    end
  endgenerate

endmodule
