// ============================================================================
// ms_llr_apri_unpack.v : a-priori beats to per-vector words
// ============================================================================

module ms_llr_apri_unpack (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         beat_valid,
    output wire         beat_ready,
    input  wire [ 63:0] beat_data,
    input  wire         beat_first,
    input  wire         beat_end,
    input  wire         beat_entry,
    input  wire [  3:0] beat_n,
    input  wire [  1:0] beat_mod,
    input  wire [  6:0] beat_nq,
    output reg          unpack_wr_valid,
    output reg          unpack_wr_entry,
    output reg  [  7:0] unpack_wr_index,
    output wire [511:0] unpack_wr_word,
    output reg          unpack_frame_start,
    output reg          unpack_frame_end
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam BYTE_W = 8;
  localparam BEAT_BYTES = MS_STREAM_DW / BYTE_W;
  localparam WORD_BYTES = MS_LLR_BITS;
  localparam WORD_W = WORD_BYTES * BYTE_W;
  localparam POS_W = 3;
  localparam FILL_W = 6;
  localparam NQ_W = 7;
  localparam LAYERS = MS_MAX_LAYERS;
  localparam POS_BITS = MS_LLR_POS_BITS;

  localparam [NQ_W-1:0] BEAT_SIZE = BEAT_BYTES[NQ_W-1:0];

  genvar i;
  genvar layer;
  genvar b;

  // --------------------------------------------------------------------------
  // Byte accounting
  // --------------------------------------------------------------------------
  // A beat gives its bytes from pos on. A vector needs nq - fill more bytes.
  // When a beat still holds a whole vector after completing one (nq below
  // 8), it stays for another cycle, so at most one vector leaves per cycle.
  reg  [       POS_W-1:0] llr_pos_q;
  reg  [      FILL_W-1:0] llr_fill_q;
  reg  [MS_VEC_IDX_W-1:0] llr_vec_q;
  reg  [      WORD_W-1:0] llr_asm_q;

  wire [        NQ_W-1:0] llr_have;
  wire [        NQ_W-1:0] llr_need;
  wire [        NQ_W-1:0] llr_rest;
  wire [      FILL_W-1:0] llr_fill_more;
  wire                    llr_complete;
  wire                    llr_stay;
  wire                    llr_take;
  wire                    llr_close;
  wire [       POS_W-1:0] llr_turn;
  wire [       POS_W-1:0] llr_turn_next;
  wire [MS_STREAM_DW-1:0] llr_rotated;
  wire [MS_STREAM_DW-1:0] llr_rotated_next;
  wire [      WORD_W-1:0] llr_merged;
  wire [      WORD_W-1:0] llr_asm_next;

  assign llr_have         = BEAT_SIZE - {{(NQ_W - POS_W) {1'b0}}, llr_pos_q};
  assign llr_need         = beat_nq - {1'b0, llr_fill_q};
  assign llr_complete     = llr_have >= llr_need;
  assign llr_rest         = llr_have - llr_need;
  assign llr_stay         = llr_complete && (llr_rest >= beat_nq);
  assign llr_fill_more    = llr_fill_q + llr_have[FILL_W-1:0];
  assign beat_ready       = !llr_stay;
  assign llr_take         = beat_valid && !llr_stay;
  assign llr_close        = llr_take && beat_end;

  // Byte j of a rotated beat is beat byte j + turn (mod 8). The first turn
  // lines the beat up with the vector being filled, the second with the
  // vector that starts inside it.
  assign llr_turn         = llr_pos_q - llr_fill_q[POS_W-1:0];
  assign llr_turn_next    = llr_turn + beat_nq[POS_W-1:0];
  assign llr_rotated      = rotate(beat_data, llr_turn);
  assign llr_rotated_next = rotate(beat_data, llr_turn_next);

  function [MS_STREAM_DW-1:0] rotate;
    input [MS_STREAM_DW-1:0] data;
    input [POS_W-1:0] turn;
    begin
      rotate = (data >> (BYTE_W * turn)) | (data << (MS_STREAM_DW - BYTE_W * turn));
    end
  endfunction

  // Bytes from fill up to the end of the beat come from the beat. Bytes past
  // the vector are overwritten before the next vector completes.
  generate
    for (i = 0; i < WORD_BYTES; i = i + 1) begin : g_byte
      localparam [NQ_W-1:0] INDEX = i;
      wire [NQ_W-1:0] offset;
      wire            in_window;

      // Bytes below fill wrap to offsets above any beat
      assign offset = INDEX - {1'b0, llr_fill_q};
      assign in_window = offset < llr_have;
      assign llr_merged[BYTE_W*i+:BYTE_W] = in_window ?
          llr_rotated[BYTE_W*(i%BEAT_BYTES)+:BYTE_W] : llr_asm_q[BYTE_W*i+:BYTE_W];
      assign llr_asm_next[BYTE_W*i+:BYTE_W] = llr_complete ?
          llr_rotated_next[BYTE_W*(i%BEAT_BYTES)+:BYTE_W] : llr_merged[BYTE_W*i+:BYTE_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_pos_q  <= {POS_W{1'b0}};
      llr_fill_q <= {FILL_W{1'b0}};
      llr_vec_q  <= {MS_VEC_IDX_W{1'b0}};
    end else if (beat_valid) begin
      if (llr_close) begin
        llr_pos_q  <= {POS_W{1'b0}};
        llr_fill_q <= {FILL_W{1'b0}};
        llr_vec_q  <= {MS_VEC_IDX_W{1'b0}};
      end else begin
        if (llr_stay) begin
          llr_pos_q  <= llr_pos_q + llr_need[POS_W-1:0];
          llr_fill_q <= {FILL_W{1'b0}};
        end else if (llr_complete) begin
          llr_pos_q  <= {POS_W{1'b0}};
          llr_fill_q <= llr_rest[FILL_W-1:0];
        end else begin
          llr_pos_q  <= {POS_W{1'b0}};
          llr_fill_q <= llr_fill_more;
        end
        if (llr_complete) begin
          llr_vec_q <= llr_vec_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid) begin
      llr_asm_q <= llr_asm_next;
    end
  end

  // --------------------------------------------------------------------------
  // Write stage
  // --------------------------------------------------------------------------
  reg [    WORD_W-1:0] llr_packed_w;
  reg [  MS_D_N_W-1:0] llr_n_w;
  reg [MS_D_MOD_W-1:0] llr_mod_w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpack_wr_valid    <= 1'b0;
      unpack_frame_start <= 1'b0;
      unpack_frame_end   <= 1'b0;
      unpack_wr_entry    <= 1'b0;
      unpack_wr_index    <= {MS_VEC_IDX_W{1'b0}};
    end else begin
      unpack_wr_valid    <= beat_valid && llr_complete;
      unpack_frame_start <= beat_valid && beat_first && (llr_pos_q == {POS_W{1'b0}});
      unpack_frame_end   <= llr_close;
      if (beat_valid) begin
        unpack_wr_entry <= beat_entry;
        unpack_wr_index <= llr_vec_q;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_valid && llr_complete) begin
      llr_packed_w <= llr_merged;
      llr_n_w      <= beat_n;
      llr_mod_w    <= beat_mod;
    end
  end

  // --------------------------------------------------------------------------
  // Layer and bit order
  // --------------------------------------------------------------------------
  // Packed byte n Q + b moves to byte 8 n + b. Bytes of absent layers and
  // bits are zero.
  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
      localparam [MS_D_N_W-1:0] LAYER_INDEX = layer;

      for (b = 0; b < POS_BITS; b = b + 1) begin : g_bit
        reg [BYTE_W-1:0] value;

        always @(*) begin
          value = {BYTE_W{1'b0}};
          if (llr_n_w > LAYER_INDEX) begin
            case (llr_mod_w)
              MS_MOD_QPSK: begin
                if (b < 2) value = llr_packed_w[BYTE_W*(2*layer+b)+:BYTE_W];
              end
              MS_MOD_QAM16: begin
                if (b < 4) value = llr_packed_w[BYTE_W*(4*layer+b)+:BYTE_W];
              end
              MS_MOD_QAM64: begin
                if (b < 6) value = llr_packed_w[BYTE_W*(6*layer+b)+:BYTE_W];
              end
              default: begin
                value = llr_packed_w[BYTE_W*(8*layer+b)+:BYTE_W];
              end
            endcase
          end
        end

        assign unpack_wr_word[BYTE_W*(POS_BITS*layer+b)+:BYTE_W] = value;
      end
    end
  endgenerate

endmodule
