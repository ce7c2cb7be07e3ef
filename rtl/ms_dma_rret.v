// ============================================================================
// ms_dma_rret.v : read data return into the tile banks
// ============================================================================

module ms_dma_rret (
    clk,
    rst_n,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    lookup_en,
    lookup_tag,
    lookup_entry,
    free,
    free_tag,
    chn_done,
    vec_done,
    burst_half,
    burst_sym,
    burst_error,
    dma_vec_wr_en,
    dma_vec_wr_half,
    dma_vec_wr_row,
    dma_vec_wr_data,
    dma_vec_wr_sym,
    dma_chn_wr_en,
    dma_chn_wr_half,
    dma_chn_wr_row,
    dma_chn_wr_data,
    dma_desc_valid,
    dma_desc_entry,
    dma_desc_beat,
    dma_desc_data,
    dma_desc_resp,
    rd_err_valid,
    rd_err_tag,
    rd_err_addr,
    rd_err_resp
);

  `include "ms_defs.vh"

  localparam TAG_W = MS_AXI_IDW;
  localparam COUNT_W = MS_DMA_BURST_W;
  localparam BANK_SEL_W = $clog2(MS_BANKS);
  localparam ROW_W = MS_DMA_OFS_W - BANK_SEL_W;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [TAG_W-1:0] axi_rid;
  input wire [MS_AXI_DW-1:0] axi_rdata;
  input wire [MS_DMA_RESP_W-1:0] axi_rresp;
  input wire axi_rlast;
  input wire axi_rvalid;
  output wire axi_rready;
  output wire lookup_en;
  output wire [TAG_W-1:0] lookup_tag;
  input wire [MS_DMA_TT_W-1:0] lookup_entry;
  output wire free;
  output wire [TAG_W-1:0] free_tag;
  output wire chn_done;
  output wire vec_done;
  output wire burst_half;
  output wire [MS_SYM_W-1:0] burst_sym;
  output wire burst_error;
  output wire [MS_BANKS-1:0] dma_vec_wr_en;
  output wire dma_vec_wr_half;
  output wire [MS_BANKS*MS_VEC_ROW_W-1:0] dma_vec_wr_row;
  output wire [MS_AXI_DW-1:0] dma_vec_wr_data;
  output wire [MS_SYM_W-1:0] dma_vec_wr_sym;
  output wire [MS_BANKS-1:0] dma_chn_wr_en;
  output wire dma_chn_wr_half;
  output wire [MS_BANKS*MS_CHN_ROW_W-1:0] dma_chn_wr_row;
  output wire [MS_AXI_DW-1:0] dma_chn_wr_data;
  output wire dma_desc_valid;
  output wire [MS_TAG_W-1:0] dma_desc_entry;
  output wire dma_desc_beat;
  output wire [MS_AXI_DW-1:0] dma_desc_data;
  output wire [MS_DMA_RESP_W-1:0] dma_desc_resp;
  output wire rd_err_valid;
  output wire [MS_TAG_W-1:0] rd_err_tag;
  output wire [MS_AXI_AW-1:0] rd_err_addr;
  output wire [MS_DMA_RESP_W-1:0] rd_err_resp;

  // --------------------------------------------------------------------------
  // Stage registers
  // --------------------------------------------------------------------------
  reg                              ret_rready_q;

  reg                              ret_valid_s0;
  reg  [                TAG_W-1:0] ret_id_s0;
  reg  [            MS_AXI_DW-1:0] ret_data_s0;
  reg  [        MS_DMA_RESP_W-1:0] ret_resp_s0;
  reg                              ret_last_s0;

  reg                              ret_valid_s1;
  reg  [            MS_AXI_DW-1:0] ret_data_s1;
  reg                              ret_beat_error_s1;
  reg  [        MS_DMA_RESP_W-1:0] ret_resp_s1;
  reg                              ret_last_s1;
  reg  [                TAG_W-1:0] ret_id_s1;
  reg  [              COUNT_W-1:0] ret_count_s1;
  reg                              ret_any_error_s1;
  reg  [        MS_DMA_RESP_W-1:0] ret_error_resp_s1;

  reg  [             MS_BANKS-1:0] ret_vec_en_s2;
  reg  [             MS_BANKS-1:0] ret_chn_en_s2;
  reg                              ret_half_s2;
  reg  [             MS_SYM_W-1:0] ret_sym_s2;
  reg  [             MS_SYM_W-1:0] ret_wr_sym_s2;
  reg  [             MS_SYM_W-1:0] ret_yrec_sym_s1;
  reg  [MS_BANKS*MS_VEC_ROW_W-1:0] ret_vec_row_s2;
  reg  [MS_BANKS*MS_CHN_ROW_W-1:0] ret_chn_row_s2;
  reg  [            MS_AXI_DW-1:0] ret_bank_data_s2;
  reg                              ret_desc_valid_s2;
  reg  [             MS_TAG_W-1:0] ret_owner_s2;
  reg                              ret_desc_beat_s2;
  reg  [        MS_DMA_RESP_W-1:0] ret_resp_s2;
  reg                              ret_free_s2;
  reg  [                TAG_W-1:0] ret_id_s2;
  reg                              ret_chn_done_s2;
  reg                              ret_vec_done_s2;
  reg                              ret_burst_error_s2;
  reg                              ret_err_valid_s2;
  reg  [       MS_DMA_BEAT_AW-1:0] ret_addr_s2;
  reg  [        MS_DMA_RESP_W-1:0] ret_error_resp_s2;

  // Per-tag beat count and first error
  wire [              COUNT_W-1:0] ret_count          [0:MS_READ_TAGS-1];
  wire                             ret_error          [0:MS_READ_TAGS-1];
  wire [        MS_DMA_RESP_W-1:0] ret_error_resp     [0:MS_READ_TAGS-1];
  wire [           MS_BANK_DW-1:0] ret_word_s1        [    0:MS_BANKS-1];

  wire [              COUNT_W-1:0] ret_count_s0;
  wire                             ret_prior_error_s0;
  wire [        MS_DMA_RESP_W-1:0] ret_prior_resp_s0;
  wire                             ret_beat_error_s0;

  wire [        MS_DMA_DEST_W-1:0] ret_dest_s1;
  wire                             ret_half_s1;
  wire [             MS_SYM_W-1:0] ret_sym_s1;
  wire                             ret_yrec_s1;
  wire                             ret_yrec_wide_s1;
  wire [             MS_TAG_W-1:0] ret_owner_s1;
  wire [       MS_DMA_BEAT_AW-1:0] ret_addr_s1;
  wire [         MS_DMA_OFS_W-1:0] ret_low_s1;
  wire [         MS_DMA_OFS_W-1:0] ret_high_s1;
  wire [         MS_DMA_OFS_W-1:0] ret_base_s1;
  wire [           BANK_SEL_W-1:0] ret_rotate_s1;
  wire [                ROW_W-1:0] ret_row_s1;
  wire [             MS_BANKS-1:0] ret_wrap_s1;
  wire [             MS_BANKS-1:0] ret_in_run_s1;
  wire [MS_BANKS*MS_VEC_ROW_W-1:0] ret_bank_row_s1;
  wire [            MS_AXI_DW-1:0] ret_bank_data_s1;
  wire                             ret_store_s1;
  wire                             ret_done_s1;

  genvar tag;
  genvar bank;

  // --------------------------------------------------------------------------
  // Stage 0: input registers and tag table read
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_rready_q <= 1'b0;
      ret_valid_s0 <= 1'b0;
    end else begin
      ret_rready_q <= 1'b1;
      ret_valid_s0 <= axi_rvalid & ret_rready_q;
    end
  end

  always @(posedge clk) begin
    if (axi_rvalid) begin
      ret_id_s0   <= axi_rid;
      ret_data_s0 <= axi_rdata;
      ret_resp_s0 <= axi_rresp;
      ret_last_s0 <= axi_rlast;
    end
  end

  assign axi_rready         = ret_rready_q;
  assign lookup_en          = ret_valid_s0;
  assign lookup_tag         = ret_id_s0;

  // --------------------------------------------------------------------------
  // Per-tag beat count
  // --------------------------------------------------------------------------
  assign ret_count_s0       = ret_count[ret_id_s0];
  assign ret_prior_error_s0 = ret_error[ret_id_s0];
  assign ret_prior_resp_s0  = ret_error_resp[ret_id_s0];
  assign ret_beat_error_s0  = ret_resp_s0[1];

  generate
    for (tag = 0; tag < MS_READ_TAGS; tag = tag + 1) begin : g_tag
      localparam [TAG_W-1:0] TAG_ID = tag;
      wire                     hit = ret_valid_s0 & (ret_id_s0 == TAG_ID);
      reg  [      COUNT_W-1:0] count_q;
      reg                      error_q;
      reg  [MS_DMA_RESP_W-1:0] error_resp_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q      <= {COUNT_W{1'b0}};
          error_q      <= 1'b0;
          error_resp_q <= {MS_DMA_RESP_W{1'b0}};
        end else if (hit) begin
          if (ret_last_s0) begin
            count_q <= {COUNT_W{1'b0}};
            error_q <= 1'b0;
          end else begin
            count_q <= ret_count_s0 + 1'b1;
            error_q <= ret_prior_error_s0 | ret_beat_error_s0;
          end
          if (!ret_prior_error_s0) begin
            error_resp_q <= ret_resp_s0;
          end
        end
      end

      assign ret_count[tag]      = count_q;
      assign ret_error[tag]      = error_q;
      assign ret_error_resp[tag] = error_resp_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_s1 <= 1'b0;
    end else begin
      ret_valid_s1 <= ret_valid_s0;
    end
  end

  always @(posedge clk) begin
    if (ret_valid_s0) begin
      ret_data_s1       <= ret_data_s0;
      ret_beat_error_s1 <= ret_beat_error_s0;
      ret_resp_s1       <= ret_resp_s0;
      ret_last_s1       <= ret_last_s0;
      ret_id_s1         <= ret_id_s0;
      ret_count_s1      <= ret_count_s0;
      ret_any_error_s1  <= ret_prior_error_s0 | ret_beat_error_s0;
      ret_error_resp_s1 <= ret_prior_error_s0 ? ret_prior_resp_s0 : ret_resp_s0;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: word offsets and bank rotation
  // --------------------------------------------------------------------------
  // Word p of the beat has offset base + p and goes to bank (base + p) mod 8,
  // so bank b takes word (b - base) mod 8. Banks below the rotation hold the
  // words that wrapped into the next row. Descriptor beats have a base of
  // zero, so they pass unrotated.
  assign ret_dest_s1 = lookup_entry[MS_DMA_TT_DEST_LSB+:MS_DMA_DEST_W];
  assign ret_half_s1 = lookup_entry[MS_DMA_TT_HALF];
  assign ret_sym_s1 = lookup_entry[MS_DMA_TT_SYM_LSB+:MS_SYM_W];
  assign ret_yrec_s1 = lookup_entry[MS_DMA_TT_YREC];
  assign ret_yrec_wide_s1 = lookup_entry[MS_DMA_TT_YREC8];
  assign ret_owner_s1 = lookup_entry[MS_DMA_TT_ID_LSB+:MS_TAG_W];
  assign ret_addr_s1 = lookup_entry[MS_DMA_TT_ADDR_LSB+:MS_DMA_BEAT_AW];
  assign ret_low_s1 = lookup_entry[MS_DMA_TT_LOW_LSB+:MS_DMA_OFS_W];
  assign ret_high_s1 = lookup_entry[MS_DMA_TT_HIGH_LSB+:MS_DMA_OFS_W];
  assign ret_base_s1  = lookup_entry[MS_DMA_TT_BASE_LSB+:MS_DMA_OFS_W] + {
                          {(MS_DMA_OFS_W - COUNT_W - BANK_SEL_W) {1'b0}},
                          ret_count_s1,
                          {BANK_SEL_W{1'b0}}
                        };

  assign ret_rotate_s1 = ret_base_s1[BANK_SEL_W-1:0];
  assign ret_row_s1 = ret_base_s1[MS_DMA_OFS_W-1:BANK_SEL_W];
  assign ret_wrap_s1 = ~({MS_BANKS{1'b1}} << ret_rotate_s1);
  assign ret_store_s1 = ret_valid_s1 & ~ret_beat_error_s1;
  assign ret_done_s1 = ret_valid_s1 & ret_last_s1;

  generate
    for (bank = 0; bank < MS_BANKS; bank = bank + 1) begin : g_bank
      localparam [BANK_SEL_W-1:0] BANK_ID = bank;
      wire                    wrapped = ret_wrap_s1[bank];
      wire [  BANK_SEL_W-1:0] word = BANK_ID - ret_rotate_s1;
      wire [       ROW_W-1:0] row = ret_row_s1 + {{(ROW_W - 1) {1'b0}}, wrapped};
      wire [MS_DMA_OFS_W-1:0] offset = {row, BANK_ID};

      assign ret_in_run_s1[bank] = ($signed(
          offset
      ) >= $signed(
          ret_low_s1
      )) && ($signed(
          offset
      ) < $signed(
          ret_high_s1
      ));
      assign ret_bank_row_s1[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W] = row[MS_VEC_ROW_W-1:0];
      assign ret_word_s1[bank] = ret_data_s1[bank*MS_BANK_DW+:MS_BANK_DW];
      assign ret_bank_data_s1[bank*MS_BANK_DW+:MS_BANK_DW] = ret_word_s1[word];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Run of a reloaded beat
  // --------------------------------------------------------------------------
  // The y' records of a reloaded tile are read as one block, so a burst can
  // cross runs. A beat holds one record of up to 4 layers, vector r of the
  // half in row r, or half of an 8-layer record, vector r in rows 2 r and
  // 2 r + 1. It names run r div 12. The run is found in stage 1, so the
  // write's run leaves from a register.
  localparam INT_W = 32;
  localparam RUN_ROWS = MS_SUBCARRIERS * MS_YREC_WORDS / MS_BANKS;
  localparam RUN_ROWS8 = MS_SUBCARRIERS * MS_YREC8_WORDS / MS_BANKS;

  integer             run;
  wire    [INT_W-1:0] ret_yrec_row_s1;

  assign ret_yrec_row_s1 = {{(INT_W - MS_VEC_ROW_W) {1'b0}}, ret_bank_row_s1[MS_VEC_ROW_W-1:0]};

  always @(*) begin
    ret_yrec_sym_s1 = {MS_SYM_W{1'b0}};
    for (run = 1; run < MS_SYMBOLS; run = run + 1) begin
      if (ret_yrec_row_s1 >= $unsigned(run * (ret_yrec_wide_s1 ? RUN_ROWS8 : RUN_ROWS))) begin
        ret_yrec_sym_s1 = run[MS_SYM_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: bank writes, descriptor beats and burst completion
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_vec_en_s2     <= {MS_BANKS{1'b0}};
      ret_chn_en_s2     <= {MS_BANKS{1'b0}};
      ret_desc_valid_s2 <= 1'b0;
      ret_free_s2       <= 1'b0;
      ret_chn_done_s2   <= 1'b0;
      ret_vec_done_s2   <= 1'b0;
      ret_err_valid_s2  <= 1'b0;
    end else begin
      ret_vec_en_s2 <= {MS_BANKS{ret_store_s1 & (ret_dest_s1 == MS_DMA_DEST_VEC)}} & ret_in_run_s1;
      ret_chn_en_s2 <= {MS_BANKS{ret_store_s1 & (ret_dest_s1 == MS_DMA_DEST_CHN)}} & ret_in_run_s1;
      ret_desc_valid_s2 <= ret_valid_s1 & (ret_dest_s1 == MS_DMA_DEST_DESC);
      ret_free_s2 <= ret_done_s1;
      ret_chn_done_s2 <= ret_done_s1 & (ret_dest_s1 == MS_DMA_DEST_CHN);
      ret_vec_done_s2 <= ret_done_s1 & (ret_dest_s1 == MS_DMA_DEST_VEC);
      ret_err_valid_s2 <= ret_done_s1 & ret_any_error_s1 & (ret_dest_s1 != MS_DMA_DEST_DESC);
    end
  end

  generate
    for (bank = 0; bank < MS_BANKS; bank = bank + 1) begin : g_row
      wire [MS_VEC_ROW_W-1:0] row_s1 = ret_bank_row_s1[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W];

      always @(posedge clk) begin
        if (ret_valid_s1) begin
          ret_vec_row_s2[bank*MS_VEC_ROW_W+:MS_VEC_ROW_W] <= row_s1;
          ret_chn_row_s2[bank*MS_CHN_ROW_W+:MS_CHN_ROW_W] <= row_s1[MS_CHN_ROW_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ret_valid_s1) begin
      ret_half_s2        <= ret_half_s1;
      ret_sym_s2         <= ret_sym_s1;
      ret_wr_sym_s2      <= ret_yrec_s1 ? ret_yrec_sym_s1 : ret_sym_s1;
      ret_bank_data_s2   <= ret_bank_data_s1;
      ret_owner_s2       <= ret_owner_s1;
      ret_desc_beat_s2   <= ret_count_s1[0];
      ret_resp_s2        <= ret_resp_s1;
      ret_id_s2          <= ret_id_s1;
      ret_burst_error_s2 <= ret_any_error_s1;
      ret_addr_s2        <= ret_addr_s1;
      ret_error_resp_s2  <= ret_error_resp_s1;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign free            = ret_free_s2;
  assign free_tag        = ret_id_s2;
  assign chn_done        = ret_chn_done_s2;
  assign vec_done        = ret_vec_done_s2;
  assign burst_half      = ret_half_s2;
  assign burst_sym       = ret_sym_s2;
  assign burst_error     = ret_burst_error_s2;

  assign dma_vec_wr_en   = ret_vec_en_s2;
  assign dma_vec_wr_half = ret_half_s2;
  assign dma_vec_wr_row  = ret_vec_row_s2;
  assign dma_vec_wr_data = ret_bank_data_s2;
  assign dma_vec_wr_sym  = ret_wr_sym_s2;
  assign dma_chn_wr_en   = ret_chn_en_s2;
  assign dma_chn_wr_half = ret_half_s2;
  assign dma_chn_wr_row  = ret_chn_row_s2;
  assign dma_chn_wr_data = ret_bank_data_s2;

  assign dma_desc_valid  = ret_desc_valid_s2;
  assign dma_desc_entry  = ret_owner_s2;
  assign dma_desc_beat   = ret_desc_beat_s2;
  assign dma_desc_data   = ret_bank_data_s2;
  assign dma_desc_resp   = ret_resp_s2;

  assign rd_err_valid    = ret_err_valid_s2;
  assign rd_err_tag      = ret_owner_s2;
  assign rd_err_addr     = {ret_addr_s2, {MS_DMA_BYTE_W{1'b0}}};
  assign rd_err_resp     = ret_error_resp_s2;

endmodule
