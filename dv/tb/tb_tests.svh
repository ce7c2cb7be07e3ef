// ============================================================================
// tb_tests.svh : test sequences of the top-level testbench
// ============================================================================

localparam longint unsigned JOB_CYCLES = 400_000;
localparam longint unsigned EVENT_CYCLES = 100_000;

// ----------------------------------------------------------------------------
// Every job of the case, posted ring by ring, then the end-of-test checks
// ----------------------------------------------------------------------------
task automatic run_case_jobs(string role);
  ms_tb_job jobs[$];
  select_jobs(role, jobs);
  sw.post(jobs, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
endtask

task automatic closing_checks(int extra_errors);
  if ($test$plusargs("none_invalid")) check_none_invalid();
  sw.pause();
  check_rings_idle();
  check_error_log(extra_errors);
  check_interrupts_quiet();
endtask

// With +all_ok every job of the case must complete OK, so a case of jobs
// that the descriptor check of the build refuses fails instead of passing
// on INVALID records
task automatic check_all_ok();
  int ok;
  ok = 0;
  foreach (tc.jobs[i]) begin
    tb_check(tc.jobs[i].state == JOB_DONE && status_of(tc.jobs[i]) == MS_ST_OK, $sformatf(
             "%s: status %s, every job of the case must complete OK (limits %0d layers, %0d ports)",
             tc.jobs[i].describe(),
             ms_tb_scoreboard::status_name(
                 status_of(tc.jobs[i])
             ),
             MS_JOB_MAX_LAYERS,
             MS_JOB_MAX_PORTS
             ));
    if (tc.jobs[i].state == JOB_DONE && status_of(tc.jobs[i]) == MS_ST_OK) ok++;
  end
  $display("all ok: %0d of %0d jobs completed OK", ok, tc.jobs.size());
endtask

task automatic test_run();
  setup_rings();
  fork
    sw.service_loop();
  join_none
  run_case_jobs("");
  if ($test$plusargs("all_ok")) check_all_ok();
  if ($test$plusargs("llr_count")) check_vector_llrs();
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// One vector every 4 cycles across every tile and job switch
// ----------------------------------------------------------------------------
task automatic test_throughput();
  longint unsigned vectors;
  real             mean;

  vectors = 0;
  foreach (tc.jobs[i]) vectors += longint'(tc.jobs[i].vectors());
  launch_interval = case_interval();
  launch_watch    = 1'b1;
  test_run();
  launch_watch = 1'b0;

  mean = launch_count > 1 ? real'(launch_last - launch_first) / real'(launch_count - 1) : 0.0;
  $display("throughput: %0d vectors launched, largest interval %0d cycles, %0.3f cycles per vector",
           launch_count, launch_max, mean);
  tb_check(launch_count == vectors, $sformatf(
           "%0d vectors launched, the jobs hold %0d", launch_count, vectors));
  tb_check(launch_over == 0, $sformatf(
           "%0d launch intervals above %0d cycles", launch_over, launch_interval));
  if (launch_interval != VECTOR_INTERVAL) check_joined_rate(mean);

  // With +reordered the memory must also have returned reads out of order
  // across IDs and interleaved beat by beat
  $display("throughput: %0d reads overtook an older one, %0d beats switched bursts",
           u_axi.rd_overtaken, u_axi.rd_switches);
  if ($test$plusargs("reordered")) begin
    tb_check(u_axi.rd_overtaken != 0 && u_axi.rd_switches != 0, $sformatf(
             "%0d reads out of order and %0d burst switches, both expected",
             u_axi.rd_overtaken,
             u_axi.rd_switches
             ));
  end
endtask

// ----------------------------------------------------------------------------
// Registers: reset values, error responses, W1C and the lock rule
// ----------------------------------------------------------------------------
task automatic check_reset_values();
  apb.read_expect(MS_REG_ID, MS_ID_VALUE);
  apb.read_expect(MS_REG_BUILD, {15'd0, 1'b0, MS_VERSION}, 32'h0001_FFFF);
  apb.read_expect(MS_REG_IRQ_STATUS, 0);
  apb.read_expect(MS_REG_IRQ_ENABLE, 0);
  apb.read_expect(MS_REG_ERR_INFO, 0);
  apb.read_expect(MS_REG_ERR_ADDR_LO, 0);
  apb.read_expect(MS_REG_ERR_ADDR_HI, 0);
  apb.read_expect(MS_REG_ERR_CLEAR, 0);
  for (int r = 0; r < MS_RINGS; r++) begin
    for (int offset = 0; offset <= MS_RR_STATUS; offset += 4) begin
      apb.read_expect(ms_tb_software::ring_reg(r, 6'(offset)), 0);
    end
  end
  for (int s = 0; s < MS_SLOTS; s++) begin
    for (int offset = 0; offset <= MS_SR_INDEX; offset += 4) begin
      apb.read_expect(MS_REG_SLOT0 + MS_REG_SLOT_STRIDE * 12'(s) + 12'(offset), 0);
    end
  end
endtask

task automatic check_unmapped();
  bit [11:0] holes [$];
  bit [31:0] value;
  holes = '{
      12'h008,
      12'h00C,
      12'h018,
      12'h01C,
      12'h030,
      12'h0FC,
      12'h200,
      12'h3FC,
      12'h600,
      12'hFFC
  };
  for (int r = 0; r < MS_RINGS; r++) begin
    holes.push_back(ms_tb_software::ring_reg(r, 6'h28));
    holes.push_back(ms_tb_software::ring_reg(r, 6'h3C));
  end
  for (int s = 0; s < MS_SLOTS; s++) begin
    holes.push_back(MS_REG_SLOT0 + MS_REG_SLOT_STRIDE * 12'(s) + 12'h048);
    holes.push_back(MS_REG_SLOT0 + MS_REG_SLOT_STRIDE * 12'(s) + 12'h07C);
  end
  foreach (holes[i]) begin
    apb.read(holes[i], value, 1'b1);
    apb.write(holes[i], 32'hFFFF_FFFF, 1'b1);
  end
endtask

task automatic check_read_only();
  bit [11:0] fixed[$];
  fixed = '{MS_REG_ID, MS_REG_BUILD, MS_REG_ERR_INFO, MS_REG_ERR_ADDR_LO, MS_REG_ERR_ADDR_HI};
  for (int r = 0; r < MS_RINGS; r++) begin
    fixed.push_back(ms_tb_software::ring_reg(r, MS_RR_FETCH));
    fixed.push_back(ms_tb_software::ring_reg(r, MS_RR_DONE));
    fixed.push_back(ms_tb_software::ring_reg(r, MS_RR_STATUS));
  end
  for (int s = 0; s < MS_SLOTS; s++) begin
    fixed.push_back(MS_REG_SLOT0 + MS_REG_SLOT_STRIDE * 12'(s));
    fixed.push_back(MS_REG_SLOT0 + MS_REG_SLOT_STRIDE * 12'(s) + 12'(MS_SR_STATUS));
    fixed.push_back(MS_REG_SLOT0 + MS_REG_SLOT_STRIDE * 12'(s) + 12'(MS_SR_INDEX));
  end
  foreach (fixed[i]) apb.write(fixed[i], 32'h5A5A_A5A5, 1'b1);
  apb.read_expect(MS_REG_ID, MS_ID_VALUE);
  apb.read_expect(MS_REG_ERR_INFO, 0);
  for (int r = 0; r < MS_RINGS; r++) begin
    apb.read_expect(ms_tb_software::ring_reg(r, MS_RR_FETCH), 0);
    apb.read_expect(ms_tb_software::ring_reg(r, MS_RR_STATUS), 0);
  end
  apb.read_expect(MS_REG_SLOT0, 0);
endtask

task automatic check_read_write();
  bit [11:0] reg_addr;

  // Partial strobes are refused and change nothing
  apb.write(MS_REG_IRQ_ENABLE, 32'h0000_1FFF, 1'b1, 4'b0011);
  apb.write(MS_REG_IRQ_ENABLE, 32'h0000_1FFF, 1'b1, 4'b0000);
  apb.read_expect(MS_REG_IRQ_ENABLE, 0);
  apb.write(MS_REG_IRQ_ENABLE, 32'h0000_1FFF);
  apb.read_expect(MS_REG_IRQ_ENABLE, 32'h0000_1FFF, 32'h0000_1FFF);
  apb.write(MS_REG_IRQ_ENABLE, 32'h0000_0A5A);
  apb.read_expect(MS_REG_IRQ_ENABLE, 32'h0000_0A5A, 32'h0000_1FFF);
  apb.write(MS_REG_IRQ_ENABLE, 0);

  // Ring registers of disabled rings, with their reserved low bits
  for (int r = 0; r < MS_RINGS; r++) begin
    reg_addr = ms_tb_software::ring_reg(r, MS_RR_BASE_LO);
    apb.write(reg_addr, 32'hFFFF_FFFF);
    apb.read_expect(reg_addr, 32'hFFFF_FFC0);
    apb.write(reg_addr, 32'h1234_5678, 1'b1, 4'b1110);
    apb.read_expect(reg_addr, 32'hFFFF_FFC0);
    apb.write(reg_addr, 0);
    reg_addr = ms_tb_software::ring_reg(r, MS_RR_BASE_HI);
    apb.write(reg_addr, 32'h0000_00A5 + r);
    apb.read_expect(reg_addr, 32'h0000_00A5 + r, 32'h0000_00FF);
    apb.write(reg_addr, 0);
    reg_addr = ms_tb_software::ring_reg(r, MS_RR_SIZE);
    apb.write(reg_addr, 32'd12 - r);
    apb.read_expect(reg_addr, 32'd12 - r, 32'h0000_000F);
    apb.write(reg_addr, 0);
    reg_addr = ms_tb_software::ring_reg(r, MS_RR_CMPL_LO);
    apb.write(reg_addr, 32'hFFFF_FFFF);
    apb.read_expect(reg_addr, 32'hFFFF_FFE0);
    apb.write(reg_addr, 0);
    reg_addr = ms_tb_software::ring_reg(r, MS_RR_CMPL_HI);
    apb.write(reg_addr, 32'h0000_005A + r);
    apb.read_expect(reg_addr, 32'h0000_005A + r, 32'h0000_00FF);
    apb.write(reg_addr, 0);
    reg_addr = ms_tb_software::ring_reg(r, MS_RR_PROD);
    apb.write(reg_addr, 32'h0000_BEEF);
    apb.read_expect(reg_addr, 32'h0000_BEEF, 32'h0000_FFFF);
    apb.write(reg_addr, 0);
    reg_addr = ms_tb_software::ring_reg(r, MS_RR_CTRL);
    apb.write(reg_addr, 32'h0000_0F00);
    apb.read_expect(reg_addr, 32'h0000_0F00, 32'h0000_0F01);
    apb.write(reg_addr, 0);
    apb.read_expect(ms_tb_software::ring_reg(r, MS_RR_FETCH), 0);
  end
endtask

// An abort of an idle ring raises ABORT_DONE at once, which gives a status
// bit to clear
task automatic check_w1c();
  bit [31:0] value;
  int        abort_bit;
  abort_bit = MS_IRQ_ABORT_LSB + 2;

  apb.write(ms_tb_software::ring_reg(2, MS_RR_CTRL), 32'h1 << MS_RC_ABORT);
  repeat (20) @(posedge clk);
  apb.read_expect(MS_REG_IRQ_STATUS, 32'h1 << abort_bit);
  tb_check(cpu.irq === 1'b0, "irq high with IRQ_ENABLE clear");
  apb.read(ms_tb_software::ring_reg(2, MS_RR_STATUS), value);
  tb_check(value[MS_RS_ENABLED] == 1'b0 && value[MS_RS_ABORTING] == 1'b0, $sformatf(
           "ring 2 STATUS %08h after an abort with nothing in flight", value));

  apb.write(MS_REG_IRQ_ENABLE, 32'h1 << abort_bit);
  @(posedge clk);
  @(posedge clk);
  tb_check(cpu.irq === 1'b1, "irq low with an enabled status bit set");

  apb.write(MS_REG_IRQ_STATUS, 0);
  apb.write(MS_REG_IRQ_STATUS, ~(32'h1 << abort_bit) & 32'h0000_1FFF);
  apb.read_expect(MS_REG_IRQ_STATUS, 32'h1 << abort_bit);
  apb.write(MS_REG_IRQ_STATUS, 32'h1 << abort_bit, 1'b1, 4'b0001);
  apb.read_expect(MS_REG_IRQ_STATUS, 32'h1 << abort_bit);
  apb.write(MS_REG_IRQ_STATUS, 32'h1 << abort_bit);
  apb.read_expect(MS_REG_IRQ_STATUS, 0);
  @(posedge clk);
  @(posedge clk);
  tb_check(cpu.irq === 1'b0, "irq high after its status bit was cleared");
  apb.write(MS_REG_IRQ_ENABLE, 0);

  apb.write(MS_REG_ERR_CLEAR, 32'h1);
  apb.read_expect(MS_REG_ERR_INFO, 0);
endtask

// RW/L registers refuse writes while the ring is enabled or busy
task automatic check_lock(bit [5:0] offset, bit [31:0] kept, bit locked);
  bit [11:0] reg_addr;
  reg_addr = ms_tb_software::ring_reg(0, offset);
  apb.write(reg_addr, kept ^ 32'h0001_0040, locked);
  if (locked) apb.read_expect(reg_addr, kept);
  else apb.write(reg_addr, kept);
endtask

task automatic check_lock_rule();
  ms_tb_job        jobs    [$];
  bit       [31:0] value;
  bit       [31:0] base_lo;
  int              waited;

  setup_rings();
  fork
    sw.service_loop();
  join_none
  base_lo = sw.base[0][31:0];

  // Enabled and idle
  check_lock(MS_RR_BASE_LO, base_lo, 1'b1);
  check_lock(MS_RR_BASE_HI, {24'd0, sw.base[0][39:32]}, 1'b1);
  check_lock(MS_RR_SIZE, 32'(sw.size[0]), 1'b1);
  check_lock(MS_RR_CMPL_LO, sw.cmpl[0][31:0], 1'b1);
  check_lock(MS_RR_CMPL_HI, {24'd0, sw.cmpl[0][39:32]}, 1'b1);

  // Disabled while its job runs, so busy keeps the lock
  select_jobs("", jobs);
  jobs = jobs[0:0];
  sw.post(jobs, JOB_CYCLES);
  waited = 0;
  do begin
    read_ring(0, MS_RR_STATUS, value);
    waited++;
  end while (!value[MS_RS_BUSY] && waited < 2000);
  tb_check(value[MS_RS_BUSY], "ring 0 never reported busy with a job posted");
  apb.write(ms_tb_software::ring_reg(0, MS_RR_CTRL), 0);
  read_ring(0, MS_RR_STATUS, value);
  tb_check(value[MS_RS_ENABLED] == 1'b0 && value[MS_RS_BUSY] == 1'b1, $sformatf(
           "ring 0 STATUS %08h after disable with its job running", value));
  check_lock(MS_RR_BASE_LO, base_lo, 1'b1);
  check_lock(MS_RR_CMPL_LO, sw.cmpl[0][31:0], 1'b1);
  wait_jobs(JOB_CYCLES);

  // Disabled and idle
  read_ring(0, MS_RR_STATUS, value);
  tb_check(value[MS_RS_BUSY] == 1'b0, $sformatf("ring 0 STATUS %08h after its job", value));
  check_lock(MS_RR_BASE_LO, base_lo, 1'b0);
  check_lock(MS_RR_SIZE, 32'(sw.size[0]), 1'b0);
  sw.enable_ring(0);
endtask

task automatic test_apb();
  check_reset_values();
  check_unmapped();
  check_read_only();
  check_read_write();
  check_w1c();
  apb.read_expect(MS_REG_IRQ_STATUS, 0);
  apb.read_expect(MS_REG_ERR_INFO, 0);
  check_lock_rule();
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Reset in mid-traffic, then a clean job
// ----------------------------------------------------------------------------
task automatic test_reset();
  longint unsigned        waited;
  bit              [31:0] value;

  setup_rings();
  fork
    sw.service_loop();
  join_none
  begin
    ms_tb_job jobs[$];
    select_jobs("before_reset", jobs);
    sw.post(jobs, JOB_CYCLES);
  end

  // Wait for LLR writes and reads both in flight
  waited = 0;
  while ((memory.write_beats < 8 || u_axi.rd_outstanding < 4) && waited < JOB_CYCLES) begin
    @(posedge clk);
    waited++;
  end
  tb_check(waited < JOB_CYCLES, "traffic never reached the reset point");
  $display("[%0t] reset with %0d reads in flight after %0d write beats", $time,
           u_axi.rd_outstanding, memory.write_beats);

  sw.pause();
  apb.lock.get();
  apply_reset(5);
  sb.abandon();
  sw.forget();
  apb.lock.put();
  release_reset();

  apb.read_expect(MS_REG_IRQ_STATUS, 0);
  apb.read_expect(MS_REG_ERR_INFO, 0);
  for (int r = 0; r < MS_RINGS; r++) begin
    read_ring(r, MS_RR_FETCH, value);
    tb_check(value == 0, $sformatf("ring %0d FETCH %08h after reset", r, value));
    read_ring(r, MS_RR_STATUS, value);
    tb_check(value == 0, $sformatf("ring %0d STATUS %08h after reset", r, value));
  end

  sw.resume();
  setup_rings();
  run_case_jobs("clean");
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Descriptor fetch error with younger descriptors already prefetched
// ----------------------------------------------------------------------------
task automatic test_fetch_error();
  ms_tb_job               jobs    [$];
  longint unsigned        bad;
  longint unsigned        younger;
  bit                     seen;
  bit              [31:0] value;
  int                     failed;
  int                     found;

  setup_rings();
  fork
    sw.service_loop();
  join_none
  select_jobs("", jobs);
  failed = 1;
  tb_check(jobs.size() >= 4 && jobs[0].ring == 0 && sw.space(0) >= jobs.size(),
           "the case needs four or more jobs on ring 0");

  // The failing fetch returns late, after the younger ones
  bad                    = sw.entry_addr(sw.base[0], 0, sw.prod[0] + failed, MS_DESC_W / 8);
  younger                = sw.entry_addr(sw.base[0], 0, sw.prod[0] + failed + 1, MS_DESC_W / 8);
  memory.read_error[bad] = MS_RESP_SLVERR;
  memory.read_delay[bad] = 600;
  sw.post(jobs, JOB_CYCLES);

  wait_status(MS_IRQ_HALT_LSB + 0, EVENT_CYCLES, seen);
  tb_check(seen, "ring 0 did not halt on the descriptor fetch error");
  tb_check(memory.read_seen.exists(younger) && memory.error_seen.exists(bad
           ) && memory.read_seen[younger] < memory.error_seen[bad],
           "the younger descriptor was not fetched before the error returned");

  read_ring(0, MS_RR_FETCH, value);
  tb_check(int'(value[15:0]) == jobs[failed].index, $sformatf(
           "FETCH %0d after the fetch error, expected %0d", value[15:0], jobs[failed].index));
  read_ring(0, MS_RR_STATUS, value);
  tb_check(value[MS_RS_HALTED] && !value[MS_RS_ENABLED], $sformatf(
           "ring 0 STATUS %08h after the fetch error", value));

  // Older job completes, younger ones never start
  for (int waited = 0; jobs[0].state != JOB_DONE && waited < JOB_CYCLES; waited++) @(posedge clk);
  repeat (4000) @(posedge clk);
  tb_check(jobs[0].state == JOB_DONE, "the job before the failed descriptor did not complete");
  for (int i = failed; i < jobs.size(); i++) begin
    tb_check(jobs[i].state == JOB_POSTED, $sformatf(
             "%s ran although its ring halted before it", jobs[i].describe()));
  end

  found = 0;
  foreach (sw.err_info_seen[k]) begin
    if (sw.err_info_seen[k][2:0] == MS_ERR_FETCH) begin
      found++;
      tb_check(
          sw.err_addr_seen[k] == bad && sw.err_info_seen[k][5:4] == 0
               && sw.err_info_seen[k][7:6] == 0 && sw.err_info_seen[k][9:8] == MS_RESP_SLVERR,
          $sformatf(
          "fetch error logged as %08h at %010h, expected ring 0 slot 0 at %010h",
          sw.err_info_seen[k],
          sw.err_addr_seen[k],
          bad
          ));
    end
  end
  tb_check(found == 1, $sformatf("%0d fetch errors logged, expected 1", found));

  // Repair and resume from the failed descriptor
  memory.read_error.delete(bad);
  memory.read_delay.delete(bad);
  sw.enable_ring(0);
  wait_jobs(JOB_CYCLES);
  closing_checks(1);
endtask

// ----------------------------------------------------------------------------
// Abort with reads in flight, then clean jobs on the other ring and on the
// aborted ring re-enabled
// ----------------------------------------------------------------------------
task automatic test_abort();
  ms_tb_job               jobs     [$];
  ms_tb_job               later    [$];
  longint unsigned        waited;
  bit                     seen;
  bit              [31:0] value;
  int                     target;
  int                     recorded;
  int                     fetch;

  if (!$value$plusargs("abort_reads=%d", target)) target = MS_READ_TAGS;

  setup_rings();
  fork
    sw.service_loop();
  join_none
  select_jobs("abortable", jobs);
  sw.post(jobs, JOB_CYCLES);

  waited = 0;
  while (u_axi.rd_outstanding < target && waited < JOB_CYCLES) begin
    @(posedge clk);
    waited++;
  end
  tb_check(u_axi.rd_outstanding >= target, $sformatf("reads in flight never reached %0d", target));

  apb.write(ms_tb_software::ring_reg(0, MS_RR_CTRL),
            (32'(sw.weight[0]) << MS_RC_WEIGHT_LSB) | (32'h1 << MS_RC_ABORT));
  $display("[%0t] abort of ring 0 with %0d reads in flight", $time, u_axi.rd_outstanding);
  read_ring(0, MS_RR_STATUS, value);
  tb_check(value[MS_RS_ABORTING] && !value[MS_RS_ENABLED], $sformatf(
           "ring 0 STATUS %08h during its abort", value));

  wait_status(MS_IRQ_ABORT_LSB + 0, EVENT_CYCLES, seen);
  tb_check(seen, "ABORT_DONE[0] never set");
  recorded = 0;
  foreach (jobs[i]) if (jobs[i].state != JOB_POSTED) recorded++;
  repeat (3000) @(posedge clk);
  foreach (jobs[i]) if (jobs[i].state != JOB_POSTED) recorded--;
  tb_check(recorded == 0, "a job of ring 0 completed after ABORT_DONE");

  read_ring(0, MS_RR_STATUS, value);
  tb_check(value[MS_RS_ENABLED] == 0 && value[MS_RS_ABORTING] == 0 && value[MS_RS_BUSY] == 0,
           $sformatf("ring 0 STATUS %08h after ABORT_DONE", value));
  read_ring(0, MS_RR_FETCH, value);
  fetch = int'(value[15:0]);
  foreach (jobs[i]) begin
    if (jobs[i].index < fetch) begin
      tb_check(jobs[i].state != JOB_POSTED, $sformatf(
               "%s was fetched but has no completion", jobs[i].describe()));
    end else begin
      jobs[i].role = "clean";
    end
  end
  $display("[%0t] ring 0 fetched %0d of %0d jobs before the abort", $time, fetch, jobs.size());

  // The other ring, then the rest of ring 0
  select_jobs("clean", jobs);
  foreach (jobs[i]) if (jobs[i].ring != 0) later.push_back(jobs[i]);
  sw.post(later, JOB_CYCLES);
  for (waited = 0; waited < JOB_CYCLES && sw.waiting[1].size() != 0; waited++) @(posedge clk);
  sw.enable_ring(0);
  wait_jobs(JOB_CYCLES);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Completion write errors, halt with fetched jobs running, then resume
// ----------------------------------------------------------------------------
function automatic bit all_on_ring(ms_tb_job jobs[$], int ring);
  foreach (jobs[i]) if (jobs[i].ring != ring) return 1'b0;
  return jobs.size() != 0;
endfunction

// Every job fetched before the halt completes and nothing more is fetched.
// DONE stays on the failed record until a later record of the ring is
// written, which happens only when jobs were fetched behind it.
task automatic check_cmpl_halt(ms_tb_job failed, output int fetch);
  ms_tb_job               job;
  bit              [31:0] value;
  int                     ring;
  int                     posted;
  int                     behind;
  int                     pending;
  longint unsigned        waited;

  ring = failed.ring;

  // A grant taken just before the halt may still be fetching
  repeat (200) @(posedge clk);
  read_ring(ring, MS_RR_STATUS, value);
  tb_check(value[MS_RS_HALTED] && !value[MS_RS_ENABLED], $sformatf(
           "ring %0d STATUS %08h after its completion write error", ring, value));
  tb_check(failed.state != JOB_POSTED && failed.record_failed, $sformatf(
           "%s: the ring halted, but not on this record", failed.describe()));
  read_ring(ring, MS_RR_FETCH, value);
  fetch  = int'(value[15:0]);
  behind = int'((fetch - failed.index) & 16'hFFFF);
  posted = int'((sw.prod[ring] - failed.index) & 16'hFFFF);
  tb_check(behind >= 1 && behind <= posted, $sformatf(
           "ring %0d FETCH %0d after the failed record of index %0d, PROD %0d",
           ring, fetch, failed.index, sw.prod[ring]));
  if (behind < 1 || behind > posted) behind = 1;

  // Fetched jobs still run
  waited = 0;
  do begin
    pending = 0;
    for (int i = 1; i < behind; i++) begin
      job = sw.lookup(ring, failed.index + i);
      if (job == null || job.state == JOB_POSTED) pending++;
    end
    if (pending != 0) @(posedge clk);
    waited++;
  end while (pending != 0 && waited < JOB_CYCLES);
  tb_check(pending == 0, $sformatf(
           "ring %0d: %0d jobs fetched before the halt never completed", ring, pending));

  repeat (2000) @(posedge clk);
  read_ring(ring, MS_RR_FETCH, value);
  tb_check(int'(value[15:0]) == fetch, $sformatf(
           "ring %0d FETCH moved from %0d to %0d while halted", ring, fetch, value[15:0]));
  read_ring(ring, MS_RR_DONE, value);
  tb_check(int'(value[15:0]) == (behind > 1 ? fetch : failed.index), $sformatf(
           "ring %0d DONE %0d with FETCH %0d after the failed record of index %0d",
           ring, value[15:0], fetch, failed.index));
  read_ring(ring, MS_RR_STATUS, value);
  tb_check(value[MS_RS_HALTED] && !value[MS_RS_ENABLED] && !value[MS_RS_BUSY], $sformatf(
           "ring %0d STATUS %08h once its fetched jobs completed", ring, value));
  $display("[%0t] ring %0d halted on the record of index %0d with FETCH %0d", $time, ring,
           failed.index, fetch);
endtask

task automatic check_cmpl_log(ms_tb_job failed, int resp, longint unsigned addr);
  int found;
  found = 0;
  foreach (sw.err_info_seen[k]) begin
    if (sw.err_info_seen[k][2:0] == MS_ERR_CMPL && int'(sw.err_info_seen[k][5:4]) == failed.ring)
        begin
      found++;
      tb_check(
          int'(sw.err_info_seen[k][7:6]) == failed.slot
               && int'(sw.err_info_seen[k][9:8]) == resp && sw.err_addr_seen[k] == addr,
          $sformatf(
          "completion write error logged as %08h at %010h, expected slot %0d resp %0d at %010h",
          sw.err_info_seen[k],
          sw.err_addr_seen[k],
          failed.slot,
          resp,
          addr
          ));
    end
  end
  tb_check(found == 1, $sformatf(
           "%0d completion write errors of ring %0d logged, expected 1", found, failed.ring));
endtask

task automatic test_cmpl_error();
  ms_tb_job               first  [$];
  ms_tb_job               second [$];
  ms_tb_job               ring1  [$];
  ms_tb_job               late   [$];
  ms_tb_job               steady [$];
  ms_tb_job               closing[$];
  ms_tb_job               failed [2];
  int                     resp   [2];
  longint unsigned        bad    [2];
  int                     fetch  [2];
  longint unsigned        waited;
  bit                     seen;
  bit              [31:0] value;

  setup_rings();
  fork
    sw.service_loop();
  join_none
  select_jobs("first", first);
  select_jobs("second", second);
  select_jobs("ring1", ring1);
  select_jobs("late", late);
  select_jobs("steady", steady);
  select_jobs("closing", closing);
  tb_check(first.size() >= 2 && all_on_ring(first, 0) && all_on_ring(second, 0)
           && ring1.size() >= 3 && all_on_ring(ring1, 1) && all_on_ring(late, 1)
           && all_on_ring(steady, 2) && all_on_ring(closing, 2),
           {"the case needs first and second on ring 0, ring1 and late on ring 1, ",
            "steady and closing on ring 2"});

  // SLVERR on the last record of ring 0's first batch, nothing fetched behind it
  failed[0] = first[first.size()-1];
  resp[0]   = MS_RESP_SLVERR;
  bad[0]    = sw.entry_addr(sw.cmpl[0], 0, sw.prod[0] + first.size() - 1, MS_CMPL_W / 8);
  memory.write_error[bad[0]] = resp[0];
  sw.post(steady, JOB_CYCLES);
  sw.post(first, JOB_CYCLES);
  wait_status(MS_IRQ_HALT_LSB + 0, EVENT_CYCLES, seen);
  tb_check(seen, "ring 0 did not halt on its completion write error");
  memory.write_error.delete(bad[0]);
  check_cmpl_halt(failed[0], fetch[0]);
  sw.post(second, JOB_CYCLES);

  // DECERR on ring 1's second record, with younger jobs of the ring fetched
  failed[1] = ring1[1];
  resp[1]   = MS_RESP_DECERR;
  bad[1]    = sw.entry_addr(sw.cmpl[1], 1, sw.prod[1] + 1, MS_CMPL_W / 8);
  memory.write_error[bad[1]] = resp[1];
  sw.post(ring1, JOB_CYCLES);
  wait_status(MS_IRQ_HALT_LSB + 1, EVENT_CYCLES, seen);
  tb_check(seen, "ring 1 did not halt on its completion write error");
  memory.write_error.delete(bad[1]);
  check_cmpl_halt(failed[1], fetch[1]);
  tb_check(int'((fetch[1] - failed[1].index) & 16'hFFFF) >= 2,
           "no job of ring 1 was fetched behind its failed record");
  sw.post(late, JOB_CYCLES);

  // Ring 2 carries on while both others are halted
  sw.post(closing, JOB_CYCLES);
  for (waited = 0; waited < JOB_CYCLES && sw.waiting[2].size() != 0; waited++) @(posedge clk);
  tb_check(sw.waiting[2].size() == 0,
           "ring 2 did not finish its jobs while rings 0 and 1 were halted");
  read_ring(2, MS_RR_STATUS, value);
  tb_check(value[MS_RS_ENABLED] && !value[MS_RS_HALTED], $sformatf(
           "ring 2 STATUS %08h with rings 0 and 1 halted", value));
  for (int r = 0; r < 2; r++) begin
    read_ring(r, MS_RR_FETCH, value);
    tb_check(int'(value[15:0]) == fetch[r], $sformatf(
             "ring %0d FETCH moved from %0d to %0d while halted", r, fetch[r], value[15:0]));
  end
  foreach (second[i]) begin
    tb_check(second[i].state == JOB_POSTED, $sformatf(
             "%s ran while its ring was halted", second[i].describe()));
  end
  foreach (late[i]) begin
    tb_check(late[i].state == JOB_POSTED, $sformatf(
             "%s ran while its ring was halted", late[i].describe()));
  end
  tb_check(sw.status_seen[MS_IRQ_HALT_LSB+:MS_RINGS] == 4'b0011, $sformatf(
           "HALTED bits %04b seen, expected rings 0 and 1",
           sw.status_seen[MS_IRQ_HALT_LSB+:MS_RINGS]));

  // Re-enable clears the halt and both rings resume where they stopped
  for (int r = 0; r < 2; r++) begin
    sw.enable_ring(r);
    read_ring(r, MS_RR_STATUS, value);
    tb_check(value[MS_RS_ENABLED] && !value[MS_RS_HALTED], $sformatf(
             "ring %0d STATUS %08h after it was enabled again", r, value));
  end
  wait_jobs(JOB_CYCLES);
  for (int k = 0; k < 2; k++) check_cmpl_log(failed[k], resp[k], bad[k]);
  closing_checks(2);
endtask

// ----------------------------------------------------------------------------
// Completion write error on the last job a ring runs
// ----------------------------------------------------------------------------
// The driver retires the lost record from the error log, while DONE holds on
// it until the ring writes another record
task automatic check_lost_record(ms_tb_job failed, int resp, longint unsigned bad);
  bit [31:0] value;
  int        ring;

  ring = failed.ring;
  wait_retired(failed);
  tb_check(failed.record_failed && sw.ahead[ring] == 1, $sformatf(
           "%s: retired with record failed %0d and %0d records retired ahead of DONE",
           failed.describe(), failed.record_failed, sw.ahead[ring]));
  check_cmpl_log(failed, resp, bad);

  read_ring(ring, MS_RR_STATUS, value);
  tb_check(value[MS_RS_HALTED] && !value[MS_RS_ENABLED] && !value[MS_RS_BUSY], $sformatf(
           "ring %0d STATUS %08h after the record of its last job failed", ring, value));
  read_ring(ring, MS_RR_FETCH, value);
  tb_check(int'(value[15:0]) == sw.prod[ring], $sformatf(
           "ring %0d FETCH %0d after its last record failed, PROD %0d", ring, value[15:0],
           sw.prod[ring]));
  for (int k = 0; k < 10; k++) begin
    read_ring(ring, MS_RR_DONE, value);
    tb_check(int'(value[15:0]) == failed.index, $sformatf(
             "ring %0d DONE %0d with its last record, of index %0d, lost", ring, value[15:0],
             failed.index));
    repeat (200) @(posedge clk);
  end
endtask

task automatic test_cmpl_last();
  ms_tb_job               batch  [$];
  ms_tb_job               after  [$];
  ms_tb_job               lone   [$];
  ms_tb_job               steady [$];
  ms_tb_job               failed [2];
  int                     resp   [2];
  longint unsigned        bad    [2];
  bit                     seen;
  bit              [31:0] value;

  select_jobs("batch", batch);
  select_jobs("after", after);
  select_jobs("lone", lone);
  select_jobs("steady", steady);
  tb_check(batch.size() >= 2 && all_on_ring(batch, 0) && after.size() >= 4
           && all_on_ring(after, 0) && lone.size() == 1 && all_on_ring(lone, 1)
           && all_on_ring(steady, 2),
           "the case needs batch and after on ring 0, one lone job on ring 1, steady on ring 2");
  tb_check(lone[0].irq(), "the lone job must ask for DONE[1]");

  setup_rings();
  fork
    sw.service_loop();
  join_none
  sw.post(steady, JOB_CYCLES);

  // SLVERR on the record of the last job of ring 0's batch
  failed[0] = batch[batch.size()-1];
  resp[0]   = MS_RESP_SLVERR;
  bad[0]    = sw.entry_addr(sw.cmpl[0], 0, sw.prod[0] + batch.size() - 1, MS_CMPL_W / 8);
  memory.write_error[bad[0]] = resp[0];
  sw.post(batch, JOB_CYCLES);
  wait_status(MS_IRQ_HALT_LSB + 0, EVENT_CYCLES, seen);
  tb_check(seen, "ring 0 did not halt on its completion write error");
  memory.write_error.delete(bad[0]);
  check_lost_record(failed[0], resp[0], bad[0]);

  // DECERR on the record of ring 1's only job
  failed[1] = lone[0];
  resp[1]   = MS_RESP_DECERR;
  bad[1]    = sw.entry_addr(sw.cmpl[1], 1, sw.prod[1], MS_CMPL_W / 8);
  memory.write_error[bad[1]] = resp[1];
  sw.post(lone, JOB_CYCLES);
  wait_status(MS_IRQ_HALT_LSB + 1, EVENT_CYCLES, seen);
  tb_check(seen, "ring 1 did not halt on its completion write error");
  memory.write_error.delete(bad[1]);
  check_lost_record(failed[1], resp[1], bad[1]);

  // Enabled again with nothing to run, DONE stays on the lost records
  for (int r = 0; r < 2; r++) begin
    sw.enable_ring(r);
    read_ring(r, MS_RR_STATUS, value);
    tb_check(value[MS_RS_ENABLED] && !value[MS_RS_HALTED], $sformatf(
             "ring %0d STATUS %08h after it was enabled again", r, value));
  end
  repeat (2000) @(posedge clk);
  for (int r = 0; r < 2; r++) begin
    read_ring(r, MS_RR_DONE, value);
    tb_check(int'(value[15:0]) == failed[r].index, $sformatf(
             "ring %0d DONE %0d once enabled again with no work, its lost record has index %0d",
             r, value[15:0], failed[r].index));
  end

  // More work on ring 0. DONE passes the lost record with the next one, and
  // the ring holds one entry less until then.
  sw.post(after, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
  read_ring(0, MS_RR_DONE, value);
  tb_check(int'(value[15:0]) == sw.prod[0] && sw.ahead[0] == 0, $sformatf(
           "ring 0 DONE %0d with PROD %0d, %0d records retired ahead of it", value[15:0],
           sw.prod[0], sw.ahead[0]));
  tb_check(sw.ahead[1] == 1, "ring 1's lost record is no longer ahead of DONE");
  tb_check(!sw.status_seen[MS_IRQ_DONE_LSB+1], "DONE[1] set although ring 1's DONE never moved");
  closing_checks(2);
endtask

// ----------------------------------------------------------------------------
// Long write backpressure across multi-RB jobs, with a read error
// ----------------------------------------------------------------------------
localparam int HOLD_STALLS_PER_JOB = 3;
localparam longint unsigned HOLD_LONGEST_CYCLES = 1000;

task automatic test_backpressure();
  string           names  [3] = '{"AW", "W", "B"};
  int              least  [3] = '{HOLD_STALLS_PER_JOB, HOLD_STALLS_PER_JOB, 1};
  int              fewest [3] = '{-1, -1, -1};
  ms_tb_job        job;
  longint unsigned fetched;
  int              stalls;

  test_run();

  for (int channel = 0; channel < 3; channel++) begin
    $display("backpressure: %s held off %0d times with a transfer waiting, longest wait %0d cycles",
             names[channel], u_axi.stall_start[channel].size(), u_axi.stall_longest[channel]);
    tb_check(u_axi.stall_longest[channel] >= HOLD_LONGEST_CYCLES, $sformatf(
             "%s never held a transfer for %0d cycles", names[channel], HOLD_LONGEST_CYCLES));
  end

  // Stalls between the descriptor fetch and the completion record of a job
  foreach (tc.jobs[i]) begin
    job = tc.jobs[i];
    if (job.state != JOB_DONE || job.record[MS_C_STATUS_LSB+:8] != MS_ST_OK) continue;
    tb_check(memory.read_seen.exists(job.desc_addr), $sformatf(
             "%s completed without a descriptor fetch", job.describe()));
    fetched = memory.read_seen[job.desc_addr];
    for (int channel = 0; channel < 3; channel++) begin
      stalls = u_axi.stalls_between(channel, fetched, job.record_cycle);
      if (fewest[channel] < 0 || stalls < fewest[channel]) fewest[channel] = stalls;
      tb_check(stalls >= least[channel], $sformatf(
               "%s: %s held off %0d times while it ran, expected %0d or more",
               job.describe(), names[channel], stalls, least[channel]));
    end
  end
  $display("backpressure: fewest stalls seen by a job: AW %0d, W %0d, B %0d", fewest[0],
           fewest[1], fewest[2]);
endtask

// ----------------------------------------------------------------------------
// Port events, in testbench cycles
// ----------------------------------------------------------------------------
// Entries are keyed by burst address and overwritten by a later burst at the
// same address, so a sequence deletes the entries it waits for first.
longint unsigned port_ar         [longint unsigned];
longint unsigned port_r_last     [longint unsigned];
longint unsigned port_r_error    [longint unsigned];
longint unsigned port_aw         [longint unsigned];
longint unsigned port_w_last     [longint unsigned];
longint unsigned port_b          [longint unsigned];
longint unsigned port_apb_write  [bit [11:0]];
bit              port_irq        [longint unsigned];
bit              port_irq_watch = 1'b0;

longint unsigned port_ar_addr    [$];
int              port_ar_beats   [$];
longint unsigned port_ar_cycle   [$];
longint unsigned port_burst_of_id[MS_READ_TAGS];
longint unsigned port_aw_open    [$];
longint unsigned port_b_open     [$];

always @(posedge clk) begin
  longint unsigned burst;
  if (rst_n) begin
    if (axi_arvalid && axi_arready) begin
      port_ar[axi_araddr] = cycle;
      port_burst_of_id[axi_arid] = axi_araddr;
      port_ar_addr.push_back(axi_araddr);
      port_ar_beats.push_back(int'(axi_arlen) + 1);
      port_ar_cycle.push_back(cycle);
    end
    if (axi_rvalid && axi_rready) begin
      burst = port_burst_of_id[axi_rid];
      if (axi_rresp != 2'b00 && !port_r_error.exists(burst)) port_r_error[burst] = cycle;
      if (axi_rlast) port_r_last[burst] = cycle;
    end
    if (axi_awvalid && axi_awready) begin
      port_aw[axi_awaddr] = cycle;
      port_aw_open.push_back(axi_awaddr);
    end
    if (axi_wvalid && axi_wready && axi_wlast && port_aw_open.size() != 0) begin
      port_w_last[port_aw_open[0]] = cycle;
      port_b_open.push_back(port_aw_open.pop_front());
    end
    if (axi_bvalid && axi_bready && port_b_open.size() != 0) begin
      port_b[port_b_open.pop_front()] = cycle;
    end
    if (cpu.psel && cpu.penable && cpu.pready && cpu.pwrite) port_apb_write[cpu.paddr] = cycle;
    if (port_irq_watch) port_irq[cycle] = cpu.irq;
  end
end

// ----------------------------------------------------------------------------
// Requests that meet on one ring, job or status bit
// ----------------------------------------------------------------------------
localparam longint unsigned STEP_CYCLES = 20_000;
// The interface specification leaves the order free within this many cycles
localparam longint unsigned ORDER_FREE_CYCLES = 8;

task automatic pick_jobs(string role, int ring, output ms_tb_job jobs[$]);
  ms_tb_job all[$];
  select_jobs(role, all);
  jobs.delete();
  foreach (all[i]) if (all[i].ring == ring) jobs.push_back(all[i]);
endtask

task automatic wait_port(ref longint unsigned events[longint unsigned], input longint unsigned key,
                         input string what, output bit seen);
  longint unsigned waited;
  for (waited = 0; !events.exists(key) && waited < STEP_CYCLES; waited++) @(posedge clk);
  seen = events.exists(key);
  tb_check(seen, $sformatf("%s at %010h not seen in %0d cycles", what, key, STEP_CYCLES));
endtask

task automatic wait_recorded(ms_tb_job job);
  longint unsigned waited;
  for (waited = 0; job.state == JOB_POSTED && waited < STEP_CYCLES; waited++) @(posedge clk);
  tb_check(job.state != JOB_POSTED, $sformatf("%s wrote no completion record", job.describe()));
endtask

task automatic wait_retired(ms_tb_job job);
  longint unsigned waited;
  for (waited = 0; job.state != JOB_DONE && waited < STEP_CYCLES; waited++) @(posedge clk);
  tb_check(job.state == JOB_DONE, $sformatf("%s was never retired", job.describe()));
endtask

// Service with the background loop held off, so the log and the status bits
// are read in a known order
task automatic service_now();
  sw.pause();
  sw.service();
  sw.resume();
endtask

function automatic bit [11:0] ctrl_reg(int ring);
  return ms_tb_software::ring_reg(ring, MS_RR_CTRL);
endfunction

task automatic abort_ring(int ring);
  apb.write(ctrl_reg(ring), (32'(sw.weight[ring]) << MS_RC_WEIGHT_LSB) | (32'h1 << MS_RC_ABORT));
endtask

localparam int GATE_READ = 0;
localparam int GATE_RESPONSE = 1;
localparam int GATE_DATA = 2;

localparam int EVENT_ABORT = 0;
localparam int EVENT_FETCH = 1;
localparam int EVENT_DONE = 2;

// Release a read, response or write data gate and start a register write a
// number of cycles apart. A positive lead starts the write that many cycles
// after the release.
task automatic release_and_write(int gate, longint unsigned key, int lead,
                                 bit [11:0] reg_addr, bit [31:0] value);
  @(negedge clk);
  fork
    begin
      repeat (lead < 0 ? -lead : 0) @(negedge clk);
      case (gate)
        GATE_RESPONSE: memory.response_gate.delete(key);
        GATE_DATA:     memory.data_gate.delete(key);
        default:       memory.read_gate.delete(key);
      endcase
    end
    begin
      repeat (lead > 0 ? lead : 0) @(negedge clk);
      apb.write(reg_addr, value);
    end
  join
endtask

function automatic int status_of(ms_tb_job job);
  return int'(job.record[MS_C_STATUS_LSB+:8]);
endfunction

function automatic longint unsigned y_burst(ms_tb_job job, int symbol);
  longint unsigned first;
  longint unsigned page;
  first = (job.y_base() + longint'(symbol) * job.y_pitch()) & ~longint'(31);
  page  = (first + 32) & ~longint'(4095);
  return first > page ? first : page;
endfunction

// ----------------------------------------------------------------------------
// PROD written while a descriptor fetch of the ring is in flight
// ----------------------------------------------------------------------------
task automatic concurrent_prod(output int hits, output int close);
  ms_tb_job               jobs    [$];
  int                     leads   [6] = '{-40, -3, -2, -1, 0, 1};
  ms_tb_job               first;
  ms_tb_job               second;
  longint unsigned        desc;
  longint unsigned        written;
  bit              [11:0] prod_reg;
  bit                     seen;
  bit              [31:0] value;

  pick_jobs("prod", 1, jobs);
  tb_check(jobs.size() >= 2 * $size(leads), "the case needs 12 prod jobs on ring 1");
  prod_reg = ms_tb_software::ring_reg(1, MS_RR_PROD);
  hits     = 0;
  close    = 0;

  foreach (leads[k]) begin
    first  = jobs[2*k];
    second = jobs[2*k+1];
    sw.place(first);
    desc = first.desc_addr;
    memory.read_gate[desc] = 1'b1;
    port_ar.delete(desc);
    port_r_last.delete(desc);
    sw.doorbell(1);
    wait_port(port_ar, desc, "descriptor fetch", seen);

    // The second descriptor is posted with the first one's data held back
    // past its random latency
    sw.place(second);
    repeat (100) @(posedge clk);
    sw.pause();
    release_and_write(GATE_READ, desc, leads[k], prod_reg, sw.prod[1]);
    sw.resume();
    written = port_apb_write[prod_reg];
    wait_port(port_r_last, desc, "descriptor data", seen);
    if (seen && written > port_ar[desc] && written <= port_r_last[desc]) begin
      hits++;
      if (port_r_last[desc] - written <= 2) close++;
    end

    wait_retired(first);
    wait_retired(second);
    tb_check(first.state == JOB_DONE && status_of(first) == MS_ST_OK && status_of(second)
             == MS_ST_OK, $sformatf("%s and the job posted during its fetch did not both end OK",
                                   first.describe()));
    read_ring(1, MS_RR_FETCH, value);
    tb_check(value[15:0] == sw.prod[1][15:0], $sformatf(
             "ring 1 FETCH %0d after the PROD write during a fetch, PROD %0d", value[15:0],
             sw.prod[1]));
  end
endtask

// ----------------------------------------------------------------------------
// Abort while the ring's completion record awaits its write response
// ----------------------------------------------------------------------------
task automatic concurrent_abort_record(output int hits, output int close);
  ms_tb_job               single  [$];
  ms_tb_job               wide  [$];
  ms_tb_job               all    [$];
  ms_tb_job               job;
  ms_tb_job               behind;
  int                     leads  [5] = '{0, 0, -1, -2, -3};
  bit                     hold   [5] = '{1, 1, 0, 0, 0};
  longint unsigned        record;
  longint unsigned        aborted;
  longint unsigned        finished;
  longint unsigned        waited;
  bit                     seen;
  bit              [31:0] value;

  select_jobs("abortable", all);
  foreach (all[i]) begin
    if (all[i].ring == 0 && all[i].rb_count() == 1) single.push_back(all[i]);
    if (all[i].ring == 0 && all[i].rb_count() > 1) wide.push_back(all[i]);
  end
  tb_check(single.size() >= 5 && wide.size() >= 1,
           "the case needs five 1-RB jobs and one 4-RB job on ring 0");
  hits  = 0;
  close = 0;

  foreach (leads[k]) begin
    job    = single[k];
    behind = k == 1 ? wide[0] : null;
    sw.place(job);
    if (behind != null) sw.place(behind);
    record = job.cmpl_addr;
    memory.response_gate[record] = 1'b1;
    port_w_last.delete(record);
    port_b.delete(record);
    port_apb_write.delete(ctrl_reg(0));
    sw.doorbell(0);
    wait_port(port_w_last, record, "completion record", seen);
    repeat (60) @(posedge clk);
    sw.pause();

    if (hold[k]) begin
      // Held response: the abort must wait for it
      abort_ring(0);
      for (waited = 0; waited < 600; waited += 20) begin
        apb.read(MS_REG_IRQ_STATUS, value);
        tb_check(value[MS_IRQ_ABORT_LSB+0] == 1'b0, $sformatf(
                 "ABORT_DONE[0] set with the completion record of %s awaiting its response",
                 job.describe()));
        read_ring(0, MS_RR_STATUS, value);
        tb_check(value[MS_RS_ABORTING] && value[MS_RS_BUSY] && !value[MS_RS_ENABLED], $sformatf(
                 "ring 0 STATUS %08h during an abort with a record in flight", value));
        read_ring(0, MS_RR_DONE, value);
        tb_check(int'(value[15:0]) == job.index, $sformatf(
                 "ring 0 DONE %0d before the response of the record of index %0d", value[15:0],
                 job.index));
        repeat (14) @(posedge clk);
      end
      @(negedge clk);
      memory.response_gate.delete(record);
    end else begin
      release_and_write(GATE_RESPONSE, record, leads[k], ctrl_reg(0),
                        (32'(sw.weight[0]) << MS_RC_WEIGHT_LSB) | (32'h1 << MS_RC_ABORT));
    end

    // ABORT_DONE only after the record's response
    finished = 0;
    for (waited = 0; waited < STEP_CYCLES && finished == 0; waited++) begin
      apb.read(MS_REG_IRQ_STATUS, value);
      if (value[MS_IRQ_ABORT_LSB+0]) finished = cycle;
    end
    sw.resume();
    aborted = port_apb_write.exists(ctrl_reg(0)) ? port_apb_write[ctrl_reg(0)] : 0;
    wait_port(port_b, record, "record response", seen);
    tb_check(finished != 0 && seen && finished > port_b[record], $sformatf(
             "ABORT_DONE[0] seen in cycle %0d, record response of %s in cycle %0d", finished,
             job.describe(), seen ? port_b[record] : 0));
    if (seen && aborted >= port_w_last[record] && aborted < port_b[record]) begin
      hits++;
      if (port_b[record] - aborted <= 2) close++;
    end

    wait_retired(job);
    if (behind != null) wait_retired(behind);
    tb_check(status_of(job) == MS_ST_OK, $sformatf(
             "%s: record handed over before the abort has status %0d", job.describe(),
             status_of(job)));
    read_ring(0, MS_RR_STATUS, value);
    tb_check(value[3:0] == 4'b0000, $sformatf("ring 0 STATUS %08h after ABORT_DONE", value));
    sw.enable_ring(0);
  end
endtask

// ----------------------------------------------------------------------------
// Read error and abort on the same job, swept across each other
// ----------------------------------------------------------------------------
task automatic concurrent_error_abort(output int abort_first, output int same_cycle,
                                      output int error_first, output int error_won,
                                      output int abort_won);
  ms_tb_job               jobs     [$];
  int                     leads    [18] = '{
      -100, -8, -6, -4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 8, 12, 30, 100
  };
  ms_tb_job               job;
  longint unsigned        burst;
  longint signed          apart;
  longint signed          latest_abort;
  longint signed          earliest_error;
  bit                     gate_first;
  bit                     seen;
  bit              [31:0] value;

  pick_jobs("abortable", 2, jobs);
  tb_check(jobs.size() >= $size(leads), "the case needs 18 jobs with read errors on ring 2");
  abort_first    = 0;
  same_cycle     = 0;
  error_first    = 0;
  error_won      = 0;
  abort_won      = 0;
  latest_abort   = -1_000_000;
  earliest_error = 1_000_000;

  // The failing burst leaves in the cycle after its gate opens, so each lead
  // places the abort at the same distance from the error response on every
  // run
  gate_first       = u_axi.gate_first;
  u_axi.gate_first = 1'b1;

  foreach (leads[k]) begin
    job   = jobs[k];
    burst = job.err_burst[0];
    memory.read_gate[job.err_beat[0]] = 1'b1;
    port_ar.delete(burst);
    port_r_error.delete(burst);
    port_apb_write.delete(ctrl_reg(2));
    sw.status_seen[MS_IRQ_ABORT_LSB+2] = 1'b0;
    sw.place(job);
    sw.doorbell(2);
    wait_port(port_ar, burst, "read of the failing burst", seen);
    repeat (150) @(posedge clk);

    sw.pause();
    release_and_write(GATE_READ, job.err_beat[0], leads[k], ctrl_reg(2),
                      (32'(sw.weight[2]) << MS_RC_WEIGHT_LSB) | (32'h1 << MS_RC_ABORT));
    sw.resume();
    wait_status(MS_IRQ_ABORT_LSB + 2, STEP_CYCLES, seen);
    tb_check(seen, $sformatf("ABORT_DONE[2] not set after the abort of %s", job.describe()));
    wait_port(port_r_error, burst, "error response", seen);
    wait_retired(job);
    service_now();

    apart = longint'(port_apb_write[ctrl_reg(2)]) - longint'(port_r_error[burst]);
    if (apart < 0) abort_first++;
    else if (apart == 0) same_cycle++;
    else error_first++;
    if (status_of(job) == MS_ST_RD_ERR) begin
      error_won++;
      if (apart < earliest_error) earliest_error = apart;
    end else begin
      abort_won++;
      if (apart > latest_abort) latest_abort = apart;
    end
    $display("[%0t] error and abort: abort %0d cycles after the error response, %s", $time, apart,
             ms_tb_scoreboard::status_name(status_of(job)));

    tb_check(status_of(job) inside {MS_ST_RD_ERR, MS_ST_ABORTED}, $sformatf(
             "%s: status %0d with a read error and an abort", job.describe(), status_of(job)));
    tb_check(apart > -longint'(ORDER_FREE_CYCLES) || status_of(job) == MS_ST_ABORTED, $sformatf(
             "%s: READ_ERROR although the abort came %0d cycles before the error response",
             job.describe(), -apart));
    tb_check(apart < longint'(ORDER_FREE_CYCLES) || status_of(job) == MS_ST_RD_ERR, $sformatf(
             "%s: ABORTED although the error response came %0d cycles before the abort",
             job.describe(), apart));
    read_ring(2, MS_RR_STATUS, value);
    tb_check(value[3:0] == 4'b0000, $sformatf("ring 2 STATUS %08h after ABORT_DONE", value));
    sw.enable_ring(2);
  end
  u_axi.gate_first = gate_first;
  $display("error and abort: latest abort win %0d cycles after the error, earliest error win %0d",
           latest_abort, earliest_error);
endtask

// ----------------------------------------------------------------------------
// Two read errors in one job, returned in the opposite order to their
// addresses in the second job
// ----------------------------------------------------------------------------
task automatic concurrent_two_errors(output int hits, output int extra_errors);
  ms_tb_job               jobs   [$];
  int                     symbol [2] = '{10, 3};
  ms_tb_job               job;
  longint unsigned        first;
  longint unsigned        second;
  longint unsigned        second_beat;
  int                     second_resp;
  bit                     seen;
  bit              [31:0] info;
  bit              [31:0] lo;
  bit              [31:0] hi;

  pick_jobs("multi", 3, jobs);
  tb_check(jobs.size() == 2, "the case needs two multi jobs on ring 3");
  hits         = 0;
  extra_errors = 0;

  foreach (jobs[k]) begin
    job         = jobs[k];
    first       = job.err_burst[0];
    second      = y_burst(job, symbol[k]);
    second_beat = (job.y_base() + longint'(symbol[k]) * job.y_pitch()) & ~longint'(31);
    second_beat += 32;
    second_resp = job.err_resp[0] == MS_RESP_SLVERR ? MS_RESP_DECERR : MS_RESP_SLVERR;
    memory.read_error[second_beat] = second_resp;
    memory.read_gate[job.err_beat[0]] = 1'b1;
    memory.read_gate[second_beat] = 1'b1;
    port_ar.delete(first);
    port_ar.delete(second);
    port_r_error.delete(first);
    port_r_error.delete(second);

    sw.place(job);
    sw.doorbell(3);
    wait_port(port_ar, first, "read of the first failing burst", seen);
    wait_port(port_ar, second, "read of the second failing burst", seen);

    // The log is read only once both errors are in
    sw.pause();
    @(negedge clk);
    memory.read_gate.delete(job.err_beat[0]);
    wait_port(port_r_error, first, "first error response", seen);
    repeat (30) @(posedge clk);
    @(negedge clk);
    memory.read_gate.delete(second_beat);
    wait_port(port_r_error, second, "second error response", seen);
    if (port_r_error.exists(first) && port_r_error.exists(second)
        && port_r_error[first] < port_r_error[second]) begin
      hits++;
    end
    wait_recorded(job);
    repeat (100) @(posedge clk);

    apb.read(MS_REG_ERR_INFO, info);
    apb.read(MS_REG_ERR_ADDR_LO, lo);
    apb.read(MS_REG_ERR_ADDR_HI, hi);
    tb_check(info[2:0] == MS_ERR_READ && int'(info[5:4]) == 3 && int'(info[7:6]) == job.slot
             && int'(info[9:8]) == job.err_resp[0] && {hi[7:0], lo} == first[39:0], $sformatf(
             "%s: log holds %08h at %010h, expected the first error at %010h",
             job.describe(), info, {hi[7:0], lo}, first));
    tb_check(info[31:16] == 2, $sformatf("%s: log counted %0d errors, expected 2",
                                         job.describe(), info[31:16]));
    tb_check(status_of(job) == MS_ST_RD_ERR, $sformatf("%s: status %0d with two read errors",
                                                       job.describe(), status_of(job)));
    sw.resume();
    service_now();
    wait_retired(job);
    memory.read_error.delete(second_beat);
    extra_errors++;
  end
endtask

// ----------------------------------------------------------------------------
// DONE[3] event and its W1C clear swept across each other. The irq pin,
// enabled for DONE[3] alone, shows when the bit was set and cleared.
// ----------------------------------------------------------------------------
function automatic void irq_span(output longint signed first, output longint signed last);
  first = -1;
  last  = -1;
  foreach (port_irq[c]) begin
    if (port_irq[c] === 1'b1) begin
      if (first < 0) first = longint'(c);
      last = longint'(c);
    end
  end
endfunction

// Places each try of a W1C sweep before, in or after the clear cycle. The
// bit is set in the cycle before irq is first sampled high, less the irq lag
// measured on the tries where the clear came later.
function automatic void classify_w1c(string name, int lag, longint signed set_at[$],
                                     longint unsigned write_at[$], bit stays[$],
                                     output int event_first, output int same_cycle,
                                     output int clear_first);
  event_first = 0;
  same_cycle  = 0;
  clear_first = 0;
  tb_check(lag >= 0, $sformatf("no try set %s ahead of its clear, so the irq lag is unknown",
                               name));
  foreach (stays[k]) begin
    if (!stays[k]) event_first++;
    else if (lag >= 0 && set_at[k] - 1 - lag == longint'(write_at[k])) same_cycle++;
    else if (lag >= 0 && set_at[k] - 1 - lag > longint'(write_at[k])) clear_first++;
    else begin
      tb_fail($sformatf("%s try %0d: stayed set, but was set in cycle %0d before its W1C", name,
                        k, set_at[k] - 1 - lag));
    end
  end
endfunction

task automatic concurrent_w1c(output int event_first, output int same_cycle,
                              output int clear_first);
  ms_tb_job jobs[$];
  int       lag;
  int       extra_errors;

  pick_jobs("w1c", 3, jobs);
  tb_check(jobs.size() >= 24, "the case needs 24 w1c jobs on ring 3");
  extra_errors = 0;
  sweep_w1c(EVENT_DONE, MS_IRQ_DONE_LSB + 3, -10, 24, jobs, extra_errors, event_first,
            same_cycle, clear_first, lag);
  $display("w1c: irq follows IRQ_STATUS after %0d cycles", lag);
endtask

// ----------------------------------------------------------------------------
// FENCE job behind a running job of another ring, and a job behind it
// ----------------------------------------------------------------------------
function automatic bit in_areas(ms_tb_job job, longint unsigned addr, int beats);
  longint unsigned last;
  longint unsigned y_run;
  longint unsigned start;
  last  = addr + 32 * longint'(beats);
  y_run = 4 * MS_SUBCARRIERS * job.ports() * job.rb_count();
  if (addr < job.h_base() + 48 * job.ports() * job.layers() * job.rb_count()
      && last > job.h_base()) return 1'b1;
  if (addr < job.noise_base() + 4 * job.rb_count() && last > job.noise_base()) return 1'b1;
  for (int t = 0; t < MS_SYMBOLS; t++) begin
    start = job.y_base() + longint'(t) * job.y_pitch();
    if (addr < start + y_run && last > start) return 1'b1;
  end
  return 1'b0;
endfunction

// First read of a job from one index of the read log on, skipping bursts
// whose beats it shares with another job of the group
function automatic longint signed first_read(ms_tb_job job, ms_tb_job others[$], int from);
  bit shared;
  for (int i = from; i < port_ar_addr.size(); i++) begin
    if (!in_areas(job, port_ar_addr[i], port_ar_beats[i])) continue;
    shared = 1'b0;
    foreach (others[k]) begin
      if (others[k] != job && in_areas(others[k], port_ar_addr[i], port_ar_beats[i])) shared = 1'b1;
    end
    if (!shared) return longint'(port_ar_cycle[i]);
  end
  return -1;
endfunction

task automatic concurrent_fence(output int hits);
  ms_tb_job               ahead  [$];
  ms_tb_job               fenced [$];
  ms_tb_job               trailing[$];
  ms_tb_job               group  [$];
  longint unsigned        gate;
  longint signed          start_before;
  longint signed          start_fenced;
  longint signed          start_after;
  longint unsigned        record;
  int                     from;
  bit                     seen;

  pick_jobs("fence_before", 0, ahead);
  pick_jobs("fence", 1, fenced);
  pick_jobs("fence_after", 2, trailing);
  tb_check(ahead.size() == 1 && fenced.size() == 1 && trailing.size() == 1,
           "the case needs one fence_before, fence and fence_after job");
  group = '{ahead[0], fenced[0], trailing[0]};
  hits  = 0;
  from  = port_ar_addr.size();

  // The earlier job stays alive on a held H read of its last RB
  gate = (ahead[0].h_base() + 96 * ahead[0].ports() * ahead[0].layers()) & ~longint'(31);
  memory.read_gate[gate] = 1'b1;
  sw.place(ahead[0]);
  record = ahead[0].cmpl_addr;
  port_w_last.delete(record);
  port_b.delete(record);
  sw.doorbell(0);
  for (int waited = 0; waited < STEP_CYCLES; waited++) begin
    if (first_read(ahead[0], group, from) >= 0) break;
    @(posedge clk);
  end
  sw.place(fenced[0]);
  port_ar.delete(fenced[0].desc_addr);
  sw.doorbell(1);
  sw.place(trailing[0]);
  sw.doorbell(2);

  repeat (3000) @(posedge clk);
  tb_check(first_read(fenced[0], group, from) < 0 && first_read(trailing[0], group, from) < 0,
           "a job behind the running job read its data before that job completed");
  @(negedge clk);
  memory.read_gate.delete(gate);
  wait_retired(ahead[0]);
  wait_retired(fenced[0]);
  wait_retired(trailing[0]);
  wait_port(port_w_last, record, "completion record", seen);

  start_before = first_read(ahead[0], group, from);
  start_fenced = first_read(fenced[0], group, from);
  start_after  = first_read(trailing[0], group, from);
  if (port_ar.exists(fenced[0].desc_addr) && seen
      && port_ar[fenced[0].desc_addr] < port_w_last[record]) begin
    hits++;
  end
  $display("fence: earlier job read from %0d, record written %0d, response %0d", start_before,
           port_w_last[record], port_b.exists(record) ? port_b[record] : 0);
  $display("fence: FENCE job read from %0d, later job from %0d", start_fenced, start_after);
  tb_check(seen && start_fenced > longint'(port_w_last[record]), $sformatf(
           "FENCE job read in cycle %0d, before the earlier job's record in %0d", start_fenced,
           seen ? port_w_last[record] : 0));
  tb_check(start_after >= start_fenced, $sformatf(
           "job behind the FENCE job read in cycle %0d, the FENCE job in %0d", start_after,
           start_fenced));
endtask

task automatic test_concurrent();
  int prod_hits;
  int prod_close;
  int record_hits;
  int record_close;
  int abort_first;
  int same_port_cycle;
  int error_first;
  int error_won;
  int abort_won;
  int double_hits;
  int extra_errors;
  int event_first;
  int same_cycle;
  int clear_first;
  int fence_hits;

  setup_rings();
  fork
    sw.service_loop();
  join_none

  concurrent_prod(prod_hits, prod_close);
  concurrent_abort_record(record_hits, record_close);
  concurrent_error_abort(abort_first, same_port_cycle, error_first, error_won, abort_won);
  concurrent_two_errors(double_hits, extra_errors);
  concurrent_w1c(event_first, same_cycle, clear_first);
  concurrent_fence(fence_hits);

  $display("concurrent: PROD during a fetch %0d (within 2 cycles of its data %0d)", prod_hits,
           prod_close);
  $display("concurrent: abort with a record response outstanding %0d (within 2 cycles %0d)",
           record_hits, record_close);
  $display("concurrent: abort before the error %0d, in its cycle %0d, after it %0d", abort_first,
           same_port_cycle, error_first);
  $display("concurrent: error and abort gave READ_ERROR %0d, ABORTED %0d", error_won, abort_won);
  $display("concurrent: two errors in one job %0d", double_hits);
  $display("concurrent: DONE event before its clear %0d, same cycle %0d, after %0d", event_first,
           same_cycle, clear_first);
  $display("concurrent: FENCE job fetched while an earlier job ran %0d", fence_hits);

  tb_check(prod_hits > 0, "no PROD write landed during a descriptor fetch");
  tb_check(record_hits > 0, "no abort landed with a completion response outstanding");
  tb_check(abort_first > 0 && error_first > 0 && error_won > 0 && abort_won > 0,
           "the error and abort sweep did not reach both orders and both outcomes");
  tb_check(double_hits == 2, "a job did not see both of its read errors");
  tb_check(event_first > 0 && same_cycle > 0 && clear_first > 0,
           "the W1C sweep missed the event before, in or after the clear cycle");
  tb_check(fence_hits > 0, "the FENCE job was not fetched while the earlier job ran");

  wait_jobs(JOB_CYCLES);
  closing_checks(extra_errors);
endtask

// ----------------------------------------------------------------------------
// Read channels held off for thousands of cycles
// ----------------------------------------------------------------------------
localparam int HOLD_CHANNEL_AR = 3;
localparam int HOLD_CHANNEL_R = 4;
localparam longint unsigned READ_HOLD_CYCLES = 2000;

bit read_hold_watch = 1'b0;
int read_hold_seen      [2];
bit read_hold_marked    [2];
int read_hold_shared    [2];
int read_hold_most_jobs [2];
int read_hold_most_reads[2];

// Jobs that own a read burst in flight, or the address waiting on AR
function automatic int jobs_reading(bit with_ar);
  int count;
  bit reading;
  count = 0;
  foreach (tc.jobs[i]) begin
    if (tc.jobs[i].state != JOB_POSTED) continue;
    reading = with_ar && axi_arvalid && in_areas(tc.jobs[i], axi_araddr, 1);
    for (int id = 0; id < MS_READ_TAGS && !reading; id++) begin
      if (u_axi.rd_active[id] && in_areas(tc.jobs[i], u_axi.rd_start[id], 1)) reading = 1'b1;
    end
    if (reading) count++;
  end
  return count;
endfunction

// Reads in flight during every AR and R stretch that stalled, sampled at its
// start and every 64 cycles after
always @(posedge clk) begin
  int channel;
  int jobs;
  if (read_hold_watch) begin
    for (int k = 0; k < 2; k++) begin
      channel = k == 0 ? HOLD_CHANNEL_AR : HOLD_CHANNEL_R;
      if (u_axi.stall_start[channel].size() > read_hold_seen[k]) begin
        read_hold_seen[k]   = u_axi.stall_start[channel].size();
        read_hold_marked[k] = 1'b0;
      end
      if (u_axi.stall_run[channel] != 0 && u_axi.stall_run[channel] % 64 == 1) begin
        jobs = jobs_reading(k == 0);
        if (jobs >= 2 && !read_hold_marked[k]) begin
          read_hold_shared[k]++;
          read_hold_marked[k] = 1'b1;
        end
        if (jobs > read_hold_most_jobs[k]) read_hold_most_jobs[k] = jobs;
        if (u_axi.rd_outstanding > read_hold_most_reads[k]) begin
          read_hold_most_reads[k] = u_axi.rd_outstanding;
        end
      end
    end
  end
end

task automatic test_read_hold();
  string           names   [2] = '{"AR", "R"};
  int              fewest  [2] = '{-1, -1};
  int              channel;
  int              stalls;
  longint unsigned fetched;
  ms_tb_job        job;

  read_hold_watch = 1'b1;
  test_run();
  read_hold_watch = 1'b0;

  for (int k = 0; k < 2; k++) begin
    channel = k == 0 ? HOLD_CHANNEL_AR : HOLD_CHANNEL_R;
    $display("read hold: %s held off %0d times with a transfer waiting, longest wait %0d cycles",
             names[k], u_axi.stall_start[channel].size(), u_axi.stall_longest[channel]);
    $display("read hold: %s stretches with reads of two jobs %0d, most jobs %0d, most reads %0d",
             names[k], read_hold_shared[k], read_hold_most_jobs[k], read_hold_most_reads[k]);
    tb_check(u_axi.stall_longest[channel] >= READ_HOLD_CYCLES, $sformatf(
             "%s never held a transfer for %0d cycles", names[k], READ_HOLD_CYCLES));
    tb_check(read_hold_shared[k] > 0, $sformatf(
             "no %s stretch held reads of two jobs", names[k]));
  end

  // Every OK job waits on both channels while it runs
  foreach (tc.jobs[i]) begin
    job = tc.jobs[i];
    if (job.state != JOB_DONE || job.record[MS_C_STATUS_LSB+:8] != MS_ST_OK) continue;
    tb_check(memory.read_seen.exists(job.desc_addr), $sformatf(
             "%s completed without a descriptor fetch", job.describe()));
    fetched = memory.read_seen[job.desc_addr];
    for (int k = 0; k < 2; k++) begin
      channel = k == 0 ? HOLD_CHANNEL_AR : HOLD_CHANNEL_R;
      stalls  = u_axi.stalls_between(channel, fetched, job.record_cycle);
      if (fewest[k] < 0 || stalls < fewest[k]) fewest[k] = stalls;
      tb_check(stalls >= 1, $sformatf("%s: %s never held off while it ran", job.describe(),
                                      names[k]));
    end
  end
  $display("read hold: fewest stalls seen by a job: AR %0d, R %0d", fewest[0], fewest[1]);
endtask

// ----------------------------------------------------------------------------
// Status and log updates that meet a clearing write
// ----------------------------------------------------------------------------
// The fetch error sweeps refetch one descriptor of ring 1, which stays
// posted until the end and then runs clean
ms_tb_job        race_fetch_job;
bit              race_fetch_posted = 1'b0;

// Arm one event: a held record response under an abort of ring 0, a held
// descriptor fetch of ring 1 that returns SLVERR, or a held record response
// of a ring 3 job with IRQ
task automatic arm_event(int kind, ms_tb_job job, output int gate, output longint unsigned key);
  bit seen;
  if (kind == EVENT_DONE) begin
    sw.place(job);
    key  = job.cmpl_addr;
    gate = GATE_RESPONSE;
    memory.response_gate[key] = 1'b1;
    port_w_last.delete(key);
    sw.doorbell(3);
    wait_port(port_w_last, key, "completion record", seen);
    repeat (30) @(posedge clk);
  end else if (kind == EVENT_ABORT) begin
    sw.place(job);
    key = job.cmpl_addr;
    gate = GATE_RESPONSE;
    memory.response_gate[key] = 1'b1;
    port_w_last.delete(key);
    port_b.delete(key);
    sw.doorbell(0);
    wait_port(port_w_last, key, "completion record", seen);
    repeat (20) @(posedge clk);
    abort_ring(0);
  end else begin
    if (!race_fetch_posted) sw.place(race_fetch_job);
    key  = race_fetch_job.desc_addr;
    gate = GATE_READ;
    memory.read_error[key] = MS_RESP_SLVERR;
    memory.read_gate[key]  = 1'b1;
    port_ar.delete(key);
    if (!race_fetch_posted) begin
      sw.doorbell(1);
      race_fetch_posted = 1'b1;
    end else begin
      sw.enable_ring(1);
    end
    wait_port(port_ar, key, "descriptor fetch", seen);
    repeat (30) @(posedge clk);
  end
endtask

// Outcome of the event, once its bit has been cleared or read
task automatic settle_event(int kind, ms_tb_job job, inout int extra_errors);
  bit [31:0] value;
  if (kind == EVENT_DONE) begin
    // A clear that followed the event leaves DONE[3] owed to the service
    // routine, which is not an error here
    sw.service();
    sw.owed[3] = 1'b0;
    read_ring(3, MS_RR_DONE, value);
    tb_check(int'(value[15:0]) == ((job.index + 1) & 16'hFFFF), $sformatf(
             "ring 3 DONE %0d after the record of index %0d", value[15:0], job.index));
    tb_check(job.state == JOB_DONE, $sformatf("%s not retired", job.describe()));
  end else if (kind == EVENT_ABORT) begin
    sw.service();
    wait_retired(job);
    tb_check(status_of(job) == MS_ST_OK, $sformatf(
             "%s: record handed over before the abort has status %0d", job.describe(),
             status_of(job)));
    read_ring(0, MS_RR_STATUS, value);
    tb_check(value[3:0] == 4'b0000, $sformatf("ring 0 STATUS %08h after ABORT_DONE", value));
    sw.enable_ring(0);
  end else begin
    read_ring(1, MS_RR_STATUS, value);
    tb_check(value[MS_RS_HALTED] && !value[MS_RS_ENABLED] && !value[MS_RS_BUSY], $sformatf(
             "ring 1 STATUS %08h after its descriptor fetch error", value));
    read_ring(1, MS_RR_FETCH, value);
    tb_check(int'(value[15:0]) == race_fetch_job.index, $sformatf(
             "ring 1 FETCH %0d after the fetch error of index %0d", value[15:0],
             race_fetch_job.index));
    // The log is read here because a cleared ERROR bit hides it from the
    // service routine
    sw.log_error();
    extra_errors += int'(sw.err_info_seen[$][31:16]);
    sw.service();
    tb_check(race_fetch_job.state == JOB_POSTED, $sformatf(
             "%s ran although every fetch of it failed", race_fetch_job.describe()));
  end
endtask

// Tries added near the clear cycle when a sweep has missed an outcome
localparam int SWEEP_RETRIES = 8;

// Target of try k of a sweep, in cycles from the clear to the event. Try 0
// measures the distance, the rest step from -tries/4 up in pairs.
function automatic int sweep_target(int k, int tries);
  return (k - 1) / 2 - (tries - 1) / 4;
endfunction

// Target of an added try: the first outcome still missing, or 99 when all
// three have been seen
function automatic int retry_target(int event_first, int same_cycle, int clear_first);
  if (same_cycle == 0) return 0;
  if (event_first == 0) return -1;
  if (clear_first == 0) return 1;
  return 99;
endfunction

// One try of a W1C sweep, with the write started lead cycles after the gate
// release. Gives the event cycle less the write cycle once the irq lag is
// known.
task automatic w1c_try(int kind, int bit_index, ms_tb_job job, int lead, inout int lag,
                       inout int extra_errors, ref longint signed set_at[$],
                       ref longint unsigned write_at[$], ref bit stays[$],
                       output longint signed offset, output bit known);
  int                     gate;
  longint unsigned        key;
  longint unsigned        written;
  longint signed          high_first;
  longint signed          high_last;
  bit              [31:0] value;

  port_apb_write.delete(MS_REG_IRQ_STATUS);
  arm_event(kind, job, gate, key);
  apb.read(MS_REG_IRQ_STATUS, value);
  tb_check(value[bit_index] == 1'b0, $sformatf(
           "IRQ_STATUS bit %0d set before its event, IRQ_STATUS %08h", bit_index, value));

  port_irq.delete();
  port_irq_watch = 1'b1;
  release_and_write(gate, key, lead, MS_REG_IRQ_STATUS, 32'h1 << bit_index);
  repeat (40) @(posedge clk);
  port_irq_watch = 1'b0;
  written = port_apb_write[MS_REG_IRQ_STATUS];
  apb.read(MS_REG_IRQ_STATUS, value);
  irq_span(high_first, high_last);

  tb_check(high_first >= 0 || value[bit_index], $sformatf(
           "IRQ_STATUS bit %0d: event lost against the W1C write of cycle %0d", bit_index,
           written));
  tb_check(value[bit_index] == (cpu.irq === 1'b1), $sformatf(
           "IRQ_STATUS %08h with irq %b", value, cpu.irq));
  if (high_first >= 0 && !value[bit_index]) begin
    if (lag < 0) lag = int'(high_last - longint'(written));
    tb_check(high_last - longint'(written) == longint'(lag), $sformatf(
             "irq fell %0d cycles after the W1C write, earlier %0d",
             high_last - longint'(written), lag));
  end
  known  = lag >= 0 && high_first >= 0;
  offset = known ? high_first - 1 - lag - longint'(written) : 0;
  set_at.push_back(high_first);
  write_at.push_back(written);
  stays.push_back(value[bit_index]);
  settle_event(kind, job, extra_errors);
endtask

// An event on one IRQ_STATUS bit against a W1C write of that bit, with
// IRQ_ENABLE holding the bit alone. The bit must stay set unless the event
// came first, and no event may be lost.
//
// The writes are aimed at the event, not at the gate release. The memory
// answers a released gate in the next cycle, each try measures how far the
// event fell from its clear, and the next try takes its lead from that
// distance. Outcomes still missing after the sweep get up to SWEEP_RETRIES
// more tries (fewer where the sweep runs out of jobs).
task automatic sweep_w1c(int kind, int bit_index, int first_lead, int tries, ms_tb_job jobs[$],
                         inout int extra_errors, output int event_first, output int same_cycle,
                         output int clear_first, output int lag);
  ms_tb_job               job;
  int                     lead;
  int                     target;
  int                     distance;
  int                     missed;
  int                     seen      [3];
  bit                     aimed;
  bit                     known;
  bit                     gate_first;
  longint signed          offset;
  longint signed          set_at     [$];
  longint unsigned        write_at   [$];
  bit                     stays      [$];

  lag        = -1;
  aimed      = 1'b0;
  distance   = 0;
  missed     = 0;
  seen       = '{0, 0, 0};
  gate_first = u_axi.gate_first;
  u_axi.gate_first = 1'b1;
  sw.pause();
  sw.enable_interrupts(32'h1 << bit_index);

  for (int k = 0; k < tries + SWEEP_RETRIES; k++) begin
    if (kind != EVENT_FETCH && k >= jobs.size()) break;
    target = k < tries ? sweep_target(k, tries) : retry_target(seen[0], seen[1], seen[2]);
    if (target == 99) break;
    lead = -first_lead;
    if (k > 0) lead = aimed ? distance - target : -(first_lead + k / 2);

    job = kind == EVENT_FETCH ? race_fetch_job : jobs[k];
    w1c_try(kind, bit_index, job, lead, lag, extra_errors, set_at, write_at, stays, offset, known);
    if (!stays[$]) seen[0]++;
    else if (known && offset == 0) seen[1]++;
    else if (known && offset > 0) seen[2]++;
    if (known && k > 0 && aimed && offset != longint'(target)) missed++;
    if (known) begin
      distance = int'(offset) + lead;
      aimed    = 1'b1;
    end
    $display("[%0t] w1c bit %0d: event %0d cycles after the clear, aimed at %0d", $time,
             bit_index, offset, k == 0 ? offset : target);
  end

  classify_w1c($sformatf("IRQ_STATUS bit %0d", bit_index), lag, set_at, write_at, stays,
               event_first, same_cycle, clear_first);
  $display("w1c bit %0d: %0d tries, %0d off their aim", bit_index, stays.size(), missed);
  u_axi.gate_first = gate_first;
  sw.enable_interrupts(32'h1FFF);
  sw.resume();
endtask

// A descriptor fetch error against an ERR_CLEAR write. The ERROR bit, alone
// in IRQ_ENABLE, gives the cycle in which the log took the error. An error
// before the clear is wiped, one in the clear cycle or later is kept. The
// writes are aimed at the error as in sweep_w1c.
task automatic sweep_err_clear(int first_lead, int tries, int lag, inout int extra_errors,
                               output int error_first, output int same_cycle,
                               output int clear_first);
  int                     gate;
  int                     lead;
  int                     target;
  int                     distance;
  int                     missed;
  bit                     gate_first;
  longint unsigned        key;
  longint unsigned        written;
  longint signed          high_first;
  longint signed          high_last;
  longint signed          logged_at;
  bit              [31:0] value;
  bit              [31:0] info;
  bit              [31:0] lo;
  bit              [31:0] hi;

  error_first = 0;
  same_cycle  = 0;
  clear_first = 0;
  distance    = 0;
  missed      = 0;
  gate_first  = u_axi.gate_first;
  u_axi.gate_first = 1'b1;
  sw.pause();
  sw.enable_interrupts(32'h1 << MS_IRQ_ERROR);

  for (int k = 0; k < tries + SWEEP_RETRIES; k++) begin
    target = k < tries ? sweep_target(k, tries) : retry_target(error_first, same_cycle,
                                                               clear_first);
    if (target == 99) break;
    lead = k == 0 ? -first_lead : distance - target;

    port_apb_write.delete(MS_REG_ERR_CLEAR);
    arm_event(EVENT_FETCH, race_fetch_job, gate, key);
    apb.read(MS_REG_ERR_INFO, info);
    tb_check(info == 0, $sformatf("ERR_INFO %08h before the try", info));

    port_irq.delete();
    port_irq_watch = 1'b1;
    release_and_write(gate, key, lead, MS_REG_ERR_CLEAR, 32'h1);
    repeat (40) @(posedge clk);
    port_irq_watch = 1'b0;
    written = port_apb_write[MS_REG_ERR_CLEAR];
    irq_span(high_first, high_last);
    apb.read(MS_REG_ERR_INFO, info);
    apb.read(MS_REG_ERR_ADDR_LO, lo);
    apb.read(MS_REG_ERR_ADDR_HI, hi);

    tb_check(high_first >= 0, "the fetch error set no ERROR bit");
    logged_at = high_first - 1 - lag;
    if (logged_at < longint'(written)) begin
      error_first++;
      tb_check(info == 0 && {hi[7:0], lo} == 0, $sformatf(
               "ERR_INFO %08h at %010h after a clear that followed the error", info,
               {hi[7:0], lo}));
    end else begin
      if (logged_at == longint'(written)) same_cycle++;
      else clear_first++;
      tb_check(info[2:0] == MS_ERR_FETCH && info[5:4] == 2'd1 && info[7:6] == 2'd0
               && info[9:8] == MS_RESP_SLVERR && info[31:16] == 1 && {hi[7:0], lo} == key[39:0],
               $sformatf({"ERR_INFO %08h at %010h with the error %0d cycles after the clear, ",
                          "expected the fetch error at %010h counted once"},
                         info, {hi[7:0], lo}, logged_at - longint'(written), key));
    end
    if (k > 0 && logged_at - longint'(written) != longint'(target)) missed++;
    distance = int'(logged_at - longint'(written)) + lead;
    $display("[%0t] error and clear: error %0d cycles after the clear, aimed at %0d, ERR_INFO %08h",
             $time, logged_at - longint'(written), k == 0 ? logged_at - longint'(written) : target,
             info);

    apb.read(MS_REG_IRQ_STATUS, value);
    tb_check(value[MS_IRQ_ERROR], $sformatf("ERROR not set after a fetch error, IRQ_STATUS %08h",
                                            value));
    settle_event(EVENT_FETCH, race_fetch_job, extra_errors);
  end
  $display("error and clear: %0d tries, %0d off their aim", error_first + same_cycle + clear_first,
           missed);
  u_axi.gate_first = gate_first;
  sw.enable_interrupts(32'h1FFF);
  sw.resume();
endtask

// ----------------------------------------------------------------------------
// Abort while the W beat of the ring's completion record is held
// ----------------------------------------------------------------------------
task automatic abort_data_held(ms_tb_job single[$], ms_tb_job wide, output int hits,
                               output int close);
  int                     leads  [6] = '{0, 0, -1, -2, -3, 1};
  bit                     hold   [6] = '{1, 1, 0, 0, 0, 0};
  ms_tb_job               job;
  ms_tb_job               behind;
  longint unsigned        record;
  longint unsigned        aborted;
  longint unsigned        finished;
  longint unsigned        waited;
  bit                     seen;
  bit              [31:0] value;

  hits  = 0;
  close = 0;
  foreach (leads[k]) begin
    job    = single[k];
    behind = k == 1 ? wide : null;
    sw.place(job);
    if (behind != null) sw.place(behind);
    record = job.cmpl_addr;
    memory.data_gate[record] = 1'b1;
    port_aw.delete(record);
    port_w_last.delete(record);
    port_b.delete(record);
    port_apb_write.delete(ctrl_reg(0));
    sw.doorbell(0);
    wait_port(port_aw, record, "completion record address", seen);
    repeat (60) @(posedge clk);
    sw.pause();

    if (hold[k]) begin
      abort_ring(0);
      for (waited = 0; waited < 600; waited += 20) begin
        tb_check(axi_wvalid === 1'b1 && !port_w_last.exists(record), $sformatf(
                 "the W beat of the record of %s was dropped during the abort", job.describe()));
        apb.read(MS_REG_IRQ_STATUS, value);
        tb_check(value[MS_IRQ_ABORT_LSB+0] == 1'b0, $sformatf(
                 "ABORT_DONE[0] set with the W beat of the record of %s held", job.describe()));
        read_ring(0, MS_RR_STATUS, value);
        tb_check(value[MS_RS_ABORTING] && value[MS_RS_BUSY] && !value[MS_RS_ENABLED], $sformatf(
                 "ring 0 STATUS %08h during an abort with a record W beat held", value));
        read_ring(0, MS_RR_DONE, value);
        tb_check(int'(value[15:0]) == job.index, $sformatf(
                 "ring 0 DONE %0d before the record of index %0d was written", value[15:0],
                 job.index));
        repeat (14) @(posedge clk);
      end
      @(negedge clk);
      memory.data_gate.delete(record);
    end else begin
      release_and_write(GATE_DATA, record, leads[k], ctrl_reg(0),
                        (32'(sw.weight[0]) << MS_RC_WEIGHT_LSB) | (32'h1 << MS_RC_ABORT));
    end

    finished = 0;
    for (waited = 0; waited < STEP_CYCLES && finished == 0; waited++) begin
      apb.read(MS_REG_IRQ_STATUS, value);
      if (value[MS_IRQ_ABORT_LSB+0]) finished = cycle;
    end
    sw.resume();
    aborted = port_apb_write.exists(ctrl_reg(0)) ? port_apb_write[ctrl_reg(0)] : 0;
    wait_port(port_b, record, "record response", seen);
    tb_check(finished != 0 && seen && finished > port_b[record], $sformatf(
             "ABORT_DONE[0] seen in cycle %0d, record response of %s in cycle %0d", finished,
             job.describe(), seen ? port_b[record] : 0));
    if (seen && port_w_last.exists(record) && aborted >= port_aw[record]
        && aborted < port_w_last[record]) begin
      hits++;
      if (port_w_last[record] - aborted <= 2) close++;
    end

    wait_retired(job);
    if (behind != null) wait_retired(behind);
    tb_check(status_of(job) == MS_ST_OK, $sformatf(
             "%s: record with its W beat held at the abort has status %0d", job.describe(),
             status_of(job)));
    read_ring(0, MS_RR_STATUS, value);
    tb_check(value[3:0] == 4'b0000, $sformatf("ring 0 STATUS %08h after ABORT_DONE", value));
    sw.enable_ring(0);
  end
endtask

task automatic test_races();
  ms_tb_job all       [$];
  ms_tb_job single    [$];
  ms_tb_job wide      [$];
  ms_tb_job abortable [$];
  ms_tb_job fetching  [$];
  string    names     [3] = '{"ABORT_DONE[0]", "HALTED[1]", "ERROR"};
  int       counts    [3][3];
  int       lags      [3];
  int       data_hits;
  int       data_close;
  int       error_first;
  int       same_cycle;
  int       clear_first;
  int       extra_errors;

  select_jobs("abortable", all);
  foreach (all[i]) begin
    if (all[i].ring == 0 && all[i].rb_count() == 1) single.push_back(all[i]);
    if (all[i].ring == 0 && all[i].rb_count() > 1) wide.push_back(all[i]);
  end
  pick_jobs("w1c", 0, abortable);
  pick_jobs("fetch", 1, fetching);
  tb_check(single.size() >= 6 && wide.size() >= 1 && abortable.size() >= 36
           && fetching.size() == 1,
           {"the case needs six 1-RB and one 4-RB abortable jobs and 36 w1c jobs on ring 0, ",
            "one fetch job on ring 1"});
  race_fetch_job = fetching[0];
  extra_errors   = 0;

  setup_rings();
  fork
    sw.service_loop();
  join_none

  abort_data_held(single, wide[0], data_hits, data_close);
  sweep_w1c(EVENT_ABORT, MS_IRQ_ABORT_LSB + 0, -12, 36, abortable, extra_errors, counts[0][0],
            counts[0][1], counts[0][2], lags[0]);
  sweep_w1c(EVENT_FETCH, MS_IRQ_HALT_LSB + 1, -16, 36, abortable, extra_errors, counts[1][0],
            counts[1][1], counts[1][2], lags[1]);
  sweep_w1c(EVENT_FETCH, MS_IRQ_ERROR, -16, 36, abortable, extra_errors, counts[2][0],
            counts[2][1], counts[2][2], lags[2]);
  sweep_err_clear(-16, 36, lags[2], extra_errors, error_first, same_cycle, clear_first);

  // The descriptor that failed every fetch now runs clean
  memory.read_error.delete(race_fetch_job.desc_addr);
  sw.enable_ring(1);

  $display("races: abort with the record W beat held %0d (within 2 cycles of the beat %0d)",
           data_hits, data_close);
  for (int b = 0; b < 3; b++) begin
    $display("races: %s event before its clear %0d, same cycle %0d, after %0d (irq lag %0d)",
             names[b], counts[b][0], counts[b][1], counts[b][2], lags[b]);
    tb_check(counts[b][0] > 0 && counts[b][1] > 0 && counts[b][2] > 0, $sformatf(
             "the %s sweep missed the event before, in or after the clear cycle", names[b]));
  end
  $display("races: error before ERR_CLEAR %0d, same cycle %0d, after %0d", error_first,
           same_cycle, clear_first);
  tb_check(data_hits > 0, "no abort landed with the record W beat held");
  tb_check(error_first > 0 && same_cycle > 0 && clear_first > 0,
           "the ERR_CLEAR sweep missed the error before, in or after the clear cycle");

  wait_jobs(JOB_CYCLES);
  closing_checks(extra_errors);
endtask

// ----------------------------------------------------------------------------
// Grant order of the weighted round robin, from the descriptor fetches
// ----------------------------------------------------------------------------
localparam int WRR_SETTINGS = 3;
// Grants are counted from this many cycles after the last doorbell, so that
// every ring's PROD has reached the arbiter
localparam longint unsigned WRR_SETTLE_CYCLES = 10;
localparam int              WRR_STEADY_CYCLES = 200;

function automatic int ring_of_fetch(longint unsigned addr);
  for (int r = 0; r < MS_RINGS; r++) begin
    if (sw.configured[r] && addr >= sw.base[r]
        && addr < sw.base[r] + (longint'(MS_DESC_W / 8) << sw.size[r])) return r;
  end
  return -1;
endfunction

// Rings in the window take runs of exactly their weight (0 counts as 1) in
// ring order. The first run may have begun before the window, and the window
// ends at the grant that takes a ring's last posted job.
task automatic check_grants(int setting, int weights[MS_RINGS], bit enabled[MS_RINGS],
                            int posted[MS_RINGS], int from, longint unsigned opened,
                            output int rounds);
  int            fetched [MS_RINGS];
  int            grants  [$];
  int            run_ring[$];
  int            run_size[$];
  bit            active  [MS_RINGS];
  int            ring;
  int            next;
  int            weight;
  bit            closed;

  foreach (fetched[r]) fetched[r] = 0;
  foreach (active[r]) active[r] = enabled[r] && posted[r] > 0;
  closed = 1'b0;
  for (int i = from; i < port_ar_addr.size(); i++) begin
    ring = ring_of_fetch(port_ar_addr[i]);
    if (ring < 0) continue;
    tb_check(active[ring], $sformatf(
             "setting %0d: grant to ring %0d, which is disabled or has no work", setting, ring));
    fetched[ring]++;
    if (port_ar_cycle[i] > opened && !closed) grants.push_back(ring);
    if (active[ring] && fetched[ring] == posted[ring]) closed = 1'b1;
  end

  foreach (grants[i]) begin
    if (i == 0 || grants[i] != grants[i-1]) begin
      run_ring.push_back(grants[i]);
      run_size.push_back(1);
    end else begin
      run_size[run_size.size()-1]++;
    end
  end

  rounds = 0;
  foreach (run_ring[k]) begin
    ring   = run_ring[k];
    weight = weights[ring] == 0 ? 1 : weights[ring];
    if (k > 0 && k < run_ring.size() - 1) begin
      tb_check(run_size[k] == weight, $sformatf(
               "setting %0d: ring %0d took %0d grants in a row, weight %0d", setting, ring,
               run_size[k], weights[ring]));
    end else begin
      tb_check(run_size[k] <= weight, $sformatf(
               "setting %0d: ring %0d took %0d grants in a row, weight %0d", setting, ring,
               run_size[k], weights[ring]));
    end
    if (k > 0) begin
      next = (run_ring[k-1] + 1) % MS_RINGS;
      while (!active[next]) next = (next + 1) % MS_RINGS;
      tb_check(ring == next, $sformatf("setting %0d: ring %0d granted after ring %0d, expected %0d",
                                       setting, ring, run_ring[k-1], next));
      if (ring == run_ring[0] && k < run_ring.size() - 1) rounds++;
    end
  end
  $display("wrr: setting %0d weights %0d %0d %0d %0d, %0d grants in the window, %0d full rounds",
           setting, weights[0], weights[1], weights[2], weights[3], grants.size(), rounds);
endtask

task automatic test_wrr();
  int              weights [WRR_SETTINGS][MS_RINGS] = '{
      '{1, 1, 1, 1}, '{2, 0, 3, 1}, '{3, 2, 4, 1}
  };
  bit              enabled [WRR_SETTINGS][MS_RINGS] = '{
      '{1, 1, 1, 1}, '{1, 1, 1, 1}, '{1, 0, 1, 1}
  };
  ms_tb_job        jobs    [$];
  int              posted  [MS_RINGS];
  int              rounds;
  int              from;
  longint unsigned opened;
  bit [11:0]       prod_reg;
  bit              busy;

  setup_rings();
  fork
    sw.service_loop();
  join_none

  for (int s = 0; s < WRR_SETTINGS; s++) begin
    for (int r = 0; r < MS_RINGS; r++) begin
      sw.weight[r] = weights[s][r];
      if (enabled[s][r]) sw.enable_ring(r);
      else apb.write(ctrl_reg(r), 32'(weights[s][r]) << MS_RC_WEIGHT_LSB);
    end
    select_jobs($sformatf("wrr%0d", s), jobs);
    foreach (posted[r]) posted[r] = 0;
    foreach (jobs[i]) posted[jobs[i].ring]++;
    for (int r = 0; r < MS_RINGS; r++) begin
      tb_check(posted[r] <= sw.space(r), $sformatf("setting %0d: ring %0d cannot hold %0d jobs",
                                                   s, r, posted[r]));
      port_apb_write.delete(ms_tb_software::ring_reg(r, MS_RR_PROD));
    end

    from = port_ar_addr.size();
    sw.post(jobs, JOB_CYCLES);
    opened = 0;
    for (int r = 0; r < MS_RINGS; r++) begin
      prod_reg = ms_tb_software::ring_reg(r, MS_RR_PROD);
      if (port_apb_write.exists(prod_reg) && port_apb_write[prod_reg] > opened) begin
        opened = port_apb_write[prod_reg];
      end
    end
    opened += WRR_SETTLE_CYCLES;

    // A disabled ring's jobs wait until the others are fetched
    for (longint unsigned waited = 0; waited < JOB_CYCLES; waited++) begin
      busy = 1'b0;
      for (int r = 0; r < MS_RINGS; r++) begin
        if (enabled[s][r] && sw.waiting[r].size() != 0) busy = 1'b1;
      end
      if (!busy) break;
      @(posedge clk);
    end
    check_grants(s, weights[s], enabled[s], posted, from, opened, rounds);
    tb_check(rounds >= 3, $sformatf("setting %0d: %0d full rounds checked, expected 3 or more",
                                    s, rounds));
    for (int r = 0; r < MS_RINGS; r++) if (!enabled[s][r]) sw.enable_ring(r);
    wait_jobs(JOB_CYCLES);
  end
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Reset at chosen points of a job's life
// ----------------------------------------------------------------------------
localparam longint unsigned POINT_CYCLES = 60_000;
localparam int POINT_HELD_CYCLES = 16;

ms_tb_job point_queue[MS_RINGS][$];
ms_tb_job clean_queue[MS_RINGS][$];

task automatic take_jobs(ref ms_tb_job queue[MS_RINGS][$], input int ring, input int count,
                         inout ms_tb_job jobs[$]);
  tb_check(queue[ring].size() >= count, $sformatf("the case ran out of jobs on ring %0d", ring));
  for (int i = 0; i < count && queue[ring].size() != 0; i++) jobs.push_back(queue[ring].pop_front());
endtask

// The first access after the release is a read of ID or a write of
// IRQ_ENABLE, and both are held until the internal release
task automatic release_with_access(bit write);
  bit [31:0] value;
  apb.allow_waits = 1'b1;
  fork
    begin
      @(negedge clk);
      rst_n = 1'b1;
    end
    if (write) apb.write(MS_REG_IRQ_ENABLE, 32'h0000_0A5A);
    else apb.read(MS_REG_ID, value);
  join
  apb.allow_waits = 1'b0;
  if (write) apb.read_expect(MS_REG_IRQ_ENABLE, 32'h0000_0A5A);
  else tb_check(value == MS_ID_VALUE, $sformatf("ID read in the first cycle after reset is %08h",
                                                value));
endtask

task automatic check_reset_state(bit enable_written);
  bit [31:0] value;
  apb.read_expect(MS_REG_IRQ_STATUS, 0);
  apb.read_expect(MS_REG_IRQ_ENABLE, enable_written ? 32'h0000_0A5A : 0);
  apb.read_expect(MS_REG_ERR_INFO, 0);
  apb.read_expect(MS_REG_ERR_ADDR_LO, 0);
  apb.read_expect(MS_REG_ERR_ADDR_HI, 0);
  tb_check(cpu.irq === 1'b0, "irq high after reset");
  for (int r = 0; r < MS_RINGS; r++) begin
    for (int offset = 0; offset <= int'(MS_RR_STATUS); offset += 4) begin
      read_ring(r, 6'(offset), value);
      tb_check(value == 0, $sformatf("ring %0d register %02h reads %08h after reset", r, offset,
                                     value));
    end
  end
  for (int s = 0; s < MS_SLOTS; s++) begin
    for (int offset = 0; offset <= 'h44; offset += 4) begin
      apb.read_expect(MS_REG_SLOT0 + MS_REG_SLOT_STRIDE * 12'(s) + 12'(offset), 0);
    end
  end
endtask

// Holds the driver and the APB port, so nothing runs between the trigger and
// the falling rst_n
task automatic reset_here(int cycles);
  apb.lock.get();
  apply_reset(cycles);
  sb.abandon();
  sw.forget();
  port_aw_open.delete();
  port_b_open.delete();
  apb.lock.put();
endtask

// Each trigger is sampled on the falling edge, so a handshake it sees takes
// place on the next rising edge, before rst_n falls
task automatic wait_point(string point, ms_tb_job jobs[$], output bit reached);
  longint unsigned waited;
  int              id;
  int              last_id;
  bit              last_open;
  int              run;
  int              write_errors;
  bit [31:0]       value;

  reached      = 1'b0;
  write_errors = memory.werr_addr.size();
  id           = -1;
  last_id      = -1;
  last_open    = 1'b0;
  run          = 0;
  case (point)
    "fetch_held": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        reached = axi_arvalid && axi_arready && axi_araddr == jobs[0].desc_addr;
      end
      repeat ($urandom_range(40, 1)) @(negedge clk);
    end

    "fetch_beat": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        if (axi_arvalid && axi_arready && axi_araddr == jobs[1].desc_addr) id = int'(axi_arid);
        reached = id >= 0 && axi_rvalid && axi_rready && int'(axi_rid) == id && !axi_rlast;
      end
    end

    "reads_interleaved": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        if (axi_rvalid && axi_rready) begin
          reached = !axi_rlast && last_open && int'(axi_rid) != last_id
                    && u_axi.rd_outstanding >= 8;
          last_id   = int'(axi_rid);
          last_open = !axi_rlast;
        end
      end
    end

    "w_half", "short": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        reached = axi_wvalid && axi_wready && !axi_wlast && u_axi.rd_outstanding >= 2;
      end
    end

    "aw_accepted": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        reached = axi_awvalid && axi_awready && !(axi_wvalid && axi_wready)
                  && !sb.in_completion_area(axi_awaddr);
      end
    end

    "record_aw": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        reached = axi_awvalid && axi_awready && !(axi_wvalid && axi_wready)
                  && sb.in_completion_area(axi_awaddr);
      end
    end

    "record_b": begin
      for (waited = 0; jobs[0].state == JOB_POSTED && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
      end
      reached = jobs[0].state == JOB_RECORDED;
      repeat ($urandom_range(20, 1)) @(negedge clk);
    end

    "abort_drain": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        reached = u_axi.rd_outstanding >= 8;
      end
      foreach (jobs[i]) if (jobs[i].ring == 0) jobs[i].role = "abortable";
      abort_ring(0);
      read_ring(0, MS_RR_STATUS, value);
      $display("[%0t] reset_points: ring 0 STATUS %08h after its abort, %0d reads in flight", $time,
               value, u_axi.rd_outstanding);
      reached = reached && value[MS_RS_ABORTING];
      repeat ($urandom_range(6, 0)) @(negedge clk);
    end

    "fetch_halt", "cmpl_halt": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        reached = point == "fetch_halt" ? memory.error_seen.exists(jobs[1].desc_addr)
                                        : memory.werr_addr.size() > write_errors;
      end
      repeat ($urandom_range(200, 5)) @(negedge clk);
      read_ring(0, MS_RR_STATUS, value);
      tb_check(value[MS_RS_HALTED] && !value[MS_RS_ENABLED], $sformatf(
               "ring 0 STATUS %08h before the reset of point %s", value, point));
    end

    "aw_held", "w_held", "b_held": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        case (point)
          "aw_held": run = axi_awvalid && !axi_awready && u_axi.aw_forced ? run + 1 : 0;
          "w_held":  run = axi_wvalid && !axi_wready && u_axi.w_forced ? run + 1 : 0;
          // Channel 2 of the memory model is B
          default:   run = u_axi.stall_run[2] != 0 ? run + 1 : 0;
        endcase
        reached = run >= POINT_HELD_CYCLES;
      end
    end

    // Between two passes of a PERMUTE vector, so the reset cuts it
    "mid_vector": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        reached = `TB_LAUNCH_SCOPE.rot_vec_valid === 1'b1
                  && `TB_LAUNCH_SCOPE.rot_vec_marker === 1'b0
                  && `TB_LAUNCH_SCOPE.rot_vec_pass_last === 1'b0;
      end
    end

    // With some but not all decomposition parts of a PERMUTE tile full
    "parts_filling": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        reached = `TB_LAUNCH_SCOPE.sqrd_dec_fill_done === 1'b1
                  && `TB_LAUNCH_SCOPE.sqrd_dec_fill_info[MS_TINFO_PERMUTE] === 1'b1
                  && `TB_LAUNCH_SCOPE.sqrd_dec_fill_info[MS_TINFO_PART_LAST] === 1'b0;
      end
      repeat ($urandom_range(40, 1)) @(negedge clk);
    end

    "back_to_back", "sync_window": begin
      for (waited = 0; !reached && waited < POINT_CYCLES; waited++) begin
        @(negedge clk);
        reached = memory.write_beats >= 4 && u_axi.rd_outstanding >= 4;
      end
    end

    default: tb_fail($sformatf("unknown reset point %s", point));
  endcase
endtask

task automatic reset_point(string point, int number, int reset_cycles);
  ms_tb_job        jobs        [$];
  ms_tb_job        clean       [$];
  bit              reached;
  bit              write_first;
  int              gap;
  longint unsigned marked;

  write_first = number % 2 == 1;
  sw.pause();
  take_jobs(point_queue, 0, 2, jobs);
  take_jobs(point_queue, 2, 1, jobs);

  // Gates and errors on addresses of the jobs about to be posted
  marked = 0;
  case (point)
    "fetch_held": begin
      marked = sw.entry_addr(sw.base[0], 0, sw.prod[0], MS_DESC_W / 8);
      memory.read_gate[marked] = 1'b1;
    end
    "fetch_halt": begin
      marked = sw.entry_addr(sw.base[0], 0, sw.prod[0] + 1, MS_DESC_W / 8);
      memory.read_error[marked] = MS_RESP_SLVERR;
      memory.error_seen.delete(marked);
    end
    "record_b": begin
      marked = sw.entry_addr(sw.cmpl[0], 0, sw.prod[0], MS_CMPL_W / 8);
      memory.response_gate[marked] = 1'b1;
    end
    "cmpl_halt": begin
      marked = sw.entry_addr(sw.cmpl[0], 0, sw.prod[0], MS_CMPL_W / 8);
      memory.write_error[marked] = MS_RESP_SLVERR;
    end
    default: ;
  endcase

  sw.post(jobs, JOB_CYCLES);
  wait_point(point, jobs, reached);
  tb_check(reached, $sformatf("reset point %s was not reached", point));
  $display("[%0t] reset_points: %s, %0d reads in flight, %0d write beats so far", $time, point,
           u_axi.rd_outstanding, memory.write_beats);

  reset_here(point == "short" ? 1 : reset_cycles);
  if (marked != 0) begin
    memory.read_gate.delete(marked);
    memory.read_error.delete(marked);
    memory.response_gate.delete(marked);
    memory.write_error.delete(marked);
  end

  // Further resets while the block comes out of the last one
  if (point == "back_to_back") begin
    for (int k = 0; k < 3; k++) begin
      release_with_access(1'b0);
      gap = $urandom_range(3, 0);
      repeat (gap) @(negedge clk);
      reset_here($urandom_range(4, 1));
    end
  end else if (point == "sync_window") begin
    for (int high = 1; high <= 2; high++) begin
      @(negedge clk);
      rst_n = 1'b1;
      repeat (high) @(negedge clk);
      rst_n = 1'b0;
      repeat (2) @(negedge clk);
    end
  end

  release_with_access(write_first);
  check_reset_state(write_first);

  sw.resume();
  setup_rings();
  take_jobs(clean_queue, 0, 1, clean);
  take_jobs(clean_queue, 2, 1, clean);
  sw.post(clean, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
endtask

task automatic test_reset_points();
  string    list;
  string    points [$];
  int       reset_cycles;
  int       start;
  ms_tb_job all    [$];

  if (!$value$plusargs("reset_points=%s", list)) begin
    list = {"fetch_held:fetch_beat:reads_interleaved:w_half:aw_accepted:record_aw:record_b:",
            "abort_drain:fetch_halt:cmpl_halt:back_to_back:sync_window:short"};
  end
  if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 5;
  start = 0;
  for (int i = 0; i <= list.len(); i++) begin
    if (i == list.len() || list[i] == ":") begin
      if (i > start) points.push_back(list.substr(start, i - 1));
      start = i + 1;
    end
  end

  for (int r = 0; r < MS_RINGS; r++) begin
    pick_jobs("point", r, all);
    point_queue[r] = all;
    pick_jobs("clean", r, all);
    clean_queue[r] = all;
  end

  setup_rings();
  fork
    sw.service_loop();
  join_none
  foreach (points[i]) reset_point(points[i], i, reset_cycles);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// FENCE against the write response of an earlier record
// ----------------------------------------------------------------------------
localparam longint unsigned FENCE_HOLD_CYCLES = 1500;

function automatic bit slot_holds(ms_tb_job job, bit [31:0] status[MS_SLOTS],
                                  bit [31:0] index[MS_SLOTS]);
  for (int s = 0; s < MS_SLOTS; s++) begin
    if (status[s][8] && int'(status[s][11:10]) == job.ring && int'(index[s][15:0]) == job.index)
      return 1'b1;
  end
  return 1'b0;
endfunction

task automatic post_one(ms_tb_job job);
  sw.place(job);
  sw.doorbell(job.ring);
endtask

// The record of one earlier job has its response held while the FENCE job is
// posted, either behind the earlier jobs or once the held record is written
task automatic fence_try(int number, ms_tb_job earlier[$], int held, ms_tb_job fenced,
                         ms_tb_job later, bit early, output bit hit);
  ms_tb_job               group     [$];
  bit              [31:0] status    [MS_SLOTS];
  bit              [31:0] index     [MS_SLOTS];
  longint unsigned        record;
  longint signed          start_fenced;
  longint signed          start_later;
  int                     from;
  bit                     seen;

  group = earlier;
  group.push_back(fenced);
  group.push_back(later);
  from = port_ar_addr.size();
  hit  = 1'b0;

  // Earlier jobs start in posting order
  foreach (earlier[i]) begin
    sw.place(earlier[i]);
    if (i == held) begin
      record = earlier[i].cmpl_addr;
      memory.response_gate[record] = 1'b1;
      port_w_last.delete(record);
      port_b.delete(record);
    end
    sw.doorbell(earlier[i].ring);
    for (int waited = 0; waited < STEP_CYCLES; waited++) begin
      if (first_read(earlier[i], group, from) >= 0) break;
      @(posedge clk);
    end
  end
  if (early) begin
    post_one(fenced);
    post_one(later);
  end
  wait_port(port_w_last, record, "held completion record", seen);
  if (!early) begin
    post_one(fenced);
    post_one(later);
  end

  // Response held: the FENCE job has its slot and reads nothing
  repeat (FENCE_HOLD_CYCLES) @(posedge clk);
  for (int s = 0; s < MS_SLOTS; s++) begin
    apb.read(MS_REG_SLOT0 + MS_REG_SLOT_STRIDE * 12'(s) + 12'h40, status[s]);
    apb.read(MS_REG_SLOT0 + MS_REG_SLOT_STRIDE * 12'(s) + 12'h44, index[s]);
  end
  tb_check(slot_holds(fenced, status, index), $sformatf(
           "fence try %0d: %s holds no slot while an earlier record response is held", number,
           fenced.describe()));
  tb_check(first_read(fenced, group, from) < 0 && first_read(later, group, from) < 0, $sformatf(
           {"fence try %0d: the FENCE job or the job behind it read while an earlier ",
            "record's response was held"},
           number));
  hit = seen && !port_b.exists(record) && slot_holds(fenced, status, index);

  @(negedge clk);
  memory.response_gate.delete(record);
  foreach (group[i]) wait_retired(group[i]);
  wait_port(port_b, record, "held record response", seen);

  start_fenced = first_read(fenced, group, from);
  start_later  = first_read(later, group, from);
  $display("%s", $sformatf(
           {"fence try %0d: record written %0d, response %0d, FENCE job read from %0d, ",
            "later job from %0d"},
           number, port_w_last[record], seen ? port_b[record] : 0, start_fenced, start_later));
  tb_check(seen && start_fenced > longint'(port_b[record]), $sformatf(
           "fence try %0d: FENCE job read in cycle %0d, the earlier record's response came in %0d",
           number, start_fenced, seen ? port_b[record] : 0));
  tb_check(start_later > start_fenced, $sformatf(
           "fence try %0d: job behind the FENCE job read in cycle %0d, the FENCE job in %0d",
           number, start_later, start_fenced));
endtask

task automatic test_fence();
  ms_tb_job ring0   [$];
  ms_tb_job ring2   [$];
  ms_tb_job fence1  [$];
  ms_tb_job fence0  [$];
  ms_tb_job later   [$];
  bit       hit;
  int       hits;

  pick_jobs("earlier", 0, ring0);
  pick_jobs("earlier", 2, ring2);
  pick_jobs("fenced", 1, fence1);
  pick_jobs("fenced", 0, fence0);
  pick_jobs("later", 3, later);
  tb_check(ring0.size() == 4 && ring2.size() == 2 && fence1.size() == 3 && fence0.size() == 2
           && later.size() == 5, "the case needs 4 + 2 earlier, 3 + 2 fenced and 5 later jobs");

  setup_rings();
  fork
    sw.service_loop();
  join_none

  hits = 0;
  fence_try(0, '{ring0[0]}, 0, fence1[0], later[0], 1'b0, hit);
  hits += int'(hit);
  fence_try(1, '{ring0[1]}, 0, fence1[1], later[1], 1'b1, hit);
  hits += int'(hit);
  fence_try(2, '{ring0[2], ring2[0]}, 1, fence1[2], later[2], 1'b0, hit);
  hits += int'(hit);
  fence_try(3, '{ring2[1]}, 0, fence0[0], later[3], 1'b1, hit);
  hits += int'(hit);
  fence_try(4, '{ring0[3]}, 0, fence0[1], later[4], 1'b0, hit);
  hits += int'(hit);
  $display("fence: %0d of 5 tries held a FENCE job in its slot behind a held record response",
           hits);
  tb_check(hits == 5, "a FENCE try did not hold the FENCE job behind a held record response");

  wait_jobs(JOB_CYCLES);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Record statistics of jobs built to clip and to miss counter-hypotheses
// ----------------------------------------------------------------------------
function automatic int record_word(ms_tb_job job, int lsb);
  return int'(job.record[lsb+:32]);
endfunction

// The read that fails a job is held until the job's first run is written,
// so the job is killed with some of its vectors counted
task automatic hold_error_until_written(ms_tb_job job);
  longint unsigned waited;
  memory.read_gate[job.err_beat[0]] = 1'b1;
  fork
    begin
      for (waited = 0; waited < JOB_CYCLES && !memory.written.exists(job.llr_address(0, 0));
           waited++) begin
        @(posedge clk);
      end
      tb_check(memory.written.exists(job.llr_address(0, 0)), $sformatf(
               "%s wrote no LLR with its failing read held", job.describe()));
      @(negedge clk);
      memory.read_gate.delete(job.err_beat[0]);
    end
  join_none
endtask

task automatic test_stats();
  ms_tb_job jobs[$];
  int       llrs;
  int       vectors;
  int       clipped;
  int       missing;
  int       status;
  int       roles;

  setup_rings();
  fork
    sw.service_loop();
  join_none
  select_jobs("", jobs);
  foreach (jobs[i]) if (jobs[i].err_beat.size() != 0) hold_error_until_written(jobs[i]);
  sw.post(jobs, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
  closing_checks(0);

  roles = 0;
  foreach (jobs[i]) begin
    vectors = record_word(jobs[i], MS_C_VECTORS_LSB);
    clipped = record_word(jobs[i], MS_C_CLIPPED_LSB);
    missing = record_word(jobs[i], MS_C_MISSING_LSB);
    status  = status_of(jobs[i]);
    llrs    = jobs[i].vectors() * jobs[i].vector_bytes();
    $display("stats: %s %s: VECTORS %0d CLIPPED %0d MISSING %0d of %0d LLRs", jobs[i].describe(),
             jobs[i].role, vectors, clipped, missing, llrs);
    case (jobs[i].role)
      "clipped": begin
        tb_check(status == MS_ST_OK && vectors == jobs[i].vectors() && clipped >= llrs / 2,
                 $sformatf("%s: fewer than half its LLRs clipped", jobs[i].describe()));
        roles |= 1;
      end
      "sparse": begin
        tb_check(status == MS_ST_OK && vectors == jobs[i].vectors() && clipped >= llrs / 5
                 && missing >= llrs / 2, $sformatf(
                 "%s: CLIPPED %0d or MISSING %0d low with a small spanning vector",
                 jobs[i].describe(), clipped, missing));
        roles |= 64;
      end
      // One leaf: no bit has a counter-hypothesis
      "missing", "single_ones": begin
        tb_check(status == MS_ST_OK && vectors == jobs[i].vectors() && missing == llrs,
                 $sformatf("%s: MISSING %0d with one leaf and %0d LLRs", jobs[i].describe(),
                           missing, llrs));
        roles |= jobs[i].role == "missing" ? 2 : 4;
      end
      // Every QPSK point is a leaf, so every bit has a counter-hypothesis
      "single_full": begin
        tb_check(status == MS_ST_OK && vectors == jobs[i].vectors() && missing == 0
                 && clipped >= llrs / 4, $sformatf(
                 "%s: MISSING %0d or CLIPPED %0d with all four QPSK points in the list",
                 jobs[i].describe(), missing, clipped));
        roles |= 8;
      end
      "killed": begin
        tb_check(status inside {MS_ST_RD_ERR, MS_ST_WR_ERR} && vectors > 0
                 && vectors < jobs[i].vectors() && clipped > 0, $sformatf(
                 "%s: killed job with status %0d, VECTORS %0d, CLIPPED %0d", jobs[i].describe(),
                 status, vectors, clipped));
        roles |= status == MS_ST_RD_ERR ? 16 : 32;
      end
      default: tb_fail($sformatf("%s: no expectation for role %s", jobs[i].describe(),
                                 jobs[i].role));
    endcase
  end
  tb_check(roles == 127, $sformatf("the case did not hold every kind of job (%02h)", roles));
endtask

// ----------------------------------------------------------------------------
// ERR_CLEAR against read, write and framing errors
// ----------------------------------------------------------------------------
localparam int LOG_READ = 0;
localparam int LOG_WRITE = 1;
localparam int LOG_FRAME = 2;
// Offsets of the error from the clear cycle, swept from the last to the first
localparam int LOG_OFFSET_LAST = 5;
localparam int LOG_OFFSETS = 11;
localparam int LOG_TRIES = 1 + 2 * LOG_OFFSETS;

// The LLR burst that holds a job's injected write error beat. A run of one
// RB is at most 13 beats, so it is split only at a page boundary.
function automatic longint unsigned write_error_start(ms_tb_job job, int symbol);
  longint unsigned first;
  longint unsigned page;
  first = job.llr_address(symbol, 0) & ~longint'(31);
  page  = job.werr_beat[0] & ~longint'(4095);
  return first > page ? first : page;
endfunction

// Posts the job and holds the response that carries its error. A framing
// error is held by planning no a-priori frame until the release.
task automatic arm_log_error(int kind, ms_tb_job job, int symbol, output int gate,
                             output longint unsigned key, output longint unsigned burst);
  bit seen;
  sw.place(job);
  if (kind == LOG_FRAME) begin
    gate  = -1;
    key   = 0;
    burst = 0;
    sw.doorbell(job.ring);
    repeat (3000) @(posedge clk);
    return;
  end
  if (kind == LOG_READ) begin
    gate  = GATE_READ;
    key   = job.err_beat[0];
    burst = job.err_burst[0];
    memory.read_gate[key] = 1'b1;
    port_ar.delete(burst);
    sw.doorbell(job.ring);
    wait_port(port_ar, burst, "read burst with an error", seen);
  end else begin
    gate  = GATE_RESPONSE;
    burst = write_error_start(job, symbol);
    key   = burst;
    memory.response_gate[key] = 1'b1;
    port_w_last.delete(burst);
    sw.doorbell(job.ring);
    wait_port(port_w_last, burst, "LLR burst with an error", seen);
  end
  // Every other read of the job has returned by now
  repeat (300) @(posedge clk);
endtask

// The frame of the job's only tile, closed by TLAST on its first beat, is
// handed to the decoder model, which offers it in the next cycle
task automatic release_frame(ms_tb_job job, int lead);
`ifdef MS_TB_ITERATIVE
  @(negedge clk);
  fork
    begin
      repeat (lead < 0 ? -lead : 0) @(negedge clk);
      frames.plan_frame(job, "short", 0);
    end
    begin
      repeat (lead > 0 ? lead : 0) @(negedge clk);
      apb.write(MS_REG_ERR_CLEAR, 32'h1);
    end
  join
`else
  tb_fail("a framing error needs the iterative build");
`endif
endtask

task automatic retire_now(ms_tb_job job);
  for (int waited = 0; waited < STEP_CYCLES && job.state != JOB_DONE; waited += 50) begin
    sw.service();
    if (job.state != JOB_DONE) repeat (50) @(posedge clk);
  end
  tb_check(job.state == JOB_DONE, $sformatf("%s was never retired", job.describe()));
endtask

// The ERROR bit, alone in IRQ_ENABLE, gives the cycle in which the log counted
// the error. A W1C of ERROR after every try gives the irq lag. The first try
// is far from the clear and places the others from 5 cycles after the clear
// to 5 cycles before it, each offset twice.
task automatic sweep_log_clear(int kind, ms_tb_job jobs[$], int symbol, output int error_first,
                               output int same_cycle, output int clear_first);
  string                  name;
  ms_tb_job               job;
  int                     gate;
  int                     lead;
  int                     lag;
  int                     first_lag;
  int                     offset;
  longint unsigned        key;
  longint unsigned        burst;
  longint unsigned        written;
  longint signed          high_first;
  longint signed          high_last;
  longint signed          logged_at;
  longint signed          calibration;
  bit              [31:0] value;
  bit              [31:0] info;
  bit              [31:0] lo;
  bit              [31:0] hi;
  bit              [ 2:0] code;
  int                     r_valid_percent;
  int                     b_valid_percent;
  int                     apri_valid_percent;
  int                     resp;

  name        = kind == LOG_READ ? "read error"
              : kind == LOG_WRITE ? "write error" : "framing error";
  code        = kind == LOG_READ ? MS_ERR_READ : kind == LOG_WRITE ? MS_ERR_WRITE : MS_ERR_FRAME;
  error_first = 0;
  same_cycle  = 0;
  clear_first = 0;
  first_lag   = -1;
  calibration = 0;
  tb_check(jobs.size() >= LOG_TRIES, $sformatf("the case needs %0d %s jobs", LOG_TRIES, name));

  // The memory offers a beat or a response as soon as its gate opens, so
  // the error keeps its place against the lead
  r_valid_percent       = u_axi.r_valid_percent;
  b_valid_percent       = u_axi.b_valid_percent;
  u_axi.r_valid_percent = 100;
  u_axi.b_valid_percent = 100;
`ifdef MS_TB_ITERATIVE
  apri_valid_percent = u_decoder.apri_valid_percent;
  u_decoder.apri_valid_percent = 100;
`endif
  sw.pause();
  sw.handle_errors = 1'b0;
  sw.enable_interrupts(32'h1 << MS_IRQ_ERROR);

  for (int k = 0; k < LOG_TRIES && k < jobs.size(); k++) begin
    job = jobs[k];
    arm_log_error(kind, job, symbol, gate, key, burst);
    apb.read(MS_REG_ERR_INFO, info);
    tb_check(info == 0, $sformatf("ERR_INFO %08h before the %s try", info, name));

    if (k == 0) lead = 30;
    else lead = 30 + int'(calibration) - (LOG_OFFSET_LAST - (k - 1) / 2);
    port_apb_write.delete(MS_REG_ERR_CLEAR);
    port_irq.delete();
    port_irq_watch = 1'b1;
    if (kind == LOG_FRAME) release_frame(job, lead);
    else release_and_write(gate, key, lead, MS_REG_ERR_CLEAR, 32'h1);
    repeat (40) @(posedge clk);
    port_irq_watch = 1'b0;
    written = port_apb_write[MS_REG_ERR_CLEAR];
    irq_span(high_first, high_last);
    apb.read(MS_REG_ERR_INFO, info);
    apb.read(MS_REG_ERR_ADDR_LO, lo);
    apb.read(MS_REG_ERR_ADDR_HI, hi);
    apb.read(MS_REG_IRQ_STATUS, value);
    tb_check(high_first >= 0 && value[MS_IRQ_ERROR], $sformatf(
             "%s try %0d: no ERROR bit, IRQ_STATUS %08h", name, k, value));

    // irq lag from a W1C of ERROR
    port_apb_write.delete(MS_REG_IRQ_STATUS);
    port_irq.delete();
    port_irq_watch = 1'b1;
    apb.write(MS_REG_IRQ_STATUS, 32'h1 << MS_IRQ_ERROR);
    repeat (10) @(posedge clk);
    port_irq_watch = 1'b0;
    begin
      longint signed cleared_first;
      longint signed cleared_last;
      irq_span(cleared_first, cleared_last);
      lag = int'(cleared_last - longint'(port_apb_write[MS_REG_IRQ_STATUS]));
    end
    if (first_lag < 0) first_lag = lag;
    tb_check(lag == first_lag && lag >= 0, $sformatf(
             "%s try %0d: irq fell %0d cycles after the W1C of ERROR, earlier %0d", name, k, lag,
             first_lag));
    apb.write(MS_REG_ERR_CLEAR, 32'h1);
    retire_now(job);

    logged_at = high_first - 1 - longint'(lag);
    offset    = int'(logged_at - longint'(written));
    if (k == 0) begin
      calibration = logged_at - longint'(written);
      tb_check(offset < 0, $sformatf("%s try 0: error %0d cycles after the clear", name, offset));
    end
    if (offset < 0) begin
      error_first++;
      tb_check(info == 0 && {hi[7:0], lo} == 0, $sformatf(
               "%s try %0d: ERR_INFO %08h at %010h after a clear %0d cycles after the error",
               name, k, info, {hi[7:0], lo}, -offset));
    end else begin
      if (offset == 0) same_cycle++;
      else clear_first++;
      resp = kind == LOG_READ ? job.err_resp[0] : kind == LOG_WRITE ? job.werr_resp[0] : 0;
      tb_check(info[2:0] == code && int'(info[5:4]) == job.ring && int'(info[7:6]) == job.slot
               && int'(info[9:8]) == resp && info[31:16] == 1 && {hi[7:0], lo} == burst[39:0],
               $sformatf(
               {"%s try %0d: ERR_INFO %08h at %010h with the error %0d cycles after the ",
                "clear, expected code %0d, ring %0d, slot %0d at %010h counted once"},
               name, k, info, {hi[7:0], lo}, offset, code, job.ring, job.slot, burst));
    end
    $display("[%0t] %s try %0d: lead %0d, error %0d cycles after the clear, ERR_INFO %08h", $time,
             name, k, lead, offset, info);
  end

  u_axi.r_valid_percent = r_valid_percent;
  u_axi.b_valid_percent = b_valid_percent;
`ifdef MS_TB_ITERATIVE
  u_decoder.apri_valid_percent = apri_valid_percent;
`endif
  sw.handle_errors = 1'b1;
  sw.enable_interrupts(32'h1FFF);
  sw.resume();
endtask

task automatic test_err_clear();
  ms_tb_job reads  [$];
  ms_tb_job writes [$];
  ms_tb_job framed [$];
  ms_tb_job kept   [$];
  int       counts [3][3];
  int       kinds;
  string    names  [3] = '{"read error", "write error", "framing error"};

  select_jobs("read", reads);
  select_jobs("write", writes);
  select_jobs("framing", framed);
  setup_rings();
  fork
    sw.service_loop();
  join_none

  sweep_log_clear(LOG_READ, reads, 7, counts[0][0], counts[0][1], counts[0][2]);
  sweep_log_clear(LOG_WRITE, writes, 4, counts[1][0], counts[1][1], counts[1][2]);
  kinds = 2;
`ifdef MS_TB_ITERATIVE
  sweep_log_clear(LOG_FRAME, framed, 0, counts[2][0], counts[2][1], counts[2][2]);
  kinds = 3;
`endif
  for (int i = 0; i < kinds; i++) begin
    $display("err_clear: %s before ERR_CLEAR %0d, same cycle %0d, after %0d", names[i],
             counts[i][0], counts[i][1], counts[i][2]);
    tb_check(counts[i][0] > 0 && counts[i][1] > 0 && counts[i][2] > 0, $sformatf(
             "the %s sweep missed the error before, in or after the clear cycle", names[i]));
  end

  // The sweeps checked the log of their own jobs
  foreach (tc.jobs[i]) begin
    if (!(tc.jobs[i].role inside {"read", "write", "framing"})) kept.push_back(tc.jobs[i]);
  end
  tc.jobs = kept;
  wait_jobs(JOB_CYCLES);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Weighted round robin with work arriving and weights changing mid-round
// ----------------------------------------------------------------------------
// A ring takes up to its weight of consecutive grants (0 counts as 1), then
// the next ring in order 0, 1, 2, 3 that is enabled and has work
function automatic int wrr_grant(inout int ring, inout int run, input int weights[MS_RINGS],
                                 input int remaining[MS_RINGS]);
  int limit;
  limit = weights[ring] == 0 ? 1 : weights[ring];
  if (remaining[ring] > 0 && run < limit) begin
    run++;
    return ring;
  end
  for (int step = 1; step <= MS_RINGS; step++) begin
    if (remaining[(ring+step)%MS_RINGS] > 0) begin
      ring = (ring + step) % MS_RINGS;
      run  = 1;
      return ring;
    end
  end
  return -1;
endfunction

localparam int WRR_CHANGE_PROD = 0;
localparam int WRR_CHANGE_WEIGHT = 1;

// Expected rings of grants after the sync grant. A change applies from grant
// change_at on.
function automatic void wrr_expect(int grants[$], int sync, int posted[MS_RINGS],
                                   int weights[MS_RINGS], int change_at, int change_ring,
                                   int added, int new_weight, int count, output int order[$],
                                   output int ring, output int run);
  int remaining[MS_RINGS];
  int weight   [MS_RINGS];
  order.delete();
  remaining = posted;
  weight    = weights;
  for (int n = 0; n <= sync; n++) remaining[grants[n]]--;
  ring = grants[sync];
  run  = 1;
  for (int n = sync + 1; n < count; n++) begin
    if (n == change_at) begin
      remaining[change_ring] += added;
      if (new_weight >= 0) weight[change_ring] = new_weight;
    end
    order.push_back(wrr_grant(ring, run, weight, remaining));
    if (order[$] >= 0) remaining[order[$]]--;
  end
endfunction

function automatic void fetch_order(int from, output int grants[$], output longint unsigned at[$]);
  grants.delete();
  at.delete();
  for (int i = from; i < port_ar_addr.size(); i++) begin
    if (ring_of_fetch(port_ar_addr[i]) >= 0) begin
      grants.push_back(ring_of_fetch(port_ar_addr[i]));
      at.push_back(port_ar_cycle[i]);
    end
  end
endfunction

task automatic read_fetch(output int fetch[MS_RINGS]);
  bit [31:0] value;
  for (int r = 0; r < MS_RINGS; r++) begin
    read_ring(r, MS_RR_FETCH, value);
    fetch[r] = int'(value[15:0]);
  end
endtask

task automatic read_done(output int done[MS_RINGS]);
  bit [31:0] value;
  for (int r = 0; r < MS_RINGS; r++) begin
    read_ring(r, MS_RR_DONE, value);
    done[r] = int'(value[15:0]);
  end
endtask

// Grants stop soon after the descriptor fetch of the stop job is held. The
// change is made once FETCH has been steady, so the grant that follows it is
// known.
task automatic wrr_try(int number, int weights[MS_RINGS], int posted[MS_RINGS], int stop_ring,
                       int stop_at, int kind, int target, int value,
                       ref ms_tb_job queue[MS_RINGS][$], output bit hit);
  ms_tb_job               jobs     [$];
  ms_tb_job               added    [$];
  ms_tb_job               stop;
  int                     grants   [$];
  longint unsigned        at       [$];
  int                     order    [$];
  int                     unchanged[$];
  int                     start    [MS_RINGS];
  int                     frozen   [MS_RINGS];
  int                     again    [MS_RINGS];
  int                     done_now [MS_RINGS];
  int                     done_then[MS_RINGS];
  int                     counted  [MS_RINGS];
  int                     total    [MS_RINGS];
  int                     from;
  int                     sync;
  int                     change_at;
  int                     change_ring;
  int                     new_weight;
  int                     more;
  int                     ring;
  int                     run;
  int                     limit;
  longint unsigned        opened;
  bit [11:0]              prod_reg;
  bit                     seen;

  hit = 1'b0;
  for (int r = 0; r < MS_RINGS; r++) begin
    sw.weight[r] = weights[r];
    sw.enable_ring(r);
    port_apb_write.delete(ms_tb_software::ring_reg(r, MS_RR_PROD));
  end
  read_fetch(start);
  jobs.delete();
  for (int r = 0; r < MS_RINGS; r++) take_jobs(queue, r, posted[r], jobs);
  more = kind == WRR_CHANGE_PROD ? value : 0;
  if (more != 0) take_jobs(queue, target, more, added);
  foreach (jobs[i]) if (jobs[i].ring == stop_ring) begin
    if (stop_at == 0) stop = jobs[i];
    stop_at--;
  end
  from = port_ar_addr.size();

  // Posted with the stop job's fetch held
  foreach (jobs[i]) sw.place(jobs[i]);
  memory.read_gate[stop.desc_addr] = 1'b1;
  port_ar.delete(stop.desc_addr);
  for (int r = 0; r < MS_RINGS; r++) if (posted[r] != 0) sw.doorbell(r);
  opened = 0;
  for (int r = 0; r < MS_RINGS; r++) begin
    prod_reg = ms_tb_software::ring_reg(r, MS_RR_PROD);
    if (port_apb_write.exists(prod_reg) && port_apb_write[prod_reg] > opened) begin
      opened = port_apb_write[prod_reg];
    end
  end
  opened += WRR_SETTLE_CYCLES;
  wait_port(port_ar, stop.desc_addr, "held descriptor fetch", seen);
  // The queue is full only once no job ahead of the held fetch can complete
  // and free an entry, so DONE must hold still as well as FETCH. Empty jobs
  // complete up to one decomposition interval apart, so the window is longer
  // than that.
  read_fetch(frozen);
  read_done(done_now);
  do begin
    again     = frozen;
    done_then = done_now;
    repeat (WRR_STEADY_CYCLES) @(posedge clk);
    read_fetch(frozen);
    read_done(done_now);
  end while (frozen != again || done_now != done_then);

  // Grants so far, and the arbiter state they leave by the rule
  fetch_order(from, grants, at);
  change_at = 0;
  foreach (frozen[r]) change_at += (frozen[r] - start[r]) & 16'hFFFF;
  sync = -1;
  foreach (grants[i]) begin
    if (sync < 0 && i > 0 && at[i] > opened && grants[i] != grants[i-1]) sync = i;
  end
  tb_check(sync >= 0 && sync < change_at - 4, $sformatf(
           "wrr try %0d: %0d grants before the hold, the rule is synchronized at %0d", number,
           change_at, sync));
  if (sync < 0) sync = 0;
  wrr_expect(grants, sync, posted, weights, change_at, 0, 0, -1, change_at, order, ring, run);
  limit = weights[ring] == 0 ? 1 : weights[ring];

  // The change
  change_ring = target;
  new_weight  = -1;
  if (kind == WRR_CHANGE_PROD) begin
    foreach (added[i]) sw.place(added[i]);
    sw.doorbell(target);
    hit = ring != target && run < limit;
  end else begin
    if (target < 0) change_ring = ring;
    else change_ring = (ring + target) % MS_RINGS;
    new_weight = value < 0 ? run : value;
    sw.weight[change_ring] = new_weight;
    sw.enable_ring(change_ring);
  end
  read_fetch(again);
  tb_check(again == frozen, $sformatf("wrr try %0d: a grant was made while the queue was full",
                                      number));
  @(negedge clk);
  memory.read_gate.delete(stop.desc_addr);
  wait_jobs(JOB_CYCLES);

  // Whole order against the rule
  fetch_order(from, grants, at);
  foreach (total[r]) total[r] = posted[r] + (r == target ? more : 0);
  foreach (counted[r]) counted[r] = 0;
  foreach (grants[i]) counted[grants[i]]++;
  tb_check(counted == total, $sformatf("wrr try %0d: fetches per ring %p, posted %p", number,
                                       counted, total));
  wrr_expect(grants, sync, total, weights, change_at, change_ring,
             kind == WRR_CHANGE_PROD ? -more : 0, -1, grants.size(), unchanged, ring, run);
  for (int r = 0; r < MS_RINGS; r++) total[r] = posted[r];
  wrr_expect(grants, sync, total, weights, change_at, change_ring, more, new_weight,
             grants.size(), order, ring, run);
  foreach (order[k]) begin
    if (order[k] != grants[sync+1+k]) begin
      tb_fail($sformatf("wrr try %0d: grant %0d went to ring %0d, the rule gives ring %0d",
                        number, sync + 1 + k, grants[sync+1+k], order[k]));
      break;
    end
  end
  if (kind == WRR_CHANGE_WEIGHT) hit = order != unchanged;
  $display("%s", $sformatf(
           {"wrr try %0d: %0d grants, rule synchronized at %0d, change after %0d grants ",
            "(%s ring %0d, %0d), %s"},
           number, grants.size(), sync, change_at,
           kind == WRR_CHANGE_PROD ? "work on" : "weight of",
           change_ring, kind == WRR_CHANGE_PROD ? more : new_weight,
           hit ? "hit" : "no hit"));
  $display("wrr try %0d: order %p", number, grants);
endtask

task automatic test_wrr_change();
  ms_tb_job all     [$];
  ms_tb_job clean   [$];
  ms_tb_job queue   [MS_RINGS][$];
  bit       hit;
  int       hits    [2];

  select_jobs("wrr", all);
  foreach (all[i]) queue[all[i].ring].push_back(all[i]);
  select_jobs("clean", clean);
  setup_rings();
  fork
    sw.service_loop();
  join_none

  hits = '{0, 0};
  // Work arrives on an idle ring
  wrr_try(0, '{4, 2, 4, 1}, '{12, 10, 12, 0}, 0, 5, WRR_CHANGE_PROD, 3, 6, queue, hit);
  hits[0] += int'(hit);
  wrr_try(1, '{2, 3, 1, 4}, '{10, 0, 6, 14}, 3, 5, WRR_CHANGE_PROD, 1, 6, queue, hit);
  hits[0] += int'(hit);
  wrr_try(2, '{4, 4, 4, 4}, '{14, 14, 0, 14}, 1, 5, WRR_CHANGE_PROD, 2, 8, queue, hit);
  hits[0] += int'(hit);

  // Weight of the ring being served, or of the one after it, changed
  wrr_try(3, '{3, 3, 3, 3}, '{12, 12, 12, 12}, 1, 4, WRR_CHANGE_WEIGHT, -1, -1, queue, hit);
  hits[1] += int'(hit);
  wrr_try(4, '{4, 2, 4, 2}, '{14, 8, 14, 8}, 2, 6, WRR_CHANGE_WEIGHT, -1, 6, queue, hit);
  hits[1] += int'(hit);
  wrr_try(5, '{2, 2, 2, 2}, '{10, 10, 10, 10}, 0, 4, WRR_CHANGE_WEIGHT, 1, 4, queue, hit);
  hits[1] += int'(hit);
  wrr_try(6, '{1, 4, 1, 4}, '{6, 14, 6, 14}, 3, 5, WRR_CHANGE_WEIGHT, -1, 0, queue, hit);
  hits[1] += int'(hit);

  $display("%s", $sformatf(
           {"wrr: work arriving mid-round %0d of 3 tries, weight changes that alter ",
            "the order %0d of 4"},
           hits[0], hits[1]));
  tb_check(hits[0] > 0 && hits[1] > 0,
           "no try placed work arriving mid-round or a weight change that alters the order");
  for (int r = 0; r < MS_RINGS; r++) begin
    sw.weight[r] = tc.ring_weight[r];
    sw.enable_ring(r);
  end
  sw.post(clean, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Reset inside an APB access
// ----------------------------------------------------------------------------
localparam int APB_SETUP = 0;
localparam int APB_ACCESS = 1;

bit apb_reset_watch = 1'b0;
int apb_reset_ready = 0;

// PREADY must stay low while rst_n is low, from its first edge on
always @(posedge clk) begin
  if (apb_reset_watch && !rst_n && cpu.pready !== 1'b0) apb_reset_ready++;
end

// Drives an access up to its setup or access phase and pulls rst_n low a
// fraction of a cycle later, before the edge that would sample the phase
task automatic cut_access(int phase, bit write, bit [11:0] addr, bit [31:0] value, real delay,
                          int cycles);
  apb.lock.get();
  @(negedge clk);
  cpu.psel    = 1'b1;
  cpu.penable = 1'b0;
  cpu.pwrite  = write;
  cpu.paddr   = addr;
  cpu.pwdata  = write ? value : 32'h0;
  cpu.pstrb   = write ? 4'b1111 : 4'b0000;
  if (phase == APB_ACCESS) begin
    @(posedge clk);
    tb_check(cpu.pready === 1'b0, $sformatf("PREADY high in the setup phase of an access to %03h",
                                            addr));
    @(negedge clk);
    cpu.penable = 1'b1;
  end
  #(delay);
  rst_n = 1'b0;
  apb_reset_ready = 0;
  apb_reset_watch = 1'b1;
  #0.1;
  tb_check(cpu.pready === 1'b0, $sformatf("PREADY %b just after rst_n fell in an access to %03h",
                                          cpu.pready, addr));
  @(posedge clk);
  @(negedge clk);
  apb.idle();
  repeat (cycles) @(negedge clk);
  sb.abandon();
  sw.forget();
  port_aw_open.delete();
  port_b_open.delete();
  apb.lock.put();
endtask

task automatic test_apb_reset();
  int        phases [8] = '{APB_SETUP, APB_SETUP, APB_ACCESS, APB_ACCESS, APB_SETUP,
                            APB_ACCESS, APB_ACCESS, APB_SETUP};
  bit        writes [8] = '{1, 1, 1, 1, 0, 0, 1, 1};
  bit [11:0] targets[8];
  bit [31:0] values [8];
  real       delays [8] = '{0.25, 0.75, 0.25, 0.75, 0.25, 0.75, 0.5, 0.5};
  bit        traffic[8] = '{1, 0, 1, 1, 0, 1, 1, 0};
  ms_tb_job  all    [$];
  ms_tb_job  jobs   [$];
  ms_tb_job  traffic_queue[MS_RINGS][$];
  ms_tb_job  clean_jobs   [MS_RINGS][$];
  bit        write_first;

  targets = '{MS_REG_IRQ_ENABLE, ctrl_reg(2), ms_tb_software::ring_reg(1, MS_RR_BASE_LO),
              ms_tb_software::ring_reg(0, MS_RR_PROD), MS_REG_ID, MS_REG_IRQ_STATUS,
              ctrl_reg(3), MS_REG_ERR_CLEAR};
  values  = '{32'h0000_1FFF, 32'h0000_0301, 32'h0123_4540, 32'h0000_0005, 32'h0, 32'h0,
              32'h0000_0201, 32'h0000_0001};
  for (int r = 0; r < MS_RINGS; r++) begin
    pick_jobs("traffic", r, all);
    traffic_queue[r] = all;
    pick_jobs("clean", r, all);
    clean_jobs[r] = all;
  end

  setup_rings();
  fork
    sw.service_loop();
  join_none

  foreach (phases[v]) begin
    write_first = v % 2 == 1;
    if (traffic[v]) begin
      jobs.delete();
      take_jobs(traffic_queue, v % MS_RINGS, 1, jobs);
      sw.post(jobs, JOB_CYCLES);
      for (int waited = 0; waited < STEP_CYCLES && u_axi.rd_outstanding < 4; waited++)
        @(posedge clk);
      tb_check(u_axi.rd_outstanding >= 4, "no reads in flight before the reset");
    end
    sw.pause();
    $display("[%0t] apb_reset: %s %s of %03h, rst_n falls %0.2f cycles into the phase", $time,
             phases[v] == APB_SETUP ? "setup phase" : "access phase", writes[v] ? "write" : "read",
             targets[v], delays[v] / 2.0);
    cut_access(phases[v], writes[v], targets[v], values[v], delays[v], 4);

    // First access in the first cycle after the release
    release_with_access(write_first);
    apb_reset_watch = 1'b0;
    tb_check(apb_reset_ready == 0, $sformatf(
             "PREADY sampled high in %0d cycles between rst_n falling and the release",
             apb_reset_ready));
    check_reset_state(write_first);

    sw.resume();
    setup_rings();
    jobs.delete();
    take_jobs(clean_jobs, v % MS_RINGS, 1, jobs);
    sw.post(jobs, JOB_CYCLES);
    wait_jobs(JOB_CYCLES);
  end
  closing_checks(0);
endtask
