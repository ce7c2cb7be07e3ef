// ============================================================================
// ms_dma_cmdq.v : tile command queue with two readers
// ============================================================================

module ms_dma_cmdq (
    clk,
    rst_n,
    push_valid,
    push_ready,
    push_info,
    chn_valid,
    chn_pop,
    chn_info,
    vec_valid,
    vec_pop,
    vec_info
);

  `include "ms_defs.vh"

  localparam DEPTH = 4;
  localparam PTR_W = 3;
  localparam [PTR_W-1:0] DEPTH_PTR = DEPTH;

  input wire clk;
  input wire rst_n;
  input wire push_valid;
  output wire push_ready;
  input wire [MS_TINFO_W-1:0] push_info;
  output wire chn_valid;
  input wire chn_pop;
  output wire [MS_TINFO_W-1:0] chn_info;
  output wire vec_valid;
  input wire vec_pop;
  output wire [MS_TINFO_W-1:0] vec_info;

  reg  [MS_TINFO_W-1:0] cmdq_info_q   [0:DEPTH-1];
  reg  [     PTR_W-1:0] cmdq_wr_q;
  reg  [     PTR_W-1:0] cmdq_chn_q;
  reg  [     PTR_W-1:0] cmdq_vec_q;
  reg                   cmdq_ready_q;

  wire                  cmdq_push;
  wire                  cmdq_chn_pop;
  wire                  cmdq_vec_pop;
  wire [     PTR_W-1:0] cmdq_wr_next;
  wire [     PTR_W-1:0] cmdq_chn_next;
  wire [     PTR_W-1:0] cmdq_vec_next;
  wire [     PTR_W-1:0] cmdq_chn_used;
  wire [     PTR_W-1:0] cmdq_vec_used;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  // Pointers carry one wrap bit. Each reader keeps its own pointer, and an
  // entry is free once both have passed it.
  assign cmdq_push     = push_valid & cmdq_ready_q;
  assign cmdq_chn_pop  = chn_pop & chn_valid;
  assign cmdq_vec_pop  = vec_pop & vec_valid;
  assign cmdq_wr_next  = cmdq_wr_q + {{(PTR_W - 1) {1'b0}}, cmdq_push};
  assign cmdq_chn_next = cmdq_chn_q + {{(PTR_W - 1) {1'b0}}, cmdq_chn_pop};
  assign cmdq_vec_next = cmdq_vec_q + {{(PTR_W - 1) {1'b0}}, cmdq_vec_pop};
  assign cmdq_chn_used = cmdq_wr_next - cmdq_chn_next;
  assign cmdq_vec_used = cmdq_wr_next - cmdq_vec_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmdq_wr_q    <= {PTR_W{1'b0}};
      cmdq_chn_q   <= {PTR_W{1'b0}};
      cmdq_vec_q   <= {PTR_W{1'b0}};
      cmdq_ready_q <= 1'b0;
    end else begin
      cmdq_wr_q    <= cmdq_wr_next;
      cmdq_chn_q   <= cmdq_chn_next;
      cmdq_vec_q   <= cmdq_vec_next;
      cmdq_ready_q <= (cmdq_chn_used != DEPTH_PTR) & (cmdq_vec_used != DEPTH_PTR);
    end
  end

  always @(posedge clk) begin
    if (cmdq_push) begin
      cmdq_info_q[cmdq_wr_q[PTR_W-2:0]] <= push_info;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign push_ready = cmdq_ready_q;
  assign chn_valid  = (cmdq_chn_q != cmdq_wr_q);
  assign vec_valid  = (cmdq_vec_q != cmdq_wr_q);
  assign chn_info   = cmdq_info_q[cmdq_chn_q[PTR_W-2:0]];
  assign vec_info   = cmdq_info_q[cmdq_vec_q[PTR_W-2:0]];

endmodule
