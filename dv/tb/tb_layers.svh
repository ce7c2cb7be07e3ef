// ============================================================================
// tb_layers.svh : sequences of jobs of more than four layers
// ============================================================================

localparam real JOINED_RATE_TOLERANCE = 0.0005;

function automatic bit joined_job(ms_tb_job job);
  return job.layers() > MS_HALF_LAYERS;
endfunction

// Launch slot of one vector of a job
function automatic int job_slot(ms_tb_job job);
  return joined_job(job) ? MS_VECTOR_CYCLES8 : MS_VECTOR_CYCLES;
endfunction

// ----------------------------------------------------------------------------
// Launch rate
// ----------------------------------------------------------------------------
// A rate case holds jobs of one search mode, and its vectors must launch one
// slot apart
function automatic int case_interval();
  int joined;
  joined = 0;
  foreach (tc.jobs[i]) if (joined_job(tc.jobs[i])) joined++;
  tb_check(joined == 0 || joined == tc.jobs.size(), $sformatf(
           "a rate case needs jobs of one search mode, %0d of %0d jobs have more than %0d layers",
           joined,
           tc.jobs.size(),
           MS_HALF_LAYERS
           ));
  return joined != 0 ? MS_VECTOR_CYCLES8 : VECTOR_INTERVAL;
endfunction

task automatic check_joined_rate(real mean);
  tb_check(
      mean > real'(launch_interval) - JOINED_RATE_TOLERANCE
           && mean < real'(launch_interval) + JOINED_RATE_TOLERANCE,
      $sformatf("%0.3f cycles per vector, %0d expected", mean, launch_interval));
endtask

// ----------------------------------------------------------------------------
// Faults and corners of jobs that the descriptor check must accept
// ----------------------------------------------------------------------------
// With +none_invalid no completed job may be INVALID, so that a fault case of
// 5 to 8 layers fails while the descriptor check refuses them
task automatic check_none_invalid();
  int done;
  int invalid;
  done    = 0;
  invalid = 0;
  foreach (tc.jobs[i]) begin
    if (tc.jobs[i].state != JOB_DONE) continue;
    done++;
    if (status_of(tc.jobs[i]) == MS_ST_INVALID) begin
      invalid++;
      if (invalid <= 5) $display("  %s completed INVALID", tc.jobs[i].describe());
    end
  end
  $display("none invalid: %0d jobs completed, %0d of them INVALID (limits %0d layers, %0d ports)",
           done, invalid, MS_JOB_MAX_LAYERS, MS_JOB_MAX_PORTS);
  tb_check(done != 0 && invalid == 0, $sformatf(
           "%0d of %0d completed jobs INVALID, every one must be accepted", invalid, done));
endtask

// ----------------------------------------------------------------------------
// LLRs per vector
// ----------------------------------------------------------------------------
// Every vector of an OK job must have exactly N log2(P^2) LLR bytes written,
// which the scoreboard's missing and stray checks imply and which this count
// states per N
task automatic check_vector_llrs();
  longint unsigned vectors       [int];
  longint unsigned bytes         [int];
  int              short_vectors;
  int              written;
  ms_tb_job        job;

  short_vectors = 0;
  foreach (tc.jobs[i]) begin
    job = tc.jobs[i];
    if (job.state != JOB_DONE || status_of(job) != MS_ST_OK) continue;
    if (!vectors.exists(job.layers())) begin
      vectors[job.layers()] = 0;
      bytes[job.layers()]   = 0;
    end
    for (int t = 0; t < MS_SYMBOLS; t++) begin
      for (int v = 0; v < MS_SUBCARRIERS * job.rb_count(); v++) begin
        written = 0;
        for (int b = 0; b < job.vector_bytes(); b++) begin
          if (memory.written.exists(job.llr_address(t, v * job.vector_bytes() + b))) written++;
        end
        if (written != job.vector_bytes() && short_vectors++ < 5) begin
          $display("  %s: symbol %0d vector %0d has %0d of %0d LLRs", job.describe(), t, v,
                   written, job.vector_bytes());
        end
        vectors[job.layers()]++;
        bytes[job.layers()] += longint'(written);
      end
    end
  end
  foreach (vectors[n]) begin
    $display("llr count: N %0d, %0d vectors, %0d LLRs", n, vectors[n], bytes[n]);
  end
  tb_check(short_vectors == 0, $sformatf("%0d vectors without their 2 N log2(P) LLRs", short_vectors
           ));
endtask

