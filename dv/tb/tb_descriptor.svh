// ============================================================================
// tb_descriptor.svh : descriptor fields and validity of this release
// ============================================================================

// Descriptor cases of the validity test, one cover bin each
localparam int DESC_N_WIDE = 0;
localparam int DESC_M_WIDE = 1;
localparam int DESC_M_BELOW_N = 2;
localparam int DESC_M_SIXTEEN = 3;
localparam int DESC_PERMUTE_M_WIDE = 4;
localparam int DESC_SPAN_HIGH = 5;
localparam int DESC_RELEASE_1_1 = 6;
localparam int DESC_OTHER = 7;
localparam int DESC_KINDS = 8;

localparam longint unsigned DESC_SETTLE_CYCLES = 200;

function automatic int descriptor_kind(ms_tb_job job);
  ms_tb_reason_e reason;
  reason = job.invalid_reason(ITERATIVE);
  if (reason == REASON_N_RANGE && job.layers() > MS_MAX_LAYERS) return DESC_N_WIDE;
  if (reason == REASON_M_RANGE && job.permute()) return DESC_PERMUTE_M_WIDE;
  if (reason == REASON_M_RANGE && job.ports() == MS_MAX_PORTS) return DESC_M_SIXTEEN;
  if (reason == REASON_M_RANGE && job.ports() > MS_MAX_PORTS) return DESC_M_WIDE;
  if (reason == REASON_M_BELOW_N) return DESC_M_BELOW_N;
  if (reason == REASON_NONE && job.word(14) != 0 && job.word(15) != 0) return DESC_SPAN_HIGH;
  if (reason == REASON_NONE && job.role == "release_1_1" && job.new_fields_zero()) begin
    return DESC_RELEASE_1_1;
  end
  return DESC_OTHER;
endfunction

covergroup cg_descriptor with function sample (int kind, int status);
  cp_kind: coverpoint kind {
    bins n_wide = {DESC_N_WIDE};
    bins m_wide = {DESC_M_WIDE};
    bins m_below_n = {DESC_M_BELOW_N};
    bins m_sixteen = {DESC_M_SIXTEEN};
    bins permute_m_wide = {DESC_PERMUTE_M_WIDE};
    bins span_high = {DESC_SPAN_HIGH};
    bins release_1_1 = {DESC_RELEASE_1_1};
  }
  cp_status: coverpoint status {bins ok = {MS_ST_OK}; bins invalid = {MS_ST_INVALID};}
endgroup

cg_descriptor descriptor_coverage = new();
int descriptor_hits[DESC_KINDS];

function automatic void sample_descriptor(ms_tb_job job);
  int kind;
  kind = descriptor_kind(job);
  descriptor_coverage.sample(kind, status_of(job));
  descriptor_hits[kind]++;
endfunction

// ----------------------------------------------------------------------------
// One INVALID job alone: its descriptor fetch and its record, nothing else
// ----------------------------------------------------------------------------
task automatic refuse_alone(ms_tb_job job);
  ms_tb_job        single [$];
  longint unsigned reads;
  longint unsigned writes;

  reads  = memory.read_beats;
  writes = memory.write_beats;
  single = {job};
  sw.post(single, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
  repeat (DESC_SETTLE_CYCLES) @(posedge clk);

  tb_check(job.state == JOB_DONE && status_of(job) == MS_ST_INVALID, $sformatf(
           "%s with word 1 %08h: status %s, INVALID expected",
           job.describe(),
           job.word(
               1
           ),
           ms_tb_scoreboard::status_name(
               status_of(job)
           )
           ));
  tb_check(
      job.record[MS_C_VECTORS_LSB+:32] == 0 && job.record[MS_C_CLIPPED_LSB+:32] == 0
           && job.record[MS_C_MISSING_LSB+:32] == 0,
      $sformatf(
      "%s: INVALID with counts %0d, %0d, %0d",
      job.describe(),
      job.record[MS_C_VECTORS_LSB+:32],
      job.record[MS_C_CLIPPED_LSB+:32],
      job.record[MS_C_MISSING_LSB+:32]
      ));
  tb_check(memory.read_beats - reads == 2 && memory.write_beats - writes == 1, $sformatf(
           "%s: %0d read beats and %0d write beats, its descriptor and record expected",
           job.describe(),
           memory.read_beats - reads,
           memory.write_beats - writes
           ));
  sample_descriptor(job);
endtask

task automatic run_alone(ms_tb_job job);
  ms_tb_job single[$];
  single = {job};
  sw.post(single, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
  tb_check(job.state == JOB_DONE && status_of(job) == MS_ST_OK, $sformatf(
           "%s with word 1 %08h: status %s, OK expected",
           job.describe(),
           job.word(
               1
           ),
           ms_tb_scoreboard::status_name(
               status_of(job)
           )
           ));
  sample_descriptor(job);
endtask

// ----------------------------------------------------------------------------
// Validity: each refused descriptor alone and followed by a good job, then
// refused and good jobs back to back
// ----------------------------------------------------------------------------
task automatic test_validity();
  ms_tb_job refused  [$];
  ms_tb_job good     [$];
  ms_tb_job mixed    [$];
  ms_tb_job old      [$];
  int       expected;

  select_jobs("bad", refused);
  select_jobs("good", good);
  select_jobs("mixed", mixed);
  select_jobs("release_1_1", old);
  tb_check(refused.size() != 0 && refused.size() == good.size(), $sformatf(
           "case: %0d refused jobs and %0d good ones", refused.size(), good.size()));
  foreach (refused[i]) begin
    tb_check(refused[i].spec_invalid(ITERATIVE), $sformatf(
             "case: %s breaks no rule", refused[i].describe()));
  end
  foreach (good[i]) begin
    tb_check(!good[i].spec_invalid(ITERATIVE), $sformatf(
             "case: %s breaks a rule", good[i].describe()));
  end
  foreach (old[i]) begin
    tb_check(old[i].new_fields_zero(), $sformatf(
             "case: %s sets a field that release 1.1 reserved", old[i].describe()));
  end

  setup_rings();
  fork
    sw.service_loop();
  join_none

  for (int i = 0; i < refused.size() && i < good.size(); i++) begin
    refuse_alone(refused[i]);
    run_alone(good[i]);
  end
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
    sample_descriptor(mixed[i]);
  end

  $display(
      "validity: N 9 to 15 %0d, M 17 to 31 %0d, M below N %0d, M 16 %0d, PERMUTE M above 8 %0d",
      descriptor_hits[DESC_N_WIDE], descriptor_hits[DESC_M_WIDE], descriptor_hits[DESC_M_BELOW_N],
      descriptor_hits[DESC_M_SIXTEEN], descriptor_hits[DESC_PERMUTE_M_WIDE]);
  $display("validity: words 14 and 15 set %0d, release 1.1 descriptors %0d, coverage %0.1f%%",
           descriptor_hits[DESC_SPAN_HIGH], descriptor_hits[DESC_RELEASE_1_1],
           descriptor_coverage.get_coverage());
  for (int kind = 0; kind < DESC_OTHER; kind++) begin
    tb_check(descriptor_hits[kind] != 0, $sformatf("validity: descriptor case %0d never ran", kind
             ));
  end
  closing_checks(0);
endtask
