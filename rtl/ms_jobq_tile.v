// ============================================================================
// ms_jobq_tile.v : tile commands of started jobs in start order
// ============================================================================

module ms_jobq_tile (
    clk,
    rst_n,
    start_valid,
    start_slot,
    start_rb_count,
    start_reload,
    start_spill,
    start_permute,
    start_fence,
    start_empty,
    start_stream,
    cmpl_slot,
    regs_slot_kill,
    jobq_tile_valid,
    dma_tile_ready,
    jobq_tile_info
);

  `include "ms_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire [MS_TAG_W-1:0] start_slot;
  input wire [MS_RB_W-1:0] start_rb_count;
  input wire start_reload;
  input wire start_spill;
  input wire start_permute;
  input wire start_fence;
  input wire start_empty;
  input wire start_stream;
  input wire [MS_TAG_W-1:0] cmpl_slot;
  input wire [MS_SLOTS-1:0] regs_slot_kill;
  output wire jobq_tile_valid;
  input wire dma_tile_ready;
  output wire [MS_TINFO_W-1:0] jobq_tile_info;

  // --------------------------------------------------------------------------
  // Per-slot job attributes
  // --------------------------------------------------------------------------
  reg [MS_SLOTS-1:0] job_pending_q;
  reg [MS_SLOTS-1:0] job_reload_q;
  reg [MS_SLOTS-1:0] job_spill_q;
  reg [MS_SLOTS-1:0] job_permute_q;
  reg [MS_SLOTS-1:0] job_fence_q;
  reg [MS_SLOTS-1:0] job_empty_q;
  reg [MS_SLOTS-1:0] job_stream_q;
  reg [MS_SLOTS*MS_RB_W-1:0] job_rb_count_q;

  reg [MS_TAG_W-1:0] issue_slot_q;
  reg [MS_RB_W-1:0] issue_tile_q;
  reg tile_valid_q;
  reg [MS_TINFO_W-1:0] tile_info_q;

  // --------------------------------------------------------------------------
  // Next command
  // --------------------------------------------------------------------------
  // A killed job that owns no stream frames stops at its next tile, which is
  // sent as the job's empty last tile. A stream job keeps one tile per RB.
  wire [MS_RB_W-1:0] job_rb_count[0:MS_SLOTS-1];
  wire [MS_RB_W-1:0] issue_rb_count = job_rb_count[issue_slot_q];
  wire issue_kill = regs_slot_kill[issue_slot_q];
  wire issue_empty = job_empty_q[issue_slot_q] | (issue_kill & ~job_stream_q[issue_slot_q]);
  wire [MS_RB_W-1:0] issue_tile_next = issue_tile_q + 1'b1;
  wire issue_last = issue_empty | (issue_tile_next == issue_rb_count);
  wire issue_fenced = job_fence_q[issue_slot_q] & ~job_empty_q[issue_slot_q] &
                      (issue_tile_q == 0) & (cmpl_slot != issue_slot_q);
  wire issue_load = ~tile_valid_q & job_pending_q[issue_slot_q] & ~issue_fenced;
  wire tile_fire = tile_valid_q & dma_tile_ready;
  wire tile_fire_last = tile_fire & tile_info_q[MS_TINFO_LAST];

  reg [MS_TINFO_W-1:0] issue_info;

  always @* begin
    issue_info                             = {MS_TINFO_W{1'b0}};
    issue_info[MS_TINFO_TAG_LSB+:MS_TAG_W] = issue_slot_q;
    issue_info[MS_TINFO_TILE_LSB+:MS_RB_W] = issue_tile_q;
    issue_info[MS_TINFO_RELOAD]            = job_reload_q[issue_slot_q];
    issue_info[MS_TINFO_SPILL]             = job_spill_q[issue_slot_q];
    issue_info[MS_TINFO_KILL]              = issue_kill | job_empty_q[issue_slot_q];
    issue_info[MS_TINFO_LAST]              = issue_last;
    issue_info[MS_TINFO_EMPTY]             = issue_empty;
    issue_info[MS_TINFO_PERMUTE]           = job_permute_q[issue_slot_q];
  end

  // --------------------------------------------------------------------------
  // Job attributes
  // --------------------------------------------------------------------------
  genvar s;
  generate
    for (s = 0; s < MS_SLOTS; s = s + 1) begin : g_slot
      localparam [MS_TAG_W-1:0] SLOT_ID = s;
      wire start_hit = start_valid & (start_slot == SLOT_ID);
      wire done_hit = tile_fire_last & (issue_slot_q == SLOT_ID);

      assign job_rb_count[s] = job_rb_count_q[s*MS_RB_W+:MS_RB_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          job_pending_q[s]                   <= 1'b0;
          job_reload_q[s]                    <= 1'b0;
          job_spill_q[s]                     <= 1'b0;
          job_permute_q[s]                   <= 1'b0;
          job_fence_q[s]                     <= 1'b0;
          job_empty_q[s]                     <= 1'b0;
          job_stream_q[s]                    <= 1'b0;
          job_rb_count_q[s*MS_RB_W+:MS_RB_W] <= {MS_RB_W{1'b0}};
        end else if (start_hit) begin
          job_pending_q[s]                   <= 1'b1;
          job_reload_q[s]                    <= start_reload;
          job_spill_q[s]                     <= start_spill;
          job_permute_q[s]                   <= start_permute;
          job_fence_q[s]                     <= start_fence;
          job_empty_q[s]                     <= start_empty;
          job_stream_q[s]                    <= start_stream;
          job_rb_count_q[s*MS_RB_W+:MS_RB_W] <= start_rb_count;
        end else if (done_hit) begin
          job_pending_q[s] <= 1'b0;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Command register
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_slot_q <= {MS_TAG_W{1'b0}};
      issue_tile_q <= {MS_RB_W{1'b0}};
      tile_valid_q <= 1'b0;
      tile_info_q  <= {MS_TINFO_W{1'b0}};
    end else begin
      if (tile_fire) begin
        tile_valid_q <= 1'b0;
        if (tile_info_q[MS_TINFO_LAST]) begin
          issue_slot_q <= issue_slot_q + 1'b1;
          issue_tile_q <= {MS_RB_W{1'b0}};
        end else begin
          issue_tile_q <= issue_tile_next;
        end
      end else if (issue_load) begin
        tile_valid_q <= 1'b1;
        tile_info_q  <= issue_info;
      end
    end
  end

  assign jobq_tile_valid = tile_valid_q;
  assign jobq_tile_info  = tile_info_q;

endmodule
