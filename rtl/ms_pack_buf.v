// ============================================================================
// ms_pack_buf.v : output buffer of vector entries
// ============================================================================

module ms_pack_buf #(
    parameter DEPTH = 32,
    parameter WIDTH = 64
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push_valid,
    input  wire [          WIDTH-1:0] push_data,
    input  wire                       push_close,
    output wire                       pop_valid,
    input  wire                       pop_ready,
    output wire [          WIDTH-1:0] pop_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  // DEPTH is a power of two, so the pointers wrap by overflow. The writer
  // holds credits for DEPTH entries and never pushes into a full buffer.
  localparam ADDR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);

  reg  [ ADDR_W-1:0] buf_wr_ptr_q;
  reg  [ ADDR_W-1:0] buf_rd_ptr_q;
  reg  [COUNT_W-1:0] buf_stored_q;
  reg                buf_pending_q;
  reg                buf_head_valid_q;
  reg  [  WIDTH-1:0] buf_head_q;
  reg                buf_head_close_q;
  reg  [COUNT_W-1:0] buf_closes_q;
  reg                buf_offer_q;

  wire               buf_pop;
  wire               buf_read;
  wire [COUNT_W-1:0] buf_stored_push;
  wire [  WIDTH-1:0] buf_ram_data;
  wire               buf_ram_close;
  wire [COUNT_W-1:0] buf_closes_in;
  wire [COUNT_W-1:0] buf_closes_out;
  wire               buf_offer_stay;
  wire               buf_offer_next;

  // --------------------------------------------------------------------------
  // Read scheduling
  // --------------------------------------------------------------------------
  // An entry written in this cycle is counted from the next, so a read never
  // meets a write of its own address. The head register takes the RAM data
  // one cycle after the read.
  // The count is added before the read select, which comes late
  assign buf_stored_push = buf_stored_q + {{(COUNT_W - 1) {1'b0}}, push_valid};
  assign buf_pop = pop_ready & buf_offer_q;
  assign buf_read = (buf_stored_q != {COUNT_W{1'b0}}) & ~buf_pending_q &
                    (~buf_head_valid_q | buf_pop);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr_q     <= {ADDR_W{1'b0}};
      buf_rd_ptr_q     <= {ADDR_W{1'b0}};
      buf_stored_q     <= {COUNT_W{1'b0}};
      buf_pending_q    <= 1'b0;
      buf_head_valid_q <= 1'b0;
    end else begin
      if (push_valid) begin
        buf_wr_ptr_q <= buf_wr_ptr_q + 1'b1;
      end
      if (buf_read) begin
        buf_rd_ptr_q <= buf_rd_ptr_q + 1'b1;
      end
      buf_stored_q  <= buf_read ? buf_stored_push - 1'b1 : buf_stored_push;
      buf_pending_q <= buf_read;
      if (buf_pending_q) begin
        buf_head_valid_q <= 1'b1;
      end else if (buf_pop) begin
        buf_head_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (buf_pending_q) begin
      buf_head_q <= buf_ram_data;
    end
  end

  // --------------------------------------------------------------------------
  // Run release
  // --------------------------------------------------------------------------
  // The head is offered only while a closing entry (its own or a later one)
  // is held, so the first entry of a run leaves only after the run has
  // ended. The offer is registered, with the pop choosing between the two
  // next values, to keep the counter off the pop path.
  assign buf_closes_in = buf_closes_q + {{(COUNT_W - 1) {1'b0}}, push_valid & push_close};
  assign buf_closes_out = buf_closes_in - {{(COUNT_W - 1) {1'b0}}, buf_head_close_q};
  assign buf_offer_stay = (buf_pending_q | buf_head_valid_q) & (buf_closes_in != {COUNT_W{1'b0}});
  assign buf_offer_next = buf_pop ? buf_pending_q & (buf_closes_out != {COUNT_W{1'b0}}) :
                                    buf_offer_stay;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_head_close_q <= 1'b0;
      buf_closes_q     <= {COUNT_W{1'b0}};
      buf_offer_q      <= 1'b0;
    end else begin
      if (buf_pending_q) begin
        buf_head_close_q <= buf_ram_close;
      end
      buf_closes_q <= buf_pop ? buf_closes_out : buf_closes_in;
      buf_offer_q  <= buf_offer_next;
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  ms_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH + 1)
  ) u_ram (
      .clk  (clk),
      .re   (buf_read),
      .raddr(buf_rd_ptr_q),
      .rdata({buf_ram_close, buf_ram_data}),
      .we   (push_valid),
      .waddr(buf_wr_ptr_q),
      .wdata({push_close, push_data})
  );

  assign pop_valid = buf_offer_q;
  assign pop_data = buf_head_q;
  assign count     = buf_stored_q + {{(COUNT_W - 1) {1'b0}}, buf_pending_q} +
                     {{(COUNT_W - 1) {1'b0}}, buf_head_valid_q};

endmodule
