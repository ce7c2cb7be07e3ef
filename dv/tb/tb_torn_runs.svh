// ============================================================================
// tb_torn_runs.svh : APRIORI jobs killed while their a-priori stream starves
// ============================================================================

localparam longint unsigned TORN_REACH_CYCLES = 6000;
localparam int TORN_STARVE_AFTER = 200;

// Stop vector within the run and kill delay of each try
int torn_stop_vector[12] = '{5, 0, 11, 1, 7, 3, 9, 6, 2, 10, 4, 8};
int torn_delay[7] = '{0, 2, 7, 20, 60, 150, 400};

// Cycles in a row in which the block asked for an a-priori beat and got none
longint unsigned torn_starved = 0;

always @(posedge clk) begin
  if (rst_n && apri_tready === 1'b1 && apri_tvalid !== 1'b1) torn_starved <= torn_starved + 1;
  else torn_starved <= 0;
end

function automatic byte unsigned torn_pattern(longint unsigned addr);
  return 8'hA5 ^ addr[7:0] ^ {addr[10:8], 5'd0};
endfunction

// Untouched bytes keep a pattern that the testbench wrote, which the memory
// does not count as written by the block
function automatic void fill_torn_pattern(ms_tb_job job);
  for (int t = 0; t < MS_SYMBOLS; t++) begin
    for (int i = 0; i < job.run_bytes(); i++) begin
      memory.poke(job.llr_address(t, i), torn_pattern(job.llr_address(t, i)));
    end
  end
endfunction

function automatic int torn_run_bytes(ms_tb_job job);
  return MS_SUBCARRIERS * job.vector_bytes();
endfunction

// Whole LLR runs in memory, in processing order (tile by tile, symbol by
// symbol), counted up to the first run that is not whole
function automatic int runs_written_in_order(ms_tb_job job);
  int count;
  count = 0;
  for (int j = 0; j < job.rb_count(); j++) begin
    for (int t = 0; t < MS_SYMBOLS; t++) begin
      for (int b = 0; b < torn_run_bytes(job); b++) begin
        if (!memory.written.exists(job.llr_address(t, j * torn_run_bytes(job) + b))) return count;
      end
      count++;
    end
  end
  return count;
endfunction

function automatic bit run_touched(ms_tb_job job, int tile, int symbol);
  for (int b = 0; b < torn_run_bytes(job); b++) begin
    if (memory.written.exists(job.llr_address(symbol, tile * torn_run_bytes(job) + b))) return 1'b1;
  end
  return 1'b0;
endfunction

// Every run whole and equal to the model, or untouched with the pattern, and
// the record counts exactly the whole runs
function automatic void check_torn_job(ms_tb_job job, output int whole, output int untouched);
  longint unsigned addr;
  int              written;
  int              model;
  int              kept;
  int              torn;
  int              index;
  int              sums    [3];
  int              record  [3];

  whole     = 0;
  untouched = 0;
  torn      = 0;
  sums      = '{0, 0, 0};
  for (int j = 0; j < job.rb_count(); j++) begin
    for (int t = 0; t < MS_SYMBOLS; t++) begin
      written = 0;
      model   = 0;
      kept    = 0;
      for (int b = 0; b < torn_run_bytes(job); b++) begin
        addr = job.llr_address(t, j * torn_run_bytes(job) + b);
        if (memory.written.exists(addr)) written++;
        if (sb.expected.exists(addr) && memory.peek(addr) == sb.expected[addr]) model++;
        if (memory.peek(addr) == torn_pattern(addr)) kept++;
      end
      if (written == torn_run_bytes(job) && model == torn_run_bytes(job)) begin
        whole++;
        for (int sc = 0; sc < MS_SUBCARRIERS; sc++) begin
          index = MS_TILE_VECTORS * j + MS_SUBCARRIERS * t + sc;
          sums[0]++;
          sums[1] += int'(job.vector_clipped[index]);
          sums[2] += int'(job.vector_missing[index]);
        end
      end else if (written == 0 && kept == torn_run_bytes(job)) begin
        untouched++;
      end else begin
        torn++;
        if (torn <= 3) begin
          $display("%s", $sformatf(
                   {"  torn run: tile %0d symbol %0d, %0d of %0d bytes written, ",
                    "%0d equal to the model, %0d kept"},
                   j, t, written, torn_run_bytes(job), model, kept));
        end
      end
    end
  end

  record[0] = int'(job.record[MS_C_VECTORS_LSB+:32]);
  record[1] = int'(job.record[MS_C_CLIPPED_LSB+:32]);
  record[2] = int'(job.record[MS_C_MISSING_LSB+:32]);
  tb_check(torn == 0, $sformatf("%s: %0d LLR runs neither whole nor untouched", job.describe(),
                                torn));
  tb_check(record == sums, $sformatf(
           "%s: VECTORS, CLIPPED, MISSING %0d, %0d, %0d, the %0d whole runs hold %0d, %0d, %0d",
           job.describe(), record[0], record[1], record[2], whole, sums[0], sums[1], sums[2]));
endfunction

