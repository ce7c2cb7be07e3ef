// ============================================================================
// tb_iter_wide.svh : iterative jobs over up to sixteen ports
// ============================================================================

// ----------------------------------------------------------------------------
// Context and stream jobs by port count, one sample per flag of an OK job
// ----------------------------------------------------------------------------
localparam int ITER_FLAG_SPILL = 0;
localparam int ITER_FLAG_RELOAD = 1;
localparam int ITER_FLAG_APRIORI = 2;
localparam int ITER_FLAG_STREAM = 3;
localparam int ITER_FLAGS = 4;

covergroup cg_iter_ports with function sample (int flag, int ports);
  cp_flag: coverpoint flag {
    bins spill = {ITER_FLAG_SPILL};
    bins reload = {ITER_FLAG_RELOAD};
    bins apriori = {ITER_FLAG_APRIORI};
    bins stream_out = {ITER_FLAG_STREAM};
  }
  cp_ports: coverpoint ports {bins narrow = {[1 : 8]}; bins wide = {[9 : 16]};}
  x_flag_ports: cross cp_flag, cp_ports;
endgroup

cg_iter_ports iter_ports_coverage = new();
int           iter_wide_done     [ITER_FLAGS];

function automatic void sample_iter_ports(ms_tb_job job);
  int flag_bit[ITER_FLAGS] = '{
      MS_D_FLAG_SPILL,
      MS_D_FLAG_RELOAD,
      MS_D_FLAG_APRIORI,
      MS_D_FLAG_STREAM
  };
  if (recorded_status(job) != MS_ST_OK) return;
  foreach (flag_bit[k]) begin
    if (!job.desc[flag_bit[k]]) continue;
    iter_ports_coverage.sample(k, job.ports());
    if (job.ports() > MS_PART_PORTS) iter_wide_done[k]++;
  end
endfunction

function automatic void report_iter_ports();
  $display("jobs OK over 9 to 16 ports: %0d SPILL, %0d RELOAD, %0d APRIORI, %0d STREAM_OUT",
           iter_wide_done[ITER_FLAG_SPILL], iter_wide_done[ITER_FLAG_RELOAD],
           iter_wide_done[ITER_FLAG_APRIORI], iter_wide_done[ITER_FLAG_STREAM]);
endfunction

// Every job of the case has at least +min_ports ports and +min_layers layers
function automatic void check_case_ports(ms_tb_job jobs[$]);
  int least;
  int fewest_layers;
  if (!$value$plusargs("min_ports=%d", least)) least = 1;
  if (!$value$plusargs("min_layers=%d", fewest_layers)) fewest_layers = 1;
  foreach (jobs[i]) begin
    tb_check(jobs[i].ports() >= least, $sformatf(
             "case: %s has fewer than %0d ports", jobs[i].describe(), least));
    tb_check(jobs[i].layers() >= fewest_layers, $sformatf(
             "case: %s has fewer than %0d layers", jobs[i].describe(), fewest_layers));
  end
endfunction

// ----------------------------------------------------------------------------
// Spill pass and reload pass at the full rate
// ----------------------------------------------------------------------------
// Launches of the last pass of each vector, with the interval that N gives
// (4 cycles up to 4 layers, 8 above). The shared launch monitor allows 4
// cycles a pass whatever N, so the rate passes keep their own.
localparam real LAYERS_RATE_TOLERANCE = 0.0005;

bit              layers_watch = 1'b0;
int              layers_interval = VECTOR_INTERVAL;
longint unsigned layers_launches = 0;
longint unsigned layers_first = 0;
longint unsigned layers_last = 0;
longint unsigned layers_longest = 0;
longint unsigned layers_shortest = 0;
longint unsigned layers_over = 0;

