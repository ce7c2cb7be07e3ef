// ============================================================================
// tb_ms_sqrd.sv : sorted QR decomposition against the reference model
// ============================================================================

module tb_ms_sqrd;

  localparam int SUBCARRIERS = 12;
  localparam int LAYERS = 8;
  localparam int PORTS = 16;
  localparam int BANKS = 8;
  localparam int CHN_ROWS = 193;
  localparam int CHN_WORDS = CHN_ROWS * BANKS;
  localparam int NOISE_WORD = 1536;
  localparam int RREC_WORDS = 16;
  localparam int RREC8_WORDS = 64;
  localparam int DEC_PARTS = 12;
  localparam int QH_ROWS = 48;
  localparam int PART_LAYERS = 4;
  localparam int PART_PORTS = 8;
  localparam int DECOMPOSITIONS = SUBCARRIERS * 4;
  localparam int DESC_W = 512;
  localparam int ERROR_LIMIT = 20;
  localparam real TWO_PI = 6.283185307179586;

  // Layers that the decomposition schedule covers
  localparam int TEST_LAYERS = 8;

  // Schedule of the microarchitecture specification (section 7): one
  // decomposition every 48 cycles up to 4 layers and every 96 above, the
  // latency L from the first channel read to the R record, the bound on L
  // at 16 ports, and the two tile times within which three tiles in flight
  // hide it
  localparam int INTERVAL = 48;
  localparam int INTERVAL8 = 96;
  localparam int LATENCY = 739;
  localparam int LATENCY8 = 1411;
  localparam int LATENCY_LIMIT = 816;
  localparam int LATENCY_LIMIT8 = 1632;
  localparam int HIDE_LIMIT = 1344;
  localparam int HIDE_LIMIT8 = 2688;

  // Tile record fields
  localparam int TI_TILE = 2;
  localparam int TI_RELOAD = 11;
  localparam int TI_KILL = 13;
  localparam int TI_LAST = 14;
  localparam int TI_EMPTY = 15;
  localparam int TI_PERMUTE = 16;
  localparam int TI_PART_LAST = 17;

  // Descriptor fields of N, M and MOD
  localparam int D_N = 32;
  localparam int D_M = 36;
  localparam int D_MOD = 40;
  localparam int D_M_HI = 42;

  typedef enum int {
    KIND_NORMAL,
    KIND_RELOAD,
    KIND_KILLED,
    KIND_EMPTY,
    KIND_SLOT_KILL,
    KIND_LATE_KILL
  } kind_e;

  typedef enum int {
    CHAN_IID,
    CHAN_CORRELATED,
    CHAN_CONDITION,
    CHAN_ZERO_COLUMN,
    CHAN_FULL_SCALE,
    CHAN_TINY,
    CHAN_ZERO,
    CHAN_EDGE,
    CHAN_SIGMA_EDGE,
    CHAN_KINDS
  } chan_e;

  typedef enum int {
    OWN_FREE,
    OWN_FILLING,
    OWN_FULL
  } own_e;

  import "DPI-C" function int ms_model_qr_wide(
    input int n,
    input int m,
    input int mod,
    input int h[256],
    input int unsigned noise,
    input int root,
    output int unsigned wrec[96],
    output int qh[256],
    output int q2h[128]
  );

  import "DPI-C" function int ms_model_invariant_errors();

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;

  logic [2047:0] regs_slot_desc = '0;
  logic [   3:0] regs_slot_kill = '0;

  logic          sqrd_chn_rd_en;
  logic          sqrd_chn_rd_half;
  logic [  63:0] sqrd_chn_rd_row;
  logic [ 255:0] tile_chn_rd_data;
  logic          tile_chn_drain_valid;
  logic [  17:0] tile_chn_drain_info;
  logic          sqrd_chn_drain_done;

  logic          sqrd_q_wr_en;
  logic [   3:0] sqrd_q_wr_part;
  logic [   5:0] sqrd_q_wr_addr;
  logic [ 255:0] sqrd_q_wr_data;
  logic          sqrd_r_wr_en;
  logic [   3:0] sqrd_r_wr_part;
  logic [   3:0] sqrd_r_wr_addr;
  logic [ 511:0] sqrd_r_wr_data;
  logic          tile_dec_fill_ready;
  logic          sqrd_dec_fill_take;
  logic [   2:0] sqrd_dec_fill_count;
  logic          sqrd_dec_fill_done;
  logic [  17:0] sqrd_dec_fill_info;
  logic [   2:0] tile_dec_freed = '0;

  always #1 clk = ~clk;

  ms_sqrd u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_slot_desc      (regs_slot_desc),
      .regs_slot_kill      (regs_slot_kill),
      .tile_chn_drain_valid(tile_chn_drain_valid),
      .tile_chn_drain_info (tile_chn_drain_info),
      .sqrd_chn_rd_en      (sqrd_chn_rd_en),
      .sqrd_chn_rd_half    (sqrd_chn_rd_half),
      .sqrd_chn_rd_row     (sqrd_chn_rd_row),
      .tile_chn_rd_data    (tile_chn_rd_data),
      .sqrd_chn_drain_done (sqrd_chn_drain_done),
      .tile_dec_fill_ready (tile_dec_fill_ready),
      .sqrd_q_wr_en        (sqrd_q_wr_en),
      .sqrd_q_wr_part      (sqrd_q_wr_part),
      .sqrd_q_wr_addr      (sqrd_q_wr_addr),
      .sqrd_q_wr_data      (sqrd_q_wr_data),
      .sqrd_r_wr_en        (sqrd_r_wr_en),
      .sqrd_r_wr_part      (sqrd_r_wr_part),
      .sqrd_r_wr_addr      (sqrd_r_wr_addr),
      .sqrd_r_wr_data      (sqrd_r_wr_data),
      .sqrd_dec_fill_take  (sqrd_dec_fill_take),
      .sqrd_dec_fill_count (sqrd_dec_fill_count),
      .sqrd_dec_fill_done  (sqrd_dec_fill_done),
      .sqrd_dec_fill_info  (sqrd_dec_fill_info),
      .tile_dec_freed      (tile_dec_freed)
  );

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED");
      $fatal(1, "tb_ms_sqrd: %0d errors", errors);
    end
  endfunction

  function automatic void expect_value(input string what, input logic [511:0] actual,
                                       input logic [511:0] expected);
    checks++;
    if (actual !== expected) begin
      fail($sformatf("%s is %h, expected %h", what, actual, expected));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Channel store
  // --------------------------------------------------------------------------
  // Two halves of 193 rows by 8 banks. A half is filled whole by the
  // harness, shown to ms_sqrd and freed by its drain. Reads have two cycles
  // of latency and the data register holds until the next read, as in the
  // store of the specification (section 3.6).
  logic [ 31:0] chn_mem         [2] [CHN_WORDS];
  bit           chn_full        [2];
  logic [ 17:0] chn_info        [2];
  int           chn_fill_half;
  int           chn_drain_half;
  logic         chn_read_q;
  logic         chn_read_half_q;
  logic [ 63:0] chn_read_row_q;
  logic [255:0] chn_data_q;

  assign tile_chn_drain_valid = rst_n && chn_full[chn_drain_half];
  assign tile_chn_drain_info  = chn_info[chn_drain_half];
  assign tile_chn_rd_data     = chn_data_q;

  function automatic void chn_reset();
    chn_full[0] = 1'b0;
    chn_full[1] = 1'b0;
    chn_fill_half = 0;
    chn_drain_half = 0;
  endfunction

  always @(posedge clk) begin : b_chn
    if (!rst_n) begin
      chn_read_q <= 1'b0;
    end else begin
      chn_read_q      <= sqrd_chn_rd_en;
      chn_read_half_q <= sqrd_chn_rd_half;
      chn_read_row_q  <= sqrd_chn_rd_row;
      if (sqrd_chn_rd_en) begin
        checks++;
        if (!chn_full[chn_drain_half] || int'(sqrd_chn_rd_half) != chn_drain_half) begin
          fail($sformatf(
               "channel read of half %0d, the drainer owns half %0d (full %0d)",
               sqrd_chn_rd_half,
               chn_drain_half,
               chn_full[chn_drain_half]
               ));
        end
        for (int bank = 0; bank < BANKS; bank++) begin
          if (int'(sqrd_chn_rd_row[8*bank+:8]) >= CHN_ROWS) begin
            fail($sformatf("channel read of row %0d in bank %0d", sqrd_chn_rd_row[8*bank+:8], bank
                 ));
          end
        end
      end
      if (chn_read_q) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          chn_data_q[32*bank+:32] <=
              chn_mem[chn_read_half_q][BANKS*int'(chn_read_row_q[8*bank+:8])%CHN_WORDS+bank];
        end
      end
      if (sqrd_chn_drain_done) begin
        checks++;
        if (!chn_full[chn_drain_half]) fail("channel drain of a half that is not full");
        chn_full[chn_drain_half] = 1'b0;
        chn_drain_half = 1 - chn_drain_half;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Random numbers
  // --------------------------------------------------------------------------
  function automatic real uniform();
    return ($urandom() + 0.5) / 4294967296.0;
  endfunction

  function automatic real gauss();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(TWO_PI * uniform());
  endfunction

  function automatic int pick(input int low, input int high);
    return low + int'($urandom() % (high - low + 1));
  endfunction

  function automatic int quantize(input real value);
    if (value > 32767.0) return 32767;
    if (value < -32768.0) return -32768;
    return $rtoi(value + ((value < 0.0) ? -0.5 : 0.5));
  endfunction


  // --------------------------------------------------------------------------
  // Tiles
  // --------------------------------------------------------------------------
  // A PERMUTE tile has 12 N decompositions, d = N sc + root, and hands over
  // N parts. Every other tile has one decomposition per subcarrier, or none,
  // in one part, or in two or four parts side by side when it is wide.
  class tile_c;
    kind_e              kind;
    chan_e              chan;
    int                 n;
    int                 m;
    int                 mod;
    int                 tag;
    int                 index;
    bit                 permute;
    int                 parts;
    int                 group;
    int                 drain_delay;
    int                 fill_gap;
    int                 kill_after;
    logic        [17:0] info;
    logic        [17:0] expect_info;
    logic        [31:0] words       [     CHN_WORDS];
    int unsigned        rrec        [DECOMPOSITIONS] [RREC8_WORDS];
    int                 qh          [DECOMPOSITIONS] [        256];
    longint             first_read;
    longint             latency;
    longint             span;
    longint             done_time;
    int                 records;

    function int decompositions();
      if (kind == KIND_NORMAL || kind == KIND_LATE_KILL)
        return permute ? SUBCARRIERS * n : SUBCARRIERS;
      if (kind == KIND_RELOAD) return SUBCARRIERS;
      return 0;
    endfunction
  endclass

  tile_c plan[$];
  tile_c to_drain[$];
  tile_c in_fill[$];
  tile_c in_take[$];
  int tiles_made = 0;

  // Complex M by N matrix of reals, entry (m, n) at 2 (LAYERS m + n)
  typedef real cmat_t[2*PORTS*LAYERS];

  // Orthonormal columns by Gram-Schmidt of a Gaussian matrix
  function automatic void orthonormal(input int rows, input int cols, ref cmat_t q);
    real re;
    real im;
    real norm;
    for (int r = 0; r < rows; r++) begin
      for (int c = 0; c < cols; c++) begin
        q[2*(LAYERS*r+c)]   = gauss();
        q[2*(LAYERS*r+c)+1] = gauss();
      end
    end
    for (int c = 0; c < cols; c++) begin
      for (int p = 0; p < c; p++) begin
        re = 0.0;
        im = 0.0;
        for (int r = 0; r < rows; r++) begin
          re += q[2*(LAYERS*r+p)] * q[2*(LAYERS*r+c)] + q[2*(LAYERS*r+p)+1] * q[2*(LAYERS*r+c)+1];
          im += q[2*(LAYERS*r+p)] * q[2*(LAYERS*r+c)+1] - q[2*(LAYERS*r+p)+1] * q[2*(LAYERS*r+c)];
        end
        for (int r = 0; r < rows; r++) begin
          q[2*(LAYERS*r+c)] -= re * q[2*(LAYERS*r+p)] - im * q[2*(LAYERS*r+p)+1];
          q[2*(LAYERS*r+c)+1] -= re * q[2*(LAYERS*r+p)+1] + im * q[2*(LAYERS*r+p)];
        end
      end
      norm = 0.0;
      for (int r = 0; r < rows; r++) begin
        norm += q[2*(LAYERS*r+c)] ** 2 + q[2*(LAYERS*r+c)+1] ** 2;
      end
      norm = $sqrt(norm);
      for (int r = 0; r < rows; r++) begin
        q[2*(LAYERS*r+c)] /= norm;
        q[2*(LAYERS*r+c)+1] /= norm;
      end
    end
  endfunction

  // One channel of the given kind with unit-order entries
  function automatic void channel(input chan_e chan, input int n, input int m, ref cmat_t h);
    cmat_t u;
    cmat_t v;
    real   rho_rx;
    real   rho_tx;
    real   kappa;
    real   gain;
    int    zero;
    for (int i = 0; i < 2 * PORTS * LAYERS; i++) h[i] = 0.0;
    case (chan)
      CHAN_CORRELATED: begin
        rho_rx = 0.5 + 0.45 * uniform();
        rho_tx = 0.3 + 0.6 * uniform();
        for (int r = 0; r < m; r++) begin
          for (int c = 0; c < n; c++) begin
            h[2*(LAYERS*r+c)]   = gauss();
            h[2*(LAYERS*r+c)+1] = gauss();
            if (r > 0) begin
              h[2*(LAYERS*r+c)] = rho_rx * h[2*(LAYERS*(r-1)+c)] +
                  $sqrt(1.0 - rho_rx * rho_rx) * h[2*(LAYERS*r+c)];
              h[2*(LAYERS*r+c)+1] = rho_rx * h[2*(LAYERS*(r-1)+c)+1] +
                  $sqrt(1.0 - rho_rx * rho_rx) * h[2*(LAYERS*r+c)+1];
            end
          end
          for (int c = 1; c < n; c++) begin
            h[2*(LAYERS*r+c)] = rho_tx * h[2*(LAYERS*r+c-1)] +
                $sqrt(1.0 - rho_tx * rho_tx) * h[2*(LAYERS*r+c)];
            h[2*(LAYERS*r+c)+1] = rho_tx * h[2*(LAYERS*r+c-1)+1] +
                $sqrt(1.0 - rho_tx * rho_tx) * h[2*(LAYERS*r+c)+1];
          end
        end
      end
      CHAN_CONDITION: begin
        // H = U diag(s) V^H with singular values from 1 down to 1 / kappa
        kappa = 10.0 ** (1.0 + 2.0 * uniform());
        orthonormal(m, n, u);
        orthonormal(n, n, v);
        for (int r = 0; r < m; r++) begin
          for (int c = 0; c < n; c++) begin
            for (int i = 0; i < n; i++) begin
              gain = (n == 1) ? 1.0 : kappa ** (-real'(i) / real'(n - 1));
              gain = gain * $sqrt(real'(m));
              h[2*(LAYERS*r+c)] += gain * (u[2*(LAYERS*r+i)] * v[2*(LAYERS*c+i)] +
                                           u[2*(LAYERS*r+i)+1] * v[2*(LAYERS*c+i)+1]);
              h[2*(LAYERS*r+c)+1] += gain * (u[2*(LAYERS*r+i)+1] * v[2*(LAYERS*c+i)] -
                                             u[2*(LAYERS*r+i)] * v[2*(LAYERS*c+i)+1]);
            end
          end
        end
      end
      CHAN_ZERO: begin
      end
      default: begin
        for (int r = 0; r < m; r++) begin
          for (int c = 0; c < n; c++) begin
            h[2*(LAYERS*r+c)]   = gauss();
            h[2*(LAYERS*r+c)+1] = gauss();
          end
        end
        if (chan == CHAN_ZERO_COLUMN) begin
          zero = pick(0, n - 1);
          for (int r = 0; r < m; r++) begin
            h[2*(LAYERS*r+zero)]   = 0.0;
            h[2*(LAYERS*r+zero)+1] = 0.0;
          end
        end
      end
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Rounding edge of the normalized inputs
  // --------------------------------------------------------------------------
  function automatic int lattice_scale(input int mod);
    case (mod)
      0: return 46341;
      1: return 20724;
      2: return 10112;
      default: return 5026;
    endcase
  endfunction

  // A sample whose product with the scale is the largest of the channel and
  // lies just below 2^(s + 12) normalizes to exactly +4096 at exponent s.
  // The sigma edge is the same four bits further up. One magnitude is
  // picked at random among the exponents that have one.
  function automatic int edge_magnitude(input int scale, input bit on_sigma, input int limit);
    int     found [$];
    int     extra;
    longint top;
    longint low;
    longint value;
    extra = on_sigma ? 4 : 0;
    for (int s = 1; s < 20; s++) begin
      top   = longint'(1) << (s + 12 + extra);
      low   = top - (longint'(1) << (s - 1 + extra));
      value = (low + scale - 1) / scale;
      if (value * scale < top && value <= limit) found.push_back(int'(value));
    end
    if (found.size() == 0) return -1;
    return found[$urandom()%found.size()];
  endfunction

  function automatic int bounded_sample(input int bound);
    int value;
    value = quantize(gauss() * real'(bound) / 3.0);
    if (value > bound) value = bound;
    if (value < -bound) value = -bound;
    return value;
  endfunction


  // --------------------------------------------------------------------------
  // Expected decompositions
  // --------------------------------------------------------------------------
  // The N roots of a PERMUTE subcarrier come from the forced-root model, the
  // one decomposition of a normal subcarrier from the sorted one
  function automatic void decompose(input tile_c t, input int sc, input int hw[256],
                                    input int unsigned noise);
    int unsigned wrec   [ 96];
    int          qh     [256];
    int          q2h    [128];
    int          status;
    int          roots;
    int          d;
    roots = t.permute ? t.n : 1;
    for (int root = 0; root < roots; root++) begin
      d = t.permute ? t.n * sc + root : sc;
      status = ms_model_qr_wide(t.n, t.m, t.mod, hw, noise, t.permute ? root : -1, wrec, qh, q2h);
      if (status < 0) fail($sformatf("model refused n %0d m %0d root %0d", t.n, t.m, root));
      pack_record(t.n, wrec, t.rrec[d]);
      for (int i = 0; i < 256; i++) t.qh[d][i] = qh[i];
    end
  endfunction

  // The memory formats of the R record (section 5.5), from the model's
  // fields
  function automatic void pack_record(input int n, input int unsigned wrec[96],
                                      ref int unsigned words[RREC8_WORDS]);
    logic [2047:0] record;
    int            field;
    record = '0;
    field  = 0;
    if (n <= PART_LAYERS) begin
      for (int k = 0; k < n; k++) begin
        record[16*k+:16]     = wrec[k][15:0];
        record[256+16*k+:16] = wrec[8+k][15:0];
        record[320+4*k+:4]   = wrec[16+k][3:0];
        record[336+2*k+:2]   = wrec[24+k][1:0];
      end
      for (int k = 0; k < PART_LAYERS; k++) begin
        for (int j = k + 1; j < PART_LAYERS; j++) begin
          if (j < n) begin
            record[64+32*field+:16]    = wrec[36+2*wide_off(k, j)][15:0];
            record[64+32*field+16+:16] = wrec[37+2*wide_off(k, j)][15:0];
          end
          field++;
        end
      end
      record[344+:5]  = wrec[32][4:0];
      record[352+:20] = wrec[33][19:0];
      record[384+:32] = wrec[34];
    end else begin
      for (int k = 0; k < n; k++) begin
        record[16*k+:16]      = wrec[k][15:0];
        record[1024+16*k+:16] = wrec[8+k][15:0];
        record[1152+4*k+:4]   = wrec[16+k][3:0];
        record[1184+3*k+:3]   = wrec[24+k][2:0];
        for (int j = k + 1; j < n; j++) begin
          record[128+32*wide_off(k, j)+:16]    = wrec[36+2*wide_off(k, j)][15:0];
          record[128+32*wide_off(k, j)+16+:16] = wrec[37+2*wide_off(k, j)][15:0];
        end
      end
      record[1208+:5]  = wrec[32][4:0];
      record[1216+:20] = wrec[33][19:0];
      record[1248+:32] = wrec[34];
    end
    for (int w = 0; w < RREC8_WORDS; w++) words[w] = record[32*w+:32];
  endfunction

  // Index of r_kj among the entries k < j < 8 taken row by row
  function automatic int wide_off(input int k, input int j);
    int index = 0;
    for (int i = 0; i < k; i++) index += LAYERS - 1 - i;
    return index + j - k - 1;
  endfunction

  // Every subcarrier puts its largest part (or sigma) on the edge, at a
  // random entry and mostly with a positive sign
  function automatic void edge_tile(input tile_c t, input bit on_sigma);
    int          hw        [256];
    int          scale;
    int          magnitude;
    int          bound;
    int          sigma;
    int          row;
    int          column;
    int          part;
    int unsigned noise;

    scale = lattice_scale(t.mod);
    magnitude = edge_magnitude(scale, on_sigma, on_sigma ? 65535 : 32767);
    if (magnitude < 0) begin
      fail($sformatf("no rounding magnitude for scale %0d", scale));
      return;
    end
    if (on_sigma) begin
      sigma = magnitude;
      bound = ((magnitude * longint'(scale)) >> 4) / scale;
    end else begin
      sigma = ($urandom() % 4 == 0) ? 0 :
          pick(0, (16 * magnitude > 65535) ? 65535 : 16 * magnitude);
      bound = magnitude;
    end
    noise = $urandom();
    noise[15:0] = sigma[15:0];
    t.words[NOISE_WORD] = noise;

    for (int sc = 0; sc < SUBCARRIERS; sc++) begin
      for (int i = 0; i < 256; i++) hw[i] = 0;
      for (int r = 0; r < t.m; r++) begin
        for (int c = 0; c < t.n; c++) begin
          hw[2*(r*t.n+c)]   = bounded_sample(bound);
          hw[2*(r*t.n+c)+1] = bounded_sample(bound);
        end
      end
      if (!on_sigma) begin
        row    = pick(0, t.m - 1);
        column = pick(0, t.n - 1);
        part   = pick(0, 1);
        hw[2*(row*t.n+column)+part] = ($urandom() % 4 == 0) ? -magnitude : magnitude;
      end
      for (int r = 0; r < t.m; r++) begin
        for (int c = 0; c < t.n; c++) begin
          t.words[sc*t.n*t.m+r*t.n+c] = {hw[2*(r*t.n+c)+1][15:0], hw[2*(r*t.n+c)][15:0]};
        end
      end
      decompose(t, sc, hw, noise);
    end
  endfunction

  function automatic int record_writes(input int n);
    return (n > PART_LAYERS) ? 4 : 1;
  endfunction

  function automatic int interval_of(input int n);
    return (n > PART_LAYERS) ? INTERVAL8 : INTERVAL;
  endfunction

  function automatic int latency_of(input int n);
    return (n > PART_LAYERS) ? LATENCY8 : LATENCY;
  endfunction

  function automatic int record_words(input int n);
    return (n > PART_LAYERS) ? RREC8_WORDS : RREC_WORDS;
  endfunction

  // Parts of a tile by the table of the specification (section 4)
  function automatic int tile_parts(input kind_e kind, input bit permute, input int n, input int m);
    if (kind == KIND_KILLED || kind == KIND_EMPTY || kind == KIND_SLOT_KILL) return 1;
    if (permute && kind != KIND_RELOAD) return n;
    if (n > PART_LAYERS) return 4;
    if (m > PART_PORTS) return 2;
    return 1;
  endfunction

  // Builds a tile and its expected results from the model
  function automatic tile_c make_tile(input kind_e kind, input chan_e chan, input int n,
                                      input int m, input int mod, input bit permute = 1'b0,
                                      input bit no_noise = 1'b0);
    tile_c       t = new();
    cmat_t       h;
    int          hw         [256];
    real         amp;
    real         level;
    real         sigma;
    int          re;
    int          im;
    int unsigned noise;
    bit          decomposed;

    t.kind = kind;
    t.chan = chan;
    t.n = n;
    t.m = m;
    t.mod = mod;
    t.permute    = permute && (kind != KIND_EMPTY) && (kind != KIND_RELOAD) &&
                   (n <= PART_LAYERS) && (m <= PART_PORTS);
    t.tag = tiles_made % 4;
    t.index = tiles_made % 273;
    t.group = -1;
    t.kill_after = -1;
    t.latency = -1;
    t.span = -1;
    tiles_made++;
    decomposed = (kind == KIND_NORMAL || kind == KIND_LATE_KILL);
    t.parts = tile_parts(kind, t.permute, n, m);
    t.info = '0;
    t.info[1:0] = t.tag[1:0];
    t.info[TI_TILE+:9] = t.index[8:0];
    t.info[TI_LAST] = ($urandom() % 4 == 0);
    t.info[TI_PERMUTE] = t.permute;
    foreach (t.words[i]) t.words[i] = $urandom();

    case (kind)
      KIND_RELOAD: begin
        t.info[TI_RELOAD] = 1'b1;
        for (int sc = 0; sc < SUBCARRIERS; sc++) begin
          for (int w = 0; w < record_words(n); w++) t.rrec[sc][w] = t.words[record_words(n)*sc+w];
        end
      end
      KIND_KILLED: t.info[TI_KILL] = 1'b1;
      KIND_EMPTY: begin
        t.info[TI_KILL]  = 1'b1;
        t.info[TI_LAST]  = 1'b1;
        t.info[TI_EMPTY] = 1'b1;
      end
      // The slot is killed after the take, within the first part
      KIND_LATE_KILL: t.kill_after = pick(0, SUBCARRIERS - 1);
      default: ;
    endcase
    t.expect_info = t.info;
    if (kind == KIND_SLOT_KILL) t.expect_info[TI_KILL] = 1'b1;

    if (decomposed && (chan == CHAN_EDGE || chan == CHAN_SIGMA_EDGE)) begin
      edge_tile(t, chan == CHAN_SIGMA_EDGE);
    end else if (decomposed) begin
      // One noise word per tile, sigma in UQ12.4 from zero up to several
      // times the channel level
      case (chan)
        CHAN_FULL_SCALE: level = 20000.0 + 12000.0 * uniform();
        CHAN_TINY:       level = 0.5 + 4.0 * uniform();
        default:         level = 10.0 ** (1.5 + 2.7 * uniform());
      endcase
      case ($urandom() % 8)
        0:       sigma = 0.0;
        1:       sigma = level * (1.0 + 3.0 * uniform());
        default: sigma = level * (10.0 ** (-3.0 + 2.8 * uniform()));
      endcase
      if (chan == CHAN_ZERO) sigma = ($urandom() % 2 == 0) ? 0.0 : 16.0 * uniform();
      if (no_noise) sigma = 0.0;
      sigma = sigma * 16.0;
      noise = $urandom();
      noise[15:0] = (sigma > 65535.0) ? 16'hFFFF : 16'($rtoi(sigma));
      t.words[NOISE_WORD] = noise;

      for (int sc = 0; sc < SUBCARRIERS; sc++) begin
        channel(chan, n, m, h);
        amp = level * (0.7 + 0.6 * uniform());
        for (int i = 0; i < 256; i++) hw[i] = 0;
        for (int r = 0; r < m; r++) begin
          for (int c = 0; c < n; c++) begin
            re = quantize(amp * h[2*(LAYERS*r+c)]);
            im = quantize(amp * h[2*(LAYERS*r+c)+1]);
            hw[2*(r*n+c)] = re;
            hw[2*(r*n+c)+1] = im;
            t.words[sc*n*m+r*n+c] = {im[15:0], re[15:0]};
          end
        end
        decompose(t, sc, hw, noise);
      end
    end
    return t;
  endfunction

  // --------------------------------------------------------------------------
  // Channel store filler
  // --------------------------------------------------------------------------
  int tiles_filled = 0;
  int late_kills = 0;

  task automatic fill_tile(input tile_c t);
    repeat (t.fill_gap) @(negedge clk);
    while (chn_full[chn_fill_half]) @(negedge clk);
    if (t.kind == KIND_NORMAL || t.kind == KIND_RELOAD || t.kind == KIND_LATE_KILL) begin
      for (int i = 0; i < CHN_WORDS; i++) chn_mem[chn_fill_half][i] = t.words[i];
    end

    // The slot of a tile is set while no earlier tile of that tag is left
    // ahead of the decomposition
    regs_slot_desc[DESC_W*t.tag+D_N+:4]   = t.n[3:0];
    regs_slot_desc[DESC_W*t.tag+D_M+:4]   = t.m[3:0];
    regs_slot_desc[DESC_W*t.tag+D_M_HI]   = t.m[4];
    regs_slot_desc[DESC_W*t.tag+D_MOD+:2] = t.mod[1:0];
    regs_slot_kill[t.tag]                 = (t.kind == KIND_SLOT_KILL);

    in_fill.push_back(t);
    in_take.push_back(t);
    chn_info[chn_fill_half] = t.info;
    chn_full[chn_fill_half] = 1'b1;
    chn_fill_half = 1 - chn_fill_half;
    @(negedge clk);
    tiles_filled++;

    // A kill within the first part, long before the next tile of the tag is
    // filled, must leave the part count and the record of the take alone
    if (t.kind == KIND_LATE_KILL) begin
      fork
        begin
          while (t.records <= t.kill_after) @(negedge clk);
          regs_slot_kill[t.tag] = 1'b1;
          late_kills++;
        end
      join_none
    end
  endtask

  // --------------------------------------------------------------------------
  // Decomposition store
  // --------------------------------------------------------------------------
  // Twelve parts in rotation as in the specification (section 3.5). ms_sqrd
  // takes parts from the take pointer, writes only parts it has taken,
  // hands them over in part order and the harness drains a tile once every
  // one of its parts is full. The parts of a drained tile return on
  // tile_dec_freed in the cycle after the drain.
  own_e         dec_state       [DEC_PARTS];
  logic [255:0] dec_q           [DEC_PARTS] [    QH_ROWS];
  logic [511:0] dec_r           [DEC_PARTS] [SUBCARRIERS];
  bit           dec_q_written   [DEC_PARTS] [    QH_ROWS];
  bit           dec_r_written   [DEC_PARTS] [SUBCARRIERS];
  logic [ 17:0] dec_info        [DEC_PARTS];
  int           dec_take_part;
  int           dec_fill_part;
  int           dec_drain_part;
  int           fill_tile_parts;
  int           take_tile_parts;

  assign tile_dec_fill_ready = (dec_state[dec_take_part] == OWN_FREE);

  function automatic void free_part(input int part);
    dec_state[part] = OWN_FREE;
    for (int row = 0; row < QH_ROWS; row++) dec_q_written[part][row] = 1'b0;
    for (int row = 0; row < SUBCARRIERS; row++) dec_r_written[part][row] = 1'b0;
  endfunction

  function automatic void store_reset();
    dec_take_part   = 0;
    dec_fill_part   = 0;
    dec_drain_part  = 0;
    fill_tile_parts = 0;
    take_tile_parts = 0;
    in_take.delete();
    for (int part = 0; part < DEC_PARTS; part++) free_part(part);
  endfunction

  function automatic int held_parts();
    int count = 0;
    for (int part = 0; part < DEC_PARTS; part++) count += (dec_state[part] != OWN_FREE);
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Store writes, handovers and timing
  // --------------------------------------------------------------------------
  // L runs from the first channel read of a tile to the R write of its
  // decomposition 0, and the span to the R write of its last decomposition.
  longint cycle = 0;
  bit     first_read_open = 1'b1;
  longint first_read_time        [$];
  longint last_record = 0;
  int     handovers = 0;
  int     part_waits = 0;
  int     tile_gaps = 0;
  int     all_held = 0;
  int     wide_takes = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Sampled at the rising edge, as the store would, so that the bound
  // checker sees the part states of the cycle
  always @(posedge clk) begin : b_store
    tile_c t;
    int    d;
    int    expected_count;
    logic [17:0] expected_info;
    if (rst_n) begin
      if (sqrd_chn_rd_en && first_read_open) begin
        first_read_time.push_back(cycle);
        first_read_open = 1'b0;
      end
      if (sqrd_chn_drain_done) first_read_open = 1'b1;
      if (tile_chn_drain_valid && held_parts() == DEC_PARTS) part_waits++;
      if (held_parts() == DEC_PARTS) all_held++;

      // Takes: every part of a tile at once, a PERMUTE tile's one by one
      if (sqrd_dec_fill_take) begin
        checks++;
        if (in_take.size() == 0) begin
          fail("parts taken with no tile filled");
        end else begin
          t = in_take[0];
          expected_count = (t.permute && t.decompositions() > 0) ? 1 : t.parts;
          if (int'(sqrd_dec_fill_count) != expected_count) begin
            fail($sformatf(
                 "tile %0d took %0d parts at once, expected %0d",
                 t.index,
                 sqrd_dec_fill_count,
                 expected_count
                 ));
          end
          if (expected_count > 1) wide_takes++;
          take_tile_parts += int'(sqrd_dec_fill_count);
          if (take_tile_parts >= t.parts) begin
            void'(in_take.pop_front());
            take_tile_parts = 0;
          end
        end
        for (int j = 0; j < int'(sqrd_dec_fill_count); j++) begin
          if (dec_state[dec_take_part] != OWN_FREE) begin
            fail($sformatf(
                 "part %0d taken in state %s", dec_take_part, dec_state[dec_take_part].name()));
          end
          dec_state[dec_take_part] = OWN_FILLING;
          dec_take_part = (dec_take_part + 1) % DEC_PARTS;
        end
      end

      if (sqrd_q_wr_en) begin
        checks++;
        if (dec_state[sqrd_q_wr_part] != OWN_FILLING) begin
          fail($sformatf(
               "Q^H write to part %0d in state %s", sqrd_q_wr_part, dec_state[sqrd_q_wr_part].name()
               ));
        end else if (dec_q_written[sqrd_q_wr_part][sqrd_q_wr_addr]) begin
          fail($sformatf("Q^H row %0d of part %0d written twice", sqrd_q_wr_addr, sqrd_q_wr_part));
        end else begin
          dec_q[sqrd_q_wr_part][sqrd_q_wr_addr] = sqrd_q_wr_data;
          dec_q_written[sqrd_q_wr_part][sqrd_q_wr_addr] = 1'b1;
        end
      end

      if (sqrd_r_wr_en) begin
        checks++;
        if (dec_state[sqrd_r_wr_part] != OWN_FILLING) begin
          fail($sformatf(
               "R write to part %0d in state %s", sqrd_r_wr_part, dec_state[sqrd_r_wr_part].name()
               ));
        end else if (int'(sqrd_r_wr_addr) >= SUBCARRIERS ||
                     dec_r_written[sqrd_r_wr_part][sqrd_r_wr_addr]) begin
          fail($sformatf(
               "R row %0d of part %0d out of range or written twice", sqrd_r_wr_addr, sqrd_r_wr_part
               ));
        end else begin
          dec_r[sqrd_r_wr_part][sqrd_r_wr_addr] = sqrd_r_wr_data;
          dec_r_written[sqrd_r_wr_part][sqrd_r_wr_addr] = 1'b1;
        end
        if (in_fill.size() == 0) begin
          fail("R record written with no tile in the store");
        end else begin
          t = in_fill[0];
          d = t.records / record_writes(t.n);
          if (t.records == 0) begin
            if (first_read_time.size() == 0) begin
              fail("R record written before any channel read");
            end else begin
              t.first_read = first_read_time.pop_front();
              t.latency    = cycle - t.first_read;
            end
          end else if (t.records % record_writes(
                  t.n
              ) == 0 && cycle - last_record > interval_of(
                  t.n
              )) begin
            tile_gaps++;
          end
          if (d == t.decompositions() - 1 && t.records % record_writes(t.n) == 0) begin
            t.span = cycle - t.first_read;
          end
          if (t.records % record_writes(t.n) == 0) last_record = cycle;
          t.records++;
        end
      end

      if (sqrd_dec_fill_done) begin
        handovers++;
        if (dec_state[dec_fill_part] != OWN_FILLING) begin
          fail($sformatf(
               "handover of part %0d in state %s", dec_fill_part, dec_state[dec_fill_part].name()));
        end
        dec_state[dec_fill_part] = OWN_FULL;
        dec_info[dec_fill_part]  = sqrd_dec_fill_info;
        if (in_fill.size() == 0) begin
          fail("part handed over with no tile in the store");
        end else begin
          t = in_fill[0];
          expected_info = t.expect_info;
          expected_info[TI_PART_LAST] = (fill_tile_parts == t.parts - 1);
          expect_value($sformatf(
                       "tile %0d part %0d of %0d record", t.index, fill_tile_parts, t.parts),
                       512'(sqrd_dec_fill_info), 512'(expected_info));
          if (sqrd_dec_fill_info[TI_PART_LAST] || fill_tile_parts >= t.parts - 1) begin
            t.done_time = cycle;
            void'(in_fill.pop_front());
            fill_tile_parts = 0;
          end else begin
            fill_tile_parts++;
          end
        end
        dec_fill_part = (dec_fill_part + 1) % DEC_PARTS;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decomposition store drainer
  // --------------------------------------------------------------------------
  int tiles_drained = 0;
  int decomposed_tiles = 0;
  int permute_tiles = 0;
  int wide_tiles = 0;

  function automatic bit tile_full(input int parts);
    for (int j = 0; j < parts; j++) begin
      if (dec_state[(dec_drain_part+j)%DEC_PARTS] != OWN_FULL) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Expected Q^H word of decomposition d in row k, port group g
  function automatic logic [255:0] qh_word(input tile_c t, input int d, input int k, input int g);
    logic [255:0] word = '0;
    for (int port = 0; port < PART_PORTS; port++) begin
      word[32*port+:16]    = 16'(t.qh[d][2*(PORTS*k+PART_PORTS*g+port)]);
      word[32*port+16+:16] = 16'(t.qh[d][2*(PORTS*k+PART_PORTS*g+port)+1]);
    end
    return word;
  endfunction

  task automatic drain_tile(input tile_c t);
    logic  [511:0] expected;
    logic  [ 17:0] expected_info;
    string         name;
    int            part;
    int            row;
    int            d;
    int            k;
    bit            written;
    bit            wanted;

    while (!tile_full(t.parts)) @(negedge clk);
    repeat (t.drain_delay) @(negedge clk);
    name = $sformatf(
        "tile %0d (n %0d m %0d mod %0d chan %s%s%s)",
        t.index,
        t.n,
        t.m,
        t.mod,
        t.chan.name(),
        t.permute ? " PERMUTE" : "",
        t.kind == KIND_RELOAD ? " RELOAD" : ""
    );

    // Records of the parts
    for (int j = 0; j < t.parts; j++) begin
      part = (dec_drain_part + j) % DEC_PARTS;
      expected_info = t.expect_info;
      expected_info[TI_PART_LAST] = (j == t.parts - 1);
      expect_value($sformatf("%s part %0d record in the store", name, j), 512'(dec_info[part]),
                   512'(expected_info));
    end

    // Every decomposition of the tile, and nothing else, is in its parts. A
    // PERMUTE tile keeps decomposition d in row d mod 12 of part d div 12,
    // a wide tile splits each decomposition over its parts by column group.
    for (int j = 0; j < t.parts; j++) begin
      part = (dec_drain_part + j) % DEC_PARTS;
      for (row = 0; row < SUBCARRIERS; row++) begin
        d = t.permute ? SUBCARRIERS * j + row : row;
        wanted = (d < t.decompositions()) && (t.permute || j == 0 || t.n > PART_LAYERS);
        if (wanted) begin
          for (int w = 0; w < RREC_WORDS; w++)
          expected[32*w+:32] = t.rrec[d][RREC_WORDS*j*(t.permute?0 : 1)+w];
          checks++;
          if (!dec_r_written[part][row]) begin
            fail($sformatf("%s decomposition %0d R record word %0d never written", name, d, j));
          end else begin
            expect_value($sformatf("%s decomposition %0d R record word %0d", name, d, j),
                         dec_r[part][row], expected);
          end
        end else begin
          checks++;
          if (dec_r_written[part][row])
            fail($sformatf("%s R row %0d of part %0d written", name, row, j));
        end
        for (int kk = 0; kk < PART_LAYERS; kk++) begin
          written = dec_q_written[part][4*row+kk];
          k = t.permute ? kk : PART_LAYERS * (j / 2) + kk;
          if (d < t.decompositions() && t.kind != KIND_RELOAD && k < t.n &&
              (t.permute || t.m > PART_PORTS * (j % 2))) begin
            checks++;
            if (!written) begin
              fail($sformatf(
                   "%s decomposition %0d Q^H row %0d group %0d never written", name, d, k, j));
            end else begin
              expect_value($sformatf("%s decomposition %0d Q^H row %0d group %0d", name, d, k, j), {
                           256'd0, dec_q[part][4*row+kk]}, {
                           256'd0, qh_word(t, d, k, t.permute ? 0 : j % 2)});
            end
          end else begin
            checks++;
            if (written)
              fail($sformatf("%s Q^H row %0d of row %0d of part %0d written", name, kk, row, j));
          end
        end
      end
    end
    if (t.decompositions() > 0) decomposed_tiles++;
    if (t.permute && t.decompositions() > 0) permute_tiles++;
    if (t.parts > 1 && !t.permute) wide_tiles++;

    // Free every part of the tile at once
    for (int j = 0; j < t.parts; j++) free_part((dec_drain_part + j) % DEC_PARTS);
    dec_drain_part = (dec_drain_part + t.parts) % DEC_PARTS;
    tile_dec_freed = 3'(t.parts);
    @(negedge clk);
    tile_dec_freed = '0;
    tiles_drained++;
  endtask

  // --------------------------------------------------------------------------
  // Plan
  // --------------------------------------------------------------------------
  // Tiles of one group run back to back with the store never full and the
  // channels always in, so that their handovers give the interval. The
  // first tile of a group that changes between up to 4 layers and more
  // takes the wait of the change, so its span is not checked.
  localparam int GROUPS = 12;

  int group_first[GROUPS];
  int group_last[GROUPS];
  bit group_change[GROUPS];
  int random_count = 16;
  bit full_sweep = 1'b0;
  int sweep_ports[] = '{2, 6, 1, 6, 3, 8, 1, 7, 4, 2, 5, 1};

  function automatic void add(input tile_c t, input int gap = 0, input int delay = 0);
    t.fill_gap    = gap;
    t.drain_delay = delay;
    plan.push_back(t);
  endfunction

  function automatic void add_group(input int group, input int n, input int m, input bit permute,
                                    input int count, input bit change = 1'b0);
    group_first[group]  = plan.size();
    group_change[group] = change;
    for (int i = 0; i < count; i++) begin
      add(make_tile(KIND_NORMAL, CHAN_IID, n, m, (n + i) % 4, permute));
      plan[$].group = group;
    end
    group_last[group] = plan.size() - 1;
  endfunction

  task automatic build_plan();
    int n;
    int m;
    int mod;
    chan_e chan;
    kind_e kind;

    // A change from 8 layers to 4 from reset, then throughput at 16 and at 8
    // ports, then in the PERMUTE mode at every N
    add_group(8, 8, 16, 1'b0, 2);
    add_group(9, 4, 8, 1'b0, 4, 1'b1);
    add_group(0, 4, 16, 1'b0, 5);
    add_group(1, 4, 8, 1'b0, 3);
    for (n = 1; n <= PART_LAYERS; n++) add_group(n + 1, n, PART_PORTS, 1'b1, 2);
    add_group(6, 8, 16, 1'b0, 3);
    add_group(7, 6, 11, 1'b0, 3);

    // Changes from more than 4 layers to a PERMUTE tile of 4, and back
    add_group(10, 4, 8, 1'b1, 2, 1'b1);
    add_group(11, 8, 8, 1'b0, 2, 1'b1);

    // Every N and M back to back, modulation and channel kind in turn, and
    // every other M above 8 ports or 4 layers outside the full sweep
    for (n = 1; n <= TEST_LAYERS; n++) begin
      for (m = n; m <= PORTS; m++) begin
        if (!full_sweep && (m > PART_PORTS || n > PART_LAYERS) && (m + n) % 2 == 1) continue;
        mod  = (n + m) % 4;
        chan = chan_e'((n * 3 + m) % CHAN_KINDS);
        add(make_tile(KIND_NORMAL, chan, n, m, mod));
      end
    end

    // Every N and M of the PERMUTE mode, with every modulation in the full
    // sweep, switching with normal tiles of the same N now and then
    for (n = 1; n <= PART_LAYERS; n++) begin
      for (m = n; m <= PART_PORTS; m++) begin
        for (mod = 0; mod < 4; mod++) begin
          if (!full_sweep && mod != (n + m) % 4) continue;
          chan = chan_e'((n + 5 * m + mod) % CHAN_KINDS);
          add(make_tile(KIND_NORMAL, chan, n, m, mod, 1'b1));
          if ((m + mod) % 7 == 0) add(make_tile(KIND_NORMAL, CHAN_IID, n, m, mod));
        end
      end
    end

    // Corner channels
    add(make_tile(KIND_NORMAL, CHAN_ZERO_COLUMN, 4, 4, 1));
    add(make_tile(KIND_NORMAL, CHAN_ZERO_COLUMN, 3, 8, 2, 1'b0, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 4, 8, 3, 1'b0, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 4, 4, 3));
    add(make_tile(KIND_NORMAL, CHAN_IID, 1, 1, 0));
    add(make_tile(KIND_NORMAL, CHAN_ZERO, 2, 3, 2));
    add(make_tile(KIND_NORMAL, CHAN_FULL_SCALE, 4, 8, 0));
    add(make_tile(KIND_NORMAL, CHAN_TINY, 3, 7, 1));
    add(make_tile(KIND_NORMAL, CHAN_ZERO_COLUMN, 4, 4, 1, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_ZERO_COLUMN, 3, 8, 2, 1'b1, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 4, 8, 3, 1'b1, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_ZERO, 2, 3, 2, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_FULL_SCALE, 4, 8, 0, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_IID, 1, 1, 0, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_ZERO_COLUMN, 4, 16, 1));
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 4, 16, 3, 1'b0, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_FULL_SCALE, 4, 16, 0));
    add(make_tile(KIND_NORMAL, CHAN_TINY, 3, 13, 1));
    add(make_tile(KIND_NORMAL, CHAN_ZERO, 2, 11, 2));
    add(make_tile(KIND_NORMAL, CHAN_ZERO_COLUMN, 8, 16, 1));
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 8, 16, 3, 1'b0, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 7, 9, 2));
    add(make_tile(KIND_NORMAL, CHAN_FULL_SCALE, 8, 8, 0));
    add(make_tile(KIND_NORMAL, CHAN_TINY, 6, 14, 1));
    add(make_tile(KIND_NORMAL, CHAN_ZERO, 5, 5, 2));

    // Inputs that normalize to +4096, with N and M changing from tile to
    // tile as in a job sweep
    foreach (sweep_ports[i]) begin
      add(make_tile(KIND_NORMAL, CHAN_EDGE, 1, sweep_ports[i], i % 4));
    end
    for (n = 1; n <= TEST_LAYERS; n++) begin
      for (m = n; m <= PORTS; m++) begin
        if (!full_sweep && (m > PART_PORTS || n > PART_LAYERS) && (m + n) % 3 != 0) continue;
        add(make_tile(
            KIND_NORMAL,
            (m % 3 == 0) ? CHAN_SIGMA_EDGE : CHAN_EDGE,
            n,
            m,
            (n + 2 * m) % 4,
            (m % 2 == 0)
            ));
      end
    end

    // Passed-on tiles between decompositions, and kills at and after the
    // take
    add(make_tile(KIND_KILLED, CHAN_IID, 2, 4, 1));
    add(make_tile(KIND_NORMAL, CHAN_CORRELATED, 3, 5, 2));
    add(make_tile(KIND_EMPTY, CHAN_IID, 1, 1, 0));
    add(make_tile(KIND_SLOT_KILL, CHAN_IID, 4, 8, 3));
    add(make_tile(KIND_RELOAD, CHAN_IID, 4, 8, 3));
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 2, 8, 3, 1'b1));
    add(make_tile(KIND_RELOAD, CHAN_IID, 2, 2, 1));
    add(make_tile(KIND_RELOAD, CHAN_IID, 4, 16, 2));
    add(make_tile(KIND_KILLED, CHAN_IID, 4, 16, 3));
    add(make_tile(KIND_NORMAL, CHAN_IID, 3, 12, 1));
    add(make_tile(KIND_SLOT_KILL, CHAN_IID, 4, 12, 2));
    add(make_tile(KIND_LATE_KILL, CHAN_IID, 4, 14, 0));
    add(make_tile(KIND_NORMAL, CHAN_IID, 2, 9, 3));
    add(make_tile(KIND_EMPTY, CHAN_IID, 4, 16, 1));
    add(make_tile(KIND_RELOAD, CHAN_IID, 8, 16, 2));
    add(make_tile(KIND_NORMAL, CHAN_IID, 2, 3, 1));
    add(make_tile(KIND_KILLED, CHAN_IID, 8, 12, 3));
    add(make_tile(KIND_NORMAL, CHAN_IID, 8, 16, 0));
    add(make_tile(KIND_SLOT_KILL, CHAN_IID, 6, 10, 2));
    add(make_tile(KIND_RELOAD, CHAN_IID, 5, 7, 1));
    add(make_tile(KIND_NORMAL, CHAN_IID, 4, 12, 1, 1'b1));
    add(make_tile(KIND_LATE_KILL, CHAN_IID, 7, 15, 0));
    add(make_tile(KIND_NORMAL, CHAN_IID, 5, 16, 3));
    add(make_tile(KIND_NORMAL, CHAN_IID, 3, 4, 2, 1'b1));
    add(make_tile(KIND_EMPTY, CHAN_IID, 8, 16, 1));
    add(make_tile(KIND_NORMAL, CHAN_IID, 6, 6, 3));
    add(make_tile(KIND_KILLED, CHAN_IID, 4, 8, 3, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_IID, 3, 6, 1, 1'b1));
    add(make_tile(KIND_SLOT_KILL, CHAN_IID, 3, 4, 2, 1'b1));
    add(make_tile(KIND_EMPTY, CHAN_IID, 4, 8, 3));
    add(make_tile(KIND_LATE_KILL, CHAN_IID, 4, 8, 3, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_IID, 2, 5, 0));
    add(make_tile(KIND_NORMAL, CHAN_IID, 4, 4, 2, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_IID, 1, 3, 1));
    add(make_tile(KIND_LATE_KILL, CHAN_CORRELATED, 2, 6, 1, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_IID, 3, 3, 3));
    add(make_tile(KIND_NORMAL, CHAN_IID, 2, 7, 2));
    add(make_tile(KIND_NORMAL, CHAN_IID, 4, 6, 1));
    add(make_tile(KIND_LATE_KILL, CHAN_IID, 3, 8, 0));
    add(make_tile(KIND_NORMAL, CHAN_IID, 4, 8, 3, 1'b1));
    add(make_tile(KIND_NORMAL, CHAN_IID, 2, 4, 1));
    add(make_tile(KIND_NORMAL, CHAN_IID, 3, 5, 2, 1'b1));

    // The drain held back until later tiles wait for parts, between their
    // parts and at their take. Behind a wide tile of two parts, the third
    // PERMUTE tile of four parts waits for the wide tile's drain after its
    // second part.
    for (int i = 0; i < 8; i++) begin
      n = (i < 6) ? 4 : 2 + i % 2;
      m = (i == 0) ? PORTS : (i < 6) ? pick(n, PART_PORTS) : pick(n, PORTS);
      add(make_tile(
          KIND_NORMAL, chan_e'(pick(0, CHAN_KINDS - 1)), n, m, pick(0, 3), i != 0 && i != 7), 0,
          pick(4000, 6000));
    end

    // Random sizes and kinds with the store held full and channels late. A
    // late kill is followed by three decomposed tiles, so that the kill is
    // raised before the next tile of its tag is filled.
    for (int i = 0; i < random_count; i++) begin
      n = pick(1, TEST_LAYERS);
      m = pick(n, PORTS);
      mod = pick(0, 3);
      chan = chan_e'(pick(0, CHAN_KINDS - 1));
      case ($urandom() % 12)
        0:       kind = KIND_KILLED;
        1:       kind = KIND_RELOAD;
        2:       kind = KIND_SLOT_KILL;
        3:       kind = (n > 1) ? KIND_LATE_KILL : KIND_NORMAL;
        default: kind = KIND_NORMAL;
      endcase
      add(make_tile(kind, chan, n, m, mod, pick(0, 1) == 1), pick(0, 3) == 0 ? pick(0, 900) : 0,
          pick(0, 2) == 0 ? 0 : pick(0, 5000));
      if (kind == KIND_LATE_KILL) begin
        for (int j = 0; j < 3; j++) begin
          n = pick(2, TEST_LAYERS);
          add(make_tile(KIND_NORMAL, CHAN_IID, n, pick(n, PORTS), pick(0, 3)), 0, pick(0, 1) * pick(
              0, 2500));
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int watchdog_cycles = 6000000;

  task automatic run_tiles(input tile_c tiles[$]);
    fork
      begin
        foreach (tiles[i]) begin
          to_drain.push_back(tiles[i]);
          fill_tile(tiles[i]);
        end
      end
      begin
        foreach (tiles[i]) begin
          while (to_drain.size() == 0) @(negedge clk);
          drain_tile(to_drain.pop_front());
        end
      end
    join
  endtask

  // Reset in the middle of traffic, with every driver back at rest
  task automatic reset_now();
    rst_n           = 1'b0;
    tile_dec_freed  = '0;
    regs_slot_kill  = '0;
    first_read_open = 1'b1;
    first_read_time.delete();
    to_drain.delete();
    in_fill.delete();
    store_reset();
    chn_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic tile_c random_tile();
    int n = pick(1, TEST_LAYERS);
    return make_tile(
        KIND_NORMAL,
        chan_e'(pick(
            0, CHAN_KINDS - 1
        )),
        n,
        pick(
            n, PORTS
        ),
        pick(
            0, 3
        ),
        pick(
            0, 1) == 1
    );
  endfunction

  // Interval, latency and span of one group of tiles
  task automatic check_group(input int group);
    tile_c  first;
    tile_c  last;
    longint decompositions;
    longint cycles;
    longint span;
    longint expected;
    real    interval;
    first = plan[group_first[group]];
    last = plan[group_last[group]];
    decompositions = 0;
    expected = 0;
    for (int i = group_first[group] + 1; i <= group_last[group]; i++) begin
      decompositions += plan[i].decompositions();
      expected += longint'(plan[i].decompositions()) * interval_of(plan[i].n);
    end
    cycles = last.done_time - first.done_time;
    interval = real'(cycles) / real'(decompositions);
    span = last.span;
    $display(
        "tb_ms_sqrd: %s N %0d, %0d tiles: interval %0.2f cycles, latency L %0d, %0d cycles from first read to last record",
        first.permute ? "PERMUTE" : "normal", first.n, group_last[group] - group_first[group] + 1,
        interval, last.latency, span);
    checks++;
    if (cycles != expected) begin
      fail($sformatf(
           "group %0d interval %0.2f, expected %0d cycles", group, interval, interval_of(first.n)));
    end
    for (int i = group_first[group] + int'(group_change[group]); i <= group_last[group]; i++) begin
      checks++;
      if (plan[i].span != longint'(plan[i].decompositions() - 1) * interval_of(
              plan[i].n
          ) + plan[i].latency) begin
        fail($sformatf(
             "tile %0d of group %0d: %0d cycles from first read to last record, expected %0d",
             i,
             group,
             plan[i].span,
             (plan[i].decompositions() - 1) * interval_of(
                 plan[i].n
             ) + plan[i].latency
             ));
      end
    end
  endtask

  initial begin
    tile_c reset_tiles[$];
    tile_c later_tiles[$];
    int    planned;
    int    planned_parts;
    int    handovers_before;
    int    parts_after;
    longint latency_min;
    longint latency_max;

    if ($value$plusargs("watchdog=%d", watchdog_cycles)) begin
    end
    if ($value$plusargs("tiles=%d", random_count)) begin
    end
    full_sweep = $test$plusargs("full");
    build_plan();
    planned = plan.size();
    planned_parts = 0;
    foreach (plan[i]) planned_parts += plan[i].parts;
    for (int i = 0; i < 4; i++) reset_tiles.push_back(random_tile());
    for (int i = 0; i < 6; i++) begin
      later_tiles.push_back(random_tile());
      later_tiles[i].drain_delay = pick(0, 1) * pick(0, 1500);
    end
    $display("tb_ms_sqrd: %0d tiles in %0d parts planned, %0d more around a reset", planned,
             planned_parts, reset_tiles.size() + later_tiles.size());

    store_reset();
    chn_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    run_tiles(plan);
    repeat (20) @(negedge clk);

    for (int group = 0; group < GROUPS; group++) check_group(group);

    // L is fixed by the schedule for every decomposed tile, and three parts
    // hide it in the normal mode
    for (int eight = 0; eight < 2; eight++) begin
      latency_min = -1;
      latency_max = 0;
      foreach (plan[i]) begin
        if ((plan[i].n > PART_LAYERS) != eight) continue;
        if (plan[i].kind == KIND_NORMAL || plan[i].kind == KIND_LATE_KILL) begin
          checks++;
          if (plan[i].latency != latency_of(plan[i].n)) begin
            fail($sformatf(
                 "tile %0d latency L %0d, expected %0d", i, plan[i].latency, latency_of(plan[i].n)
                 ));
          end
        end
        if (plan[i].latency >= 0) begin
          if (latency_min < 0 || plan[i].latency < latency_min) latency_min = plan[i].latency;
          if (plan[i].latency > latency_max) latency_max = plan[i].latency;
        end
      end
      $display("tb_ms_sqrd: latency L from %0d to %0d cycles over the decomposed tiles of %s",
               latency_min, latency_max, eight ? "5 to 8 layers" : "up to 4 layers");
      checks++;
      if (latency_min < 0 || longint'((SUBCARRIERS - 1) * (eight ? INTERVAL8 : INTERVAL)) +
          latency_max > longint'(eight ? HIDE_LIMIT8 : HIDE_LIMIT)) begin
        fail($sformatf("latency %0d is not hidden by three tiles in flight", latency_max));
      end
      checks++;
      if (latency_max > (eight ? LATENCY_LIMIT8 : LATENCY_LIMIT)) begin
        fail($sformatf(
             "latency %0d is above the bound of %0d",
             latency_max,
             eight ? LATENCY_LIMIT8 : LATENCY_LIMIT
             ));
      end
    end
    checks++;
    if (handovers != planned_parts) begin
      fail($sformatf("%0d handovers for %0d parts of %0d tiles", handovers, planned_parts, planned
           ));
    end
    if (decomposed_tiles == 0) fail("no tile was decomposed");
    if (permute_tiles == 0) fail("no PERMUTE tile was decomposed");
    if (part_waits == 0) fail("the decomposition store never held a channel back");
    if (tile_gaps == 0) fail("no tile waited for a part between its parts");
    if (late_kills == 0) fail("no slot was killed after its take");
    if (wide_tiles == 0 || wide_takes == 0) fail("no wide tile was decomposed");

    // Reset while tiles are in flight, then a checked run from reset
    fork
      run_tiles(reset_tiles);
      repeat (pick(400, 3000)) @(negedge clk);
    join_any
    disable fork;
    reset_now();
    handovers_before = handovers;
    parts_after = 0;
    foreach (later_tiles[i]) parts_after += later_tiles[i].parts;
    run_tiles(later_tiles);
    repeat (20) @(negedge clk);
    checks++;
    if (handovers - handovers_before != parts_after) begin
      fail($sformatf(
           "%0d handovers after reset for %0d parts", handovers - handovers_before, parts_after));
    end

    checks++;
    if (ms_model_invariant_errors() != 0) fail("the model reported invariant errors");

    $display("tb_ms_sqrd: %0d tiles, %0d decomposed, %0d PERMUTE, %0d cycles", tiles_drained,
             decomposed_tiles, permute_tiles, cycle);
    $display(
        "tb_ms_sqrd: %0d cycles with all parts held, %0d of them holding a channel back, %0d waits between parts, %0d late kills",
        all_held, part_waits, tile_gaps, late_kills);
    $display("tb_ms_sqrd: %0d wide tiles, %0d takes of several parts", wide_tiles, wide_takes);
    $display("tb_ms_sqrd: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "tb_ms_sqrd: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (watchdog_cycles) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "tb_ms_sqrd: watchdog after %0d cycles", watchdog_cycles);
  end

endmodule