// ----------------------------------------------------------------------------
// One try
// ----------------------------------------------------------------------------
task automatic torn_try(ms_tb_job job, int try_index, bit by_abort, ref int starved_hits,
                        ref int held_hits);
  ms_tb_stream_beat held      [$];
  ms_tb_job         single    [$];
  int               nq;
  int               stop_tile;
  int               stop_symbol;
  int               stop_vector;
  int               stop_beat;
  int               stop_run;
  int               fed;
  int               delay;
  int               whole;
  int               untouched;
  int               expected;
  longint unsigned  taken;
  longint unsigned  waited;
  longint unsigned  starved_at_kill;
  longint unsigned  starved_after;
  bit               held_at_run;
  bit               seen;

  nq          = job.vector_bytes();
  stop_tile   = by_abort ? try_index % job.rb_count() : 0;
  stop_symbol = (3 + 5 * try_index) % MS_SYMBOLS;
  stop_vector = torn_stop_vector[try_index%12];
  delay       = torn_delay[try_index%7];
  stop_beat   = stop_tile * ms_tb_frames::frame_beats(job)
                + (MS_SUBCARRIERS * stop_symbol + stop_vector) * nq / 8;
  stop_run    = MS_SYMBOLS * stop_tile + stop_symbol;
  fed         = (stop_beat - stop_tile * ms_tb_frames::frame_beats(job)) * 8 / nq
                - MS_SUBCARRIERS * stop_symbol;

  // Frames planned whole, the beats from the stop on held back
  fill_torn_pattern(job);
  tb_check(frames.apri_plan.size() == 0, "a-priori beats left over before a try");
  frames.plan_job(job);
  held.delete();
  while (frames.apri_plan.size() > stop_beat) held.push_front(frames.apri_plan.pop_back());
  if (!by_abort) memory.read_gate[job.err_beat[0]] = 1'b1;
  taken  = frames.apri_beats + longint'(stop_beat);
  single = {job};
  sw.post(single, JOB_CYCLES);

  // Starved from the last beat taken. Wait until the runs before the stop
  // are written, so that the search holds the run of the stop.
  for (waited = 0; frames.apri_beats < taken && waited < JOB_CYCLES; waited++) @(posedge clk);
  tb_check(frames.apri_beats == taken, $sformatf(
           "%s: the block took %0d a-priori beats before the stop, %0d planned",
           job.describe(), frames.apri_beats, taken));
  for (waited = 0; runs_written_in_order(job) < stop_run && waited < TORN_REACH_CYCLES; waited++)
    @(posedge clk);
  repeat (delay) @(posedge clk);

  // Kill
  held_at_run = runs_written_in_order(job) == stop_run && !run_touched(job, stop_tile, stop_symbol);
  if (by_abort) begin
    sw.status_seen[MS_IRQ_ABORT_LSB+0] = 1'b0;
    @(negedge clk);
    starved_at_kill = torn_starved;
    abort_ring(0);
  end else begin
    @(negedge clk);
    starved_at_kill = torn_starved;
    memory.read_gate.delete(job.err_beat[0]);
  end
  repeat (8) @(posedge clk);
  starved_after = torn_starved;
  if (starved_at_kill > 0 && starved_after > 8) starved_hits++;
  if (starved_at_kill > 0 && starved_after > 8 && held_at_run && fed > 0) held_hits++;

  // The killed job still takes the rest of its frames
  repeat (TORN_STARVE_AFTER) @(posedge clk);
  foreach (held[i]) frames.apri_plan.push_back(held[i]);
  if (by_abort) begin
    wait_status(MS_IRQ_ABORT_LSB + 0, EVENT_CYCLES, seen);
    tb_check(seen, $sformatf("%s: ABORT_DONE[0] never set", job.describe()));
  end
  wait_jobs(JOB_CYCLES);

  expected = by_abort ? MS_ST_ABORTED : MS_ST_RD_ERR;
  tb_check(recorded_status(job) == expected, $sformatf(
           "%s: status %s, expected %s", job.describe(), recorded_name(job),
           ms_tb_scoreboard::status_name(expected)));
  whole     = 0;
  untouched = 0;
  if (recorded_status(job) >= 0) check_torn_job(job, whole, untouched);
  $display("%s", $sformatf(
           {"torn: try %0d %s, stop at tile %0d symbol %0d beat %0d with %0d vectors of ",
            "the run fed, kill %0d cycles later, starved %0d cycles at the kill, earlier ",
            "runs written %0d, %0d runs whole, %0d untouched, %s"},
           try_index, job.describe(), stop_tile, stop_symbol, stop_beat, fed, delay,
           starved_at_kill, held_at_run, whole, untouched, recorded_name(job)));
  if (by_abort) sw.enable_ring(0);
endtask

// ----------------------------------------------------------------------------
// Sequence: each killed job followed by a clean one
// ----------------------------------------------------------------------------
task automatic iter_torn_runs();
  ms_tb_job killed[$];
  ms_tb_job clean [$];
  ms_tb_job single[$];
  ms_tb_job all   [$];
  int       starved_hits;
  int       held_hits;
  bit       by_abort;

  // Every try is reported even when runs are torn in each of them
  tb_error_limit = 200;
  iter_start();
  select_jobs("abortable", killed);
  select_jobs("clean", clean);
  starved_hits = 0;
  held_hits    = 0;
  foreach (killed[i]) begin
    by_abort = killed[i].err_beat.size() == 0;
    torn_try(killed[i], i, by_abort, starved_hits, held_hits);
    if (i < clean.size()) begin
      single = {clean[i]};
      post_with_frames(single);
      wait_jobs(JOB_CYCLES);
      tb_check(recorded_status(single[0]) == MS_ST_OK, $sformatf(
               "%s after a killed job: status %s", single[0].describe(), recorded_name(single[0])));
    end
  end

  $display("torn: %0d tries, %0d kills in a starved stretch, %0d of them inside a run",
           killed.size(), starved_hits, held_hits);
  tb_check(starved_hits == killed.size(), $sformatf(
           "%0d of %0d kills landed in a starved stretch", starved_hits, killed.size()));
  tb_check(2 * held_hits >= killed.size(), $sformatf(
           "%0d of %0d kills found the search held inside a run", held_hits, killed.size()));
  select_jobs("", all);
  check_frame_counts(all);
  closing_checks(0);
endtask
