// ============================================================================
// tb_iter_tests.svh : test sequences of the iterative build
// ============================================================================

// ----------------------------------------------------------------------------
// Posting with a-priori frames
// ----------------------------------------------------------------------------
// A valid job owns one frame per RB on each stream it uses, and an INVALID
// one owns none, so frames are planned only for valid jobs
task automatic post_with_frames(ms_tb_job jobs[$]);
  foreach (jobs[i]) begin
    if (!jobs[i].spec_invalid(1'b1)) frames.plan_job(jobs[i]);
  end
  sw.post(jobs, JOB_CYCLES);
endtask

// Status of a job's completion record, -1 when it has none
function automatic int recorded_status(ms_tb_job job);
  if (!(job.state inside {JOB_RECORDED, JOB_DONE})) return -1;
  return int'(job.record[MS_C_STATUS_LSB+:8]);
endfunction

function automatic string recorded_name(ms_tb_job job);
  if (recorded_status(job) < 0) return "none";
  return ms_tb_scoreboard::status_name(recorded_status(job));
endfunction

task automatic iter_start();
  setup_rings();
  fork
    sw.service_loop();
  join_none
endtask

function automatic int stream_frames(ms_tb_job jobs[$], int flag);
  int count;
  count = 0;
  foreach (jobs[i]) begin
    if (jobs[i].desc[flag] && !jobs[i].spec_invalid(1'b1)) count += jobs[i].rb_count();
  end
  return count;
endfunction

task automatic wait_extr_beats(longint unsigned target, output bit reached);
  longint unsigned waited;
  for (waited = 0; frames.extr_beats < target && waited < JOB_CYCLES; waited++) @(posedge clk);
  reached = frames.extr_beats >= target;
endtask

// Frame counts of both streams against the jobs that own frames
task automatic check_frame_counts(ms_tb_job jobs[$]);
  int apri_expected;
  int extr_expected;
  apri_expected = stream_frames(jobs, MS_D_FLAG_APRIORI);
  extr_expected = stream_frames(jobs, MS_D_FLAG_STREAM);
  tb_check(frames.apri_frames == longint'(apri_expected), $sformatf(
           "the block took %0d a-priori frames, the valid jobs own %0d",
           frames.apri_frames,
           apri_expected
           ));
  tb_check(frames.extr_frames == longint'(extr_expected), $sformatf(
           "the block sent %0d extrinsic frames, the valid jobs own %0d",
           frames.extr_frames,
           extr_expected
           ));
  foreach (jobs[i]) begin
    if (jobs[i].desc[MS_D_FLAG_STREAM] && !jobs[i].spec_invalid(1'b1)) begin
      tb_check(frames.frames_of_job.exists(jobs[i].id)
               && frames.frames_of_job[jobs[i].id] == jobs[i].rb_count(), $sformatf(
               "%s: the model sent %0d extrinsic frames",
               jobs[i].describe(),
               frames.frames_of_job.exists(jobs[i].id) ? frames.frames_of_job[jobs[i].id] : 0
               ));
    end
  end
endtask

task automatic iter_run();
  ms_tb_job jobs[$];
  iter_start();
  select_jobs("", jobs);
  post_with_frames(jobs);
  wait_jobs(JOB_CYCLES);
  check_frame_counts(jobs);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Spilled context
// ----------------------------------------------------------------------------
function automatic longint unsigned context_of(ms_tb_job job);
  return job.address(MS_D_CTX_LO_LSB, MS_D_CTX_HI_LSB);
endfunction

// The last spill burst of a job: the y' run of the last symbol of its last
// tile, from the page boundary when the run crosses one
function automatic longint unsigned last_spill_burst(ms_tb_job job);
  longint unsigned first;
  longint unsigned page;
  first = context_of(job) + longint'(context_tile_bytes(job.layers())) * longint'(job.rb_count() - 1)
          + context_yrec_offset(job.layers())
          + context_yrec_bytes(job.layers()) * MS_SUBCARRIERS * (MS_SYMBOLS - 1);
  page = (first + context_yrec_bytes(job.layers()) * MS_SUBCARRIERS - 1) & ~longint'(4095);
  return page > first ? page : first;
endfunction

function automatic longint unsigned first_context_read(ms_tb_job job);
  longint unsigned base;
  longint unsigned first;
  base  = context_of(job);
  first = 0;
  for (longint unsigned a = base;
       a < base + longint'(context_tile_bytes(job.layers()) * job.rb_count()); a += 32) begin
    if (memory.read_seen.exists(a) && (first == 0 || memory.read_seen[a] < first)) begin
      first = memory.read_seen[a];
    end
  end
  return first;
endfunction

// A reload with the spill's spanning vector and clip level must give the
// spill's LLRs, because the R records and y' are the ones the spill used
task automatic check_same_llrs(ms_tb_job spill, ms_tb_job reload);
  int              differ;
  int              compared;
  longint unsigned a;
  longint unsigned b;
  differ   = 0;
  compared = 0;
  for (int t = 0; t < MS_SYMBOLS; t++) begin
    for (int i = 0; i < spill.run_bytes(); i++) begin
      a = spill.llr_address(t, i);
      b = reload.llr_address(t, i);
      if (sb.expected.exists(a) && sb.expected.exists(b)) begin
        compared++;
        if (sb.expected[a] != sb.expected[b]) differ++;
      end
    end
  end
  tb_check(compared == MS_SYMBOLS * spill.run_bytes() && differ == 0, $sformatf(
           "%s: %0d of %0d LLRs differ from those of the spill %s",
           reload.describe(),
           differ,
           compared,
           spill.describe()
           ));
endtask

task automatic iter_spill_reload();
  ms_tb_job        spills [$];
  ms_tb_job        reloads[$];
  ms_tb_job        last;
  longint unsigned burst;
  longint unsigned released;
  longint unsigned first_read;
  bit              seen;
  int              hold;

  if (!$value$plusargs("spill_hold=%d", hold)) hold = 3000;
  iter_start();
  select_jobs("spill", spills);
  select_jobs("reload", reloads);
  last  = spills[spills.size()-1];
  burst = last_spill_burst(last);

  // Write data of the last spill burst held off, reload pass posted behind it
  memory.data_gate[burst] = 1'b1;
  port_aw.delete(burst);
  port_b.delete(burst);
  post_with_frames(spills);
  wait_port(port_aw, burst, "last spill burst", seen);
  post_with_frames(reloads);
  repeat (hold) @(posedge clk);

  tb_check(last.state == JOB_POSTED, $sformatf(
           "%s completed while its last spill burst was held", last.describe()));
  foreach (reloads[i]) begin
    tb_check(first_context_read(reloads[i]) == 0, $sformatf(
             "%s read context while the spill was held", reloads[i].describe()));
  end

  memory.data_gate.delete(burst);
  released = cycle;
  wait_port(port_b, burst, "last spill burst response", seen);
  wait_jobs(JOB_CYCLES);

  // FENCE: no reload read before the spill's record
  foreach (reloads[i]) begin
    first_read = first_context_read(reloads[i]);
    tb_check(first_read > last.record_cycle && last.record_cycle > released, $sformatf(
             "%s read its context at cycle %0d, the spill record landed at %0d, release at %0d",
             reloads[i].describe(),
             first_read,
             last.record_cycle,
             released
             ));
  end

  foreach (reloads[i]) begin
    foreach (spills[j]) begin
      if (context_of(spills[j]) == context_of(reloads[i]) && !reloads[i].desc[MS_D_FLAG_APRIORI]
          && !reloads[i].desc[MS_D_FLAG_STREAM] && reloads[i].word(2) == spills[j].word(2)
          && reloads[i].word(3) == spills[j].word(3) && reloads[i].clip() == spills[j].clip()) begin
        check_same_llrs(spills[j], reloads[i]);
      end
    end
  end

  select_jobs("", spills);
  check_frame_counts(spills);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// A-priori framing: an early TLAST, a missing TLAST and one on the first beat
// ----------------------------------------------------------------------------
task automatic iter_tlast_early();
  ms_tb_job jobs[$];
  int       beats;
  int       bad_tile;
  int       at;
  int       framing;

  iter_start();
  select_jobs("", jobs);
  framing = 0;
  foreach (jobs[i]) begin
    beats = ms_tb_frames::frame_beats(jobs[i]);
    if (jobs[i].role inside {"short", "long", "first"}) begin
      bad_tile = jobs[i].rb_count() > 1 ? 1 : 0;
      for (int j = 0; j < jobs[i].rb_count(); j++) begin
        if (j != bad_tile) frames.plan_frame(jobs[i]);
        else if (jobs[i].role == "short") frames.plan_frame(jobs[i], "short", beats / 2 + 1);
        else if (jobs[i].role == "first") frames.plan_frame(jobs[i], "short", 0);
        else frames.plan_frame(jobs[i], "long", 5);
      end
      if (jobs[i].desc[MS_D_FLAG_APRIORI]) framing++;
    end else begin
      frames.plan_job(jobs[i]);
    end
  end
  sw.post(jobs, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);

  foreach (jobs[i]) begin
    tb_check(recorded_status(jobs[i])
             == (jobs[i].role inside {"short", "long", "first"} ? MS_ST_FRAME_ERR : MS_ST_OK),
             $sformatf(
             "%s (%s frame): status %s",
             jobs[i].describe(),
             jobs[i].role,
             recorded_name(jobs[i])
             ));
  end
  foreach (sw.err_info_seen[k]) begin
    tb_check(sw.err_info_seen[k][2:0] == MS_ERR_FRAME && sw.err_info_seen[k][5:4] == 0
             && sw.err_info_seen[k][9:8] == 0 && sw.err_addr_seen[k] == 0, $sformatf(
             "error log %08h at %010h, a framing error of ring 0 expected",
             sw.err_info_seen[k],
             sw.err_addr_seen[k]
             ));
  end
  check_frame_counts_framing(jobs);
  closing_checks(framing);
endtask

// A short frame and a long one each carry one TLAST
task automatic check_frame_counts_framing(ms_tb_job jobs[$]);
  int apri_expected;
  apri_expected = stream_frames(jobs, MS_D_FLAG_APRIORI);
  tb_check(frames.apri_frames == longint'(apri_expected), $sformatf(
           "the block took %0d a-priori frames, %0d were sent", frames.apri_frames, apri_expected));
  tb_check(frames.extr_frames == longint'(stream_frames(jobs, MS_D_FLAG_STREAM)), $sformatf(
           "the block sent %0d extrinsic frames, the valid jobs own %0d",
           frames.extr_frames,
           stream_frames(
               jobs, MS_D_FLAG_STREAM
           )
           ));
endtask

// ----------------------------------------------------------------------------
// Killed stream jobs keep their frames
// ----------------------------------------------------------------------------
task automatic iter_frames_killed();
  ms_tb_job        first [$];
  ms_tb_job        killed[$];
  ms_tb_job        after [$];
  ms_tb_job        all   [$];
  longint unsigned target;
  bit              reached;
  bit              seen;

  iter_start();
  select_jobs("clean", first);
  select_jobs("abortable", killed);
  select_jobs("after", after);

  // Read errors
  post_with_frames(first);
  wait_jobs(JOB_CYCLES);

  // Abort in the middle of the first job's frames; the second is a FENCE job
  // that holds its slot and has not read
  target = frames.extr_beats + longint'(ms_tb_frames::frame_beats(killed[0]) + 3);
  post_with_frames(killed);
  wait_extr_beats(target, reached);
  tb_check(reached, "the aborted job never sent its second extrinsic frame");
  abort_ring(0);
  $display("[%0t] abort of ring 0 after %0d extrinsic beats", $time, frames.extr_beats);
  wait_status(MS_IRQ_ABORT_LSB + 0, EVENT_CYCLES, seen);
  tb_check(seen, "ABORT_DONE[0] never set");
  wait_jobs(JOB_CYCLES);
  foreach (killed[i]) begin
    tb_check(recorded_status(killed[i]) == MS_ST_ABORTED, $sformatf(
             "%s: status %s after the abort",
             killed[i].describe(),
             recorded_name(killed[i])
             ));
  end

  // Then bit-exact jobs
  sw.enable_ring(0);
  post_with_frames(after);
  wait_jobs(JOB_CYCLES);
  foreach (after[i]) begin
    tb_check(recorded_status(after[i]) == MS_ST_OK, $sformatf(
             "%s after the killed jobs is not OK", after[i].describe()));
  end

  select_jobs("", all);
  check_frame_counts(all);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Stream jobs on rings 1 to 3 are INVALID and take no frame
// ----------------------------------------------------------------------------
task automatic iter_stream_ring();
  ms_tb_job jobs [$];
  ms_tb_job mixed[$];
  ms_tb_job all  [$];

  iter_start();

  // Nothing offered on the a-priori stream: a job that waited for a frame
  // would never complete
  select_jobs("other", jobs);
  post_with_frames(jobs);
  wait_jobs(JOB_CYCLES);
  foreach (jobs[i]) begin
    tb_check(recorded_status(jobs[i]) == MS_ST_INVALID, $sformatf(
             "%s with stream flags on ring %0d: status %s",
             jobs[i].describe(),
             jobs[i].ring,
             recorded_name(jobs[i])
             ));
  end
  tb_check(frames.apri_beats == 0 && frames.extr_beats == 0, $sformatf(
           "%0d a-priori and %0d extrinsic beats moved for jobs of rings 1 to 3",
           frames.apri_beats,
           frames.extr_beats
           ));

  // Then mixed with ring 0 stream jobs
  select_jobs("mixed", mixed);
  post_with_frames(mixed);
  wait_jobs(JOB_CYCLES);
  select_jobs("", all);
  check_frame_counts(all);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// One vector every 4 cycles in the spill pass and in the stream pass
// ----------------------------------------------------------------------------
task automatic measure_pass(string name, ms_tb_job jobs[$]);
  longint unsigned vectors;
  real             mean;

  vectors = 0;
  foreach (jobs[i]) vectors += longint'(jobs[i].vectors());
  launch_count = 0;
  launch_over  = 0;
  launch_max   = 0;
  launch_watch = 1'b1;
  post_with_frames(jobs);
  wait_jobs(JOB_CYCLES);
  launch_watch = 1'b0;

  mean = launch_count > 1 ? real'(launch_last - launch_first) / real'(launch_count - 1) : 0.0;
  $display("throughput %s: %0d vectors launched, largest interval %0d cycles, %0.3f cycles per vector",
           name, launch_count, launch_max, mean);
  tb_check(launch_count == vectors, $sformatf(
           "%s: %0d vectors launched, the jobs hold %0d", name, launch_count, vectors));
  tb_check(launch_over == 0, $sformatf(
           "%s: %0d launch intervals above %0d cycles", name, launch_over, VECTOR_INTERVAL));
endtask

task automatic iter_throughput();
  ms_tb_job spills [$];
  ms_tb_job reloads[$];
  ms_tb_job all    [$];
  iter_start();
  select_jobs("spill", spills);
  select_jobs("reload", reloads);
  measure_pass("spill pass", spills);
  measure_pass("reload pass", reloads);
  select_jobs("", all);
  check_frame_counts(all);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Faults: every job completes with its status, then later jobs are exact
// ----------------------------------------------------------------------------
task automatic check_statuses(ms_tb_job jobs[$]);
  int expected;
  foreach (jobs[i]) begin
    expected = MS_ST_OK;
    if (jobs[i].err_beat.size() != 0) expected = MS_ST_RD_ERR;
    if (jobs[i].werr_beat.size() != 0) expected = MS_ST_WR_ERR;
    tb_check(recorded_status(jobs[i]) == expected, $sformatf(
             "%s: status %s, expected %s",
             jobs[i].describe(),
             recorded_name(jobs[i]),
             ms_tb_scoreboard::status_name(
                 expected
             )
             ));
  end
endtask

// Spill first, reloads after, so that every reload reads a finished context
task automatic iter_faults();
  ms_tb_job spills [$];
  ms_tb_job reloads[$];
  ms_tb_job all    [$];
  iter_start();
  select_jobs("spill", spills);
  select_jobs("reload", reloads);
  post_with_frames(spills);
  wait_jobs(JOB_CYCLES);
  post_with_frames(reloads);
  wait_jobs(JOB_CYCLES);
  select_jobs("", all);
  check_statuses(all);
  check_frame_counts(all);
  closing_checks(0);
endtask

// Long extrinsic stalls while the write channel is held by the memory
task automatic iter_backpressure();
  ms_tb_job        jobs[$];
  int              stall;
  int              gap;
  longint unsigned longest;
  longint unsigned held_since;
  bit              busy;

  if (!$value$plusargs("extr_stall=%d", stall)) stall = 4000;
  if (!$value$plusargs("extr_gap=%d", gap)) gap = 1500;
  iter_start();
  select_jobs("", jobs);
  post_with_frames(jobs);
  longest = 0;

  // The inner fork keeps the disable away from the service loop
  fork
    begin
      fork
        begin
          wait_jobs(JOB_CYCLES);
        end
        begin
          forever begin
            u_decoder.extr_held = 1'b1;
            held_since = cycle;
            busy = 1'b0;
            repeat (stall) begin
              @(posedge clk);
              busy |= extr_tvalid;
            end
            if (busy && cycle - held_since > longest) longest = cycle - held_since;
            u_decoder.extr_held = 1'b0;
            repeat ($urandom_range(gap, gap / 4)) @(posedge clk);
          end
        end
      join_any
      disable fork;
    end
  join
  u_decoder.extr_held = 1'b0;
  tb_check(longest >= longint'(stall), $sformatf(
           "no extrinsic stall of %0d cycles met a waiting beat", stall));
  check_statuses(jobs);
  check_frame_counts(jobs);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Reset in the middle of a frame on both streams
// ----------------------------------------------------------------------------
task automatic iter_reset_here(ms_tb_job doomed[$], output bit reached);
  longint unsigned waited;
  longint unsigned apri_frame;
  longint unsigned extr_frame;
  int              beats;

  beats = ms_tb_frames::frame_beats(doomed[0]);
  for (waited = 0; waited < JOB_CYCLES; waited++) begin
    @(posedge clk);
    apri_frame = frames.apri_beats % longint'(beats);
    extr_frame = frames.extr_beats % longint'(beats);
    if (frames.extr_beats > longint'(beats) && apri_frame > 2 && extr_frame > 2) break;
  end
  reached = waited < JOB_CYCLES;
  $display("[%0t] reset after %0d a-priori and %0d extrinsic beats", $time, frames.apri_beats,
           frames.extr_beats);
endtask

task automatic iter_reset();
  ms_tb_job doomed[$];
  ms_tb_job after [$];
  ms_tb_job single[$];
  bit       reached;

  iter_start();
  select_jobs("before_reset", doomed);
  select_jobs("after_reset", after);
  for (int round = 0; round < after.size(); round++) begin
    frames.clear_counts();
    post_with_frames(doomed);
    iter_reset_here(doomed, reached);
    tb_check(reached, "the streams never reached the middle of a frame");

    sw.pause();
    apb.lock.get();
    apply_reset(5);
    isb.abandon();
    sw.forget();
    frames.clear_counts();

    // The next job's first beat is offered in the first cycle after the
    // release, and TREADY is high there
    single.delete();
    single.push_back(after[round]);
    frames.plan_job(after[round]);
    apb.lock.put();
    release_reset();
    tb_check(u_decoder.apri_offered_at_release && u_decoder.extr_ready_at_release,
             "the decoder did not offer a transfer in the first cycle after the reset");
    sw.resume();
    setup_rings();
    sw.post(single, JOB_CYCLES);
    wait_jobs(JOB_CYCLES);
    tb_check(recorded_status(after[round]) == MS_ST_OK, $sformatf(
             "%s after the reset is not OK", after[round].describe()));
    check_frame_counts(single);
  end
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Reset of the block alone, with the decoder in the middle of a frame
// ----------------------------------------------------------------------------
localparam int ALONE_HOLD_CYCLES = 2000;

// Rest of the a-priori frame against the frame of the job that takes it
localparam int REST_SHORTER = 0;
localparam int REST_LONGER = 1;
localparam int REST_EQUAL = 2;

// Waits until both streams are inside a frame of the doomed job, with the
// rest of the a-priori frame shorter or longer than the frame of the job that
// will take it. The margin of two beats covers a beat taken on the edge on
// which the wait ends. For an equal rest the decoder is let offer a beat only
// while the beats taken and the one offered stay within the part to send.
task automatic wait_alone_point(int old_beats, int new_beats, int kind, output bit reached);
  longint unsigned waited;
  int              rest;
  int              offered;
  for (waited = 0; waited < JOB_CYCLES; waited++) begin
    @(negedge clk);
    rest    = old_beats - frames.apri_in_frame;
    offered = apri_tvalid === 1'b1 ? 1 : 0;
    if (kind == REST_EQUAL) begin
      u_decoder.apri_valid_percent = rest - offered > new_beats ? 100 : 0;
    end
    if (frames.apri_in_frame >= 3 && frames.extr_in_frame >= 3) begin
      if (kind == REST_SHORTER && rest < new_beats - 2) break;
      if (kind == REST_LONGER && rest > new_beats + 2) break;
      if (kind == REST_EQUAL && rest == new_beats && offered == 0) break;
    end
  end
  reached = waited < JOB_CYCLES;
endtask

task automatic iter_reset_alone();
  ms_tb_job         doomed    [$];
  ms_tb_job         takers    [$];
  ms_tb_job         clean     [$];
  ms_tb_job         streamers [$];
  ms_tb_job         single    [$];
  ms_tb_job         round_jobs[$];
  ms_tb_stream_beat rest      [$];
  ms_tb_job         taker;
  int               old_beats;
  int               new_beats;
  int               cut;
  int               busy;
  int               apri_percent;
  int               extr_percent;
  int               framing;
  int               kind;
  bit               reached;
  bit               first_cycle;
  bit        [31:0] value;

  iter_start();
  select_jobs("doomed", doomed);
  select_jobs("taker", takers);
  select_jobs("clean", clean);
  select_jobs("streamer", streamers);
  apri_percent = u_decoder.apri_valid_percent;
  extr_percent = u_decoder.extr_ready_percent;

  foreach (doomed[round]) begin
    taker     = takers[round];
    old_beats = ms_tb_frames::frame_beats(doomed[round]);
    new_beats = ms_tb_frames::frame_beats(taker);
    kind      = round % 3;
    frames.clear_counts();
    single = {doomed[round]};
    post_with_frames(single);
    wait_alone_point(old_beats, new_beats, kind, reached);
    tb_check(reached, "the streams never reached the middle of a frame");

    // The decoder keeps its beat and its plan through the reset, and offers
    // a beat and TREADY in every cycle from here on
    u_decoder.skip_reset         = 1'b1;
    u_decoder.apri_valid_percent = 100;
    u_decoder.extr_ready_percent = 100;
    sw.pause();
    apb.lock.get();
    apply_reset(5);

    // The rest of the a-priori frame that the decoder goes on sending
    rest.delete();
    foreach (frames.apri_plan[i]) begin
      rest.push_back(frames.apri_plan[i]);
      if (frames.apri_plan[i][64]) break;
    end
    cut = frames.extr_in_frame;
    $display("[%0t] block reset alone, %0d of %0d a-priori beats left, extrinsic frame cut at %0d",
             $time, rest.size(), old_beats, cut);
    tb_check(cut > 0 && cut < old_beats && frames.extr_frames < longint'(doomed[round].rb_count()),
             $sformatf("the extrinsic frame at the reset holds %0d of %0d beats", cut, old_beats));
    tb_check(rest.size() > 0 && rest[rest.size()-1][64]
             && (kind == REST_SHORTER ? rest.size() < new_beats
                 : kind == REST_LONGER ? rest.size() > new_beats : rest.size() == new_beats),
             $sformatf(
             "%0d a-priori beats left at the reset, the next frame has %0d",
             rest.size(),
             new_beats
             ));

    isb.abandon();
    sw.forget();
    frames.clear_counts();
    frames.apri_plan = rest;
    apb.lock.put();

    // First cycle after the release: a read of ID, the rest of the frame
    // offered and TREADY high
    first_cycle     = 1'b0;
    apb.allow_waits = 1'b1;
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
        @(posedge clk);
        first_cycle = apri_tvalid === 1'b1 && extr_tready === 1'b1;
      end
      apb.read(MS_REG_ID, value);
    join
    apb.allow_waits = 1'b0;
    tb_check(value == MS_ID_VALUE, $sformatf("ID read in the first cycle after reset is %08h", value
             ));
    tb_check(first_cycle, "the decoder offered no beat or TREADY in the first cycle after reset");

    // No job owes a frame, so nothing moves on either stream
    busy = 0;
    repeat (ALONE_HOLD_CYCLES) begin
      @(posedge clk);
      if (apri_tready !== 1'b0 || extr_tvalid !== 1'b0) busy++;
    end
    tb_check(busy == 0 && frames.apri_beats == 0 && frames.extr_beats == 0, $sformatf(
             {"%0d cycles with apri_tready or extr_tvalid high, %0d a-priori and %0d extrinsic ",
              "beats, with no job since the reset"},
             busy, frames.apri_beats, frames.extr_beats));
    u_decoder.apri_valid_percent = apri_percent;
    u_decoder.extr_ready_percent = extr_percent;

    // A STREAM_OUT job without APRIORI takes no frame, so the rest still
    // waits at the port while it runs
    sw.resume();
    setup_rings();
    single = {streamers[round]};
    sw.post(single, JOB_CYCLES);
    busy = 0;
    for (longint unsigned waited = 0; sw.pending() != 0 && waited < JOB_CYCLES; waited++) begin
      @(posedge clk);
      if (apri_tready !== 1'b0) busy++;
    end
    tb_check(recorded_status(streamers[round]) == MS_ST_OK, $sformatf(
             "%s after the reset of the block alone: status %s",
             streamers[round].describe(),
             recorded_name(streamers[round])
             ));
    tb_check(busy == 0 && frames.apri_beats == 0, $sformatf(
             "%0d cycles with apri_tready high and %0d a-priori beats taken during %s",
             busy, frames.apri_beats, streamers[round].describe()));

    // The rest stands as the first frame of the next APRIORI job. Its TLAST
    // ends that frame early or late, or on time, and then nothing is wrong.
    for (int j = 1; j < taker.rb_count(); j++) frames.plan_frame(taker);
    single = {taker};
    sw.post(single, JOB_CYCLES);
    wait_jobs(JOB_CYCLES);
    tb_check(recorded_status(taker) == (kind == REST_EQUAL ? MS_ST_OK : MS_ST_FRAME_ERR),
             $sformatf(
             "%s took the rest of a frame from before the reset: status %s",
             taker.describe(),
             recorded_name(taker)
             ));
    tb_check(frames.apri_beats == longint'(rest.size() + (taker.rb_count() - 1) * new_beats),
             $sformatf("the block took %0d a-priori beats, the rest and the later frames hold %0d",
                       frames.apri_beats, rest.size() + (taker.rb_count() - 1) * new_beats));
    service_now();
    framing = 0;
    foreach (sw.err_info_seen[k]) begin
      if (sw.err_info_seen[k][2:0] == MS_ERR_FRAME && sw.err_info_seen[k][5:4] == 0
          && sw.err_info_seen[k][9:8] == 0 && sw.err_addr_seen[k] == 0) begin
        framing += int'(sw.err_info_seen[k][31:16]);
      end
    end
    tb_check(framing == (kind == REST_EQUAL ? 0 : 1) && sw.err_info_seen.size() == framing,
             $sformatf(
             "error log after the rest of a frame: %0d entries, %0d framing errors",
             sw.err_info_seen.size(),
             framing
             ));

    // Then a clean job
    single = {clean[round]};
    post_with_frames(single);
    wait_jobs(JOB_CYCLES);
    tb_check(recorded_status(clean[round]) == MS_ST_OK, $sformatf(
             "%s after the reset of the block alone is not OK", clean[round].describe()));
    round_jobs = {streamers[round], taker, clean[round]};
    check_frame_counts(round_jobs);
  end
  u_decoder.skip_reset = 1'b0;
  closing_checks(framing);
endtask

// ----------------------------------------------------------------------------
// Layer-permutation jobs on both streams
// ----------------------------------------------------------------------------
// Cycles in which a stream waited on the decoder: the block ready for an
// a-priori beat that was not offered, or an extrinsic beat not taken
longint unsigned apri_waited = 0;
longint unsigned extr_waited = 0;

always @(posedge clk) begin
  if (rst_n && apri_tready === 1'b1 && apri_tvalid !== 1'b1) apri_waited <= apri_waited + 1;
  if (rst_n && extr_tvalid === 1'b1 && extr_tready !== 1'b1) extr_waited <= extr_waited + 1;
end

// The case must hold valid PERMUTE jobs at N = 2 and N = 4 on each stream,
// and normal stream jobs among them
function automatic void check_permute_case(ms_tb_job jobs[$]);
  int apriori[MS_MAX_LAYERS+1];
  int stream [MS_MAX_LAYERS+1];
  int normal;
  apriori = '{default: 0};
  stream  = '{default: 0};
  normal  = 0;
  foreach (jobs[i]) begin
    if (jobs[i].spec_invalid(1'b1)) continue;
    if (jobs[i].permute()) begin
      if (jobs[i].desc[MS_D_FLAG_APRIORI]) apriori[jobs[i].layers()]++;
      if (jobs[i].desc[MS_D_FLAG_STREAM]) stream[jobs[i].layers()]++;
    end else if (ms_tb_iter_scoreboard::uses_stream(jobs[i])) begin
      normal++;
    end
  end
  tb_check(apriori[2] != 0 && apriori[4] != 0 && stream[2] != 0 && stream[4] != 0 && normal != 0,
           $sformatf({"case: PERMUTE jobs with APRIORI at N = 2 and 4: %0d, %0d, with ",
                      "STREAM_OUT: %0d, %0d, normal stream jobs: %0d"},
                     apriori[2], apriori[4], stream[2], stream[4], normal));
endfunction

// Completed PERMUTE jobs: every vector counted, no bit without a
// counter-hypothesis
function automatic int permute_whole(ms_tb_job jobs[$]);
  int count;
  count = 0;
  foreach (jobs[i]) begin
    if (!jobs[i].permute() || recorded_status(jobs[i]) != MS_ST_OK) continue;
    tb_check(jobs[i].record[MS_C_VECTORS_LSB+:32] == jobs[i].vectors()
             && jobs[i].record[MS_C_MISSING_LSB+:32] == 0, $sformatf(
             "%s: PERMUTE job OK with VECTORS %0d of %0d and MISSING %0d", jobs[i].describe(),
             jobs[i].record[MS_C_VECTORS_LSB+:32], jobs[i].vectors(),
             jobs[i].record[MS_C_MISSING_LSB+:32]));
    count++;
  end
  return count;
endfunction

task automatic iter_permute();
  ms_tb_job        jobs[$];
  int              permute;
  int              whole;
  longint unsigned apri_before;
  longint unsigned extr_before;

  iter_start();
  select_jobs("", jobs);
  check_permute_case(jobs);
  permute = 0;
  foreach (jobs[i]) if (jobs[i].permute()) permute++;

  apri_before = apri_waited;
  extr_before = extr_waited;
  random_stalls_start();
  post_with_frames(jobs);
  wait_jobs(JOB_CYCLES);
  random_stalls_stop();
  $display("permute: %0d PERMUTE jobs of %0d, %0d a-priori and %0d extrinsic cycles stalled",
           permute, jobs.size(), apri_waited - apri_before, extr_waited - extr_before);
  tb_check(apri_waited > apri_before && extr_waited > extr_before, $sformatf(
           "the decoder stalled the a-priori stream for %0d cycles and the extrinsic for %0d",
           apri_waited - apri_before, extr_waited - extr_before));

  check_statuses(jobs);
  whole = permute_whole(jobs);
  tb_check(whole == permute, $sformatf("%0d of %0d PERMUTE jobs completed OK", whole, permute));
  check_frame_counts(jobs);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// PERMUTE descriptors that the validity check refuses
// ----------------------------------------------------------------------------
localparam int PERMUTE_SETTLE_CYCLES = 500;

bit              ready_watch = 1'b0;
longint unsigned ready_cycles = 0;

always @(posedge clk) begin
  if (ready_watch && apri_tready === 1'b1) ready_cycles <= ready_cycles + 1;
end

// An INVALID job with stream flags, posted alone while the decoder offers
// the frames of the job after it: one descriptor fetch of 2 beats, a record
// and nothing on either stream
task automatic permute_refused(ms_tb_job job);
  ms_tb_job        single[$];
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned apri;
  longint unsigned extr;

  reads        = memory.read_beats;
  writes       = memory.write_beats;
  apri         = frames.apri_beats;
  extr         = frames.extr_beats;
  ready_cycles = 0;
  ready_watch  = 1'b1;
  single       = {job};
  sw.post(single, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
  repeat (PERMUTE_SETTLE_CYCLES) @(posedge clk);
  ready_watch = 1'b0;

  tb_check(recorded_status(job) == MS_ST_INVALID, $sformatf(
           "%s with PERMUTE: status %s, INVALID expected", job.describe(), recorded_name(job)));
  tb_check(job.record[MS_C_VECTORS_LSB+:32] == 0 && job.record[MS_C_CLIPPED_LSB+:32] == 0
           && job.record[MS_C_MISSING_LSB+:32] == 0, $sformatf(
           "%s: INVALID with counts %0d, %0d, %0d", job.describe(),
           job.record[MS_C_VECTORS_LSB+:32], job.record[MS_C_CLIPPED_LSB+:32],
           job.record[MS_C_MISSING_LSB+:32]));
  tb_check(memory.read_beats - reads == 2 && memory.write_beats - writes == 1, $sformatf(
           "%s: %0d read beats and %0d write beats, its descriptor and record expected",
           job.describe(), memory.read_beats - reads, memory.write_beats - writes));
  tb_check(frames.apri_beats == apri && ready_cycles == 0 && frames.extr_beats == extr, $sformatf(
           {"%s: %0d a-priori beats taken, apri_tready high in %0d cycles, %0d extrinsic ",
            "beats sent"},
           job.describe(), frames.apri_beats - apri, ready_cycles, frames.extr_beats - extr));
endtask

task automatic iter_permute_valid();
  ms_tb_job refused[$];
  ms_tb_job good   [$];
  ms_tb_job mixed  [$];
  ms_tb_job all    [$];
  ms_tb_job single [$];
  int       expected;

  iter_start();
  select_jobs("bad", refused);
  select_jobs("good", good);
  select_jobs("mixed", mixed);
  tb_check(refused.size() != 0 && refused.size() == good.size(), $sformatf(
           "case: %0d refused jobs and %0d good ones", refused.size(), good.size()));
  foreach (refused[i]) begin
    tb_check(ms_tb_iter_scoreboard::permute_invalid(refused[i])
             && ms_tb_iter_scoreboard::uses_stream(refused[i]), $sformatf(
             "case: %s breaks no PERMUTE rule or uses no stream", refused[i].describe()));
  end

  // One at a time, each followed by a good job
  for (int i = 0; i < refused.size() && i < good.size(); i++) begin
    frames.plan_job(good[i]);
    permute_refused(refused[i]);
    single = {good[i]};
    sw.post(single, JOB_CYCLES);
    wait_jobs(JOB_CYCLES);
    tb_check(recorded_status(good[i]) == MS_ST_OK, $sformatf(
             "%s after an INVALID PERMUTE job: status %s", good[i].describe(),
             recorded_name(good[i])));
  end

  // Back to back, frames offered only for the valid jobs
  post_with_frames(mixed);
  wait_jobs(JOB_CYCLES);
  foreach (mixed[i]) begin
    expected = mixed[i].spec_invalid(1'b1) ? MS_ST_INVALID : MS_ST_OK;
    tb_check(recorded_status(mixed[i]) == expected, $sformatf(
             "%s posted back to back: status %s, expected %s", mixed[i].describe(),
             recorded_name(mixed[i]), ms_tb_scoreboard::status_name(expected)));
  end

  select_jobs("", all);
  void'(permute_whole(all));
  check_frame_counts(all);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic iter_test(string name);
  case (name)
    "iter_reset_alone":  iter_reset_alone();
    "iter_run":          iter_run();
    "spill_reload":      iter_spill_reload();
    "tlast_early":       iter_tlast_early();
    "frames_killed":     iter_frames_killed();
    "stream_ring":       iter_stream_ring();
    "iter_throughput":   iter_throughput();
    "iter_faults":       iter_faults();
    "iter_backpressure": iter_backpressure();
    "iter_reset":        iter_reset();
    "iter_random":       iter_random();
    "iter_permute":      iter_permute();
    "iter_refused":      iter_permute_valid();
    "iter_spill_rate":   iter_spill_rate();
    "iter_stalls":       iter_stalls();
    "iter_validity_flags": iter_validity_flags();
    default:             tb_fail($sformatf("unknown test %s", name));
  endcase
endtask