// ----------------------------------------------------------------------------
// Search idle at switches between the split and the joined mode
// ----------------------------------------------------------------------------
// Every job runs on ring 0, so its tiles launch in order and job k has tag
// (start + k) mod MS_SLOTS. At each switch the gap from the last launch of a
// job to the first launch of the next is checked against the launch rules,
// and the idle cycles of the search (the gap less the slot of the later
// launch) are reported. With +switch_bound the next job is ready at the
// switch, so a normal split launch behind a joined one must come exactly
// MS_SPAN_SPLIT_GAP cycles after it and a joined launch behind a split one
// one joined slot after it. With +permute_gap=C the first PERMUTE launch
// behind a joined one must come at most C cycles after it.
// Decomposition parts of the first tile of a job, against the last launch of
// the job before it
task automatic report_first_parts(ms_tb_job job, int tag, longint unsigned last,
                                  longint unsigned first);
  int found;
  found = -1;
  foreach (part_tiles[i]) begin
    if (info_tag(
            part_tiles[i].info
        ) == tag && info_tile(
            part_tiles[i].info
        ) == 0 && part_tiles[i].last <= first) begin
      found = i;
    end
  end
  if (found < 0) return;
  $display(
      "switch: tile 0 of job %0d filled %0d parts from %0d to %0d cycles after the last launch",
      job.id, part_tiles[found].count, longint'(part_tiles[found].first) - longint'(last),
      longint'(part_tiles[found].last) - longint'(last));
endtask

// ----------------------------------------------------------------------------
// Rate of the last job behind a change of search mode
// ----------------------------------------------------------------------------
// With +last_rate every job but the last is one tile, so the launch monitor,
// started at tile 1, measures only the last job from its second tile on. The
// last job must then launch one vector every 4 cycles, the step from its
// first tile included, because the mode-change cost is paid once at its
// first vector.
function automatic bit last_rate_case();
  ms_tb_job last;
  int       single;
  last   = tc.jobs[$];
  single = 0;
  for (int k = 0; k + 1 < tc.jobs.size(); k++) if (tc.jobs[k].rb_count() == 1) single++;
  return !joined_job(last) && !last.permute() && last.rb_count() > 1
      && single == tc.jobs.size() - 1;
endfunction

task automatic check_last_rate(int first_tile);
  ms_tb_job        last;
  longint unsigned vectors;
  longint signed   step;
  longint unsigned period;
  int              slow_tiles;
  real             mean;
  string           periods;

  last    = tc.jobs[$];
  vectors = longint'(last.vectors()) - longint'(MS_TILE_VECTORS);

  // Tile periods
  slow_tiles = 0;
  periods    = "";
  for (int t = 1; t < last.rb_count(); t++) begin
    period  = launch_tiles[first_tile+t].first - launch_tiles[first_tile+t-1].first;
    periods = {periods, $sformatf(" %0d", period)};
    if (period != longint'(MS_TILE_VECTORS * VECTOR_INTERVAL)) slow_tiles++;
  end
  step = longint'(launch_tiles[first_tile+1].first) - longint'(launch_tiles[first_tile].last);

  mean = launch_count > 1 ? real'(launch_last - launch_first) / real'(launch_count - 1) : 0.0;
  $display("last rate: %s, %0d vectors launched after the first tile", last.describe(),
           launch_count);
  $display("last rate: largest interval %0d cycles, %0d above %0d, %0.3f cycles per vector",
           launch_max, launch_over, VECTOR_INTERVAL, mean);
  $display("last rate: tile periods%s, %0d of %0d above %0d cycles", periods, slow_tiles,
           last.rb_count() - 1, MS_TILE_VECTORS * VECTOR_INTERVAL);

  tb_check(launch_first == launch_tiles[first_tile+1].first, $sformatf(
           "launch count started at cycle %0d, tile 1 of the last job launched at %0d",
           launch_first,
           launch_tiles[first_tile+1].first
           ));
  tb_check(launch_count == vectors, $sformatf(
           "%0d vectors launched after the first tile, the job holds %0d", launch_count, vectors));
  tb_check(step == longint'(VECTOR_INTERVAL), $sformatf(
           "tile 1 launched %0d cycles after the last vector of tile 0, %0d expected",
           step,
           VECTOR_INTERVAL
           ));
  tb_check(launch_over == 0, $sformatf(
           "%0d launch intervals above %0d cycles", launch_over, VECTOR_INTERVAL));
  tb_check(launch_count > 1
           && launch_last - launch_first == longint'(VECTOR_INTERVAL) * (launch_count - 1),
           $sformatf("%0.3f cycles per vector, %0d expected", mean, VECTOR_INTERVAL));
