// ============================================================================
// ms_sqrd_checker.sv : ms_sqrd handshake, part and schedule assertions
// ============================================================================

module ms_sqrd_checker (
    clk,
    rst_n,
    tile_chn_drain_valid,
    tile_chn_drain_info,
    sqrd_chn_rd_en,
    sqrd_chn_drain_done,
    sqrd_q_wr_en,
    sqrd_q_wr_part,
    sqrd_q_wr_addr,
    sqrd_r_wr_en,
    sqrd_r_wr_part,
    sqrd_r_wr_addr,
    sqrd_dec_fill_take,
    sqrd_dec_fill_count,
    sqrd_dec_fill_done,
    sqrd_dec_fill_info,
    tile_dec_freed,
    adm_held_q,
    adm_start,
    adm_step,
    adm_rest_q,
    adm_wait,
    adm_part_admit,
    adm_admit_count,
    adm_one_part,
    adm_part_final,
    adm_kill,
    adm_permute,
    adm_new_n,
    adm_new_m,
    lane_surv_valid
);

  `include "ms_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic tile_chn_drain_valid;
  input logic [MS_TINFO_W-1:0] tile_chn_drain_info;
  input logic sqrd_chn_rd_en;
  input logic sqrd_chn_drain_done;
  input logic sqrd_q_wr_en;
  input logic [MS_PART_W-1:0] sqrd_q_wr_part;
  input logic [MS_QH_ADDR_W-1:0] sqrd_q_wr_addr;
  input logic sqrd_r_wr_en;
  input logic [MS_PART_W-1:0] sqrd_r_wr_part;
  input logic [MS_RREC_ADDR_W-1:0] sqrd_r_wr_addr;
  input logic sqrd_dec_fill_take;
  input logic [MS_DEC_COUNT_W-1:0] sqrd_dec_fill_count;
  input logic sqrd_dec_fill_done;
  input logic [MS_TINFO_W-1:0] sqrd_dec_fill_info;
  input logic [MS_DEC_COUNT_W-1:0] tile_dec_freed;
  input logic [MS_PART_W-1:0] adm_held_q;
  input logic adm_start;
  input logic adm_step;
  input logic adm_rest_q;
  input logic adm_wait;
  input logic adm_part_admit;
  input logic [MS_DEC_COUNT_W-1:0] adm_admit_count;
  input logic adm_one_part;
  input logic adm_part_final;
  input logic adm_kill;
  input logic adm_permute;
  input logic [MS_D_N_W-1:0] adm_new_n;
  input logic [MS_D_M_W:0] adm_new_m;
  input logic [MS_SQRD_LANES-1:0] lane_surv_valid;

  localparam int PARTS = MS_DEC_PARTS;
  localparam int QH_ROWS = MS_QH_ROWS;
  localparam int SUBCARRIERS = MS_SUBCARRIERS;

  typedef enum logic [1:0] {
    PART_FREE,
    PART_TAKEN,
    PART_HANDED
  } part_e;

  // --------------------------------------------------------------------------
  // Part model
  // --------------------------------------------------------------------------
  // Parts are taken from the take pointer, handed over from the fill
  // pointer and freed from the free pointer, all in rotation. Each taken
  // part keeps the PART_LAST bit that its take decided.
  int    take_part;
  int    fill_part;
  int    free_part;
  int    held;
  part_e part_state [PARTS];
  logic  part_last  [PARTS];

  // The take pulse follows the admission by a cycle, and so does the
  // PART_LAST bit of its last part
  logic  take_last_q;

  function automatic int count_held(input part_e states[PARTS]);
    int count = 0;
    for (int part = 0; part < PARTS; part++) count += (states[part] != PART_FREE);
    return count;
  endfunction

  function automatic logic taken_free(input part_e states[PARTS], input int first, input int count);
    for (int j = 0; j < count; j++) begin
      if (states[(first+j)%PARTS] != PART_FREE) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic freed_handed(input part_e states[PARTS], input int first,
                                        input int count);
    for (int j = 0; j < count; j++) begin
      if (states[(first+j)%PARTS] != PART_HANDED) return 1'b0;
    end
    return 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_part <= 0;
      fill_part <= 0;
      free_part <= 0;
      held      <= 0;
      for (int part = 0; part < PARTS; part++) begin
        part_state[part] <= PART_FREE;
        part_last[part]  <= 1'b0;
      end
    end else begin
      held <= held + (sqrd_dec_fill_take ? int'(sqrd_dec_fill_count) : 0) - int'(tile_dec_freed);
      if (sqrd_dec_fill_take) begin
        for (int j = 0; j < int'(sqrd_dec_fill_count); j++) begin
          part_state[(take_part+j)%PARTS] <= PART_TAKEN;
          part_last[(take_part+j)%PARTS]  <= 1'b0;
        end
        part_last[(take_part+int'(sqrd_dec_fill_count)-1)%PARTS] <= take_last_q;
        take_part <= (take_part + int'(sqrd_dec_fill_count)) % PARTS;
      end
      if (sqrd_dec_fill_done) begin
        part_state[fill_part] <= PART_HANDED;
        fill_part             <= (fill_part + 1) % PARTS;
      end
      for (int part = 0; part < int'(tile_dec_freed); part++) begin
        part_state[(free_part+part)%PARTS] <= PART_FREE;
      end
      free_part <= (free_part + int'(tile_dec_freed)) % PARTS;
    end
  end

  always_ff @(posedge clk) begin
    take_last_q <= adm_start ? ((adm_admit_count > 3'd1) || adm_one_part) : adm_part_final;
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
  // Takes
  // --------------------------------------------------------------------------
  a_take_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_dec_fill_take |-> sqrd_dec_fill_count == 3'd1 || sqrd_dec_fill_count == 3'd2 ||
      sqrd_dec_fill_count == 3'd4)
  else $error("ms_sqrd: %0d parts taken at once", $sampled(sqrd_dec_fill_count));

  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_dec_fill_take |-> taken_free(
      part_state, take_part, int'(sqrd_dec_fill_count)
  ))
  else
    $error("ms_sqrd: %0d parts taken from part %0d, not all free", sqrd_dec_fill_count, take_part);

  a_take_admitted :
  assert property (@(posedge clk) disable iff (!rst_n) adm_part_admit |=> sqrd_dec_fill_take)
  else $error("ms_sqrd: parts admitted without a take");

  // --------------------------------------------------------------------------
  // Writes and handovers
  // --------------------------------------------------------------------------
  a_q_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_q_wr_en |-> int'(sqrd_q_wr_part) < PARTS && part_state[sqrd_q_wr_part] == PART_TAKEN)
  else $error("ms_sqrd: Q^H write to part %0d, which it has not taken", $sampled(sqrd_q_wr_part));

  a_r_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_r_wr_en |-> int'(sqrd_r_wr_part) < PARTS && part_state[sqrd_r_wr_part] == PART_TAKEN)
  else $error("ms_sqrd: R write to part %0d, which it has not taken", $sampled(sqrd_r_wr_part));

  a_q_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_q_wr_en |-> int'(sqrd_q_wr_addr) < QH_ROWS)
  else $error("ms_sqrd: Q^H row %0d beyond the part", sqrd_q_wr_addr);

  a_r_row_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_r_wr_en |-> int'(sqrd_r_wr_addr) < SUBCARRIERS)
  else $error("ms_sqrd: R row %0d beyond the part", sqrd_r_wr_addr);

  a_fill_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_dec_fill_done |-> part_state[fill_part] == PART_TAKEN)
  else $error("ms_sqrd: fill_done of part %0d, which it was not filling", fill_part);

  a_handover_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_dec_fill_done |-> !sqrd_r_wr_en && !sqrd_q_wr_en)
  else $error("ms_sqrd: handover in the cycle of a write");

  // The last part of a tile, and only it, carries PART_LAST
  a_part_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_dec_fill_done |-> sqrd_dec_fill_info[MS_TINFO_PART_LAST] == part_last[fill_part])
  else
    $error(
        "ms_sqrd: PART_LAST %0b on part %0d, expected %0b",
        sqrd_dec_fill_info[MS_TINFO_PART_LAST],
        fill_part,
        part_last[fill_part]
    );

  // --------------------------------------------------------------------------
  // Held parts
  // --------------------------------------------------------------------------
  a_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(adm_held_q) <= PARTS)
  else $error("ms_sqrd: %0d parts held", adm_held_q);

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(adm_held_q) == held + (sqrd_dec_fill_take ? int'(sqrd_dec_fill_count) : 0))
  else $error("ms_sqrd: held count %0d, parts taken and not freed %0d", adm_held_q, held);

  a_held_states :
  assert property (@(posedge clk) disable iff (!rst_n) held == count_held(part_state))
  else
    $error(
        "ms_sqrd: %0d parts held by the takes, %0d by their states", held, count_held(part_state)
    );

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

  a_admit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_part_admit |-> int'(adm_held_q) + int'(adm_admit_count) <= PARTS)
  else $error("ms_sqrd: %0d parts admitted with %0d held", adm_admit_count, adm_held_q);

  a_descriptor_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_start && !adm_kill |-> adm_new_n >= 4'd1 && adm_new_n <= 4'd8 &&
      adm_new_m >= 5'(adm_new_n) && adm_new_m <= 5'd16)
  else $error("ms_sqrd: live tile with N %0d and M %0d", adm_new_n, adm_new_m);

  a_permute_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      adm_start && adm_permute |-> adm_new_n <= 4'd4 && adm_new_m <= 5'd8)
  else $error("ms_sqrd: PERMUTE tile with N %0d and M %0d", adm_new_n, adm_new_m);

  // A decomposition of more than 4 layers owns the interval after it
  a_rest_idle :
  assert property (@(posedge clk) disable iff (!rst_n) adm_rest_q |-> !adm_start && !adm_step)
  else $error("ms_sqrd: admission in the rest interval of a decomposition of more than 4 layers");

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  a_survivor_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(&lane_surv_valid))
  else $error("ms_sqrd: survivors of both lanes in one cycle");

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_take_two :
  cover property (@(posedge clk) disable iff (!rst_n) sqrd_dec_fill_take && sqrd_dec_fill_count == 3'd2);

  c_take_permute :
  cover property (@(posedge clk) disable iff (!rst_n)
      adm_part_admit && !adm_start && adm_admit_count == 3'd1);

  c_all_held :
  cover property (@(posedge clk) disable iff (!rst_n) int'(adm_held_q) == PARTS);

  c_wait :
  cover property (@(posedge clk) disable iff (!rst_n) adm_wait);

  c_start_m16 :
  cover property (@(posedge clk) disable iff (!rst_n) adm_start && !adm_kill && adm_new_m == 5'd16);

  c_start_eight :
  cover property (@(posedge clk) disable iff (!rst_n) adm_start && !adm_kill && adm_new_n > 4'd4);

  c_rest :
  cover property (@(posedge clk) disable iff (!rst_n) adm_rest_q && adm_wait);

  c_start_killed_wide :
  cover property (@(posedge clk) disable iff (!rst_n) adm_start && adm_kill && adm_new_m > 5'd8);

  c_handover_burst :
  cover property (@(posedge clk) disable iff (!rst_n) sqrd_dec_fill_done ##1 sqrd_dec_fill_done);

  // --------------------------------------------------------------------------
  // Known values
  // --------------------------------------------------------------------------
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sqrd_chn_rd_en,
        sqrd_chn_drain_done,
        sqrd_q_wr_en,
        sqrd_r_wr_en,
        sqrd_dec_fill_take,
        sqrd_dec_fill_done
      }
  ))
  else $error("ms_sqrd: unknown control output");

  a_known_take :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_dec_fill_take |-> !$isunknown(
      sqrd_dec_fill_count
  ))
  else $error("ms_sqrd: unknown take count");

  a_known_handover :
  assert property (@(posedge clk) disable iff (!rst_n) sqrd_dec_fill_done |-> !$isunknown(
      sqrd_dec_fill_info
  ))
  else $error("ms_sqrd: unknown handover record");

  a_known_write :
  assert property (@(posedge clk) disable iff (!rst_n) (sqrd_q_wr_en |-> !$isunknown(
      {sqrd_q_wr_part, sqrd_q_wr_addr}
  )) and(sqrd_r_wr_en |-> !$isunknown(
      {sqrd_r_wr_part, sqrd_r_wr_addr}
  )))
  else $error("ms_sqrd: unknown write address");

endmodule

// ----------------------------------------------------------------------------
// Result buffer writes of the output stage
// ----------------------------------------------------------------------------
module ms_sqrd_output_checker (
    input logic clk,
    input logic rst_n,
    input logic pivot_wr_en,
    input logic reload_wr_en
);

  a_rbuf_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(pivot_wr_en && reload_wr_en))
  else $error("ms_sqrd_output: survivor and reload record written in one cycle");

endmodule

bind ms_sqrd ms_sqrd_checker u_ms_sqrd_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .tile_chn_drain_valid(tile_chn_drain_valid),
    .tile_chn_drain_info (tile_chn_drain_info),
    .sqrd_chn_rd_en      (sqrd_chn_rd_en),
    .sqrd_chn_drain_done (sqrd_chn_drain_done),
    .sqrd_q_wr_en        (sqrd_q_wr_en),
    .sqrd_q_wr_part      (sqrd_q_wr_part),
    .sqrd_q_wr_addr      (sqrd_q_wr_addr),
    .sqrd_r_wr_en        (sqrd_r_wr_en),
    .sqrd_r_wr_part      (sqrd_r_wr_part),
    .sqrd_r_wr_addr      (sqrd_r_wr_addr),
    .sqrd_dec_fill_take  (sqrd_dec_fill_take),
    .sqrd_dec_fill_count (sqrd_dec_fill_count),
    .sqrd_dec_fill_done  (sqrd_dec_fill_done),
    .sqrd_dec_fill_info  (sqrd_dec_fill_info),
    .tile_dec_freed      (tile_dec_freed),
    .adm_held_q          (adm_held_q),
    .adm_start           (adm_start),
    .adm_step            (adm_step),
    .adm_rest_q          (adm_rest_q),
    .adm_wait            (adm_wait),
    .adm_part_admit      (adm_part_admit),
    .adm_admit_count     (adm_admit_count),
    .adm_one_part        (adm_one_part),
    .adm_part_final      (adm_part_final),
    .adm_kill            (adm_kill),
    .adm_permute         (adm_permute),
    .adm_new_n           (adm_new_n),
    .adm_new_m           (adm_new_m),
    .lane_surv_valid     (lane_surv_valid)
);

bind ms_sqrd_output ms_sqrd_output_checker u_ms_sqrd_output_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pivot_wr_en (pivot_wr_en),
    .reload_wr_en(reload_wr_en)
);
