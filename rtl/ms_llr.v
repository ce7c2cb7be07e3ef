// ============================================================================
// ms_llr.v : max-log extrinsic LLRs of the leaf list
// ============================================================================

module ms_llr #(
    parameter ITERATIVE = 0
) (
    clk,
    rst_n,
    regs_slot_desc,
    span_leaf_valid,
    span_leaf_group,
    span_leaf_x,
    span_leaf_dist,
    span_leaf_ok,
    span_vec_marker,
    span_vec_joined,
    span_vec_info,
    span_vec_index,
    span_vec_pass,
    span_vec_pass_last,
    span_vec_side,
    apri_vec_llr,
    llr_vec_valid,
    llr_vec_marker,
    llr_vec_info,
    llr_vec_index,
    llr_vec_llr,
    llr_vec_clip,
    llr_vec_miss,
    llr_vec_perm
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes and formats
  // --------------------------------------------------------------------------
  localparam LEAVES = MS_LANES;
  localparam HALF = LEAVES / 2;
  localparam LAYERS = MS_MAX_LAYERS;
  localparam LAYER_W = MS_RR8_PERM_W;
  localparam LANE_LAYERS = MS_HALF_LAYERS;
  localparam ORDER_W = LANE_LAYERS * $clog2(LANE_LAYERS);
  localparam POS_BITS = MS_LLR_POS_BITS;
  localparam BITS = MS_LLR_BITS;
  localparam LANE_BITS = MS_LLR_LANE_BITS;
  localparam CANDIDATES = 2 * BITS;
  localparam LANE_CANDIDATES = 2 * LANE_BITS;
  localparam GROUP_W = MS_SPAN_GROUP_W;
  localparam MW = MS_LLR_CAND_W;
  localparam LLR_W = MS_LLR_W;
  localparam PERM_W = MS_VSIDE_PERM_W;
  localparam JOB_W = MS_D_N_W + MS_D_MOD_W + MS_D_CLIP_W;
  localparam APRI_W = BITS * LLR_W;
  localparam POS_APRI_W = POS_BITS * LLR_W;
  localparam LEAF_STAGES = (ITERATIVE != 0) ? 7 : 4;
  localparam TREE_STAGES = 2;
  localparam FLAG_STAGES = LEAF_STAGES + TREE_STAGES;
  localparam REC_DEPTH = 8;
  localparam REC_AW = $clog2(REC_DEPTH);

  localparam [GROUP_W-1:0] GROUP_FIRST = 3'd0;
  localparam [GROUP_W-1:0] GROUP_LAST = 3'd3;
  localparam [GROUP_W-1:0] GROUP_LAST_JOINED = 3'd7;
  localparam [MW-1:0] SENTINEL = {2'b01, {(MW - 2) {1'b0}}};
  localparam [PERM_W-1:0] PERM_IDENTITY = 24'o76543210;
  localparam [ORDER_W-1:0] ORDER_IDENTITY = 8'b11_10_01_00;
  localparam [MS_D_N_W-1:0] N_MAX = LAYERS;

  // Record of a vector, written at its group 0 and read by the final stages
  localparam REC_MARKER = 0;
  localparam REC_INFO_LSB = REC_MARKER + 1;
  localparam REC_INDEX_LSB = REC_INFO_LSB + MS_TINFO_W;
  localparam REC_PERM_LSB = REC_INDEX_LSB + MS_VEC_IDX_W;
  localparam REC_CLIP_LSB = REC_PERM_LSB + PERM_W;
  localparam REC_N_LSB = REC_CLIP_LSB + MS_D_CLIP_W;
  localparam REC_MOD_LSB = REC_N_LSB + MS_D_N_W;
  localparam REC_EXP_LSB = REC_MOD_LSB + MS_D_MOD_W;
  localparam REC_IEXP_LSB = REC_EXP_LSB + MS_EXP_W;
  localparam REC_W = REC_IEXP_LSB + MS_NW_IEXP_W;

  input wire clk;
  input wire rst_n;
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire span_leaf_valid;
  input wire [GROUP_W-1:0] span_leaf_group;
  input wire [LEAVES*MS_HALF_LEVELS*MS_SYM_X_W-1:0] span_leaf_x;
  input wire [LEAVES*MS_DIST_W-1:0] span_leaf_dist;
  input wire [LEAVES-1:0] span_leaf_ok;
  input wire span_vec_marker;
  input wire span_vec_joined;
  input wire [MS_TINFO_W-1:0] span_vec_info;
  input wire [MS_VEC_IDX_W-1:0] span_vec_index;
  input wire [MS_PASS_W-1:0] span_vec_pass;
  input wire span_vec_pass_last;
  input wire [MS_VSIDE_W-1:0] span_vec_side;
  input wire [APRI_W-1:0] apri_vec_llr;
  output wire llr_vec_valid;
  output wire llr_vec_marker;
  output wire [MS_TINFO_W-1:0] llr_vec_info;
  output wire [MS_VEC_IDX_W-1:0] llr_vec_index;
  output wire [BITS*LLR_W-1:0] llr_vec_llr;
  output wire [BITS-1:0] llr_vec_clip;
  output wire [BITS-1:0] llr_vec_miss;
  output wire [PERM_W-1:0] llr_vec_perm;

  genvar leaf;
  genvar c;
  genvar layer;
  genvar slot;

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------
  function [LAYERS-1:0] layer_mask;
    input [MS_D_N_W-1:0] n;
    begin
      if (n > N_MAX) begin
        layer_mask = {LAYERS{1'b0}};
      end else begin
        layer_mask = ~({LAYERS{1'b1}} << n);
      end
    end
  endfunction

  function [POS_BITS-1:0] symbol_mask;
    input [MS_D_MOD_W-1:0] mod;
    begin
      case (mod)
        MS_MOD_QPSK:  symbol_mask = 8'h03;
        MS_MOD_QAM16: symbol_mask = 8'h0F;
        MS_MOD_QAM64: symbol_mask = 8'h3F;
        default:      symbol_mask = 8'hFF;
      endcase
    end
  endfunction

  // Bits that exist for the job, position k bit b at 8 k + b
  function [BITS-1:0] bit_mask;
    input [MS_D_N_W-1:0] n;
    input [MS_D_MOD_W-1:0] mod;
    reg     [  LAYERS-1:0] layers;
    reg     [POS_BITS-1:0] symbol;
    integer                k;
    begin
      layers   = layer_mask(n);
      symbol   = symbol_mask(mod);
      bit_mask = {BITS{1'b0}};
      for (k = 0; k < LAYERS; k = k + 1) begin
        bit_mask[POS_BITS*k+:POS_BITS] = {POS_BITS{layers[k]}} & symbol;
      end
    end
  endfunction

  // Position that holds codeword layer n of a PERMUTE vector, at 2 n. Only
  // positions 0 to 3 exist there. The lowest match wins, because positions
  // at or above N carry perm_k = 0. A layer that no position holds keeps its
  // own index, and its bits are never used.
  function [ORDER_W-1:0] layer_order;
    input [PERM_W-1:0] perm;
    integer n;
    integer k;
    begin
      layer_order = ORDER_IDENTITY;
      for (n = 0; n < LANE_LAYERS; n = n + 1) begin
        for (k = LANE_LAYERS - 1; k >= 0; k = k - 1) begin
          if (perm[LAYER_W*k+:LAYER_W] == n[LAYER_W-1:0]) begin
            layer_order[2*n+:2] = k[1:0];
          end
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Input sequencer
  // --------------------------------------------------------------------------
  // A marker is taken at its group 0 and then runs as four empty groups, so
  // it works whether the search sends one group for it or four.
  wire                      llr_in_vector;
  wire                      llr_in_marker;
  wire                      llr_in_start;
  wire                      llr_in_joined;
  wire                      llr_in_last;
  reg                       llr_fill_active;
  reg  [       GROUP_W-1:0] llr_fill_group;

  wire [      MS_TAG_W-1:0] llr_in_tag;
  wire [      MS_D_N_W-1:0] llr_in_n;
  wire [    MS_D_MOD_W-1:0] llr_in_mod;
  wire [   MS_D_CLIP_W-1:0] llr_in_clip;
  wire [     MS_SIG2_W-1:0] llr_in_sig2;
  wire [MS_SLOTS*JOB_W-1:0] llr_slot_job;
  wire [         JOB_W-1:0] llr_in_job;

  assign llr_in_vector = span_leaf_valid && !span_vec_marker;
  assign llr_in_marker = span_leaf_valid && span_vec_marker && (span_leaf_group == GROUP_FIRST);
  assign llr_in_start = llr_in_marker || (llr_in_vector && (span_leaf_group == GROUP_FIRST));
  assign llr_in_joined = llr_in_vector && span_vec_joined;
  assign llr_in_last   = (llr_fill_active && (llr_fill_group == GROUP_LAST))
      || (llr_in_vector && (span_leaf_group == (span_vec_joined ? GROUP_LAST_JOINED : GROUP_LAST)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_fill_active <= 1'b0;
      llr_fill_group  <= GROUP_FIRST;
    end else if (llr_in_marker) begin
      llr_fill_active <= 1'b1;
      llr_fill_group  <= GROUP_FIRST + 3'd1;
    end else if (llr_fill_active) begin
      llr_fill_active <= (llr_fill_group != GROUP_LAST);
      llr_fill_group  <= llr_fill_group + 3'd1;
    end
  end

  // Job parameters of the incoming vector
  generate
    for (slot = 0; slot < MS_SLOTS; slot = slot + 1) begin : g_slot
      assign llr_slot_job[JOB_W*slot+:JOB_W] = {
        regs_slot_desc[MS_DESC_W*slot+MS_D_CLIP_LSB+:MS_D_CLIP_W],
        regs_slot_desc[MS_DESC_W*slot+MS_D_MOD_LSB+:MS_D_MOD_W],
        regs_slot_desc[MS_DESC_W*slot+MS_D_N_LSB+:MS_D_N_W]
      };
    end
  endgenerate

  assign llr_in_tag = span_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W];
  assign llr_in_job = llr_slot_job[JOB_W*llr_in_tag+:JOB_W];
  assign {llr_in_clip, llr_in_mod, llr_in_n} = llr_in_job;
  assign llr_in_sig2 = span_vec_side[MS_VSIDE_SIG2_LSB+:MS_SIG2_W];

  // --------------------------------------------------------------------------
  // Passes of a PERMUTE vector
  // --------------------------------------------------------------------------
  // The passes of a vector share one set of minima. A later pass merges into
  // the minima at its group 0 instead of restarting them, and only the last
  // pass writes a record and makes an output. The bits of every pass are
  // taken in codeword layer order, so the output needs no permutation.
  wire               llr_in_permute;
  wire               llr_in_merge;
  wire               llr_in_final;
  wire               llr_rec_write;
  wire [ PERM_W-1:0] llr_in_perm;
  wire [ORDER_W-1:0] llr_in_order;
  wire [ PERM_W-1:0] llr_out_perm;

  assign llr_in_permute = span_vec_info[MS_TINFO_PERMUTE];
  assign llr_in_merge   = llr_in_vector && (span_vec_pass != {MS_PASS_W{1'b0}});
  assign llr_in_final   = !llr_in_vector || span_vec_pass_last;
  assign llr_rec_write  = llr_in_start && llr_in_final;
  assign llr_in_perm    = span_vec_side[MS_VSIDE_PERM_LSB+:PERM_W];
  assign llr_in_order   = llr_in_permute ? layer_order(llr_in_perm) : ORDER_IDENTITY;
  assign llr_out_perm   = llr_in_permute ? PERM_IDENTITY : llr_in_perm;

  // The flags run beside the groups through the leaf and tree stages
  reg [FLAG_STAGES-1:0] llr_merge_line;
  reg [FLAG_STAGES-1:0] llr_final_line;
  reg [FLAG_STAGES-1:0] llr_last_line;
  reg [FLAG_STAGES-1:0] llr_joined_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_merge_line  <= {FLAG_STAGES{1'b0}};
      llr_final_line  <= {FLAG_STAGES{1'b0}};
      llr_last_line   <= {FLAG_STAGES{1'b0}};
      llr_joined_line <= {FLAG_STAGES{1'b0}};
    end else begin
      llr_merge_line  <= {llr_merge_line[FLAG_STAGES-2:0], llr_in_merge};
      llr_final_line  <= {llr_final_line[FLAG_STAGES-2:0], llr_in_final};
      llr_last_line   <= {llr_last_line[FLAG_STAGES-2:0], llr_in_last};
      llr_joined_line <= {llr_joined_line[FLAG_STAGES-2:0], llr_in_joined};
    end
  end

  // --------------------------------------------------------------------------
  // Vector records
  // --------------------------------------------------------------------------
  // Each vector or marker writes its record at the group 0 of its last pass.
  // The record is read in the cycle after its last group enters the
  // accumulator, and the read word is held for the four cycles from the
  // partial products to final stage 4 that use it. Items are at least 4
  // cycles apart and at most 5 are in flight, so the queue never fills.
  //
  // The 1/sigma^2 mantissa has a queue of its own at the same addresses,
  // read a cycle ahead of the record, so that the final stages can copy it
  // into registers before the partial products. The a-priori words have a
  // third one, which keeps each array at or below the size that the RAM
  // wrapper builds from flops.
  wire [        REC_W-1:0] llr_rec_in;
  wire                     llr_rec_read;
  wire [        REC_W-1:0] llr_rec_head;
  wire                     llr_mant_read;
  wire [MS_NW_IMANT_W-1:0] llr_mant_head;
  reg  [         REC_AW:0] llr_rec_wr_q;
  reg  [         REC_AW:0] llr_rec_rd_q;

  assign llr_rec_in = {
    span_vec_side[MS_VSIDE_IEXP_LSB+:MS_NW_IEXP_W],
    span_vec_side[MS_VSIDE_EXP_LSB+:MS_EXP_W],
    llr_in_mod,
    llr_in_n,
    llr_in_clip,
    llr_out_perm,
    span_vec_index,
    span_vec_info,
    span_vec_marker
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_rec_wr_q <= {(REC_AW + 1) {1'b0}};
      llr_rec_rd_q <= {(REC_AW + 1) {1'b0}};
    end else begin
      if (llr_rec_write) begin
        llr_rec_wr_q <= llr_rec_wr_q + 1'b1;
      end
      if (llr_rec_read) begin
        llr_rec_rd_q <= llr_rec_rd_q + 1'b1;
      end
    end
  end

  ms_ram_1r1w #(
      .DEPTH(REC_DEPTH),
      .WIDTH(REC_W)
  ) u_rec (
      .clk  (clk),
      .re   (llr_rec_read),
      .raddr(llr_rec_rd_q[REC_AW-1:0]),
      .rdata(llr_rec_head),
      .we   (llr_rec_write),
      .waddr(llr_rec_wr_q[REC_AW-1:0]),
      .wdata(llr_rec_in)
  );

  ms_ram_1r1w #(
      .DEPTH(REC_DEPTH),
      .WIDTH(MS_NW_IMANT_W)
  ) u_rec_mant (
      .clk  (clk),
      .re   (llr_mant_read),
      .raddr(llr_rec_rd_q[REC_AW-1:0]),
      .rdata(llr_mant_head),
      .we   (llr_rec_write),
      .waddr(llr_rec_wr_q[REC_AW-1:0]),
      .wdata(span_vec_side[MS_VSIDE_IMANT_LSB+:MS_NW_IMANT_W])
  );

  // --------------------------------------------------------------------------
  // Leaf stages 1 to 4
  // --------------------------------------------------------------------------
  wire                        llr_valid_s1;
  wire [         GROUP_W-1:0] llr_group_s1;
  wire                        llr_valid_s2;
  wire [         GROUP_W-1:0] llr_group_s2;
  wire                        llr_valid_s3;
  wire [         GROUP_W-1:0] llr_group_s3;
  wire                        llr_valid_s4;
  wire [         GROUP_W-1:0] llr_group_s4;
  wire [          LEAVES-1:0] llr_ok_s4;
  wire [LEAVES*LANE_BITS-1:0] llr_bits_s4;
  wire [       LEAVES*MW-1:0] llr_metric_s4;
  wire [          LAYERS-1:0] llr_in_layers;

  assign llr_in_layers = layer_mask(llr_in_n);

  ms_llr_metric u_metric (
      .clk            (clk),
      .rst_n          (rst_n),
      .span_leaf_group(span_leaf_group),
      .span_leaf_x    (span_leaf_x),
      .span_leaf_dist (span_leaf_dist),
      .span_leaf_ok   (span_leaf_ok),
      .llr_in_vector  (llr_in_vector),
      .llr_in_marker  (llr_in_marker),
      .llr_in_start   (llr_in_start),
      .llr_fill_active(llr_fill_active),
      .llr_fill_group (llr_fill_group),
      .llr_in_joined  (llr_in_joined),
      .llr_in_layers  (llr_in_layers),
      .llr_in_mod     (llr_in_mod),
      .llr_in_sig2    (llr_in_sig2),
      .llr_in_order   (llr_in_order),
      .llr_valid_s1   (llr_valid_s1),
      .llr_group_s1   (llr_group_s1),
      .llr_valid_s2   (llr_valid_s2),
      .llr_group_s2   (llr_group_s2),
      .llr_valid_s3   (llr_valid_s3),
      .llr_group_s3   (llr_group_s3),
      .llr_valid_s4   (llr_valid_s4),
      .llr_group_s4   (llr_group_s4),
      .llr_ok_s4      (llr_ok_s4),
      .llr_bits_s4    (llr_bits_s4),
      .llr_metric_s4  (llr_metric_s4)
  );

  // --------------------------------------------------------------------------
  // A-priori term
  // --------------------------------------------------------------------------
  wire [          APRI_W-1:0] llr_head_apri;
  wire                        llr_tree_valid;
  wire [         GROUP_W-1:0] llr_tree_group;
  wire [          LEAVES-1:0] llr_tree_ok;
  wire [LEAVES*LANE_BITS-1:0] llr_tree_bits;
  wire [       LEAVES*MW-1:0] llr_tree_metric;

  generate
    if (ITERATIVE != 0) begin : g_apri
      wire [APRI_W-1:0] llr_in_apri;
      wire [  BITS-1:0] llr_in_bits;
      wire [APRI_W-1:0] llr_rec_apri;

      // A-priori LLRs from codeword layer order to the order of the bits,
      // which is position order except in a PERMUTE vector
      for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_perm
        localparam [LAYER_W-1:0] OWN = layer;

        wire [LAYER_W-1:0] source;

        assign source = llr_in_permute ? OWN : llr_in_perm[LAYER_W*layer+:LAYER_W];
        assign llr_in_apri[POS_APRI_W*layer+:POS_APRI_W] =
            apri_vec_llr[POS_APRI_W*source+:POS_APRI_W];
      end

      assign llr_in_bits = bit_mask(llr_in_n, llr_in_mod);

      ms_ram_1r1w #(
          .DEPTH(REC_DEPTH),
          .WIDTH(APRI_W)
      ) u_rec_apri (
          .clk  (clk),
          .re   (llr_rec_read),
          .raddr(llr_rec_rd_q[REC_AW-1:0]),
          .rdata(llr_rec_apri),
          .we   (llr_rec_write),
          .waddr(llr_rec_wr_q[REC_AW-1:0]),
          .wdata(llr_in_apri)
      );

      assign llr_head_apri = llr_rec_apri;

      ms_llr_apri u_apri (
          .clk            (clk),
          .rst_n          (rst_n),
          .llr_in_start   (llr_in_start),
          .llr_in_apri    (llr_in_apri),
          .llr_in_bits    (llr_in_bits),
          .llr_in_mod     (llr_in_mod),
          .llr_in_sig2    (llr_in_sig2),
          .llr_valid_s1   (llr_valid_s1),
          .llr_group_s1   (llr_group_s1),
          .llr_valid_s2   (llr_valid_s2),
          .llr_group_s2   (llr_group_s2),
          .llr_valid_s3   (llr_valid_s3),
          .llr_group_s3   (llr_group_s3),
          .llr_joined_s3  (llr_joined_line[2]),
          .llr_valid_s4   (llr_valid_s4),
          .llr_group_s4   (llr_group_s4),
          .llr_joined_s5  (llr_joined_line[4]),
          .llr_ok_s4      (llr_ok_s4),
          .llr_bits_s4    (llr_bits_s4),
          .llr_metric_s4  (llr_metric_s4),
          .llr_tree_valid (llr_tree_valid),
          .llr_tree_group (llr_tree_group),
          .llr_tree_ok    (llr_tree_ok),
          .llr_tree_bits  (llr_tree_bits),
          .llr_tree_metric(llr_tree_metric)
      );
    end else begin : g_no_apri
      assign llr_head_apri   = {APRI_W{1'b0}};
      assign llr_tree_valid  = llr_valid_s4;
      assign llr_tree_group  = llr_group_s4;
      assign llr_tree_ok     = llr_ok_s4;
      assign llr_tree_bits   = llr_bits_s4;
      assign llr_tree_metric = llr_metric_s4;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Minimum trees, one per bit and hypothesis
  // --------------------------------------------------------------------------
  // Candidate c is bit c / 2 with value c % 2. A leaf that is not valid or
  // has the other value enters as the sentinel, above every metric. Bits 0
  // to 31 take the lower lanes, and the upper lanes too unless the vector is
  // joined. Bits 32 to 63 exist only in a joined vector and take the upper
  // lanes, whose lane bits are those of positions 4 to 7 there.
  wire    [CANDIDATES*MW-1:0] llr_min_t;
  reg     [  TREE_STAGES-1:0] llr_valid_t;
  reg     [      GROUP_W-1:0] llr_group_t     [0:TREE_STAGES-1];
  wire                        llr_tree_joined;
  integer                     stage;

  assign llr_tree_joined = llr_joined_line[LEAF_STAGES-1];

  generate
    for (c = 0; c < LANE_CANDIDATES; c = c + 1) begin : g_tree
      wire [LEAVES*MW-1:0] candidates;

      for (leaf = 0; leaf < LEAVES; leaf = leaf + 1) begin : g_take
        wire take;

        assign take = llr_tree_ok[leaf] && ((leaf < HALF) || !llr_tree_joined)
            && (llr_tree_bits[LANE_BITS*leaf+c/2] == (c % 2 == 1));
        assign candidates[MW*leaf+:MW] = take ? llr_tree_metric[MW*leaf+:MW] : SENTINEL;
      end

      ms_llr_min16 #(
          .WIDTH (MW),
          .INPUTS(LEAVES)
      ) u_min (
          .clk (clk),
          .din (candidates),
          .dout(llr_min_t[MW*c+:MW])
      );
    end

    for (c = 0; c < LANE_CANDIDATES; c = c + 1) begin : g_upper_tree
      wire [HALF*MW-1:0] candidates;

      for (leaf = HALF; leaf < LEAVES; leaf = leaf + 1) begin : g_take
        wire take;

        assign take = llr_tree_ok[leaf] && llr_tree_joined
            && (llr_tree_bits[LANE_BITS*leaf+c/2] == (c % 2 == 1));
        assign candidates[MW*(leaf-HALF)+:MW] = take ? llr_tree_metric[MW*leaf+:MW] : SENTINEL;
      end

      ms_llr_min16 #(
          .WIDTH (MW),
          .INPUTS(HALF)
      ) u_min (
          .clk (clk),
          .din (candidates),
          .dout(llr_min_t[MW*(LANE_CANDIDATES+c)+:MW])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_t <= {TREE_STAGES{1'b0}};
      for (stage = 0; stage < TREE_STAGES; stage = stage + 1) begin
        llr_group_t[stage] <= GROUP_FIRST;
      end
    end else begin
      llr_valid_t    <= {llr_valid_t[TREE_STAGES-2:0], llr_tree_valid};
      llr_group_t[0] <= llr_tree_group;
      for (stage = 1; stage < TREE_STAGES; stage = stage + 1) begin
        llr_group_t[stage] <= llr_group_t[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Minima over the groups and passes
  // --------------------------------------------------------------------------
  wire                     llr_group_valid;
  wire                     llr_group_first;
  wire                     llr_group_merge;
  wire                     llr_vector_end;
  reg                      llr_valid_a;
  reg  [CANDIDATES*MW-1:0] llr_min_a;

  assign llr_group_valid = llr_valid_t[TREE_STAGES-1];
  assign llr_group_first = llr_group_t[TREE_STAGES-1] == GROUP_FIRST;
  assign llr_group_merge = llr_merge_line[FLAG_STAGES-1];
  assign llr_vector_end  = llr_group_valid && llr_last_line[FLAG_STAGES-1]
      && llr_final_line[FLAG_STAGES-1];
  assign llr_rec_read = llr_valid_a;
  assign llr_mant_read = llr_vector_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_valid_a <= 1'b0;
    end else begin
      llr_valid_a <= llr_vector_end;
    end
  end

  generate
    for (c = 0; c < CANDIDATES; c = c + 1) begin : g_acc
      wire [MW-1:0] group_min;
      wire [MW-1:0] acc_min;

      assign group_min = llr_min_t[MW*c+:MW];
      assign acc_min   = llr_min_a[MW*c+:MW];

      always @(posedge clk) begin
        if (llr_group_valid) begin
          llr_min_a[MW*c+:MW] <= ((llr_group_first && !llr_group_merge) ||
                                  ($signed(group_min) < $signed(acc_min))) ? group_min : acc_min;
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Final stages
  // --------------------------------------------------------------------------
  wire [BITS-1:0] llr_head_bits;

  assign llr_head_bits = bit_mask(
      llr_rec_head[REC_N_LSB+:MS_D_N_W], llr_rec_head[REC_MOD_LSB+:MS_D_MOD_W]
  );

  ms_llr_final u_final (
      .clk            (clk),
      .rst_n          (rst_n),
      .llr_valid_a    (llr_valid_a),
      .llr_min_a      (llr_min_a),
      .llr_head_marker(llr_rec_head[REC_MARKER]),
      .llr_head_info  (llr_rec_head[REC_INFO_LSB+:MS_TINFO_W]),
      .llr_head_index (llr_rec_head[REC_INDEX_LSB+:MS_VEC_IDX_W]),
      .llr_head_perm  (llr_rec_head[REC_PERM_LSB+:PERM_W]),
      .llr_head_clip  (llr_rec_head[REC_CLIP_LSB+:MS_D_CLIP_W]),
      .llr_head_mant  ({1'b1, llr_mant_head}),
      .llr_head_exp   (llr_rec_head[REC_EXP_LSB+:MS_EXP_W]),
      .llr_head_iexp  (llr_rec_head[REC_IEXP_LSB+:MS_NW_IEXP_W]),
      .llr_head_bits  (llr_head_bits),
      .llr_head_apri  (llr_head_apri),
      .llr_vec_valid  (llr_vec_valid),
      .llr_vec_marker (llr_vec_marker),
      .llr_vec_info   (llr_vec_info),
      .llr_vec_index  (llr_vec_index),
      .llr_vec_llr    (llr_vec_llr),
      .llr_vec_clip   (llr_vec_clip),
      .llr_vec_miss   (llr_vec_miss),
      .llr_vec_perm   (llr_vec_perm)
  );

endmodule
