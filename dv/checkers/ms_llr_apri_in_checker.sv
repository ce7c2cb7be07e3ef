// ============================================================================
// ms_llr_apri_in_checker.sv : a-priori input stream and buffer assertions
// ============================================================================

module ms_llr_apri_in_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         apri_tvalid,
    input logic         apri_tready,
    input logic [ 63:0] apri_tdata,
    input logic         apri_tlast,
    input logic         rot_vec_valid,
    input logic         rot_vec_marker,
    input logic [ 17:0] rot_vec_info,
    input logic [  7:0] rot_vec_index,
    input logic         rot_vec_pass_last,
    input logic [511:0] apri_vec_llr,
    input logic [  7:0] llr_apri_avail,
    input logic         llr_frame_err_valid,
    input logic         llr_push,
    input logic         llr_beat_push_ready,
    input logic         llr_job_push,
    input logic         llr_job_push_ready,
    input logic [  1:0] llr_tile_tag_q,
    input logic [  3:0] llr_pending_q,
    input logic         llr_launch_push_ready,
    input logic         llr_launch_valid,
    input logic         llr_launch_due,
    input logic         llr_drop_q,
    input logic         llr_frame_active_q,
    input logic [ 10:0] llr_frame_beat_q,
    input logic [ 10:0] llr_frame_last_q,
    input logic         llr_split_due,
    input logic         llr_joined_due,
    input logic         llr_wr_valid,
    input logic [  7:0] llr_wr_index,
    input logic         llr_rd_en,
    input logic [  7:0] llr_rd_index,
    input logic [  5:0] llr_bank_write,
    input logic [  5:0] llr_bank_read,
    input logic [ 15:0] llr_count_q,
    input logic         llr_unpack_active_q,
    input logic [ 11:0] llr_unpack_seq_q,
    input logic [ 11:0] llr_read_seq_q,
    input logic [ 11:0] llr_issue_seq_q
);

  `include "ms_defs.vh"

  localparam int VECTORS = MS_TILE_VECTORS;
  localparam int WORD_DELAY = MS_SPAN_LATENCY;

  logic signed [11:0] write_lead;
  logic signed [11:0] issue_lead;
  logic        [ 7:0] read_count;
  logic               read_on_chip;
  logic               bank_write_one;
  logic               bank_read_one;

  // Frames between the unpacker and the oldest frame still read, and
  // between issue and read
  assign write_lead = $signed(llr_unpack_seq_q - llr_read_seq_q);
  assign issue_lead = $signed(llr_issue_seq_q - llr_read_seq_q);
  assign read_count = llr_read_seq_q[0] ? llr_count_q[15:8] : llr_count_q[7:0];
  assign read_on_chip = (write_lead == 12'sd1 || write_lead == 12'sd2
      || (write_lead == 12'sd0 && llr_unpack_active_q))
      && llr_rd_index < read_count;

  // Each buffer access selects exactly one bank
  assign bank_write_one = $onehot0(llr_bank_write) && ((|llr_bank_write) == llr_wr_valid);
  assign bank_read_one = $onehot0(llr_bank_read) && ((|llr_bank_read) == llr_rd_en);

  // The last launch, and the later passes of PERMUTE vectors until their
  // words are on apri_vec_llr
  logic                  prev_last;
  logic [          17:0] prev_info;
  logic [           7:0] prev_index;
  logic [           2:0] since_launch;
  logic [WORD_DELAY-1:0] later_pass_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_last       <= 1'b1;
      prev_info       <= '0;
      prev_index      <= '0;
      since_launch    <= '0;
      later_pass_line <= '0;
    end else begin
      later_pass_line <= {later_pass_line[WORD_DELAY-2:0], rot_vec_valid && !prev_last};
      if (rot_vec_valid) begin
        prev_last    <= rot_vec_marker || rot_vec_pass_last;
        prev_info    <= rot_vec_info;
        prev_index   <= rot_vec_index;
        since_launch <= 3'd1;
      end else if (since_launch != '1) begin
        since_launch <= since_launch + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stream handshake
  // --------------------------------------------------------------------------
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      apri_tvalid && !apri_tready |=>
      apri_tvalid && $stable(
      apri_tdata
  ) && $stable(
      apri_tlast
  ))
  else $error("the a-priori source dropped or changed a beat before it was taken");

  a_drop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) llr_drop_q |-> apri_tready)
  else $error("beats after a missing TLAST are not taken at once");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(apri_tready))
  else $error("apri_tready is unknown");

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_frame_active_q |-> llr_frame_beat_q <= llr_frame_last_q)
  else $error("frame beat %0d is past the last beat %0d", llr_frame_beat_q, llr_frame_last_q);

  a_error_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(llr_frame_err_valid))
  else $error("llr_frame_err_valid is unknown");

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  a_beat_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) llr_push |-> llr_beat_push_ready)
  else $error("beat queue overflows");

  a_job_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) llr_job_push |-> llr_job_push_ready)
  else $error("job queue overflows");

  a_job_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_job_push |-> !llr_pending_q[llr_tile_tag_q])
  else $error("slot %0d starts a job while frames of its last job are owed", llr_tile_tag_q);

  a_launch_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) rot_vec_valid |-> llr_launch_push_ready)
  else $error("launch queue overflows");

  a_launch_queue_due :
  assert property (@(posedge clk) disable iff (!rst_n) llr_launch_due |-> llr_launch_valid)
  else $error("a launch is due with the launch queue empty");

  a_one_line_due :
  assert property (@(posedge clk) disable iff (!rst_n) !(llr_split_due && llr_joined_due))
  else $error("a split and a joined launch fall due in one cycle");

  c_joined_due :
  cover property (@(posedge clk) disable iff (!rst_n) llr_joined_due && llr_rd_en);

  // --------------------------------------------------------------------------
  // Passes of a PERMUTE vector
  // --------------------------------------------------------------------------
  a_pass_same_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_vec_valid && !prev_last |->
      !rot_vec_marker && rot_vec_info == prev_info && rot_vec_index == prev_index &&
      since_launch == 3'd4)
  else $error("a pass of vector %0d does not follow the previous pass 4 cycles later", prev_index);

  // A frame that moved on at an earlier pass would give the later passes
  // the word of another frame
  a_pass_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      later_pass_line[WORD_DELAY-1] |-> apri_vec_llr == $past(
      apri_vec_llr, 4
  ))
  else $error("a later pass of a vector gets another a-priori word");

  c_pass_word :
  cover property (@(posedge clk) disable iff (!rst_n)
      later_pass_line[WORD_DELAY-1] && apri_vec_llr != '0);

  // --------------------------------------------------------------------------
  // Frame buffer
  // --------------------------------------------------------------------------
  a_write_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) llr_wr_valid |-> write_lead <= 12'sd1)
  else $error("a frame is written over a frame still read");

  a_write_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_wr_valid |-> int'(llr_wr_index) < VECTORS)
  else $error("vector %0d written past the frame", llr_wr_index);

  a_read_on_chip :
  assert property (@(posedge clk) disable iff (!rst_n) llr_rd_en |-> read_on_chip)
  else $error("vector %0d read before it was written", llr_rd_index);

  a_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) bank_write_one)
  else $error("a buffer write selects banks %b", llr_bank_write);

  a_bank_read :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read_one)
  else $error("a buffer read selects banks %b", llr_bank_read);

  a_read_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) issue_lead >= 12'sd0)
  else $error("a frame finished reading before ms_rot finished issuing it");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(llr_count_q[7:0]) <= VECTORS && int'(llr_count_q[15:8]) <= VECTORS)
  else $error("a frame counts more than %0d vectors", VECTORS);

  a_avail_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(llr_apri_avail) <= VECTORS)
  else $error("llr_apri_avail is %0d", llr_apri_avail);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  // A reset already low when the simulation starts has no falling edge, so
  // the check starts one edge into the reset.
  logic reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  a_reset_not_ready :
  assert property (@(posedge clk) !rst_n && reset_held |-> !apri_tready)
  else $error("apri_tready is high in reset");

endmodule

bind ms_llr_apri_in ms_llr_apri_in_checker u_ms_llr_apri_in_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .apri_tvalid          (apri_tvalid),
    .apri_tready          (apri_tready),
    .apri_tdata           (apri_tdata),
    .apri_tlast           (apri_tlast),
    .rot_vec_valid        (rot_vec_valid),
    .rot_vec_marker       (rot_vec_marker),
    .rot_vec_info         (rot_vec_info),
    .rot_vec_index        (rot_vec_index),
    .rot_vec_pass_last    (rot_vec_pass_last),
    .apri_vec_llr         (apri_vec_llr),
    .llr_apri_avail       (llr_apri_avail),
    .llr_frame_err_valid  (llr_frame_err_valid),
    .llr_push             (llr_push),
    .llr_beat_push_ready  (llr_beat_push_ready),
    .llr_job_push         (llr_job_push),
    .llr_job_push_ready   (llr_job_push_ready),
    .llr_tile_tag_q       (llr_tile_tag_q),
    .llr_pending_q        (llr_pending_q),
    .llr_launch_push_ready(llr_launch_push_ready),
    .llr_launch_valid     (llr_launch_valid),
    .llr_launch_due       (llr_launch_due),
    .llr_drop_q           (llr_drop_q),
    .llr_frame_active_q   (llr_frame_active_q),
    .llr_frame_beat_q     (llr_frame_beat_q),
    .llr_frame_last_q     (llr_frame_last_q),
    .llr_split_due        (llr_launch_line_q[MS_SPAN_LATENCY-3]),
    .llr_joined_due       (llr_launch_line8_q[MS_SPAN_LATENCY8-3]),
    .llr_wr_valid         (llr_wr_valid),
    .llr_wr_index         (llr_wr_index),
    .llr_rd_en            (llr_rd_en),
    .llr_rd_index         (llr_rd_index),
    .llr_bank_write       (llr_bank_write),
    .llr_bank_read        (llr_bank_read),
    .llr_count_q          (llr_count_q),
    .llr_unpack_active_q  (llr_unpack_active_q),
    .llr_unpack_seq_q     (llr_unpack_seq_q),
    .llr_read_seq_q       (llr_read_seq_q),
    .llr_issue_seq_q      (llr_issue_seq_q)
);
