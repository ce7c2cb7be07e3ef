// ============================================================================
// ms_rst_sync.v : reset synchronizer, asynchronous assert
// ============================================================================

module ms_rst_sync (
    input  wire clk,
    input  wire rst_n_async,
    output wire rst_n_sync
);

  // The two stages are separate registers because only the last one drives
  // asynchronous resets.
  reg sync_meta_q;
  reg sync_out_q;

  always @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      sync_meta_q <= 1'b0;
      sync_out_q  <= 1'b0;
    end else begin
      sync_meta_q <= 1'b1;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign rst_n_sync = sync_out_q;

endmodule
