// ============================================================================
// ms_sqrd_checker.sv : ms_sqrd handshake, order and schedule assertions
// ============================================================================

// ----------------------------------------------------------------------------
// Store ports, parts and tile order
// ----------------------------------------------------------------------------
module ms_sqrd_checker (
    clk,
    rst_n,
    tile_chn_drain_valid,
    tile_chn_drain_info,
    sqrd_chn_rd_en,
    sqrd_chn_drain_done,
    tile_dec_fill_ready,
    sqrd_q_wr_en,
    sqrd_q_wr_part,
    sqrd_q_wr_addr,
    sqrd_r_wr_en,
    sqrd_r_wr_part,
    sqrd_r_wr_addr,
    sqrd_dec_fill_done,
    sqrd_dec_fill_info,
    tile_dec_freed,
    adm_held_q,
    adm_start,
    adm_wait,
    adm_part_admit,
    adm_kill,
    adm_desc_n,
    adm_desc_m
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic tile_chn_drain_valid;
  input logic [MS_TINFO_W-1:0] tile_chn_drain_info;
  input logic sqrd_chn_rd_en;
  input logic sqrd_chn_drain_done;
  input logic tile_dec_fill_ready;
  input logic sqrd_q_wr_en;
  input logic [MS_PART_W-1:0] sqrd_q_wr_part;
  input logic [MS_QH_ADDR_W-1:0] sqrd_q_wr_addr;
  input logic sqrd_r_wr_en;
  input logic [MS_PART_W-1:0] sqrd_r_wr_part;
  input logic [MS_RREC_ADDR_W-1:0] sqrd_r_wr_addr;
  input logic sqrd_dec_fill_done;
  input logic [MS_TINFO_W-1:0] sqrd_dec_fill_info;
  input logic [MS_DEC_COUNT_W-1:0] tile_dec_freed;
  input logic [MS_PART_W-1:0] adm_held_q;
  input logic adm_start;
  input logic adm_wait;
  input logic adm_part_admit;
  input logic adm_kill;
  input logic [MS_D_N_W-1:0] adm_desc_n;
  input logic [MS_D_M_W-1:0] adm_desc_m;

  localparam int SUBCARRIERS = MS_SUBCARRIERS;
  localparam int PARTS = MS_DEC_PARTS;
  localparam int QH_ROWS = MS_QH_ROWS;
  localparam int TILES = 16;

  typedef enum logic [1:0] {
    PART_FREE,
    PART_ADMITTED,
    PART_HANDED
  } part_e;

  // Tiles taken and not yet handed over whole, with the part count, kill
  // and PERMUTE bit that the take decided
  typedef struct packed {
    logic [2:0] parts;
    logic       kill;
    logic       permute;
  } take_t;

  int    fill_part;
  int    admit_part;
  int    free_part;
  int    next_record;
  int    q_rows;
  part_e part_state   [PARTS];
  int    held;
  take_t takes        [TILES];
  int    take_head;
  int    take_count;
  int    tile_parts;
  take_t take_new;
  logic  last_live;
  logic  last_permute;

  function automatic int count_held(input part_e states[PARTS]);
    int count;
    count = 0;
    for (int part = 0; part < PARTS; part++) begin
      if (states[part] != PART_FREE) count++;
    end
    return count;
  endfunction

  function automatic logic freed_handed(input part_e states[PARTS], input int first,
                                        input int count);
    for (int part = 0; part < count; part++) begin
      if (states[(first+part)%PARTS] != PART_HANDED) return 1'b0;
    end
    return 1'b1;
  endfunction

  assign take_new.parts = (!adm_kill && tile_chn_drain_info[MS_TINFO_PERMUTE]) ? adm_desc_n : 3'd1;
  assign take_new.kill = adm_kill;
  assign take_new.permute = tile_chn_drain_info[MS_TINFO_PERMUTE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_part    <= 0;
      admit_part   <= 0;
      free_part    <= 0;
      next_record  <= 0;
      q_rows       <= 0;
      held         <= 0;
      take_head    <= 0;
      take_count   <= 0;
      tile_parts   <= 0;
      last_live    <= 1'b0;
      last_permute <= 1'b0;
      for (int part = 0; part < PARTS; part++) part_state[part] <= PART_FREE;
    end else begin
      if (sqrd_r_wr_en) begin
        next_record <= (next_record + 1) % SUBCARRIERS;
        q_rows      <= 0;
      end else if (sqrd_q_wr_en) begin
        q_rows <= q_rows + 1;
      end

      // Part states: admitted by ms_sqrd, handed over, freed in order
      held <= held + int'(adm_part_admit) - int'(tile_dec_freed);
      if (adm_part_admit) begin
        part_state[admit_part] <= PART_ADMITTED;
        admit_part             <= (admit_part + 1) % PARTS;
      end
      if (sqrd_dec_fill_done) begin
        part_state[fill_part] <= PART_HANDED;
        fill_part             <= (fill_part + 1) % PARTS;
      end
      for (int part = 0; part < int'(tile_dec_freed); part++) begin
        part_state[(free_part+part)%PARTS] <= PART_FREE;
      end
      free_part <= (free_part + int'(tile_dec_freed)) % PARTS;

      // Takes and the handovers of their parts
      if (adm_start) begin
        takes[(take_head+take_count)%TILES] <= take_new;
        if (!adm_kill) begin
          last_live    <= 1'b1;
          last_permute <= take_new.permute;
        end
      end
      if (sqrd_dec_fill_done && sqrd_dec_fill_info[MS_TINFO_PART_LAST]) begin
        take_head  <= (take_head + 1) % TILES;
        tile_parts <= 0;
      end else if (sqrd_dec_fill_done) begin
        tile_parts <= tile_parts + 1;
      end
      take_count <= take_count + int'(adm_start) -
                    int'(sqrd_dec_fill_done && sqrd_dec_fill_info[MS_TINFO_PART_LAST]);
    end
  end

  // --------------------------------------------------------------------------
  // Channel store
  // --------------------------------------------------------------------------
  a_chn_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_chn_rd_en |-> tile_chn_drain_valid)
  else $error("ms_sqrd: channel read without a full half");

  a_chn_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_chn_drain_done |-> tile_chn_drain_valid)
  else $error("ms_sqrd: channel drain_done without a full half");

  a_chn_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_chn_drain_done |=> !sqrd_chn_drain_done)
  else $error("ms_sqrd: channel drain_done held for two cycles");

  // --------------------------------------------------------------------------
  // Decomposition store
  // --------------------------------------------------------------------------
  a_q_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_q_wr_en |-> tile_dec_fill_ready && int'(sqrd_q_wr_part) == fill_part &&
      part_state[fill_part] == PART_ADMITTED)
  else $error("ms_sqrd: Q^H write to part %0d, which it does not own", sqrd_q_wr_part);

  a_r_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_r_wr_en |-> tile_dec_fill_ready && int'(sqrd_r_wr_part) == fill_part &&
      part_state[fill_part] == PART_ADMITTED)
  else $error("ms_sqrd: R write to part %0d, which it does not own", sqrd_r_wr_part);

  a_fill_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_dec_fill_done |-> tile_dec_fill_ready && part_state[fill_part] == PART_ADMITTED)
  else $error("ms_sqrd: fill_done of part %0d, which it was not filling", fill_part);

  a_fill_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_dec_fill_done |=> !sqrd_dec_fill_done)
  else $error("ms_sqrd: fill_done held for two cycles");

  // Records of a part go out in row order, each after its own Q^H rows, and
  // a part is handed over only after all twelve or none
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_r_wr_en |-> int'(sqrd_r_wr_addr) == next_record)
  else $error("ms_sqrd: R record %0d out of order, expected %0d", sqrd_r_wr_addr, next_record);

  a_q_row_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_q_wr_en |-> int'(sqrd_q_wr_addr) == 4 * next_record + q_rows && q_rows < 4)
  else $error("ms_sqrd: Q^H row %0d out of order", sqrd_q_wr_addr);

  a_q_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_q_wr_en |-> int'(sqrd_q_wr_addr) < QH_ROWS)
  else $error("ms_sqrd: Q^H row %0d beyond the part", sqrd_q_wr_addr);

  a_handover_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_dec_fill_done |-> next_record == 0 && !sqrd_r_wr_en && !sqrd_q_wr_en)
  else $error("ms_sqrd: handover after %0d of 12 records", next_record);

  // --------------------------------------------------------------------------
  // Held parts
  // --------------------------------------------------------------------------
  a_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(adm_held_q) <= PARTS)
  else $error("ms_sqrd: %0d parts held", adm_held_q);

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(adm_held_q) == held && held == count_held(
      part_state
  ))
  else $error("ms_sqrd: held count %0d, parts admitted and not freed %0d", adm_held_q, held);

  a_admit_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_part_admit |-> part_state[admit_part] == PART_FREE)
  else $error("ms_sqrd: part %0d admitted while it is still held", admit_part);

  a_freed_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_dec_freed != '0 |-> int'(tile_dec_freed) <= MS_TILE_PARTS &&
      freed_handed(
      part_state, free_part, int'(tile_dec_freed)
  ))
  else
    $error(
        "ms_sqrd: %0d parts freed from part %0d, not all handed over", tile_dec_freed, free_part
    );

  a_start_room :
  assert property (@(posedge clk) disable iff (!rst_n) adm_start |-> int'(adm_held_q) < PARTS)
  else $error("ms_sqrd: tile started with all %0d parts held", PARTS);

  // --------------------------------------------------------------------------
  // Part count of each tile
  // --------------------------------------------------------------------------
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n) adm_start |-> take_count < TILES)
  else $error("ms_sqrd: more than %0d tiles taken and not handed over", TILES);

  a_handover_taken :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_dec_fill_done |-> take_count > 0)
  else $error("ms_sqrd: part handed over with no tile taken");

  // The last part of a tile, and only it, carries PART_LAST, so a tile has
  // exactly one
  a_part_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_dec_fill_done |-> sqrd_dec_fill_info[MS_TINFO_PART_LAST] ==
      (tile_parts + 1 == int'(takes[take_head].parts)))
  else
    $error(
        "ms_sqrd: PART_LAST %0b on part %0d of a tile of %0d parts",
        sqrd_dec_fill_info[MS_TINFO_PART_LAST],
        tile_parts,
        takes[take_head].parts
    );

  a_part_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_dec_fill_done |-> sqrd_dec_fill_info[MS_TINFO_KILL] == takes[take_head].kill &&
      sqrd_dec_fill_info[MS_TINFO_PERMUTE] == takes[take_head].permute)
  else $error("ms_sqrd: handover record does not carry the kill and PERMUTE of its take");

  a_descriptor_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_start && !adm_kill |-> adm_desc_n >= 3'd1 && adm_desc_n <= 3'd4 &&
      adm_desc_m >= 4'(adm_desc_n) && adm_desc_m <= 4'd8)
  else $error("ms_sqrd: live tile with N %0d and M %0d", adm_desc_n, adm_desc_m);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_permute_n1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_start && !adm_kill && take_new.permute && adm_desc_n == 3'd1);

  c_permute_n2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_start && !adm_kill && take_new.permute && adm_desc_n == 3'd2);

  c_permute_n3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_start && !adm_kill && take_new.permute && adm_desc_n == 3'd3);

  c_permute_n4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_start && !adm_kill && take_new.permute && adm_desc_n == 3'd4);

  c_nine_held :
  cover property (@(posedge clk) disable iff (!rst_n) int'(adm_held_q) == PARTS);

  c_part_wait :
  cover property (@(posedge clk) disable iff (!rst_n) adm_wait);

  // Part 8 handed over and part 0 next, inside one PERMUTE tile
  c_part_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      sqrd_dec_fill_done && fill_part == PARTS - 1 && sqrd_dec_fill_info[MS_TINFO_PERMUTE] &&
      !sqrd_dec_fill_info[MS_TINFO_PART_LAST]);

  c_normal_to_permute :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_start && !adm_kill && take_new.permute && last_live && !last_permute);

  c_permute_to_normal :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_start && !adm_kill && !take_new.permute && last_live && last_permute);

  // --------------------------------------------------------------------------
  // Known outputs
  // --------------------------------------------------------------------------
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sqrd_chn_rd_en, sqrd_chn_drain_done, sqrd_q_wr_en, sqrd_r_wr_en, sqrd_dec_fill_done}
  ))
  else $error("ms_sqrd: unknown control output");

  a_info_known :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_dec_fill_done |-> !$isunknown(
      sqrd_dec_fill_info
  ))
  else $error("ms_sqrd: unknown fill_info at handover");

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) (sqrd_q_wr_en |-> !$isunknown(
      {sqrd_q_wr_part, sqrd_q_wr_addr}
  )) and(sqrd_r_wr_en |-> !$isunknown(
      {sqrd_r_wr_part, sqrd_r_wr_addr}
  )))
  else $error("ms_sqrd: unknown store write address");

