// ============================================================================
// tb_descriptor.svh : descriptor fields and validity of this release
// ============================================================================

// Descriptor cases of the validity test, one cover bin each
localparam int DESC_N_WIDE = 0;
localparam int DESC_N_ROUND = 1;
localparam int DESC_M_WIDE = 2;
localparam int DESC_M_HIGH_BELOW_N = 3;
localparam int DESC_M_BELOW_N = 4;
localparam int DESC_M_SIXTEEN = 5;
localparam int DESC_M_NEW = 6;
localparam int DESC_PERMUTE_M_WIDE = 7;
localparam int DESC_SPAN_HIGH = 8;
localparam int DESC_RELEASE_1_1 = 9;
localparam int DESC_OTHER = 10;
localparam int DESC_KINDS = 11;

// Ports of release 1.1
localparam int DESC_OLD_PORTS = 8;

localparam longint unsigned DESC_SETTLE_CYCLES = 200;

// The case of a descriptor by its fields alone, so that it does not change
// with the limits of the build. M above 16 whose bits 7:4 lie below N is
// below N when bit 10 is ignored.
function automatic int descriptor_kind(ms_tb_job job);
  int n;
  int m;
  n = job.layers();
  m = job.ports();
  if (n > MS_MAX_LAYERS) return DESC_N_WIDE;
  if (n > MS_HALF_LAYERS) return DESC_N_ROUND;
  if (n == 0) return DESC_OTHER;
  if (job.permute() && m > PERMUTE_MAX_PORTS) return DESC_PERMUTE_M_WIDE;
  if (m > MS_MAX_PORTS) return m % MS_MAX_PORTS < n ? DESC_M_HIGH_BELOW_N : DESC_M_WIDE;
  if (m == MS_MAX_PORTS) return DESC_M_SIXTEEN;
  if (m > DESC_OLD_PORTS) return DESC_M_NEW;
  if (m < n) return DESC_M_BELOW_N;
  if (job.spec_invalid(ITERATIVE)) return DESC_OTHER;
  if (job.word(14) != 0 && job.word(15) != 0) return DESC_SPAN_HIGH;
  if (job.role == "release_1_1" && job.new_fields_zero()) return DESC_RELEASE_1_1;
  return DESC_OTHER;
endfunction

covergroup cg_descriptor with function sample (int kind, int status);
  cp_kind: coverpoint kind {
    bins n_wide = {DESC_N_WIDE};
    bins n_round = {DESC_N_ROUND};
    bins m_wide = {DESC_M_WIDE};
    bins m_high_below_n = {DESC_M_HIGH_BELOW_N};
    bins m_below_n = {DESC_M_BELOW_N};
    bins m_sixteen = {DESC_M_SIXTEEN};
    bins m_new = {DESC_M_NEW};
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
// Role bad is refused at every limit that the descriptor format allows, and
// role limit only by the limits of this build. Both run before the good jobs
// that are left over, and each refused job is followed by one good job.
task automatic test_validity();
  ms_tb_job refused   [$];
  ms_tb_job limited   [$];
  ms_tb_job good      [$];
  ms_tb_job mixed     [$];
  ms_tb_job old       [$];
  int       expected;
  int       next_good;
  int       accepted;
  int       held_back;

  select_jobs("bad", refused);
  select_jobs("limit", limited);
  select_jobs("good", good);
  select_jobs("mixed", mixed);
  select_jobs("release_1_1", old);
  tb_check(
      refused.size() != 0 && limited.size() != 0 && good.size() >= refused.size() + limited.size(),
      $sformatf(
      "case: %0d refused jobs and %0d limited ones, %0d good ones",
      refused.size(),
      limited.size(),
      good.size()
      ));
  foreach (refused[i]) begin
    tb_check(refused[i].spec_invalid(ITERATIVE) && refused[i].spec_invalid(
             ITERATIVE, MS_MAX_LAYERS, MS_MAX_PORTS), $sformatf(
             "case: %s is valid at some limit", refused[i].describe()));
  end
  foreach (limited[i]) begin
    tb_check(!limited[i].spec_invalid(ITERATIVE, MS_MAX_LAYERS, MS_MAX_PORTS), $sformatf(
             "case: %s breaks a rule besides the limits", limited[i].describe()));
  end
  foreach (good[i]) begin
    tb_check(!good[i].spec_invalid(ITERATIVE), $sformatf(
             "case: %s breaks a rule", good[i].describe()));
  end
  foreach (old[i]) begin
    tb_check(old[i].new_fields_zero(), $sformatf(
             "case: %s sets a field that release 1.1 reserved", old[i].describe()));
  end
  $display("validity: limits of the descriptor check N 1 to %0d, M from N to %0d",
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
  accepted  = 0;
  held_back = 0;
  foreach (limited[i]) begin
    if (limited[i].spec_invalid(ITERATIVE)) begin
      refuse_alone(limited[i]);
      run_alone(good[next_good++]);
      held_back++;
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
    sample_descriptor(mixed[i]);
  end

  $display(
      "validity: N 9 to 15 %0d, N 5 to 8 %0d, M 17 to 31 %0d, of them with bits 7:4 below N %0d",
      descriptor_hits[DESC_N_WIDE], descriptor_hits[DESC_N_ROUND],
      descriptor_hits[DESC_M_WIDE] + descriptor_hits[DESC_M_HIGH_BELOW_N],
      descriptor_hits[DESC_M_HIGH_BELOW_N]);
  $display("validity: M below N %0d, M 16 %0d, M 9 to 15 %0d, PERMUTE M above 8 %0d",
           descriptor_hits[DESC_M_BELOW_N], descriptor_hits[DESC_M_SIXTEEN],
           descriptor_hits[DESC_M_NEW], descriptor_hits[DESC_PERMUTE_M_WIDE]);
  $display("validity: %0d jobs beyond release 1.1 accepted by the limits, %0d refused by them",
           accepted, held_back);
  $display("validity: words 14 and 15 set %0d, release 1.1 descriptors %0d, coverage %0.1f%%",
           descriptor_hits[DESC_SPAN_HIGH], descriptor_hits[DESC_RELEASE_1_1],
           descriptor_coverage.get_coverage());
  for (int kind = 0; kind < DESC_OTHER; kind++) begin
    tb_check(descriptor_hits[kind] != 0, $sformatf("validity: descriptor case %0d never ran", kind
             ));
  end
  closing_checks(0);
endtask
