// ============================================================================
// ms_pack_order.v : layer reorder, flag counts and byte address
// ============================================================================

module ms_pack_order (
    clk,
    rst_n,
    regs_slot_desc,
    llr_vec_valid,
    llr_vec_marker,
    llr_vec_info,
    llr_vec_index,
    llr_vec_llr,
    llr_vec_clip,
    llr_vec_miss,
    llr_vec_perm,
    order_valid,
    order_marker,
    order_info,
    order_index,
    order_subcarrier,
    order_stream,
    order_bytes,
    order_data,
    order_addr,
    order_clipped,
    order_missing
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire llr_vec_valid;
  input wire llr_vec_marker;
  input wire [MS_TINFO_W-1:0] llr_vec_info;
  input wire [MS_VEC_IDX_W-1:0] llr_vec_index;
  input wire [MS_PACK_LLR_W-1:0] llr_vec_llr;
  input wire [MS_PACK_BITS-1:0] llr_vec_clip;
  input wire [MS_PACK_BITS-1:0] llr_vec_miss;
  input wire [MS_VSIDE_PERM_W-1:0] llr_vec_perm;
  output wire order_valid;
  output wire order_marker;
  output wire [MS_TINFO_W-1:0] order_info;
  output wire [MS_VEC_IDX_W-1:0] order_index;
  output wire [MS_SC_W-1:0] order_subcarrier;
  output wire order_stream;
  output wire [MS_PACK_BYTES_W-1:0] order_bytes;
  output wire [MS_PACK_LLR_W-1:0] order_data;
  output wire [MS_AXI_AW-1:0] order_addr;
  output wire [MS_PACK_BYTES_W-1:0] order_clipped;
  output wire [MS_PACK_BYTES_W-1:0] order_missing;

  localparam ROW_W = MS_PACK_SYMBOL_BITS * MS_LLR_W;
  localparam BYTES = MS_PACK_BITS;
  localparam BYTES_W = MS_PACK_BYTES_W;
  localparam DATA_W = MS_PACK_LLR_W;
  localparam PITCH_W = MS_PACK_PITCH_W;
  localparam LAYER_W = MS_RR8_PERM_W;
  localparam BITS_W = $clog2(MS_PACK_SYMBOL_BITS + 1);
  localparam SYMBOLS_W = BYTES_W - 1;
  localparam GROUPS = BYTES / MS_PACK_SYMBOL_BITS;
  localparam GROUP_COUNT_W = BITS_W;
  localparam SUBCARRIER_W = 13;
  localparam RB_OFFSET_W = SUBCARRIER_W + BYTES_W;
  localparam SC_OFFSET_W = MS_SC_W + BYTES_W;
  localparam HALF_W = 16;
  localparam PITCH_PART_W = HALF_W + MS_SYM_W;
  localparam CARRY_W = 5;
  localparam ADDR_LOW_W = HALF_W + CARRY_W;
  localparam ADDR_HIGH_W = MS_AXI_AW - HALF_W;
  // t = index div 12 for index below 168, as (index * 171) >> 11
  localparam SYMBOL_SHIFT = 11;
  localparam SYMBOL_PRODUCT_W = SYMBOL_SHIFT + MS_SYM_W;
  localparam [MS_VEC_IDX_W-1:0] SYMBOL_MUL = 171;
  localparam [BITS_W-1:0] BITS_QPSK = 2;
  localparam [SYMBOLS_W-1:0] SYMBOLS_ONE = 1;

  genvar layer;
  genvar byte_index;

  // --------------------------------------------------------------------------
  // Job parameters of the vector
  // --------------------------------------------------------------------------
  wire [           MS_TAG_W-1:0] in_tag;
  wire [          MS_DESC_W-1:0] in_desc;
  wire [           MS_D_N_W-1:0] in_layers;
  wire [         MS_D_MOD_W-1:0] in_mod;
  wire [          MS_AXI_AW-1:0] in_base;
  wire [            PITCH_W-1:0] in_pitch;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   SYMBOL_PRODUCT_W-1:0] in_symbol_product;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           MS_SYM_W-1:0] in_symbol;
  wire [             BITS_W-1:0] in_bits;
  wire [              BYTES-1:0] in_flag_mask;
  reg  [ROW_W*MS_MAX_LAYERS-1:0] in_rows;

  assign in_tag            = llr_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W];
  assign in_desc           = regs_slot_desc[MS_DESC_W*in_tag+:MS_DESC_W];
  assign in_layers         = in_desc[MS_D_N_LSB+:MS_D_N_W];
  assign in_mod            = in_desc[MS_D_MOD_LSB+:MS_D_MOD_W];
  assign in_base           = {
    in_desc[MS_D_LLR_HI_LSB+:MS_AXI_AW-PITCH_W], in_desc[MS_D_LLR_LO_LSB+:PITCH_W]
  };
  assign in_pitch          = in_desc[MS_D_LLR_PITCH_LSB+:PITCH_W];
  assign in_symbol_product = llr_vec_index * SYMBOL_MUL;
  assign in_symbol         = in_symbol_product[SYMBOL_SHIFT+:MS_SYM_W];

  // Flags of bit b of position k at 8 k + b count for k < N and b < Q
  assign in_bits           = {1'b0, in_mod, 1'b0} + BITS_QPSK;

  generate
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_flag
      localparam integer FLAG_POSITION = byte_index / 8;
      localparam integer FLAG_BIT = byte_index % 8;
      assign in_flag_mask[byte_index] = (FLAG_POSITION[MS_D_N_W-1:0] < in_layers) &&
                                        (FLAG_BIT[BITS_W-1:0] < in_bits);
    end
  endgenerate

  // Original layer n takes the position k whose perm_k is n
  generate
    for (layer = 0; layer < MS_MAX_LAYERS; layer = layer + 1) begin : g_layer
      reg [ROW_W-1:0] row;
      integer position;
      always @(*) begin
        row = {ROW_W{1'b0}};
        for (position = 0; position < MS_MAX_LAYERS; position = position + 1) begin
          if (position[MS_D_N_W-1:0] < in_layers &&
              llr_vec_perm[LAYER_W*position+:LAYER_W] == layer) begin
            row = row | llr_vec_llr[ROW_W*position+:ROW_W];
          end
        end
        in_rows[ROW_W*layer+:ROW_W] = row;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stage 1: reorder
  // --------------------------------------------------------------------------
  reg                           s1_valid;
  reg                           s1_marker;
  reg [         MS_TINFO_W-1:0] s1_info;
  reg [       MS_VEC_IDX_W-1:0] s1_index;
  reg                           s1_stream;
  reg [           MS_D_N_W-1:0] s1_layers;
  reg [         MS_D_MOD_W-1:0] s1_mod;
  reg [          MS_AXI_AW-1:0] s1_base;
  reg [            PITCH_W-1:0] s1_pitch;
  reg [           MS_SYM_W-1:0] s1_symbol;
  reg [ROW_W*MS_MAX_LAYERS-1:0] s1_rows;
  reg [              BYTES-1:0] s1_clip;
  reg [              BYTES-1:0] s1_miss;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= llr_vec_valid;
    end
  end

  always @(posedge clk) begin
    if (llr_vec_valid) begin
      s1_marker <= llr_vec_marker;
      s1_info   <= llr_vec_info;
      s1_index  <= llr_vec_index;
      s1_stream <= in_desc[MS_D_FLAG_STREAM];
      s1_layers <= in_layers;
      s1_mod    <= in_mod;
      s1_base   <= in_base;
      s1_pitch  <= in_pitch;
      s1_symbol <= in_symbol;
      s1_rows   <= in_rows;
      s1_clip   <= llr_vec_clip & in_flag_mask;
      s1_miss   <= llr_vec_miss & in_flag_mask;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: compact to Q bytes per layer, partial products
  // --------------------------------------------------------------------------
  // Byte i of the vector is bit (i mod Q) of layer (i div Q), with Q from
  // 2 to 8. Bytes at or past N Q are zero.
  wire [             BYTES_W-1:0] s1_bytes;
  wire [              DATA_W-1:0] s1_packed;
  wire [        SUBCARRIER_W-1:0] s1_rb_first;
  wire [             MS_SC_W-1:0] s1_subcarrier;
  wire [        PITCH_PART_W-1:0] s1_pitch_low;
  wire [        PITCH_PART_W-1:0] s1_pitch_high;
  wire [           SYMBOLS_W-1:0] s1_symbols;
  wire [GROUPS*GROUP_COUNT_W-1:0] s1_clip_counts;
  wire [GROUPS*GROUP_COUNT_W-1:0] s1_miss_counts;

  assign s1_symbols = {{(SYMBOLS_W - MS_D_N_W) {1'b0}}, s1_layers} *
                      ({{(SYMBOLS_W - MS_D_MOD_W) {1'b0}}, s1_mod} + SYMBOLS_ONE);
  assign s1_bytes = {s1_symbols, 1'b0};
  assign s1_rb_first    = {s1_info[MS_TINFO_TILE_LSB+:MS_RB_W], 3'b000} +
                          {1'b0, s1_info[MS_TINFO_TILE_LSB+:MS_RB_W], 2'b00};
  // sc = index - 12 t, taken modulo 16
  assign s1_subcarrier = s1_index[MS_SC_W-1:0] - ({s1_symbol[0], 3'b000} + {s1_symbol[1:0], 2'b00});
  assign s1_pitch_low   = s1_pitch[HALF_W-1:0] * s1_symbol;
  assign s1_pitch_high  = s1_pitch[PITCH_W-1:HALF_W] * s1_symbol;

  generate
    for (byte_index = 0; byte_index < BYTES; byte_index = byte_index + 1) begin : g_byte
      localparam integer QPSK_LAYER = byte_index / 2;
      localparam integer QPSK_BIT = byte_index % 2;
      localparam integer QAM16_LAYER = byte_index / 4;
      localparam integer QAM16_BIT = byte_index % 4;
      localparam integer QAM64_LAYER = byte_index / 6;
      localparam integer QAM64_BIT = byte_index % 6;
      localparam integer QAM256_LAYER = byte_index / 8;
      localparam integer QAM256_BIT = byte_index % 8;
      reg [MS_LLR_W-1:0] value;

      always @(*) begin
        case (s1_mod)
          MS_MOD_QPSK:  value = s1_byte_of(s1_rows, QPSK_LAYER, QPSK_BIT);
          MS_MOD_QAM16: value = s1_byte_of(s1_rows, QAM16_LAYER, QAM16_BIT);
          MS_MOD_QAM64: value = s1_byte_of(s1_rows, QAM64_LAYER, QAM64_BIT);
          default:      value = s1_byte_of(s1_rows, QAM256_LAYER, QAM256_BIT);
        endcase
      end

      assign s1_packed[MS_LLR_W*byte_index+:MS_LLR_W] = (byte_index < s1_bytes) ? value :
                                                          {MS_LLR_W{1'b0}};
    end

    for (byte_index = 0; byte_index < GROUPS; byte_index = byte_index + 1) begin : g_count
      localparam integer FLAG_LSB = MS_PACK_SYMBOL_BITS * byte_index;
      localparam integer COUNT_LSB = GROUP_COUNT_W * byte_index;

      assign s1_clip_counts[COUNT_LSB+:GROUP_COUNT_W] = ones8(
          s1_clip[FLAG_LSB+:MS_PACK_SYMBOL_BITS]
      );
      assign s1_miss_counts[COUNT_LSB+:GROUP_COUNT_W] = ones8(
          s1_miss[FLAG_LSB+:MS_PACK_SYMBOL_BITS]
      );
    end
  endgenerate

  function [MS_LLR_W-1:0] s1_byte_of;
    input [ROW_W*MS_MAX_LAYERS-1:0] rows;
    input integer row;
    input integer column;
    begin
      s1_byte_of = (row < MS_MAX_LAYERS) ? rows[ROW_W*row+MS_LLR_W*column+:MS_LLR_W] :
                                           {MS_LLR_W{1'b0}};
    end
  endfunction

  function [GROUP_COUNT_W-1:0] ones8;
    input [MS_PACK_SYMBOL_BITS-1:0] flags;
    integer i;
    begin
      ones8 = {GROUP_COUNT_W{1'b0}};
      for (i = 0; i < MS_PACK_SYMBOL_BITS; i = i + 1) begin
        ones8 = ones8 + {{(GROUP_COUNT_W - 1) {1'b0}}, flags[i]};
      end
    end
  endfunction

  reg                            s2_valid;
  reg                            s2_marker;
  reg [          MS_TINFO_W-1:0] s2_info;
  reg [        MS_VEC_IDX_W-1:0] s2_index;
  reg                            s2_stream;
  reg [             BYTES_W-1:0] s2_bytes;
  reg [              DATA_W-1:0] s2_data;
  reg [           MS_AXI_AW-1:0] s2_base;
  reg [        SUBCARRIER_W-1:0] s2_rb_first;
  reg [             MS_SC_W-1:0] s2_subcarrier;
  reg [        PITCH_PART_W-1:0] s2_pitch_low;
  reg [        PITCH_PART_W-1:0] s2_pitch_high;
  reg [GROUPS*GROUP_COUNT_W-1:0] s2_clip_counts;
  reg [GROUPS*GROUP_COUNT_W-1:0] s2_miss_counts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always @(posedge clk) begin
    if (s1_valid) begin
      s2_marker      <= s1_marker;
      s2_info        <= s1_info;
      s2_index       <= s1_index;
      s2_stream      <= s1_stream;
      s2_bytes       <= s1_bytes;
      s2_data        <= s1_packed;
      s2_base        <= s1_base;
      s2_rb_first    <= s1_rb_first;
      s2_subcarrier  <= s1_subcarrier;
      s2_pitch_low   <= s1_pitch_low;
      s2_pitch_high  <= s1_pitch_high;
      s2_clip_counts <= s1_clip_counts;
      s2_miss_counts <= s1_miss_counts;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: address halves, subcarrier offsets and counts
  // --------------------------------------------------------------------------
  // The byte address is formed in two halves split at bit 16. The low half
  // collects the symbol and subcarrier offsets, and its carry reaches the
  // high half in stage 5, so that no add is wider than 24 bits.
  reg                    s3_valid;
  reg                    s3_marker;
  reg [  MS_TINFO_W-1:0] s3_info;
  reg [MS_VEC_IDX_W-1:0] s3_index;
  reg                    s3_stream;
  reg [     BYTES_W-1:0] s3_bytes;
  reg [      DATA_W-1:0] s3_data;
  reg [  ADDR_LOW_W-1:0] s3_addr_low;
  reg [ ADDR_HIGH_W-1:0] s3_addr_high;
  reg [ RB_OFFSET_W-1:0] s3_rb_offset;
  reg [ SC_OFFSET_W-1:0] s3_sc_offset;
  reg [     MS_SC_W-1:0] s3_sc;
  reg [     BYTES_W-1:0] s3_clipped;
  reg [     BYTES_W-1:0] s3_missing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    if (s2_valid) begin
      s3_marker    <= s2_marker;
      s3_info      <= s2_info;
      s3_index     <= s2_index;
      s3_stream    <= s2_stream;
      s3_bytes     <= s2_bytes;
      s3_data      <= s2_data;
      s3_sc        <= s2_subcarrier;
      s3_addr_low  <= {{(ADDR_LOW_W - HALF_W) {1'b0}}, s2_base[HALF_W-1:0]} +
                      {{(ADDR_LOW_W - PITCH_PART_W) {1'b0}}, s2_pitch_low};
      s3_addr_high <= s2_base[MS_AXI_AW-1:HALF_W] +
                      {{(ADDR_HIGH_W - PITCH_PART_W) {1'b0}}, s2_pitch_high};
      s3_rb_offset <= s2_rb_first * s2_bytes;
      s3_sc_offset <= s2_subcarrier * s2_bytes;
      s3_clipped   <= sum_groups(s2_clip_counts);
      s3_missing   <= sum_groups(s2_miss_counts);
    end
  end

  function [BYTES_W-1:0] sum_groups;
    input [GROUPS*GROUP_COUNT_W-1:0] counts;
    integer i;
    begin
      sum_groups = {BYTES_W{1'b0}};
      for (i = 0; i < GROUPS; i = i + 1) begin
        sum_groups = sum_groups +
                     {{(BYTES_W - GROUP_COUNT_W) {1'b0}}, counts[GROUP_COUNT_W*i+:GROUP_COUNT_W]};
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stage 4: low half of the address
  // --------------------------------------------------------------------------
  reg                    s4_valid;
  reg                    s4_marker;
  reg [  MS_TINFO_W-1:0] s4_info;
  reg [MS_VEC_IDX_W-1:0] s4_index;
  reg                    s4_stream;
  reg [     BYTES_W-1:0] s4_bytes;
  reg [      DATA_W-1:0] s4_data;
  reg [  ADDR_LOW_W-1:0] s4_addr_low;
  reg [ ADDR_HIGH_W-1:0] s4_addr_high;
  reg [     MS_SC_W-1:0] s4_sc;
  reg [     BYTES_W-1:0] s4_clipped;
  reg [     BYTES_W-1:0] s4_missing;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always @(posedge clk) begin
    if (s3_valid) begin
      s4_marker    <= s3_marker;
      s4_info      <= s3_info;
      s4_index     <= s3_index;
      s4_stream    <= s3_stream;
      s4_bytes     <= s3_bytes;
      s4_data      <= s3_data;
      s4_addr_low  <= s3_addr_low + {{(ADDR_LOW_W - RB_OFFSET_W) {1'b0}}, s3_rb_offset} +
                      {{(ADDR_LOW_W - SC_OFFSET_W) {1'b0}}, s3_sc_offset};
      s4_addr_high <= s3_addr_high;
      s4_sc        <= s3_sc;
      s4_clipped   <= s3_clipped;
      s4_missing   <= s3_missing;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: byte address of the vector
  // --------------------------------------------------------------------------
  reg                     s5_valid;
  reg                     s5_marker;
  reg  [  MS_TINFO_W-1:0] s5_info;
  reg  [MS_VEC_IDX_W-1:0] s5_index;
  reg                     s5_stream;
  reg  [     BYTES_W-1:0] s5_bytes;
  reg  [      DATA_W-1:0] s5_data;
  reg  [   MS_AXI_AW-1:0] s5_addr;
  reg  [     MS_SC_W-1:0] s5_sc;
  reg  [     BYTES_W-1:0] s5_clipped;
  reg  [     BYTES_W-1:0] s5_missing;

  wire [ ADDR_HIGH_W-1:0] s4_carry;
  wire [   MS_AXI_AW-1:0] s4_addr;

  assign s4_carry = {{(ADDR_HIGH_W - CARRY_W) {1'b0}}, s4_addr_low[ADDR_LOW_W-1:HALF_W]};
  assign s4_addr  = {s4_addr_high + s4_carry, s4_addr_low[HALF_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always @(posedge clk) begin
    if (s4_valid) begin
      s5_marker  <= s4_marker;
      s5_info    <= s4_info;
      s5_index   <= s4_index;
      s5_stream  <= s4_stream;
      s5_bytes   <= s4_bytes;
      s5_data    <= s4_data;
      s5_sc      <= s4_sc;
      s5_addr    <= s4_addr;
      s5_clipped <= s4_clipped;
      s5_missing <= s4_missing;
    end
  end

  assign order_valid   = s5_valid;
  assign order_marker  = s5_marker;
  assign order_info    = s5_info;
  assign order_index   = s5_index;
  assign order_subcarrier = s5_sc;
  assign order_stream  = s5_stream;
  assign order_bytes   = s5_bytes;
  assign order_data    = s5_data;
  assign order_addr    = s5_addr;
  assign order_clipped = s5_clipped;
  assign order_missing = s5_missing;

endmodule