endmodule

// ----------------------------------------------------------------------------
// Operand sources of the CORDIC arrays
// ----------------------------------------------------------------------------
module ms_sqrd_array_checker #(
    parameter int TASK_W = 37,
    parameter int AGES   = 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            3:0] res,
    input logic [            3:0] dec_res,
    input logic                   dec_wrap,
    input logic                   dec_slot,
    input logic [            2:0] dec_age,
    input logic [            2:0] dec_op,
    input logic [AGES*TASK_W-1:0] tasks,
    input logic [AGES*TASK_W-1:0] dec_tasks,
    input logic                   gv_issue,
    input logic [            2:0] gv_op,
    input logic [            1:0] gv_lo_sel,
    input logic [            1:0] gv_hi_sel,
    input logic [            3:0] gv_slot,
    input logic [            1:0] gv_k,
    input logic [            1:0] gv_c,
    input logic                   gv_par,
    input logic                   gv_out_valid,
    input logic [           16:0] gv_out_tag,
    input logic [          527:0] gv_result_a,
    input logic [          527:0] gv_hold1_q,
    input logic [          527:0] gv_hold2_q,
    input logic [          527:0] gv_hold5_0_q,
    input logic [          527:0] gv_hold5_1_q,
    input logic                   ph_issue,
    input logic                   ph_step0,
    input logic                   ph_out_valid,
    input logic [            1:0] ph_out_c,
    input logic                   lr_rd_en,
    input logic [            5:0] lr_rd_addr,
    input logic                   lr_wr_en,
    input logic [            5:0] lr_wr_addr
);

  localparam logic [1:0] LO_PREV = 2'd0;
  localparam logic [1:0] LO_HOLD1 = 2'd1;
  localparam logic [1:0] LO_HOLD2 = 2'd2;
  localparam logic [1:0] LO_GIVENS = 2'd3;
  localparam logic [1:0] HI_PHASE = 2'd0;
  localparam logic [1:0] HI_GIVENS = 2'd2;
  localparam logic [1:0] HI_HOLD5 = 2'd3;
  localparam logic [2:0] OP_R1_0 = 3'd0;
  localparam logic [2:0] OP_R1_1 = 3'd1;
  localparam logic [2:0] OP_R1_2 = 3'd2;
  localparam logic [2:0] OP_R1_3 = 3'd3;
  localparam logic [2:0] OP_R2_0 = 3'd4;
  localparam logic [2:0] OP_R2_1 = 3'd5;
  localparam logic [2:0] OP_R3 = 3'd6;

  // Producer and copy of each held row, and list RAM words written and not
  // yet read
  logic [  8:0] hold1_from;
  logic [  8:0] hold2_from;
  logic [  8:0] hold5_from       [2];
  logic [527:0] hold1_copy;
  logic [527:0] hold2_copy;
  logic [527:0] hold5_copy       [2];
  logic [ 63:0] list_fresh;
  logic         prev_phase_valid;
  logic [  1:0] prev_phase_c;

  logic [  2:0] out_op;
  logic [  5:0] out_id;
  logic [  5:0] issue_id;
  logic [  2:0] want_op;

  assign out_op   = gv_out_tag[8:6];
  assign out_id   = gv_out_tag[5:0];
  assign issue_id = {gv_k, gv_slot};

  always_comb begin
    case (gv_op)
      OP_R2_0: want_op = OP_R1_1;
      OP_R2_1: want_op = OP_R1_3;
      OP_R3:   want_op = OP_R2_1;
      default: want_op = OP_R3;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold1_from       <= '1;
      hold2_from       <= '1;
      hold5_from[0]    <= '1;
      hold5_from[1]    <= '1;
      list_fresh       <= '0;
      prev_phase_valid <= 1'b0;
      prev_phase_c     <= '0;
    end else begin
      prev_phase_valid <= ph_out_valid;
      prev_phase_c     <= ph_out_c;
      if (gv_out_valid && (out_op == OP_R1_0 || out_op == OP_R1_2)) begin
        hold1_from <= {out_op, out_id};
        hold1_copy <= gv_result_a;
      end
      if (gv_out_valid && out_op == OP_R2_0) begin
        hold2_from <= {out_op, out_id};
        hold2_copy <= gv_result_a;
      end
      if (gv_out_valid && out_op == OP_R1_2) begin
        hold5_from[gv_out_tag[15]] <= {out_op, out_id};
        hold5_copy[gv_out_tag[15]] <= gv_result_a;
      end
      if (lr_rd_en) list_fresh[lr_rd_addr] <= 1'b0;
      if (lr_wr_en) list_fresh[lr_wr_addr] <= 1'b1;
    end
  end

  a_hi_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      gv_issue && gv_op <= OP_R1_3 && gv_hi_sel == HI_PHASE |-> ph_out_valid && ph_out_c == gv_c)
  else $error("ms_sqrd: round 1 operation %0d without its phase row", gv_op);

  a_lo_prev :
  assert property (@(posedge clk) disable iff (!rst_n)
      gv_issue && gv_lo_sel == LO_PREV |-> prev_phase_valid && prev_phase_c == gv_c)
  else $error("ms_sqrd: round 1 operation %0d without its held phase row", gv_op);

  a_from_givens :
  assert property (@(posedge clk) disable iff (!rst_n)
      gv_issue && (gv_hi_sel == HI_GIVENS || gv_lo_sel == LO_GIVENS) |->
      gv_out_valid && out_op == want_op && out_id == issue_id)
  else $error("ms_sqrd: operation %0d does not meet its producer at the array output", gv_op);

  a_from_hold1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      gv_issue && gv_lo_sel == LO_HOLD1 |->
      hold1_from == {(gv_op == OP_R2_0) ? OP_R1_0 : OP_R1_2, issue_id} && gv_hold1_q == hold1_copy)
  else $error("ms_sqrd: hold 1 does not hold the row of operation %0d", gv_op);

  a_from_hold2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      gv_issue && gv_lo_sel == LO_HOLD2 |-> hold2_from == {OP_R2_0, issue_id} &&
      gv_hold2_q == hold2_copy)
  else $error("ms_sqrd: hold 2 does not hold the row of operation %0d", gv_op);

  a_from_hold5 :
  assert property (@(posedge clk) disable iff (!rst_n)
      gv_issue && gv_hi_sel == HI_HOLD5 |-> hold5_from[gv_par] == {OP_R1_2, issue_id} &&
      (gv_par ? gv_hold5_1_q : gv_hold5_0_q) == hold5_copy[gv_par])
  else $error("ms_sqrd: the unpaired row of M = 5 is not held");

  // Every remainder read by a later step was written by the step before
  a_list_written :
  assert property (@(posedge clk) disable iff (!rst_n) lr_rd_en |-> list_fresh[lr_rd_addr])
  else $error("ms_sqrd: list row %0d read before it was written", lr_rd_addr);

  a_list_no_clash :
  assert property (@(posedge clk) disable iff (!rst_n)
      lr_rd_en && lr_wr_en |-> lr_rd_addr != lr_wr_addr)
  else $error("ms_sqrd: list row %0d read and written at once", lr_rd_addr);

  a_phase_source :
  assert property (@(posedge clk) disable iff (!rst_n) ph_issue && !ph_step0 |-> $past(lr_rd_en))
  else $error("ms_sqrd: phase operation of a later step without its list read");

  // --------------------------------------------------------------------------
  // Issue decode a cycle ahead
  // --------------------------------------------------------------------------
  // Givens issue cycles of a step counted from its window, by operation
  localparam int WINDOW = 12;
  localparam int OPS = 8;
  localparam int ISSUE_CYCLE[OPS] = '{20, 22, 24, 26, 41, 45, 64, 83};

  logic       out_of_reset;
  logic [3:0] res_next;
  logic       table_slot;
  logic [2:0] table_age;
  logic [2:0] table_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign res_next = (res == 4'(WINDOW - 1)) ? 4'd0 : res + 4'd1;

  always_comb begin
    table_slot = 1'b0;
    table_age  = '0;
    table_op   = '0;
    for (int op = 0; op < OPS; op++) begin
      if (int'(dec_res) == ISSUE_CYCLE[op] % WINDOW) begin
        table_slot = 1'b1;
        table_age  = 3'(ISSUE_CYCLE[op] / WINDOW);
        table_op   = 3'(op);
      end
    end
  end

  a_dec_res_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) dec_res == res_next)
  else $error("ms_sqrd: decode residue %0d is not the one after %0d", dec_res, res);

  a_dec_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) dec_wrap == (res == 4'(WINDOW - 1)))
  else $error("ms_sqrd: decode wrap flag %0b at residue %0d", dec_wrap, res);

  a_dec_slot :
  assert property (@(posedge clk) disable iff (!rst_n) dec_slot == table_slot)
  else $error("ms_sqrd: Givens slot flag %0b at decode residue %0d", dec_slot, dec_res);

  a_dec_age_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_slot |-> dec_age == table_age && dec_op == table_op)
  else $error("ms_sqrd: age %0d and operation %0d at decode residue %0d", dec_age, dec_op, dec_res);

  // The task words chosen a cycle early are the ones in place a cycle later
  a_dec_tasks :
  assert property (@(posedge clk) disable iff (!rst_n) out_of_reset |-> tasks === $past(dec_tasks))
  else $error("ms_sqrd: step tasks decoded a cycle early differ from the tasks in place");

