// ============================================================================
// ms_span_checker.sv : search pipeline, level and queue assertions
// ============================================================================

// ----------------------------------------------------------------------------
// Search pipeline
// ----------------------------------------------------------------------------
module ms_span_checker #(
    parameter int LATENCY   = 34,
    parameter int LATENCY8  = 65,
    parameter int SPLIT_GAP = 39,
    parameter int SIDE_READ = 31
) (
    clk,
    rst_n,
    regs_slot_desc,
    rot_vec_valid,
    rot_vec_marker,
    rot_vec_info,
    rot_vec_pass,
    rot_vec_pass_last,
    span_leaf_valid,
    span_leaf_group,
    span_leaf_ok,
    span_vec_marker,
    span_vec_joined,
    span_vec_info,
    span_vec_index,
    span_vec_pass,
    span_vec_pass_last,
    span_vec_side,
    span_side_read,
    rank_valid,
    rank_real,
    rank_imag
);

  `include "ms_defs.vh"

  localparam int LAYERS = MS_HALF_LAYERS;
  localparam int HALF_LANES = MS_LANES / 2;
  localparam int RANK_BUS_W = HALF_LANES * MS_SPAN_RANK_W;

  input logic clk;
  input logic rst_n;
  input logic [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input logic rot_vec_valid;
  input logic rot_vec_marker;
  input logic [MS_TINFO_W-1:0] rot_vec_info;
  input logic [MS_PASS_W-1:0] rot_vec_pass;
  input logic rot_vec_pass_last;
  input logic span_leaf_valid;
  input logic [MS_SPAN_GROUP_W-1:0] span_leaf_group;
  input logic [MS_LANES-1:0] span_leaf_ok;
  input logic span_vec_marker;
  input logic span_vec_joined;
  input logic [MS_TINFO_W-1:0] span_vec_info;
  input logic [MS_VEC_IDX_W-1:0] span_vec_index;
  input logic [MS_PASS_W-1:0] span_vec_pass;
  input logic span_vec_pass_last;
  input logic [MS_VSIDE_W-1:0] span_vec_side;
  input logic span_side_read;
  // Ranks of layer k of half h (0 lower, 1 upper) as its two levels take
  // them, valid with bit 4 h + k
  input logic [2*LAYERS-1:0] rank_valid;
  input logic [2*LAYERS*RANK_BUS_W-1:0] rank_real;
  input logic [2*LAYERS*RANK_BUS_W-1:0] rank_imag;

  localparam logic [MS_SPAN_GROUP_W-1:0] GROUP_FIRST = '0;
  localparam logic [MS_SPAN_GROUP_W-1:0] SPLIT_LAST = 3;
  localparam logic [MS_SPAN_GROUP_W-1:0] JOINED_LAST = 7;

  logic [                         7:0] since_reset;
  logic                                first_group;
  logic                                settled;
  logic [         MS_SPAN_GROUP_W-1:0] out_last;
  logic                                launch_joined;
  logic [                         7:0] since_launch;
  logic [                         7:0] since_joined;
  logic [$clog2(MS_SPAN_SIDE_DEPTH):0] side_count;
  logic [               MS_DESC_W-1:0] launch_desc;

  assign launch_desc = regs_slot_desc[MS_DESC_W*rot_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W]+:MS_DESC_W];
  assign launch_joined = rot_vec_valid && !rot_vec_marker &&
      int'(launch_desc[MS_D_N_LSB+:MS_D_N_W]) > MS_HALF_LAYERS;
  assign out_last = span_vec_joined ? JOINED_LAST : SPLIT_LAST;

  // Cycles since reset, so that $past never looks across a reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != '1) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  assign first_group = span_leaf_valid && span_leaf_group == GROUP_FIRST;
  assign settled     = since_reset >= 8'(LATENCY8);

  // Cycles since the last launch and the last joined launch, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_launch <= '1;
      since_joined <= '1;
    end else begin
      if (rot_vec_valid) begin
        since_launch <= 8'd1;
      end else if (since_launch != '1) begin
        since_launch <= since_launch + 1'b1;
      end
      if (launch_joined) begin
        since_joined <= 8'd1;
      end else if (since_joined != '1) begin
        since_joined <= since_joined + 1'b1;
      end
    end
  end

  // Side-band records written at launch and not yet read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_count <= '0;
    end else begin
      side_count <= side_count + rot_vec_valid - span_side_read;
    end
  end

  // --------------------------------------------------------------------------
  // Launches
  // --------------------------------------------------------------------------
  a_launch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rot_vec_valid |-> since_launch >= 8'd4);

  a_joined_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) launch_joined |-> since_joined >= 8'd8);

  a_split_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && !launch_joined |-> since_joined >= 8'(SPLIT_GAP))
  else $error("ms_span: split launch %0d cycles after a joined one", since_joined);

  a_side_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rot_vec_valid |-> side_count < ($clog2(
      MS_SPAN_SIDE_DEPTH
  ) + 1)'(MS_SPAN_SIDE_DEPTH) || span_side_read);

  a_side_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_side_read |-> side_count != '0 || rot_vec_valid);

  a_launch_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rot_vec_valid));

  // --------------------------------------------------------------------------
  // Fixed latency and group order
  // --------------------------------------------------------------------------
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> first_group == ($past(
      rot_vec_valid && !launch_joined, LATENCY
  ) || $past(
      launch_joined, LATENCY8
  )));

  a_no_leaf_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    since_reset < 8'(LATENCY) |-> !span_leaf_valid);

  a_side_read_timing :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> span_side_read == ($past(
      rot_vec_valid && !launch_joined, SIDE_READ + 1
  ) || $past(
      launch_joined, SIDE_READ + 1 + LATENCY8 - LATENCY
  )));

  a_group_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_leaf_group != out_last |=>
      span_leaf_valid && span_leaf_group == $past(
      span_leaf_group
  ) + 1'b1);

  a_group_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    !span_leaf_valid || span_leaf_group == out_last |=>
      !span_leaf_valid || span_leaf_group == GROUP_FIRST);

  a_joined_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_leaf_group > SPLIT_LAST |-> span_vec_joined && !span_vec_marker);

  a_leaf_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      span_leaf_valid
  ) && (!span_leaf_valid || !$isunknown(
      {span_leaf_group, span_leaf_ok, span_vec_marker}
  )));

  // --------------------------------------------------------------------------
  // Side band
  // --------------------------------------------------------------------------
  a_side_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_leaf_group != GROUP_FIRST |->
      $stable(
      {
        span_vec_marker,
        span_vec_joined,
        span_vec_info,
        span_vec_index,
        span_vec_pass,
        span_vec_pass_last,
        span_vec_side
      }
  ));

  // The pass of a launch leaves with its first group, at the fixed latency
  a_pass_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled && first_group && !span_vec_joined |-> {span_vec_pass, span_vec_pass_last} == $past(
      {rot_vec_pass, rot_vec_pass_last}, LATENCY
  ));

  a_pass_carried_joined :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled && first_group && span_vec_joined |-> {span_vec_pass, span_vec_pass_last} == $past(
      {rot_vec_pass, rot_vec_pass_last}, LATENCY8
  ));

  // --------------------------------------------------------------------------
  // Leaf slots
  // --------------------------------------------------------------------------
  a_slot0_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    first_group && !span_vec_marker |-> span_leaf_ok[0]);

  a_marker_no_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_vec_marker |-> span_leaf_ok == '0);

  // Valid slots are the ones below the leaf count, so they form a prefix.
  // A joined leaf has the same ok bit on lanes j and 8 + j.
  logic [MS_LANES-1:0] ok_slots;

  assign ok_slots = span_vec_joined ? MS_LANES'(span_leaf_ok[HALF_LANES-1:0]) : span_leaf_ok;

  a_ok_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid |-> (ok_slots & (ok_slots + 1'b1)) == '0);

  a_ok_joined_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_vec_joined |->
      span_leaf_ok[MS_LANES-1:HALF_LANES] == span_leaf_ok[HALF_LANES-1:0]);

  a_ok_prefix_groups :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_leaf_group != GROUP_FIRST && $past(
      ok_slots
  ) != (span_vec_joined ? MS_LANES'({HALF_LANES{1'b1}}) : '1) |-> span_leaf_ok == '0);

  c_marker :
  cover property (@(posedge clk) disable iff (!rst_n) first_group && span_vec_marker);

  c_full_list :
  cover property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && span_leaf_group == out_last && span_leaf_ok == '1);

  c_joined :
  cover property (@(posedge clk) disable iff (!rst_n) first_group && span_vec_joined);

  c_split_at_gap :
  cover property (@(posedge clk) disable iff (!rst_n)
    rot_vec_valid && !launch_joined && since_joined == 8'(SPLIT_GAP));

  c_joined_after_split :
  cover property (@(posedge clk) disable iff (!rst_n) launch_joined && since_launch == 8'd4);

  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rot_vec_valid && $past(rot_vec_valid, 4));

  // --------------------------------------------------------------------------
  // Expected ranks and leaf count of each launch
  // --------------------------------------------------------------------------
  // Worked out from the descriptor and record at launch, by the spanning
  // rule and the root cross (muleshoe-lsd Microarchitecture, section 5.7).
  // A launch with spans that no valid job has is not checked.
  localparam int SLOTS = MS_MAX_LEAVES;
  localparam int RING = 16;
  localparam int RING_W = $clog2(RING);

  typedef struct packed {
    logic                                                    checkable;
    logic                                                    permute;
    logic                                                    joined;
    logic [MS_D_N_W-1:0]                                     layers;
    logic [MS_D_MOD_W-1:0]                                   mod;
    logic [MS_SPAN_SLOT_W:0]                                 leaves;
    logic [SLOTS-1:0][MS_MAX_LEVELS-1:0][MS_SPAN_RANK_W-1:0] rank;
  } launch_t;

  function automatic launch_t expect_launch(input logic marker, input logic permute,
                                            input logic [MS_DESC_W-1:0] desc);
    launch_t expected;
    int layers;
    int pam;
    int top;
    int leaves;
    int span[MS_MAX_LEVELS];

    expected           = '0;
    layers             = int'(desc[MS_D_N_LSB+:MS_D_N_W]);
    pam                = 2 << desc[MS_D_MOD_LSB+:MS_D_MOD_W];
    expected.permute   = permute && !marker;
    expected.joined    = !marker && layers > LAYERS;
    expected.layers    = desc[MS_D_N_LSB+:MS_D_N_W];
    expected.mod       = desc[MS_D_MOD_LSB+:MS_D_MOD_W];
    expected.checkable = 1'b1;
    if (marker) begin
      return expected;
    end
    if (layers < 1 || layers > MS_MAX_LAYERS || (expected.permute && expected.joined)) begin
      expected.checkable = 1'b0;
      return expected;
    end

    // Spanned levels lie below top
    top    = expected.permute ? 2 * layers - 2 : 2 * layers;
    leaves = expected.permute ? pam + 1 : 1;
    for (int level = 0; level < top; level++) begin
      span[level] = (level < MS_HALF_LEVELS) ?
          int'(desc[MS_D_SPAN_LSB+MS_D_SPAN_W*level+:MS_D_SPAN_W]) :
          int'(desc[MS_D_SPAN_HI_LSB+MS_D_SPAN_W*(level-MS_HALF_LEVELS)+:MS_D_SPAN_W]);
      if (span[level] < 1 || span[level] > 16) begin
        expected.checkable = 1'b0;
        return expected;
      end
      leaves = leaves * span[level];
    end
    expected.leaves = (MS_SPAN_SLOT_W + 1)'((leaves > SLOTS) ? SLOTS : leaves);

    for (int slot = 0; slot < SLOTS; slot++) begin
      int lower;
      lower = slot;
      if (expected.permute) begin
        int root;
        root = slot % (pam + 1);
        lower = slot / (pam + 1);
        expected.rank[slot][top+1] = MS_SPAN_RANK_W'((root >= 1 && root <= pam / 2) ? root : 0);
        expected.rank[slot][top] = MS_SPAN_RANK_W'((root > pam / 2) ? root - pam / 2 : 0);
      end
      for (int level = top - 1; level >= 0; level--) begin
        expected.rank[slot][level] = MS_SPAN_RANK_W'(lower % span[level]);
        lower = lower / span[level];
      end
    end
    return expected;
  endfunction

  // Launches in flight, read back at each layer's rank stage in each half
  // and at the output. Groups are counted here and do not come from the
  // design.
  localparam int STEPS = 2 * LAYERS;

  launch_t                       launch_ring [ RING];
  logic    [         RING_W-1:0] launch_wr_q;
  logic    [         RING_W-1:0] step_rd_q   [STEPS];
  logic    [MS_SPAN_GROUP_W-1:0] step_group_q[STEPS];
  logic    [         RING_W-1:0] out_rd_q;
  logic    [MS_SPAN_GROUP_W-1:0] out_group_q;
  launch_t                       out_launch;

  function automatic logic [MS_SPAN_GROUP_W-1:0] last_group(input launch_t launch);
    return launch.joined ? JOINED_LAST : SPLIT_LAST;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_wr_q <= '0;
      out_rd_q    <= '0;
      out_group_q <= '0;
      for (int step = 0; step < STEPS; step++) begin
        step_rd_q[step]    <= '0;
        step_group_q[step] <= '0;
      end
    end else begin
      if (rot_vec_valid) begin
        launch_ring[launch_wr_q] <= expect_launch(
            rot_vec_marker, rot_vec_info[MS_TINFO_PERMUTE], launch_desc
        );
        launch_wr_q <= launch_wr_q + 1'b1;
      end
      for (int step = 0; step < STEPS; step++) begin
        if (rank_valid[step]) begin
          step_group_q[step] <= step_group_q[step] + 1'b1;
          if (step_group_q[step] == last_group(launch_ring[step_rd_q[step]])) begin
            step_group_q[step] <= '0;
            step_rd_q[step]    <= step_rd_q[step] + 1'b1;
          end
        end
      end
      if (span_leaf_valid) begin
        out_group_q <= out_group_q + 1'b1;
        if (out_group_q == last_group(out_launch)) begin
          out_group_q <= '0;
          out_rd_q    <= out_rd_q + 1'b1;
        end
      end
    end
  end

  assign out_launch = launch_ring[out_rd_q];

  // --------------------------------------------------------------------------
  // Ranks
  // --------------------------------------------------------------------------
  // Lane j of half h takes slot 16 g + 8 h + j and the vector's layer k on
  // its layer k in split mode, and slot 8 g + j and layer 4 h + k in joined
  // mode
  genvar step;
  genvar lane;
  generate
    for (step = 0; step < STEPS; step++) begin : g_rank
      localparam int HALF = step / LAYERS;
      localparam int LAYER = step % LAYERS;

      launch_t                  rank_launch;
      logic                     rank_root;
      logic    [RANK_BUS_W-1:0] expect_real;
      logic    [RANK_BUS_W-1:0] expect_imag;
      logic    [RANK_BUS_W-1:0] got_real;
      logic    [RANK_BUS_W-1:0] got_imag;

      assign rank_launch = launch_ring[step_rd_q[step]];
      assign rank_root   = rank_launch.permute && int'(rank_launch.layers) == LAYER + 1;
      assign got_real    = rank_real[step*RANK_BUS_W+:RANK_BUS_W];
      assign got_imag    = rank_imag[step*RANK_BUS_W+:RANK_BUS_W];

      for (lane = 0; lane < HALF_LANES; lane++) begin : g_lane
        int slot;
        int level;

        assign slot = rank_launch.joined ? HALF_LANES * int'(step_group_q[step]) + lane
            : MS_LANES * int'(step_group_q[step]) + HALF_LANES * HALF + lane;
        assign level = rank_launch.joined ? 2 * (LAYERS * HALF + LAYER) : 2 * LAYER;
        assign expect_real[lane*MS_SPAN_RANK_W+:MS_SPAN_RANK_W] = rank_launch.rank[slot][level+1];
        assign expect_imag[lane*MS_SPAN_RANK_W+:MS_SPAN_RANK_W] = rank_launch.rank[slot][level];
      end

      // The root layer of a PERMUTE pass takes the root cross
      a_root_cross :
      assert property (@(posedge clk) disable iff (!rst_n)
        rank_valid[step] && rank_launch.checkable && rank_root |->
          got_real == expect_real && got_imag == expect_imag)
      else
        $error(
            "ms_span: layer %0d of half %0d of a PERMUTE pass leaves the root cross", LAYER, HALF
        );

      // Every other layer takes the digits of the spanning vector, and a
      // layer at or above N takes rank 0
      a_span_ranks :
      assert property (@(posedge clk) disable iff (!rst_n)
        rank_valid[step] && rank_launch.checkable && !rank_root |->
          got_real == expect_real && got_imag == expect_imag)
      else
        $error("ms_span: layer %0d of half %0d ranks differ from the spanning vector", LAYER, HALF);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Leaf count
  // --------------------------------------------------------------------------
  logic [MS_LANES-1:0] expect_ok;

  always_comb begin
    for (int lane = 0; lane < MS_LANES; lane++) begin
      if (out_launch.joined) begin
        expect_ok[lane] = (HALF_LANES * int'(out_group_q) + lane % HALF_LANES) <
            int'(out_launch.leaves);
      end else begin
        expect_ok[lane] = (MS_LANES * int'(out_group_q) + lane) < int'(out_launch.leaves);
      end
    end
  end

  // (P + 1) times the lower spans for a PERMUTE pass, the product of the
  // spans otherwise, and none for a marker
  a_leaf_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid && out_launch.checkable |-> span_leaf_ok == expect_ok)
  else $error("ms_span: ok leaves %h, expected %h", span_leaf_ok, expect_ok);

  a_mode_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
    span_leaf_valid |-> span_vec_joined == out_launch.joined);

  // --------------------------------------------------------------------------
  // Coverage of the PERMUTE mode
  // --------------------------------------------------------------------------
  // A root index is covered when a valid leaf of it leaves ms_span. The
  // index is sampled as 32 mod + r, so that each modulation has its own
  // P + 1 bins.
  covergroup cg_root_index with function sample (int code);
    cp_root: coverpoint code {
      bins qpsk[] = {[0 : 2]};
      bins qam16[] = {[32 : 36]};
      bins qam64[] = {[64 : 72]};
      bins qam256[] = {[96 : 112]};
    }
  endgroup

  covergroup cg_permute_launch with function sample (int layers, int modulation);
    cp_layers: coverpoint layers {bins layers[] = {[1 : 4]};}
    cp_modulation: coverpoint modulation {bins codes[] = {[0 : 3]};}
    x_layers_modulation: cross cp_layers, cp_modulation;
  endgroup

  function automatic int root_code(input logic [MS_D_MOD_W-1:0] mod, input int slot);
    return 32 * int'(mod) + slot % ((2 << mod) + 1);
  endfunction

  cg_root_index     root_coverage = new();
  cg_permute_launch permute_coverage = new();

  always @(posedge clk) begin
    if (rst_n && span_leaf_valid && out_launch.permute && out_launch.checkable) begin
      for (int slot = 0; slot < MS_LANES; slot++) begin
        if (span_leaf_ok[slot]) begin
          root_coverage.sample(root_code(out_launch.mod, MS_LANES * int'(out_group_q) + slot));
        end
      end
    end
    if (rst_n && rot_vec_valid && rot_vec_info[MS_TINFO_PERMUTE] && !rot_vec_marker) begin
      permute_coverage.sample(int'(launch_desc[MS_D_N_LSB+:MS_D_N_W]),
                              int'(launch_desc[MS_D_MOD_LSB+:MS_D_MOD_W]));
    end
  end

endmodule

// ----------------------------------------------------------------------------
// One level
// ----------------------------------------------------------------------------
module ms_span_level_checker #(
    parameter int LANES = 8
) (
    clk,
    rst_n,
    acc_valid,
    in_dist,
    out_dist,
    x_valid,
    x_active,
    x_mod,
    out_x
);

  `include "ms_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic acc_valid;
  input logic [LANES*MS_DIST_W-1:0] in_dist;
  input logic [LANES*MS_DIST_W-1:0] out_dist;
  input logic x_valid;
  input logic x_active;
  input logic [MS_D_MOD_W-1:0] x_mod;
  input logic [LANES*MS_SYM_X_W-1:0] out_x;

  // The slicer's modulation is one stage ahead of its symbol
  logic        [MS_D_MOD_W-1:0] x_mod_q;
  logic signed [  MS_SYM_X_W:0] x_limit;

  always_ff @(posedge clk) begin
    x_mod_q <= x_mod;
  end

  assign x_limit = (MS_SYM_X_W + 1)'((2 << x_mod_q) - 1);

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane++) begin : g_lane
      // Distances never decrease along a path
      a_dist_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n)
        acc_valid |=> out_dist[lane*MS_DIST_W+:MS_DIST_W] >= $past(
          in_dist[lane*MS_DIST_W+:MS_DIST_W]
      ));

      a_x_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
        x_valid && x_active |-> out_x[lane*MS_SYM_X_W] && $signed(
          out_x[lane*MS_SYM_X_W+:MS_SYM_X_W]
      ) <= x_limit && $signed(
          out_x[lane*MS_SYM_X_W+:MS_SYM_X_W]
      ) >= -x_limit);

      a_x_inactive :
      assert property (@(posedge clk) disable iff (!rst_n)
        x_valid && !x_active |-> out_x[lane*MS_SYM_X_W+:MS_SYM_X_W] == '0);
    end
  endgenerate

endmodule

// ----------------------------------------------------------------------------
// Vector field queue
// ----------------------------------------------------------------------------
module ms_span_ring_checker #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 32
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   pop,
    input logic                   head_valid,
    input logic [$clog2(DEPTH):0] count,
    input logic [      WIDTH-1:0] head_data,
    input logic [      WIDTH-1:0] read_data
);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= ($clog2(DEPTH) + 1)'(DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> count < ($clog2(
      DEPTH
  ) + 1)'(DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid);

  // The registered head is chosen a cycle early and must match the entry
  // at the read pointer
  a_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_data === read_data)
  else $error("ms_span_ring: registered head differs from the entry at the read pointer");

