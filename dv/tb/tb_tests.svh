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

task automatic closing_checks(int fetch_errors);
  sw.pause();
  check_rings_idle();
  check_error_log(fetch_errors);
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
