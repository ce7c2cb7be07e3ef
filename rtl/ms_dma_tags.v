// ============================================================================
// ms_dma_tags.v : read tag pool and tag table
// ============================================================================

module ms_dma_tags (
    clk,
    rst_n,
    alloc_ready,
    alloc_tag,
    alloc,
    alloc_entry,
    lookup_en,
    lookup_tag,
    lookup_entry,
    free,
    free_tag
);

  `include "ms_defs.vh"

  localparam TAG_W = MS_AXI_IDW;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  output wire alloc_ready;
  output reg [TAG_W-1:0] alloc_tag;
  input wire alloc;
  input wire [MS_DMA_TT_W-1:0] alloc_entry;
  input wire lookup_en;
  input wire [TAG_W-1:0] lookup_tag;
  output wire [MS_DMA_TT_W-1:0] lookup_entry;
  input wire free;
  input wire [TAG_W-1:0] free_tag;

  reg     [MS_READ_TAGS-1:0] tags_free_q;
  wire    [MS_READ_TAGS-1:0] tags_alloc_mask;
  wire    [MS_READ_TAGS-1:0] tags_free_mask;

  integer                    index;

  // --------------------------------------------------------------------------
  // Free pool
  // --------------------------------------------------------------------------
  // The lowest free tag is offered. A tag freed in the same cycle becomes
  // available in the next one.
  always @(*) begin
    alloc_tag = {TAG_W{1'b0}};
    for (index = MS_READ_TAGS - 1; index >= 0; index = index - 1) begin
      if (tags_free_q[index]) begin
        alloc_tag = index[TAG_W-1:0];
      end
    end
  end

  assign alloc_ready     = |tags_free_q;
  assign tags_alloc_mask = {{(MS_READ_TAGS - 1) {1'b0}}, alloc} << alloc_tag;
  assign tags_free_mask  = {{(MS_READ_TAGS - 1) {1'b0}}, free} << free_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_free_q <= {MS_READ_TAGS{1'b1}};
    end else begin
      tags_free_q <= (tags_free_q & ~tags_alloc_mask) | tags_free_mask;
    end
  end

  // --------------------------------------------------------------------------
  // Tag table
  // --------------------------------------------------------------------------
  // An entry is written when its burst is issued and read for every returning
  // beat, one cycle after lookup_en.
  ms_ram_1r1w #(
      .DEPTH(MS_READ_TAGS),
      .WIDTH(MS_DMA_TT_W)
  ) u_table (
      .clk  (clk),
      .re   (lookup_en),
      .raddr(lookup_tag),
      .rdata(lookup_entry),
      .we   (alloc),
      .waddr(alloc_tag),
      .wdata(alloc_entry)
  );

endmodule
