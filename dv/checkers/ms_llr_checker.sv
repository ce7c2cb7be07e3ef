// ============================================================================
// ms_llr_checker.sv : ms_llr group, record and output assertions
// ============================================================================

module ms_llr_checker #(
    parameter int ITERATIVE = 0,
    parameter int REC_DEPTH = 8
) (
    clk,
    rst_n,
    regs_slot_desc,
    span_leaf_valid,
    span_leaf_group,
    span_leaf_ok,
    span_vec_marker,
    span_vec_joined,
    span_vec_info,
    span_vec_index,
    span_vec_pass,
    span_vec_pass_last,
    apri_vec_llr,
    llr_vec_valid,
    llr_vec_marker,
    llr_vec_info,
    llr_vec_index,
    llr_vec_llr,
    llr_vec_clip,
    llr_vec_miss,
    llr_vec_perm,
    llr_in_start,
    llr_in_final,
    llr_in_last,
    llr_rec_write,
    llr_fill_active,
    llr_rec_read,
    llr_rec_wr_q,
    llr_rec_rd_q
);

  `include "ms_defs.vh"

  // Last group at the input to the output pulse: the leaf stages (three
  // more with the a-priori term), two tree stages, the accumulator, five
  // final stages and the output register
  localparam int LATENCY = (ITERATIVE != 0) ? 16 : 13;
  localparam int JOINED_SPACING = 8;
  localparam int REC_PTR_W = $clog2(REC_DEPTH) + 1;
  localparam int FIELDS_W = 1 + MS_TINFO_W + MS_VEC_IDX_W + MS_LLR_BITS * MS_LLR_W
      + 2 * MS_LLR_BITS + MS_VSIDE_PERM_W;
  localparam logic [MS_SPAN_GROUP_W-1:0] GROUP_FIRST = '0;
  localparam logic [MS_VSIDE_PERM_W-1:0] PERM_IDENTITY = 24'o76543210;
  localparam int APRI_W = MS_LLR_BITS * MS_LLR_W;

  input logic clk;
  input logic rst_n;
  input logic [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input logic span_leaf_valid;
  input logic [MS_SPAN_GROUP_W-1:0] span_leaf_group;
  input logic [MS_LANES-1:0] span_leaf_ok;
  input logic span_vec_marker;
  input logic span_vec_joined;
  input logic [MS_TINFO_W-1:0] span_vec_info;
  input logic [MS_VEC_IDX_W-1:0] span_vec_index;
  input logic [MS_PASS_W-1:0] span_vec_pass;
  input logic span_vec_pass_last;
  input logic [APRI_W-1:0] apri_vec_llr;
  input logic llr_vec_valid;
  input logic llr_vec_marker;
  input logic [MS_TINFO_W-1:0] llr_vec_info;
  input logic [MS_VEC_IDX_W-1:0] llr_vec_index;
  input logic [MS_LLR_BITS*MS_LLR_W-1:0] llr_vec_llr;
  input logic [MS_LLR_BITS-1:0] llr_vec_clip;
  input logic [MS_LLR_BITS-1:0] llr_vec_miss;
  input logic [MS_VSIDE_PERM_W-1:0] llr_vec_perm;
  input logic llr_in_start;
  input logic llr_in_final;
  input logic llr_in_last;
  input logic llr_rec_write;
  input logic llr_fill_active;
  input logic llr_rec_read;
  input logic [REC_PTR_W-1:0] llr_rec_wr_q;
  input logic [REC_PTR_W-1:0] llr_rec_rd_q;

  logic                       vector_group;
  logic [      REC_PTR_W-1:0] rec_used;
  logic [                2:0] recent_start;
  logic [        LATENCY-1:0] start_line;
  logic [        LATENCY-1:0] marker_line;
  logic                       last_valid;
  logic [                2:0] recent_valid;
  logic [       FIELDS_W-1:0] output_fields;
  logic [MS_SPAN_GROUP_W-1:0] last_group;
  logic                       vector_start;
  logic                       permute_start;
  logic [       MS_D_N_W-1:0] start_n;
  logic [       MS_D_N_W-1:0] start_pass;
  logic                       prev_final;
  logic [      MS_PASS_W-1:0] prev_pass;
  logic [     MS_TINFO_W-1:0] prev_info;
  logic [   MS_VEC_IDX_W-1:0] prev_index;
  logic [         APRI_W-1:0] prev_apri;
  logic                       prev_joined;
  logic [                3:0] since_start;
  logic                       item_end;

  assign vector_group = span_leaf_valid && !span_vec_marker;
  assign vector_start = llr_in_start && !span_vec_marker;
  assign permute_start = vector_start && span_vec_info[MS_TINFO_PERMUTE];
  assign start_n = regs_slot_desc[MS_DESC_W*span_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W]+MS_D_N_LSB+:
                                  MS_D_N_W];
  assign start_pass = MS_D_N_W'(span_vec_pass);
  assign rec_used = llr_rec_wr_q - llr_rec_rd_q;
  assign item_end = llr_in_last && llr_in_final;
  assign output_fields = {
    llr_vec_marker,
    llr_vec_info,
    llr_vec_index,
    llr_vec_llr,
    llr_vec_clip,
    llr_vec_miss,
    llr_vec_perm
  };

  // Last group, recent outputs, starts and their marker flags, counted
  // only out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid   <= 1'b0;
      recent_valid <= '0;
      last_group   <= GROUP_FIRST;
      recent_start <= '0;
      start_line   <= '0;
      marker_line  <= '0;
    end else begin
      last_valid   <= span_leaf_valid;
      recent_valid <= {recent_valid[1:0], llr_vec_valid};
      last_group   <= span_leaf_group;
      recent_start <= {recent_start[1:0], llr_in_start};
      start_line   <= {start_line[LATENCY-2:0], item_end};
      marker_line  <= {marker_line[LATENCY-2:0], item_end && llr_fill_active};
    end
  end

  // The item started last: its pass, side band and a-priori word, and the
  // cycles since its start
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_final  <= 1'b1;
      prev_pass   <= '0;
      prev_info   <= '0;
      prev_index  <= '0;
      prev_apri   <= '0;
      prev_joined <= 1'b0;
      since_start <= '0;
    end else if (llr_in_start) begin
      prev_final  <= llr_in_final;
      prev_pass   <= span_vec_pass;
      prev_info   <= span_vec_info;
      prev_index  <= span_vec_index;
      prev_apri   <= apri_vec_llr;
      prev_joined <= span_vec_joined && !span_vec_marker;
      since_start <= 4'd1;
    end else if (since_start != '1) begin
      since_start <= since_start + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Leaf groups
  // --------------------------------------------------------------------------
  a_vector_groups_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_group && !llr_in_last |=>
      vector_group && span_leaf_group == last_group + 1'b1)
  else $error("vector group %0d is not followed by the next group", last_group);

  a_groups_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      span_leaf_valid && span_leaf_group != GROUP_FIRST |->
      last_valid && last_group == span_leaf_group - 1'b1)
  else $error("group %0d does not follow group %0d", span_leaf_group, span_leaf_group - 1'b1);

  a_item_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) llr_in_start |-> recent_start == '0)
  else $error("two vectors or markers start within 4 cycles");

  a_joined_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_in_start && prev_joined |-> int'(since_start) >= JOINED_SPACING)
  else $error("a vector or marker starts %0d cycles after a joined vector", since_start);

  a_joined_by_n :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_start |-> span_vec_joined == (int'(start_n) > MS_HALF_LAYERS))
  else $error("vector of %0d layers with joined %b", start_n, span_vec_joined);

  a_joined_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_group && span_leaf_group != GROUP_FIRST |-> span_vec_joined == prev_joined)
  else $error("span_vec_joined changed within a vector");

  a_no_vector_in_marker :
  assert property (@(posedge clk) disable iff (!rst_n) llr_fill_active |-> !vector_group)
  else $error("a vector group arrives while a marker is padded");

  a_first_slot_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_group && span_leaf_group == GROUP_FIRST |-> span_leaf_ok[0])
  else $error("slot 0 of a vector is not valid");

  // --------------------------------------------------------------------------
  // Passes
  // --------------------------------------------------------------------------
  a_single_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_in_start && !permute_start |-> span_vec_pass == '0 && span_vec_pass_last)
  else
    $error(
        "a marker or normal vector starts as pass %0d, last %b", span_vec_pass, span_vec_pass_last
    );

  a_permute_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
      permute_start |-> start_pass < start_n && span_vec_pass_last == (start_pass == start_n - 1'b1))
  else
    $error(
        "PERMUTE pass %0d, last %b, of a job with N %0d", span_vec_pass, span_vec_pass_last, start_n
    );

  a_vector_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_in_start |-> (span_vec_marker || span_vec_pass == '0) == prev_final)
  else $error("pass %0d starts after a pass with last %b", span_vec_pass, prev_final);

  a_pass_same_vector :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_start && span_vec_pass != '0 |->
      span_vec_pass == prev_pass + 1'b1 && span_vec_info == prev_info &&
      span_vec_index == prev_index && since_start == 4'd4)
  else
    $error(
        "pass %0d of vector %0d does not follow pass %0d of vector %0d 4 cycles earlier",
        span_vec_pass,
        span_vec_index,
        prev_pass,
        prev_index
    );

  if (ITERATIVE != 0) begin : g_apri_stable
    a_apri_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        vector_start && span_vec_pass != '0 |-> apri_vec_llr == prev_apri)
    else
      $error("the a-priori word of vector %0d changed at pass %0d", span_vec_index, span_vec_pass);
  end

  // --------------------------------------------------------------------------
  // Record queue
  // --------------------------------------------------------------------------
  a_rec_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) llr_rec_write |-> int'(rec_used) < REC_DEPTH)
  else $error("record queue overflows");

  a_rec_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) llr_rec_read |-> rec_used != '0)
  else $error("record read from an empty queue");

  a_rec_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(rec_used) <= REC_DEPTH)
  else $error("record queue holds %0d entries", rec_used);

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  // One output per vector, counted from the last group of its last pass
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) item_end |-> ##LATENCY llr_vec_valid)
  else $error("no output %0d cycles after the last group of a vector", LATENCY);

  a_no_extra_output :
  assert property (@(posedge clk) disable iff (!rst_n) llr_vec_valid |-> start_line[LATENCY-1])
  else $error("output without a last group %0d cycles earlier", LATENCY);

  a_permute_identity :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_vec_valid && llr_vec_info[MS_TINFO_PERMUTE] |-> llr_vec_perm == PERM_IDENTITY)
  else $error("a PERMUTE vector leaves with permutation %h", llr_vec_perm);

  a_marker_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_vec_valid |-> llr_vec_marker == marker_line[LATENCY-1])
  else $error("marker flag changed on the way through");

  a_output_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) llr_vec_valid |-> recent_valid == '0)
  else $error("two outputs within 4 cycles");

  a_marker_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_vec_valid && llr_vec_marker |->
      llr_vec_llr == '0 && llr_vec_clip == '0 && llr_vec_miss == '0)
  else $error("a marker carries LLRs or flags");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(llr_vec_valid))
  else $error("llr_vec_valid is unknown");

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) llr_vec_valid |-> !$isunknown(output_fields))
  else $error("an output field is unknown");

  // A reset already low when the simulation starts has no falling edge, so
  // the registers clear only at the first clock edge. The check therefore
  // starts one edge into the reset.
  logic reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_held |-> !llr_vec_valid)
  else $error("llr_vec_valid is high in reset");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  logic [MS_DESC_W-1:0] output_desc;

  assign output_desc = regs_slot_desc[MS_DESC_W*llr_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W]+:MS_DESC_W];

  // A merged PERMUTE vector of every N and modulation
  for (genvar n = 1; n <= MS_HALF_LAYERS; n++) begin : g_cover_n
    for (genvar m = 0; m < 4; m++) begin : g_cover_mod
      c_permute :
      cover property (@(posedge clk) disable iff (!rst_n)
          llr_vec_valid && !llr_vec_marker && llr_vec_info[MS_TINFO_PERMUTE] &&
          output_desc[MS_D_N_LSB+:MS_D_N_W] == MS_D_N_W'(n) &&
          output_desc[MS_D_MOD_LSB+:MS_D_MOD_W] == MS_D_MOD_W'(m));
    end
  end

  // A joined vector of every N and modulation, and a change of mode in
  // either direction at the closest spacing
  for (genvar n = MS_HALF_LAYERS + 1; n <= MS_MAX_LAYERS; n++) begin : g_cover_joined_n
    for (genvar m = 0; m < 4; m++) begin : g_cover_mod
      c_joined :
      cover property (@(posedge clk) disable iff (!rst_n)
          vector_start && span_vec_joined && start_n == MS_D_N_W'(n) &&
          regs_slot_desc[MS_DESC_W*span_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W]+MS_D_MOD_LSB+:
                         MS_D_MOD_W] == MS_D_MOD_W'(m));
    end
  end

  c_joined_to_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      llr_in_start && !span_vec_joined && prev_joined && int'(since_start) == JOINED_SPACING);

  c_split_to_joined :
  cover property (@(posedge clk) disable iff (!rst_n)
      vector_start && span_vec_joined && !prev_joined && since_start == 4'd4);

  if (ITERATIVE != 0) begin : g_cover_apri
    c_permute_apriori :
    cover property (@(posedge clk) disable iff (!rst_n)
        permute_start && span_vec_pass != '0 && span_vec_pass_last && apri_vec_llr != '0);
  end

endmodule

bind ms_llr ms_llr_checker #(
    .ITERATIVE(ITERATIVE),
    .REC_DEPTH(REC_DEPTH)
) u_ms_llr_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_slot_desc    (regs_slot_desc),
    .span_leaf_valid   (span_leaf_valid),
    .span_leaf_group   (span_leaf_group),
    .span_leaf_ok      (span_leaf_ok),
    .span_vec_marker   (span_vec_marker),
    .span_vec_joined   (span_vec_joined),
    .span_vec_info     (span_vec_info),
    .span_vec_index    (span_vec_index),
    .span_vec_pass     (span_vec_pass),
    .span_vec_pass_last(span_vec_pass_last),
    .apri_vec_llr      (apri_vec_llr),
    .llr_vec_valid     (llr_vec_valid),
    .llr_vec_marker    (llr_vec_marker),
    .llr_vec_info      (llr_vec_info),
    .llr_vec_index     (llr_vec_index),
    .llr_vec_llr       (llr_vec_llr),
    .llr_vec_clip      (llr_vec_clip),
    .llr_vec_miss      (llr_vec_miss),
    .llr_vec_perm      (llr_vec_perm),
    .llr_in_start      (llr_in_start),
    .llr_in_final      (llr_in_final),
    .llr_in_last       (llr_in_last),
    .llr_rec_write     (llr_rec_write),
    .llr_fill_active   (llr_fill_active),
    .llr_rec_read      (llr_rec_read),
    .llr_rec_wr_q      (llr_rec_wr_q),
    .llr_rec_rd_q      (llr_rec_rd_q)
);
