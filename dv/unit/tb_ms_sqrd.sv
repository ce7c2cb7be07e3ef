// ============================================================================
// tb_ms_sqrd.sv : sorted QR decomposition against the reference model
// ============================================================================

module tb_ms_sqrd;

  localparam int SUBCARRIERS = 12;
  localparam int LAYERS = 4;
  localparam int PORTS = 8;
  localparam int BANKS = 8;
  localparam int CHN_ROWS = 49;
  localparam int CHN_WORDS = CHN_ROWS * BANKS;
  localparam int NOISE_WORD = 384;
  localparam int RREC_WORDS = 16;
  localparam int DEC_PARTS = 3;
  localparam int DESC_W = 512;
  localparam int INTERVAL_LIMIT = 48;
  localparam int HIDE_LIMIT = 1344;
  localparam int ERROR_LIMIT = 20;
  localparam real TWO_PI = 6.283185307179586;

  // Tile record fields
  localparam int TI_TILE = 2;
  localparam int TI_RELOAD = 11;
  localparam int TI_KILL = 13;
  localparam int TI_LAST = 14;
  localparam int TI_EMPTY = 15;

  // Descriptor fields of N, M and MOD
  localparam int D_N = 32;
  localparam int D_M = 36;
  localparam int D_MOD = 40;

  typedef enum int {
    KIND_NORMAL,
    KIND_RELOAD,
    KIND_KILLED,
    KIND_EMPTY,
    KIND_SLOT_KILL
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

  import "DPI-C" function int ms_model_qr(
    input int n,
    input int m,
    input int mod,
    input int h[64],
    input int unsigned noise,
    output int unsigned rrec[16],
    output int qh[64]
  );

  import "DPI-C" function int ms_model_invariant_errors();

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;

  logic [2047:0] regs_slot_desc = '0;
  logic [   3:0] regs_slot_kill = '0;

  logic [   7:0] dma_vec_wr_en = '0;
  logic [  63:0] dma_vec_wr_row = '0;
  logic [ 255:0] dma_vec_wr_data = '0;
  logic          tile_vec_fill_ready;
  logic          tile_vec_drain_valid;
  logic [  15:0] tile_vec_drain_info;
  logic [ 255:0] tile_vec_rd_data;

  logic [   7:0] dma_chn_wr_en = '0;
  logic          dma_chn_wr_half = 1'b0;
  logic [  47:0] dma_chn_wr_row = '0;
  logic [ 255:0] dma_chn_wr_data = '0;
  logic          tile_chn_fill_ready;
  logic          dma_chn_fill_done = 1'b0;
  logic [  15:0] dma_chn_fill_info = '0;
  logic          sqrd_chn_rd_en;
  logic          sqrd_chn_rd_half;
  logic [  47:0] sqrd_chn_rd_row;
  logic [ 255:0] tile_chn_rd_data;
  logic          tile_chn_drain_valid;
  logic [  15:0] tile_chn_drain_info;
  logic          sqrd_chn_drain_done;

  logic          sqrd_q_wr_en;
  logic [   1:0] sqrd_q_wr_part;
  logic [   5:0] sqrd_q_wr_addr;
  logic [ 255:0] sqrd_q_wr_data;
  logic          sqrd_r_wr_en;
  logic [   1:0] sqrd_r_wr_part;
  logic [   3:0] sqrd_r_wr_addr;
  logic [ 511:0] sqrd_r_wr_data;
  logic          tile_dec_fill_ready;
  logic          sqrd_dec_fill_done;
  logic [  15:0] sqrd_dec_fill_info;
  logic          rot_q_rd_en = 1'b0;
  logic [   1:0] rot_q_rd_part = '0;
  logic [   5:0] rot_q_rd_addr = '0;
  logic [ 255:0] tile_q_rd_data;
  logic          rot_r_rd_en = 1'b0;
  logic [   1:0] rot_r_rd_part = '0;
  logic [   3:0] rot_r_rd_addr = '0;
  logic [ 511:0] tile_r_rd_data;
  logic          tile_dec_drain_valid;
  logic [  15:0] tile_dec_drain_info;
  logic          rot_dec_drain_done = 1'b0;

  always #1 clk = ~clk;

  ms_tile u_tile (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dma_vec_wr_en       (dma_vec_wr_en),
      .dma_vec_wr_half     (1'b0),
      .dma_vec_wr_row      (dma_vec_wr_row),
      .dma_vec_wr_data     (dma_vec_wr_data),
      .tile_vec_fill_ready (tile_vec_fill_ready),
      .dma_vec_fill_done   (1'b0),
      .dma_vec_fill_info   (16'd0),
      .rot_vec_rd_en       (1'b0),
      .rot_vec_rd_half     (1'b0),
      .rot_vec_rd_row      (64'd0),
      .tile_vec_rd_data    (tile_vec_rd_data),
      .tile_vec_drain_valid(tile_vec_drain_valid),
      .tile_vec_drain_info (tile_vec_drain_info),
      .rot_vec_drain_done  (1'b0),
      .dma_chn_wr_en       (dma_chn_wr_en),
      .dma_chn_wr_half     (dma_chn_wr_half),
      .dma_chn_wr_row      (dma_chn_wr_row),
      .dma_chn_wr_data     (dma_chn_wr_data),
      .tile_chn_fill_ready (tile_chn_fill_ready),
      .dma_chn_fill_done   (dma_chn_fill_done),
      .dma_chn_fill_info   (dma_chn_fill_info),
      .sqrd_chn_rd_en      (sqrd_chn_rd_en),
      .sqrd_chn_rd_half    (sqrd_chn_rd_half),
      .sqrd_chn_rd_row     (sqrd_chn_rd_row),
      .tile_chn_rd_data    (tile_chn_rd_data),
      .tile_chn_drain_valid(tile_chn_drain_valid),
      .tile_chn_drain_info (tile_chn_drain_info),
      .sqrd_chn_drain_done (sqrd_chn_drain_done),
      .sqrd_q_wr_en        (sqrd_q_wr_en),
      .sqrd_q_wr_part      (sqrd_q_wr_part),
      .sqrd_q_wr_addr      (sqrd_q_wr_addr),
      .sqrd_q_wr_data      (sqrd_q_wr_data),
      .sqrd_r_wr_en        (sqrd_r_wr_en),
      .sqrd_r_wr_part      (sqrd_r_wr_part),
      .sqrd_r_wr_addr      (sqrd_r_wr_addr),
      .sqrd_r_wr_data      (sqrd_r_wr_data),
      .tile_dec_fill_ready (tile_dec_fill_ready),
      .sqrd_dec_fill_done  (sqrd_dec_fill_done),
      .sqrd_dec_fill_info  (sqrd_dec_fill_info),
      .rot_q_rd_en         (rot_q_rd_en),
      .rot_q_rd_part       (rot_q_rd_part),
      .rot_q_rd_addr       (rot_q_rd_addr),
      .tile_q_rd_data      (tile_q_rd_data),
      .rot_r_rd_en         (rot_r_rd_en),
      .rot_r_rd_part       (rot_r_rd_part),
      .rot_r_rd_addr       (rot_r_rd_addr),
      .tile_r_rd_data      (tile_r_rd_data),
      .tile_dec_drain_valid(tile_dec_drain_valid),
      .tile_dec_drain_info (tile_dec_drain_info),
      .rot_dec_drain_done  (rot_dec_drain_done)
  );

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
      .sqrd_dec_fill_done  (sqrd_dec_fill_done),
      .sqrd_dec_fill_info  (sqrd_dec_fill_info),
      .rot_dec_drain_done  (rot_dec_drain_done)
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
  class tile_c;
    kind_e              kind;
    chan_e              chan;
    int                 n;
    int                 m;
    int                 mod;
    int                 tag;
    int                 index;
    bit                 measure;
    int                 drain_delay;
    int                 fill_gap;
    logic        [15:0] info;
    logic        [15:0] expect_info;
    logic        [31:0] words       [  CHN_WORDS];
    int unsigned        rrec        [SUBCARRIERS] [RREC_WORDS];
    int                 qh          [SUBCARRIERS] [        64];
  endclass

  tile_c plan[$];
  tile_c to_drain[$];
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

  // Every subcarrier puts its largest part (or sigma) on the edge, at a
  // random entry and mostly with a positive sign
  function automatic void edge_tile(input tile_c t, input bit on_sigma);
    int          hw        [64];
    int unsigned rrec      [16];
    int          qh        [64];
    int          scale;
    int          magnitude;
    int          bound;
    int          sigma;
    int          row;
    int          column;
    int          part;
    int unsigned noise;
    int          status;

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
      for (int i = 0; i < 64; i++) hw[i] = 0;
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
      status = ms_model_qr(t.n, t.m, t.mod, hw, noise, rrec, qh);
      if (status < 0) fail($sformatf("model refused n %0d m %0d", t.n, t.m));
      for (int w = 0; w < RREC_WORDS; w++) t.rrec[sc][w] = rrec[w];
      for (int i = 0; i < 64; i++) t.qh[sc][i] = qh[i];
    end
  endfunction

  // Builds a tile and its expected results from the model
  function automatic tile_c make_tile(input kind_e kind, input chan_e chan, input int n,
                                      input int m, input int mod, input bit no_noise = 1'b0);
    tile_c       t = new();
    cmat_t       h;
    int          hw        [64];
    int unsigned rrec      [16];
    int          qh        [64];
    real         amp;
    real         level;
    real         sigma;
    int          re;
    int          im;
    int unsigned noise;
    int          status;

    t.kind  = kind;
    t.chan  = chan;
    t.n     = n;
    t.m     = m;
    t.mod   = mod;
    t.tag   = tiles_made % 4;
    t.index = tiles_made % 273;
    tiles_made++;
    t.info = '0;
    t.info[1:0] = t.tag[1:0];
    t.info[TI_TILE+:9] = t.index[8:0];
    t.info[TI_LAST] = ($urandom() % 4 == 0);
    foreach (t.words[i]) t.words[i] = $urandom();

    case (kind)
      KIND_RELOAD: begin
        t.info[TI_RELOAD] = 1'b1;
        for (int sc = 0; sc < SUBCARRIERS; sc++) begin
          for (int w = 0; w < RREC_WORDS; w++) t.rrec[sc][w] = t.words[RREC_WORDS*sc+w];
        end
      end
      KIND_KILLED: t.info[TI_KILL] = 1'b1;
      KIND_EMPTY: begin
        t.info[TI_KILL]  = 1'b1;
        t.info[TI_LAST]  = 1'b1;
        t.info[TI_EMPTY] = 1'b1;
      end
      default: ;
    endcase
    t.expect_info = t.info;
    if (kind == KIND_SLOT_KILL) t.expect_info[TI_KILL] = 1'b1;

    if (kind == KIND_NORMAL && (chan == CHAN_EDGE || chan == CHAN_SIGMA_EDGE)) begin
      edge_tile(t, chan == CHAN_SIGMA_EDGE);
    end else if (kind == KIND_NORMAL) begin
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
        for (int i = 0; i < 64; i++) hw[i] = 0;
        for (int r = 0; r < m; r++) begin
          for (int c = 0; c < n; c++) begin
            re = quantize(amp * h[2*(LAYERS*r+c)]);
            im = quantize(amp * h[2*(LAYERS*r+c)+1]);
            hw[2*(r*n+c)] = re;
            hw[2*(r*n+c)+1] = im;
            t.words[sc*n*m+r*n+c] = {im[15:0], re[15:0]};
          end
        end
        status = ms_model_qr(n, m, mod, hw, noise, rrec, qh);
        if (status < 0) fail($sformatf("model refused n %0d m %0d", n, m));
        for (int w = 0; w < RREC_WORDS; w++) t.rrec[sc][w] = rrec[w];
        for (int i = 0; i < 64; i++) t.qh[sc][i] = qh[i];
      end
    end
    return t;
  endfunction

  // --------------------------------------------------------------------------
  // Channel store filler
  // --------------------------------------------------------------------------
  logic fill_half = 1'b0;
  int   tiles_filled = 0;

  task automatic fill_tile(input tile_c t);
    repeat (t.fill_gap) @(negedge clk);
    while (!tile_chn_fill_ready) @(negedge clk);
    if (t.kind == KIND_NORMAL || t.kind == KIND_RELOAD) begin
      for (int row = 0; row < CHN_ROWS; row++) begin
        dma_chn_wr_en   = '1;
        dma_chn_wr_half = fill_half;
        dma_chn_wr_row  = {BANKS{row[5:0]}};
        for (int bank = 0; bank < BANKS; bank++) begin
          dma_chn_wr_data[32*bank+:32] = t.words[BANKS*row+bank];
        end
        @(negedge clk);
      end
      dma_chn_wr_en = '0;
    end

    // The slot of a tile is set while no earlier tile of that tag is left
    // ahead of the decomposition
    regs_slot_desc[DESC_W*t.tag+D_N+:3]   = t.n[2:0];
    regs_slot_desc[DESC_W*t.tag+D_M+:4]   = t.m[3:0];
    regs_slot_desc[DESC_W*t.tag+D_MOD+:2] = t.mod[1:0];
    regs_slot_kill[t.tag]                 = (t.kind == KIND_SLOT_KILL);

    dma_chn_fill_done                     = 1'b1;
    dma_chn_fill_info                     = t.info;
    @(negedge clk);
    dma_chn_fill_done = 1'b0;
    fill_half = !fill_half;
    tiles_filled++;
  endtask

  // --------------------------------------------------------------------------
  // Decomposition store drainer
  // --------------------------------------------------------------------------
  int drain_part = 0;
  int tiles_drained = 0;
  int normal_tiles = 0;

  task automatic drain_tile(input tile_c t);
    logic [511:0] expected;
    while (!tile_dec_drain_valid) @(negedge clk);
    repeat (t.drain_delay) @(negedge clk);
    expect_value($sformatf("tile %0d info", tiles_drained), 512'(tile_dec_drain_info),
                 512'(t.expect_info));

    // Read data leaves the store's register two cycles after the read, so
    // each check runs one read behind
    if (t.kind == KIND_NORMAL || t.kind == KIND_RELOAD) begin
      rot_r_rd_en   = 1'b1;
      rot_r_rd_part = drain_part[1:0];
      for (int read = 0; read <= SUBCARRIERS; read++) begin
        int sc;
        sc = read - 1;
        if (read < SUBCARRIERS) begin
          rot_r_rd_addr = read[3:0];
        end else begin
          rot_r_rd_en = 1'b0;
        end
        @(negedge clk);
        if (read == 0) continue;
        for (int w = 0; w < RREC_WORDS; w++) expected[32*w+:32] = t.rrec[sc][w];
        expect_value($sformatf(
                     "tile %0d (n %0d m %0d mod %0d chan %s) sc %0d R record",
                     tiles_drained,
                     t.n,
                     t.m,
                     t.mod,
                     t.chan.name(),
                     sc
                     ), tile_r_rd_data, expected);
      end
    end

    if (t.kind == KIND_NORMAL) begin
      rot_q_rd_en   = 1'b1;
      rot_q_rd_part = drain_part[1:0];
      for (int read = 0; read <= SUBCARRIERS * t.n; read++) begin
        int sc;
        int k;
        sc = (read - 1) / t.n;
        k  = (read - 1) % t.n;
        if (read < SUBCARRIERS * t.n) begin
          rot_q_rd_addr = 6'(4 * (read / t.n) + read % t.n);
        end else begin
          rot_q_rd_en = 1'b0;
        end
        @(negedge clk);
        if (read == 0) continue;
        begin
          expected = '0;
          for (int port = 0; port < PORTS; port++) begin
            expected[32*port+:16]    = 16'(t.qh[sc][2*(8*k+port)]);
            expected[32*port+16+:16] = 16'(t.qh[sc][2*(8*k+port)+1]);
          end
          expect_value($sformatf(
                       "tile %0d (n %0d m %0d mod %0d chan %s) sc %0d Q^H row %0d",
                       tiles_drained,
                       t.n,
                       t.m,
                       t.mod,
                       t.chan.name(),
                       sc,
                       k
                       ), {256'd0, tile_q_rd_data}, expected);
        end
      end
      normal_tiles++;
    end

    rot_dec_drain_done = 1'b1;
    @(negedge clk);
    rot_dec_drain_done = 1'b0;
    drain_part = (drain_part + 1) % DEC_PARTS;
    tiles_drained++;
  endtask

  // --------------------------------------------------------------------------
  // Interval and latency
  // --------------------------------------------------------------------------
  // L runs from the first channel read of a tile to the R write of its
  // subcarrier 0. The interval is taken between handovers of the measured
  // tiles, which run with the store never full and the channels always in.
  longint cycle = 0;
  bit     first_read_open = 1'b1;
  longint first_read_time        [$];
  longint latency_max = 0;
  int     latency_count = 0;
  longint handover_time          [$];
  int     handovers = 0;
  int     part_waits = 0;

  always @(posedge clk) begin : b_measure
    longint latency;
    cycle <= cycle + 1;
    if (!rst_n) begin
      first_read_open <= 1'b1;
      first_read_time.delete();
    end else begin
      if (sqrd_chn_rd_en && first_read_open) begin
        first_read_time.push_back(cycle);
        first_read_open <= 1'b0;
      end
      if (sqrd_chn_drain_done) first_read_open <= 1'b1;
      if (sqrd_r_wr_en && sqrd_r_wr_addr == 4'd0) begin
        if (first_read_time.size() == 0) begin
          fail("R record written before any channel read");
        end else begin
          latency = cycle - first_read_time.pop_front();
          if (latency > latency_max) latency_max = latency;
          latency_count++;
        end
      end
      if (sqrd_dec_fill_done) begin
        handover_time.push_back(cycle);
        handovers++;
      end
      if (tile_chn_drain_valid && !tile_dec_fill_ready) part_waits++;
    end
  end

  // --------------------------------------------------------------------------
  // Plan
  // --------------------------------------------------------------------------
  function automatic void add(input tile_c t, input bit measure, input int gap, input int delay);
    t.measure     = measure;
    t.fill_gap    = gap;
    t.drain_delay = delay;
    plan.push_back(t);
  endfunction

  int random_count = 16;
  int sweep_ports[] = '{2, 6, 1, 6, 3, 8, 1, 7, 4, 2, 5, 1};
  int measured_first = -1;
  int measured_last = -1;

  task automatic build_plan();
    int n;
    int m;
    int mod;
    chan_e chan;

    // Throughput at the largest size, nothing waiting on either side
    measured_first = plan.size();
    for (int i = 0; i < 6; i++) add(make_tile(KIND_NORMAL, CHAN_IID, 4, 8, 3), 1'b1, 0, 0);
    measured_last = plan.size() - 1;

    // Every N and M back to back, modulation and channel kind in turn
    for (n = 1; n <= LAYERS; n++) begin
      for (m = n; m <= PORTS; m++) begin
        mod  = (n + m) % 4;
        chan = chan_e'((n * 3 + m) % CHAN_KINDS);
        add(make_tile(KIND_NORMAL, chan, n, m, mod), 1'b0, 0, 0);
      end
    end

    // Corner channels
    add(make_tile(KIND_NORMAL, CHAN_ZERO_COLUMN, 4, 4, 1), 1'b0, 0, 0);
    add(make_tile(KIND_NORMAL, CHAN_ZERO_COLUMN, 3, 8, 2, 1'b1), 1'b0, 0, 0);
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 4, 8, 3, 1'b1), 1'b0, 0, 0);
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 4, 4, 3), 1'b0, 0, 0);
    add(make_tile(KIND_NORMAL, CHAN_IID, 1, 1, 0), 1'b0, 0, 0);
    add(make_tile(KIND_NORMAL, CHAN_ZERO, 2, 3, 2), 1'b0, 0, 0);
    add(make_tile(KIND_NORMAL, CHAN_FULL_SCALE, 4, 8, 0), 1'b0, 0, 0);
    add(make_tile(KIND_NORMAL, CHAN_TINY, 3, 7, 1), 1'b0, 0, 0);

    // Inputs that normalize to +4096, with N and M changing from tile to
    // tile as in a job sweep
    foreach (sweep_ports[i]) begin
      add(make_tile(KIND_NORMAL, CHAN_EDGE, 1, sweep_ports[i], i % 4), 1'b0, 0, 0);
    end
    for (n = 1; n <= LAYERS; n++) begin
      for (m = n; m <= PORTS; m++) begin
        add(make_tile(KIND_NORMAL, (m % 3 == 0) ? CHAN_SIGMA_EDGE : CHAN_EDGE, n, m, (n + 2 * m) % 4
            ), 1'b0, 0, 0);
      end
    end

    // Passed-on tiles between decompositions
    add(make_tile(KIND_KILLED, CHAN_IID, 2, 4, 1), 1'b0, 0, 0);
    add(make_tile(KIND_NORMAL, CHAN_CORRELATED, 3, 5, 2), 1'b0, 0, 0);
    add(make_tile(KIND_EMPTY, CHAN_IID, 1, 1, 0), 1'b0, 0, 0);
    add(make_tile(KIND_SLOT_KILL, CHAN_IID, 4, 8, 3), 1'b0, 0, 0);
    add(make_tile(KIND_RELOAD, CHAN_IID, 4, 8, 3), 1'b0, 0, 0);
    add(make_tile(KIND_NORMAL, CHAN_CONDITION, 2, 8, 3), 1'b0, 0, 0);
    add(make_tile(KIND_RELOAD, CHAN_IID, 2, 2, 1), 1'b0, 0, 0);
    add(make_tile(KIND_KILLED, CHAN_IID, 4, 8, 3), 1'b0, 0, 0);
    add(make_tile(KIND_EMPTY, CHAN_IID, 4, 8, 3), 1'b0, 0, 0);

    // Random sizes and kinds with the store held full and channels late
    for (int i = 0; i < random_count; i++) begin
      kind_e kind;
      n    = pick(1, LAYERS);
      m    = pick(n, PORTS);
      mod  = pick(0, 3);
      chan = chan_e'(pick(0, CHAN_KINDS - 1));
      case ($urandom() % 10)
        0:       kind = KIND_KILLED;
        1:       kind = KIND_RELOAD;
        2:       kind = KIND_SLOT_KILL;
        default: kind = KIND_NORMAL;
      endcase
      add(make_tile(kind, chan, n, m, mod), 1'b0, pick(0, 3) == 0 ? pick(0, 900) : 0, pick(0, 2
          ) == 0 ? 0 : pick(0, 2500));
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int watchdog_cycles = 3000000;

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
    rst_n              = 1'b0;
    dma_chn_wr_en      = '0;
    dma_chn_fill_done  = 1'b0;
    rot_q_rd_en        = 1'b0;
    rot_r_rd_en        = 1'b0;
    rot_dec_drain_done = 1'b0;
    fill_half          = 1'b0;
    drain_part         = 0;
    to_drain.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic tile_c random_tile();
    int n = pick(1, LAYERS);
    return make_tile(KIND_NORMAL, chan_e'(pick(0, CHAN_KINDS - 1)), n, pick(n, PORTS), pick(0, 3));
  endfunction

  initial begin
    tile_c reset_tiles[$];
    tile_c later_tiles[$];
    int    planned;
    int    handovers_before;
    real   interval;

    if ($value$plusargs("watchdog=%d", watchdog_cycles)) begin
    end
    if ($value$plusargs("tiles=%d", random_count)) begin
    end
    build_plan();
    planned = plan.size();
    for (int i = 0; i < 4; i++) reset_tiles.push_back(random_tile());
    for (int i = 0; i < 6; i++) begin
      later_tiles.push_back(random_tile());
      later_tiles[i].drain_delay = pick(0, 1) * pick(0, 1500);
    end
    $display("tb_ms_sqrd: %0d tiles planned, %0d more around a reset", planned, 10);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    run_tiles(plan);
    repeat (20) @(negedge clk);
    handovers_before = handovers;

    // Interval over the measured tiles, which hand over one after another
    interval = real'(handover_time[measured_last] - handover_time[measured_first]) /
               real'((measured_last - measured_first) * SUBCARRIERS);
    $display("tb_ms_sqrd: decomposition interval %0.2f cycles, latency L %0d cycles", interval,
             latency_max);
    checks++;
    if (interval > real'(INTERVAL_LIMIT)) begin
      fail($sformatf("interval %0.2f is above %0d cycles", interval, INTERVAL_LIMIT));
    end
    checks++;
    if (latency_count == 0 || longint'((SUBCARRIERS - 1) * INTERVAL_LIMIT) + latency_max >
        longint'(HIDE_LIMIT)) begin
      fail($sformatf(
           "latency %0d over %0d records is not hidden by three parts", latency_max, latency_count
           ));
    end
    checks++;
    if (handovers != planned) begin
      fail($sformatf("%0d handovers for %0d tiles", handovers, planned));
    end
    if (normal_tiles == 0) fail("no tile was decomposed");
    if (part_waits == 0) fail("the decomposition store never held a channel back");

    // Reset while tiles are in flight, then a checked run from reset
    fork
      run_tiles(reset_tiles);
      repeat (pick(400, 1600)) @(negedge clk);
    join_any
    disable fork;
    reset_now();
    handovers_before = handovers;
    run_tiles(later_tiles);
    repeat (20) @(negedge clk);
    checks++;
    if (handovers - handovers_before != later_tiles.size()) begin
      fail($sformatf(
           "%0d handovers after reset for %0d tiles",
           handovers - handovers_before,
           later_tiles.size()
           ));
    end

    checks++;
    if (ms_model_invariant_errors() != 0) fail("the model reported invariant errors");

    $display("tb_ms_sqrd: %0d tiles, %0d decomposed, %0d cycles, %0d waiting for a part",
             tiles_drained, normal_tiles, cycle, part_waits);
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
