// ============================================================================
// ms_pack_beat.v : run assembly into write beats and job statistics
// ============================================================================

module ms_pack_beat (
    clk,
    rst_n,
    regs_slot_kill,
    entry_load,
    entry_ready,
    entry_marker,
    entry_stream,
    entry_info,
    entry_index,
    entry_subcarrier,
    entry_bytes,
    entry_data,
    entry_addr,
    entry_clipped,
    entry_missing,
    end_ready,
    pack_wr_valid,
    dma_wr_ready,
    pack_wr_end,
    pack_wr_first,
    pack_wr_last,
    pack_wr_tag,
    pack_wr_addr,
    pack_wr_data,
    pack_wr_strb,
    pack_wr_stats
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MS_SLOTS-1:0] regs_slot_kill;

  // Vector entries
  input wire entry_load;
  output wire entry_ready;
  input wire entry_marker;
  input wire entry_stream;
  input wire [MS_TINFO_W-1:0] entry_info;
  input wire [MS_VEC_IDX_W-1:0] entry_index;
  input wire [MS_SC_W-1:0] entry_subcarrier;
  input wire [MS_PACK_BYTES_W-1:0] entry_bytes;
  input wire [MS_PACK_LLR_W-1:0] entry_data;
  input wire [MS_AXI_AW-1:0] entry_addr;
  input wire [MS_PACK_BYTES_W-1:0] entry_clipped;
  input wire [MS_PACK_BYTES_W-1:0] entry_missing;
  input wire end_ready;

  // Write engine
  output wire pack_wr_valid;
  input wire dma_wr_ready;
  output wire pack_wr_end;
  output wire pack_wr_first;
  output wire pack_wr_last;
  output wire [MS_TAG_W-1:0] pack_wr_tag;
  output wire [MS_AXI_AW-1:0] pack_wr_addr;
  output wire [MS_AXI_DW-1:0] pack_wr_data;
  output wire [MS_AXI_SW-1:0] pack_wr_strb;
  output wire [MS_DMA_STATS_W-1:0] pack_wr_stats;

  localparam BEAT_BYTES = MS_AXI_SW;
  localparam BEAT_W = MS_AXI_DW;
  localparam VECTOR_BYTES = MS_PACK_BITS;
  // Beats that a vector can touch from any byte offset
  localparam WINDOW_BEATS = (VECTOR_BYTES + 2 * BEAT_BYTES - 2) / BEAT_BYTES;
  localparam WINDOW_BYTES = WINDOW_BEATS * BEAT_BYTES;
  localparam WINDOW_W = 8 * WINDOW_BYTES;
  localparam REST_BYTES = WINDOW_BYTES - BEAT_BYTES;
  localparam REST_W = 8 * REST_BYTES;
  localparam PAD_BYTES = WINDOW_BYTES - VECTOR_BYTES;
  localparam OFFSET_W = $clog2(MS_AXI_SW);
  localparam BEAT_AW = MS_AXI_AW - OFFSET_W;
  localparam COUNT_W = MS_PACK_COUNT_W;
  localparam STATS_W = MS_DMA_STATS_W;
  localparam FLAGS_W = MS_PACK_BYTES_W;
  localparam [MS_VEC_IDX_W-1:0] LAST_VECTOR = MS_TILE_VECTORS - 1;
  localparam [MS_SC_W-1:0] LAST_SUBCARRIER = MS_SUBCARRIERS - 1;

  // Entry steps
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_CLOSE = 3'd1;
  localparam [STATE_W-1:0] ST_MAIN = 3'd2;
  localparam [STATE_W-1:0] ST_TAIL = 3'd3;
  localparam [STATE_W-1:0] ST_END = 3'd4;

  // Write engine entry: end, first, last, tag, beat address, data, strobes,
  // statistics
  localparam OUT_W = 3 + MS_TAG_W + BEAT_AW + BEAT_W + BEAT_BYTES + STATS_W;

  // --------------------------------------------------------------------------
  // Entry in work
  // --------------------------------------------------------------------------
  reg  [     STATE_W-1:0] beat_state_q;
  reg                     work_marker_q;
  reg                     work_stream_q;
  reg  [  MS_TINFO_W-1:0] work_info_q;
  reg  [MS_VEC_IDX_W-1:0] work_index_q;
  reg  [     MS_SC_W-1:0] work_subcarrier_q;
  reg  [     BEAT_AW-1:0] work_beat_q;
  reg  [      BEAT_W-1:0] work_low_data_q;
  reg  [      REST_W-1:0] work_rest_data_q;
  reg  [  BEAT_BYTES-1:0] work_low_strb_q;
  reg  [  REST_BYTES-1:0] work_rest_strb_q;
  reg                     work_again_q;
  reg                     work_kill_q;
  reg  [     FLAGS_W-1:0] work_clipped_q;
  reg  [     FLAGS_W-1:0] work_missing_q;

  // Open run
  reg                     run_open_q;
  reg                     run_drop_q;
  reg                     run_first_q;
  reg  [    MS_TAG_W-1:0] run_tag_q;
  reg  [     MS_RB_W-1:0] run_tile_q;
  reg  [MS_VEC_IDX_W-1:0] run_next_q;
  reg                     acc_valid_q;
  reg  [     BEAT_AW-1:0] acc_beat_q;
  reg  [      BEAT_W-1:0] acc_data_q;
  reg  [  BEAT_BYTES-1:0] acc_strb_q;

  // Job statistics
  reg  [     COUNT_W-1:0] stat_vectors_q;
  reg  [     COUNT_W-1:0] stat_clipped_q;
  reg  [     COUNT_W-1:0] stat_missing_q;

  // Beat offered to the output register
  reg                     out_valid;
  reg                     out_end;
  reg                     out_first;
  reg                     out_last;
  reg  [    MS_TAG_W-1:0] out_tag;
  reg  [     BEAT_AW-1:0] out_beat;
  reg  [      BEAT_W-1:0] out_data;
  reg  [  BEAT_BYTES-1:0] out_strb;
  wire                    out_ready;
  wire [       OUT_W-1:0] out_entry;
  wire [       OUT_W-1:0] wr_entry;

  // --------------------------------------------------------------------------
  // Placement of a new entry
  // --------------------------------------------------------------------------
  // The vector's bytes move to their offset in a window of WINDOW_BEATS
  // beats. Bytes past the vector are zero, so merging into a beat is an OR.
  wire [    OFFSET_W-1:0] entry_offset;
  wire [WINDOW_BYTES-1:0] entry_window_strb;
  wire [    WINDOW_W-1:0] entry_window_data;
  wire [VECTOR_BYTES-1:0] entry_strb;

  assign entry_offset = entry_addr[OFFSET_W-1:0];
  assign entry_strb = entry_marker ? {VECTOR_BYTES{1'b0}} : ~({VECTOR_BYTES{1'b1}} << entry_bytes);
  assign entry_window_strb = {{PAD_BYTES{1'b0}}, entry_strb} << entry_offset;
  assign entry_window_data = {{(8 * PAD_BYTES) {1'b0}}, entry_data} << {entry_offset, 3'b000};

  // --------------------------------------------------------------------------
  // Decisions on the entry in work
  // --------------------------------------------------------------------------
  wire [  MS_TAG_W-1:0] work_tag;
  wire [   MS_RB_W-1:0] work_tile;
  wire                  work_job_end;
  wire                  work_run_end;
  wire                  work_continues;
  wire                  main_new_run;
  wire                  main_drop;
  wire                  main_count;
  wire [    BEAT_W-1:0] main_data;
  wire [BEAT_BYTES-1:0] main_strb;
  wire                  main_beat_full;
  wire                  main_high_used;
  wire                  main_emit;
  wire                  main_two_beats;
  wire                  main_leftover;
  wire                  main_again;
  wire                  main_tail;
  wire                  main_done;
  wire                  end_wait;
  wire                  step_done;

  assign work_tag = work_info_q[MS_TINFO_TAG_LSB+:MS_TAG_W];
  assign work_tile = work_info_q[MS_TINFO_TILE_LSB+:MS_RB_W];
  assign work_job_end   = work_info_q[MS_TINFO_LAST] & (work_marker_q | (work_index_q == LAST_VECTOR));
  assign work_run_end = (work_subcarrier_q == LAST_SUBCARRIER);
  assign work_continues = run_open_q & ~work_marker_q & (work_subcarrier_q != {MS_SC_W{1'b0}}) &
                          (work_tag == run_tag_q) & (work_tile == run_tile_q) &
                          (work_index_q == run_next_q);

  // The kill flag is read once per run, at its first vector. The output
  // buffer releases that vector only once the run has ended, and a run that
  // ms_rot cut short belongs to a killed job, so a run goes out whole or not
  // at all. The LLRs of a stream job leave on the extrinsic stream only, so
  // its runs are never written but its vectors are counted. The flag is
  // sampled in the close step, a cycle ahead of the first beat, because the
  // slot flags arrive late and the drop decision drives the buffer's read.
  assign main_new_run = ~run_open_q;
  assign main_drop = work_stream_q | (main_new_run ? work_kill_q : run_drop_q);
  assign main_count = ~work_again_q & (work_stream_q | ~main_drop);
  assign main_data = acc_valid_q ? (acc_data_q | work_low_data_q) : work_low_data_q;
  assign main_strb = acc_valid_q ? (acc_strb_q | work_low_strb_q) : work_low_strb_q;
  assign main_beat_full = work_low_strb_q[BEAT_BYTES-1];
  assign main_high_used = |work_rest_strb_q;
  assign main_emit = ~main_drop & main_beat_full;

  // A vector of more than 32 bytes can fill two beats. The window then moves
  // down one beat and the step repeats, so the first full beat goes out
  // without waiting for the second.
  assign main_two_beats = main_beat_full & work_rest_strb_q[BEAT_BYTES-1];
  assign main_leftover = work_run_end & ~main_two_beats & (main_high_used | ~main_beat_full);
  assign main_again = ~main_drop & main_two_beats;
  assign main_tail = ~main_drop & main_leftover;

  // The drop decision enters the step's completion only at its last gate,
  // because the completion loads about 1,400 entry flops and reads the output
  // buffer.
  assign main_done = ~work_job_end &
                     (main_drop | ((~main_beat_full | out_ready) & ~main_two_beats & ~main_leftover));

  // --------------------------------------------------------------------------
  // Beat selection
  // --------------------------------------------------------------------------
  always @(*) begin
    out_valid = 1'b0;
    out_end   = 1'b0;
    out_first = 1'b0;
    out_last  = 1'b0;
    out_tag   = run_tag_q;
    out_beat  = acc_beat_q;
    out_data  = acc_data_q;
    out_strb  = acc_strb_q;
    case (beat_state_q)
      ST_MAIN: begin
        out_valid = main_emit;
        out_first = main_new_run | run_first_q;
        out_last  = work_run_end & ~main_high_used;
        out_tag   = work_tag;
        out_beat  = work_beat_q;
        out_data  = main_data;
        out_strb  = main_strb;
      end
      ST_TAIL: begin
        out_valid = 1'b1;
        out_first = run_first_q;
        out_last  = 1'b1;
      end
      ST_END: begin
        out_valid = end_ready;
        out_end   = 1'b1;
        out_tag   = work_tag;
        out_beat  = {BEAT_AW{1'b0}};
        out_data  = {BEAT_W{1'b0}};
        out_strb  = {BEAT_BYTES{1'b0}};
      end
      default: begin
        out_valid = 1'b0;
      end
    endcase
  end

  // An entry step that offers a beat completes only when the output register
  // takes it. The job end also waits for end_ready, which is low until the
  // extrinsic stream has passed the job's frames, because the completion of
  // an aborted job must follow them and the job end is what releases it.
  assign end_wait  = (beat_state_q == ST_END) & ~end_ready;
  assign step_done = (~out_valid | out_ready) & ~end_wait;
  assign entry_ready = (beat_state_q == ST_IDLE) |
                       (step_done & (((beat_state_q == ST_CLOSE) & work_marker_q & ~work_job_end) |
                                     ((beat_state_q == ST_TAIL) & ~work_job_end) |
                                     (beat_state_q == ST_END))) |
                       ((beat_state_q == ST_MAIN) & main_done);

  // --------------------------------------------------------------------------
  // Entry steps
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_state_q   <= ST_IDLE;
      run_open_q     <= 1'b0;
      run_drop_q     <= 1'b0;
      run_first_q    <= 1'b0;
      run_tag_q      <= {MS_TAG_W{1'b0}};
      run_tile_q     <= {MS_RB_W{1'b0}};
      run_next_q     <= {MS_VEC_IDX_W{1'b0}};
      acc_valid_q    <= 1'b0;
      acc_beat_q     <= {BEAT_AW{1'b0}};
      work_again_q   <= 1'b0;
      work_kill_q    <= 1'b0;
      stat_vectors_q <= {COUNT_W{1'b0}};
      stat_clipped_q <= {COUNT_W{1'b0}};
      stat_missing_q <= {COUNT_W{1'b0}};
    end else begin
      case (beat_state_q)
        ST_CLOSE: begin
          work_kill_q <= regs_slot_kill[work_tag] | work_info_q[MS_TINFO_KILL];
          if (step_done) begin
            if (run_open_q && !work_continues) begin
              run_open_q  <= 1'b0;
              acc_valid_q <= 1'b0;
            end
            if (!work_marker_q) begin
              beat_state_q <= ST_MAIN;
            end else if (work_job_end) begin
              beat_state_q <= ST_END;
            end
          end
        end

        ST_MAIN: begin
          if (step_done) begin
            run_open_q <= ~work_run_end | main_tail | main_again;
            run_next_q <= work_index_q + 1'b1;
            if (main_new_run) begin
              run_drop_q  <= work_kill_q | work_stream_q;
              run_first_q <= 1'b1;
              run_tag_q   <= work_tag;
              run_tile_q  <= work_tile;
            end
            if (main_emit) begin
              run_first_q <= 1'b0;
            end
            if (main_count) begin
              stat_vectors_q <= stat_vectors_q + 1'b1;
              stat_clipped_q <= stat_clipped_q + {{(COUNT_W - FLAGS_W) {1'b0}}, work_clipped_q};
              stat_missing_q <= stat_missing_q + {{(COUNT_W - FLAGS_W) {1'b0}}, work_missing_q};
            end
            if (main_again) begin
              acc_valid_q <= 1'b0;
            end else if (!main_drop) begin
              acc_valid_q <= main_beat_full ? main_high_used : 1'b1;
              acc_beat_q  <= main_beat_full ? work_beat_q + 1'b1 : work_beat_q;
            end
            work_again_q <= main_again;
            if (main_again) begin
              beat_state_q <= ST_MAIN;
            end else if (main_tail) begin
              beat_state_q <= ST_TAIL;
            end else if (work_job_end) begin
              beat_state_q <= ST_END;
            end
          end
        end

        ST_TAIL: begin
          if (step_done) begin
            run_open_q  <= 1'b0;
            acc_valid_q <= 1'b0;
            if (work_job_end) begin
              beat_state_q <= ST_END;
            end
          end
        end

        ST_END: begin
          if (step_done) begin
            stat_vectors_q <= {COUNT_W{1'b0}};
            stat_clipped_q <= {COUNT_W{1'b0}};
            stat_missing_q <= {COUNT_W{1'b0}};
          end
        end

        default: begin
        end
      endcase

      // A finished step with no successor takes the next entry or idles
      if (entry_ready) begin
        beat_state_q <= entry_load ? ST_CLOSE : ST_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (entry_load) begin
      work_marker_q     <= entry_marker;
      work_stream_q     <= entry_stream;
      work_info_q       <= entry_info;
      work_index_q      <= entry_index;
      work_subcarrier_q <= entry_subcarrier;
      work_beat_q       <= entry_addr[MS_AXI_AW-1:OFFSET_W];
      work_low_data_q   <= entry_window_data[BEAT_W-1:0];
      work_rest_data_q  <= entry_window_data[WINDOW_W-1:BEAT_W];
      work_low_strb_q   <= entry_window_strb[BEAT_BYTES-1:0];
      work_rest_strb_q  <= entry_window_strb[WINDOW_BYTES-1:BEAT_BYTES];
      work_clipped_q    <= entry_clipped;
      work_missing_q    <= entry_missing;
    end else if (beat_state_q == ST_MAIN && out_ready && main_two_beats) begin
      // A dropped entry shifts too, which is harmless and keeps the kill off
      // this enable
      work_beat_q      <= work_beat_q + 1'b1;
      work_low_data_q  <= work_rest_data_q[BEAT_W-1:0];
      work_rest_data_q <= work_rest_data_q >> BEAT_W;
      work_low_strb_q  <= work_rest_strb_q[BEAT_BYTES-1:0];
      work_rest_strb_q <= work_rest_strb_q >> BEAT_BYTES;
    end
    if (beat_state_q == ST_MAIN && step_done && !main_drop && !main_again) begin
      acc_data_q <= main_beat_full ? work_rest_data_q[BEAT_W-1:0] : main_data;
      acc_strb_q <= main_beat_full ? work_rest_strb_q[BEAT_BYTES-1:0] : main_strb;
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  assign out_entry = {
    out_end,
    out_first,
    out_last,
    out_tag,
    out_beat,
    out_data,
    out_strb,
    stat_missing_q,
    stat_clipped_q,
    stat_vectors_q
  };

  ms_skid #(
      .WIDTH(OUT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (out_ready),
      .in_data  (out_entry),
      .out_valid(pack_wr_valid),
      .out_ready(dma_wr_ready),
      .out_data (wr_entry)
  );

  assign {pack_wr_end, pack_wr_first, pack_wr_last, pack_wr_tag} = wr_entry[OUT_W-1-:3+MS_TAG_W];
  assign pack_wr_addr = {wr_entry[OUT_W-4-MS_TAG_W-:BEAT_AW], {OFFSET_W{1'b0}}};
  assign pack_wr_data = wr_entry[BEAT_BYTES+STATS_W+:BEAT_W];
  assign pack_wr_strb = wr_entry[STATS_W+:BEAT_BYTES];
  assign pack_wr_stats = wr_entry[0+:STATS_W];

endmodule
