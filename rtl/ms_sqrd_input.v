// ============================================================================
// ms_sqrd_input.v : channel read, scaling, block exponent and norms
// ============================================================================

module ms_sqrd_input (
    clk,
    rst_n,
    ofs,
    adm_kind,
    adm_sc,
    adm_base,
    adm_n,
    adm_m,
    adm_mod,
    adm_exclude,
    adm_half,
    adm_lane,
    adm_eight,
    adm_second,
    admit_normal,
    admit_base,
    sqrd_chn_rd_en,
    sqrd_chn_rd_half,
    sqrd_chn_rd_row,
    tile_chn_rd_data,
    reload_wr_en,
    reload_wr_row,
    reload_wr_data,
    hn_rows,
    ctx_exp,
    ctx_sig2,
    ctx_noise,
    ctx_sigma,
    ctx_nu,
    ctx_pivot
);

  `include "ms_defs.vh"

  parameter OFS_W = 6;
  parameter HN_ROWS_W = 3584;
  parameter NUS_W = 256;
  parameter WORD_W = 22;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [OFS_W-1:0] ofs;
  input wire [MS_SQRD_KIND_W-1:0] adm_kind;
  input wire [MS_SC_W-1:0] adm_sc;
  input wire [MS_SQRD_BASE_W-1:0] adm_base;
  input wire [MS_D_N_W-1:0] adm_n;
  input wire [MS_D_M_W:0] adm_m;
  input wire [MS_D_MOD_W-1:0] adm_mod;
  input wire [MS_MAX_LAYERS-1:0] adm_exclude;
  input wire adm_half;
  input wire adm_lane;
  input wire adm_eight;
  input wire adm_second;
  input wire admit_normal;
  input wire [MS_SQRD_BASE_W-1:0] admit_base;
  output wire sqrd_chn_rd_en;
  output wire sqrd_chn_rd_half;
  output wire [MS_BANKS*MS_CHN_ROW_W-1:0] sqrd_chn_rd_row;
  input wire [MS_BANKS*MS_BANK_DW-1:0] tile_chn_rd_data;
  output wire reload_wr_en;
  output wire [MS_SQRD_K_W-1:0] reload_wr_row;
  output wire [MS_BANKS*MS_BANK_DW-1:0] reload_wr_data;
  output wire [MS_SQRD_LANES*HN_ROWS_W-1:0] hn_rows;
  output wire [MS_EXP_W-1:0] ctx_exp;
  output wire [MS_SIG2_W-1:0] ctx_sig2;
  output wire [MS_BANK_DW-1:0] ctx_noise;
  output wire [WORD_W-1:0] ctx_sigma;
  output wire [NUS_W-1:0] ctx_nu;
  output wire [MS_SQRD_K_W-1:0] ctx_pivot;

  // --------------------------------------------------------------------------
  // Offsets within the interval
  // --------------------------------------------------------------------------
  // A subcarrier of more than 4 layers reads 16 rows over two intervals, the
  // second of which admits nothing. Its offset runs on to 95, and every step
  // after the reads runs 8 cycles later than for up to 4 layers.
  localparam IOFS_W = OFS_W + 1;
  localparam [IOFS_W-1:0] HALF_INTERVAL = MS_SQRD_INTERVAL;
  localparam [IOFS_W-1:0] EIGHT_DELAY = 8;
  localparam [IOFS_W-1:0] OFS_READ_LAST8 = 15;
  localparam [IOFS_W-1:0] OFS_READ_NOISE8 = 16;
  localparam [IOFS_W-1:0] OFS_DATA_LAST8 = 18;
  localparam [IOFS_W-1:0] OFS_MAX_LAST8 = 21;
  localparam [IOFS_W-1:0] OFS_NOISE8 = 19;
  localparam [IOFS_W-1:0] OFS_RELOAD8_LOW = 4;
  localparam [IOFS_W-1:0] OFS_RELOAD8_HIGH = 16;
  localparam [IOFS_W-1:0] RELOAD8_GROUP = 4;
  localparam RELOAD_DELAY = 4;

  wire [IOFS_W-1:0] in_ofs;
  wire [IOFS_W-1:0] in_late;

  assign in_ofs  = adm_second ? {1'b0, ofs} + HALF_INTERVAL : {1'b0, ofs};
  assign in_late = adm_eight ? in_ofs - EIGHT_DELAY : in_ofs;
  localparam [IOFS_W-1:0] OFS_READ_FIRST = 0;
  localparam [IOFS_W-1:0] OFS_READ_LAST = 7;
  localparam [IOFS_W-1:0] OFS_READ_NOISE = 8;
  localparam [IOFS_W-1:0] OFS_DATA_FIRST = 3;
  localparam [IOFS_W-1:0] OFS_DATA_LAST = 10;
  localparam [IOFS_W-1:0] OFS_MAX_FIRST = 6;
  localparam [IOFS_W-1:0] OFS_MAX_LAST = 13;
  localparam [IOFS_W-1:0] OFS_NOISE = 11;
  localparam [IOFS_W-1:0] OFS_SIGMA_A = 12;
  localparam [IOFS_W-1:0] OFS_HMAX_A = 14;
  localparam [IOFS_W-1:0] OFS_MX = 15;
  localparam [IOFS_W-1:0] OFS_EXP = 16;
  localparam [IOFS_W-1:0] OFS_SN_SUM = 17;
  localparam [IOFS_W-1:0] OFS_SN = 18;
  localparam [IOFS_W-1:0] OFS_SN2 = 19;
  localparam [IOFS_W-1:0] OFS_SIG2 = 20;
  localparam [IOFS_W-1:0] OFS_ROW_FIRST = 16;
  localparam [IOFS_W-1:0] OFS_HN_FIRST = 19;
  localparam [IOFS_W-1:0] OFS_NU_INIT = 21;
  localparam [IOFS_W-1:0] OFS_NU_FIRST = 22;
  localparam [IOFS_W-1:0] OFS_NU_LAST = 37;
  localparam [IOFS_W-1:0] OFS_PAIR = 38;
  localparam [IOFS_W-1:0] OFS_QUAD = 39;
  localparam [IOFS_W-1:0] OFS_PIVOT = 40;
  localparam [IOFS_W-1:0] OFS_SIGMA_START = 19;
  localparam [IOFS_W-1:0] OFS_RELOAD_FIRST = 1;
  localparam [IOFS_W-1:0] OFS_RELOAD_LAST = 2;

  localparam SAMPLE_W = MS_SAMPLE_W;
  localparam HN_W = MS_SQRD_HNORM_W;
  localparam NU_W = MS_SQRD_NU_W;
  localparam PROD_W = 32;
  localparam RAW_WORDS = MS_MAX_LAYERS * MS_MAX_PORTS;
  localparam RAW_INDEX_W = $clog2(RAW_WORDS);
  localparam PARTS = 2 * MS_BANKS;
  localparam ROW_PARTS = 2 * MS_MAX_LAYERS;
  localparam MSB_W = 5;
  localparam [MSB_W-1:0] NORM_MSB = MS_NORM_BITS;
  localparam integer NOISE_ROW = MS_NOISE_OFFSET / MS_BANKS;
  localparam RELOAD_PAD_W = MS_CHN_ROW_W - MS_SC_W - 1;
  localparam RELOAD8_PAD_W = MS_CHN_ROW_W - MS_SC_W - MS_SQRD_K_W;
  localparam SN_SUM_W = 33;

  genvar part;

  wire in_normal = (adm_kind == MS_SQRD_NORMAL);
  wire in_reload = (adm_kind == MS_SQRD_RELOAD);

  // An 8-layer record is 8 rows long, read in two groups of four so that
  // its copies into the result buffer miss the survivor writes
  wire in_reload8 = (adm_n > MS_PART_LAYERS[MS_D_N_W-1:0]);
  wire in_reload8_low = (in_ofs >= OFS_RELOAD8_LOW) && (in_ofs < OFS_RELOAD8_LOW + RELOAD8_GROUP);
  wire in_reload8_high = (in_ofs >= OFS_RELOAD8_HIGH) && (in_ofs < OFS_RELOAD8_HIGH + RELOAD8_GROUP);
  wire in_reload8_read = in_reload8_low || in_reload8_high;
  wire [MS_SQRD_READ_W-1:0] in_reload_index =
      !in_reload8 ? in_ofs[MS_SQRD_READ_W-1:0] - OFS_RELOAD_FIRST[MS_SQRD_READ_W-1:0] :
      in_reload8_low ? in_ofs[MS_SQRD_READ_W-1:0] - OFS_RELOAD8_LOW[MS_SQRD_READ_W-1:0] :
                       in_ofs[MS_SQRD_READ_W-1:0] - OFS_RELOAD8_HIGH[MS_SQRD_READ_W-1:0] + 3'd4;
  wire [MS_SQRD_WORDS_W-1:0] in_words = adm_n * adm_m;

  // --------------------------------------------------------------------------
  // Lattice scale of the modulation
  // --------------------------------------------------------------------------
  // The scale is decoded into a register, which lags adm_mod by a cycle.
  // adm_mod changes only at the admission offset and the scale is first read
  // at OFS_SIGMA_A, so the lag is never seen, and the decode stays out of
  // the eight sample products.
  reg [SAMPLE_W-1:0] in_scale;
  reg [SAMPLE_W-1:0] in_scale_q;

  always @(*) begin
    case (adm_mod)
      MS_MOD_QPSK:  in_scale = MS_SCALE_QPSK;
      MS_MOD_QAM16: in_scale = MS_SCALE_QAM16;
      MS_MOD_QAM64: in_scale = MS_SCALE_QAM64;
      default:      in_scale = MS_SCALE_QAM256;
    endcase
  end

  // Each layer's two sample products read a copy of their own, so that no
  // scale bit drives all eight. keep stops synthesis from joining the copies.
  (* keep *) reg [MS_MAX_LAYERS*SAMPLE_W-1:0] in_scale_layer_q;

  always @(posedge clk) begin
    in_scale_q       <= in_scale;
    in_scale_layer_q <= {MS_MAX_LAYERS{in_scale}};
  end

  // --------------------------------------------------------------------------
  // Channel reads
  // --------------------------------------------------------------------------
  // Read r covers the words base + 8 r to base + 8 r + 7, one in each bank.
  // Banks below the base's bank hold their word one row further on. The
  // store registers its read data, so the first read is issued at the
  // admission offset itself and takes its kind and base from the values
  // being admitted.
  reg                              in_rd_en_q;
  reg  [MS_BANKS*MS_CHN_ROW_W-1:0] in_rd_row_q;
  reg  [MS_BANKS*MS_CHN_ROW_W-1:0] in_rd_row;
  wire                             in_rd_admit;
  wire                             in_rd_h;
  wire                             in_rd_noise;
  wire                             in_rd_reload;
  wire [       MS_SQRD_READ_W-1:0] in_rd_index;
  wire [       MS_SQRD_BASE_W-1:0] in_rd_word;
  wire [         MS_CHN_ROW_W-1:0] in_rd_base;
  wire [        MS_BANK_SEL_W-1:0] in_rd_bank;
  wire [        MS_BANK_SEL_W-1:0] in_base_bank;

  assign in_rd_admit = (in_ofs == OFS_READ_FIRST);
  assign in_rd_h = in_rd_admit ? admit_normal :
                   in_normal && (in_ofs > OFS_READ_FIRST) &&
                   (in_ofs <= (adm_eight ? OFS_READ_LAST8 : OFS_READ_LAST));
  assign in_rd_noise = in_normal && (in_ofs == (adm_eight ? OFS_READ_NOISE8 : OFS_READ_NOISE));
  assign in_rd_reload = in_reload && (in_reload8 ? in_reload8_read :
                                      (in_ofs >= OFS_RELOAD_FIRST) && (in_ofs <= OFS_RELOAD_LAST));
  assign in_rd_index  = in_rd_reload ? in_reload_index :
                                       in_ofs[MS_SQRD_READ_W-1:0] - OFS_READ_FIRST[MS_SQRD_READ_W-1:0];
  assign in_rd_word = in_rd_admit ? admit_base : adm_base;
  assign in_rd_base = in_rd_word[MS_SQRD_BASE_W-1:MS_BANK_SEL_W] +
                      {{(MS_CHN_ROW_W - MS_SQRD_READ_W) {1'b0}}, in_rd_index};
  assign in_rd_bank = in_rd_word[MS_BANK_SEL_W-1:0];
  assign in_base_bank = adm_base[MS_BANK_SEL_W-1:0];

  always @(*) begin : b_rd_row
    integer index;
    for (index = 0; index < MS_BANKS; index = index + 1) begin
      if (in_rd_reload) begin
        in_rd_row[index*MS_CHN_ROW_W+:MS_CHN_ROW_W] = in_reload8 ?
            {{RELOAD8_PAD_W{1'b0}}, adm_sc, in_rd_index[MS_SQRD_K_W-1:0]} :
            {{RELOAD_PAD_W{1'b0}}, adm_sc, in_rd_index[0]};
      end else if (in_rd_noise) begin
        in_rd_row[index*MS_CHN_ROW_W+:MS_CHN_ROW_W] = NOISE_ROW[MS_CHN_ROW_W-1:0];
      end else begin
        in_rd_row[index*MS_CHN_ROW_W+:MS_CHN_ROW_W] =
            in_rd_base + {{(MS_CHN_ROW_W - 1) {1'b0}}, (index[MS_BANK_SEL_W-1:0] < in_rd_bank)};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_rd_en_q <= 1'b0;
    end else begin
      in_rd_en_q <= in_rd_h | in_rd_noise | in_rd_reload;
    end
  end

  always @(posedge clk) begin
    in_rd_row_q <= in_rd_row;
  end

  assign sqrd_chn_rd_en   = in_rd_en_q;
  assign sqrd_chn_rd_half = adm_half;
  assign sqrd_chn_rd_row  = in_rd_row_q;

  // --------------------------------------------------------------------------
  // Read data in word order
  // --------------------------------------------------------------------------
  reg  [MS_BANKS*MS_BANK_DW-1:0] in_words_ordered;
  reg  [         MS_BANK_DW-1:0] in_raw_q         [0:RAW_WORDS-1];
  wire                           in_h_data;
  wire [     MS_SQRD_READ_W-1:0] in_data_index;
  reg  [      MS_BANK_SEL_W-1:0] in_bank_pick;

  assign in_h_data     = in_normal && (in_ofs >= OFS_DATA_FIRST) &&
                         (in_ofs <= (adm_eight ? OFS_DATA_LAST8 : OFS_DATA_LAST));
  assign in_data_index = in_ofs[MS_SQRD_READ_W-1:0] - OFS_DATA_FIRST[MS_SQRD_READ_W-1:0];

  always @(*) begin : b_order
    integer index;
    for (index = 0; index < MS_BANKS; index = index + 1) begin
      in_bank_pick = in_base_bank + index[MS_BANK_SEL_W-1:0];
      in_words_ordered[index*MS_BANK_DW+:MS_BANK_DW] =
          tile_chn_rd_data[in_bank_pick*MS_BANK_DW+:MS_BANK_DW];
    end
  end

  always @(posedge clk) begin : b_raw
    integer index;
    if (in_h_data) begin
      for (index = 0; index < MS_BANKS; index = index + 1) begin
        in_raw_q[{
          in_data_index[RAW_INDEX_W-MS_BANK_SEL_W-1:0], index[MS_BANK_SEL_W-1:0]
        }] <= in_words_ordered[index*MS_BANK_DW+:MS_BANK_DW];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Largest magnitude
  // --------------------------------------------------------------------------
  reg [PARTS*SAMPLE_W-1:0] in_abs_q;
  reg [    4*SAMPLE_W-1:0] in_max4_q;
  reg [      SAMPLE_W-1:0] in_max1_q;
  reg [      SAMPLE_W-1:0] in_hmax_q;
  reg [PARTS*SAMPLE_W-1:0] in_abs;
  reg [    8*SAMPLE_W-1:0] in_max8;
  reg [    4*SAMPLE_W-1:0] in_max4;
  reg [    2*SAMPLE_W-1:0] in_max2;
  reg [      SAMPLE_W-1:0] in_sample;

  always @(*) begin : b_max
    integer index;
    for (index = 0; index < PARTS; index = index + 1) begin
      in_sample = in_words_ordered[index*SAMPLE_W+:SAMPLE_W];
      if ({1'b0, in_data_index, index[3:1]} < in_words) begin
        in_abs[index*SAMPLE_W+:SAMPLE_W] = in_sample[SAMPLE_W-1] ? -in_sample : in_sample;
      end else begin
        in_abs[index*SAMPLE_W+:SAMPLE_W] = {SAMPLE_W{1'b0}};
      end
    end
    for (index = 0; index < 8; index = index + 1) begin
      in_max8[index*SAMPLE_W+:SAMPLE_W] =
          (in_abs_q[2*index*SAMPLE_W+:SAMPLE_W] > in_abs_q[(2*index+1)*SAMPLE_W+:SAMPLE_W]) ?
          in_abs_q[2*index*SAMPLE_W+:SAMPLE_W] : in_abs_q[(2*index+1)*SAMPLE_W+:SAMPLE_W];
    end
    for (index = 0; index < 4; index = index + 1) begin
      in_max4[index*SAMPLE_W+:SAMPLE_W] =
          (in_max8[2*index*SAMPLE_W+:SAMPLE_W] > in_max8[(2*index+1)*SAMPLE_W+:SAMPLE_W]) ?
          in_max8[2*index*SAMPLE_W+:SAMPLE_W] : in_max8[(2*index+1)*SAMPLE_W+:SAMPLE_W];
    end
    for (index = 0; index < 2; index = index + 1) begin
      in_max2[index*SAMPLE_W+:SAMPLE_W] =
          (in_max4_q[2*index*SAMPLE_W+:SAMPLE_W] > in_max4_q[(2*index+1)*SAMPLE_W+:SAMPLE_W]) ?
          in_max4_q[2*index*SAMPLE_W+:SAMPLE_W] : in_max4_q[(2*index+1)*SAMPLE_W+:SAMPLE_W];
    end
  end

  always @(posedge clk) begin
    in_abs_q <= in_abs;
    in_max4_q <= in_max4;
    in_max1_q <= (in_max2[0+:SAMPLE_W] > in_max2[SAMPLE_W+:SAMPLE_W]) ? in_max2[0+:SAMPLE_W] :
                                                                       in_max2[SAMPLE_W+:SAMPLE_W];
    if (in_ofs == OFS_MAX_FIRST) begin
      in_hmax_q <= in_max1_q;
    end else if ((in_ofs > OFS_MAX_FIRST) && (in_ofs <= (adm_eight ? OFS_MAX_LAST8 : OFS_MAX_LAST)) &&
                 (in_max1_q > in_hmax_q)) begin
      in_hmax_q <= in_max1_q;
    end
  end

  // --------------------------------------------------------------------------
  // Block exponent and sigma
  // --------------------------------------------------------------------------
  reg  [MS_BANK_DW-1:0] in_noise_q;
  reg  [    PROD_W-1:0] in_sigma_a_q;
  reg  [    PROD_W-1:0] in_hmax_a_q;
  reg  [    PROD_W-1:0] in_mx_q;
  reg  [  MS_EXP_W-1:0] in_exp_q;
  reg  [  SN_SUM_W-1:0] in_sn_sum_q;
  reg  [      HN_W-1:0] in_sn_q;
  reg  [      NU_W-1:0] in_sn2_q;
  reg  [ MS_SIG2_W-1:0] in_sig2_q;
  reg  [     MSB_W-1:0] in_msb;
  wire [    PROD_W-1:0] in_sigma_ps;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  SN_SUM_W-1:0] in_sn_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin : b_msb
    integer index;
    in_msb = {MSB_W{1'b0}};
    for (index = 0; index < PROD_W; index = index + 1) begin
      if (in_mx_q[index]) begin
        in_msb = index[MSB_W-1:0];
      end
    end
  end

  assign in_sigma_ps   = in_sigma_a_q >> MS_NW_SIGMA_FRAC;
  assign in_sn_shifted = in_sn_sum_q >> (in_exp_q + MS_NW_SIGMA_FRAC);

  always @(posedge clk) begin
    if (in_ofs == (adm_eight ? OFS_NOISE8 : OFS_NOISE)) begin
      in_noise_q <= tile_chn_rd_data[MS_BANK_DW-1:0];
    end
    if (in_late == OFS_SIGMA_A) begin
      in_sigma_a_q <= in_noise_q[MS_NW_SIGMA_LSB+:MS_NW_SIGMA_W] * in_scale_q;
    end
    if (in_late == OFS_HMAX_A) begin
      in_hmax_a_q <= in_hmax_q * in_scale_q;
    end
    if (in_late == OFS_MX) begin
      in_mx_q <= (in_hmax_a_q > in_sigma_ps) ? in_hmax_a_q : in_sigma_ps;
    end
    if (in_late == OFS_EXP) begin
      in_exp_q <= (in_msb > NORM_MSB) ? in_msb - NORM_MSB : {MS_EXP_W{1'b0}};
    end
    if (in_late == OFS_SN_SUM) begin
      in_sn_sum_q <= {1'b0, in_sigma_a_q} + ({{(SN_SUM_W - 1) {1'b0}}, 1'b1} << (in_exp_q + 3));
    end
    if (in_late == OFS_SN) begin
      in_sn_q <= in_sn_shifted[HN_W-1:0];
    end
    if (in_late == OFS_SN2) begin
      in_sn2_q <= in_sn_q * in_sn_q;
    end
    if (in_late == OFS_SIG2) begin
      in_sig2_q <= in_sn2_q[6+:MS_SIG2_W] + {{(MS_SIG2_W - 1) {1'b0}}, in_sn2_q[5]};
    end
  end

  // --------------------------------------------------------------------------
  // Normalized rows
  // --------------------------------------------------------------------------
  // Row m enters at OFS_ROW_FIRST + m: word select, product, rounding add,
  // shift, then squares, column sums and the norm accumulators.
  reg  [        ROW_PARTS*PROD_W-1:0] in_p_q;
  reg  [        ROW_PARTS*PROD_W-1:0] in_pr_q;
  reg  [          ROW_PARTS*HN_W-1:0] in_hn_q;
  reg  [        ROW_PARTS*PROD_W-1:0] in_sq_q;
  reg  [      MS_MAX_LAYERS*NU_W-1:0] in_col_q;
  reg  [      MS_MAX_LAYERS*NU_W-1:0] in_nu_q;
  (* keep *)
  reg  [      MS_MAX_LAYERS*NU_W-1:0] in_nu_copy_q;
  // One row buffer per lane, each within the size that synthesis builds
  // from flip-flops
  reg  [          ROW_PARTS*HN_W-1:0] in_hn_buf0_q    [0:MS_MAX_PORTS-1];
  reg  [          ROW_PARTS*HN_W-1:0] in_hn_buf1_q    [0:MS_MAX_PORTS-1];
  reg  [        ROW_PARTS*PROD_W-1:0] in_p;
  reg  [          ROW_PARTS*HN_W-1:0] in_hn;
  // The exponent keeps a shifted product within +-4096, which takes 14 bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [                  PROD_W-1:0] in_shifted;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [                  PROD_W-1:0] in_round;
  reg  [              MS_BANK_DW-1:0] in_raw_word;
  reg  [             RAW_INDEX_W-1:0] in_raw_index;
  reg  [MS_MAX_LAYERS*MS_BANK_DW-1:0] in_row_words;
  reg  [MS_MAX_LAYERS*MS_BANK_DW-1:0] in_row_words_q;
  reg                                 in_row_sel_ok_q;
  reg  [          MS_SQRD_PORT_W-1:0] in_row_sel_q;
  reg                                 in_row_ok_q     [             0:4];
  reg  [          MS_SQRD_PORT_W-1:0] in_row_q        [             0:2];
  reg                                 in_lane_q;
  wire [          MS_SQRD_PORT_W-1:0] in_row_step;
  wire                                in_row_issue;

  assign in_row_step  = in_late[MS_SQRD_PORT_W-1:0] - OFS_ROW_FIRST[MS_SQRD_PORT_W-1:0];
  assign in_row_issue = (in_late >= OFS_ROW_FIRST) && (in_late < OFS_ROW_FIRST + MS_MAX_PORTS);

  // A product of a sample and the scale needs 32 bits with its sign
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PROD_W:0] in_product_re;
  reg signed [PROD_W:0] in_product_im;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin : b_row
    integer index;
    in_round = (in_exp_q == {MS_EXP_W{1'b0}}) ? {PROD_W{1'b0}} :
                                                 {{(PROD_W - 1) {1'b0}}, 1'b1} << (in_exp_q - 1'b1);
    for (index = 0; index < MS_MAX_LAYERS; index = index + 1) begin
      in_raw_index = in_row_step * adm_n + index[RAW_INDEX_W-1:0];
      in_row_words[index*MS_BANK_DW+:MS_BANK_DW] = in_raw_q[in_raw_index];
      in_raw_word = in_row_words_q[index*MS_BANK_DW+:MS_BANK_DW];
      in_product_re = $signed(in_raw_word[0+:SAMPLE_W]) *
          $signed({1'b0, in_scale_layer_q[index*SAMPLE_W+:SAMPLE_W]});
      in_product_im = $signed(in_raw_word[SAMPLE_W+:SAMPLE_W]) *
          $signed({1'b0, in_scale_layer_q[index*SAMPLE_W+:SAMPLE_W]});
      in_p[(2*index)*PROD_W+:PROD_W] = in_product_re[PROD_W-1:0];
      in_p[(2*index+1)*PROD_W+:PROD_W] = in_product_im[PROD_W-1:0];
    end
    for (index = 0; index < ROW_PARTS; index = index + 1) begin
      in_shifted = $unsigned($signed(in_pr_q[index*PROD_W+:PROD_W]) >>> in_exp_q);
      if (in_row_ok_q[1] && ({{(MS_D_N_W - 3) {1'b0}}, index[3:1]} < adm_n)) begin
        in_hn[index*HN_W+:HN_W] = in_shifted[HN_W-1:0];
      end else begin
        in_hn[index*HN_W+:HN_W] = {HN_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin : b_row_q
    integer index;
    integer column;
    reg signed [PROD_W-1:0] in_square;
    in_row_words_q <= in_row_words;
    in_p_q         <= in_p;
    for (index = 0; index < ROW_PARTS; index = index + 1) begin
      in_pr_q[index*PROD_W+:PROD_W] <= in_p_q[index*PROD_W+:PROD_W] + in_round;
      in_square = $signed(in_hn_q[index*HN_W+:HN_W]) * $signed(in_hn_q[index*HN_W+:HN_W]);
      in_sq_q[index*PROD_W+:PROD_W] <= in_square[PROD_W-1:0];
    end
    in_hn_q <= in_hn;
    for (column = 0; column < MS_MAX_LAYERS; column = column + 1) begin
      in_col_q[column*NU_W+:NU_W] <= in_sq_q[(2*column)*PROD_W+:PROD_W] +
                                     in_sq_q[(2*column+1)*PROD_W+:PROD_W];
    end
    in_row_sel_ok_q <= in_row_issue && ({1'b0, in_row_step} < adm_m);
    in_row_sel_q    <= in_row_step;
    in_lane_q       <= adm_lane;
    in_row_ok_q[0]  <= in_row_sel_ok_q;
    in_row_q[0]     <= in_row_sel_q;
    for (index = 1; index < 5; index = index + 1) begin
      in_row_ok_q[index] <= in_row_ok_q[index-1];
    end
    for (index = 1; index < 3; index = index + 1) begin
      in_row_q[index] <= in_row_q[index-1];
    end
    if (in_normal && (in_late >= OFS_HN_FIRST) && (in_late < OFS_HN_FIRST + MS_MAX_PORTS)) begin
      if (in_lane_q) begin
        in_hn_buf1_q[in_row_q[1]] <= in_hn;
      end else begin
        in_hn_buf0_q[in_row_q[1]] <= in_hn;
      end
    end
    // The norm accumulators feed only their own adds. The pivot search and
    // the context port read a kept copy, so that their loads stay off the
    // accumulating path.
    if (in_late == OFS_NU_INIT) begin
      for (column = 0; column < MS_MAX_LAYERS; column = column + 1) begin
        in_nu_q[column*NU_W+:NU_W]      <= in_sn2_q;
        in_nu_copy_q[column*NU_W+:NU_W] <= in_sn2_q;
      end
    end else if ((in_late >= OFS_NU_FIRST) && (in_late <= OFS_NU_LAST) && in_row_ok_q[4]) begin
      for (column = 0; column < MS_MAX_LAYERS; column = column + 1) begin
        in_nu_q[column*NU_W+:NU_W] <= in_nu_q[column*NU_W+:NU_W] + in_col_q[column*NU_W+:NU_W];
        in_nu_copy_q[column*NU_W+:NU_W] <= in_nu_q[column*NU_W+:NU_W] + in_col_q[column*NU_W+:NU_W];
      end
    end
  end

  generate
    for (part = 0; part < MS_SQRD_LANES * MS_MAX_PORTS; part = part + 1) begin : g_hn_rows
      assign hn_rows[part*ROW_PARTS*HN_W+:ROW_PARTS*HN_W] =
          (part < MS_MAX_PORTS) ? in_hn_buf0_q[part%MS_MAX_PORTS] : in_hn_buf1_q[part%MS_MAX_PORTS];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // First pivot
  // --------------------------------------------------------------------------
  localparam PAIRS = MS_MAX_LAYERS / 2;
  localparam QUADS = MS_MAX_LAYERS / 4;

  reg  [         NU_W-1:0] in_pair_nu_q [0:PAIRS-1];
  reg  [  MS_SQRD_K_W-1:0] in_pair_col_q[0:PAIRS-1];
  reg  [        PAIRS-1:0] in_pair_ok_q;
  reg  [         NU_W-1:0] in_quad_nu_q [0:QUADS-1];
  reg  [  MS_SQRD_K_W-1:0] in_quad_col_q[0:QUADS-1];
  reg  [        QUADS-1:0] in_quad_ok_q;
  reg  [  MS_SQRD_K_W-1:0] in_pivot_q;
  wire [MS_MAX_LAYERS-1:0] in_layers;
  wire [MS_MAX_LAYERS-1:0] in_candidate;

  // The root of a PERMUTE decomposition is kept for the last step
  genvar layer;

  generate
    for (layer = 0; layer < MS_MAX_LAYERS; layer = layer + 1) begin : g_layer
      assign in_layers[layer] = (layer < adm_n);
    end
  endgenerate

  assign in_candidate = in_layers & ~adm_exclude;

  always @(posedge clk) begin : b_pivot
    integer index;
    if (in_late == OFS_PAIR) begin
      for (index = 0; index < PAIRS; index = index + 1) begin
        if (in_candidate[2*index+1] && (!in_candidate[2*index] ||
            (in_nu_copy_q[(2*index+1)*NU_W+:NU_W] < in_nu_copy_q[(2*index)*NU_W+:NU_W]))) begin
          in_pair_nu_q[index]  <= in_nu_copy_q[(2*index+1)*NU_W+:NU_W];
          in_pair_col_q[index] <= {index[MS_SQRD_K_W-2:0], 1'b1};
        end else begin
          in_pair_nu_q[index]  <= in_nu_copy_q[(2*index)*NU_W+:NU_W];
          in_pair_col_q[index] <= {index[MS_SQRD_K_W-2:0], 1'b0};
        end
        in_pair_ok_q[index] <= in_candidate[2*index] | in_candidate[2*index+1];
      end
    end
    if (in_late == OFS_QUAD) begin
      for (index = 0; index < QUADS; index = index + 1) begin
        if (in_pair_ok_q[2*index+1] && (!in_pair_ok_q[2*index] ||
            (in_pair_nu_q[2*index+1] < in_pair_nu_q[2*index]))) begin
          in_quad_nu_q[index]  <= in_pair_nu_q[2*index+1];
          in_quad_col_q[index] <= in_pair_col_q[2*index+1];
        end else begin
          in_quad_nu_q[index]  <= in_pair_nu_q[2*index];
          in_quad_col_q[index] <= in_pair_col_q[2*index];
        end
        in_quad_ok_q[index] <= in_pair_ok_q[2*index] | in_pair_ok_q[2*index+1];
      end
    end
    if (in_late == OFS_PIVOT) begin
      in_pivot_q <= (in_quad_ok_q[1] && (!in_quad_ok_q[0] || (in_quad_nu_q[1] < in_quad_nu_q[0]))) ?
                    in_quad_col_q[1] : in_quad_col_q[0];
    end
  end

  // --------------------------------------------------------------------------
  // Sigma row after its phase rotation
  // --------------------------------------------------------------------------
  // The sigma row is real and has a zero Q part, so its phase operation
  // reduces to one vectoring lane, run once per subcarrier.
  wire [WORD_W-1:0] in_sigma_x;
  wire              in_sigma_valid;
  wire              in_sigma_live;

  // The vectoring lane returns no y
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-net
  wire [WORD_W-1:0] in_sigma_y;
  // slang lint_on unused-but-set-net
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [WORD_W-1:0] in_sigma_q;

  ms_sqrd_cordic #(
      .LANES (1),
      .TAG_W (1),
      .WORD_W(WORD_W)
  ) u_sigma_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_late == OFS_SIGMA_START),
      .in_tag   (in_normal),
      .in_x     ({{(WORD_W - HN_W - MS_QR_FRAC) {1'b0}}, in_sn_q, {MS_QR_FRAC{1'b0}}}),
      .in_y     ({WORD_W{1'b0}}),
      .out_valid(in_sigma_valid),
      .out_tag  (in_sigma_live),
      .out_x    (in_sigma_x),
      .out_y    (in_sigma_y)
  );

  always @(posedge clk) begin
    if (in_sigma_valid && in_sigma_live) begin
      in_sigma_q <= in_sigma_x;
    end
  end

  // --------------------------------------------------------------------------
  // Reload records
  // --------------------------------------------------------------------------
  // The record row read at offset r is written at r + 4, after the store's
  // two cycles and the data register
  reg     [       RELOAD_DELAY-1:0] in_reload_en_q;
  reg     [        MS_SQRD_K_W-1:0] in_reload_row_q  [0:RELOAD_DELAY-1];
  reg     [MS_BANKS*MS_BANK_DW-1:0] in_reload_data_q;
  integer                           stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_reload_en_q <= {RELOAD_DELAY{1'b0}};
    end else begin
      in_reload_en_q <= {in_reload_en_q[RELOAD_DELAY-2:0], in_rd_reload};
    end
  end

  always @(posedge clk) begin
    in_reload_row_q[0] <= in_rd_index[MS_SQRD_K_W-1:0];
    for (stage = 1; stage < RELOAD_DELAY; stage = stage + 1) begin
      in_reload_row_q[stage] <= in_reload_row_q[stage-1];
    end
    in_reload_data_q <= tile_chn_rd_data;
  end

  assign reload_wr_en   = in_reload_en_q[RELOAD_DELAY-1];
  assign reload_wr_row  = in_reload_row_q[RELOAD_DELAY-1];
  assign reload_wr_data = in_reload_data_q;

  // --------------------------------------------------------------------------
  // Context of the subcarrier
  // --------------------------------------------------------------------------
  assign ctx_exp   = in_exp_q;
  assign ctx_sig2  = in_sig2_q;
  assign ctx_noise = in_noise_q;
  assign ctx_sigma = in_sigma_q;
  assign ctx_nu    = in_nu_copy_q;
  assign ctx_pivot = in_pivot_q;

endmodule