endmodule

// ----------------------------------------------------------------------------
// Word range of the CORDIC datapath
// ----------------------------------------------------------------------------
module ms_sqrd_cordic_checker #(
    parameter int LANES  = 1,
    parameter int WORD_W = 22
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    out_valid,
    input logic [LANES*WORD_W-1:0] out_x,
    input logic [LANES*WORD_W-1:0] out_y
);

  // Every compensated word stays below 2^20, so no word before compensation
  // (1.65 times larger) reaches the 22-bit limit
  localparam int LIMIT = 1 << 20;

  function automatic logic in_range(input logic [LANES*WORD_W-1:0] words);
    for (int lane = 0; lane < LANES; lane++) begin
      int value;
      value = int'($signed(words[lane*WORD_W+:WORD_W]));
      if (value >= LIMIT || value <= -LIMIT) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> in_range(
      out_x
  ) && in_range(
      out_y
  ))
  else $error("ms_sqrd: CORDIC word beyond 2^20");

endmodule

// ----------------------------------------------------------------------------
// Normalized inputs
// ----------------------------------------------------------------------------
module ms_sqrd_input_checker (
    clk,
    rst_n,
    row_ok,
    adm_n,
    exp_value,
    rounded,
    hn,
    sn_load,
    sn_shifted,
    sn
);

  `include "ms_defs.vh"

  parameter int HN_W = 14;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic row_ok;
  input logic [MS_D_N_W-1:0] adm_n;
  input logic [MS_EXP_W-1:0] exp_value;
  input logic [2*MS_MAX_LAYERS*2*MS_SAMPLE_W-1:0] rounded;
  input logic [2*MS_MAX_LAYERS*HN_W-1:0] hn;
  input logic sn_load;
  input logic [2*MS_SAMPLE_W+1-1:0] sn_shifted;
  input logic [HN_W-1:0] sn;

  localparam int PARTS = 8;
  localparam int LIMIT = 4096;

  // Every part of a row holds its shifted product exactly, and the exponent
  // keeps it within +-4096
  function automatic logic row_exact(input logic [255:0] sums, input logic [4:0] shift,
                                     input logic [PARTS*HN_W-1:0] words, input logic [2:0] layers);
    for (int part = 0; part < PARTS; part++) begin
      longint full;
      full = longint'($signed(sums[32*part+:32])) >>> shift;
      if (part / 2 < int'(layers)) begin
        if (full > LIMIT || full < -LIMIT) return 1'b0;
        if (full != longint'($signed(words[HN_W*part+:HN_W]))) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_row_exact :
  assert property (@(posedge clk) disable iff (!rst_n) row_ok |=> row_exact(
      $past(rounded), $past(exp_value), hn, $past(adm_n)
  ))
  else $error("ms_sqrd: normalized channel entry out of range or cut");

  a_sigma_exact :
  assert property (@(posedge clk) disable iff (!rst_n) sn_load |=> longint'(sn) == longint'($past(
      sn_shifted
  )) && int'(sn) <= LIMIT)
  else $error("ms_sqrd: normalized sigma %0d out of range or cut", $past(sn_shifted));

endmodule

// ----------------------------------------------------------------------------
// Result buffer
// ----------------------------------------------------------------------------
module ms_sqrd_output_checker (
    input logic clk,
    input logic rst_n,
    input logic pivot_wr_en,
    input logic reload_wr_en
);

  a_single_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(pivot_wr_en && reload_wr_en))
  else $error("ms_sqrd: pivot and reload copy write the result buffer at once");

endmodule

bind ms_sqrd ms_sqrd_checker u_ms_sqrd_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tile_chn_drain_valid(tile_chn_drain_valid),
    .tile_chn_drain_info (tile_chn_drain_info),
    .sqrd_chn_rd_en      (sqrd_chn_rd_en),
    .sqrd_chn_drain_done (sqrd_chn_drain_done),
    .tile_dec_fill_ready (tile_dec_fill_ready),
    .sqrd_q_wr_en        (sqrd_q_wr_en),
    .sqrd_q_wr_part      (sqrd_q_wr_part),
    .sqrd_q_wr_addr      (sqrd_q_wr_addr),
    .sqrd_r_wr_en        (sqrd_r_wr_en),
    .sqrd_r_wr_part      (sqrd_r_wr_part),
    .sqrd_r_wr_addr      (sqrd_r_wr_addr),
    .sqrd_dec_fill_done  (sqrd_dec_fill_done),
    .sqrd_dec_fill_info  (sqrd_dec_fill_info),
    .tile_dec_freed      (tile_dec_freed),
    .adm_held_q          (adm_held_q),
    .adm_start           (adm_start),
    .adm_wait            (adm_wait),
    .adm_part_admit      (adm_part_admit),
    .adm_kill            (adm_kill),
    .adm_desc_n          (adm_desc_n),
    .adm_desc_m          (adm_desc_m)
);

bind ms_sqrd_array ms_sqrd_array_checker #(
    .TASK_W(TASK_W),
    .AGES  (AGES)
) u_ms_sqrd_array_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .res         (res),
    .dec_res     (dec_res_q),
    .dec_wrap    (dec_wrap_q),
    .dec_slot    (dec_slot_q),
    .dec_age     (dec_age_q),
    .dec_op      (dec_op_q),
    .tasks       (tasks),
    .dec_tasks   (dec_tasks),
    .gv_issue    (gv_issue_q),
    .gv_op       (gv_tag_q[8:6]),
    .gv_lo_sel   (gv_lo_sel_q),
    .gv_hi_sel   (gv_hi_sel_q),
    .gv_slot     (gv_tag_q[3:0]),
    .gv_k        (gv_tag_q[5:4]),
    .gv_c        (gv_c),
    .gv_par      (gv_tag_q[15]),
    .gv_out_valid(gv_out_valid),
    .gv_out_tag  (gv_out_tag),
    .gv_result_a (gv_result_a),
    .gv_hold1_q  (gv_hold1_q),
    .gv_hold2_q  (gv_hold2_q),
    .gv_hold5_0_q(gv_hold5_q[0]),
    .gv_hold5_1_q(gv_hold5_q[1]),
    .ph_issue    (ph_issue_q),
    .ph_step0    (ph_step0_q),
    .ph_out_valid(ph_out_valid),
    .ph_out_c    (ph_out_c),
    .lr_rd_en    (lr_rd_en),
    .lr_rd_addr  (lr_rd_addr),
    .lr_wr_en    (lr_wr_en),
    .lr_wr_addr  (lr_wr_addr)
);

bind ms_sqrd_cordic ms_sqrd_cordic_checker #(
    .LANES (LANES),
    .WORD_W(WORD_W)
) u_ms_sqrd_cordic_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .out_valid(out_valid),
    .out_x    (out_x),
    .out_y    (out_y)
);

bind ms_sqrd_input ms_sqrd_input_checker #(
    .HN_W(HN_W)
) u_ms_sqrd_input_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .row_ok    (in_row_ok_q[1] && in_normal),
    .adm_n     (adm_n),
    .exp_value (in_exp_q),
    .rounded   (in_pr_q),
    .hn        (in_hn_q),
    .sn_load   (in_normal && (ofs == OFS_SN)),
    .sn_shifted(in_sn_shifted),
    .sn        (in_sn_q)
);

bind ms_sqrd_output ms_sqrd_output_checker u_ms_sqrd_output_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pivot_wr_en (pivot_wr_en),
    .reload_wr_en(reload_wr_en)
);
