// ============================================================================
// ms_skid.v : valid/ready pipeline register with skid entry
// ============================================================================

module ms_skid #(
    parameter WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              skid_in_ready_q;
  reg              skid_out_valid_q;
  reg  [WIDTH-1:0] skid_out_data_q;
  reg              skid_hold_valid_q;
  reg  [WIDTH-1:0] skid_hold_data_q;

  wire             skid_in_fire;
  wire             skid_out_load;
  wire             skid_hold_valid_next;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  // in_ready is a flop, so out_ready has no combinational path to it. A
  // beat taken while the output stalls waits in the hold entry.
  assign in_ready             = skid_in_ready_q;
  assign skid_in_fire         = in_valid & skid_in_ready_q;
  assign skid_out_load        = ~skid_out_valid_q | out_ready;
  assign skid_hold_valid_next = ~skid_out_load & (skid_hold_valid_q | skid_in_fire);

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_in_ready_q   <= 1'b0;
      skid_out_valid_q  <= 1'b0;
      skid_hold_valid_q <= 1'b0;
    end else begin
      skid_in_ready_q   <= ~skid_hold_valid_next;
      skid_hold_valid_q <= skid_hold_valid_next;
      if (skid_out_load) begin
        skid_out_valid_q <= skid_hold_valid_q | skid_in_fire;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Data
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (skid_out_load) begin
      skid_out_data_q <= skid_hold_valid_q ? skid_hold_data_q : in_data;
    end
    if (skid_in_fire && !skid_out_load) begin
      skid_hold_data_q <= in_data;
    end
  end

  assign out_valid = skid_out_valid_q;
  assign out_data  = skid_out_data_q;

endmodule
