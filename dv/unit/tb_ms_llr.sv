// ============================================================================
// tb_ms_llr.sv : ms_llr against the reference model
// ============================================================================

module tb_ms_llr #(
    parameter int ITERATIVE = 0
);

  `include "ms_defs.vh"

  localparam int LEAVES = 64;
  localparam int LEVELS = 8;
  localparam int WIDE_LEVELS = 16;
  localparam int GROUPS = 4;
  localparam int JOINED_GROUPS = 8;
  localparam int GROUP_LEAVES = 16;
  localparam int LANES = 16;
  localparam int HALF = 8;
  localparam int BITS = 32;
  localparam int VEC_BITS = 64;
  localparam int WREC_WORDS = 96;
  localparam int WR_PERM = 24;
  localparam int WR_EXP = 32;
  localparam int WR_SIG2 = 33;
  localparam int WR_NOISE = 34;
  localparam int SLOTS = 4;
  localparam int RREC_WORDS = 16;
  localparam int PASSES = 4;
  localparam int DIST_MAX = (1 << 20) - 1;
  localparam int ERROR_LIMIT = 20;
  localparam int DRAIN_CYCLES = 200;
  localparam int EXP_MAX = 19;

  `include "ms_model_dpi.svh"

  // --------------------------------------------------------------------------
  // Vector or marker with its expected output
  // --------------------------------------------------------------------------
  // A PERMUTE vector has one pass per layer. Pass p keeps its R record at
  // word 16 p, its symbols at 512 p and its distances and valid flags at
  // 64 p, the layout the model takes. Other items use pass 0 alone. A
  // joined vector keeps the model's wide record in wrec and its symbols of
  // 16 levels in wx, with its distances and valid flags at pass 0.
  class llr_item;
    bit                             marker;
    bit                             joined;
    bit                             single_group;
    bit                             permute;
    int                             passes;
    int                             tag;
    int                             n;
    int                             mod;
    int                             clip;
    logic        [  MS_TINFO_W-1:0] info;
    logic        [MS_VEC_IDX_W-1:0] index;
    int unsigned                    rrec         [   PASSES*RREC_WORDS];
    int                             x            [PASSES*LEAVES*LEVELS];
    int unsigned                    distance     [       PASSES*LEAVES];
    int                             ok           [       PASSES*LEAVES];
    int unsigned                    wrec         [          WREC_WORDS];
    int                             wx           [  LEAVES*WIDE_LEVELS];
    int                             la           [            VEC_BITS];
    int                             gap;
    int                             llr          [            VEC_BITS];
    int                             clipf        [            VEC_BITS];
    int                             missf        [            VEC_BITS];

    function int groups();
      if (marker) return single_group ? 1 : GROUPS;
      return joined ? JOINED_GROUPS : GROUPS;
    endfunction

    // PERM in 3-bit fields, from the 2-bit fields of the 512-bit record or
    // from the wide record
    function logic [MS_VSIDE_PERM_W-1:0] perm(input int pass);
      logic [MS_VSIDE_PERM_W-1:0] fields = '0;
      logic [7:0] narrow = 8'(rrec[RREC_WORDS*pass+MS_RR_PERM_LSB/32] >> (MS_RR_PERM_LSB % 32));
      for (int k = 0; k < MS_MAX_LAYERS; k++) begin
        if (joined) fields[3*k+:3] = 3'(wrec[WR_PERM+k]);
        else if (k < 4) fields[3*k+:3] = {1'b0, narrow[2*k+:2]};
      end
      return fields;
    endfunction

    // The permutation ms_pack receives: the identity for a PERMUTE item,
    // whose LLRs leave in codeword layer order
    function logic [MS_VSIDE_PERM_W-1:0] out_perm();
      return info[MS_TINFO_PERMUTE] ? 24'o76543210 : perm(0);
    endfunction

    // Fields of the R record that ms_span passes on
    function logic [MS_VSIDE_W-1:0] side(input int pass);
      logic [ MS_RREC_W-1:0] r;
      logic [MS_VSIDE_W-1:0] fields;
      if (joined) begin
        fields[MS_VSIDE_SIG2_LSB+:MS_SIG2_W] = MS_SIG2_W'(wrec[WR_SIG2]);
        fields[MS_VSIDE_IMANT_LSB+:MS_NW_IMANT_W] = MS_NW_IMANT_W'(wrec[WR_NOISE] >> MS_NW_IMANT_LSB);
        fields[MS_VSIDE_IEXP_LSB+:MS_NW_IEXP_W] = MS_NW_IEXP_W'(wrec[WR_NOISE] >> MS_NW_IEXP_LSB);
        fields[MS_VSIDE_EXP_LSB+:MS_EXP_W] = MS_EXP_W'(wrec[WR_EXP]);
      end else begin
        for (int w = 0; w < RREC_WORDS; w++) r[32*w+:32] = rrec[RREC_WORDS*pass+w];
        fields[MS_VSIDE_SIG2_LSB+:MS_SIG2_W] = r[MS_RR_SIG2_LSB+:MS_SIG2_W];
        fields[MS_VSIDE_IMANT_LSB+:MS_NW_IMANT_W] =
            r[MS_RR_NOISE_LSB+MS_NW_IMANT_LSB+:MS_NW_IMANT_W];
        fields[MS_VSIDE_IEXP_LSB+:MS_NW_IEXP_W] = r[MS_RR_NOISE_LSB+MS_NW_IEXP_LSB+:MS_NW_IEXP_W];
        fields[MS_VSIDE_EXP_LSB+:MS_EXP_W] = r[MS_RR_EXP_LSB+:MS_EXP_W];
      end
      fields[MS_VSIDE_PERM_LSB+:MS_VSIDE_PERM_W] = perm(pass);
      return fields;
    endfunction

    // sh of the a-posteriori scaling of the last pass, for messages
    function int shift();
      int base = RREC_WORDS * (passes - 1);
      int exponent = int'(rrec[base+MS_RR_EXP_LSB/32] >> (MS_RR_EXP_LSB % 32)) & 31;
      int lsb = MS_RR_NOISE_LSB + MS_NW_IEXP_LSB;
      int iexp = int'(rrec[base+lsb/32] >> (lsb % 32)) & 31;
      if (joined) begin
        exponent = int'(wrec[WR_EXP]) & 31;
        iexp = int'(wrec[WR_NOISE] >> MS_NW_IEXP_LSB) & 31;
      end
      return iexp + 28 - 2 * exponent;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n = 1'b1;

  logic [2047:0] regs_slot_desc = '0;
  logic          span_leaf_valid = 1'b0;
  logic [   2:0] span_leaf_group = '0;
  logic [ 639:0] span_leaf_x = '0;
  logic [ 319:0] span_leaf_dist = '0;
  logic [  15:0] span_leaf_ok = '0;
  logic          span_vec_marker = 1'b0;
  logic          span_vec_joined = 1'b0;
  logic [  17:0] span_vec_info = '0;
  logic [   7:0] span_vec_index = '0;
  logic [   1:0] span_vec_pass = '0;
  logic          span_vec_pass_last = 1'b1;
  logic [  64:0] span_vec_side = '0;
  logic [ 511:0] apri_vec_llr = '0;
  logic          llr_vec_valid;
  logic          llr_vec_marker;
  logic [  17:0] llr_vec_info;
  logic [   7:0] llr_vec_index;
  logic [ 511:0] llr_vec_llr;
  logic [  63:0] llr_vec_clip;
  logic [  63:0] llr_vec_miss;
  logic [  23:0] llr_vec_perm;

  always #1 clk = ~clk;

  ms_llr #(
      .ITERATIVE(ITERATIVE)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_slot_desc    (regs_slot_desc),
      .span_leaf_valid   (span_leaf_valid),
      .span_leaf_group   (span_leaf_group),
      .span_leaf_x       (span_leaf_x),
      .span_leaf_dist    (span_leaf_dist),
      .span_leaf_ok      (span_leaf_ok),
      .span_vec_marker   (span_vec_marker),
      .span_vec_joined   (span_vec_joined),
      .span_vec_info     (span_vec_info),
      .span_vec_index    (span_vec_index),
      .span_vec_pass     (span_vec_pass),
      .span_vec_pass_last(span_vec_pass_last),
      .span_vec_side     (span_vec_side),
      .apri_vec_llr      (apri_vec_llr),
      .llr_vec_valid     (llr_vec_valid),
      .llr_vec_marker    (llr_vec_marker),
      .llr_vec_info      (llr_vec_info),
      .llr_vec_index     (llr_vec_index),
      .llr_vec_llr       (llr_vec_llr),
      .llr_vec_clip      (llr_vec_clip),
      .llr_vec_miss      (llr_vec_miss),
      .llr_vec_perm      (llr_vec_perm)
  );

  // --------------------------------------------------------------------------
  // Scoreboard state
  // --------------------------------------------------------------------------
  llr_item item_q                   [    $];
  llr_item expect_q                 [    $];
  int      slot_n                   [SLOTS];
  int      slot_mod                 [SLOTS];
  int      slot_clip                [SLOTS];

  int      errors = 0;
  int      checks = 0;
  int      vectors_seen = 0;
  int      markers_seen = 0;
  int      llr_inside = 0;
  int      llr_clipped = 0;
  int      llr_missing = 0;
  int      llr_apri = 0;
  int      permute_seen = 0;
  int      permute_inside = 0;
  int      permute_clipped = 0;
  int      permute_missing = 0;
  int      permute_apri = 0;
  int      permute_rescued = 0;
  int      permute_shapes           [    4] [4];
  int      joined_seen = 0;
  int      joined_inside = 0;
  int      joined_clipped = 0;
  int      joined_missing = 0;
  int      joined_upper_missing = 0;
  int      joined_full = 0;
  int      joined_shapes            [    4] [4];
  int      mode_changes = 0;
  bit      last_joined = 1'b0;
  bit      traffic_on = 1'b0;
  bit      drive_in_reset = 1'b0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  function automatic int pam_of(input int mod);
    return 2 << mod;
  endfunction

  function automatic int random_odd(input int pam);
    return 2 * $urandom_range(pam - 1) - (pam - 1);
  endfunction

  function automatic int unsigned random_dist(input int mode);
    case (mode)
      0: return $urandom_range(4095);
      1: return $urandom_range(65535);
      2: return $urandom_range(DIST_MAX);
      3: return ($urandom_range(3) == 0) ? DIST_MAX : $urandom_range(DIST_MAX);
      default: return $urandom_range(255);
    endcase
  endfunction

  function automatic void put_field(llr_item item, input int pass, input int lsb, input int width,
                                    input int unsigned value);
    for (int i = 0; i < width; i++) begin
      int p = 32 * RREC_WORDS * pass + lsb + i;
      item.rrec[p/32][p%32] = value[i];
    end
  endfunction

  function automatic int unsigned get_field(llr_item item, input int pass, input int lsb,
                                            input int width);
    int unsigned value = 0;
    for (int i = 0; i < width; i++) begin
      int p = 32 * RREC_WORDS * pass + lsb + i;
      value[i] = item.rrec[p/32][p%32];
    end
    return value;
  endfunction

  // Layers 0 to N - 1 in the positions of a pass, with the root layer at
  // position N - 1 when root is not negative
  function automatic void put_perm(llr_item item, input int pass, input int root);
    int order[$];
    for (int layer = 0; layer < item.n; layer++) begin
      if (layer != root) order.push_back(layer);
    end
    order.shuffle();
    if (root >= 0) order.push_back(root);
    for (int k = 0; k < 4; k++) begin
      put_field(item, pass, MS_RR_PERM_LSB + 2 * k, 2, (k < item.n) ? order[k] : 0);
    end
  endfunction

  // R record with random fields and a noise scale that keeps a share of the
  // LLRs inside the clip level. Other fields are random to show that they
  // are ignored. The block exponent stays at or below 19, the largest that
  // 16-bit channels and the lattice scale can give.
  function automatic void random_rrec(llr_item item, input int pass, input int shift_mode);
    int sig2_kind;
    int sig2;
    int exponent;
    int iexp;
    int sh;

    for (int w = 0; w < RREC_WORDS; w++) begin
      item.rrec[RREC_WORDS*pass+w] = $urandom;
    end

    sig2_kind = $urandom_range(5);
    case (sig2_kind)
      0:       sig2 = 0;
      1:       sig2 = $urandom_range(255);
      2:       sig2 = $urandom_range(65535);
      3:       sig2 = DIST_MAX;
      default: sig2 = $urandom_range(DIST_MAX);
    endcase

    case (shift_mode)
      1: begin
        exponent = 0;
        iexp     = 31;
      end
      2: begin
        exponent = EXP_MAX;
        iexp     = 0;
      end
      3: begin
        exponent = $urandom_range(EXP_MAX);
        iexp     = $urandom_range(31);
      end
      4: begin
        sig2     = $urandom_range(4095);
        sh       = $urandom_range(13, 8);
        exponent = $urandom_range(EXP_MAX, 10);
        iexp     = sh - 28 + 2 * exponent;
      end
      default: begin
        sh       = $urandom_range(40, 12);
        exponent = $urandom_range(12);
        iexp     = sh - 28 + 2 * exponent;
        if (iexp < 0) iexp = 0;
        if (iexp > 31) iexp = 31;
      end
    endcase

    put_perm(item, pass, -1);
    put_field(item, pass, MS_RR_EXP_LSB, MS_EXP_W, exponent);
    put_field(item, pass, MS_RR_SIG2_LSB, MS_SIG2_W, sig2);
    put_field(item, pass, MS_RR_NOISE_LSB + MS_NW_IEXP_LSB, MS_NW_IEXP_W, iexp);
  endfunction

  function automatic llr_item new_item(input int tag, input bit permute);
    llr_item item = new();
    item.tag                              = tag;
    item.n                                = slot_n[tag];
    item.mod                              = slot_mod[tag];
    item.clip                             = slot_clip[tag];
    item.permute                          = permute;
    item.passes                           = 1;
    item.info                             = MS_TINFO_W'({$urandom, $urandom});
    item.info[MS_TINFO_TAG_LSB+:MS_TAG_W] = 2'(tag);
    item.info[MS_TINFO_PERMUTE]           = permute;
    item.index                            = 8'($urandom);
    item.gap                              = ($urandom_range(9) < 7) ? 0 : $urandom_range(6);
    foreach (item.la[b]) item.la[b] = 0;
    return item;
  endfunction

  // Vector kinds
  localparam int K_RANDOM = 0;
  localparam int K_SINGLE = 1;
  localparam int K_COMMON = 2;
  localparam int K_FULL = 3;
  localparam int K_TIES = 4;
  localparam int K_SHIFT = 5;
  localparam int K_BIAS = 6;
  localparam int K_FINE = 7;
  localparam int K_KINDS = 8;

  // A PERMUTE kind: every level but the root is common to the leaves of a
  // pass, so the other layers find their counter-hypotheses only in their
  // own root pass. A pass of one leaf leaves its root layer without one.
  localparam int K_SPLIT = 8;
  localparam int K_PERMUTE_KINDS = 9;

  // A distance that puts the leaf metric a few units above a common base,
  // so that every unit of the bias and its rounding reaches the LLR
  function automatic int unsigned fine_dist(llr_item item, input int pass, input int q,
                                            input int base);
    longint limit = longint'(DIST_MAX);
    longint nx = 0;
    longint bias;
    longint sig2 = longint'(get_field(item, pass, MS_RR_SIG2_LSB, MS_SIG2_W));
    int     xo = LEAVES * LEVELS * pass;
    for (int l = 0; l < 2 * item.n; l++) begin
      nx += longint'(item.x[xo+LEVELS*q+l] * item.x[xo+LEVELS*q+l]);
    end
    bias = (sig2 * nx + 64'sd8) >>> 4;
    if (bias > limit) bias = limit;
    bias += longint'(base) + longint'($urandom_range(15));
    return int'((bias > limit) ? limit : bias);
  endfunction

  // Leaves of one pass
  function automatic void fill_pass(llr_item item, input int pass, input int kind);
    int pam = pam_of(item.mod);
    int count;
    int dist_mode = $urandom_range(4);
    int shared;
    int base = $urandom_range(1 << 18);
    int xo = LEAVES * LEVELS * pass;
    int qo = LEAVES * pass;
    int root = 2 * item.n - 2;

    if (kind == K_BIAS) begin
      put_field(item, pass, MS_RR_SIG2_LSB, MS_SIG2_W, DIST_MAX - $urandom_range(3));
    end

    case (kind)
      K_SINGLE: count = 1;
      K_FULL: count = LEAVES;
      K_SPLIT:
      count = ($urandom_range(3) == 0) ?
          1 : (($urandom_range(1) == 0) ? LEAVES : $urandom_range(LEAVES, 1));
      default: count = ($urandom_range(3) == 0) ? LEAVES : $urandom_range(LEAVES, 1);
    endcase

    // Levels whose symbol is the same on every leaf have bits without a
    // counter-hypothesis in this pass
    case (kind)
      K_COMMON: shared = $urandom_range(255, 1);
      K_SPLIT:  shared = 255 & ~(3 << root);
      default:  shared = 0;
    endcase

    for (int q = 0; q < LEAVES; q++) begin
      item.ok[qo+q] = (q < count) ? 1 : 0;
      for (int l = 0; l < LEVELS; l++) begin
        int v;
        if (l >= 2 * item.n) begin
          v = 0;
        end else if (shared[l] && q > 0) begin
          v = item.x[xo+l];
        end else begin
          v = random_odd(pam);
        end
        item.x[xo+LEVELS*q+l] = v;
      end
      if (kind == K_TIES) begin
        item.distance[qo+q] = (q == 0) ? random_dist(dist_mode) : item.distance[qo];
      end else if (kind == K_FINE) begin
        item.distance[qo+q] = fine_dist(item, pass, q, base);
      end else begin
        item.distance[qo+q] = random_dist(dist_mode);
      end
    end
  endfunction

  function automatic void fill_apriori(llr_item item, input int apri_mode);
    if (ITERATIVE != 0) begin
      for (int b = 0; b < VEC_BITS; b++) begin
        case (apri_mode)
          1:       item.la[b] = 100;
          2:       item.la[b] = ($urandom_range(1) == 0) ? 127 : -128;
          3:       item.la[b] = 0;
          default: item.la[b] = int'($signed(8'($urandom)));
        endcase
      end
    end
  endfunction

  function automatic int shift_mode_of(input int kind);
    case (kind)
      K_SHIFT: return $urandom_range(3, 1);
      K_FINE:  return 4;
      default: return 0;
    endcase
  endfunction

  function automatic llr_item make_vector(input int tag, input int kind, input int apri_mode);
    llr_item item = new_item(tag, 1'b0);
    random_rrec(item, 0, shift_mode_of(kind));
    fill_pass(item, 0, kind);
    fill_apriori(item, apri_mode);
    return item;
  endfunction

  // The passes of a PERMUTE vector. Pass p has layer p at the root. Its
  // record is a copy of pass 0 with its own permutation, as the
  // decompositions of one subcarrier give. Some vectors also change sigma^2
  // or the whole record from pass to pass, because the metric of a pass uses
  // its own record and the final stages use the last one.
  function automatic llr_item make_permute(input int tag, input int kind, input int apri_mode);
    llr_item item = new_item(tag, 1'b1);
    int      records = $urandom_range(3);
    int      shift_mode = shift_mode_of(kind);

    item.passes = item.n;
    random_rrec(item, 0, shift_mode);
    for (int p = 0; p < item.passes; p++) begin
      if (p > 0) begin
        if (records == 3) begin
          random_rrec(item, p, shift_mode);
        end else begin
          for (int w = 0; w < RREC_WORDS; w++) item.rrec[RREC_WORDS*p+w] = item.rrec[w];
          if (records >= 1) begin
            put_field(item, p, MS_RR_SIG2_LSB, MS_SIG2_W, get_field(
                      item, p, MS_RR_SIG2_LSB, MS_SIG2_W) ^ $urandom_range(255));
          end
          if (records == 2) begin
            put_field(item, p, MS_RR_EXP_LSB, MS_EXP_W, $urandom_range(
                      shift_mode == 4 ? EXP_MAX : 12, shift_mode == 4 ? 10 : 0));
            put_field(item, p, MS_RR_NOISE_LSB + MS_NW_IMANT_LSB, MS_NW_IMANT_W, $urandom);
          end
        end
      end
      put_perm(item, p, p);
    end

    for (int p = 0; p < item.passes; p++) begin
      int pass_kind = kind;
      if (kind == K_RANDOM) begin
        case ($urandom_range(
            3
        ))
          0:       pass_kind = K_SINGLE;
          1:       pass_kind = K_COMMON;
          default: pass_kind = K_RANDOM;
        endcase
      end
      fill_pass(item, p, pass_kind);
    end
    fill_apriori(item, apri_mode);
    return item;
  endfunction

  function automatic llr_item make_marker(input int tag);
    llr_item item = new_item(tag, $urandom_range(1));
    item.marker       = 1'b1;
    item.single_group = $urandom_range(1) != 0;

    // A marker sent as one group still takes the 4-cycle slot of a vector
    if (item.single_group) item.gap += GROUPS - 1;

    random_rrec(item, 0, 0);
    for (int q = 0; q < LEAVES; q++) begin
      item.ok[q] = $urandom_range(1);
      item.distance[q] = $urandom;
      for (int l = 0; l < LEVELS; l++) item.x[LEVELS*q+l] = $urandom_range(31);
    end
    return item;
  endfunction

  // Wide record of a joined vector: random words, a permutation of layers 0
  // to N - 1 on positions 0 to N - 1 and the scaling fields by shift mode as
  // in random_rrec
  function automatic void random_wrec(llr_item item, input int shift_mode);
    llr_item narrow = new();
    int      order          [$];
    int      lsb;

    random_rrec(narrow, 0, shift_mode);
    foreach (item.wrec[w]) item.wrec[w] = $urandom;
    for (int layer = 0; layer < item.n; layer++) order.push_back(layer);
    order.shuffle();
    for (int k = 0; k < MS_MAX_LAYERS; k++) item.wrec[WR_PERM+k] = (k < item.n) ? order[k] : 0;
    item.wrec[WR_EXP] = get_field(narrow, 0, MS_RR_EXP_LSB, MS_EXP_W);
    item.wrec[WR_SIG2] = get_field(narrow, 0, MS_RR_SIG2_LSB, MS_SIG2_W);
    lsb = MS_RR_NOISE_LSB + MS_NW_IEXP_LSB;
    item.wrec[WR_NOISE][MS_NW_IEXP_LSB+:MS_NW_IEXP_W] =
        MS_NW_IEXP_W'(get_field(narrow, 0, lsb, MS_NW_IEXP_W));
  endfunction

  // Leaves of a joined vector. Kinds as in fill_pass. A shared level keeps
  // the symbol of slot 0 on every leaf, and the upper kind shares all levels
  // of layers 4 and above, so that positions 4 to 7 have no
  // counter-hypothesis while positions 0 to 3 keep theirs.
  localparam int K_UPPER = 8;
  localparam int K_JOINED_KINDS = 9;

  function automatic void fill_joined(llr_item item, input int kind);
    int          pam = pam_of(item.mod);
    int          count;
    int          dist_mode = $urandom_range(4);
    int          shared;
    int          base = $urandom_range(1 << 18);
    int unsigned sig2 = item.wrec[WR_SIG2];

    if (kind == K_BIAS) begin
      sig2 = DIST_MAX - $urandom_range(3);
      item.wrec[WR_SIG2] = sig2;
    end

    case (kind)
      K_SINGLE: count = 1;
      K_FULL:   count = LEAVES;
      default:  count = ($urandom_range(3) == 0) ? LEAVES : $urandom_range(LEAVES, 1);
    endcase

    case (kind)
      K_COMMON: shared = $urandom_range(16'hFFFF, 1);
      K_UPPER:  shared = 16'hFF00;
      default:  shared = 0;
    endcase

    for (int q = 0; q < LEAVES; q++) begin
      longint nx = 0;
      longint bias;
      item.ok[q] = (q < count) ? 1 : 0;
      for (int l = 0; l < WIDE_LEVELS; l++) begin
        int v;
        if (l >= 2 * item.n) v = 0;
        else if (shared[l] && q > 0) v = item.wx[l];
        else v = random_odd(pam);
        item.wx[WIDE_LEVELS*q+l] = v;
        nx += longint'(v * v);
      end
      if (kind == K_TIES) begin
        item.distance[q] = (q == 0) ? random_dist(dist_mode) : item.distance[0];
      end else if (kind == K_FINE) begin
        bias = (longint'(sig2) * nx + 64'sd8) >>> 4;
        if (bias > DIST_MAX) bias = DIST_MAX;
        bias += longint'(base) + longint'($urandom_range(15));
        item.distance[q] = int'((bias > DIST_MAX) ? DIST_MAX : bias);
      end else begin
        item.distance[q] = random_dist(dist_mode);
      end
    end
  endfunction

  function automatic llr_item make_joined(input int tag, input int kind, input int apri_mode);
    llr_item item = new_item(tag, 1'b0);
    item.joined = 1'b1;
    random_wrec(item, shift_mode_of(kind));
    fill_joined(item, kind);
    fill_apriori(item, apri_mode);
    return item;
  endfunction

  // A vector of the slot's mode
  function automatic llr_item make_any(input int tag, input int apri_mode);
    if (slot_n[tag] > 4) return make_joined(tag, $urandom_range(K_JOINED_KINDS - 1), apri_mode);
    return make_vector(tag, $urandom_range(K_KINDS - 1), apri_mode);
  endfunction

  // --------------------------------------------------------------------------
  // Slot table
  // --------------------------------------------------------------------------
  // Descriptor words other than N, MOD and CLIP are random, so that a wrong
  // field select shows up.
  task automatic set_slot(input int slot, input int n, input int mod, input int clip);
    logic [MS_DESC_W-1:0] desc;
    for (int w = 0; w < MS_DESC_WORDS; w++) desc[32*w+:32] = $urandom;
    desc[MS_D_N_LSB+:MS_D_N_W]                = MS_D_N_W'(n);
    desc[MS_D_MOD_LSB+:MS_D_MOD_W]            = MS_D_MOD_W'(mod);
    desc[MS_D_CLIP_LSB+:MS_D_CLIP_W]          = MS_D_CLIP_W'(clip);
    regs_slot_desc[MS_DESC_W*slot+:MS_DESC_W] = desc;
    slot_n[slot]                              = n;
    slot_mod[slot]                            = mod;
    slot_clip[slot]                           = clip;
  endtask

  function automatic int random_clip();
    int kind = $urandom_range(5);
    case (kind)
      0:       return 1;
      1:       return 127;
      2:       return 64;
      default: return $urandom_range(127, 1);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Driver and model
  // --------------------------------------------------------------------------
  // The bus always shows a group of the head of item_q. An item leaves the
  // queue when its first group is taken out of reset, and the model runs
  // then. The passes of a PERMUTE vector follow each other without a gap.
  llr_item bus_item;
  int      bus_pass;
  int      bus_group;
  int      gap_left = 0;
  int      cycle = 0;
  int      last_start = 0;
  int      last_groups = 0;

  task automatic drive_bus(input llr_item item, input int pass, input int group);
    int qo;
    int xo;

    if (item == null) begin
      span_leaf_valid    <= 1'b0;
      span_leaf_group    <= 3'($urandom);
      span_vec_marker    <= 1'($urandom);
      span_vec_joined    <= 1'($urandom);
      span_vec_pass      <= 2'($urandom);
      span_vec_pass_last <= 1'($urandom);
      span_leaf_ok       <= 16'($urandom);
      return;
    end

    qo = LEAVES * pass;
    xo = LEAVES * LEVELS * pass;
    span_leaf_valid    <= 1'b1;
    span_leaf_group    <= 3'(group);
    span_vec_marker    <= item.marker;
    span_vec_joined    <= item.joined;
    span_vec_info      <= item.info;
    span_vec_index     <= item.index;
    span_vec_pass      <= 2'(pass);
    span_vec_pass_last <= pass == item.passes - 1;
    span_vec_side      <= item.side(pass);
    if (item.joined) begin
      // Lanes j and 8 + j carry the low and high levels of slot 8 g + j
      for (int j = 0; j < LANES; j++) begin
        int q = HALF * group + j % HALF;
        int lo = (j < HALF) ? 0 : LEVELS;
        span_leaf_ok[j] <= item.ok[q][0];
        span_leaf_dist[20*j+:20] <= 20'(item.distance[q]);
        for (int l = 0; l < LEVELS; l++) begin
          span_leaf_x[40*j+5*l+:5] <= 5'(item.wx[WIDE_LEVELS*q+lo+l]);
        end
      end
    end else begin
      for (int j = 0; j < GROUP_LEAVES; j++) begin
        int q = GROUP_LEAVES * group + j;
        span_leaf_ok[j] <= item.ok[qo+q][0];
        span_leaf_dist[20*j+:20] <= 20'(item.distance[qo+q]);
        for (int l = 0; l < LEVELS; l++) begin
          span_leaf_x[40*j+5*l+:5] <= 5'(item.x[xo+LEVELS*q+l]);
        end
      end
    end
    for (int b = 0; b < VEC_BITS; b++) apri_vec_llr[8*b+:8] <= 8'(item.la[b]);
  endtask

  // LLRs of one pass alone, by position
  function automatic void model_pass(llr_item item, input int pass, output int llr[BITS],
                                     output int clipf[BITS], output int missf[BITS]);
    int unsigned rrec    [   RREC_WORDS];
    int          x       [LEAVES*LEVELS];
    int unsigned distance[       LEAVES];
    int          ok      [       LEAVES];
    int          la      [         BITS];
    foreach (rrec[w]) rrec[w] = item.rrec[RREC_WORDS*pass+w];
    foreach (x[i]) x[i] = item.x[LEAVES*LEVELS*pass+i];
    foreach (distance[q]) distance[q] = item.distance[LEAVES*pass+q];
    foreach (ok[q]) ok[q] = item.ok[LEAVES*pass+q];
    foreach (la[b]) la[b] = item.la[b];
    ms_model_llr(item.n, item.mod, item.clip, rrec, x, distance, ok, la, llr, clipf, missf);
  endfunction

  // Expected LLRs, from the model's wide function for a joined vector and
  // from its 4-layer functions otherwise, with positions 4 to 7 left at zero
  function automatic void accept(llr_item item);
    int llr  [BITS];
    int clipf[BITS];
    int missf[BITS];
    int la   [BITS];

    foreach (item.llr[b]) begin
      item.llr[b]   = 0;
      item.clipf[b] = 0;
      item.missf[b] = 0;
    end
    if (item.joined) begin
      int unsigned distance[LEAVES];
      int          ok      [LEAVES];
      foreach (distance[q]) distance[q] = item.distance[q];
      foreach (ok[q]) ok[q] = item.ok[q];
      ms_model_llr_wide(item.n, item.mod, item.clip, item.wrec, item.wx, distance, ok, item.la,
                        item.llr, item.clipf, item.missf);
    end else if (!item.marker) begin
      if (item.permute) begin
        foreach (la[b]) la[b] = item.la[b];
        ms_model_llr_permute(item.n, item.mod, item.clip, item.rrec, item.x, item.distance, item.ok,
                             la, llr, clipf, missf);
      end else begin
        model_pass(item, 0, llr, clipf, missf);
      end
      for (int b = 0; b < BITS; b++) begin
        item.llr[b]   = llr[b];
        item.clipf[b] = clipf[b];
        item.missf[b] = missf[b];
      end
    end
    expect_q.push_back(item);
  endfunction

  // Bits of a PERMUTE vector that some pass alone leaves without a
  // counter-hypothesis and the merged minima do not
  function automatic int rescued_bits(llr_item item);
    int lonely[BITS];
    int count = 0;
    foreach (lonely[b]) lonely[b] = 0;
    for (int p = 0; p < item.passes; p++) begin
      int                         llr                 [BITS];
      int                         clipf               [BITS];
      int                         missf               [BITS];
      logic [MS_VSIDE_PERM_W-1:0] perm = item.perm(p);
      model_pass(item, p, llr, clipf, missf);
      for (int k = 0; k < item.n; k++) begin
        for (int b = 0; b < 8; b++) if (missf[8*k+b] != 0) lonely[8*perm[3*k+:3]+b] = 1;
      end
    end
    for (int b = 0; b < BITS; b++) if (lonely[b] != 0 && item.missf[b] == 0) count++;
    return count;
  endfunction

  always @(posedge clk) begin
    llr_item next_item;
    int      next_pass;
    int      next_group;

    next_item  = null;
    next_pass  = 0;
    next_group = 0;
    cycle++;

    if (!rst_n) begin
      gap_left = 0;
      if (drive_in_reset && item_q.size() > 0) next_item = item_q[0];
    end else begin
      if (bus_item != null) begin
        if (bus_pass == 0 && bus_group == 0) begin
          void'(item_q.pop_front());
          accept(bus_item);
          if (!bus_item.marker) begin
            if (bus_item.joined != last_joined && cycle - last_start == last_groups) begin
              mode_changes++;
            end
            last_joined = bus_item.joined;
            last_start  = cycle;
            last_groups = bus_item.groups();
          end
        end
        if (bus_group + 1 < bus_item.groups()) begin
          next_item  = bus_item;
          next_pass  = bus_pass;
          next_group = bus_group + 1;
        end else if (bus_pass + 1 < bus_item.passes) begin
          next_item = bus_item;
          next_pass = bus_pass + 1;
        end else begin
          gap_left = bus_item.gap;
        end
      end
      if (next_item == null) begin
        if (gap_left > 0) begin
          gap_left--;
        end else if (traffic_on && item_q.size() > 0) begin
          next_item = item_q[0];
        end
      end
    end

    bus_item  = next_item;
    bus_pass  = next_pass;
    bus_group = next_group;
    drive_bus(next_item, next_pass, next_group);
  end

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && llr_vec_valid) begin
      if (expect_q.size() == 0) begin
        fail("output with nothing expected");
      end else begin
        check_output(expect_q.pop_front());
      end
    end
  end

  task automatic check_output(llr_item item);
    int mismatches = 0;

    checks++;
    if (llr_vec_marker !== item.marker || llr_vec_info !== item.info ||
        llr_vec_index !== item.index || llr_vec_perm !== item.out_perm()) begin
      fail($sformatf(
           "side-band: marker %b info %h index %0d perm %h, expected %b %h %0d %h",
           llr_vec_marker,
           llr_vec_info,
           llr_vec_index,
           llr_vec_perm,
           item.marker,
           item.info,
           item.index,
           item.out_perm()
           ));
    end

    for (int b = 0; b < VEC_BITS; b++) begin
      logic [7:0] want = 8'(item.llr[b]);
      checks++;
      if (llr_vec_llr[8*b+:8] !== want || llr_vec_clip[b] !== item.clipf[b][0] ||
          llr_vec_miss[b] !== item.missf[b][0]) begin
        mismatches++;
        if (mismatches <= 4) begin
          fail($sformatf(
               "%s index %0d N %0d MOD %0d clip %0d sh %0d %s %0d bit %0d: llr %0d clip %b miss %b, model %0d %0d %0d",
               item.marker ? "marker" : (item.permute ? "PERMUTE vector" :
                                         (item.joined ? "joined vector" : "vector")),
               item.index,
               item.n,
               item.mod,
               item.clip,
               item.shift(),
               item.permute ? "layer" : "position",
               b / 8,
               b % 8,
               $signed(
                   llr_vec_llr[8*b+:8]
               ),
               llr_vec_clip[b],
               llr_vec_miss[b],
               item.llr[b],
               item.clipf[b],
               item.missf[b]
               ));
        end
      end
      if (!item.marker && (b / 8) < item.n && (b % 8) < 2 * (item.mod + 1)) begin
        if (item.missf[b] != 0) llr_missing++;
        else if (item.clipf[b] != 0) llr_clipped++;
        else llr_inside++;
        if (item.la[b] != 0) llr_apri++;
        if (item.joined) begin
          if (item.missf[b] != 0) joined_missing++;
          else if (item.clipf[b] != 0) joined_clipped++;
          else joined_inside++;
          if (item.missf[b] != 0 && b >= BITS) joined_upper_missing++;
        end
        if (item.permute) begin
          if (item.missf[b] != 0) permute_missing++;
          else if (item.clipf[b] != 0) permute_clipped++;
          else permute_inside++;
          if (item.la[b] != 0) permute_apri++;
        end
      end
    end

    if (item.marker) begin
      markers_seen++;
    end else begin
      vectors_seen++;
      if (item.joined) begin
        joined_seen++;
        joined_shapes[item.n-5][item.mod]++;
        if (item.ok[LEAVES-1] != 0) joined_full++;
      end
      if (item.permute) begin
        permute_seen++;
        permute_shapes[item.n-1][item.mod]++;
        permute_rescued += rescued_bits(item);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic wait_drained();
    int waited = 0;
    while ((item_q.size() != 0 || expect_q.size() != 0 || bus_item != null) &&
           waited < DRAIN_CYCLES * 64) begin
      @(negedge clk);
      waited++;
    end
    repeat (DRAIN_CYCLES) @(negedge clk);
    if (item_q.size() != 0 || expect_q.size() != 0) begin
      fail($sformatf(
           "%0d items not sent and %0d outputs missing after draining",
           item_q.size(),
           expect_q.size()
           ));
      item_q.delete();
      expect_q.delete();
    end
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    expect_q.delete();
    repeat (cycles) begin
      @(negedge clk);
      if (llr_vec_valid !== 1'b0) fail("llr_vec_valid is not low in reset");
    end
    rst_n = 1'b1;
  endtask

  task automatic random_slots();
    for (int s = 0; s < SLOTS; s++) begin
      set_slot(s, $urandom_range(8, 1), $urandom_range(3), random_clip());
    end
  endtask

  task automatic queue_random(input int count, input int apri_mode);
    for (int i = 0; i < count; i++) begin
      int tag = $urandom_range(SLOTS - 1);
      int draw = $urandom_range(19);
      if (draw == 0) item_q.push_back(make_marker(tag));
      else if (draw < 8 && slot_n[tag] <= 4)
        item_q.push_back(make_permute(tag, $urandom_range(K_PERMUTE_KINDS - 1), apri_mode));
      else item_q.push_back(make_any(tag, apri_mode));
    end
  endtask

  // Every N and modulation, each with the vector kinds of a bit without a
  // counter-hypothesis, a full list and extreme scales, in both modes
  task automatic sweep(input int apri_mode);
    for (int n = 1; n <= MS_MAX_LAYERS; n++) begin
      wait_drained();
      for (int s = 0; s < SLOTS; s++) set_slot(s, n, s, random_clip());
      for (int rep = 0; rep < 3; rep++) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (n > 4) begin
            for (int kind = 0; kind < K_JOINED_KINDS; kind++) begin
              item_q.push_back(make_joined(s, kind, apri_mode));
            end
            item_q.push_back(make_marker(s));
          end else begin
            for (int kind = 0; kind < K_KINDS; kind++) begin
              item_q.push_back(make_vector(s, kind, apri_mode));
            end
            item_q.push_back(make_marker(s));
            for (int kind = 0; kind < K_PERMUTE_KINDS; kind++) begin
              item_q.push_back(make_permute(s, kind, apri_mode));
            end
          end
        end
      end
    end
    wait_drained();
  endtask

  // Joined and split vectors, PERMUTE vectors and markers back to back, so
  // that the mode changes in both directions at the closest spacing
  task automatic mode_mix(input int apri_mode);
    wait_drained();
    set_slot(0, $urandom_range(8, 5), $urandom_range(3), random_clip());
    set_slot(1, $urandom_range(4, 1), $urandom_range(3), random_clip());
    set_slot(2, $urandom_range(8, 5), $urandom_range(3), random_clip());
    set_slot(3, $urandom_range(4, 2), $urandom_range(3), random_clip());
    for (int i = 0; i < 60; i++) begin
      int tag = $urandom_range(SLOTS - 1);
      llr_item item;
      case ($urandom_range(
          5
      ))
        0: item = make_marker(tag);
        1:
        item = (tag == 3) ? make_permute(tag, $urandom_range(K_PERMUTE_KINDS - 1), apri_mode) :
            make_any(tag, apri_mode);
        default: item = make_any(tag, apri_mode);
      endcase
      item.gap = (item.marker && item.single_group) ? GROUPS - 1 : 0;
      item_q.push_back(item);
    end
    wait_drained();
  endtask

  // PERMUTE vectors back to back with normal vectors and markers of other
  // slots, at the clip levels 1 and 127
  task automatic permute_mix(input int apri_mode);
    wait_drained();
    for (int s = 0; s < SLOTS; s++) begin
      set_slot(s, $urandom_range(4, 2), $urandom_range(3), (s % 2 == 0) ? 1 : 127);
    end
    for (int i = 0; i < 120; i++) begin
      int tag = $urandom_range(SLOTS - 1);
      llr_item item;
      case ($urandom_range(
          4
      ))
        0: item = make_vector(tag, $urandom_range(K_KINDS - 1), apri_mode);
        1: item = make_marker(tag);
        default:
        item = make_permute(tag, (i % 3 == 0) ? K_SPLIT : $urandom_range(K_PERMUTE_KINDS - 1),
                            apri_mode);
      endcase
      item.gap = (item.marker && item.single_group) ? GROUPS - 1 : 0;
      item_q.push_back(item);
    end
    wait_drained();
  endtask

  // Large a-priori values against a small clip level, where clipping the
  // a-posteriori value first would give a different result
  task automatic large_apriori();
    wait_drained();
    for (int s = 0; s < SLOTS; s++) set_slot(s, $urandom_range(4, 1), s, 64);
    for (int i = 0; i < 64; i++) begin
      item_q.push_back(make_vector($urandom_range(SLOTS - 1), (i % 2 == 0) ? K_SINGLE : K_RANDOM, 1
                       ));
    end
    wait_drained();
    for (int s = 0; s < SLOTS; s++) set_slot(s, $urandom_range(8, 5), s, 64);
    for (int i = 0; i < 32; i++) begin
      item_q.push_back(make_joined(
                       $urandom_range(SLOTS - 1), (i % 2 == 0) ? K_SINGLE : K_RANDOM, 1 + i % 2));
    end
    wait_drained();
    for (int s = 0; s < SLOTS; s++) set_slot(s, $urandom_range(4, 1), s, 64);
    for (int i = 0; i < 32; i++) begin
      item_q.push_back(make_vector($urandom_range(SLOTS - 1), $urandom_range(K_KINDS - 1), 2));
      item_q.push_back(make_permute(
                       $urandom_range(SLOTS - 1), $urandom_range(K_PERMUTE_KINDS - 1), 1 + i % 2));
    end
    wait_drained();
  endtask

  int watchdog_limit;

  initial begin
    int batches;
    int per_batch;
    bit shapes_missed;

    if (!$value$plusargs("batches=%d", batches)) batches = 20;
    if (!$value$plusargs("items=%d", per_batch)) per_batch = 200;
    watchdog_limit = 80 * (batches + 40) * (per_batch + 100);
    foreach (permute_shapes[n, m]) permute_shapes[n][m] = 0;
    foreach (joined_shapes[n, m]) joined_shapes[n][m] = 0;

    // Reset from time zero, before the first clock edge
    rst_n = 1'b0;
    random_slots();
    apply_reset(4);
    traffic_on = 1'b1;

    // Directed sweep, with zero a-priori values in the iterative build too
    sweep(3);
    permute_mix(3);
    mode_mix(3);
    if (ITERATIVE != 0) begin
      sweep(0);
      permute_mix(0);
      mode_mix(0);
      large_apriori();
    end

    // Random batches, each with its own slot table
    for (int batch = 0; batch < batches; batch++) begin
      wait_drained();
      random_slots();
      queue_random(per_batch, (ITERATIVE != 0) ? $urandom_range(3) : 3);

      // Reset in mid-traffic, with a vector in the first cycle after it
      if (batch % 5 == 4) begin
        repeat ($urandom_range(4 * per_batch, 20)) @(negedge clk);
        drive_in_reset = 1'b1;
        apply_reset($urandom_range(5, 1));
        drive_in_reset = 1'b0;
      end
    end
    wait_drained();

    $display("tb_ms_llr: ITERATIVE %0d, %0d vectors, %0d markers, %0d checks, %0d errors",
             ITERATIVE, vectors_seen, markers_seen, checks, errors);
    $display(
        "tb_ms_llr: LLRs inside the clip level %0d, clipped %0d, without counter-hypothesis %0d, with a-priori value %0d",
        llr_inside, llr_clipped, llr_missing, llr_apri);
    $display(
        "tb_ms_llr: %0d PERMUTE vectors, LLRs inside %0d, clipped %0d, without counter-hypothesis %0d, with a-priori value %0d, %0d bits found only in another pass",
        permute_seen, permute_inside, permute_clipped, permute_missing, permute_apri,
        permute_rescued);

    $display(
        "tb_ms_llr: %0d joined vectors, %0d of 64 leaves, LLRs inside %0d, clipped %0d, without counter-hypothesis %0d (%0d in positions 4 to 7), %0d changes of mode back to back",
        joined_seen, joined_full, joined_inside, joined_clipped, joined_missing,
        joined_upper_missing, mode_changes);

    shapes_missed = 1'b0;
    foreach (permute_shapes[n, m]) if (permute_shapes[n][m] == 0) shapes_missed = 1'b1;
    foreach (joined_shapes[n, m]) begin
      if (joined_shapes[n][m] == 0) begin
        fail($sformatf("no joined vector of N %0d and modulation %0d", n + 5, m));
      end
    end
    if (joined_inside == 0 || joined_clipped == 0 || joined_missing == 0 ||
        joined_upper_missing == 0 || joined_full == 0 || mode_changes == 0) begin
      fail("the joined stimulus missed a class of LLR, a full list or a change of mode");
    end
    if (llr_inside == 0 || llr_clipped == 0 || llr_missing == 0 || markers_seen == 0) begin
      fail("the stimulus missed a class of LLR");
    end
    if (permute_inside == 0 || permute_clipped == 0 || permute_missing == 0 ||
        permute_rescued == 0 || shapes_missed) begin
      fail("the PERMUTE stimulus missed a class of LLR, an N or a modulation");
    end
    if (ITERATIVE != 0 && (llr_apri == 0 || permute_apri == 0)) begin
      fail("no LLR had an a-priori value");
    end

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    #1;
    repeat (watchdog_limit) @(posedge clk);
    $error("watchdog: no end after %0d cycles", watchdog_limit);
    $display("TEST FAILED");
    $finish;
  end

endmodule

module tb_ms_llr_iterative;

  tb_ms_llr #(.ITERATIVE(1)) u_tb ();

endmodule
