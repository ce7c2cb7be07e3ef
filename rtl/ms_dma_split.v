// ============================================================================
// ms_dma_split.v : burst length at 16 beats and 4 KB
// ============================================================================

module ms_dma_split (
    split_page_beat,
    split_remaining,
    split_len
);

  `include "ms_defs.vh"

  input wire [MS_DMA_PAGE_BEAT_W-1:0] split_page_beat;
  input wire [MS_DMA_RUN_BEATS_W-1:0] split_remaining;
  output wire [MS_DMA_LEN_W-1:0] split_len;

  localparam PAGE_LEFT_W = MS_DMA_PAGE_BEAT_W + 1;
  localparam [PAGE_LEFT_W-1:0] PAGE_BEATS = 1 << MS_DMA_PAGE_BEAT_W;
  localparam [PAGE_LEFT_W-1:0] BURST_MAX = MS_BURST_BEATS;

  wire [       PAGE_LEFT_W-1:0] split_page_left;
  wire [       PAGE_LEFT_W-1:0] split_cap;
  wire [MS_DMA_RUN_BEATS_W-1:0] split_cap_wide;
  wire                          split_run_end;

  // Beats to the page end, then the burst limit, then the run end
  assign split_page_left = PAGE_BEATS - {1'b0, split_page_beat};
  assign split_cap = (split_page_left < BURST_MAX) ? split_page_left : BURST_MAX;
  assign split_cap_wide = {{(MS_DMA_RUN_BEATS_W - PAGE_LEFT_W) {1'b0}}, split_cap};
  assign split_run_end = (split_remaining < split_cap_wide);
  assign split_len       = split_run_end ? split_remaining[MS_DMA_LEN_W-1:0] :
                                           split_cap[MS_DMA_LEN_W-1:0];

endmodule