endtask

task automatic test_layer_switch();
  int              first_tile      [$];
  int              tiles;
  int              start;
  int              tile_index;
  int              wrong;
  int              permute_gap_max;
  bit              bounded;
  bit              rated;
  bit              valid;
  longint unsigned last;
  longint unsigned first;
  longint signed   gap;
  longint signed   idle;
  ms_tb_job        earlier;
  ms_tb_job        later;
  string           kind;

  tb_check(!tc.ring_used[1] && !tc.ring_used[2] && !tc.ring_used[3],
           "the case needs every job on ring 0");
  bounded = $test$plusargs("switch_bound");
  if (!$value$plusargs("permute_gap=%d", permute_gap_max)) permute_gap_max = -1;
  rated = $test$plusargs("last_rate");
  if (rated) begin
    tb_check(last_rate_case(),
             "last_rate needs 1-RB jobs ahead of a normal multi-RB job of up to 4 layers");
    launch_interval  = VECTOR_INTERVAL;
    launch_from_tile = 1;
    launch_watch     = 1'b1;
  end
  start = int'(sb.records);
  tiles = launch_tiles.size();
  test_run();
  launch_watch = 1'b0;

  // Tiles of each job in launch order
  wrong      = 0;
  tile_index = tiles;
  foreach (tc.jobs[k]) begin
    valid = !tc.jobs[k].spec_invalid(ITERATIVE);
    first_tile.push_back(tile_index);
    for (int t = 0; t < (valid ? tc.jobs[k].rb_count() : 1); t++) begin
      if (tile_index >= launch_tiles.size()) begin
        wrong++;
      end else if (info_tag(
              launch_tiles[tile_index].info
          ) != (start + k) % MS_SLOTS || info_tile(
              launch_tiles[tile_index].info
          ) != t || launch_tiles[tile_index].count != (valid ? MS_TILE_VECTORS * tc.jobs[k].passes(
              ) : 0) || launch_tiles[tile_index].markers != (valid ? 0 : 1)) begin
        if (wrong++ < 5) begin
          $display("  %s tile %0d: %0d launches and %0d markers of record %h",
                   tc.jobs[k].describe(), t, launch_tiles[tile_index].count,
                   launch_tiles[tile_index].markers, launch_tiles[tile_index].info);
        end
      end
      tile_index++;
    end
  end
  tb_check(wrong == 0 && tile_index == launch_tiles.size(), $sformatf(
           "%0d tiles launched out of job order or incomplete, %0d launched, %0d expected",
           wrong,
           launch_tiles.size() - tiles,
           tile_index - tiles
           ));
  if (wrong != 0 || tile_index != launch_tiles.size()) return;

  for (int k = 0; k + 1 < tc.jobs.size(); k++) begin
    earlier = tc.jobs[k];
    later   = tc.jobs[k+1];
    if (earlier.spec_invalid(ITERATIVE) || later.spec_invalid(ITERATIVE)) continue;
    last = launch_tiles[first_tile[k+1]-1].last;
    first = launch_tiles[first_tile[k+1]].first;
    gap = longint'(first) - longint'(last);
    idle = gap - longint'(job_slot(later));
    kind = {
      joined_job(earlier) ? "joined" : "split",
      " to ",
      later.permute() ? "PERMUTE" : joined_job(later) ? "joined" : "split"
    };
    $display("switch: %s, %s then %s, %0d cycles between launches, %0d idle cycles", kind,
             earlier.describe(), later.describe(), gap, idle);
    report_first_parts(later, (start + k + 1) % MS_SLOTS, last, first);
    tb_check(gap >= longint'(job_slot(later)), $sformatf(
             "switch %s: launches %0d cycles apart, a slot is %0d", kind, gap, job_slot(later)));
    if (joined_job(earlier) && !joined_job(later)) begin
      tb_check(gap >= longint'(MS_SPAN_SPLIT_GAP), $sformatf(
               "switch %s: split launch %0d cycles after the last joined one, at least %0d",
               kind,
               gap,
               MS_SPAN_SPLIT_GAP
               ));
      if (bounded && !later.permute()) begin
        tb_check(gap == longint'(MS_SPAN_SPLIT_GAP), $sformatf(
                 "switch %s: split launch %0d cycles after the last joined one, %0d expected",
                 kind,
                 gap,
                 MS_SPAN_SPLIT_GAP
                 ));
      end
      if (later.permute() && permute_gap_max >= 0) begin
        tb_check(gap <= longint'(permute_gap_max), $sformatf(
                 "switch %s: PERMUTE launch %0d cycles after the last joined one, at most %0d",
                 kind,
                 gap,
                 permute_gap_max
                 ));
      end
    end
    if (bounded && !joined_job(earlier) && joined_job(later)) begin
      tb_check(gap == longint'(MS_VECTOR_CYCLES8), $sformatf(
               "switch %s: joined launch %0d cycles after the last split one, %0d expected",
               kind,
               gap,
               MS_VECTOR_CYCLES8
               ));
    end
  end

  if (rated) check_last_rate(first_tile[$]);
