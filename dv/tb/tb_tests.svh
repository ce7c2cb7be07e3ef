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
  sw.pause();
  check_rings_idle();
  check_error_log(extra_errors);
  check_interrupts_quiet();
endtask

task automatic test_run();
  setup_rings();
  fork
    sw.service_loop();
  join_none
  run_case_jobs("");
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
  launch_watch = 1'b1;
  test_run();
  launch_watch = 1'b0;

  mean = launch_count > 1 ? real'(launch_last - launch_first) / real'(launch_count - 1) : 0.0;
  $display("throughput: %0d vectors launched, largest interval %0d cycles, %0.3f cycles per vector",
           launch_count, launch_max, mean);
  tb_check(launch_count == vectors, $sformatf(
           "%0d vectors launched, the jobs hold %0d", launch_count, vectors));
  tb_check(launch_over == 0, $sformatf(
           "%0d launch intervals above %0d cycles", launch_over, VECTOR_INTERVAL));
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
