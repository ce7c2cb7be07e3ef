// ============================================================================
// ms_sqrd_pivot.v : survivor rounding, norm downdate and next pivot
// ============================================================================

module ms_sqrd_pivot #(
    parameter ROW_W  = 1056,
    parameter RBUF_W = 768,
    parameter NUS_W  = 256
) (
    clk,
    rst_n,
    surv_valid,
    surv_row,
    surv_slot,
    surv_k,
    surv_last,
    rbuf_wr_en,
    rbuf_wr_addr,
    rbuf_wr_data,
    ctx_rd_slot,
    ctx_nu,
    ctx_mask,
    ctx_exclude,
    ctx_n,
    ctx_wr_en,
    ctx_wr_slot,
    ctx_wr_k,
    ctx_wr_pivot,
    ctx_wr_nu,
    ctx_wr_mask
);

  `include "ms_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire surv_valid;
  input wire [ROW_W-1:0] surv_row;
  input wire [MS_SQRD_SLOT_W-1:0] surv_slot;
  input wire [MS_SQRD_K_W-1:0] surv_k;
  input wire surv_last;
  output wire rbuf_wr_en;
  output wire [MS_SQRD_RBUF_AW-1:0] rbuf_wr_addr;
  output wire [RBUF_W-1:0] rbuf_wr_data;
  output wire [MS_SQRD_SLOT_W-1:0] ctx_rd_slot;
  input wire [NUS_W-1:0] ctx_nu;
  input wire [MS_MAX_LAYERS-1:0] ctx_mask;
  input wire [MS_MAX_LAYERS-1:0] ctx_exclude;
  input wire [MS_D_N_W-1:0] ctx_n;
  output wire ctx_wr_en;
  output wire [MS_SQRD_SLOT_W-1:0] ctx_wr_slot;
  output wire [MS_SQRD_K_W-1:0] ctx_wr_k;
  output wire [MS_SQRD_K_W-1:0] ctx_wr_pivot;
  output wire [NUS_W-1:0] ctx_wr_nu;
  output wire [MS_MAX_LAYERS-1:0] ctx_wr_mask;

  localparam W = MS_QR_W;
  localparam R_W = MS_R_W;
  localparam WORDS = MS_SQRD_ROW_WORDS;
  localparam LAYERS = MS_MAX_LAYERS;
  localparam NU_W = MS_SQRD_NU_W;
  localparam SQ_W = 2 * R_W;
  localparam NU_HALF_W = NU_W / 2;
  localparam ROUNDED_W = W - MS_QR_FRAC + 1;
  localparam [W:0] HALF = 1 << (MS_QR_FRAC - 1);
  localparam [ROUNDED_W-1:0] R_MAX = (1 << (R_W - 1)) - 1;
  localparam [ROUNDED_W-1:0] R_MIN = {{(ROUNDED_W - R_W + 1) {1'b1}}, {(R_W - 1) {1'b0}}};
  localparam STAGES = 6;
  localparam PAIRS = LAYERS / 2;
  localparam QUADS = LAYERS / 4;
  localparam K_W = MS_SQRD_K_W;
  localparam SLOT_W = MS_SQRD_SLOT_W;

  // Stage valid bits and tags, index 1 to STAGES
  reg     [         STAGES:1] pv_valid_q;
  reg     [       SLOT_W-1:0] pv_slot_q     [ 1:STAGES];
  reg     [          K_W-1:0] pv_k_q        [ 1:STAGES];
  reg                         pv_last_q     [ 1:STAGES];

  // Datapath
  reg     [    WORDS*R_W-1:0] pv_round;
  reg     [    WORDS*R_W-1:0] pv_round_q;
  reg     [2*LAYERS*SQ_W-1:0] pv_square_q;
  reg     [  LAYERS*NU_W-1:0] pv_sum_q;
  reg     [  LAYERS*NU_W-1:0] pv_nu3_q;
  reg     [  LAYERS*NU_W-1:0] pv_nu4_q;
  reg     [  LAYERS*NU_W-1:0] pv_nu5_q;
  reg     [       LAYERS-1:0] pv_cand3_q;
  reg     [       LAYERS-1:0] pv_mask3_q;
  reg     [       LAYERS-1:0] pv_mask4_q;
  reg     [       LAYERS-1:0] pv_mask5_q;
  reg     [       LAYERS-1:0] pv_cand4_q;
  reg     [         NU_W-1:0] pv_pair_nu_q  [0:PAIRS-1];
  reg     [          K_W-1:0] pv_pair_col_q [0:PAIRS-1];
  reg     [        PAIRS-1:0] pv_pair_ok_q;
  reg     [         NU_W-1:0] pv_quad_nu_q  [0:QUADS-1];
  reg     [          K_W-1:0] pv_quad_col_q [0:QUADS-1];
  reg     [        QUADS-1:0] pv_quad_ok_q;
  reg     [  LAYERS*NU_W-1:0] pv_nu6_q;
  reg     [       LAYERS-1:0] pv_mask6_q;
  reg                         pv_wr_en_q;
  reg     [       SLOT_W-1:0] pv_wr_slot_q;
  reg     [          K_W-1:0] pv_wr_k_q;
  reg     [          K_W-1:0] pv_wr_pivot_q;
  reg     [  LAYERS*NU_W-1:0] pv_wr_nu_q;
  reg     [       LAYERS-1:0] pv_wr_mask_q;
  wire    [       LAYERS-1:0] pv_layers;
  wire    [       LAYERS-1:0] pv_allowed;
  wire                        pv_root_step;
  wire    [          K_W-1:0] pv_pivot;

  integer                     stage;

  // --------------------------------------------------------------------------
  // Stage 1: sat_16(rnd(v, 4)) of every word
  // --------------------------------------------------------------------------
  // The low bits of each sum fall below the rounding point
  /* verilator lint_off UNUSEDSIGNAL */
  always @(*) begin : b_round
    integer word;
    reg [W:0] wide;
    reg [ROUNDED_W-1:0] sum;
    for (word = 0; word < WORDS; word = word + 1) begin
      wide = {surv_row[word*W+W-1], surv_row[word*W+:W]} + HALF;
      sum  = wide[W:MS_QR_FRAC];
      if ($signed(sum) > $signed(R_MAX)) begin
        pv_round[word*R_W+:R_W] = R_MAX[R_W-1:0];
      end else if ($signed(sum) < $signed(R_MIN)) begin
        pv_round[word*R_W+:R_W] = R_MIN[R_W-1:0];
      end else begin
        pv_round[word*R_W+:R_W] = sum[R_W-1:0];
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    pv_round_q <= pv_round;
  end

  // Result buffer row: Q^H row by port, then R entries by original column
  genvar port;

  generate
    for (port = 0; port < MS_MAX_PORTS; port = port + 1) begin : g_qh
      assign rbuf_wr_data[port*2*R_W+:2*R_W] = pv_round_q[(MS_SQRD_Q_WORD0+2*port)*R_W+:2*R_W];
    end
    for (port = 0; port < LAYERS; port = port + 1) begin : g_rent
      assign rbuf_wr_data[MS_SQRD_RENT_LSB+port*2*R_W+:2*R_W] = pv_round_q[2*port*R_W+:2*R_W];
    end
  endgenerate

  assign rbuf_wr_en   = pv_valid_q[1];
  assign rbuf_wr_addr = {pv_slot_q[1], pv_k_q[1]};

  // --------------------------------------------------------------------------
  // Stages 2 to 4: squares, their sums and the downdate
  // --------------------------------------------------------------------------
  assign ctx_rd_slot  = pv_slot_q[2];

  // Layers below N are candidates, and every layer for an N of 0 or above
  // the maximum
  genvar layer;

  generate
    for (layer = 0; layer < LAYERS; layer = layer + 1) begin : g_layer
      assign pv_layers[layer] = (ctx_n == {MS_D_N_W{1'b0}}) | (layer < ctx_n);
    end
  endgenerate

  // A PERMUTE root stays out of the choice until the last step, when it is
  // the only column left
  assign pv_root_step = ({1'b0, pv_k_q[2]} + 4'd2 == ctx_n);
  assign pv_allowed   = pv_root_step ? {LAYERS{1'b1}} : ~ctx_exclude;

  always @(posedge clk) begin : b_downdate
    integer part;
    integer column;
    reg signed [SQ_W-1:0] square;
    for (part = 0; part < 2 * LAYERS; part = part + 1) begin
      square = $signed(pv_round_q[part*R_W+:R_W]) * $signed(pv_round_q[part*R_W+:R_W]);
      pv_square_q[part*SQ_W+:SQ_W] <= square[SQ_W-1:0];
    end
    for (column = 0; column < LAYERS; column = column + 1) begin
      pv_sum_q[column*NU_W+:NU_W] <= pv_square_q[(2*column)*SQ_W+:SQ_W] +
                                     pv_square_q[(2*column+1)*SQ_W+:SQ_W];
    end
    pv_nu3_q   <= ctx_nu;
    pv_mask3_q <= ctx_mask;
    pv_cand3_q <= ~ctx_mask & pv_layers & pv_allowed;
  end

  // The borrow of the one subtraction decides the clamp, so that the stage
  // holds a single 32-bit add and no separate compare. The upper half is
  // formed both with and without the borrow of the lower half, so that the
  // borrow chain stays within the period at the slow corner.
  always @(posedge clk) begin : b_clamp
    integer column;
    reg [NU_HALF_W:0] low;
    reg [NU_HALF_W:0] high;
    reg [NU_HALF_W:0] high_borrow;
    reg [NU_W:0] remainder;
    for (column = 0; column < LAYERS; column = column + 1) begin
      low = {1'b0, pv_nu3_q[column*NU_W+:NU_HALF_W]} - {1'b0, pv_sum_q[column*NU_W+:NU_HALF_W]};
      high = {1'b0, pv_nu3_q[column*NU_W+NU_HALF_W+:NU_HALF_W]} -
             {1'b0, pv_sum_q[column*NU_W+NU_HALF_W+:NU_HALF_W]};
      high_borrow = {1'b0, pv_nu3_q[column*NU_W+NU_HALF_W+:NU_HALF_W]} +
                    {1'b1, ~pv_sum_q[column*NU_W+NU_HALF_W+:NU_HALF_W]};
      remainder = {low[NU_HALF_W] ? high_borrow : high, low[NU_HALF_W-1:0]};
      if (remainder[NU_W]) begin
        pv_nu4_q[column*NU_W+:NU_W] <= {NU_W{1'b0}};
      end else begin
        pv_nu4_q[column*NU_W+:NU_W] <= remainder[NU_W-1:0];
      end
    end
    pv_mask4_q <= pv_mask3_q;
    pv_cand4_q <= pv_cand3_q;
  end

  // --------------------------------------------------------------------------
  // Stages 5 to 7: smallest remaining norm, lowest index on a tie
  // --------------------------------------------------------------------------
  always @(posedge clk) begin : b_pair
    integer pair;
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      if (pv_cand4_q[2*pair+1] && (!pv_cand4_q[2*pair] ||
          (pv_nu4_q[(2*pair+1)*NU_W+:NU_W] < pv_nu4_q[(2*pair)*NU_W+:NU_W]))) begin
        pv_pair_nu_q[pair]  <= pv_nu4_q[(2*pair+1)*NU_W+:NU_W];
        pv_pair_col_q[pair] <= {pair[K_W-2:0], 1'b1};
      end else begin
        pv_pair_nu_q[pair]  <= pv_nu4_q[(2*pair)*NU_W+:NU_W];
        pv_pair_col_q[pair] <= {pair[K_W-2:0], 1'b0};
      end
      pv_pair_ok_q[pair] <= pv_cand4_q[2*pair] | pv_cand4_q[2*pair+1];
    end
    pv_nu5_q   <= pv_nu4_q;
    pv_mask5_q <= pv_mask4_q;
  end

  always @(posedge clk) begin : b_quad
    integer quad;
    for (quad = 0; quad < QUADS; quad = quad + 1) begin
      if (pv_pair_ok_q[2*quad+1] && (!pv_pair_ok_q[2*quad] ||
          (pv_pair_nu_q[2*quad+1] < pv_pair_nu_q[2*quad]))) begin
        pv_quad_nu_q[quad]  <= pv_pair_nu_q[2*quad+1];
        pv_quad_col_q[quad] <= pv_pair_col_q[2*quad+1];
      end else begin
        pv_quad_nu_q[quad]  <= pv_pair_nu_q[2*quad];
        pv_quad_col_q[quad] <= pv_pair_col_q[2*quad];
      end
      pv_quad_ok_q[quad] <= pv_pair_ok_q[2*quad] | pv_pair_ok_q[2*quad+1];
    end
    pv_nu6_q   <= pv_nu5_q;
    pv_mask6_q <= pv_mask5_q;
  end

  assign pv_pivot = (pv_quad_ok_q[1] && (!pv_quad_ok_q[0] || (pv_quad_nu_q[1] < pv_quad_nu_q[0]))) ?
                    pv_quad_col_q[1] : pv_quad_col_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_wr_en_q <= 1'b0;
    end else begin
      pv_wr_en_q <= pv_valid_q[6] && !pv_last_q[6];
    end
  end

  always @(posedge clk) begin
    pv_wr_slot_q  <= pv_slot_q[6];
    pv_wr_k_q     <= pv_k_q[6] + 1'b1;
    pv_wr_pivot_q <= pv_pivot;
    pv_wr_nu_q    <= pv_nu6_q;
    pv_wr_mask_q  <= pv_mask6_q | ({{(LAYERS - 1) {1'b0}}, 1'b1} << pv_pivot);
  end

  assign ctx_wr_en    = pv_wr_en_q;
  assign ctx_wr_slot  = pv_wr_slot_q;
  assign ctx_wr_k     = pv_wr_k_q;
  assign ctx_wr_pivot = pv_wr_pivot_q;
  assign ctx_wr_nu    = pv_wr_nu_q;
  assign ctx_wr_mask  = pv_wr_mask_q;

  // --------------------------------------------------------------------------
  // Stage valid bits and tags
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_valid_q <= {STAGES{1'b0}};
    end else begin
      pv_valid_q <= {pv_valid_q[STAGES-1:1], surv_valid};
    end
  end

  always @(posedge clk) begin
    pv_slot_q[1] <= surv_slot;
    pv_k_q[1]    <= surv_k;
    pv_last_q[1] <= surv_last;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      pv_slot_q[stage] <= pv_slot_q[stage-1];
      pv_k_q[stage]    <= pv_k_q[stage-1];
      pv_last_q[stage] <= pv_last_q[stage-1];
    end
  end

endmodule
