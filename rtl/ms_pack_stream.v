// ============================================================================
// ms_pack_stream.v : extrinsic LLR stream frames
// ============================================================================

module ms_pack_stream (
    clk,
    rst_n,
    entry_load,
    entry_ready,
    entry_marker,
    entry_empty,
    entry_index,
    entry_stream,
    entry_bytes,
    entry_data,
    extr_tvalid,
    extr_tready,
    extr_tdata,
    extr_tlast,
    stream_idle
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // Vector entries
  input wire entry_load;
  output wire entry_ready;
  input wire entry_marker;
  input wire entry_empty;
  input wire [MS_VEC_IDX_W-1:0] entry_index;
  input wire entry_stream;
  input wire [MS_PACK_BYTES_W-1:0] entry_bytes;
  input wire [MS_PACK_LLR_W-1:0] entry_data;

  // Extrinsic stream
  output wire extr_tvalid;
  input wire extr_tready;
  output wire [MS_STREAM_DW-1:0] extr_tdata;
  output wire extr_tlast;

  // Every frame taken so far has been passed
  output wire stream_idle;

  localparam integer BEAT_BYTES = MS_STREAM_DW / 8;
  localparam integer VECTOR_BYTES = MS_PACK_BITS;
  localparam integer BUF_BYTES = VECTOR_BYTES + BEAT_BYTES;
  localparam COUNT_W = $clog2(BUF_BYTES + 1);
  localparam [COUNT_W-1:0] BEAT_COUNT = BEAT_BYTES[COUNT_W-1:0];
  localparam [COUNT_W:0] BUF_LIMIT = BUF_BYTES[COUNT_W:0];
  localparam [MS_VEC_IDX_W-1:0] LAST_VECTOR = MS_TILE_VECTORS - 1;

  // Entry in work
  reg                       work_valid_q;
  reg                       work_marker_q;
  reg  [  MS_VEC_IDX_W-1:0] work_index_q;
  reg  [       COUNT_W-1:0] work_bytes_q;
  reg  [VECTOR_BYTES*8-1:0] work_data_q;

  // Frame in progress
  reg  [  MS_VEC_IDX_W-1:0] frame_next_q;
  reg                       frame_closing_q;

  // Byte queue, oldest byte in bits 7:0
  reg  [   BUF_BYTES*8-1:0] stream_buf_q;
  reg  [       COUNT_W-1:0] stream_count_q;

  wire                      out_ready;
  wire                      emit;
  wire                      emit_last;
  wire [       COUNT_W-1:0] count_after;
  wire [   BUF_BYTES*8-1:0] buf_after;
  wire                      append;
  wire [  MS_VEC_IDX_W-1:0] append_index;
  wire                      append_frame_end;
  wire [   BUF_BYTES*8-1:0] append_window;
  wire                      entry_takes_frame;

  // --------------------------------------------------------------------------
  // Beats out
  // --------------------------------------------------------------------------
  // The frame of a tile is 168 N Q bytes, a whole number of beats, so its
  // last byte always ends a beat.
  assign emit = (stream_count_q >= BEAT_COUNT) & out_ready;
  assign emit_last = frame_closing_q & (stream_count_q == BEAT_COUNT);
  assign count_after = emit ? stream_count_q - BEAT_COUNT : stream_count_q;
  assign buf_after = emit ? (stream_buf_q >> MS_STREAM_DW) : stream_buf_q;

  // --------------------------------------------------------------------------
  // Vectors in
  // --------------------------------------------------------------------------
  // A marker stands for the vectors of its tile that never came, which are
  // sent as zero LLRs up to the end of the frame. The next frame waits until
  // the closing beat has left.
  assign append           = work_valid_q & ~frame_closing_q &
                            ({1'b0, count_after} + {1'b0, work_bytes_q} <= BUF_LIMIT);
  assign append_index = work_marker_q ? frame_next_q : work_index_q;
  assign append_frame_end = (append_index == LAST_VECTOR);
  assign append_window    = work_marker_q ? {(BUF_BYTES * 8) {1'b0}} :
                            ({{(BEAT_BYTES * 8) {1'b0}}, work_data_q} << {count_after, 3'b000});

  // A marker replaces the remaining vectors of its own tile and never follows
  // the tile's last vector, so every marker of a stream job except an EMPTY
  // one closes a frame.
  assign entry_takes_frame = entry_stream & ~(entry_marker & entry_empty);
  assign entry_ready = ~work_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_valid_q    <= 1'b0;
      frame_next_q    <= {MS_VEC_IDX_W{1'b0}};
      frame_closing_q <= 1'b0;
      stream_count_q  <= {COUNT_W{1'b0}};
      stream_buf_q    <= {(BUF_BYTES * 8) {1'b0}};
    end else begin
      if (entry_load) begin
        work_valid_q <= entry_takes_frame;
      end else if (append && (!work_marker_q || append_frame_end)) begin
        work_valid_q <= 1'b0;
      end

      if (append) begin
        frame_next_q <= append_frame_end ? {MS_VEC_IDX_W{1'b0}} : append_index + 1'b1;
      end

      if (append && append_frame_end) begin
        frame_closing_q <= 1'b1;
      end else if (emit && emit_last) begin
        frame_closing_q <= 1'b0;
      end

      stream_count_q <= count_after + (append ? work_bytes_q : {COUNT_W{1'b0}});
      stream_buf_q   <= buf_after | (append ? append_window : {(BUF_BYTES * 8) {1'b0}});
    end
  end

  always @(posedge clk) begin
    if (entry_load) begin
      work_marker_q <= entry_marker;
      work_index_q  <= entry_index;
      work_bytes_q  <= entry_bytes;
      work_data_q   <= entry_data;
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  // The skid holds a second beat only while its output is valid, so a low
  // extr_tvalid means that it is empty. The flag is registered to keep it off
  // the load of the entry registers. It can still read idle in the cycle
  // after an entry is loaded, which is harmless because the job end that
  // waits for it comes at least a cycle after its own entry was loaded.
  reg stream_idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_idle_q <= 1'b0;
    end else begin
      stream_idle_q <= ~work_valid_q & (stream_count_q == {COUNT_W{1'b0}}) & ~extr_tvalid;
    end
  end

  assign stream_idle = stream_idle_q;

  ms_skid #(
      .WIDTH(MS_STREAM_DW + 1)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (out_ready),
      .in_data  ({emit_last, stream_buf_q[MS_STREAM_DW-1:0]}),
      .out_valid(extr_tvalid),
      .out_ready(extr_tready),
      .out_data ({extr_tlast, extr_tdata})
  );

endmodule