always @(posedge clk) begin
  longint unsigned gap;
  if (rst_n && layers_watch && `TB_LAUNCH_SCOPE.rot_vec_valid === 1'b1
      && `TB_LAUNCH_SCOPE.rot_vec_marker === 1'b0
      && `TB_LAUNCH_SCOPE.rot_vec_pass_last === 1'b1) begin
    if (layers_launches == 0) begin
      layers_first = cycle;
    end else begin
      gap = cycle - layers_last;
      if (gap > layers_longest) layers_longest = gap;
      if (layers_launches == 1 || gap < layers_shortest) layers_shortest = gap;
      if (gap > longint'(layers_interval)) begin
        layers_over++;
        if (layers_over <= 5) begin
          $display("[%0t] launch interval of %0d cycles after vector %0d, %0d allowed", $time,
                   gap, layers_launches, layers_interval);
        end
      end
    end
    layers_last = cycle;
    layers_launches++;
  end
end

// One interval for the whole pass, so its jobs must all lie on one side of
// 4 layers
function automatic int pass_interval(ms_tb_job jobs[$]);
  int wide;
  wide = 0;
  foreach (jobs[i]) if (jobs[i].layers() > 4) wide++;
  tb_check(wide == 0 || wide == jobs.size(), $sformatf(
           "case: %0d of the %0d jobs of a rate pass have more than 4 layers", wide,
           jobs.size()));
  return wide != 0 ? MS_VECTOR_CYCLES8 : MS_VECTOR_CYCLES;
endfunction

task automatic measure_layers_pass(string name, ms_tb_job jobs[$]);
  longint unsigned vectors;
  real             mean;

  vectors = 0;
  foreach (jobs[i]) vectors += longint'(jobs[i].vectors());
  layers_interval = pass_interval(jobs);
  layers_launches = 0;
  layers_longest  = 0;
  layers_shortest = 0;
  layers_over     = 0;
  layers_watch    = 1'b1;
  post_with_frames(jobs);
  wait_jobs(JOB_CYCLES);
  layers_watch = 1'b0;

  mean = layers_launches > 1 ? real'(layers_last - layers_first) / real'(layers_launches - 1)
                             : 0.0;
  $display("%s", $sformatf({"throughput %s: %0d vectors launched, intervals %0d to %0d cycles, ",
                            "%0.3f cycles per vector, %0d expected"}, name, layers_launches,
                           layers_shortest, layers_longest, mean, layers_interval));
  tb_check(layers_launches == vectors, $sformatf(
           "%s: %0d vectors launched, the jobs hold %0d", name, layers_launches, vectors));
  tb_check(layers_over == 0, $sformatf(
           "%s: %0d launch intervals above %0d cycles", name, layers_over, layers_interval));
  tb_check(mean > real'(layers_interval) - LAYERS_RATE_TOLERANCE
           && mean < real'(layers_interval) + LAYERS_RATE_TOLERANCE, $sformatf(
           "%s: %0.3f cycles per vector, %0d expected", name, mean, layers_interval));
endtask

// Every byte of the spilled context against the model's image of the job
function automatic void check_context_image(ms_tb_job job);
  longint unsigned base;
  int              bytes;
  int              differ;
  int              unwritten;
  base      = context_of(job);
  bytes     = context_tile_bytes(job.layers()) * job.rb_count();
  differ    = 0;
  unwritten = 0;
  for (int i = 0; i < bytes; i++) begin
    if (!memory.written.exists(base + i)) unwritten++;
    else if (memory.data[base+i] != 8'(ms_model_mem_read(base + i))) differ++;
  end
  $display("context %s: %0d bytes at %010h, %0d differ from the model, %0d never written",
           job.describe(), bytes, base, differ, unwritten);
  tb_check(differ == 0 && unwritten == 0, $sformatf(
           "%s: %0d context bytes differ from the model's image and %0d were never written",
           job.describe(), differ, unwritten));
endfunction

// The y' records by their layout alone: level l of a vector is a 20-bit value
// sign-extended in word l, and the words of levels 2N and above are zero
function automatic void check_yrec_words(ms_tb_job job);
  longint unsigned record;
  bit       [31:0] word;
  int              words;
  int              bad;
  int              first;
  words = context_yrec_bytes(job.layers()) / 4;
  bad   = 0;
  first = -1;
  for (int j = 0; j < job.rb_count(); j++) begin
    for (int v = 0; v < MS_TILE_VECTORS; v++) begin
      record = context_of(job) + longint'(context_tile_bytes(job.layers())) * j
               + longint'(context_yrec_offset(job.layers()) + context_yrec_bytes(job.layers()) * v);
      for (int l = 0; l < words; l++) begin
        for (int b = 0; b < 4; b++) word[8*b+:8] = memory.data[record+4*l+b];
        if (l < 2 * job.layers() ? word[31:19] == '0 || word[31:19] == '1 : word == '0) continue;
        bad++;
        if (first < 0) first = (j * MS_TILE_VECTORS + v) * words + l;
      end
    end
  end
  $display("context %s: %0d y' words of %0d per record, %0d out of their format", job.describe(),
           words, 2 * job.layers(), bad);
  tb_check(bad == 0, $sformatf(
           "%s: %0d y' words are not a sign-extended level or zero above level 2N, the first is word %0d",
           job.describe(), bad, first));
endfunction

task automatic iter_spill_rate();
  ms_tb_job spills [$];
  ms_tb_job reloads[$];
  ms_tb_job all    [$];
  int       paired;

  iter_start();
  select_jobs("spill", spills);
  select_jobs("reload", reloads);
  select_jobs("", all);
  check_case_ports(all);
  tb_check(spills.size() != 0 && reloads.size() != 0, $sformatf(
           "case: %0d spill jobs and %0d reload jobs", spills.size(), reloads.size()));

  measure_layers_pass("spill pass", spills);
  foreach (spills[i]) begin
    check_context_image(spills[i]);
    check_yrec_words(spills[i]);
  end
  measure_layers_pass("reload pass", reloads);

  // A reload with the spill's search must give the spill's LLRs
  paired = 0;
  foreach (reloads[i]) begin
    foreach (spills[j]) begin
      if (context_of(spills[j]) == context_of(reloads[i])
          && !ms_tb_iter_scoreboard::uses_stream(reloads[i])
          && reloads[i].word(2) == spills[j].word(2) && reloads[i].word(3) == spills[j].word(3)
          && reloads[i].clip() == spills[j].clip()) begin
        check_same_llrs(spills[j], reloads[i]);
        paired++;
      end
    end
  end
  tb_check(paired != 0, "case: no reload repeats the search of its spill");

  report_iter_ports();
  check_statuses(all);
  check_frame_counts(all);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Stream jobs under decoder stalls
// ----------------------------------------------------------------------------
// Every extrinsic frame has 21 N Q beats, one per RB of each STREAM_OUT job
// in posting order. The model's frames are not used, so a frame length that
// the model and the block got wrong alike still fails.
function automatic void check_frame_lengths(ms_tb_job jobs[$]);
  int expected[$];
  int lengths [int];
  int wrong;
  int first;

  foreach (jobs[i]) begin
    if (!jobs[i].desc[MS_D_FLAG_STREAM] || jobs[i].spec_invalid(1'b1)) continue;
    repeat (jobs[i].rb_count()) expected.push_back(ms_tb_frames::frame_beats(jobs[i]));
  end
  wrong = 0;
  first = -1;
  foreach (expected[k]) begin
    if (k < frames.extr_frame_beats.size() && frames.extr_frame_beats[k] == expected[k]) continue;
    wrong++;
    if (first < 0) first = k;
  end
  foreach (frames.extr_frame_beats[k]) begin
    if (lengths.exists(frames.extr_frame_beats[k])) lengths[frames.extr_frame_beats[k]]++;
    else lengths[frames.extr_frame_beats[k]] = 1;
  end
  foreach (lengths[beats]) $display("extrinsic frames of %0d beats: %0d", beats, lengths[beats]);

  tb_check(frames.extr_frame_beats.size() == expected.size(), $sformatf(
           "%0d extrinsic frames ended with TLAST, the STREAM_OUT jobs own %0d",
           frames.extr_frame_beats.size(), expected.size()));
  tb_check(wrong == 0, $sformatf(
           "%0d extrinsic frames differ from 21 N Q beats, the first is frame %0d of %0d beats",
           wrong, first,
           first >= 0 && first < frames.extr_frame_beats.size() ? frames.extr_frame_beats[first] : 0));
endfunction

task automatic iter_stalls();
  ms_tb_job        jobs[$];
  longint unsigned apri_before;
  longint unsigned extr_before;

  iter_start();
  select_jobs("", jobs);
  check_case_ports(jobs);
  apri_before = apri_waited;
  extr_before = extr_waited;
  post_with_frames(jobs);
  wait_jobs(JOB_CYCLES);
  $display("stalls: %0d jobs, %0d a-priori and %0d extrinsic cycles stalled", jobs.size(),
           apri_waited - apri_before, extr_waited - extr_before);
  tb_check(apri_waited > apri_before && extr_waited > extr_before, $sformatf(
           "the decoder stalled the a-priori stream for %0d cycles and the extrinsic for %0d",
           apri_waited - apri_before, extr_waited - extr_before));
  report_iter_ports();
  check_statuses(jobs);
  check_frame_counts(jobs);
  check_frame_lengths(jobs);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Descriptor check of the iterative build beyond 8 ports and 4 layers
// ----------------------------------------------------------------------------
localparam int WIDE_PORTS = 0;
localparam int WIDE_LAYERS = 1;
localparam int WIDE_PERMUTE = 2;
localparam int WIDE_RING = 3;
localparam int WIDE_KINDS = 4;

function automatic int wide_kind(ms_tb_job job);
  if (job.permute()) return WIDE_PERMUTE;
  if (job.layers() > 4) return WIDE_LAYERS;
  if (ms_tb_iter_scoreboard::uses_stream(job) && job.ring != 0) return WIDE_RING;
  return WIDE_PORTS;
endfunction

function automatic int wide_flags(ms_tb_job job);
  return {job.desc[MS_D_FLAG_STREAM], job.desc[MS_D_FLAG_APRIORI], job.desc[MS_D_FLAG_RELOAD],
          job.desc[MS_D_FLAG_SPILL]};
endfunction

covergroup cg_iter_validity with function sample (int kind, int flags, int status);
  cp_kind: coverpoint kind {
    bins ports = {WIDE_PORTS};
    bins layers = {WIDE_LAYERS};
    bins permute = {WIDE_PERMUTE};
    bins ring = {WIDE_RING};
  }
  cp_flags: coverpoint flags {
    bins spill = {1}; bins reload = {2}; bins apriori = {4}; bins stream_out = {8};
    bins both = {12};
  }
  cp_status: coverpoint status {bins ok = {MS_ST_OK}; bins invalid = {MS_ST_INVALID};}
  x_kind_status: cross cp_kind, cp_status;
  x_flags_status: cross cp_flags, cp_status;
endgroup

cg_iter_validity iter_validity_coverage = new();

// One job alone. A refused job reads its descriptor, writes its record and
// moves nothing on either stream.
task automatic wide_alone(ms_tb_job job, output int status);
  ms_tb_job        single[$];
  longint unsigned reads;
  longint unsigned writes;
  longint unsigned apri;
  longint unsigned extr;
  bit              refused;

  refused      = job.spec_invalid(1'b1);
  reads        = memory.read_beats;
  writes       = memory.write_beats;
  apri         = frames.apri_beats;
  extr         = frames.extr_beats;
  ready_cycles = 0;
  ready_watch  = refused;
  single       = {job};
  post_with_frames(single);
  wait_jobs(JOB_CYCLES);
  if (refused) repeat (PERMUTE_SETTLE_CYCLES) @(posedge clk);
  ready_watch = 1'b0;
  status      = recorded_status(job);

  tb_check(status == (refused ? MS_ST_INVALID : MS_ST_OK), $sformatf(
           "%s with word 1 %08h: status %s, %s expected", job.describe(), job.word(1),
           recorded_name(job), refused ? "INVALID" : "OK"));
  if (refused) begin
    tb_check(memory.read_beats - reads == 2 && memory.write_beats - writes == 1, $sformatf(
             "%s: %0d read beats and %0d write beats, its descriptor and record expected",
             job.describe(), memory.read_beats - reads, memory.write_beats - writes));
    tb_check(frames.apri_beats == apri && ready_cycles == 0 && frames.extr_beats == extr,
             $sformatf({"%s: %0d a-priori beats taken, apri_tready high in %0d cycles, ",
                        "%0d extrinsic beats sent"}, job.describe(), frames.apri_beats - apri,
                       ready_cycles, frames.extr_beats - extr));
  end
  if (status == MS_ST_OK && job.desc[MS_D_FLAG_SPILL]) check_yrec_words(job);
  iter_validity_coverage.sample(wide_kind(job), wide_flags(job), status);
endtask

// Flags of the jobs above 4 layers that completed OK, and PERMUTE jobs above
// 4 layers that were refused
int layer_flags[ITER_FLAGS];
int permute_layers;

function automatic void count_layer_flags(ms_tb_job job, int status);
  int flag_bit[ITER_FLAGS] = '{
      MS_D_FLAG_SPILL,
      MS_D_FLAG_RELOAD,
      MS_D_FLAG_APRIORI,
      MS_D_FLAG_STREAM
  };
  if (job.layers() <= 4 || job.layers() > MS_MAX_LAYERS) return;
  if (job.permute()) begin
    if (status == MS_ST_INVALID) permute_layers++;
    return;
  end
  if (status != MS_ST_OK) return;
  foreach (flag_bit[k]) if (job.desc[flag_bit[k]]) layer_flags[k]++;
endfunction

task automatic iter_validity_flags();
  ms_tb_job probes[$];
  ms_tb_job good  [$];
  ms_tb_job mixed [$];
  ms_tb_job posted[$];
  ms_tb_job single[$];
  int       taken [WIDE_KINDS];
  int       refused[WIDE_KINDS];
  int       status;
  int       expected;

  iter_start();
  select_jobs("probe", probes);
  select_jobs("good", good);
  select_jobs("mixed", mixed);
  tb_check(probes.size() != 0 && good.size() != 0, $sformatf(
           "case: %0d probe jobs and %0d good ones", probes.size(), good.size()));
  taken          = '{default: 0};
  refused        = '{default: 0};
  layer_flags    = '{default: 0};
  permute_layers = 0;

  // Each probe alone, every fourth followed by a good job
  foreach (probes[i]) begin
    wide_alone(probes[i], status);
    posted.push_back(probes[i]);
    if (status == MS_ST_OK) taken[wide_kind(probes[i])]++;
    else refused[wide_kind(probes[i])]++;
    count_layer_flags(probes[i], status);
    if (i % 4 == 3 && i / 4 < good.size()) begin
      single = {good[i/4]};
      posted.push_back(good[i/4]);
      post_with_frames(single);
      wait_jobs(JOB_CYCLES);
      tb_check(recorded_status(single[0]) == MS_ST_OK, $sformatf(
               "%s after a probe: status %s", single[0].describe(), recorded_name(single[0])));
    end
  end

  // Back to back, frames offered only for the valid jobs
  post_with_frames(mixed);
  wait_jobs(JOB_CYCLES);
  foreach (mixed[i]) begin
    posted.push_back(mixed[i]);
    expected = mixed[i].spec_invalid(1'b1) ? MS_ST_INVALID : MS_ST_OK;
    tb_check(recorded_status(mixed[i]) == expected, $sformatf(
             "%s posted back to back: status %s, expected %s", mixed[i].describe(),
             recorded_name(mixed[i]), ms_tb_scoreboard::status_name(expected)));
    iter_validity_coverage.sample(wide_kind(mixed[i]), wide_flags(mixed[i]),
                                  recorded_status(mixed[i]));
    count_layer_flags(mixed[i], recorded_status(mixed[i]));
  end

  $display("validity at %0d layers and %0d ports: ports above 8 %0d taken %0d refused",
           MS_JOB_MAX_LAYERS, MS_JOB_MAX_PORTS, taken[WIDE_PORTS], refused[WIDE_PORTS]);
  $display("validity: layers above 4 %0d taken %0d refused", taken[WIDE_LAYERS],
           refused[WIDE_LAYERS]);
  $display("validity: PERMUTE %0d taken %0d refused, stream flags off ring 0 %0d refused",
           taken[WIDE_PERMUTE], refused[WIDE_PERMUTE], refused[WIDE_RING]);
  tb_check(taken[WIDE_PORTS] + refused[WIDE_PORTS] != 0 && refused[WIDE_PERMUTE] != 0
           && refused[WIDE_RING] != 0, "case: a kind of probe is missing");
  tb_check(MS_JOB_MAX_LAYERS > 4 || refused[WIDE_LAYERS] != 0,
           "case: no probe above 4 layers");

  // Above 4 layers every flag of this build is taken and PERMUTE is refused
  $display("%s", $sformatf({"validity: above 4 layers OK with SPILL %0d, RELOAD %0d, ",
                            "APRIORI %0d, STREAM_OUT %0d, PERMUTE refused %0d"},
                           layer_flags[ITER_FLAG_SPILL], layer_flags[ITER_FLAG_RELOAD],
                           layer_flags[ITER_FLAG_APRIORI], layer_flags[ITER_FLAG_STREAM],
                           permute_layers));
  tb_check(permute_layers != 0, "case: no PERMUTE job above 4 layers was refused");
  if (MS_JOB_MAX_LAYERS > 4) begin
    foreach (layer_flags[k]) begin
      tb_check(layer_flags[k] != 0, $sformatf(
               "no job above 4 layers completed OK with flag %0d (SPILL, RELOAD, APRIORI, STREAM_OUT)",
               k));
    end
  end

  check_frame_counts(posted);
  closing_checks(0);
endtask
