// ============================================================================
// ms_sqrd_array.v : one lane of phase and Givens CORDIC arrays
// ============================================================================

module ms_sqrd_array #(
    parameter RES_W     = 5,
    parameter TASK_W    = 44,
    parameter AGES      = 5,
    parameter ROW_W     = 1056,
    parameter HN_ROWS_W = 3584
) (
    clk,
    rst_n,
    res,
    task_next,
    tasks,
    hn_rows,
    surv_valid,
    surv_row,
    surv_slot,
    surv_k,
    surv_last
);

  `include "ms_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [RES_W-1:0] res;
  input wire [TASK_W-1:0] task_next;
  input wire [AGES*TASK_W-1:0] tasks;
  input wire [HN_ROWS_W-1:0] hn_rows;
  output wire surv_valid;
  output wire [ROW_W-1:0] surv_row;
  output wire [MS_SQRD_SLOT_W-1:0] surv_slot;
  output wire [MS_SQRD_K_W-1:0] surv_k;
  output wire surv_last;

  localparam W = MS_QR_W;
  localparam HN_W = MS_SQRD_HNORM_W;
  localparam Q0 = MS_SQRD_Q_WORD0;
  localparam LAYERS = MS_MAX_LAYERS;
  localparam PORTS = MS_MAX_PORTS;
  localparam PH_LANES = MS_SQRD_PHASE_LANES;
  localparam GV_LANES = MS_SQRD_GIVENS_LANES;
  localparam HN_ROW_W = 2 * LAYERS * HN_W;
  localparam [W-1:0] Q_ONE = MS_SQRD_Q_ONE;
  localparam integer RES_LAST = MS_SQRD_LANE_WINDOW - 1;
  localparam K_W = MS_SQRD_K_W;
  localparam M_W = MS_D_M_W + 1;
  localparam SLOT_W = MS_SQRD_SLOT_W;
  localparam PORT_W = MS_SQRD_PORT_W;
  localparam LIST_SLOT_W = MS_SQRD_LIST_AW - PORT_W;
  localparam TS_W = MS_SQRD_TREE_W;
  localparam SEL_W = 4;
  localparam AGE_W = 3;
  localparam AGE_SLOTS = 8;

  // Operand sources, as decoded by ms_sqrd_tree
  localparam [SEL_W-1:0] LO_PREV = 0;
  localparam [SEL_W-1:0] LO_HOLD1 = 1;
  localparam [SEL_W-1:0] LO_H20 = 2;
  localparam [SEL_W-1:0] LO_H22 = 3;
  localparam [SEL_W-1:0] LO_H30 = 4;
  localparam [SEL_W-1:0] HI_PHASE = 0;
  localparam [SEL_W-1:0] HI_SIGMA = 1;
  localparam [SEL_W-1:0] HI_GIVENS = 2;
  localparam [SEL_W-1:0] HI_L12 = 3;
  localparam [SEL_W-1:0] HI_H23 = 4;
  localparam [SEL_W-1:0] HI_L16 = 5;
  localparam [SEL_W-1:0] HI_H31 = 6;
  localparam [SEL_W-1:0] HI_H22 = 7;

  // Tree slots whose results are held
  localparam [TS_W-1:0] TS_R1_2 = 2;
  localparam [TS_W-1:0] TS_R1_4 = 4;
  localparam [TS_W-1:0] TS_R1_6 = 6;
  localparam [TS_W-1:0] TS_R2_0 = 8;
  localparam [TS_W-1:0] TS_R2_2 = 10;
  localparam [TS_W-1:0] TS_R2_3 = 11;
  localparam [TS_W-1:0] TS_R3_0 = 12;
  localparam [TS_W-1:0] TS_R3_1 = 13;

  // Givens tag
  localparam GT_SLOT = 0;
  localparam GT_K = GT_SLOT + SLOT_W;
  localparam GT_TS = GT_K + K_W;
  localparam GT_MADE = GT_TS + TS_W;
  localparam GT_C = GT_MADE + TS_W;
  localparam GT_LAST = GT_C + K_W;
  localparam GT_PAR = GT_LAST + 1;
  localparam GT_FINAL = GT_PAR + 1;
  localparam GT_LIST = GT_FINAL + 1;
  localparam GT_W = GT_LIST + LIST_SLOT_W;

  // ==========================================================================
  // Issue decode
  // ==========================================================================
  // The operation of every array in the next cycle is decoded from the
  // residue and the step tasks as they will be then, and registered, so the
  // operand multiplexers see settled selects.
  localparam [RES_W-1:0] RES_AFTER_RESET = 1;

  wire [      RES_W-1:0] next_res;
  wire [      RES_W-1:0] ahead_res;
  reg                    dec_wrap_q;
  reg  [      RES_W-1:0] dec_res_q;
  wire [AGES*TASK_W-1:0] dec_tasks;
  wire [     TASK_W-1:0] dec_task   [0:AGE_SLOTS-1];

  // The residue runs freely from reset, so the one of the next cycle is
  // registered here a cycle early. This keeps the residue compare out of the
  // task selection below.
  assign next_res  = (res == RES_LAST[RES_W-1:0]) ? {RES_W{1'b0}} : res + 1'b1;
  assign ahead_res = (next_res == RES_LAST[RES_W-1:0]) ? {RES_W{1'b0}} : next_res + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_wrap_q <= 1'b0;
      dec_res_q  <= RES_AFTER_RESET;
    end else begin
      dec_wrap_q <= (next_res == RES_LAST[RES_W-1:0]);
      dec_res_q  <= ahead_res;
    end
  end

  assign dec_tasks = dec_wrap_q ? {tasks[(AGES-1)*TASK_W-1:0], task_next} : tasks;

  // Ages are addressed with 3 bits, and the ones past the last are idle
  genvar age;

  generate
    for (age = 0; age < AGE_SLOTS; age = age + 1) begin : g_task
      if (age < AGES) begin : g_live
        assign dec_task[age] = dec_tasks[age*TASK_W+:TASK_W];
      end else begin : g_idle
        assign dec_task[age] = {TASK_W{1'b0}};
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Phase operations
  // --------------------------------------------------------------------------
  wire [TASK_W-1:0] dec_ph_task;
  wire              dec_ph_issue;
  reg               ph_issue_q;
  reg  [PORT_W-1:0] ph_index_q;
  reg  [   K_W-1:0] ph_c_q;
  reg               ph_step0_q;

  assign dec_ph_task = dec_task[0];
  assign dec_ph_issue = dec_ph_task[MS_SQRD_T_VALID] && (dec_res_q < PORTS[RES_W-1:0]) &&
                        ({1'b0, dec_res_q[PORT_W-1:0]} < dec_ph_task[MS_SQRD_T_M_LSB+:M_W]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph_issue_q <= 1'b0;
    end else begin
      ph_issue_q <= dec_ph_issue;
    end
  end

  always @(posedge clk) begin
    ph_index_q <= dec_res_q[PORT_W-1:0];
    ph_c_q     <= dec_ph_task[MS_SQRD_T_C_LSB+:K_W];
    ph_step0_q <= (dec_ph_task[MS_SQRD_T_K_LSB+:K_W] == {K_W{1'b0}});
  end

  // --------------------------------------------------------------------------
  // Givens operations
  // --------------------------------------------------------------------------
  // Each tree slot runs at a fixed residue of the lane window and a fixed
  // age of its step, so that one operand always arrives from the array
  // output in the cycle of issue or waits in a hold of its own.
  reg  [ AGE_W-1:0] ahead_age;
  reg  [  TS_W-1:0] ahead_ts;
  reg               ahead_slot;
  reg  [ AGE_W-1:0] dec_age_q;
  reg  [  TS_W-1:0] dec_ts_q;
  reg               dec_slot_q;
  wire [TASK_W-1:0] dec_gv_task;
  wire              dec_enable;
  wire [ SEL_W-1:0] dec_lo_sel;
  wire [ SEL_W-1:0] dec_hi_sel;
  wire              dec_final;
  wire [  TS_W-1:0] dec_made;

  reg               gv_issue_q;
  reg  [  GT_W-1:0] gv_tag_q;
  reg  [ SEL_W-1:0] gv_lo_sel_q;
  reg  [ SEL_W-1:0] gv_hi_sel_q;
  reg  [     W-1:0] gv_sigma_q;

  always @(*) begin
    ahead_slot = 1'b1;
    ahead_age  = 3'd0;
    ahead_ts   = 4'd0;
    case (ahead_res)
      5'd20: begin
        ahead_age = 3'd0;
        ahead_ts  = 4'd0;
      end
      5'd22: begin
        ahead_age = 3'd0;
        ahead_ts  = 4'd1;
      end
      5'd0: begin
        ahead_age = 3'd1;
        ahead_ts  = 4'd2;
      end
      5'd2: begin
        ahead_age = 3'd1;
        ahead_ts  = 4'd3;
      end
      5'd4: begin
        ahead_age = 3'd1;
        ahead_ts  = 4'd4;
      end
      5'd6: begin
        ahead_age = 3'd1;
        ahead_ts  = 4'd5;
      end
      5'd8: begin
        ahead_age = 3'd1;
        ahead_ts  = 4'd6;
      end
      5'd10: begin
        ahead_age = 3'd1;
        ahead_ts  = 4'd7;
      end
      5'd17: begin
        ahead_age = 3'd1;
        ahead_ts  = 4'd8;
      end
      5'd21: begin
        ahead_age = 3'd1;
        ahead_ts  = 4'd9;
      end
      5'd1: begin
        ahead_age = 3'd2;
        ahead_ts  = 4'd10;
      end
      5'd5: begin
        ahead_age = 3'd2;
        ahead_ts  = 4'd11;
      end
      5'd16: begin
        ahead_age = 3'd2;
        ahead_ts  = 4'd12;
      end
      5'd3: begin
        ahead_age = 3'd3;
        ahead_ts  = 4'd13;
      end
      5'd23: begin
        ahead_age = 3'd3;
        ahead_ts  = 4'd14;
      end
      5'd18: begin
        ahead_age = 3'd4;
        ahead_ts  = 4'd15;
      end
      default: begin
        ahead_slot = 1'b0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_slot_q <= 1'b0;
      dec_age_q  <= {AGE_W{1'b0}};
      dec_ts_q   <= {TS_W{1'b0}};
    end else begin
      dec_slot_q <= ahead_slot;
      dec_age_q  <= ahead_age;
      dec_ts_q   <= ahead_ts;
    end
  end

  assign dec_gv_task = dec_task[dec_age_q];

  ms_sqrd_tree u_tree (
      .slot  (dec_ts_q),
      .ports (dec_gv_task[MS_SQRD_T_M_LSB+:M_W]),
      .enable(dec_enable),
      .lo_sel(dec_lo_sel),
      .hi_sel(dec_hi_sel),
      .last  (dec_final),
      .made  (dec_made)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gv_issue_q <= 1'b0;
    end else begin
      gv_issue_q <= dec_slot_q && dec_gv_task[MS_SQRD_T_VALID] && dec_enable;
    end
  end

  always @(posedge clk) begin
    gv_tag_q <= {
      dec_gv_task[MS_SQRD_T_LIST_LSB+:LIST_SLOT_W],
      dec_final,
      dec_gv_task[MS_SQRD_T_PAR],
      dec_gv_task[MS_SQRD_T_LAST],
      dec_gv_task[MS_SQRD_T_C_LSB+:K_W],
      dec_made,
      dec_ts_q,
      dec_gv_task[MS_SQRD_T_K_LSB+:K_W],
      dec_gv_task[MS_SQRD_T_SLOT_LSB+:SLOT_W]
    };
    gv_lo_sel_q <= dec_lo_sel;
    gv_hi_sel_q <= dec_hi_sel;
    gv_sigma_q <= dec_gv_task[MS_SQRD_T_SIGMA_LSB+:W];
  end

  // ==========================================================================
  // Phase array
  // ==========================================================================
  reg  [     ROW_W-1:0] ph_row;
  reg  [PH_LANES*W-1:0] ph_in_x;
  reg  [PH_LANES*W-1:0] ph_in_y;
  wire                  ph_out_valid;
  wire [       K_W-1:0] ph_out_c;
  wire [PH_LANES*W-1:0] ph_out_x;
  wire [PH_LANES*W-1:0] ph_out_y;
  reg  [     ROW_W-1:0] ph_result;
  reg  [     ROW_W-1:0] ph_prev_q;
  wire [     ROW_W-1:0] lr_rd_data;
  wire [  HN_ROW_W-1:0] ph_hn_row;

  assign ph_hn_row = hn_rows[ph_index_q*HN_ROW_W+:HN_ROW_W];

  // Step 0 rows come from the normalized channel with a unit Q part, later
  // steps from the remainders of the list RAM
  always @(*) begin : b_phase_row
    integer part;
    if (ph_step0_q) begin
      ph_row = {ROW_W{1'b0}};
      for (part = 0; part < 2 * LAYERS; part = part + 1) begin
        ph_row[part*W+:W] = {
          {(W - HN_W - MS_QR_FRAC) {ph_hn_row[part*HN_W+HN_W-1]}},
          ph_hn_row[part*HN_W+:HN_W],
          {MS_QR_FRAC{1'b0}}
        };
      end
      ph_row[(Q0+2*ph_index_q)*W+:W] = Q_ONE;
    end else begin
      ph_row = lr_rd_data;
    end
  end

  // Lane 0 is the pivot column, lanes 1 to 7 the other layers in turn
  always @(*) begin : b_phase_map
    integer lane;
    reg [K_W-1:0] col;
    for (lane = 0; lane < LAYERS; lane = lane + 1) begin
      col = ph_c_q + lane[K_W-1:0];
      ph_in_x[lane*W+:W] = ph_row[(2*col)*W+:W];
      ph_in_y[lane*W+:W] = ph_row[(2*col+1)*W+:W];
    end
    for (lane = 0; lane < PORTS; lane = lane + 1) begin
      ph_in_x[(LAYERS+lane)*W+:W] = ph_row[(Q0+2*lane)*W+:W];
      ph_in_y[(LAYERS+lane)*W+:W] = ph_row[(Q0+2*lane+1)*W+:W];
    end
  end

  ms_sqrd_cordic #(
      .LANES (PH_LANES),
      .TAG_W (K_W),
      .WORD_W(W)
  ) u_phase (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ph_issue_q),
      .in_tag   (ph_c_q),
      .in_x     (ph_in_x),
      .in_y     (ph_in_y),
      .out_valid(ph_out_valid),
      .out_tag  (ph_out_c),
      .out_x    (ph_out_x),
      .out_y    (ph_out_y)
  );

  // Lane 0 returns with a zero y, which is the imaginary part of the pivot
  always @(*) begin : b_phase_unmap
    integer lane;
    reg [K_W-1:0] col;
    for (lane = 0; lane < LAYERS; lane = lane + 1) begin
      col = ph_out_c + lane[K_W-1:0];
      ph_result[(2*col)*W+:W] = ph_out_x[lane*W+:W];
      ph_result[(2*col+1)*W+:W] = ph_out_y[lane*W+:W];
    end
    for (lane = 0; lane < PORTS; lane = lane + 1) begin
      ph_result[(Q0+2*lane)*W+:W]   = ph_out_x[(LAYERS+lane)*W+:W];
      ph_result[(Q0+2*lane+1)*W+:W] = ph_out_y[(LAYERS+lane)*W+:W];
    end
  end

  always @(posedge clk) begin
    if (ph_out_valid) begin
      ph_prev_q <= ph_result;
    end
  end

  // ==========================================================================
  // List RAM
  // ==========================================================================
  // Remainders of step k of a subcarrier wait here for step k + 1, at the
  // position given by the order in which they were made.
  wire [         TASK_W-1:0] lr_task;
  wire                       lr_first;
  wire                       lr_rd_en;
  wire [         PORT_W-1:0] lr_rd_index;
  wire [MS_SQRD_LIST_AW-1:0] lr_rd_addr;
  wire                       lr_wr_en;
  wire [MS_SQRD_LIST_AW-1:0] lr_wr_addr;
  wire [          ROW_W-1:0] gv_result_b;
  wire                       gv_out_valid;
  wire [           GT_W-1:0] gv_out_tag;

  assign lr_first = (res == RES_LAST[RES_W-1:0]);
  assign lr_task = lr_first ? task_next : tasks[TASK_W-1:0];
  assign lr_rd_index = lr_first ? {PORT_W{1'b0}} : res[PORT_W-1:0] + 1'b1;
  assign lr_rd_en    = lr_task[MS_SQRD_T_VALID] && (lr_task[MS_SQRD_T_K_LSB+:K_W] != {K_W{1'b0}}) &&
                       (lr_first || ((res < PORTS[RES_W-1:0] - 1'b1) &&
                                     ({1'b0, lr_rd_index} < lr_task[MS_SQRD_T_M_LSB+:M_W])));
  assign lr_rd_addr = {lr_task[MS_SQRD_T_LIST_LSB+:LIST_SLOT_W], lr_rd_index};

  assign lr_wr_en = gv_out_valid && !gv_out_tag[GT_LAST];
  assign lr_wr_addr = {gv_out_tag[GT_LIST+:LIST_SLOT_W], gv_out_tag[GT_MADE+:TS_W]};

  ms_ram_1r1w #(
      .DEPTH(MS_SQRD_LIST_DEPTH),
      .WIDTH(ROW_W)
  ) u_list (
      .clk  (clk),
      .re   (lr_rd_en),
      .raddr(lr_rd_addr),
      .rdata(lr_rd_data),
      .we   (lr_wr_en),
      .waddr(lr_wr_addr),
      .wdata(gv_result_b)
  );

  // ==========================================================================
  // Givens array
  // ==========================================================================
  wire [       K_W-1:0] gv_c;
  wire                  gv_par;
  reg  [     ROW_W-1:0] gv_lo;
  reg  [     ROW_W-1:0] gv_hi;
  reg  [     ROW_W-1:0] gv_sigma;
  reg  [GV_LANES*W-1:0] gv_in_x;
  reg  [GV_LANES*W-1:0] gv_in_y;
  wire [GV_LANES*W-1:0] gv_out_x;
  wire [GV_LANES*W-1:0] gv_out_y;
  reg  [     ROW_W-1:0] gv_result_a;
  reg  [     ROW_W-1:0] gv_result_b_row;

  // Results held for later slots. Holds read more than a window after
  // their write keep one copy per window parity.
  reg  [     ROW_W-1:0] gv_hold1_q;
  reg  [     ROW_W-1:0] gv_h20_q;
  reg  [     ROW_W-1:0] gv_h22_q        [0:1];
  reg  [     ROW_W-1:0] gv_h23_q;
  reg  [     ROW_W-1:0] gv_h30_q;
  reg  [     ROW_W-1:0] gv_h31_q;
  reg  [     ROW_W-1:0] gv_l12_q;
  reg  [     ROW_W-1:0] gv_l14_q        [0:1];
  reg  [     ROW_W-1:0] gv_l16_q;

  assign gv_c   = gv_tag_q[GT_C+:K_W];
  assign gv_par = gv_tag_q[GT_PAR];

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  always @(*) begin
    gv_sigma = {ROW_W{1'b0}};
    gv_sigma[(2*gv_c)*W+:W] = gv_sigma_q;
    case (gv_lo_sel_q)
      LO_PREV:  gv_lo = ph_prev_q;
      LO_HOLD1: gv_lo = gv_hold1_q;
      LO_H20:   gv_lo = gv_h20_q;
      LO_H22:   gv_lo = gv_h22_q[gv_par];
      LO_H30:   gv_lo = gv_h30_q;
      default:  gv_lo = gv_result_a;
    endcase
    case (gv_hi_sel_q)
      HI_PHASE:  gv_hi = ph_result;
      HI_SIGMA:  gv_hi = gv_sigma;
      HI_GIVENS: gv_hi = gv_result_a;
      HI_L12:    gv_hi = gv_l12_q;
      HI_H23:    gv_hi = gv_h23_q;
      HI_L16:    gv_hi = gv_l16_q;
      HI_H31:    gv_hi = gv_h31_q;
      HI_H22:    gv_hi = gv_h22_q[gv_par];
      default:   gv_hi = gv_l14_q[gv_par];
    endcase
  end

  // Lane 0 pairs the real pivot entries, lanes 1 to 14 the real and then the
  // imaginary parts of the other layers, lanes 15 to 46 the Q part
  always @(*) begin : b_givens_map
    integer lane;
    reg [K_W-1:0] col;
    gv_in_x[0+:W] = gv_lo[(2*gv_c)*W+:W];
    gv_in_y[0+:W] = gv_hi[(2*gv_c)*W+:W];
    for (lane = 1; lane < LAYERS; lane = lane + 1) begin
      col = gv_c + lane[K_W-1:0];
      gv_in_x[lane*W+:W] = gv_lo[(2*col)*W+:W];
      gv_in_y[lane*W+:W] = gv_hi[(2*col)*W+:W];
      gv_in_x[(LAYERS-1+lane)*W+:W] = gv_lo[(2*col+1)*W+:W];
      gv_in_y[(LAYERS-1+lane)*W+:W] = gv_hi[(2*col+1)*W+:W];
    end
    for (lane = 0; lane < 2 * PORTS; lane = lane + 1) begin
      gv_in_x[(2*LAYERS-1+lane)*W+:W] = gv_lo[(Q0+2*(lane%PORTS)+lane/PORTS)*W+:W];
      gv_in_y[(2*LAYERS-1+lane)*W+:W] = gv_hi[(Q0+2*(lane%PORTS)+lane/PORTS)*W+:W];
    end
  end

  ms_sqrd_cordic #(
      .LANES (GV_LANES),
      .TAG_W (GT_W),
      .WORD_W(W)
  ) u_givens (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gv_issue_q),
      .in_tag   (gv_tag_q),
      .in_x     (gv_in_x),
      .in_y     (gv_in_y),
      .out_valid(gv_out_valid),
      .out_tag  (gv_out_tag),
      .out_x    (gv_out_x),
      .out_y    (gv_out_y)
  );

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  // A keeps a real pivot entry with a zero imaginary part. B is a remainder,
  // so its pivot entry is zero.
  always @(*) begin : b_givens_unmap
    integer lane;
    reg [K_W-1:0] col;
    reg [K_W-1:0] out_c;
    out_c = gv_out_tag[GT_C+:K_W];
    gv_result_a = {ROW_W{1'b0}};
    gv_result_b_row = {ROW_W{1'b0}};
    gv_result_a[(2*out_c)*W+:W] = gv_out_x[0+:W];
    for (lane = 1; lane < LAYERS; lane = lane + 1) begin
      col                             = out_c + lane[K_W-1:0];
      gv_result_a[(2*col)*W+:W]       = gv_out_x[lane*W+:W];
      gv_result_b_row[(2*col)*W+:W]   = gv_out_y[lane*W+:W];
      gv_result_a[(2*col+1)*W+:W]     = gv_out_x[(LAYERS-1+lane)*W+:W];
      gv_result_b_row[(2*col+1)*W+:W] = gv_out_y[(LAYERS-1+lane)*W+:W];
    end
    for (lane = 0; lane < 2 * PORTS; lane = lane + 1) begin
      gv_result_a[(Q0+2*(lane%PORTS)+lane/PORTS)*W+:W]     = gv_out_x[(2*LAYERS-1+lane)*W+:W];
      gv_result_b_row[(Q0+2*(lane%PORTS)+lane/PORTS)*W+:W] = gv_out_y[(2*LAYERS-1+lane)*W+:W];
    end
  end

  assign gv_result_b = gv_result_b_row;

  // Holds
  wire [TS_W-1:0] gv_out_ts = gv_out_tag[GT_TS+:TS_W];
  wire            gv_out_par = gv_out_tag[GT_PAR];

  always @(posedge clk) begin
    if (gv_out_valid && (gv_out_ts[3] == 1'b0) && (gv_out_ts[0] == 1'b0)) begin
      gv_hold1_q <= gv_result_a;
    end
    if (gv_out_valid && (gv_out_ts == TS_R1_2)) begin
      gv_l12_q <= gv_result_a;
    end
    if (gv_out_valid && (gv_out_ts == TS_R1_4)) begin
      gv_l14_q[gv_out_par] <= gv_result_a;
    end
    if (gv_out_valid && (gv_out_ts == TS_R1_6)) begin
      gv_l16_q <= gv_result_a;
    end
    if (gv_out_valid && (gv_out_ts == TS_R2_0)) begin
      gv_h20_q <= gv_result_a;
    end
    if (gv_out_valid && (gv_out_ts == TS_R2_2)) begin
      gv_h22_q[gv_out_par] <= gv_result_a;
    end
    if (gv_out_valid && (gv_out_ts == TS_R2_3)) begin
      gv_h23_q <= gv_result_a;
    end
    if (gv_out_valid && (gv_out_ts == TS_R3_0)) begin
      gv_h30_q <= gv_result_a;
    end
    if (gv_out_valid && (gv_out_ts == TS_R3_1)) begin
      gv_h31_q <= gv_result_a;
    end
  end

  // --------------------------------------------------------------------------
  // Survivor of the step
  // --------------------------------------------------------------------------
  assign surv_valid = gv_out_valid && gv_out_tag[GT_FINAL];
  assign surv_row   = gv_result_a;
  assign surv_slot  = gv_out_tag[GT_SLOT+:SLOT_W];
  assign surv_k     = gv_out_tag[GT_K+:K_W];
  assign surv_last  = gv_out_tag[GT_LAST];

endmodule
