// ============================================================================
// tb_ms_tile.sv : ownership handshakes and data of the tile stores
// ============================================================================

module tb_ms_tile;

  localparam int HALVES = 2;
  localparam int DEC_PARTS = 12;
  localparam int TILE_PARTS = 4;
  localparam int INFO_W = 18;
  localparam int PART_W = 4;
  localparam int PART_LAST = 17;
  localparam int PERMUTE = 16;
  localparam int KILL = 13;
  localparam int BANKS = 8;
  localparam int VEC_ROWS = 336;
  localparam int VEC_ROW_W = 9;
  localparam int CHN_ROWS = 193;
  localparam int CHN_ROW_W = 8;
  localparam int QH_ROWS = 48;
  localparam int RREC_ROWS = 12;
  localparam int MAX_WRITES = 24;
  localparam int MAX_READS = 24;
  localparam int MIN_TILES = 40;
  localparam int ERROR_LIMIT = 20;
  localparam int WATCHDOG_CYCLES = 400000;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;

  logic [       7:0] dma_vec_wr_en = '0;
  logic              dma_vec_wr_half = 1'b0;
  logic [      71:0] dma_vec_wr_row = '0;
  logic [     255:0] dma_vec_wr_data = '0;
  logic [       3:0] dma_vec_wr_sym = '0;
  logic              tile_vec_fill_ready;
  logic              dma_vec_fill_done = 1'b0;
  logic [INFO_W-1:0] dma_vec_fill_info = '0;
  logic [      13:0] dma_vec_run_done = '0;
  logic              dma_vec_run_half = 1'b0;
  logic              rot_vec_rd_en = 1'b0;
  logic              rot_vec_rd_half = 1'b0;
  logic [      71:0] rot_vec_rd_row = '0;
  logic [       3:0] rot_vec_rd_sym = '0;
  logic [     255:0] tile_vec_rd_data;
  logic              tile_vec_drain_valid;
  logic [INFO_W-1:0] tile_vec_drain_info;
  logic [      13:0] tile_vec_run_full;
  logic              rot_vec_drain_done = 1'b0;

  logic [       7:0] dma_chn_wr_en = '0;
  logic              dma_chn_wr_half = 1'b0;
  logic [      63:0] dma_chn_wr_row = '0;
  logic [     255:0] dma_chn_wr_data = '0;
  logic              tile_chn_fill_ready;
  logic              dma_chn_fill_done = 1'b0;
  logic [INFO_W-1:0] dma_chn_fill_info = '0;
  logic              sqrd_chn_rd_en = 1'b0;
  logic              sqrd_chn_rd_half = 1'b0;
  logic [      63:0] sqrd_chn_rd_row = '0;
  logic [     255:0] tile_chn_rd_data;
  logic              tile_chn_drain_valid;
  logic [INFO_W-1:0] tile_chn_drain_info;
  logic              sqrd_chn_drain_done = 1'b0;

  logic              sqrd_q_wr_en = 1'b0;
  logic [PART_W-1:0] sqrd_q_wr_part = '0;
  logic [       5:0] sqrd_q_wr_addr = '0;
  logic [     255:0] sqrd_q_wr_data = '0;
  logic              sqrd_r_wr_en = 1'b0;
  logic [PART_W-1:0] sqrd_r_wr_part = '0;
  logic [       3:0] sqrd_r_wr_addr = '0;
  logic [     511:0] sqrd_r_wr_data = '0;
  logic              tile_dec_fill_ready;
  logic              sqrd_dec_fill_take = 1'b0;
  logic [       2:0] sqrd_dec_fill_count = '0;
  logic              sqrd_dec_fill_done = 1'b0;
  logic [INFO_W-1:0] sqrd_dec_fill_info = '0;
  logic [       1:0] rot_q_rd_en = '0;
  logic [PART_W-1:0] rot_q_rd_part = '0;
  logic [       5:0] rot_q_rd_addr = '0;
  logic [     511:0] tile_q_rd_data;
  logic [       3:0] rot_r_rd_en = '0;
  logic [PART_W-1:0] rot_r_rd_part = '0;
  logic [       3:0] rot_r_rd_addr = '0;
  logic [    2047:0] tile_r_rd_data;
  logic              tile_dec_drain_valid;
  logic [INFO_W-1:0] tile_dec_drain_info;
  logic [PART_W-1:0] tile_dec_drain_part;
  logic [       2:0] tile_dec_freed;
  logic              rot_dec_drain_done = 1'b0;

  always #1 clk = ~clk;

  ms_tile u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dma_vec_wr_en       (dma_vec_wr_en),
      .dma_vec_wr_half     (dma_vec_wr_half),
      .dma_vec_wr_row      (dma_vec_wr_row),
      .dma_vec_wr_data     (dma_vec_wr_data),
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
      .tile_vec_rd_data    (tile_vec_rd_data),
      .tile_vec_drain_valid(tile_vec_drain_valid),
      .tile_vec_drain_info (tile_vec_drain_info),
      .tile_vec_run_full   (tile_vec_run_full),
      .rot_vec_drain_done  (rot_vec_drain_done),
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
      .sqrd_dec_fill_take  (sqrd_dec_fill_take),
      .sqrd_dec_fill_count (sqrd_dec_fill_count),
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
      .tile_dec_drain_part (tile_dec_drain_part),
      .tile_dec_freed      (tile_dec_freed),
      .rot_dec_drain_done  (rot_dec_drain_done)
  );

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  task automatic expect_bit(input string what, input logic actual, input logic expected);
    checks++;
    if (actual !== expected) begin
      fail($sformatf("%s is %b, expected %b", what, actual, expected));
    end
  endtask

  task automatic expect_word(input string what, input logic [511:0] actual,
                             input logic [511:0] expected);
    checks++;
    if (actual !== expected) begin
      fail($sformatf("%s is %h, expected %h", what, actual, expected));
    end
  endtask

  // --------------------------------------------------------------------------
  // Traffic controls
  // --------------------------------------------------------------------------
  // Percent chance per cycle that a side starts, writes or reads, and that a
  // done pulse rides on the last access instead of a cycle of its own.
  int fill_percent = 50;
  int drain_percent = 50;
  int merge_percent = 30;
  int empty_percent = 5;

  // Ownership model shared by the three stores: index 0 vec, 1 chn, 2 dec
  int held               [3];
  int tiles_filled       [3];
  int tiles_drained      [3];
  int wait_full          [3];
  int wait_empty         [3];
  int same_cycle_done    [3];

  function automatic int parts_of(input int store);
    return (store == 2) ? DEC_PARTS : HALVES;
  endfunction

  // Handshake outputs against the model. Called once per cycle per store
  // after the previous cycle's done pulses have been counted.
  task automatic check_handshake(input int store, input string name, input logic ready,
                                 input logic valid);
    expect_bit($sformatf("%s fill_ready", name), ready, held[store] < parts_of(store));
    expect_bit($sformatf("%s drain_valid", name), valid, held[store] > 0);
    if (!ready) wait_full[store]++;
    if (!valid) wait_empty[store]++;
  endtask

  // --------------------------------------------------------------------------
  // Vector store
  // --------------------------------------------------------------------------
  // A tile packs its 14 runs of 12 M words one after another, mostly at
  // M = 16, so that run t fills rows 24 t to 24 t + 23 and the tile the
  // whole half. The filler writes beats into the runs in random order and
  // hands each run over once its writes are done, often several in one
  // cycle. It gives the record before its first write, with its first run or
  // in between, and starts the next tile in the other half as soon as that
  // half is free, while the runs of the last one are still out. Each cycle
  // carries one write and the runs of one half, of either tile. A tile can be
  // EMPTY, with every run handed over at once, or be killed part way, after
  // which a beat already in flight may still land in a run and the
  // remaining runs follow late, so that the drainer ends the tile while the
  // half is still held. The drainer reads eight words of a vector at a time,
  // only from runs shown on tile_vec_run_full.
  localparam int SYMBOLS = 14;
  localparam logic [SYMBOLS-1:0] ALL_RUNS = '1;
  localparam int EMPTY = 15;
  localparam int RECORD_FIRST = 0;
  localparam int RECORD_WITH_RUN = 1;
  localparam int RECORD_BETWEEN = 2;

  logic [       31:0] vec_mem               [HALVES] [  BANKS] [VEC_ROWS];
  bit                 vec_known             [HALVES] [  BANKS] [VEC_ROWS];

  // Store as the specification gives it
  int                 vec_model_fill;
  int                 vec_model_drain;
  bit                 vec_model_given       [HALVES];
  bit                 vec_model_record      [HALVES];
  logic [ INFO_W-1:0] vec_model_info        [HALVES];
  logic [SYMBOLS-1:0] vec_model_runs        [HALVES];

  // Filler, one tile per half it holds
  bit                 vec_active            [HALVES];
  bit                 vec_record_given      [HALVES];
  int                 vec_record_mode       [HALVES];
  logic [ INFO_W-1:0] vec_tile_info         [HALVES];
  int                 vec_run_writes        [HALVES] [SYMBOLS];
  logic [SYMBOLS-1:0] vec_run_ready         [HALVES];
  logic [SYMBOLS-1:0] vec_run_handed        [HALVES];
  bit                 vec_kill_planned      [HALVES];
  int                 vec_kill_after        [HALVES];
  int                 vec_writes_done       [HALVES];
  int                 vec_kill_hold         [HALVES];
  bit                 vec_written           [HALVES];
  bit                 vec_half_killed       [HALVES];
  int                 vec_half_ports        [HALVES];
  int                 vec_newest;
  int                 vec_last_word;
  bit                 vec_close;

  // Drainer
  bit                 vec_draining;
  int                 vec_reads_left;
  bit                 vec_read_pending;
  logic [      255:0] vec_read_expect;
  logic [        7:0] vec_read_mask;
  bit                 vec_check_pending;
  logic [      255:0] vec_check_expect;
  logic [        7:0] vec_check_mask;

  // Cases reached
  int                 vec_runs_together;
  int                 vec_record_first;
  int                 vec_record_with_run;
  int                 vec_empty_tiles;
  int                 vec_kills;
  int                 vec_early_drains;
  int                 vec_held_cycles;
  int                 vec_overlaps;
  int                 vec_two_halves;
  int                 vec_older_runs;
  int                 vec_killed_runs;
  int                 vec_drained_writes;
  int                 handover_percent = 40;
  int                 vec_kill_percent = 12;

  task automatic vec_forget();
    foreach (vec_known[h, b, r]) vec_known[h][b][r] = 1'b0;
  endtask

  function automatic int random_run(input logic [SYMBOLS-1:0] runs);
    int count;
    int pick;
    count = $countones(runs);
    pick  = $urandom_range(count - 1);
    for (int t = 0; t < SYMBOLS; t++) begin
      if (runs[t]) begin
        if (pick == 0) return t;
        pick--;
      end
    end
    return 0;
  endfunction

  function automatic logic [SYMBOLS-1:0] random_subset(input logic [SYMBOLS-1:0] runs);
    logic [SYMBOLS-1:0] subset;
    subset = runs & SYMBOLS'($urandom);
    if (subset == '0) subset[random_run(runs)] = 1'b1;
    return subset;
  endfunction

  // One of the halves set in a two-bit mask, -1 for none
  function automatic int random_half(input logic [HALVES-1:0] halves);
    if (halves == '0) return -1;
    if (halves == 2'b11) return $urandom_range(1);
    return halves[1] ? 1 : 0;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      dma_vec_wr_en      <= '0;
      dma_vec_fill_done  <= 1'b0;
      dma_vec_run_done   <= '0;
      rot_vec_rd_en      <= 1'b0;
      rot_vec_drain_done <= 1'b0;
      held[0]         = 0;
      vec_model_fill  = 0;
      vec_model_drain = 0;
      vec_newest      = 1;
      foreach (vec_model_record[h]) begin
        vec_model_given[h]  = 1'b0;
        vec_model_record[h] = 1'b0;
        vec_model_runs[h]   = '0;
        vec_half_killed[h]  = 1'b0;
        vec_active[h]       = 1'b0;
      end
      vec_draining      = 1'b0;
      vec_read_pending  = 1'b0;
      vec_check_pending = 1'b0;
    end else begin
      // Previous cycle: the record moves the fill pointer on, runs count in
      // the half named, and a half is free once drained with every run in
      if (dma_vec_fill_done) begin
        vec_model_given[vec_model_fill]  = 1'b1;
        vec_model_record[vec_model_fill] = 1'b1;
        vec_model_info[vec_model_fill]   = dma_vec_fill_info;
        vec_model_fill                   = (vec_model_fill + 1) % HALVES;
        tiles_filled[0]++;
        if (rot_vec_drain_done) same_cycle_done[0]++;
      end
      if (dma_vec_run_done != '0) begin
        if (!vec_model_given[dma_vec_run_half]) fail("vec runs handed over before their record");
        vec_model_runs[dma_vec_run_half] |= dma_vec_run_done;
      end
      if (rot_vec_drain_done) begin
        if (vec_model_runs[vec_model_drain] != ALL_RUNS) vec_early_drains++;
        vec_model_record[vec_model_drain] = 1'b0;
        vec_model_drain = (vec_model_drain + 1) % HALVES;
        tiles_drained[0]++;
      end
      held[0] = 0;
      for (int h = 0; h < HALVES; h++) begin
        if (vec_model_given[h] && !vec_model_record[h] && vec_model_runs[h] == ALL_RUNS) begin
          vec_model_given[h] = 1'b0;
          vec_model_runs[h]  = '0;
        end
        if (vec_model_given[h]) held[0]++;
        if (vec_model_given[h] && !vec_model_record[h]) vec_held_cycles++;
      end
      if ($countones(dma_vec_run_done) > 1) vec_runs_together++;
      if (dma_vec_wr_en != '0 && rot_vec_rd_en && dma_vec_wr_half == rot_vec_rd_half)
        vec_overlaps++;
      if (vec_active[0] && vec_active[1]) vec_two_halves++;

      // Read data leaves the store's register two cycles after the read
      if (vec_check_pending) begin
        for (int b = 0; b < BANKS; b++) begin
          if (vec_check_mask[b]) begin
            expect_word($sformatf("vec read bank %0d", b), 512'(tile_vec_rd_data[32*b+:32]),
                        512'(vec_check_expect[32*b+:32]));
          end
        end
      end
      vec_check_pending = vec_read_pending;
      vec_check_expect  = vec_read_expect;
      vec_check_mask    = vec_read_mask;
      vec_read_pending  = 1'b0;

      // This cycle
      expect_bit("vec fill_ready", tile_vec_fill_ready, !vec_model_given[vec_model_fill]);
      expect_bit("vec drain_valid", tile_vec_drain_valid, vec_model_record[vec_model_drain]);
      if (tile_vec_drain_valid && vec_model_record[vec_model_drain]) begin
        expect_word("vec drain_info", 512'(tile_vec_drain_info),
                    512'(vec_model_info[vec_model_drain]));
        expect_word("vec run_full", 512'(tile_vec_run_full), 512'(vec_model_runs[vec_model_drain]));
      end
      if (!tile_vec_fill_ready) wait_full[0]++;
      if (!tile_vec_drain_valid) wait_empty[0]++;

      // Filler
      dma_vec_wr_en     <= '0;
      dma_vec_fill_done <= 1'b0;
      dma_vec_run_done  <= '0;
      if (!vec_active[vec_model_fill] && !vec_close && tile_vec_fill_ready && $urandom_range(
              99
          ) < fill_percent) begin
        int h;
        bit empty;
        h                       = vec_model_fill;
        empty                   = $urandom_range(99) < empty_percent;
        vec_active[h]           = 1'b1;
        vec_record_given[h]     = 1'b0;
        vec_record_mode[h]      = $urandom_range(2);
        vec_tile_info[h]        = INFO_W'($urandom);
        vec_tile_info[h][EMPTY] = empty;
        vec_tile_info[h][KILL]  = 1'b0;
        vec_half_ports[h]       = ($urandom_range(3) == 0) ? $urandom_range(16, 1) : 16;
        vec_run_ready[h]        = '0;
        vec_run_handed[h]       = '0;
        vec_writes_done[h]      = 0;
        vec_written[h]          = 1'b0;
        for (int t = 0; t < SYMBOLS; t++) begin
          vec_run_writes[h][t] = (empty || $urandom_range(9) == 0) ? 0 : $urandom_range(4, 1);
          if (vec_run_writes[h][t] == 0) vec_run_ready[h][t] = 1'b1;
        end
        vec_kill_planned[h] = !empty && $urandom_range(99) < vec_kill_percent;
        vec_kill_after[h]   = $urandom_range(12);
        vec_kill_hold[h]    = 0;
        vec_half_killed[h]  = 1'b0;
        if (empty) vec_empty_tiles++;
        if (vec_record_mode[h] == RECORD_FIRST) vec_record_first++;
      end

      begin
        int                 chance;
        int                 half;
        logic [ HALVES-1:0] writable;
        logic [ HALVES-1:0] handing;
        logic [SYMBOLS-1:0] take;
        chance = vec_close ? 100 : fill_percent;

        // One beat into a run with writes left, in either half held: up to
        // eight consecutive words of the run at any word alignment, each in
        // bank (offset mod 8)
        for (int h = 0; h < HALVES; h++) begin
          writable[h] = vec_active[h] && vec_run_ready[h] != ALL_RUNS;
        end
        half = random_half(writable);
        if (half >= 0 && $urandom_range(99) < chance) begin
          int         run;
          int         first;
          int         last;
          int         start;
          logic [7:0] enables;
          run     = random_run(~vec_run_ready[half]);
          first   = 12 * vec_half_ports[half] * run;
          last    = first + 12 * vec_half_ports[half] - 1;
          start   = $urandom_range(last, first);
          enables = '0;
          for (int b = 0; b < BANKS; b++) begin
            dma_vec_wr_row[VEC_ROW_W*b+:VEC_ROW_W] <= VEC_ROW_W'($urandom_range(VEC_ROWS - 1));
            dma_vec_wr_data[32*b+:32] <= $urandom;
          end
          for (int offset = start; offset <= last && offset < start + 8; offset++) begin
            int          bank;
            int          row;
            logic [31:0] word;
            if (offset > start && $urandom_range(7) == 0) break;
            bank = offset % BANKS;
            row  = offset / BANKS;
            word = $urandom;
            dma_vec_wr_row[VEC_ROW_W*bank+:VEC_ROW_W] <= VEC_ROW_W'(row);
            dma_vec_wr_data[32*bank+:32] <= word;
            enables[bank] = 1'b1;
            vec_mem[half][bank][row] = word;
            vec_known[half][bank][row] = 1'b1;
          end
          if (last == VEC_ROWS * BANKS - 1 && start + 8 > last) vec_last_word++;
          if (vec_half_killed[half] && !vec_model_record[half]) vec_drained_writes++;
          dma_vec_wr_en   <= enables;
          dma_vec_wr_half <= 1'(half);
          dma_vec_wr_sym  <= 4'(run);
          vec_writes_done[half]++;
          vec_written[half] = 1'b1;
          vec_run_writes[half][run]--;
          if (vec_run_writes[half][run] == 0) vec_run_ready[half][run] = 1'b1;
        end

        // A kill ends the reads of a tile. A run may still take the one beat
        // that was in flight, and the remaining runs are handed over after a
        // while.
        for (int h = 0; h < HALVES; h++) begin
          if (vec_active[h] && vec_kill_planned[h] && !vec_half_killed[h] &&
              vec_writes_done[h] >= vec_kill_after[h]) begin
            vec_half_killed[h]     = 1'b1;
            vec_tile_info[h][KILL] = 1'b1;
            for (int t = 0; t < SYMBOLS; t++) begin
              if (!vec_run_ready[h][t]) begin
                vec_run_writes[h][t] = $urandom_range(1);
                if (vec_run_writes[h][t] == 0) vec_run_ready[h][t] = 1'b1;
              end
            end
            vec_kill_hold[h] = $urandom_range(40);
            vec_kills++;
          end
          if (vec_kill_hold[h] > 0) vec_kill_hold[h]--;
        end

        // Runs of one half handed over, the record of a half no later than
        // the first of its runs
        for (int h = 0; h < HALVES; h++) begin
          handing[h] = vec_active[h] && (vec_run_ready[h] & ~vec_run_handed[h]) != '0 &&
                       vec_kill_hold[h] == 0 &&
                       (vec_record_given[h] || vec_record_mode[h] != RECORD_BETWEEN) &&
                       $urandom_range(99) < (vec_close ? 100 : handover_percent);
        end
        half = random_half(handing);
        take = '0;
        if (half >= 0) begin
          logic [SYMBOLS-1:0] handable;
          handable = vec_run_ready[half] & ~vec_run_handed[half];
          take = (vec_tile_info[half][EMPTY] && $urandom_range(1) == 0) ? handable :
              random_subset(handable);
        end

        // Only the half at the fill pointer can be held without its record
        if (vec_active[vec_model_fill] && !vec_record_given[vec_model_fill]) begin
          int h;
          h = vec_model_fill;
          if (vec_record_mode[h] == RECORD_FIRST || (take != '0 && half == h) ||
              (vec_record_mode[h] == RECORD_BETWEEN && $urandom_range(
                  99
              ) < 20)) begin
            dma_vec_fill_done <= 1'b1;
            dma_vec_fill_info <= vec_tile_info[h];
            vec_record_given[h] = 1'b1;
            vec_newest = h;
            if (take != '0 && half == h && vec_record_mode[h] == RECORD_WITH_RUN)
              vec_record_with_run++;
          end
        end

        if (take != '0) begin
          int other;
          other = 1 - half;
          if (!vec_record_given[half]) fail("vec filler hands over runs of a half without record");
          // The older half's runs after the newer half's record and writes,
          // and the runs of a half already drained while the next one fills
          if (vec_newest == other && vec_record_given[other] && vec_written[other])
            vec_older_runs++;
          if (vec_half_killed[half] && !vec_model_record[half] && vec_active[other] &&
              vec_written[other])
            vec_killed_runs++;
          dma_vec_run_done <= take;
          dma_vec_run_half <= 1'(half);
          vec_run_handed[half] = vec_run_handed[half] | take;
          if (vec_run_handed[half] == ALL_RUNS) vec_active[half] = 1'b0;
        end
      end

      // Drainer. A killed tile may end at any time, any other only once
      // every run has been handed over.
      rot_vec_rd_en      <= 1'b0;
      rot_vec_drain_done <= 1'b0;
      if (!vec_draining && tile_vec_drain_valid && $urandom_range(99) < drain_percent) begin
        vec_draining   = 1'b1;
        vec_reads_left = ($urandom_range(99) < empty_percent) ? 0 : $urandom_range(MAX_READS, 1);
      end
      if (vec_draining) begin
        bit finish;
        bit killed;
        killed = vec_half_killed[vec_model_drain];
        finish = (vec_reads_left == 0 && tile_vec_run_full == ALL_RUNS) ||
                 (killed && $urandom_range(99) < 30);
        if (!finish && vec_reads_left > 0 && tile_vec_run_full != '0 && $urandom_range(
                99
            ) < drain_percent) begin
          int run;
          int ports;
          int vector;
          int base;
          run    = random_run(tile_vec_run_full);
          ports  = vec_half_ports[vec_model_drain];
          vector = 12 * run + $urandom_range(11);
          base   = vector * ports + 8 * $urandom_range((ports - 1) / 8);
          vec_read_mask = '0;
          for (int b = 0; b < BANKS; b++) begin
            rot_vec_rd_row[VEC_ROW_W*b+:VEC_ROW_W] <= VEC_ROW_W'($urandom_range(VEC_ROWS - 1));
          end
          // One cycle of a vector: the words of its next eight, one per bank
          for (
              int offset = base; offset < base + 8 && offset < (vector + 1) * ports; offset++
          ) begin
            int bank;
            int row;
            bank = offset % BANKS;
            row  = offset / BANKS;
            rot_vec_rd_row[VEC_ROW_W*bank+:VEC_ROW_W] <= VEC_ROW_W'(row);
            vec_read_expect[32*bank+:32] = vec_mem[vec_model_drain][bank][row];
            vec_read_mask[bank]          = vec_known[vec_model_drain][bank][row];
          end
          rot_vec_rd_en   <= 1'b1;
          rot_vec_rd_half <= 1'(vec_model_drain);
          rot_vec_rd_sym  <= 4'(run);
          vec_read_pending = 1'b1;
          vec_reads_left--;
          finish = vec_reads_left == 0 && tile_vec_run_full == ALL_RUNS &&
              $urandom_range(99) < merge_percent;
        end
        if (finish) begin
          rot_vec_drain_done <= 1'b1;
          vec_draining = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Channel store
  // --------------------------------------------------------------------------
  logic [      31:0] chn_mem           [HALVES] [BANKS][CHN_ROWS];
  bit                chn_known         [HALVES] [BANKS][CHN_ROWS];
  logic [INFO_W-1:0] chn_info_queue    [     $];
  int                chn_fill_part;
  int                chn_drain_part;
  bit                chn_filling;
  bit                chn_draining;
  int                chn_writes_left;
  int                chn_reads_left;
  bit                chn_read_pending;
  logic [     255:0] chn_read_expect;
  logic [       7:0] chn_read_mask;
  bit                chn_check_pending;
  logic [     255:0] chn_check_expect;
  logic [       7:0] chn_check_mask;
  logic [INFO_W-1:0] chn_next_info;

  task automatic chn_forget();
    foreach (chn_known[h, b, r]) chn_known[h][b][r] = 1'b0;
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      dma_chn_wr_en       <= '0;
      dma_chn_fill_done   <= 1'b0;
      sqrd_chn_rd_en      <= 1'b0;
      sqrd_chn_drain_done <= 1'b0;
      chn_info_queue.delete();
      held[1]           = 0;
      chn_fill_part     = 0;
      chn_drain_part    = 0;
      chn_filling       = 1'b0;
      chn_draining      = 1'b0;
      chn_read_pending  = 1'b0;
      chn_check_pending = 1'b0;
    end else begin
      // Previous cycle
      if (dma_chn_fill_done) begin
        held[1]++;
        tiles_filled[1]++;
        if (sqrd_chn_drain_done) same_cycle_done[1]++;
      end
      if (sqrd_chn_drain_done) begin
        held[1]--;
        tiles_drained[1]++;
      end
      // Read data leaves the store's register two cycles after the read
      if (chn_check_pending) begin
        for (int b = 0; b < BANKS; b++) begin
          if (chn_check_mask[b]) begin
            expect_word($sformatf("chn read bank %0d", b), 512'(tile_chn_rd_data[32*b+:32]),
                        512'(chn_check_expect[32*b+:32]));
          end
        end
      end
      chn_check_pending = chn_read_pending;
      chn_check_expect  = chn_read_expect;
      chn_check_mask    = chn_read_mask;
      chn_read_pending  = 1'b0;

      // This cycle
      check_handshake(1, "chn", tile_chn_fill_ready, tile_chn_drain_valid);
      if (tile_chn_drain_valid && chn_info_queue.size() > 0) begin
        expect_word("chn drain_info", 512'(tile_chn_drain_info), 512'(chn_info_queue[0]));
      end

      // Filler
      dma_chn_wr_en     <= '0;
      dma_chn_fill_done <= 1'b0;
      if (!chn_filling && tile_chn_fill_ready && $urandom_range(99) < fill_percent) begin
        chn_filling     = 1'b1;
        chn_writes_left = ($urandom_range(99) < empty_percent) ? 0 : $urandom_range(MAX_WRITES, 1);
      end
      if (chn_filling) begin
        bit finish;
        finish = (chn_writes_left == 0);
        if (chn_writes_left > 0 && $urandom_range(99) < fill_percent) begin
          logic [7:0] enables;
          enables = 8'($urandom_range(255, 1));
          for (int b = 0; b < BANKS; b++) begin
            int row;
            logic [31:0] word;
            row  = $urandom_range(CHN_ROWS - 1);
            word = $urandom;
            dma_chn_wr_row[CHN_ROW_W*b+:CHN_ROW_W] <= CHN_ROW_W'(row);
            dma_chn_wr_data[32*b+:32] <= word;
            if (enables[b]) begin
              chn_mem[chn_fill_part][b][row]   = word;
              chn_known[chn_fill_part][b][row] = 1'b1;
            end
          end
          dma_chn_wr_en   <= enables;
          dma_chn_wr_half <= 1'(chn_fill_part);
          chn_writes_left--;
          finish = (chn_writes_left == 0) && ($urandom_range(99) < merge_percent);
        end
        if (finish) begin
          chn_next_info = INFO_W'($urandom);
          chn_info_queue.push_back(chn_next_info);
          dma_chn_fill_done <= 1'b1;
          dma_chn_fill_info <= chn_next_info;
          chn_filling   = 1'b0;
          chn_fill_part = (chn_fill_part + 1) % HALVES;
        end
      end

      // Drainer
      sqrd_chn_rd_en      <= 1'b0;
      sqrd_chn_drain_done <= 1'b0;
      if (!chn_draining && tile_chn_drain_valid && $urandom_range(99) < drain_percent) begin
        chn_draining   = 1'b1;
        chn_reads_left = ($urandom_range(99) < empty_percent) ? 0 : $urandom_range(MAX_READS, 1);
      end
      if (chn_draining) begin
        bit finish;
        finish = (chn_reads_left == 0);
        if (chn_reads_left > 0 && $urandom_range(99) < drain_percent) begin
          chn_read_mask = '0;
          for (int b = 0; b < BANKS; b++) begin
            int row;
            row = $urandom_range(CHN_ROWS - 1);
            sqrd_chn_rd_row[CHN_ROW_W*b+:CHN_ROW_W] <= CHN_ROW_W'(row);
            chn_read_expect[32*b+:32] = chn_mem[chn_drain_part][b][row];
            chn_read_mask[b]          = chn_known[chn_drain_part][b][row];
          end
          sqrd_chn_rd_en   <= 1'b1;
          sqrd_chn_rd_half <= 1'(chn_drain_part);
          chn_read_pending = 1'b1;
          chn_reads_left--;
          finish = (chn_reads_left == 0) && ($urandom_range(99) < merge_percent);
        end
        if (finish) begin
          void'(chn_info_queue.pop_front());
          sqrd_chn_drain_done <= 1'b1;
          chn_draining   = 1'b0;
          chn_drain_part = (chn_drain_part + 1) % HALVES;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decomposition store
  // --------------------------------------------------------------------------
  // The filler plays ms_sqrd. It counts the parts it holds as those taken
  // less tile_dec_freed, plans tiles of the kinds of the store (one part,
  // wide tiles of two and four, PERMUTE tiles of one to four parts, and
  // tiles killed when taken), takes a normal tile's parts in one take and a
  // PERMUTE tile's one at a time, and may run up to three tiles ahead. Its
  // writes fall on any part taken and not yet handed over, and it hands the
  // parts over in order. At times a kill arrives part way through a tile, so
  // that its later records carry KILL. The drainer reads the parts of the
  // tile it holds side by side, two lanes of Q^H and four of R records, and
  // frees the whole tile with one done pulse. Each lane's read data is
  // checked against the reference in every cycle until the lane is read
  // again, because the register holds between reads.
  localparam int Q_LANES = 2;
  localparam int R_LANES = 4;
  localparam int DEC_FLIGHT = 3;
  localparam int KIND_ONE = 0;
  localparam int KIND_WIDE2 = 1;
  localparam int KIND_WIDE4 = 2;
  localparam int KIND_PERMUTE = 3;
  localparam int KIND_KILLED = 4;

  typedef struct {
    int                first;
    int                parts;
    bit                mixed;
    logic [INFO_W-1:0] info;
  } dec_tile_t;

  typedef struct {
    int part;
    int tile;
    int writes;
    bit last;
  } dec_entry_t;

  logic       [      255:0] q_mem              [   DEC_PARTS] [  QH_ROWS];
  bit                       q_known            [   DEC_PARTS] [  QH_ROWS];
  logic       [      511:0] r_mem              [   DEC_PARTS] [RREC_ROWS];
  bit                       r_known            [   DEC_PARTS] [RREC_ROWS];

  // Store as the specification gives it
  dec_tile_t                dec_tiles          [           $];
  int                       dec_model_taken;
  int                       dec_model_fill;
  int                       dec_run_first;
  int                       dec_run_parts;
  bit                       dec_run_kill;
  bit                       dec_run_mixed;

  // Filler
  dec_entry_t               dec_pending        [           $];
  int                       dec_held_parts;
  int                       dec_take_part;
  int                       dec_tile_id;
  int                       dec_tile_kind;
  int                       dec_tile_parts;
  int                       dec_tile_taken;
  bit                       dec_tile_open;
  bit                       dec_kill_tile      [DEC_FLIGHT+1];
  logic       [ INFO_W-1:0] dec_info_tile      [DEC_FLIGHT+1];
  bit                       dec_close;
  int                       dec_fill_chance;

  // Drainer and read lanes, two cycles of latency
  dec_tile_t                dec_drained;
  bit                       dec_draining;
  int                       dec_reads_left;
  int                       dec_freed_parts;
  logic       [      255:0] q_lane_read        [     Q_LANES];
  bit                       q_lane_read_known  [     Q_LANES];
  logic       [      255:0] q_lane_flight      [     Q_LANES];
  bit                       q_lane_flight_en   [     Q_LANES];
  bit                       q_lane_flight_known[     Q_LANES];
  logic       [      255:0] q_lane_expect      [     Q_LANES];
  bit                       q_lane_known       [     Q_LANES];
  logic       [      511:0] r_lane_read        [     R_LANES];
  bit                       r_lane_read_known  [     R_LANES];
  logic       [      511:0] r_lane_flight      [     R_LANES];
  bit                       r_lane_flight_en   [     R_LANES];
  bit                       r_lane_flight_known[     R_LANES];
  logic       [      511:0] r_lane_expect      [     R_LANES];
  bit                       r_lane_known       [     R_LANES];
  logic       [Q_LANES-1:0] q_lanes_read;
  logic       [R_LANES-1:0] r_lanes_read;

  // Cases reached
  int                       multi_percent = 60;
  int                       kill_percent = 15;
  int                       dec_size_drained   [TILE_PARTS+1];
  int                       dec_takes          [TILE_PARTS+1];
  int                       dec_permute_tiles;
  int                       dec_killed_tiles;
  int                       dec_wraps;
  int                       dec_read_wraps;
  int                       dec_kills_between;
  int                       dec_most_held;
  int                       dec_takes_ahead;
  int                       dec_take_waits;
  int                       dec_q_side;
  int                       dec_r_side;

  task automatic dec_forget();
    foreach (q_known[p, r]) q_known[p][r] = 1'b0;
    foreach (r_known[p, r]) r_known[p][r] = 1'b0;
    foreach (q_lane_known[g]) q_lane_known[g] = 1'b0;
    foreach (r_lane_known[g]) r_lane_known[g] = 1'b0;
  endtask

  function automatic logic [511:0] random_record();
    logic [511:0] record;
    for (int w = 0; w < 16; w++) record[32*w+:32] = $urandom;
    return record;
  endfunction

  // Lanes of a read of a tile of the given size from part offset first:
  // a random non-empty set of the lanes that stay within the tile, mostly
  // all of them
  function automatic int random_lanes(input int lanes, input int first, input int parts);
    int fit;
    int set;
    fit = 0;
    for (int g = 0; g < lanes; g++) if (first + g < parts) fit |= 1 << g;
    set = ($urandom_range(3) == 0) ? (fit & $urandom) : fit;
    if (set == 0) set = 1;
    return set;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      sqrd_q_wr_en       <= 1'b0;
      sqrd_r_wr_en       <= 1'b0;
      sqrd_dec_fill_take <= 1'b0;
      sqrd_dec_fill_done <= 1'b0;
      rot_q_rd_en        <= '0;
      rot_r_rd_en        <= '0;
      rot_dec_drain_done <= 1'b0;
      dec_tiles.delete();
      dec_pending.delete();
      held[2]         = 0;
      dec_model_taken = 0;
      dec_model_fill  = 0;
      dec_run_first   = 0;
      dec_run_parts   = 0;
      dec_run_kill    = 1'b0;
      dec_run_mixed   = 1'b0;
      dec_held_parts  = 0;
      dec_take_part   = 0;
      dec_tile_open   = 1'b0;
      dec_draining    = 1'b0;
      foreach (q_lane_flight_en[g]) q_lane_flight_en[g] = 1'b0;
      foreach (r_lane_flight_en[g]) r_lane_flight_en[g] = 1'b0;
    end else begin
      // Previous cycle: takes, records and the drain as the store saw them
      if (sqrd_dec_fill_take) begin
        dec_model_taken += int'(sqrd_dec_fill_count);
        dec_takes[sqrd_dec_fill_count]++;
      end
      if (sqrd_dec_fill_done) begin
        dec_model_taken--;
        if (dec_run_parts == 0) begin
          dec_run_first = dec_model_fill;
          dec_run_kill  = sqrd_dec_fill_info[KILL];
          dec_run_mixed = 1'b0;
        end else if (sqrd_dec_fill_info[KILL] != dec_run_kill) begin
          dec_run_mixed = 1'b1;
        end
        dec_run_parts++;
        dec_model_fill = (dec_model_fill + 1) % DEC_PARTS;
        if (sqrd_dec_fill_info[PART_LAST]) begin
          dec_tiles.push_back('{dec_run_first, dec_run_parts, dec_run_mixed, sqrd_dec_fill_info});
          dec_run_parts = 0;
          tiles_filled[2]++;
        end
        if (rot_dec_drain_done) same_cycle_done[2]++;
      end
      if (rot_dec_drain_done) tiles_drained[2]++;
      expect_word("dec freed", 512'(tile_dec_freed),
                  512'(rot_dec_drain_done ? dec_freed_parts : 0));

      // The filler learns of freed parts from tile_dec_freed alone
      dec_held_parts -= int'(tile_dec_freed);
      held[2] = dec_held_parts;
      if (dec_held_parts > dec_most_held) dec_most_held = dec_held_parts;

      // Read lanes: data of a read leaves two cycles later and then holds
      for (int g = 0; g < Q_LANES; g++) begin
        if (q_lane_flight_en[g]) begin
          q_lane_expect[g] = q_lane_flight[g];
          q_lane_known[g]  = q_lane_flight_known[g];
        end
        if (q_lane_known[g])
          expect_word($sformatf("Q^H lane %0d", g), 512'(tile_q_rd_data[256*g+:256]),
                      512'(q_lane_expect[g]));
        q_lane_flight_en[g]    = q_lanes_read[g];
        q_lane_flight[g]       = q_lane_read[g];
        q_lane_flight_known[g] = q_lane_read_known[g];
      end
      for (int g = 0; g < R_LANES; g++) begin
        if (r_lane_flight_en[g]) begin
          r_lane_expect[g] = r_lane_flight[g];
          r_lane_known[g]  = r_lane_flight_known[g];
        end
        if (r_lane_known[g])
          expect_word($sformatf("R lane %0d", g), tile_r_rd_data[512*g+:512], r_lane_expect[g]);
        r_lane_flight_en[g]    = r_lanes_read[g];
        r_lane_flight[g]       = r_lane_read[g];
        r_lane_flight_known[g] = r_lane_read_known[g];
      end
      q_lanes_read = '0;
      r_lanes_read = '0;

      // This cycle: the filler holds a part to hand over once it has taken
      // one, and a tile is shown once its last part is full
      expect_bit("dec fill_ready", tile_dec_fill_ready, dec_model_taken > 0);
      expect_bit("dec drain_valid", tile_dec_drain_valid, dec_tiles.size() > 0);
      if (!tile_dec_drain_valid) wait_empty[2]++;
      if (tile_dec_drain_valid && dec_tiles.size() > 0) begin
        expect_word("dec drain_info", 512'(tile_dec_drain_info), 512'(dec_tiles[0].info));
        expect_word("dec drain_part", 512'(tile_dec_drain_part), 512'(dec_tiles[0].first));
      end

      // Filler. Once told to close, it only completes the tiles it has begun.
      sqrd_q_wr_en       <= 1'b0;
      sqrd_r_wr_en       <= 1'b0;
      sqrd_dec_fill_take <= 1'b0;
      sqrd_dec_fill_done <= 1'b0;
      dec_fill_chance = (dec_close && (dec_tile_open || dec_pending.size() > 0)) ? 100 :
          fill_percent;

      // Plan the next tile once every part of the last one is taken
      if (!dec_tile_open && !dec_close && dec_tile_id - (dec_pending.size() > 0 ?
          dec_pending[0].tile : dec_tile_id) < DEC_FLIGHT && $urandom_range(
              99
          ) < fill_percent) begin
        int pick;
        int slot;
        pick = $urandom_range(99);
        dec_tile_kind = (pick < 10) ? KIND_KILLED : (pick < 30) ? KIND_WIDE2 :
            (pick < 50) ? KIND_WIDE4 : (pick < 10 + multi_percent) ? KIND_PERMUTE : KIND_ONE;
        dec_tile_parts = (dec_tile_kind == KIND_WIDE2) ? 2 : (dec_tile_kind == KIND_WIDE4) ? 4 :
            (dec_tile_kind == KIND_PERMUTE) ? $urandom_range(TILE_PARTS, 1) : 1;
        dec_tile_taken = 0;
        dec_tile_open = 1'b1;
        dec_tile_id++;
        slot = dec_tile_id % (DEC_FLIGHT + 1);
        dec_info_tile[slot] = INFO_W'($urandom);
        dec_info_tile[slot][PART_LAST] = 1'b0;
        dec_info_tile[slot][PERMUTE] = (dec_tile_kind == KIND_PERMUTE) ||
            (dec_tile_kind == KIND_KILLED && $urandom_range(1) == 0);
        dec_info_tile[slot][KILL] = (dec_tile_kind == KIND_KILLED);
        dec_kill_tile[slot] = dec_info_tile[slot][KILL];
        if (dec_tile_kind == KIND_PERMUTE) dec_permute_tiles++;
        if (dec_tile_kind == KIND_KILLED) dec_killed_tiles++;
      end

      // A kill reaches the tile being filled between two of its parts
      if (dec_pending.size() > 0 && $urandom_range(99) < kill_percent / 4) begin
        int slot;
        slot = dec_pending[0].tile % (DEC_FLIGHT + 1);
        dec_kill_tile[slot] = 1'b1;
      end

      // Write any part taken and not yet handed over
      if (dec_pending.size() > 0 && $urandom_range(99) < dec_fill_chance) begin
        int index;
        index = $urandom_range(dec_pending.size() - 1);
        if (dec_pending[index].writes > 0) begin
          int part;
          int q_row;
          int r_row;
          logic [511:0] record;
          part   = dec_pending[index].part;
          q_row  = $urandom_range(QH_ROWS - 1);
          r_row  = $urandom_range(RREC_ROWS - 1);
          record = random_record();
          // Q^H and R record writes go together or alone
          case ($urandom_range(
              2
          ))
            0: begin
              sqrd_q_wr_en <= 1'b1;
              q_mem[part][q_row]   = record[255:0];
              q_known[part][q_row] = 1'b1;
            end
            1: begin
              sqrd_r_wr_en <= 1'b1;
              r_mem[part][r_row]   = record;
              r_known[part][r_row] = 1'b1;
            end
            default: begin
              sqrd_q_wr_en <= 1'b1;
              sqrd_r_wr_en <= 1'b1;
              q_mem[part][q_row]   = record[255:0];
              q_known[part][q_row] = 1'b1;
              r_mem[part][r_row]   = record;
              r_known[part][r_row] = 1'b1;
            end
          endcase
          sqrd_q_wr_part <= PART_W'(part);
          sqrd_q_wr_addr <= 6'(q_row);
          sqrd_q_wr_data <= record[255:0];
          sqrd_r_wr_part <= PART_W'(part);
          sqrd_r_wr_addr <= 4'(r_row);
          sqrd_r_wr_data <= record;
          dec_pending[index].writes--;
        end
      end

      // Hand over the oldest part once its writes are done
      if (dec_pending.size() > 0 && dec_pending[0].writes == 0 && $urandom_range(
              99
          ) < (dec_close ? 100 : 100 - merge_percent)) begin
        logic [INFO_W-1:0] info;
        int                slot;
        slot = dec_pending[0].tile % (DEC_FLIGHT + 1);
        info = dec_info_tile[slot];
        info[KILL] = dec_kill_tile[slot];
        info[PART_LAST] = dec_pending[0].last;
        sqrd_dec_fill_done <= 1'b1;
        sqrd_dec_fill_info <= info;
        void'(dec_pending.pop_front());
      end

      // Take: a normal tile whole, a PERMUTE tile one part at a time, each
      // only while the parts held leave room for it. The parts taken are
      // written and handed over from the next cycle on.
      if (dec_tile_open && $urandom_range(99) < dec_fill_chance) begin
        int count;
        count = (dec_tile_kind == KIND_PERMUTE) ? 1 : dec_tile_parts;
        if (dec_held_parts + count <= DEC_PARTS) begin
          if (dec_pending.size() > 0) dec_takes_ahead++;
          sqrd_dec_fill_take  <= 1'b1;
          sqrd_dec_fill_count <= 3'(count);
          for (int j = 0; j < count; j++) begin
            dec_pending.push_back('{(dec_take_part + j) % DEC_PARTS, dec_tile_id,
                                  (
                                  dec_tile_kind == KIND_KILLED || $urandom_range(99) < empty_percent
                                  ) ?
                                  0
                                  : $urandom_range(
                                      MAX_WRITES / 4, 1
                                  ),
                                  dec_tile_taken + j == dec_tile_parts - 1});
          end
          dec_take_part = (dec_take_part + count) % DEC_PARTS;
          dec_held_parts += count;
          dec_tile_taken += count;
          if (dec_tile_taken == dec_tile_parts) dec_tile_open = 1'b0;
        end else begin
          dec_take_waits++;
          wait_full[2]++;
        end
      end

      // Drainer: reads of the held tile, lanes side by side from a part
      // offset, then the done pulse
      rot_q_rd_en        <= '0;
      rot_r_rd_en        <= '0;
      rot_dec_drain_done <= 1'b0;
      if (!dec_draining && tile_dec_drain_valid && dec_tiles.size() > 0 && $urandom_range(
              99
          ) < drain_percent) begin
        dec_draining = 1'b1;
        dec_drained = dec_tiles[0];
        dec_reads_left = ($urandom_range(99) < empty_percent) ? 0 : $urandom_range(MAX_READS, 1);
      end
      if (dec_draining) begin
        bit finish;
        finish = (dec_reads_left == 0);
        if (dec_reads_left > 0 && $urandom_range(99) < drain_percent) begin
          int q_offset;
          int r_offset;
          int q_row;
          int r_row;
          int q_set;
          int r_set;
          q_offset = $urandom_range(dec_drained.parts - 1);
          r_offset = $urandom_range(dec_drained.parts - 1);
          q_row = $urandom_range(QH_ROWS - 1);
          r_row = $urandom_range(RREC_ROWS - 1);
          q_set = ($urandom_range(3) != 0) ? random_lanes(Q_LANES, q_offset, dec_drained.parts) : 0;
          r_set = ($urandom_range(3) != 0) ? random_lanes(R_LANES, r_offset, dec_drained.parts) : 0;
          rot_q_rd_en   <= Q_LANES'(q_set);
          rot_q_rd_part <= PART_W'((dec_drained.first + q_offset) % DEC_PARTS);
          rot_q_rd_addr <= 6'(q_row);
          rot_r_rd_en   <= R_LANES'(r_set);
          rot_r_rd_part <= PART_W'((dec_drained.first + r_offset) % DEC_PARTS);
          rot_r_rd_addr <= 4'(r_row);
          q_lanes_read = Q_LANES'(q_set);
          r_lanes_read = R_LANES'(r_set);
          for (int g = 0; g < Q_LANES; g++) begin
            int part;
            part                 = (dec_drained.first + q_offset + g) % DEC_PARTS;
            q_lane_read[g]       = q_mem[part][q_row];
            q_lane_read_known[g] = q_known[part][q_row];
            if (q_set[g] && dec_drained.first + q_offset + g >= DEC_PARTS) dec_read_wraps++;
          end
          for (int g = 0; g < R_LANES; g++) begin
            int part;
            part                 = (dec_drained.first + r_offset + g) % DEC_PARTS;
            r_lane_read[g]       = r_mem[part][r_row];
            r_lane_read_known[g] = r_known[part][r_row];
            if (r_set[g] && dec_drained.first + r_offset + g >= DEC_PARTS) dec_read_wraps++;
          end
          if (q_set == 3) dec_q_side++;
          if (r_set == 15) dec_r_side++;
          dec_reads_left--;
          finish = (dec_reads_left == 0) && ($urandom_range(99) < merge_percent);
        end
        if (finish) begin
          void'(dec_tiles.pop_front());
          dec_size_drained[dec_drained.parts]++;
          if (dec_drained.first + dec_drained.parts > DEC_PARTS) dec_wraps++;
          if (dec_drained.mixed) dec_kills_between++;
          dec_freed_parts = dec_drained.parts;
          rot_dec_drain_done <= 1'b1;
          dec_draining = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic run_phase(input string name, input int cycles, input int fill, input int drain);
    int filled_before;
    filled_before = tiles_drained[0] + tiles_drained[1] + tiles_drained[2];
    fill_percent  = fill;
    drain_percent = drain;
    repeat (cycles) @(negedge clk);
    $display("tb_ms_tile: phase %s drained %0d tiles", name,
             tiles_drained[0] + tiles_drained[1] + tiles_drained[2] - filled_before);
  endtask

  // Reset falls and rises at a negative edge. Every side starts at once, so
  // the first cycle after the release already carries writes.
  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    vec_forget();
    chn_forget();
    dec_forget();
    fill_percent = 100;
    rst_n        = 1'b1;
    #0;
    expect_bit("vec fill_ready after reset", tile_vec_fill_ready, 1'b1);
    expect_bit("chn fill_ready after reset", tile_chn_fill_ready, 1'b1);
    expect_bit("dec fill_ready after reset", tile_dec_fill_ready, 1'b0);
    expect_bit("vec drain_valid after reset", tile_vec_drain_valid, 1'b0);
    expect_bit("chn drain_valid after reset", tile_chn_drain_valid, 1'b0);
    expect_bit("dec drain_valid after reset", tile_dec_drain_valid, 1'b0);
    expect_word("dec drain_part after reset", 512'(tile_dec_drain_part), 512'(0));
    expect_word("dec freed after reset", 512'(tile_dec_freed), 512'(0));
  endtask

  initial begin
    int cycles;

    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 6000;
    end
    dec_wraps           = 0;
    dec_read_wraps      = 0;
    dec_kills_between   = 0;
    dec_most_held       = 0;
    dec_tile_id         = 0;
    dec_permute_tiles   = 0;
    dec_killed_tiles    = 0;
    dec_takes_ahead     = 0;
    dec_take_waits      = 0;
    dec_q_side          = 0;
    dec_r_side          = 0;
    vec_last_word       = 0;
    dec_close           = 1'b0;
    vec_close           = 1'b0;
    vec_runs_together   = 0;
    vec_record_first    = 0;
    vec_record_with_run = 0;
    vec_empty_tiles     = 0;
    vec_kills           = 0;
    vec_early_drains    = 0;
    vec_held_cycles     = 0;
    vec_overlaps        = 0;
    vec_two_halves      = 0;
    vec_older_runs      = 0;
    vec_killed_runs     = 0;
    vec_drained_writes  = 0;
    foreach (dec_size_drained[n]) begin
      dec_size_drained[n] = 0;
      dec_takes[n]        = 0;
    end
    foreach (held[s]) begin
      tiles_filled[s]    = 0;
      tiles_drained[s]   = 0;
      wait_full[s]       = 0;
      wait_empty[s]      = 0;
      same_cycle_done[s] = 0;
    end

    apply_reset(4);
    run_phase("balanced", cycles, 50, 50);
    run_phase("slow drainer", cycles / 2, 90, 15);
    run_phase("slow filler", cycles / 2, 15, 90);

    // Reset with every store busy, then full speed from the first cycle
    merge_percent = 80;
    apply_reset(3);
    run_phase("after reset", cycles / 2, 100, 100);
    merge_percent = 30;
    run_phase("random", cycles, 60, 60);

    // Stop filling and let the drainers empty every store. The filler of
    // the decomposition store completes the tiles it has begun.
    fill_percent  = 0;
    drain_percent = 100;
    dec_close     = 1'b1;
    vec_close     = 1'b1;
    repeat (400) @(negedge clk);

    foreach (held[s]) begin
      $display("tb_ms_tile: store %0d: %0d fills, %0d drains, full %0d, empty %0d, same-cycle %0d",
               s, tiles_filled[s], tiles_drained[s], wait_full[s], wait_empty[s],
               same_cycle_done[s]);
      if (held[s] != 0) fail($sformatf("store %0d still holds %0d parts", s, held[s]));
      if (tiles_drained[s] < MIN_TILES)
        fail($sformatf("store %0d passed only %0d tiles", s, tiles_drained[s]));
      if (wait_full[s] == 0) fail($sformatf("store %0d was never full", s));
      if (same_cycle_done[s] == 0)
        fail($sformatf("store %0d never had both done pulses at once", s));
    end

    $display(
        "tb_ms_tile: vec %0d EMPTY, %0d killed, %0d drained early, %0d cycles held after drain,",
        vec_empty_tiles, vec_kills, vec_early_drains, vec_held_cycles);
    $display("tb_ms_tile: vec %0d cycles of several runs, %0d records first, %0d with a run,",
             vec_runs_together, vec_record_first, vec_record_with_run);
    $display(
        "tb_ms_tile: vec %0d cycles of a write and a read of one half, %0d beats to its last word",
        vec_overlaps, vec_last_word);
    if (vec_empty_tiles == 0) fail("no EMPTY vec tile");
    if (vec_kills == 0) fail("no vec tile killed during its fill");
    if (vec_early_drains == 0) fail("no vec tile drained before all its runs were handed over");
    if (vec_held_cycles == 0) fail("no vec half held after its drain");
    if (vec_runs_together == 0) fail("never several vec runs in one cycle");
    if (vec_record_first == 0) fail("no vec record before the first write");
    if (vec_record_with_run == 0) fail("no vec record with the first run");
    if (vec_overlaps == 0) fail("no write and read of one vec half in one cycle");
    if (vec_last_word == 0) fail("no vec write reached the last word of a half");
    $display(
        "tb_ms_tile: vec %0d cycles with two halves held, %0d older runs after the next record,",
        vec_two_halves, vec_older_runs);
    $display("tb_ms_tile: vec %0d runs of a drained half while the next fills, %0d drained writes",
             vec_killed_runs, vec_drained_writes);
    if (vec_two_halves == 0) fail("the vec filler never held two halves");
    if (vec_older_runs == 0) fail("no vec runs of the older half after the next record and writes");
    if (vec_killed_runs == 0) fail("no vec runs of a drained half while the next one filled");
    if (vec_drained_writes == 0) fail("no vec write into a drained half");

    $display(
        "tb_ms_tile: dec tiles of 1 to 4 parts drained %0d %0d %0d %0d, %0d across the last part,",
        dec_size_drained[1], dec_size_drained[2], dec_size_drained[3], dec_size_drained[4],
        dec_wraps);
    $display("tb_ms_tile: dec takes of 1, 2 and 4 parts %0d %0d %0d, %0d while parts were open,",
             dec_takes[1], dec_takes[2], dec_takes[4], dec_takes_ahead);
    $display(
        "tb_ms_tile: dec %0d PERMUTE tiles, %0d killed when taken, %0d with a kill between parts,",
        dec_permute_tiles, dec_killed_tiles, dec_kills_between);
    $display("tb_ms_tile: dec %0d reads of two Q^H lanes, %0d of four R lanes, %0d lanes wrapped,",
             dec_q_side, dec_r_side, dec_read_wraps);
    $display("tb_ms_tile: dec %0d takes waited for free parts, at most %0d parts held",
             dec_take_waits, dec_most_held);
    for (int n = 1; n <= TILE_PARTS; n++) begin
      if (dec_size_drained[n] == 0) fail($sformatf("no dec tile of %0d parts drained", n));
    end
    foreach (dec_takes[n]) begin
      if ((n == 1 || n == 2 || n == 4) && dec_takes[n] == 0)
        fail($sformatf("no dec take of %0d parts", n));
    end
    if (dec_wraps == 0) fail("no dec tile wrapped past the last part");
    if (dec_read_wraps == 0) fail("no dec read lane wrapped past the last part");
    if (dec_kills_between == 0) fail("no dec tile with a kill between its parts");
    if (dec_permute_tiles == 0) fail("no PERMUTE dec tile");
    if (dec_killed_tiles == 0) fail("no dec tile killed when taken");
    if (dec_takes_ahead == 0) fail("no dec take while earlier parts were open");
    if (dec_q_side == 0) fail("no Q^H read of two parts side by side");
    if (dec_r_side == 0) fail("no R read of four parts side by side");
    if (dec_most_held != DEC_PARTS) fail($sformatf("at most %0d dec parts held", dec_most_held));

    $display("tb_ms_tile: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_ms_tile: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