endtask

// ----------------------------------------------------------------------------
// Validity of jobs of more than four layers
// ----------------------------------------------------------------------------
// Role bad is refused at every limit, role limit only by the limits of this
// build, and each refused job is followed by a good one. With +all_limits
// every job of role limit must be accepted, so the test fails while the
// descriptor check stops short of MS_MAX_LAYERS. Role release_1_1 replays
// descriptors of release 1.1 and role mixed runs back to back.
task automatic test_layer_validity();
  ms_tb_job refused   [$];
  ms_tb_job limited   [$];
  ms_tb_job good      [$];
  ms_tb_job old       [$];
  ms_tb_job mixed     [$];
  int       next_good;
  int       accepted;
  int       expected;

  select_jobs("bad", refused);
  select_jobs("limit", limited);
  select_jobs("good", good);
  select_jobs("release_1_1", old);
  select_jobs("mixed", mixed);
  tb_check(
      refused.size() != 0 && limited.size() != 0 && good.size() >= refused.size() + limited.size(),
      $sformatf(
      "case: %0d refused jobs, %0d limited ones and %0d good ones",
      refused.size(),
      limited.size(),
      good.size()
      ));
  foreach (refused[i]) begin
    tb_check(refused[i].spec_invalid(ITERATIVE, MS_MAX_LAYERS, MS_MAX_PORTS), $sformatf(
             "case: %s is valid at the largest limits", refused[i].describe()));
  end
  foreach (limited[i]) begin
    tb_check(
        !limited[i].spec_invalid(ITERATIVE, MS_MAX_LAYERS, MS_MAX_PORTS) && joined_job(limited[i]),
        $sformatf(
        "case: %s is not a valid job of more than %0d layers", limited[i].describe(), MS_HALF_LAYERS
        ));
  end
  foreach (old[i]) begin
    tb_check(old[i].new_fields_zero(), $sformatf(
             "case: %s sets a field that release 1.1 reserved", old[i].describe()));
  end
  $display("layer validity: descriptor check limits N 1 to %0d, M from N to %0d",
           MS_JOB_MAX_LAYERS, MS_JOB_MAX_PORTS);

  setup_rings();
  fork
    sw.service_loop();
  join_none

  next_good = 0;
  foreach (refused[i]) begin
    refuse_alone(refused[i]);
    run_alone(good[next_good++]);
  end
  accepted = 0;
  foreach (limited[i]) begin
    if (limited[i].spec_invalid(ITERATIVE)) begin
      refuse_alone(limited[i]);
      run_alone(good[next_good++]);
    end else begin
      run_alone(limited[i]);
      accepted++;
    end
  end
  while (next_good < good.size()) run_alone(good[next_good++]);
  foreach (old[i]) run_alone(old[i]);

  sw.post(mixed, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
  foreach (mixed[i]) begin
    expected = mixed[i].spec_invalid(ITERATIVE) ? MS_ST_INVALID : MS_ST_OK;
    tb_check(status_of(mixed[i]) == expected, $sformatf(
             "%s posted back to back: status %s, expected %s",
             mixed[i].describe(),
             ms_tb_scoreboard::status_name(
                 status_of(mixed[i])
             ),
             ms_tb_scoreboard::status_name(
                 expected
             )
             ));
  end

  $display("layer validity: %0d refused alone, %0d of %0d jobs of 5 to 8 layers accepted",
           refused.size(), accepted, limited.size());
  $display("layer validity: %0d release 1.1 descriptors replayed, %0d jobs back to back",
           old.size(), mixed.size());
  if ($test$plusargs("all_limits")) begin
    tb_check(accepted == limited.size(), $sformatf(
             "%0d of %0d jobs of 5 to 8 layers accepted, every one expected (limit %0d layers)",
             accepted,
             limited.size(),
             MS_JOB_MAX_LAYERS
             ));
  end
  closing_checks(0);
endtask