endmodule

bind ms_span ms_span_checker #(
    .LATENCY  (MS_SPAN_LATENCY),
    .LATENCY8 (MS_SPAN_LATENCY8),
    .SPLIT_GAP(MS_SPAN_SPLIT_GAP),
    .SIDE_READ(MS_SPAN_LATENCY - 3)
) u_ms_span_checker (
    .clk(clk),
    .rst_n(rst_n),
    .regs_slot_desc(regs_slot_desc),
    .rot_vec_valid(rot_vec_valid),
    .rot_vec_marker(rot_vec_marker),
    .rot_vec_info(rot_vec_info),
    .rot_vec_pass(rot_vec_pass),
    .rot_vec_pass_last(rot_vec_pass_last),
    .span_leaf_valid(span_leaf_valid),
    .span_leaf_group(span_leaf_group),
    .span_leaf_ok(span_leaf_ok),
    .span_vec_marker(span_vec_marker),
    .span_vec_joined(span_vec_joined),
    .span_vec_info(span_vec_info),
    .span_vec_index(span_vec_index),
    .span_vec_pass(span_vec_pass),
    .span_vec_pass_last(span_vec_pass_last),
    .span_vec_side(span_vec_side),
    .span_side_read(span_side_read),
    .rank_valid({
      u_upper.g_layer[3].u_level_real.level_valid_q[MS_LEVEL_RANK_LAT],
      u_upper.g_layer[2].u_level_real.level_valid_q[MS_LEVEL_RANK_LAT],
      u_upper.g_layer[1].u_level_real.level_valid_q[MS_LEVEL_RANK_LAT],
      u_upper.g_layer[0].u_level_real.level_valid_q[MS_LEVEL_RANK_LAT],
      u_lower.g_layer[3].u_level_real.level_valid_q[MS_LEVEL_RANK_LAT],
      u_lower.g_layer[2].u_level_real.level_valid_q[MS_LEVEL_RANK_LAT],
      u_lower.g_layer[1].u_level_real.level_valid_q[MS_LEVEL_RANK_LAT],
      u_lower.g_layer[0].u_level_real.level_valid_q[MS_LEVEL_RANK_LAT]
    }),
    .rank_real({
      u_upper.g_layer[3].layer_rank_real,
      u_upper.g_layer[2].layer_rank_real,
      u_upper.g_layer[1].layer_rank_real,
      u_upper.g_layer[0].layer_rank_real,
      u_lower.g_layer[3].layer_rank_real,
      u_lower.g_layer[2].layer_rank_real,
      u_lower.g_layer[1].layer_rank_real,
      u_lower.g_layer[0].layer_rank_real
    }),
    .rank_imag({
      u_upper.g_layer[3].layer_rank_imag,
      u_upper.g_layer[2].layer_rank_imag,
      u_upper.g_layer[1].layer_rank_imag,
      u_upper.g_layer[0].layer_rank_imag,
      u_lower.g_layer[3].layer_rank_imag,
      u_lower.g_layer[2].layer_rank_imag,
      u_lower.g_layer[1].layer_rank_imag,
      u_lower.g_layer[0].layer_rank_imag
    })
);

bind ms_span_level ms_span_level_checker #(
    .LANES(LANES)
) u_ms_span_level_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .acc_valid(level_valid_q[LAST_STAGE-1]),
    .in_dist  (in_dist),
    .out_dist (out_dist),
    .x_valid  (level_valid_q[MS_LEVEL_X_LAT]),
    .x_active (level_active_s5),
    .x_mod    (level_mod_s4),
    .out_x    (out_x)
);

bind ms_span_ring ms_span_ring_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_ms_span_ring_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .pop       (pop),
    .head_valid(head_valid),
    .count     (ring_count_q),
    .head_data (ring_head_q),
    .read_data (ring_data_q[ring_rd_q])
);
