// ============================================================================
// tb_ms_span.sv : slicer, one level and ms_span against the model
// ============================================================================

module tb_ms_span;

  `include "ms_defs.vh"

  localparam int LANES = MS_LANES;
  localparam int LEVEL_CYCLES = 4000;
  localparam int ERROR_LIMIT = 20;
  localparam int WATCHDOG_CYCLES = 400000;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  import "DPI-C" function int ms_model_slice(
    input int pam,
    input int eps,
    input int rank
  );
  import "DPI-C" function void ms_model_level(
    input int pam,
    input int r,
    input int recip,
    input int lz,
    input int e,
    input int rank,
    input int unsigned dist_in,
    output int x,
    output int unsigned dist_out
  );
  import "DPI-C" function int ms_model_recip(
    input  int r,
    output int lz
  );
  import "DPI-C" function int ms_model_qr(
    input int n,
    input int m,
    input int mod,
    input int h[64],
    input int unsigned noise,
    output int unsigned rrec[16],
    output int qh[64]
  );
  import "DPI-C" function void ms_model_rot(
    input int n,
    input int m,
    input int unsigned rrec[16],
    input int qh[64],
    input int y[16],
    output int yp[8]
  );
  import "DPI-C" function int ms_model_search(
    input int n,
    input int mod,
    input int span[8],
    input int unsigned rrec[16],
    input int yp[8],
    output int x[512],
    output int unsigned distance[64],
    output int ok[64]
  );
  import "DPI-C" function int ms_model_leaves(
    input int n,
    input int mod,
    input int span[8]
  );
  import "DPI-C" function int ms_model_qr_root(
    input int n,
    input int m,
    input int mod,
    input int h[64],
    input int unsigned noise,
    input int root,
    output int unsigned rrec[16],
    output int qh[64]
  );
  import "DPI-C" function int ms_model_search_root(
    input int n,
    input int mod,
    input int span[8],
    input int unsigned rrec[16],
    input int yp[8],
    output int x[512],
    output int unsigned distance[64],
    output int ok[64]
  );
  import "DPI-C" function int ms_model_leaves_permute(
    input int n,
    input int mod,
    input int span[8]
  );
  import "DPI-C" function int ms_model_qr_record(
    input int n,
    input int m,
    input int mod,
    input int h[256],
    input int unsigned noise,
    input int root,
    output int unsigned rrec[64],
    output int qh[256],
    output int q2h[128]
  );
  import "DPI-C" function void ms_model_unpack_record(
    input int n,
    input int unsigned rrec[64],
    output int unsigned wrec[96]
  );
  import "DPI-C" function void ms_model_rot_wide(
    input int n,
    input int m,
    input int unsigned wrec[96],
    input int qh[256],
    input int y[32],
    output int yp[16]
  );
  import "DPI-C" function int ms_model_search_wide(
    input int n,
    input int mod,
    input int span[16],
    input int unsigned wrec[96],
    input int yp[16],
    output int x[1024],
    output int unsigned distance[64],
    output int ok[64]
  );
  import "DPI-C" function int ms_model_leaves_wide(
    input int n,
    input int mod,
    input int span[16]
  );
  import "DPI-C" function int ms_model_invariant_errors();

  // --------------------------------------------------------------------------
  // Clock, reset and bookkeeping
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endtask

  function automatic int pam_of(input int mod);
    return 2 << mod;
  endfunction

  function automatic int signed_field(input logic [31:0] value, input int width);
    logic [31:0] shifted;
    shifted = value << (32 - width);
    return $signed(shifted) >>> (32 - width);
  endfunction

  // ==========================================================================
  // Slicer
  // ==========================================================================
  logic [1:0] slicer_mod;
  logic [5:0] slicer_eps_int;
  logic [3:0] slicer_rank;
  wire  [4:0] slicer_x;

  ms_span_slicer u_slicer (
      .mod    (slicer_mod),
      .eps_int(slicer_eps_int),
      .rank   (slicer_rank),
      .x      (slicer_x)
  );

  // Every eps value of the 16-bit range, so every point, every midpoint and
  // every value beyond the edge is met with every rank of every PAM size.
  // The slicer only sees eps >> 10, so each of its 64 inputs is compared
  // with the model over the 1024 eps values that share it.
  task automatic test_slicer();
    for (int mod = 0; mod < 4; mod++) begin
      for (int rank = 0; rank < pam_of(mod); rank++) begin
        for (int high = 0; high < 64; high++) begin
          int got;
          slicer_mod     = 2'(mod);
          slicer_rank    = 4'(rank);
          slicer_eps_int = 6'(high);
          #1;
          got = signed_field(32'(slicer_x), 5);
          for (int low = 0; low < 1024; low++) begin
            int eps;
            int expect_x;
            eps      = signed_field(32'(high * 1024 + low), 16);
            expect_x = ms_model_slice(pam_of(mod), eps, rank);
            checks++;
            if (got != expect_x) begin
              fail($sformatf(
                   "slicer pam %0d eps %0d rank %0d: x %0d, model %0d",
                   pam_of(
                       mod
                   ),
                   eps,
                   rank,
                   got,
                   expect_x
                   ));
              break;
            end
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // One level
  // ==========================================================================
  typedef struct {
    bit          valid;
    int          mod;
    int          r;
    int          recip;
    int          lz;
    int          e[LANES];
    int          rank[LANES];
    int unsigned distance[LANES];
    int          expect_x[LANES];
    int unsigned expect_d[LANES];
  } level_case_t;

  level_case_t                level_case             [LEVEL_CYCLES];

  logic                       level_valid = 1'b0;
  logic                       level_active = 1'b1;
  logic        [         1:0] level_mod = '0;
  logic        [        15:0] level_diag = '0;
  logic        [        15:0] level_recip = '0;
  logic        [         3:0] level_lz = '0;
  logic        [LANES*24-1:0] level_e = '0;
  logic        [ LANES*4-1:0] level_rank = '0;
  logic        [LANES*20-1:0] level_dist_first = '0;
  logic        [LANES*20-1:0] level_dist_second = '0;
  wire         [ LANES*5-1:0] level_x_first;
  wire         [ LANES*5-1:0] level_x_second;
  wire         [LANES*20-1:0] level_out_first;
  wire         [LANES*20-1:0] level_out_second;

  ms_span_level #(
      .ACC_DELAY(0),
      .LANES    (LANES)
  ) u_level_first (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (level_valid),
      .in_active(level_active),
      .in_mod   (level_mod),
      .in_diag  (level_diag),
      .in_recip (level_recip),
      .in_lz    (level_lz),
      .in_e     (level_e),
      .in_rank  (level_rank),
      .in_dist  (level_dist_first),
      .out_x    (level_x_first),
      .out_dist (level_out_first)
  );

  ms_span_level #(
      .ACC_DELAY(1),
      .LANES    (LANES)
  ) u_level_second (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (level_valid),
      .in_active(level_active),
      .in_mod   (level_mod),
      .in_diag  (level_diag),
      .in_recip (level_recip),
      .in_lz    (level_lz),
      .in_e     (level_e),
      .in_rank  (level_rank),
      .in_dist  (level_dist_second),
      .out_x    (level_x_second),
      .out_dist (level_out_second)
  );

  function automatic int random_e(input int r, input int pam);
    int pick;
    int target;
    pick = $urandom_range(99);
    if (pick < 20) begin
      return signed_field($urandom, 24);
    end else if (pick < 55) begin
      return signed_field($urandom, 20);
    end
    target = 2 * $signed($urandom_range(pam + 2)) - pam - 1;
    return r * target + $signed($urandom_range(2 * r + 2)) - r - 1;
  endfunction

  function automatic int unsigned random_dist();
    int pick;
    pick = $urandom_range(99);
    if (pick < 50) begin
      return $urandom_range(65535);
    end else if (pick < 80) begin
      return $urandom & 32'hFFFFF;
    end
    return 32'hFFFFF - $urandom_range(4095);
  endfunction

  task automatic make_level_case(input int index);
    level_case_t c;
    int pick;
    c.valid = ($urandom_range(99) < 85);
    c.mod   = $urandom_range(3);
    pick    = $urandom_range(99);
    if (pick < 10) begin
      c.r = $urandom_range(15);
    end else if (pick < 20) begin
      c.r = $urandom_range(65535, 32768);
    end else begin
      c.r = $urandom_range(32767, 16);
    end
    if ($urandom_range(99) < 70) begin
      c.recip = ms_model_recip(c.r, c.lz);
    end else begin
      c.recip = $urandom_range(65535);
      c.lz    = $urandom_range(11);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      c.e[lane]    = random_e(c.r, pam_of(c.mod));
      c.rank[lane] = $urandom_range(pam_of(c.mod) - 1);
      c.distance[lane] = random_dist();
      ms_model_level(pam_of(c.mod), c.r, c.recip, c.lz, c.e[lane], c.rank[lane], c.distance[lane],
                     c.expect_x[lane], c.expect_d[lane]);
    end
    level_case[index] = c;
  endtask

  // Stimulus of case c is presented in cycle c, its ranks in cycle c + 4
  // and its distances in cycle c + 8 (c + 9 for the second level).
  // Symbols come out in cycle c + 5 and distances in c + 9 and c + 10.
  task automatic check_level_outputs(input int now);
    int source;

    source = now - MS_LEVEL_X_LAT;
    if (source >= 0 && source < LEVEL_CYCLES && level_case[source].valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        checks += 2;
        if (signed_field(
                32'(level_x_first[lane*5+:5]), 5
            ) != level_case[source].expect_x[lane] || signed_field(
                32'(level_x_second[lane*5+:5]), 5
            ) != level_case[source].expect_x[lane]) begin
          fail($sformatf(
               "level case %0d lane %0d: x %0d/%0d, model %0d (pam %0d e %0d rank %0d)",
               source,
               lane,
               signed_field(
                   32'(level_x_first[lane*5+:5]), 5
               ),
               signed_field(
                   32'(level_x_second[lane*5+:5]), 5
               ),
               level_case[source].expect_x[lane],
               pam_of(
                   level_case[source].mod
               ),
               level_case[source].e[lane],
               level_case[source].rank[lane]
               ));
        end
      end
    end

    for (int second = 0; second < 2; second++) begin
      source = now - MS_LEVEL_DIST_LAT - 1 - second;
      if (source >= 0 && source < LEVEL_CYCLES && level_case[source].valid) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int unsigned got;
          got = second ? level_out_second[lane*20+:20] : level_out_first[lane*20+:20];
          checks++;
          if (got != level_case[source].expect_d[lane]) begin
            fail($sformatf(
                 "level %0d case %0d lane %0d: distance %0d, model %0d",
                 second,
                 source,
                 lane,
                 got,
                 level_case[source].expect_d[lane]
                 ));
          end
        end
      end
    end
  endtask

  task automatic drive_level_inputs(input int now);
    int rank_source;
    int dist_source;

    if (now < LEVEL_CYCLES) begin
      level_valid <= level_case[now].valid;
      level_mod   <= 2'(level_case[now].mod);
      level_diag  <= 16'(level_case[now].r);
      level_recip <= 16'(level_case[now].recip);
      level_lz    <= 4'(level_case[now].lz);
      for (int lane = 0; lane < LANES; lane++) begin
        level_e[lane*24+:24] <= 24'(level_case[now].e[lane]);
      end
    end else begin
      level_valid <= 1'b0;
    end

    rank_source = now - MS_LEVEL_RANK_LAT;
    if (rank_source >= 0 && rank_source < LEVEL_CYCLES) begin
      for (int lane = 0; lane < LANES; lane++) begin
        level_rank[lane*4+:4] <= 4'(level_case[rank_source].rank[lane]);
      end
    end

    dist_source = now - MS_LEVEL_DIST_LAT;
    if (dist_source >= 0 && dist_source < LEVEL_CYCLES) begin
      for (int lane = 0; lane < LANES; lane++) begin
        level_dist_first[lane*20+:20] <= 20'(level_case[dist_source].distance[lane]);
      end
    end
    if (dist_source - 1 >= 0 && dist_source - 1 < LEVEL_CYCLES) begin
      for (int lane = 0; lane < LANES; lane++) begin
        level_dist_second[lane*20+:20] <= 20'(level_case[dist_source-1].distance[lane]);
      end
    end
  endtask

  task automatic test_level();
    for (int index = 0; index < LEVEL_CYCLES; index++) begin
      make_level_case(index);
    end
    for (int now = 0; now < LEVEL_CYCLES + 16; now++) begin
      @(negedge clk);
      check_level_outputs(now);
      drive_level_inputs(now);
    end
  endtask

  // ==========================================================================
  // Whole search
  // ==========================================================================
  typedef struct {
    int                    launch_cycle;
    bit                    marker;
    bit                    permute;
    int                    layers;
    int                    mod;
    logic [MS_TINFO_W-1:0] info;
    logic [7:0]            index;
    logic [MS_PASS_W-1:0]  pass;
    bit                    pass_last;
    bit                    joined;
    logic [2047:0]         r;
    int                    x[1024];
    int unsigned           distance[64];
    int                    ok[64];
  } search_case_t;

  logic [        2047:0] slot_desc = '0;
  logic                  vec_valid = 1'b0;
  logic                  vec_marker = 1'b0;
  logic [MS_TINFO_W-1:0] vec_info = '0;
  logic [           7:0] vec_index = '0;
  logic [ MS_PASS_W-1:0] vec_pass = '0;
  logic                  vec_pass_last = 1'b1;
  logic [         319:0] vec_y = '0;
  logic [        2047:0] vec_r = '0;
  wire                   leaf_valid;
  wire  [           2:0] leaf_group;
  wire  [         639:0] leaf_x;
  wire  [         319:0] leaf_dist;
  wire  [          15:0] leaf_ok;
  wire                   side_marker;
  wire  [MS_TINFO_W-1:0] side_info;
  wire  [           7:0] side_index;
  wire  [ MS_PASS_W-1:0] side_pass;
  wire                   side_pass_last;
  wire  [MS_VSIDE_W-1:0] side_fields;
  wire                   side_joined;

  ms_span u_span (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_slot_desc    (slot_desc),
      .rot_vec_valid     (vec_valid),
      .rot_vec_marker    (vec_marker),
      .rot_vec_info      (vec_info),
      .rot_vec_index     (vec_index),
      .rot_vec_pass      (vec_pass),
      .rot_vec_pass_last (vec_pass_last),
      .rot_vec_y         (vec_y),
      .rot_vec_r         (vec_r),
      .span_leaf_valid   (leaf_valid),
      .span_leaf_group   (leaf_group),
      .span_leaf_x       (leaf_x),
      .span_leaf_dist    (leaf_dist),
      .span_leaf_ok      (leaf_ok),
      .span_vec_marker   (side_marker),
      .span_vec_joined   (side_joined),
      .span_vec_info     (side_info),
      .span_vec_index    (side_index),
      .span_vec_pass     (side_pass),
      .span_vec_pass_last(side_pass_last),
      .span_vec_side     (side_fields)
  );

  search_case_t search_queue        [ $];
  search_case_t search_current;
  int           slot_layers         [ 4];
  int           slot_mod            [ 4];
  bit           slot_permute        [ 4];
  int           slot_span           [ 4] [16];
  int           expect_group = 0;
  int           vectors_checked = 0;
  int           passes_checked = 0;
  int           markers_checked = 0;
  int           leaf_hist           [65];
  int           root_leaf_hist      [65];
  int           root_checked        [ 5] [ 4];
  int           mode_checked        [ 9] [ 4];
  int           last_launch = -1000;
  int           last_joined = -1000;
  int           gap_switches = 0;
  int           fast_switches = 0;

  // Random valid spanning vector: levels in random order, each radix drawn
  // from what the 64-leaf budget leaves. A PERMUTE job spans the levels
  // below its root layer within 64 / (P + 1) and keeps SPAN 1 at the root.
  task automatic make_slot(input int slot, input int layers, input int mod, input bit permute);
    int budget;
    int limit;
    bit greedy;
    int order[16];
    int levels;
    logic [511:0] desc;

    slot_layers[slot]  = layers;
    slot_mod[slot]     = mod;
    slot_permute[slot] = permute;
    levels             = permute ? 2 * slot_layers[slot] - 2 : 2 * slot_layers[slot];
    limit              = permute ? 64 / (pam_of(mod) + 1) : 64;
    for (int l = 0; l < 16; l++) begin
      order[l]           = l;
      slot_span[slot][l] = $urandom_range(255);
    end
    for (int l = levels - 1; l > 0; l--) begin
      int other;
      int keep;
      other        = $urandom_range(l);
      keep         = order[l];
      order[l]     = order[other];
      order[other] = keep;
    end
    if (permute) begin
      slot_span[slot][2*layers-1] = 1;
      slot_span[slot][2*layers-2] = 1;
    end
    // Half of the PERMUTE jobs take the largest span on every level, which
    // brings the lower product close to the limit
    greedy = permute && ($urandom_range(1) == 1);
    budget = ($urandom_range(3) == 0 && !greedy) ? $urandom_range(limit, 1) : limit;
    for (int i = 0; i < levels; i++) begin
      int level;
      int most;
      level = order[i];
      most = (budget < pam_of(slot_mod[slot])) ? budget : pam_of(slot_mod[slot]);
      slot_span[slot][level] = (greedy || $urandom_range(2) == 0) ? most : $urandom_range(most, 1);
      budget = budget / slot_span[slot][level];
    end

    desc                           = {16{$urandom}};
    desc[MS_D_N_LSB+:MS_D_N_W]     = MS_D_N_W'(slot_layers[slot]);
    desc[MS_D_MOD_LSB+:MS_D_MOD_W] = 2'(slot_mod[slot]);
    desc[MS_D_FLAG_PERMUTE]        = permute;
    for (int l = 0; l < 8; l++) begin
      desc[MS_D_SPAN_LSB+8*l+:8]    = 8'(slot_span[slot][l]);
      desc[MS_D_SPAN_HI_LSB+8*l+:8] = 8'(slot_span[slot][8+l]);
    end
    slot_desc[512*slot+:512] = desc;
  endtask

  // R record and y' from a channel through the model's own decomposition
  // and rotation, with y = H x + noise so that the transmitted leaf is near.
  // A PERMUTE vector takes one decomposition per root layer of the same H
  // and y, pass p at index p.
  function automatic void channel_vector(input int n, input int mod, input bit permute,
                                         output int unsigned rrec[4][16], output int yp[4][8]);
    int h[64];
    int qh[64];
    int y[16];
    int unsigned pass_rrec[16];
    int pass_yp[8];
    int m;
    int amplitude;
    int unsigned noise;
    int scale[4];

    scale     = '{46341, 20724, 10112, 5026};
    m         = $urandom_range(8, n);
    amplitude = 1 << $urandom_range(15, 6);
    for (int i = 0; i < 64; i++) begin
      h[i] = $signed($urandom_range(2 * amplitude)) - amplitude;
      if (h[i] > 32767) h[i] = 32767;
    end
    if ($urandom_range(9) == 0) begin
      int column;
      column = $urandom_range(n - 1);
      for (int row = 0; row < m; row++) begin
        h[2*(row*n+column)]   = 0;
        h[2*(row*n+column)+1] = 0;
      end
    end
    noise = ($urandom & 32'hFFFF0000) |
        $urandom_range((amplitude > 32767) ? 65535 : 2 * amplitude, 1);
    for (int port = 0; port < m; port++) begin
      longint acc_re;
      longint acc_im;
      acc_re = $signed($urandom_range(2 * amplitude / 8 + 2)) - amplitude / 8 - 1;
      acc_im = $signed($urandom_range(2 * amplitude / 8 + 2)) - amplitude / 8 - 1;
      for (int layer = 0; layer < n; layer++) begin
        int xr;
        int xi;
        longint hr;
        longint hi;
        xr = 2 * $signed($urandom_range(pam_of(mod) - 1)) - pam_of(mod) + 1;
        xi = 2 * $signed($urandom_range(pam_of(mod) - 1)) - pam_of(mod) + 1;
        hr = h[2*(port*n+layer)];
        hi = h[2*(port*n+layer)+1];
        acc_re += ((hr * xr - hi * xi) * scale[mod]) >>> 16;
        acc_im += ((hr * xi + hi * xr) * scale[mod]) >>> 16;
      end
      if (acc_re > 32767) acc_re = 32767;
      if (acc_re < -32768) acc_re = -32768;
      if (acc_im > 32767) acc_im = 32767;
      if (acc_im < -32768) acc_im = -32768;
      y[2*port]   = int'(acc_re);
      y[2*port+1] = int'(acc_im);
    end
    for (int port = m; port < 8; port++) begin
      y[2*port]   = 0;
      y[2*port+1] = 0;
    end
    for (int pass = 0; pass < (permute ? n : 1); pass++) begin
      if (permute) begin
        void'(ms_model_qr_root(n, m, mod, h, noise, pass, pass_rrec, qh));
      end else begin
        void'(ms_model_qr(n, m, mod, h, noise, pass_rrec, qh));
      end
      ms_model_rot(n, m, pass_rrec, qh, y, pass_yp);
      rrec[pass] = pass_rrec;
      yp[pass]   = pass_yp;
    end
  endfunction

  // R record and y' with every field drawn at random, layers at or above N
  // left as garbage to show they are ignored
  function automatic void random_vector(input int n, output int unsigned rrec[16],
                                        output int yp[8]);
    logic [511:0] record;
    record = {16{$urandom}};
    for (int k = 0; k < 4; k++) begin
      int r;
      int recip;
      int lz;
      r = ($urandom_range(9) == 0) ? $urandom_range(15) : $urandom_range(32767);
      recip = ms_model_recip(r, lz);
      record[MS_RR_DIAG_LSB+16*k+:16] = 16'(r);
      record[MS_RR_RECIP_LSB+16*k+:16] = 16'(recip);
      record[MS_RR_LZ_LSB+4*k+:4] = 4'(lz);
    end
    for (int w = 0; w < 16; w++) begin
      rrec[w] = record[32*w+:32];
    end
    for (int l = 0; l < 8; l++) begin
      yp[l] = signed_field($urandom, 20);
    end
  endfunction

  // 8-layer record and 16 levels of y' through the model's decomposition
  // and rotation, M up to 16
  function automatic void channel_vector_wide(input int n, input int mod,
                                              output logic [2047:0] record, output int yp[16]);
    int h[256];
    int qh[256];
    int q2h[128];
    int y[32];
    int unsigned rrec[64];
    int unsigned wrec[96];
    int m;
    int amplitude;
    int unsigned noise;
    int scale[4];

    scale     = '{46341, 20724, 10112, 5026};
    m         = $urandom_range(16, n);
    amplitude = 1 << $urandom_range(15, 6);
    for (int i = 0; i < 256; i++) begin
      h[i] = $signed($urandom_range(2 * amplitude)) - amplitude;
      if (h[i] > 32767) h[i] = 32767;
    end
    if ($urandom_range(9) == 0) begin
      int column;
      column = $urandom_range(n - 1);
      for (int row = 0; row < m; row++) begin
        h[2*(row*n+column)]   = 0;
        h[2*(row*n+column)+1] = 0;
      end
    end
    noise = ($urandom & 32'hFFFF0000) |
        $urandom_range((amplitude > 32767) ? 65535 : 2 * amplitude, 1);
    for (int port = 0; port < 16; port++) begin
      longint acc_re;
      longint acc_im;
      acc_re = $signed($urandom_range(2 * amplitude / 8 + 2)) - amplitude / 8 - 1;
      acc_im = $signed($urandom_range(2 * amplitude / 8 + 2)) - amplitude / 8 - 1;
      for (int layer = 0; layer < n; layer++) begin
        int xr;
        int xi;
        longint hr;
        longint hi;
        xr = 2 * $signed($urandom_range(pam_of(mod) - 1)) - pam_of(mod) + 1;
        xi = 2 * $signed($urandom_range(pam_of(mod) - 1)) - pam_of(mod) + 1;
        hr = h[2*(port*n+layer)];
        hi = h[2*(port*n+layer)+1];
        acc_re += ((hr * xr - hi * xi) * scale[mod]) >>> 16;
        acc_im += ((hr * xi + hi * xr) * scale[mod]) >>> 16;
      end
      if (acc_re > 32767) acc_re = 32767;
      if (acc_re < -32768) acc_re = -32768;
      if (acc_im > 32767) acc_im = 32767;
      if (acc_im < -32768) acc_im = -32768;
      y[2*port]   = (port < m) ? int'(acc_re) : 0;
      y[2*port+1] = (port < m) ? int'(acc_im) : 0;
    end
    void'(ms_model_qr_record(n, m, mod, h, noise, -1, rrec, qh, q2h));
    ms_model_unpack_record(n, rrec, wrec);
    ms_model_rot_wide(n, m, wrec, qh, y, yp);
    for (int w = 0; w < 64; w++) begin
      record[32*w+:32] = rrec[w];
    end
  endfunction

  // 8-layer record with every field drawn at random, including the layers
  // at or above N and the bits beyond the record, which must be ignored
  function automatic void random_vector_wide(output logic [2047:0] record, output int yp[16]);
    record = {64{$urandom}};
    for (int k = 0; k < 8; k++) begin
      int r;
      int recip;
      int lz;
      r = ($urandom_range(9) == 0) ? $urandom_range(15) : $urandom_range(32767);
      recip = ms_model_recip(r, lz);
      record[MS_RR8_DIAG_LSB+16*k+:16] = 16'(r);
      record[MS_RR8_RECIP_LSB+16*k+:16] = 16'(recip);
      record[MS_RR8_LZ_LSB+4*k+:4] = 4'(lz);
    end
    for (int l = 0; l < 16; l++) begin
      yp[l] = signed_field($urandom, 20);
    end
  endfunction

  // Waits for the least legal distance from the launches before: 4 cycles
  // after any launch, 8 after a joined one for another joined one, and
  // MS_SPAN_SPLIT_GAP after a joined one for a split one
  task automatic wait_launch_slot(input bit joined);
    int earliest;
    earliest = last_launch + 4;
    if (joined && last_joined + 8 > earliest) earliest = last_joined + 8;
    if (!joined && last_joined + MS_SPAN_SPLIT_GAP > earliest) begin
      earliest = last_joined + MS_SPAN_SPLIT_GAP;
    end
    while (cycle < earliest) @(negedge clk);
    if (!joined && cycle == last_joined + MS_SPAN_SPLIT_GAP) gap_switches++;
    if (joined && cycle == last_launch + 4 && last_launch != last_joined) fast_switches++;
    last_launch = cycle;
    if (joined) last_joined = cycle;
  endtask

  // Drives one launch in the next cycle and queues its expected leaves
  task automatic launch_pass(input search_case_t c, input int yp[16]);
    search_case_t queued;
    queued              = c;
    queued.launch_cycle = cycle;
    search_queue.push_back(queued);

    vec_valid     <= 1'b1;
    vec_marker    <= c.marker;
    vec_info      <= c.info;
    vec_index     <= c.index;
    vec_pass      <= c.pass;
    vec_pass_last <= c.pass_last;
    vec_r         <= c.r;
    for (int l = 0; l < 16; l++) begin
      vec_y[20*l+:20] <= 20'(yp[l]);
    end
  endtask

  // One vector of the job in a slot, from the current negative edge. A
  // PERMUTE vector is N launches 4 cycles apart, as ms_rot sends them, each
  // with its own R record and y'. The task returns at the negative edge
  // after the last launch, with rot_vec_valid low. A split vector carries
  // garbage in the levels and record bits that it must ignore.
  task automatic send_vector(input bit marker, input int slot);
    search_case_t c;
    int unsigned rrec[4][16];
    int yp[4][8];
    int yp_wide[16];
    logic [2047:0] record;
    int span[8];
    int span_wide[16];
    int x_split[512];
    int passes;
    int n;
    int mod;

    n      = slot_layers[slot];
    mod    = slot_mod[slot];
    passes = (slot_permute[slot] && !marker) ? n : 1;
    for (int l = 0; l < 8; l++) span[l] = slot_span[slot][l];
    for (int l = 0; l < 16; l++) span_wide[l] = slot_span[slot][l];

    c.marker = marker;
    c.permute = slot_permute[slot];
    c.joined = !marker && n > 4;
    c.layers = n;
    c.mod = mod;
    c.info = MS_TINFO_W'({$urandom, $urandom});
    c.info[MS_TINFO_TAG_LSB+:MS_TAG_W] = 2'(slot);
    c.info[MS_TINFO_PERMUTE] = slot_permute[slot];
    c.index = 8'($urandom_range(167));

    if (c.joined) begin
      c.pass      = '0;
      c.pass_last = 1'b1;
      if ($urandom_range(1)) begin
        channel_vector_wide(n, mod, record, yp_wide);
      end else begin
        random_vector_wide(record, yp_wide);
      end
      c.r = record;
      begin
        int unsigned rrec_wide[64];
        int unsigned wrec[96];
        for (int w = 0; w < 64; w++) rrec_wide[w] = record[32*w+:32];
        ms_model_unpack_record(n, rrec_wide, wrec);
        leaf_hist[ms_model_leaves_wide(n, mod, span_wide)]++;
        void'(ms_model_search_wide(n, mod, span_wide, wrec, yp_wide, c.x, c.distance, c.ok));
      end
      wait_launch_slot(1'b1);
      launch_pass(c, yp_wide);
      @(negedge clk);
      vec_valid <= 1'b0;
      return;
    end

    if (marker) begin
      c.info[MS_TINFO_KILL] = 1'b1;
      for (int w = 0; w < 16; w++) rrec[0][w] = $urandom;
      for (int l = 0; l < 8; l++) yp[0][l] = signed_field($urandom, 20);
    end else if ($urandom_range(1)) begin
      channel_vector(n, mod, slot_permute[slot], rrec, yp);
    end else begin
      for (int pass = 0; pass < passes; pass++) begin
        random_vector(n, rrec[pass], yp[pass]);
      end
    end

    wait_launch_slot(1'b0);
    for (int pass = 0; pass < passes; pass++) begin
      c.pass      = MS_PASS_W'(pass);
      c.pass_last = (pass == passes - 1);
      c.r         = {64{$urandom}};
      for (int w = 0; w < 16; w++) begin
        c.r[32*w+:32] = rrec[pass][w];
      end
      if (!marker && slot_permute[slot]) begin
        root_leaf_hist[ms_model_leaves_permute(n, mod, span)]++;
        void'(ms_model_search_root(n, mod, span, rrec[pass], yp[pass], x_split, c.distance, c.ok));
      end else if (!marker) begin
        leaf_hist[ms_model_leaves(n, mod, span)]++;
        void'(ms_model_search(n, mod, span, rrec[pass], yp[pass], x_split, c.distance, c.ok));
      end
      for (int slot_index = 0; slot_index < 64; slot_index++) begin
        for (int l = 0; l < 16; l++) begin
          c.x[16*slot_index+l] = (l < 8) ? x_split[8*slot_index+l] : 0;
        end
      end
      for (int l = 0; l < 16; l++) begin
        yp_wide[l] = (l < 8) ? yp[pass][l] : signed_field($urandom, 20);
      end
      if (pass > 0) begin
        repeat (3) @(negedge clk);
        last_launch = cycle;
      end
      launch_pass(c, yp_wide);
      @(negedge clk);
      vec_valid <= 1'b0;
    end
  endtask

  // Leaf groups are compared at every negative edge
  always @(negedge clk) begin
    if (rst_n && leaf_valid) begin
      if (int'(leaf_group) != expect_group) begin
        fail($sformatf("leaf group %0d, expected %0d", leaf_group, expect_group));
      end
      if (leaf_group == 3'd0) begin
        if (search_queue.size() == 0) begin
          fail("leaf group without a launch");
        end else begin
          search_current = search_queue.pop_front();
          checks++;
          if (cycle - search_current.launch_cycle !=
              (search_current.joined ? MS_SPAN_LATENCY8 : MS_SPAN_LATENCY)) begin
            fail($sformatf("latency %0d cycles", cycle - search_current.launch_cycle));
          end
        end
      end
      expect_group = (int'(leaf_group) + 1) % (search_current.joined ? 8 : 4);
      check_group();
    end
  end

  // Fields of the R record that the side band carries to ms_llr, from the
  // 8-layer record of a joined vector, and PERM zero at and above N
  function automatic logic [MS_VSIDE_W-1:0] side_record(input logic [2047:0] r, input bit joined,
                                                        input int n);
    logic [MS_VSIDE_W-1:0] side;
    if (joined) begin
      side[MS_VSIDE_SIG2_LSB+:MS_SIG2_W]      = r[MS_RR8_SIG2_LSB+:MS_SIG2_W];
      side[MS_VSIDE_IMANT_LSB+:MS_NW_IMANT_W] = r[MS_RR8_NOISE_LSB+MS_NW_IMANT_LSB+:MS_NW_IMANT_W];
      side[MS_VSIDE_IEXP_LSB+:MS_NW_IEXP_W]   = r[MS_RR8_NOISE_LSB+MS_NW_IEXP_LSB+:MS_NW_IEXP_W];
      side[MS_VSIDE_EXP_LSB+:MS_EXP_W]        = r[MS_RR8_EXP_LSB+:MS_EXP_W];
    end else begin
      side[MS_VSIDE_SIG2_LSB+:MS_SIG2_W]      = r[MS_RR_SIG2_LSB+:MS_SIG2_W];
      side[MS_VSIDE_IMANT_LSB+:MS_NW_IMANT_W] = r[MS_RR_NOISE_LSB+MS_NW_IMANT_LSB+:MS_NW_IMANT_W];
      side[MS_VSIDE_IEXP_LSB+:MS_NW_IEXP_W]   = r[MS_RR_NOISE_LSB+MS_NW_IEXP_LSB+:MS_NW_IEXP_W];
      side[MS_VSIDE_EXP_LSB+:MS_EXP_W]        = r[MS_RR_EXP_LSB+:MS_EXP_W];
    end
    side[MS_VSIDE_PERM_LSB+:MS_VSIDE_PERM_W] = '0;
    for (int k = 0; k < n && k < (joined ? 8 : 4); k++) begin
      side[MS_VSIDE_PERM_LSB+3*k+:3] = joined ? r[MS_RR8_PERM_LSB+3*k+:3]
          : {1'b0, r[MS_RR_PERM_LSB+2*k+:2]};
    end
    return side;
  endfunction

  task automatic check_group();
    int g;
    logic [MS_VSIDE_W-1:0] expect_side;
    g = int'(leaf_group);
    expect_side = side_record(search_current.r, search_current.joined, search_current.layers);
    checks++;
    if (side_marker !== search_current.marker || side_info !== search_current.info ||
        side_index !== search_current.index || side_pass !== search_current.pass ||
        side_pass_last !== search_current.pass_last || side_fields !== expect_side ||
        side_joined !== search_current.joined) begin
      fail($sformatf("side-band of group %0d differs from its launch", g));
    end
    if (search_current.marker) begin
      checks++;
      if (leaf_ok !== 16'h0) begin
        fail("a marker has ok leaves");
      end
      if (g == 3) markers_checked++;
      return;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int slot;
      int first;
      slot  = search_current.joined ? 8 * g + lane % 8 : 16 * g + lane;
      first = (search_current.joined && lane >= 8) ? 8 : 0;
      checks++;
      if (leaf_ok[lane] !== search_current.ok[slot][0]) begin
        fail(
            $sformatf(
            "lane %0d slot %0d ok %b, model %0d", lane, slot, leaf_ok[lane], search_current.ok[slot]
            ));
      end
      checks++;
      if (leaf_dist[20*lane+:20] !== 20'(search_current.distance[slot])) begin
        fail($sformatf(
             "lane %0d slot %0d distance %0d, model %0d",
             lane,
             slot,
             leaf_dist[20*lane+:20],
             search_current.distance[slot]
             ));
      end
      for (int l = 0; l < 8; l++) begin
        checks++;
        if (signed_field(32'(leaf_x[40*lane+5*l+:5]), 5) != search_current.x[16*slot+first+l]) begin
          fail($sformatf(
               "lane %0d slot %0d level %0d x %0d, model %0d",
               lane,
               slot,
               first + l,
               signed_field(
                   32'(leaf_x[40*lane+5*l+:5]), 5
               ),
               search_current.x[16*slot+first+l]
               ));
        end
      end
    end
    if (g == 3 && search_current.permute) begin
      passes_checked++;
      root_checked[search_current.layers][search_current.mod]++;
      if (search_current.pass_last) vectors_checked++;
    end else if (g == (search_current.joined ? 7 : 3)) begin
      vectors_checked++;
      mode_checked[search_current.layers][search_current.mod]++;
    end
  endtask

  // Slot s runs N = s + 1 and N = s + 5 in turn, so that every phase
  // mixes split and joined vectors. The modulation turns every second
  // phase, and phases 8 to 15 run the split slots in the PERMUTE mode, so
  // that the sixteen phases give every N every modulation, and N up to 4
  // in both modes.
  task automatic new_jobs(input int phase);
    for (int slot = 0; slot < 4; slot++) begin
      bit joined;
      joined = ((slot + phase) % 2) == 1;
      make_slot(slot, joined ? slot + 5 : slot + 1, (slot + phase / 2) % 4, !joined && phase >= 8);
    end
  endtask

  task automatic run_full_rate(input int vectors);
    for (int v = 0; v < vectors; v++) begin
      @(negedge clk);
      send_vector($urandom_range(99) < 3, $urandom_range(3));
      repeat (2) @(negedge clk);
    end
  endtask

  task automatic run_search(input int vectors, input int marker_percent);
    for (int v = 0; v < vectors; v++) begin
      int gap;
      @(negedge clk);
      send_vector($urandom_range(99) < marker_percent, $urandom_range(3));
      gap = ($urandom_range(99) < 60) ? 2 : $urandom_range(10, 2);
      repeat (gap) @(negedge clk);
    end
  endtask

  task automatic drain_search();
    int waited;
    waited = 0;
    while (search_queue.size() != 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    repeat (8) @(negedge clk);
    if (search_queue.size() != 0) begin
      fail($sformatf("%0d launches never left ms_span", search_queue.size()));
    end
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    vec_valid <= 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (leaf_valid !== 1'b0) begin
        fail("span_leaf_valid high during reset");
      end
    end
    search_queue.delete();
    expect_group = 0;
    last_launch = -1000;
    last_joined = -1000;
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int vectors;

    if (!$value$plusargs("vectors=%d", vectors)) begin
      vectors = 400;
    end

    test_slicer();
    $display("tb_ms_span: slicer done, %0d checks, %0d errors", checks, errors);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    test_level();
    $display("tb_ms_span: level done, %0d checks, %0d errors", checks, errors);

    // Four jobs of different N inside the search at once, two of them in
    // the PERMUTE mode
    for (int round = 0; round < 4; round++) begin
      new_jobs(4 * round);
      run_search(vectors, 5);
      drain_search();

      // Reset in mid-traffic, then a launch in the first cycle after it
      new_jobs(4 * round + 1);
      run_search(20, 5);
      @(negedge clk);
      apply_reset(3);
      send_vector(1'b0, round % 4);
      repeat (2) @(negedge clk);
      run_search(vectors / 2, 10);
      drain_search();

      // Back-to-back launches at the full rate
      new_jobs(4 * round + 2);
      run_full_rate(vectors / 2);
      drain_search();

      new_jobs(4 * round + 3);
      run_search(vectors / 2, 5);
      run_full_rate(vectors / 2);
      drain_search();
    end

    // Every N and modulation searched, and every mode change at the least
    // legal distance
    for (int n = 1; n <= 8; n++) begin
      for (int mod = 0; mod < 4; mod++) begin
        checks++;
        if (mode_checked[n][mod] == 0) begin
          fail($sformatf("no vector compared at N %0d, modulation %0d", n, mod));
        end
      end
    end
    checks++;
    if (gap_switches == 0 || fast_switches == 0) begin
      fail($sformatf(
           "mode changes at the least distance: %0d joined to split, %0d split to joined",
           gap_switches,
           fast_switches
           ));
    end

    // Every N and modulation searched in the PERMUTE mode
    for (int n = 1; n <= 4; n++) begin
      for (int mod = 0; mod < 4; mod++) begin
        checks++;
        if (root_checked[n][mod] == 0) begin
          fail($sformatf("no PERMUTE pass compared at N %0d, modulation %0d", n, mod));
        end
      end
    end

    checks++;
    if (ms_model_invariant_errors() != 0) begin
      fail($sformatf("the model reports %0d invariant errors", ms_model_invariant_errors()));
    end

    $display(
        "tb_ms_span: %0d vectors, %0d PERMUTE passes and %0d markers compared, %0d checks, %0d errors",
        vectors_checked, passes_checked, markers_checked, checks, errors);
    for (int count = 1; count <= 64; count++) begin
      if (leaf_hist[count] != 0)
        $display("tb_ms_span: %0d leaves: %0d vectors", count, leaf_hist[count]);
    end
    for (int count = 1; count <= 64; count++) begin
      if (root_leaf_hist[count] != 0)
        $display("tb_ms_span: %0d leaves: %0d PERMUTE passes", count, root_leaf_hist[count]);
    end
    for (int n = 1; n <= 4; n++) begin
      $display("tb_ms_span: PERMUTE passes at N %0d by modulation: %0d %0d %0d %0d", n,
               root_checked[n][0], root_checked[n][1], root_checked[n][2], root_checked[n][3]);
    end
    for (int n = 1; n <= 8; n++) begin
      $display("tb_ms_span: vectors at N %0d by modulation: %0d %0d %0d %0d", n,
               mode_checked[n][0], mode_checked[n][1], mode_checked[n][2], mode_checked[n][3]);
    end
    $display("tb_ms_span: %0d joined to split changes at %0d cycles, %0d split to joined at 4",
             gap_switches, MS_SPAN_SPLIT_GAP, fast_switches);
    if (errors == 0 && checks > 0 && vectors_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_ms_span failed");
    end
    $finish;
  end

endmodule
