// ============================================================================
// ms_tile_checker.sv : tile store ownership assertions
// ============================================================================

module ms_tile_store_checker (
    clk,
    rst_n,
    fill_ready,
    fill_done,
    fill_info,
    drain_valid,
    drain_info,
    drain_done,
    fill_part,
    drain_part,
    state,
    write_a,
    write_a_part,
    write_b,
    write_b_part,
    read_a,
    read_a_part,
    read_b,
    read_b_part
);

  `include "ms_defs.vh"

  parameter string STORE = "vec";
  parameter int PARTS = 2;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic fill_ready;
  input logic fill_done;
  input logic [MS_TINFO_W-1:0] fill_info;
  input logic drain_valid;
  input logic [MS_TINFO_W-1:0] drain_info;
  input logic drain_done;
  input logic [MS_PART_W-1:0] fill_part;
  input logic [MS_PART_W-1:0] drain_part;
  input logic [MS_OWN_W*PARTS-1:0] state;
  input logic write_a;
  input logic [MS_PART_W-1:0] write_a_part;
  input logic write_b;
  input logic [MS_PART_W-1:0] write_b_part;
  input logic read_a;
  input logic [MS_PART_W-1:0] read_a_part;
  input logic read_b;
  input logic [MS_PART_W-1:0] read_b_part;

  localparam logic [MS_OWN_W-1:0] FREE = MS_OWN_FREE;
  localparam logic [MS_OWN_W-1:0] FILLING = MS_OWN_FILLING;
  localparam logic [MS_OWN_W-1:0] FULL = MS_OWN_FULL;
  localparam logic [MS_OWN_W-1:0] DRAINING = MS_OWN_DRAINING;

  logic [  MS_OWN_W-1:0] part_state     [PARTS];
  logic [  MS_OWN_W-1:0] past_state     [PARTS];
  int                    filling_count;
  int                    draining_count;
  int                    held_count;

  // Shadow rotation, kept apart from the design's counters
  logic [MS_TINFO_W-1:0] shadow_info    [PARTS];
  int                    shadow_fill;
  int                    shadow_drain;
  int                    shadow_held;

  always_comb begin
    filling_count  = 0;
    draining_count = 0;
    held_count     = 0;
    for (int p = 0; p < PARTS; p++) begin
      part_state[p] = state[MS_OWN_W*p+:MS_OWN_W];
      if (part_state[p] == FILLING) filling_count++;
      if (part_state[p] == DRAINING) draining_count++;
      if (part_state[p] == FULL || part_state[p] == DRAINING) held_count++;
    end
  end

  // Assertions sample their arguments, so the state goes in as one
  function automatic logic [MS_OWN_W-1:0] state_of(input logic [MS_OWN_W*PARTS-1:0] states,
                                                   input logic [MS_PART_W-1:0] part);
    return (int'(part) < PARTS) ? states[MS_OWN_W*part+:MS_OWN_W] : {MS_OWN_W{1'bx}};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_fill  <= 0;
      shadow_drain <= 0;
      shadow_held  <= 0;
      for (int p = 0; p < PARTS; p++) begin
        past_state[p] <= (p == 0) ? FILLING : FREE;
      end
    end else begin
      if (fill_done && fill_ready) begin
        shadow_info[shadow_fill] <= fill_info;
        shadow_fill              <= (shadow_fill + 1) % PARTS;
      end
      if (drain_done && drain_valid) begin
        shadow_drain <= (shadow_drain + 1) % PARTS;
      end
      shadow_held <= shadow_held + int'(fill_done && fill_ready) - int'(drain_done && drain_valid);
      for (int p = 0; p < PARTS; p++) begin
        past_state[p] <= part_state[p];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_fill_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> fill_ready)
  else $error("%s store: fill_done while the filler owns no part", STORE);

  a_drain_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> drain_valid)
  else $error("%s store: drain_done while the drainer owns no part", STORE);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fill_ready, drain_valid, fill_done, drain_done, fill_part, drain_part, state}
  ))
  else $error("%s store: unknown handshake or state", STORE);

  a_info_known :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> !$isunknown(fill_info))
  else $error("%s store: fill_info unknown at fill_done", STORE);

  // --------------------------------------------------------------------------
  // Accesses
  // --------------------------------------------------------------------------
  a_write_a_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_a |-> write_a_part == fill_part && state_of(
      state, write_a_part
  ) == FILLING)
  else $error("%s store: write into part %0d, which the filler does not own", STORE, write_a_part);

  a_write_b_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_b |-> write_b_part == fill_part && state_of(
      state, write_b_part
  ) == FILLING)
  else $error("%s store: write into part %0d, which the filler does not own", STORE, write_b_part);

  a_read_a_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_a |-> read_a_part == drain_part && state_of(
      state, read_a_part
  ) == DRAINING)
  else $error("%s store: read of part %0d, which the drainer does not own", STORE, read_a_part);

  a_read_b_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_b |-> read_b_part == drain_part && state_of(
      state, read_b_part
  ) == DRAINING)
  else $error("%s store: read of part %0d, which the drainer does not own", STORE, read_b_part);

  // --------------------------------------------------------------------------
  // Exclusive ownership
  // --------------------------------------------------------------------------
  a_one_filler :
  assert property (@(posedge clk) disable iff (!rst_n) filling_count <= 1)
  else $error("%s store: %0d parts owned by the filler", STORE, filling_count);

  a_one_drainer :
  assert property (@(posedge clk) disable iff (!rst_n) draining_count <= 1)
  else $error("%s store: %0d parts owned by the drainer", STORE, draining_count);

  a_part_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(fill_part) < PARTS && int'(drain_part) < PARTS)
  else $error("%s store: part counter out of range", STORE);

  // The filler's next part is either its own or, with every part full, the
  // drainer's. The drainer's next part is its own or, with every part
  // empty, the filler's.
  a_fill_part_state :
  assert property (@(posedge clk) disable iff (!rst_n) state_of(
      state, fill_part
  ) == FILLING || state_of(
      state, fill_part
  ) == DRAINING)
  else $error("%s store: filler's next part is in state %0d", STORE, state_of(state, fill_part));

  a_drain_part_state :
  assert property (@(posedge clk) disable iff (!rst_n) state_of(
      state, drain_part
  ) == DRAINING || state_of(
      state, drain_part
  ) == FILLING)
  else $error("%s store: drainer's next part is in state %0d", STORE, state_of(state, drain_part));

  a_ready_state :
  assert property (@(posedge clk) disable iff (!rst_n) fill_ready == (state_of(
      state, fill_part
  ) == FILLING) && drain_valid == (state_of(
      state, drain_part
  ) == DRAINING))
  else $error("%s store: ready or valid disagrees with the part state", STORE);

  // --------------------------------------------------------------------------
  // Rotation order
  // --------------------------------------------------------------------------
  a_fill_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_part) == shadow_fill)
  else $error("%s store: fill counter %0d, expected %0d", STORE, fill_part, shadow_fill);

  a_drain_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(drain_part) == shadow_drain)
  else $error("%s store: drain counter %0d, expected %0d", STORE, drain_part, shadow_drain);

  a_held_parts :
  assert property (@(posedge clk) disable iff (!rst_n) held_count == shadow_held)
  else $error("%s store: %0d full parts, expected %0d", STORE, held_count, shadow_held);

  a_drain_info :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid |-> drain_info == shadow_info[shadow_drain])
  else $error("%s store: drain_info %h out of fill order", STORE, drain_info);

  // A part leaves the filler only by its fill_done and the drainer only by
  // its drain_done.
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    a_fill_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_state[p] == FILLING && part_state[p] != FILLING |->
        $past(
        fill_done
    ) && $past(
        int'(fill_part)
    ) == p)
    else $error("%s store: part %0d left the filler without fill_done", STORE, p);

    a_drain_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_state[p] == DRAINING && part_state[p] != DRAINING |->
        $past(
        drain_done
    ) && $past(
        int'(drain_part)
    ) == p)
    else $error("%s store: part %0d left the drainer without drain_done", STORE, p);

    c_full_wait :
    cover property (@(posedge clk) disable iff (!rst_n) part_state[p] == FULL);
  end

  c_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) held_count == PARTS);

  c_fill_and_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_done && fill_ready && drain_done && drain_valid);

endmodule

module ms_tile_run_checker (
    clk,
    rst_n,
    fill_ready,
    fill_done,
    fill_info,
    run_done,
    run_half,
    drain_valid,
    drain_info,
    drain_done,
    run_full,
    fill_part,
    drain_part,
    state,
    runs,
    write,
    write_half,
    write_sym,
    read,
    read_half,
    read_sym
);

  `include "ms_defs.vh"

  parameter int PARTS = 2;
  parameter int RUNS = MS_SYMBOLS;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic fill_ready;
  input logic fill_done;
  input logic [MS_TINFO_W-1:0] fill_info;
  input logic [RUNS-1:0] run_done;
  input logic [MS_PART_W-1:0] run_half;
  input logic drain_valid;
  input logic [MS_TINFO_W-1:0] drain_info;
  input logic drain_done;
  input logic [RUNS-1:0] run_full;
  input logic [MS_PART_W-1:0] fill_part;
  input logic [MS_PART_W-1:0] drain_part;
  input logic [MS_OWN_W*PARTS-1:0] state;
  input logic [RUNS*PARTS-1:0] runs;
  input logic write;
  input logic [MS_PART_W-1:0] write_half;
  input logic [MS_SYM_W-1:0] write_sym;
  input logic read;
  input logic [MS_PART_W-1:0] read_half;
  input logic [MS_SYM_W-1:0] read_sym;

  localparam logic [MS_OWN_W-1:0] FREE = MS_OWN_FREE;
  localparam logic [MS_OWN_W-1:0] FILLING = MS_OWN_FILLING;
  localparam logic [MS_OWN_W-1:0] DRAINING = MS_OWN_DRAINING;
  localparam logic [MS_OWN_W-1:0] DRAINED = MS_OWN_DRAINED;
  localparam logic [RUNS-1:0] ALL_RUNS = '1;

  logic fill_fire;
  logic drain_fire;
  logic run_given;

  assign fill_fire  = fill_done && fill_ready;
  assign drain_fire = drain_done && drain_valid;

  // Shadow of the store, kept apart from the design's counters. A half is
  // given from its record until it is drained and every run handed over,
  // and recorded from its record until its drain. The filler holds the half
  // at its fill pointer while that half is not given, and the runs not yet
  // handed over of every given half.
  logic [MS_TINFO_W-1:0] shadow_info        [PARTS];
  logic                  shadow_given       [PARTS];
  logic                  shadow_record      [PARTS];
  logic [      RUNS-1:0] shadow_runs        [PARTS];
  logic                  shadow_written     [PARTS];
  int                    shadow_fill;
  int                    shadow_drain;
  int                    shadow_newest;
  logic                  expect_ready;
  logic                  expect_valid;
  logic [      RUNS-1:0] expect_full;
  logic [RUNS*PARTS-1:0] filler_runs;
  logic [RUNS*PARTS-1:0] drainer_runs;
  logic [RUNS*PARTS-1:0] store_filler_runs;
  logic [RUNS*PARTS-1:0] store_drainer_runs;
  int                    filling_count;
  int                    filler_halves;

  // Design state, one cycle back
  logic [  MS_OWN_W-1:0] part_state         [PARTS];
  logic [      RUNS-1:0] part_runs          [PARTS];
  logic [  MS_OWN_W-1:0] past_state         [PARTS];
  logic [      RUNS-1:0] past_taken         [PARTS];
  logic                  past_drained       [PARTS];

  always_comb begin
    filling_count = 0;
    for (int p = 0; p < PARTS; p++) begin
      part_state[p] = state[MS_OWN_W*p+:MS_OWN_W];
      part_runs[p]  = runs[RUNS*p+:RUNS];
      if (part_state[p] == FILLING) filling_count++;
    end
    expect_ready = !shadow_given[shadow_fill];
    expect_valid = shadow_record[shadow_drain];
    expect_full = shadow_runs[shadow_drain];
    run_given    = (int'(run_half) < PARTS) &&
                   (shadow_given[run_half] || (fill_fire && int'(run_half) == shadow_fill));

    // Runs each side owns, by the reference and by the store's own states
    filler_runs = '0;
    drainer_runs = '0;
    store_filler_runs = '0;
    store_drainer_runs = '0;
    filler_halves = 0;
    for (int p = 0; p < PARTS; p++) begin
      if (shadow_given[p] || p == shadow_fill) filler_runs[RUNS*p+:RUNS] = ~shadow_runs[p];
      if (p == shadow_drain && shadow_record[p]) drainer_runs[RUNS*p+:RUNS] = shadow_runs[p];
      if (part_state[p] != FREE) store_filler_runs[RUNS*p+:RUNS] = ~part_runs[p];
      if (int'(drain_part) == p && part_state[p] == DRAINING) begin
        store_drainer_runs[RUNS*p+:RUNS] = part_runs[p];
      end
      if (store_filler_runs[RUNS*p+:RUNS] != '0) filler_halves++;
    end
  end

  function automatic logic [MS_OWN_W-1:0] state_of(input logic [MS_OWN_W*PARTS-1:0] states,
                                                   input logic [MS_PART_W-1:0] part);
    return (int'(part) < PARTS) ? states[MS_OWN_W*part+:MS_OWN_W] : {MS_OWN_W{1'bx}};
  endfunction

  function automatic logic run_of(input logic [RUNS*PARTS-1:0] held,
                                  input logic [MS_PART_W-1:0] part, input logic [MS_SYM_W-1:0] sym);
    return (int'(part) < PARTS && int'(sym) < RUNS) ? held[RUNS*part+sym] : 1'bx;
  endfunction

  function automatic logic [RUNS-1:0] runs_of(input logic [RUNS*PARTS-1:0] held,
                                              input logic [MS_PART_W-1:0] part);
    return (int'(part) < PARTS) ? held[RUNS*part+:RUNS] : '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_fill   <= 0;
      shadow_drain  <= 0;
      shadow_newest <= PARTS - 1;
      for (int p = 0; p < PARTS; p++) begin
        shadow_given[p]   <= 1'b0;
        shadow_record[p]  <= 1'b0;
        shadow_runs[p]    <= '0;
        shadow_written[p] <= 1'b0;
        past_state[p]     <= (p == 0) ? FILLING : FREE;
        past_taken[p]     <= '0;
        past_drained[p]   <= 1'b0;
      end
    end else begin
      automatic logic            given [PARTS];
      automatic logic            record[PARTS];
      automatic logic [RUNS-1:0] held  [PARTS];

      for (int p = 0; p < PARTS; p++) begin
        given[p]  = shadow_given[p];
        record[p] = shadow_record[p];
        held[p]   = shadow_runs[p];
      end

      // Record, then the runs of the named half, which may be that record's
      if (fill_fire) begin
        given[shadow_fill]  = 1'b1;
        record[shadow_fill] = 1'b1;
        shadow_info[shadow_fill] <= fill_info;
        shadow_fill <= (shadow_fill + 1) % PARTS;
        shadow_newest <= shadow_fill;
      end
      if (run_given) held[run_half] = held[run_half] | run_done;

      // Drain
      if (drain_fire) begin
        record[shadow_drain] = 1'b0;
        shadow_drain <= (shadow_drain + 1) % PARTS;
      end

      // A half drained with every run handed over is free
      for (int p = 0; p < PARTS; p++) begin
        if (given[p] && !record[p] && held[p] == ALL_RUNS) given[p] = 1'b0;
        if (!given[p]) held[p] = '0;
        shadow_given[p]  <= given[p];
        shadow_record[p] <= record[p];
        shadow_runs[p]   <= held[p];
        if (shadow_given[p] && !given[p]) shadow_written[p] <= 1'b0;
        else if (write && int'(write_half) == p) shadow_written[p] <= 1'b1;
        else if (!given[p] && p != shadow_fill) shadow_written[p] <= 1'b0;
      end

      for (int p = 0; p < PARTS; p++) begin
        past_state[p]   <= part_state[p];
        past_taken[p]   <= part_runs[p] | ((int'(run_half) == p) ? run_done : '0);
        past_drained[p] <= drain_fire && int'(drain_part) == p;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_fill_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> fill_ready)
  else $error("vec store: fill_done while the filler owns no half");

  a_drain_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> drain_valid)
  else $error("vec store: drain_done while the drainer owns no half");

  // Runs go only in a half whose record has been given, at the latest with
  // them, and each run goes once
  a_run_after_record :
  assert property (@(posedge clk) disable iff (!rst_n) run_done != '0 |-> run_given)
  else $error("vec store: runs %h of half %0d handed over before its record", run_done, run_half);

  a_run_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_done != '0 && run_given |-> (run_done & shadow_runs[run_half]) == '0)
  else $error("vec store: runs %h of half %0d handed over twice", run_done, run_half);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        fill_ready,
        drain_valid,
        fill_done,
        drain_done,
        run_done,
        run_full,
        fill_part,
        drain_part,
        state,
        runs
      }
  ))
  else $error("vec store: unknown handshake or state");

  a_half_known :
  assert property (@(posedge clk) disable iff (!rst_n) run_done != '0 |-> !$isunknown(run_half))
  else $error("vec store: run half unknown with runs %h", run_done);

  a_info_known :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> !$isunknown(fill_info))
  else $error("vec store: fill_info unknown at fill_done");

  // --------------------------------------------------------------------------
  // Run ownership
  // --------------------------------------------------------------------------
  // The filler writes only runs that it holds, in the half it fills or in a
  // half whose record it has given, and the drainer reads only runs of its
  // half that it has been given
  a_write_run_owned :
  assert property (@(posedge clk) disable iff (!rst_n) write |-> state_of(
      state, write_half
  ) != FREE && run_of(
      filler_runs, write_half, write_sym
  ) == 1'b1)
  else
    $error(
        "vec store: write of run %0d of half %0d, which the filler does not own",
        write_sym,
        write_half
    );

  a_read_run_owned :
  assert property (@(posedge clk) disable iff (!rst_n) read |-> read_half == drain_part && state_of(
      state, read_half
  ) == DRAINING && run_of(
      drainer_runs, read_half, read_sym
  ) == 1'b1)
  else
    $error(
        "vec store: read of run %0d of half %0d, which the drainer does not own",
        read_sym,
        read_half
    );

  a_run_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (store_filler_runs & store_drainer_runs) == '0)
  else $error("vec store: runs %h owned by both sides", store_filler_runs & store_drainer_runs);

  a_filler_runs :
  assert property (@(posedge clk) disable iff (!rst_n) store_filler_runs == filler_runs)
  else $error("vec store: filler owns runs %h, expected %h", store_filler_runs, filler_runs);

  a_drainer_runs :
  assert property (@(posedge clk) disable iff (!rst_n) store_drainer_runs == drainer_runs)
  else $error("vec store: drainer owns runs %h, expected %h", store_drainer_runs, drainer_runs);

  a_one_filling :
  assert property (@(posedge clk) disable iff (!rst_n) filling_count <= 1)
  else $error("vec store: %0d halves filling", filling_count);

  // A run handed over stays with the drainer side until its half is free
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    a_runs_kept :
    assert property (@(posedge clk) disable iff (!rst_n) state_of(
        state, p
    ) != FREE && state_of(
        state, p
    ) != FILLING |-> (past_taken[p] & ~part_runs[p]) == '0)
    else $error("vec store: half %0d lost runs %h", p, past_taken[p] & ~part_runs[p]);

    a_free_released :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_state[p] != FREE && past_state[p] != FILLING &&
        (part_state[p] == FREE || part_state[p] == FILLING) |->
        past_taken[p] == ALL_RUNS && (past_state[p] == DRAINED || past_drained[p]))
    else $error("vec store: half %0d freed before it was drained and all runs handed over", p);

    c_drained_wait :
    cover property (@(posedge clk) disable iff (!rst_n) part_state[p] == DRAINED);
  end

  // --------------------------------------------------------------------------
  // Handover order
  // --------------------------------------------------------------------------
  a_fill_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fill_ready == expect_ready)
  else $error("vec store: fill_ready %b, expected %b", fill_ready, expect_ready);

  a_drain_valid :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid == expect_valid)
  else $error("vec store: drain_valid %b, expected %b", drain_valid, expect_valid);

  a_drain_info :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid |-> drain_info == shadow_info[shadow_drain])
  else $error("vec store: drain_info %h out of fill order", drain_info);

  a_run_full :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> run_full == expect_full)
  else $error("vec store: run_full %h, expected %h", run_full, expect_full);

  a_fill_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_part) == shadow_fill)
  else $error("vec store: fill counter %0d, expected %0d", fill_part, shadow_fill);

  a_drain_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(drain_part) == shadow_drain)
  else $error("vec store: drain counter %0d, expected %0d", drain_part, shadow_drain);

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_kill_mid_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
      drain_fire && shadow_runs[shadow_drain] != ALL_RUNS);

  c_runs_together :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(run_done) > 1);

  c_record_with_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_fire && run_done != '0 && int'(run_half) == shadow_fill);

  c_record_with_older_run :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_fire && run_done != '0 && int'(run_half) != shadow_fill);

  c_record_before_write :
  cover property (@(posedge clk) disable iff (!rst_n) fill_fire && !shadow_written[shadow_fill]);

  c_all_runs_at_once :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill_fire && run_done == ALL_RUNS && int'(run_half) == shadow_fill);

  c_read_while_filling :
  cover property (@(posedge clk) disable iff (!rst_n)
      read && run_given && run_half == read_half && runs_of(
      filler_runs, read_half
  ) != '0);

  c_fill_and_drain :
  cover property (@(posedge clk) disable iff (!rst_n) fill_fire && drain_fire);

  // The filler holds two halves: runs of the older one go after the record
  // and first writes of the newer one, also when the older one was killed
  c_two_halves :
  cover property (@(posedge clk) disable iff (!rst_n) filler_halves == PARTS);

  c_older_runs_after_next :
  cover property (@(posedge clk) disable iff (!rst_n)
      run_done != '0 && int'(run_half) != shadow_newest && shadow_given[shadow_newest] &&
      shadow_written[shadow_newest]);

  c_killed_runs_while_filling :
  cover property (@(posedge clk) disable iff (!rst_n)
      run_done != '0 && run_given && !shadow_record[run_half] && int'(run_half) != shadow_fill &&
      shadow_written[shadow_fill]);

endmodule

module ms_tile_dec_checker (
    clk,
    rst_n,
    fill_ready,
    fill_take,
    fill_count,
    fill_done,
    fill_info,
    drain_valid,
    drain_info,
    drain_done,
    freed,
    fill_part,
    take_part,
    drain_part,
    state,
    q_write,
    q_write_part,
    r_write,
    r_write_part,
    q_read,
    q_read_part,
    r_read,
    r_read_part
);

  `include "ms_defs.vh"

  parameter int PARTS = MS_DEC_PARTS;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic fill_ready;
  input logic fill_take;
  input logic [MS_DEC_COUNT_W-1:0] fill_count;
  input logic fill_done;
  input logic [MS_TINFO_W-1:0] fill_info;
  input logic drain_valid;
  input logic [MS_TINFO_W-1:0] drain_info;
  input logic drain_done;
  input logic [MS_DEC_COUNT_W-1:0] freed;
  input logic [MS_PART_W-1:0] fill_part;
  input logic [MS_PART_W-1:0] take_part;
  input logic [MS_PART_W-1:0] drain_part;
  input logic [MS_OWN_W*PARTS-1:0] state;
  input logic q_write;
  input logic [MS_PART_W-1:0] q_write_part;
  input logic r_write;
  input logic [MS_PART_W-1:0] r_write_part;
  input logic [MS_QH_READ_PARTS-1:0] q_read;
  input logic [MS_PART_W-1:0] q_read_part;
  input logic [MS_RREC_PARTS-1:0] r_read;
  input logic [MS_PART_W-1:0] r_read_part;

  localparam logic [MS_OWN_W-1:0] FREE = MS_OWN_FREE;
  localparam logic [MS_OWN_W-1:0] FILLING = MS_OWN_FILLING;
  localparam logic [MS_OWN_W-1:0] FULL = MS_OWN_FULL;
  localparam logic [MS_OWN_W-1:0] DRAINING = MS_OWN_DRAINING;

  logic [  MS_OWN_W-1:0] part_state       [PARTS];
  logic [  MS_OWN_W-1:0] past_state       [PARTS];
  int                    filling_count;
  int                    draining_count;
  int                    held_count;

  // Shadow of the store, kept apart from the design's counters: the take,
  // fill and drain pointers, the parts taken and not yet handed over, the
  // records in fill order, the take that gave each part, and the size of
  // every tile filled whole and not yet drained, with a flag for a kill that
  // arrived between its parts
  logic [MS_TINFO_W-1:0] shadow_info      [PARTS];
  int                    shadow_take;
  int                    shadow_fill;
  int                    shadow_drain;
  int                    shadow_taken;
  int                    shadow_held;
  int                    shadow_run;
  logic                  shadow_run_kill;
  logic                  shadow_run_mixed;
  logic                  take_first       [PARTS];
  int                    take_size        [PARTS];
  int                    tile_size        [PARTS];
  logic                  tile_mixed       [PARTS];
  int                    tile_head;
  int                    tile_count;
  int                    head_size;
  logic [MS_TINFO_W-1:0] head_info;
  int                    head_draining;
  logic                  head_owned;
  logic                  last_permute;
  logic                  last_known;
  int                    freed_expect;
  int                    free_count;
  int                    tile_start;
  logic                  take_ok;
  logic                  tile_take_ok;
  logic [     PARTS-1:0] take_cover;
  logic                  take_fire;
  logic                  fill_fire;
  logic                  drain_fire;
  logic                  q_lanes_owned;
  logic                  r_lanes_owned;
  logic                  read_wraps;

  assign free_count = PARTS - shadow_held - shadow_taken;
  assign take_ok = (fill_count == 3'd1 || fill_count == 3'd2 || fill_count == 3'd4) &&
      int'(fill_count) <= free_count;
  assign take_fire = fill_take && take_ok;
  assign fill_fire = fill_done && fill_ready;
  assign drain_fire = drain_done && drain_valid;

  always_comb begin
    filling_count  = 0;
    draining_count = 0;
    held_count     = 0;
    for (int p = 0; p < PARTS; p++) begin
      part_state[p] = state[MS_OWN_W*p+:MS_OWN_W];
      if (part_state[p] == FILLING) filling_count++;
      if (part_state[p] == DRAINING) draining_count++;
      if (part_state[p] == FULL || part_state[p] == DRAINING) held_count++;
    end
  end

  // The parts of the head tile from the shadow's drain pointer, and whether
  // every one of them is the drainer's
  always_comb begin
    head_size     = (tile_count > 0) ? tile_size[tile_head] : 0;
    head_info     = (head_size > 0) ? shadow_info[(shadow_drain+head_size-1)%PARTS] : '0;
    head_draining = 0;
    head_owned    = 1'b1;
    for (int j = 0; j < head_size; j++) begin
      if (part_state[(shadow_drain+j)%PARTS] == DRAINING) head_draining++;
      else head_owned = 1'b0;
    end
  end

  // Parts that this cycle's take covers, and whether the tile that the
  // filler closes was taken by the rule of its kind: every part of a normal
  // tile in one take, every part of a PERMUTE tile in a take of its own
  always_comb begin
    take_cover = '0;
    if (take_fire) begin
      for (int j = 0; j < int'(fill_count); j++) take_cover[(shadow_take+j)%PARTS] = 1'b1;
    end
    tile_start = (shadow_fill + PARTS - shadow_run) % PARTS;
    if (fill_info[MS_TINFO_PERMUTE]) begin
      tile_take_ok = take_size[shadow_fill] == 1;
    end else begin
      tile_take_ok = take_first[tile_start] && take_size[tile_start] == shadow_run + 1;
    end
  end

  // Every lane of a read falls on a part of the drainer's tile
  always_comb begin
    q_lanes_owned = int'(q_read_part) < PARTS;
    r_lanes_owned = int'(r_read_part) < PARTS;
    read_wraps    = 1'b0;
    for (int g = 0; g < MS_QH_READ_PARTS; g++) begin
      if (q_read[g] && q_lanes_owned) begin
        if (part_state[(int'(q_read_part)+g)%PARTS] != DRAINING) q_lanes_owned = 1'b0;
        if (int'(q_read_part) + g >= PARTS) read_wraps = 1'b1;
      end
    end
    for (int j = 0; j < MS_RREC_PARTS; j++) begin
      if (r_read[j] && r_lanes_owned) begin
        if (part_state[(int'(r_read_part)+j)%PARTS] != DRAINING) r_lanes_owned = 1'b0;
        if (int'(r_read_part) + j >= PARTS) read_wraps = 1'b1;
      end
    end
  end

  function automatic logic [MS_OWN_W-1:0] state_of(input logic [MS_OWN_W*PARTS-1:0] states,
                                                   input logic [MS_PART_W-1:0] part);
    return (int'(part) < PARTS) ? states[MS_OWN_W*part+:MS_OWN_W] : {MS_OWN_W{1'bx}};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_take      <= 0;
      shadow_fill      <= 0;
      shadow_drain     <= 0;
      shadow_taken     <= 0;
      shadow_held      <= 0;
      shadow_run       <= 0;
      shadow_run_kill  <= 1'b0;
      shadow_run_mixed <= 1'b0;
      tile_head        <= 0;
      tile_count       <= 0;
      freed_expect     <= 0;
      last_known       <= 1'b0;
      last_permute     <= 1'b0;
      for (int p = 0; p < PARTS; p++) begin
        past_state[p] <= FREE;
        take_first[p] <= 1'b0;
        take_size[p]  <= 0;
      end
    end else begin
      if (take_fire) begin
        shadow_take <= (shadow_take + int'(fill_count)) % PARTS;
        for (int j = 0; j < int'(fill_count); j++) begin
          take_first[(shadow_take+j)%PARTS] <= (j == 0);
          take_size[(shadow_take+j)%PARTS]  <= int'(fill_count);
        end
      end
      if (fill_fire) begin
        shadow_info[shadow_fill] <= fill_info;
        shadow_fill              <= (shadow_fill + 1) % PARTS;
        if (fill_info[MS_TINFO_PART_LAST]) begin
          tile_size[(tile_head+tile_count)%PARTS] <= shadow_run + 1;
          tile_mixed[(tile_head+tile_count)%PARTS] <=
              shadow_run_mixed || (shadow_run > 0 && shadow_run_kill != fill_info[MS_TINFO_KILL]);
          shadow_run <= 0;
          shadow_run_mixed <= 1'b0;
        end else begin
          shadow_run <= shadow_run + 1;
          shadow_run_kill <= fill_info[MS_TINFO_KILL];
          shadow_run_mixed <= shadow_run_mixed ||
                              (shadow_run > 0 && shadow_run_kill != fill_info[MS_TINFO_KILL]);
        end
      end
      if (drain_fire) begin
        shadow_drain <= (shadow_drain + head_size) % PARTS;
        tile_head    <= (tile_head + 1) % PARTS;
        last_known   <= 1'b1;
        last_permute <= head_info[MS_TINFO_PERMUTE];
      end
      shadow_taken <= shadow_taken + (take_fire ? int'(fill_count) : 0) - int'(fill_fire);
      tile_count <= tile_count + int'(fill_fire && fill_info[MS_TINFO_PART_LAST]) - int'(drain_fire);
      shadow_held <= shadow_held + int'(fill_fire) - (drain_fire ? head_size : 0);
      freed_expect <= drain_fire ? head_size : 0;
      for (int p = 0; p < PARTS; p++) begin
        past_state[p] <= part_state[p];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_fill_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> fill_ready)
  else $error("dec store: fill_done while the filler owns no part");

  a_drain_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> drain_valid)
  else $error("dec store: drain_done while the drainer owns no tile");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        fill_ready,
        drain_valid,
        fill_take,
        fill_done,
        drain_done,
        freed,
        fill_part,
        take_part,
        drain_part,
        state
      }
  ))
  else $error("dec store: unknown handshake or state");

  a_info_known :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> !$isunknown(fill_info))
  else $error("dec store: fill_info unknown at fill_done");

  a_count_known :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> !$isunknown(fill_count))
  else $error("dec store: fill_count unknown at fill_take");

  // The filler marks the last part of every tile within MS_TILE_PARTS parts
  a_tile_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_fire |-> shadow_run < MS_TILE_PARTS - 1 || fill_info[MS_TINFO_PART_LAST])
  else $error("dec store: tile of more than %0d parts", MS_TILE_PARTS);

  // --------------------------------------------------------------------------
  // Takes
  // --------------------------------------------------------------------------
  // Every take is of 1, 2 or 4 parts, all of them free
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> take_ok)
  else $error("dec store: take of %0d parts with %0d free", fill_count, free_count);

  // A normal tile is taken whole by one take and a PERMUTE tile part by part
  a_take_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_fire && (fill_info[MS_TINFO_PART_LAST] || fill_info[MS_TINFO_PERMUTE]) |-> tile_take_ok)
  else
    $error("dec store: tile ending at part %0d was not taken by the rule of its kind", fill_part);

  // --------------------------------------------------------------------------
  // Accesses
  // --------------------------------------------------------------------------
  a_q_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) q_write |-> state_of(
      state, q_write_part
  ) == FILLING)
  else $error("dec store: Q^H write into part %0d, which the filler has not taken", q_write_part);

  a_r_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) r_write |-> state_of(
      state, r_write_part
  ) == FILLING)
  else $error("dec store: R write into part %0d, which the filler has not taken", r_write_part);

  // A read may fall on any part of the tile that the drainer holds
  a_q_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) q_read != '0 |-> drain_valid && q_lanes_owned)
  else
    $error(
        "dec store: Q^H read of parts %0d + %b, which the drainer does not own", q_read_part, q_read
    );

  a_r_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n) r_read != '0 |-> drain_valid && r_lanes_owned)
  else
    $error(
        "dec store: R read of parts %0d + %b, which the drainer does not own", r_read_part, r_read
    );

  // --------------------------------------------------------------------------
  // Exclusive ownership
  // --------------------------------------------------------------------------
  a_filler_parts :
  assert property (@(posedge clk) disable iff (!rst_n) filling_count == shadow_taken)
  else $error("dec store: %0d parts owned by the filler, %0d taken", filling_count, shadow_taken);

  a_part_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(fill_part) < PARTS && int'(take_part) < PARTS && int'(drain_part) < PARTS)
  else $error("dec store: part counter out of range");

  a_fill_part_state :
  assert property (@(posedge clk) disable iff (!rst_n) fill_ready == (state_of(
      state, fill_part
  ) == FILLING))
  else $error("dec store: fill_ready disagrees with the state of part %0d", fill_part);

  // The drainer owns exactly the parts of the head tile, and only once the
  // whole tile is full
  a_drain_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_valid == (tile_count > 0) && draining_count == (drain_valid ? head_size : 0) &&
      (!drain_valid || head_owned))
  else $error("dec store: drainer holds %0d parts, head tile has %0d", draining_count, head_size);

  // --------------------------------------------------------------------------
  // Rotation order
  // --------------------------------------------------------------------------
  a_take_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(take_part) == shadow_take)
  else $error("dec store: take pointer %0d, expected %0d", take_part, shadow_take);

  a_fill_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(fill_part) == shadow_fill)
  else $error("dec store: fill counter %0d, expected %0d", fill_part, shadow_fill);

  a_drain_rotation :
  assert property (@(posedge clk) disable iff (!rst_n) int'(drain_part) == shadow_drain)
  else $error("dec store: drain pointer %0d, expected %0d", drain_part, shadow_drain);

  a_held_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_count == shadow_held && fill_ready == (shadow_taken > 0))
  else $error("dec store: %0d full parts, expected %0d", held_count, shadow_held);

  a_drain_info :
  assert property (@(posedge clk) disable iff (!rst_n) drain_valid |-> drain_info == head_info)
  else
    $error("dec store: drain_info %h, expected the last part's record %h", drain_info, head_info);

  // Every part of the tile is freed by its one done pulse, whatever its
  // records say about a kill
  a_freed :
  assert property (@(posedge clk) disable iff (!rst_n) int'(freed) == freed_expect)
  else $error("dec store: %0d parts freed, expected %0d", freed, freed_expect);

  // Owner of every part by its distance from the drain pointer: held parts
  // first, then the parts taken and not handed over, then the free ones
  logic [PARTS-1:0] shadow_kept;
  logic [PARTS-1:0] shadow_filler;
  logic [PARTS-1:0] state_owner_ok;

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      int distance;
      distance = (p - shadow_drain + PARTS) % PARTS;
      shadow_kept[p] = distance < shadow_held;
      shadow_filler[p] = !shadow_kept[p] && distance < shadow_held + shadow_taken;
      state_owner_ok[p] = (part_state[p] == FILLING) == shadow_filler[p] &&
          (part_state[p] == FULL || part_state[p] == DRAINING) == shadow_kept[p] &&
          (part_state[p] == FREE) == !(shadow_filler[p] || shadow_kept[p]);
    end
  end

  // A part enters the filler's hands only by a take, leaves them only by its
  // fill_done, and leaves the drainer only by drain_done
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    a_part_owner :
    assert property (@(posedge clk) disable iff (!rst_n) state_owner_ok[p])
    else
      $error("dec store: part %0d in state %0d, not the owner of the reference", p, part_state[p]);

    a_fill_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_state[p] != FILLING && part_state[p] == FILLING |-> $past(
        take_cover[p]
    ))
    else $error("dec store: part %0d passed to the filler without a take", p);

    a_fill_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_state[p] == FILLING && part_state[p] != FILLING |->
        $past(
        fill_done
    ) && $past(
        int'(fill_part)
    ) == p)
    else $error("dec store: part %0d left the filler without fill_done", p);

    a_drain_exit :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_state[p] == DRAINING && part_state[p] != DRAINING |-> $past(
        drain_done
    ))
    else $error("dec store: part %0d left the drainer without drain_done", p);
  end

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  for (genvar n = 1; n <= MS_TILE_PARTS; n++) begin : g_tile
    c_tile_parts :
    cover property (@(posedge clk) disable iff (!rst_n) drain_fire && head_size == n);
  end

  for (genvar k = 0; k < 3; k++) begin : g_take
    c_take_count :
    cover property (@(posedge clk) disable iff (!rst_n) take_fire && int'(fill_count) == 1 << k);
  end

  c_all_held :
  cover property (@(posedge clk) disable iff (!rst_n) held_count == PARTS);

  c_take_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) take_fire && shadow_taken > 0);

  c_drain_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      drain_valid && head_size > 1 && shadow_drain + head_size > PARTS);

  c_q_side_by_side :
  cover property (@(posedge clk) disable iff (!rst_n) q_read == '1);

  c_r_side_by_side :
  cover property (@(posedge clk) disable iff (!rst_n) r_read == '1);

  c_read_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) read_wraps);

  c_kill_between_parts :
  cover property (@(posedge clk) disable iff (!rst_n) drain_fire && tile_mixed[tile_head]);

  c_mode_switch :
  cover property (@(posedge clk) disable iff (!rst_n)
      drain_fire && last_known && head_info[MS_TINFO_PERMUTE] != last_permute);

  c_fill_and_drain :
  cover property (@(posedge clk) disable iff (!rst_n) fill_fire && drain_fire);

endmodule

module ms_tile_checker (
    clk,
    rst_n,
    dma_vec_wr_en,
    dma_vec_wr_half,
    dma_vec_wr_row,
    dma_vec_wr_sym,
    tile_vec_fill_ready,
    dma_vec_fill_done,
    dma_vec_fill_info,
    dma_vec_run_done,
    dma_vec_run_half,
    rot_vec_rd_en,
    rot_vec_rd_half,
    rot_vec_rd_row,
    rot_vec_rd_sym,
    tile_vec_drain_valid,
    tile_vec_drain_info,
    tile_vec_run_full,
    rot_vec_drain_done,
    dma_chn_wr_en,
    dma_chn_wr_half,
    dma_chn_wr_row,
    tile_chn_fill_ready,
    dma_chn_fill_done,
    dma_chn_fill_info,
    sqrd_chn_rd_en,
    sqrd_chn_rd_half,
    sqrd_chn_rd_row,
    tile_chn_drain_valid,
    tile_chn_drain_info,
    sqrd_chn_drain_done,
    sqrd_q_wr_en,
    sqrd_q_wr_part,
    sqrd_q_wr_addr,
    sqrd_r_wr_en,
    sqrd_r_wr_part,
    sqrd_r_wr_addr,
    tile_dec_fill_ready,
    sqrd_dec_fill_take,
    sqrd_dec_fill_count,
    sqrd_dec_fill_done,
    sqrd_dec_fill_info,
    rot_q_rd_en,
    rot_q_rd_part,
    rot_q_rd_addr,
    rot_r_rd_en,
    rot_r_rd_part,
    rot_r_rd_addr,
    tile_dec_drain_valid,
    tile_dec_drain_info,
    tile_dec_drain_part,
    tile_dec_freed,
    rot_dec_drain_done,
    tile_vec_state,
    tile_vec_runs,
    tile_chn_state,
    tile_dec_state,
    tile_vec_fill_part,
    tile_vec_drain_part,
    tile_chn_fill_part,
    tile_chn_drain_part,
    tile_dec_fill_part,
    tile_dec_take_part,
    tile_q_lane_part_q,
    tile_r_lane_part_q,
    tile_q_rd_select,
    tile_r_rd_select
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic [MS_BANKS-1:0] dma_vec_wr_en;
  input logic dma_vec_wr_half;
  input logic [MS_BANKS*MS_VEC_ROW_W-1:0] dma_vec_wr_row;
  input logic [MS_SYM_W-1:0] dma_vec_wr_sym;
  input logic tile_vec_fill_ready;
  input logic dma_vec_fill_done;
  input logic [MS_TINFO_W-1:0] dma_vec_fill_info;
  input logic [MS_SYMBOLS-1:0] dma_vec_run_done;
  input logic dma_vec_run_half;
  input logic rot_vec_rd_en;
  input logic rot_vec_rd_half;
  input logic [MS_BANKS*MS_VEC_ROW_W-1:0] rot_vec_rd_row;
  input logic [MS_SYM_W-1:0] rot_vec_rd_sym;
  input logic tile_vec_drain_valid;
  input logic [MS_TINFO_W-1:0] tile_vec_drain_info;
  input logic [MS_SYMBOLS-1:0] tile_vec_run_full;
  input logic rot_vec_drain_done;
  input logic [MS_BANKS-1:0] dma_chn_wr_en;
  input logic dma_chn_wr_half;
  input logic [MS_BANKS*MS_CHN_ROW_W-1:0] dma_chn_wr_row;
  input logic tile_chn_fill_ready;
  input logic dma_chn_fill_done;
  input logic [MS_TINFO_W-1:0] dma_chn_fill_info;
  input logic sqrd_chn_rd_en;
  input logic sqrd_chn_rd_half;
  input logic [MS_BANKS*MS_CHN_ROW_W-1:0] sqrd_chn_rd_row;
  input logic tile_chn_drain_valid;
  input logic [MS_TINFO_W-1:0] tile_chn_drain_info;
  input logic sqrd_chn_drain_done;
  input logic sqrd_q_wr_en;
  input logic [MS_PART_W-1:0] sqrd_q_wr_part;
  input logic [MS_QH_ADDR_W-1:0] sqrd_q_wr_addr;
  input logic sqrd_r_wr_en;
  input logic [MS_PART_W-1:0] sqrd_r_wr_part;
  input logic [MS_RREC_ADDR_W-1:0] sqrd_r_wr_addr;
  input logic tile_dec_fill_ready;
  input logic sqrd_dec_fill_take;
  input logic [MS_DEC_COUNT_W-1:0] sqrd_dec_fill_count;
  input logic sqrd_dec_fill_done;
  input logic [MS_TINFO_W-1:0] sqrd_dec_fill_info;
  input logic [MS_QH_READ_PARTS-1:0] rot_q_rd_en;
  input logic [MS_PART_W-1:0] rot_q_rd_part;
  input logic [MS_QH_ADDR_W-1:0] rot_q_rd_addr;
  input logic [MS_RREC_PARTS-1:0] rot_r_rd_en;
  input logic [MS_PART_W-1:0] rot_r_rd_part;
  input logic [MS_RREC_ADDR_W-1:0] rot_r_rd_addr;
  input logic tile_dec_drain_valid;
  input logic [MS_TINFO_W-1:0] tile_dec_drain_info;
  input logic [MS_PART_W-1:0] tile_dec_drain_part;
  input logic [MS_DEC_COUNT_W-1:0] tile_dec_freed;
  input logic rot_dec_drain_done;
  input logic [MS_OWN_W*2-1:0] tile_vec_state;
  input logic [MS_SYMBOLS*2-1:0] tile_vec_runs;
  input logic [MS_OWN_W*2-1:0] tile_chn_state;
  input logic [MS_OWN_W*MS_DEC_PARTS-1:0] tile_dec_state;
  input logic [MS_PART_W-1:0] tile_vec_fill_part;
  input logic [MS_PART_W-1:0] tile_vec_drain_part;
  input logic [MS_PART_W-1:0] tile_chn_fill_part;
  input logic [MS_PART_W-1:0] tile_chn_drain_part;
  input logic [MS_PART_W-1:0] tile_dec_fill_part;
  input logic [MS_PART_W-1:0] tile_dec_take_part;
  input logic [MS_QH_READ_PARTS*MS_DEC_PARTS-1:0] tile_q_lane_part_q;
  input logic [MS_RREC_PARTS*MS_DEC_PARTS-1:0] tile_r_lane_part_q;
  input logic [MS_QH_READ_W-1:0] tile_q_rd_select;
  input logic [MS_RREC8_W-1:0] tile_r_rd_select;

  localparam int BANKS = MS_BANKS;
  localparam int HALF_PART = MS_PART_W;
  localparam int VEC_ROWS = MS_VEC_ROWS;
  localparam int CHN_ROWS = MS_CHN_ROWS;
  localparam int QH_ROWS = MS_QH_ROWS;
  localparam int RREC_ROWS = MS_SUBCARRIERS;

  logic vec_row_bad;
  logic vec_read_row_bad;
  logic chn_row_bad;
  logic chn_read_row_bad;

  always_comb begin
    vec_row_bad      = 1'b0;
    vec_read_row_bad = 1'b0;
    chn_row_bad      = 1'b0;
    chn_read_row_bad = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (dma_vec_wr_en[b] && int'(dma_vec_wr_row[MS_VEC_ROW_W*b+:MS_VEC_ROW_W]) >= VEC_ROWS)
        vec_row_bad = 1'b1;
      if (rot_vec_rd_en && int'(rot_vec_rd_row[MS_VEC_ROW_W*b+:MS_VEC_ROW_W]) >= VEC_ROWS)
        vec_read_row_bad = 1'b1;
      if (dma_chn_wr_en[b] && int'(dma_chn_wr_row[MS_CHN_ROW_W*b+:MS_CHN_ROW_W]) >= CHN_ROWS)
        chn_row_bad = 1'b1;
      if (sqrd_chn_rd_en && int'(sqrd_chn_rd_row[MS_CHN_ROW_W*b+:MS_CHN_ROW_W]) >= CHN_ROWS)
        chn_read_row_bad = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stores
  // --------------------------------------------------------------------------
  ms_tile_run_checker #(
      .PARTS(2),
      .RUNS (MS_SYMBOLS)
  ) u_vec (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_ready (tile_vec_fill_ready),
      .fill_done  (dma_vec_fill_done),
      .fill_info  (dma_vec_fill_info),
      .run_done   (dma_vec_run_done),
      .run_half   (HALF_PART'(dma_vec_run_half)),
      .drain_valid(tile_vec_drain_valid),
      .drain_info (tile_vec_drain_info),
      .drain_done (rot_vec_drain_done),
      .run_full   (tile_vec_run_full),
      .fill_part  (tile_vec_fill_part),
      .drain_part (tile_vec_drain_part),
      .state      (tile_vec_state),
      .runs       (tile_vec_runs),
      .write      (|dma_vec_wr_en),
      .write_half (HALF_PART'(dma_vec_wr_half)),
      .write_sym  (dma_vec_wr_sym),
      .read       (rot_vec_rd_en),
      .read_half  (HALF_PART'(rot_vec_rd_half)),
      .read_sym   (rot_vec_rd_sym)
  );

  ms_tile_store_checker #(
      .STORE("chn"),
      .PARTS(2)
  ) u_chn (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_ready  (tile_chn_fill_ready),
      .fill_done   (dma_chn_fill_done),
      .fill_info   (dma_chn_fill_info),
      .drain_valid (tile_chn_drain_valid),
      .drain_info  (tile_chn_drain_info),
      .drain_done  (sqrd_chn_drain_done),
      .fill_part   (tile_chn_fill_part),
      .drain_part  (tile_chn_drain_part),
      .state       (tile_chn_state),
      .write_a     (|dma_chn_wr_en),
      .write_a_part(HALF_PART'(dma_chn_wr_half)),
      .write_b     (1'b0),
      .write_b_part('0),
      .read_a      (sqrd_chn_rd_en),
      .read_a_part (HALF_PART'(sqrd_chn_rd_half)),
      .read_b      (1'b0),
      .read_b_part ('0)
  );

  ms_tile_dec_checker #(
      .PARTS(MS_DEC_PARTS)
  ) u_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_ready  (tile_dec_fill_ready),
      .fill_take   (sqrd_dec_fill_take),
      .fill_count  (sqrd_dec_fill_count),
      .fill_done   (sqrd_dec_fill_done),
      .fill_info   (sqrd_dec_fill_info),
      .drain_valid (tile_dec_drain_valid),
      .drain_info  (tile_dec_drain_info),
      .drain_done  (rot_dec_drain_done),
      .freed       (tile_dec_freed),
      .fill_part   (tile_dec_fill_part),
      .take_part   (tile_dec_take_part),
      .drain_part  (tile_dec_drain_part),
      .state       (tile_dec_state),
      .q_write     (sqrd_q_wr_en),
      .q_write_part(sqrd_q_wr_part),
      .r_write     (sqrd_r_wr_en),
      .r_write_part(sqrd_r_wr_part),
      .q_read      (rot_q_rd_en),
      .q_read_part (rot_q_rd_part),
      .r_read      (rot_r_rd_en),
      .r_read_part (rot_r_rd_part)
  );

  // --------------------------------------------------------------------------
  // Addresses
  // --------------------------------------------------------------------------
  a_vec_write_row :
  assert property (@(posedge clk) disable iff (!rst_n) !vec_row_bad)
  else $error("vector store write past row %0d", VEC_ROWS - 1);

  a_vec_read_row :
  assert property (@(posedge clk) disable iff (!rst_n) !vec_read_row_bad)
  else $error("vector store read past row %0d", VEC_ROWS - 1);

  a_chn_write_row :
  assert property (@(posedge clk) disable iff (!rst_n) !chn_row_bad)
  else $error("channel store write past row %0d", CHN_ROWS - 1);

  a_chn_read_row :
  assert property (@(posedge clk) disable iff (!rst_n) !chn_read_row_bad)
  else $error("channel store read past row %0d", CHN_ROWS - 1);

  // One property per port, because Verilator ignores disable iff on a
  // property and, which then fires on the random state before reset
  a_q_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_q_wr_en |-> int'(sqrd_q_wr_addr) < QH_ROWS)
  else $error("Q^H write past row %0d", QH_ROWS - 1);

  a_q_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_q_rd_en |-> int'(rot_q_rd_addr) < QH_ROWS)
  else $error("Q^H read past row %0d", QH_ROWS - 1);

  a_r_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqrd_r_wr_en |-> int'(sqrd_r_wr_addr) < RREC_ROWS)
  else $error("R record write past row %0d", RREC_ROWS - 1);

  a_r_read_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      rot_r_rd_en |-> int'(rot_r_rd_addr) < RREC_ROWS)
  else $error("R record read past row %0d", RREC_ROWS - 1);

  // Each lane selects at most one part, and a lane that selects none, as
  // after a first part past the last, gives zero
  logic lanes_one_hot;
  logic lanes_zero;

  always_comb begin
    lanes_one_hot = 1'b1;
    lanes_zero    = 1'b1;
    for (int g = 0; g < MS_QH_READ_PARTS; g++) begin
      if (!$onehot0(tile_q_lane_part_q[MS_DEC_PARTS*g+:MS_DEC_PARTS])) lanes_one_hot = 1'b0;
      if (tile_q_lane_part_q[MS_DEC_PARTS*g+:MS_DEC_PARTS] == '0 &&
          tile_q_rd_select[MS_QH_W*g+:MS_QH_W] != '0)
        lanes_zero = 1'b0;
    end
    for (int j = 0; j < MS_RREC_PARTS; j++) begin
      if (!$onehot0(tile_r_lane_part_q[MS_DEC_PARTS*j+:MS_DEC_PARTS])) lanes_one_hot = 1'b0;
      if (tile_r_lane_part_q[MS_DEC_PARTS*j+:MS_DEC_PARTS] == '0 &&
          tile_r_rd_select[MS_RREC_W*j+:MS_RREC_W] != '0)
        lanes_zero = 1'b0;
    end
  end

  a_dec_select :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_one_hot && lanes_zero)
  else $error("decomposition read lane selects several parts, or data without a part");

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        dma_vec_wr_en,
        dma_chn_wr_en,
        sqrd_q_wr_en,
        sqrd_r_wr_en,
        rot_vec_rd_en,
        sqrd_chn_rd_en,
        rot_q_rd_en,
        rot_r_rd_en
      }
  ))
  else $error("unknown store access enable");

endmodule

bind ms_tile ms_tile_checker u_ms_tile_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .dma_vec_wr_en       (dma_vec_wr_en),
    .dma_vec_wr_half     (dma_vec_wr_half),
    .dma_vec_wr_row      (dma_vec_wr_row),
    .dma_vec_wr_sym      (dma_vec_wr_sym),
    .tile_vec_fill_ready (tile_vec_fill_ready),
    .dma_vec_fill_done   (dma_vec_fill_done),
    .dma_vec_fill_info   (dma_vec_fill_info),
    .dma_vec_run_done    (dma_vec_run_done),
    .dma_vec_run_half    (dma_vec_run_half),
    .rot_vec_rd_en       (rot_vec_rd_en),
    .rot_vec_rd_half     (rot_vec_rd_half),
    .rot_vec_rd_row      (rot_vec_rd_row),
    .rot_vec_rd_sym      (rot_vec_rd_sym),
    .tile_vec_drain_valid(tile_vec_drain_valid),
    .tile_vec_drain_info (tile_vec_drain_info),
    .tile_vec_run_full   (tile_vec_run_full),
    .rot_vec_drain_done  (rot_vec_drain_done),
    .dma_chn_wr_en       (dma_chn_wr_en),
    .dma_chn_wr_half     (dma_chn_wr_half),
    .dma_chn_wr_row      (dma_chn_wr_row),
    .tile_chn_fill_ready (tile_chn_fill_ready),
    .dma_chn_fill_done   (dma_chn_fill_done),
    .dma_chn_fill_info   (dma_chn_fill_info),
    .sqrd_chn_rd_en      (sqrd_chn_rd_en),
    .sqrd_chn_rd_half    (sqrd_chn_rd_half),
    .sqrd_chn_rd_row     (sqrd_chn_rd_row),
    .tile_chn_drain_valid(tile_chn_drain_valid),
    .tile_chn_drain_info (tile_chn_drain_info),
    .sqrd_chn_drain_done (sqrd_chn_drain_done),
    .sqrd_q_wr_en        (sqrd_q_wr_en),
    .sqrd_q_wr_part      (sqrd_q_wr_part),
    .sqrd_q_wr_addr      (sqrd_q_wr_addr),
    .sqrd_r_wr_en        (sqrd_r_wr_en),
    .sqrd_r_wr_part      (sqrd_r_wr_part),
    .sqrd_r_wr_addr      (sqrd_r_wr_addr),
    .tile_dec_fill_ready (tile_dec_fill_ready),
    .sqrd_dec_fill_take  (sqrd_dec_fill_take),
    .sqrd_dec_fill_count (sqrd_dec_fill_count),
    .sqrd_dec_fill_done  (sqrd_dec_fill_done),
    .sqrd_dec_fill_info  (sqrd_dec_fill_info),
    .rot_q_rd_en         (rot_q_rd_en),
    .rot_q_rd_part       (rot_q_rd_part),
    .rot_q_rd_addr       (rot_q_rd_addr),
    .rot_r_rd_en         (rot_r_rd_en),
    .rot_r_rd_part       (rot_r_rd_part),
    .rot_r_rd_addr       (rot_r_rd_addr),
    .tile_dec_drain_valid(tile_dec_drain_valid),
    .tile_dec_drain_info (tile_dec_drain_info),
    .tile_dec_drain_part (tile_dec_drain_part),
    .tile_dec_freed      (tile_dec_freed),
    .rot_dec_drain_done  (rot_dec_drain_done),
    .tile_vec_state      (tile_vec_state),
    .tile_vec_runs       (tile_vec_runs),
    .tile_chn_state      (tile_chn_state),
    .tile_dec_state      (tile_dec_state),
    .tile_vec_fill_part  (tile_vec_fill_part),
    .tile_vec_drain_part (tile_vec_drain_part),
    .tile_chn_fill_part  (tile_chn_fill_part),
    .tile_chn_drain_part (tile_chn_drain_part),
    .tile_dec_fill_part  (tile_dec_fill_part),
    .tile_dec_take_part  (tile_dec_take_part),
    .tile_q_lane_part_q  (tile_q_lane_part_q),
    .tile_r_lane_part_q  (tile_r_lane_part_q),
    .tile_q_rd_select    (tile_q_rd_select),
    .tile_r_rd_select    (tile_r_rd_select)
);
