// ============================================================================
// tb_log_clear.svh : error log clear by the count read
// ============================================================================

// Order of a newer error and the clear
localparam int CLEAR_ERROR_FIRST = 0;
localparam int CLEAR_SAME_CYCLE = 1;
localparam int CLEAR_FIRST = 2;
localparam int CLEAR_ALONE = 3;

localparam int CLEAR_SWEEP_TRIES = 7;
localparam int CLEAR_SWEEP_RETRIES = 3;

// The newer error of a race leaves more than the named count when it comes
// first, and finds the log emptied when it comes with the clear or after it
covergroup cg_log_clear with function sample (int outcome, int order);
  cp_outcome: coverpoint outcome {
    bins emptied_zero = {CLEAR_EMPTIED_ZERO};
    bins emptied = {CLEAR_EMPTIED};
    bins partial = {CLEAR_PARTIAL};
  }
  cp_race: coverpoint order * 4 + outcome {
    bins error_first = {CLEAR_ERROR_FIRST * 4 + CLEAR_PARTIAL};
    bins same_cycle = {CLEAR_SAME_CYCLE * 4 + CLEAR_EMPTIED};
    bins clear_first = {CLEAR_FIRST * 4 + CLEAR_EMPTIED};
  }
endgroup

cg_log_clear log_clear_coverage = new();
ms_tb_error_log log_model = new();
int log_outcomes[3];
ms_tb_job log_jobs[$];
int log_next;
int log_lag;

// ----------------------------------------------------------------------------
// Steps
// ----------------------------------------------------------------------------
function automatic ms_tb_job next_error_job();
  tb_check(log_next < log_jobs.size(), $sformatf("the case has only %0d error jobs", log_jobs.size()
           ));
  if (log_next >= log_jobs.size()) return null;
  return log_jobs[log_next++];
endfunction

// Posts the job with its error beat held, once its error burst is out
task automatic hold_error(ms_tb_job job);
  bit seen;
  memory.read_gate[job.err_beat[0]] = 1'b1;
  port_ar.delete(job.err_burst[0]);
  sw.place(job);
  sw.doorbell(job.ring);
  wait_port(port_ar, job.err_burst[0], "read burst with an error", seen);
  repeat (300) @(posedge clk);
endtask

task automatic wait_error_irq(ms_tb_job job);
  longint unsigned waited;
  for (waited = 0; cpu.irq !== 1'b1 && waited < STEP_CYCLES; waited++) @(posedge clk);
  tb_check(cpu.irq === 1'b1, $sformatf("%s: its read error raised no ERROR", job.describe()));
endtask

// The job's error counted by the log, and ERROR cleared again. The first
// landing also measures how long irq takes to follow a W1C.
task automatic land_error(ms_tb_job job);
  longint signed high_first;
  longint signed high_last;
  memory.read_gate.delete(job.err_beat[0]);
  wait_error_irq(job);
  wait_recorded(job);
  log_model.error(MS_ERR_READ, job.ring, job.slot, job.err_resp[0], job.err_burst[0]);

  port_apb_write.delete(MS_REG_IRQ_STATUS);
  port_irq.delete();
  port_irq_watch = 1'b1;
  apb.write(MS_REG_IRQ_STATUS, 32'h1 << MS_IRQ_ERROR);
  repeat (10) @(posedge clk);
  port_irq_watch = 1'b0;
  irq_span(high_first, high_last);
  if (log_lag < 0) log_lag = int'(high_last - longint'(port_apb_write[MS_REG_IRQ_STATUS]));
  tb_check(cpu.irq === 1'b0, $sformatf("%s: irq high after ERROR was cleared", job.describe()));
endtask

// Reads the log as software does and holds it to the expected log
task automatic read_log(string step, output int count);
  bit [31:0] info;
  bit [31:0] lo;
  bit [31:0] hi;
  apb.read(MS_REG_ERR_INFO, info);
  apb.read(MS_REG_ERR_ADDR_LO, lo);
  apb.read(MS_REG_ERR_ADDR_HI, hi);
  count = int'(info[31:16]);
  tb_check(
      info == log_model.info() && {hi[7:0], lo} == log_model.logged_addr[39:0] && hi[31:8] == 0,
      $sformatf(
      "%s: ERR_INFO %08h at %010h (ERR_ADDR_HI %08h), expected %08h at %010h",
      step,
      info,
      {
        hi[7:0], lo
      },
      hi,
      log_model.info(),
      log_model.logged_addr
      ));
  $display("[%0t] %s: ERR_INFO %08h at %010h", $time, step, info, {hi[7:0], lo});
endtask

function automatic bit [31:0] clear_value(int named);
  return {16'(named), 16'h0001};
endfunction

task automatic note_clear(ms_tb_clear_e outcome, int order);
  log_clear_coverage.sample(int'(outcome), order);
  log_outcomes[outcome]++;
endtask

task automatic clear_log(string step, int named);
  ms_tb_clear_e outcome;
  int           count;
  apb.write(MS_REG_ERR_CLEAR, clear_value(named));
  outcome = log_model.clear(named);
  note_clear(outcome, CLEAR_ALONE);
  read_log($sformatf("%s, after a clear naming %0d", step, named), count);
endtask

task automatic land_all(ms_tb_job jobs[$]);
  foreach (jobs[i]) begin
    hold_error(jobs[i]);
    land_error(jobs[i]);
  end
endtask

// ----------------------------------------------------------------------------
// One newer error released around a clear that names the count read. The
// outcome is the same whichever comes first: the log keeps the newer error,
// counted once.
// ----------------------------------------------------------------------------
task automatic clear_race(int target, inout int distance, inout int orders[3], output bit missed);
  ms_tb_job        job;
  ms_tb_clear_e    outcome;
  int              count;
  int              lead;
  int              order;
  bit              gate_first;
  longint unsigned written;
  longint signed   high_first;
  longint signed   high_last;
  longint signed   offset;

  missed = 1'b0;
  job    = next_error_job();
  if (job == null) return;
  read_log("before the race", count);
  hold_error(job);

  lead             = distance - target;
  gate_first       = u_axi.gate_first;
  u_axi.gate_first = 1'b1;
  port_apb_write.delete(MS_REG_ERR_CLEAR);
  port_irq.delete();
  port_irq_watch = 1'b1;
  release_and_write(GATE_READ, job.err_beat[0], lead, MS_REG_ERR_CLEAR, clear_value(count));
  repeat (40) @(posedge clk);
  port_irq_watch   = 1'b0;
  u_axi.gate_first = gate_first;
  written          = port_apb_write[MS_REG_ERR_CLEAR];
  irq_span(high_first, high_last);
  tb_check(high_first >= 0, $sformatf("%s: its read error raised no ERROR", job.describe()));
  wait_recorded(job);

  offset   = high_first - 1 - longint'(log_lag) - longint'(written);
  order    = offset < 0 ? CLEAR_ERROR_FIRST : offset == 0 ? CLEAR_SAME_CYCLE : CLEAR_FIRST;
  distance = int'(offset) + lead;
  missed   = offset != longint'(target);
  orders[order]++;

  // An error in the clear cycle is applied after the clear
  if (order == CLEAR_ERROR_FIRST) begin
    log_model.error(MS_ERR_READ, job.ring, job.slot, job.err_resp[0], job.err_burst[0]);
    outcome = log_model.clear(count);
  end else begin
    outcome = log_model.clear(count);
    log_model.error(MS_ERR_READ, job.ring, job.slot, job.err_resp[0], job.err_burst[0]);
  end
  note_clear(outcome, order);
  read_log($sformatf("error %0d cycles after a clear naming %0d", offset, count), count);
  tb_check(count == 1 && log_model.logged_addr == job.err_burst[0], $sformatf(
           "%s: the log does not hold its error alone after the race", job.describe()));
  apb.write(MS_REG_IRQ_STATUS, 32'h1 << MS_IRQ_ERROR);
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
task automatic test_log_clear();
  ms_tb_job jobs     [$];
  ms_tb_job kept     [$];
  ms_tb_job group    [$];
  int       count;
  int       distance;
  int       target;
  int       orders   [3];
  int       off;
  bit       missed;
  string    names    [3] = '{"emptied by 0", "emptied", "partial"};

  select_jobs("error", log_jobs);
  foreach (log_jobs[i]) begin
    tb_check(log_jobs[i].err_beat.size() == 1, $sformatf(
             "case: %s needs exactly one read error", log_jobs[i].describe()));
  end
  log_next = 0;
  log_lag  = -1;
  setup_rings();
  fork
    sw.service_loop();
  join_none
  sw.pause();
  sw.handle_errors = 1'b0;
  sw.enable_interrupts(32'h1 << MS_IRQ_ERROR);
  read_log("start", count);

  // No error between the read and the clear
  group = {next_error_job()};
  land_all(group);
  read_log("one error", count);
  clear_log("one error", count);

  // A newer error between the read and the clear
  group = {next_error_job()};
  land_all(group);
  read_log("first error", count);
  group = {next_error_job()};
  land_all(group);
  read_log("newer error landed", count);
  clear_log("newer error kept", 1);
  read_log("newer error kept", count);
  clear_log("newer error read", count);

  // Two newer errors: the most recent is kept with both counted
  group = {next_error_job()};
  land_all(group);
  read_log("first error", count);
  group = {next_error_job(), next_error_job()};
  land_all(group);
  clear_log("two newer errors kept", 1);
  read_log("two newer errors kept", count);
  clear_log("two newer errors read", count);

  // Two errors read, one newer, then a named count above COUNT
  group = {next_error_job(), next_error_job()};
  land_all(group);
  read_log("two errors", count);
  group = {next_error_job()};
  land_all(group);
  clear_log("one of three kept", count);
  clear_log("named count above COUNT", 5);

  // A named count of 0 empties whatever the log holds
  group = {next_error_job(), next_error_job()};
  land_all(group);
  clear_log("named count 0", 0);

  // The newer error swept around the clear, from 3 cycles after it to 3
  // before, then retried where an order was missed
  group = {next_error_job()};
  land_all(group);
  distance = 30;
  orders   = '{0, 0, 0};
  off      = 0;
  for (int k = 0; k < CLEAR_SWEEP_TRIES + CLEAR_SWEEP_RETRIES; k++) begin
    if (k < CLEAR_SWEEP_TRIES) target = 3 - k;
    else if (orders[CLEAR_SAME_CYCLE] == 0) target = 0;
    else if (orders[CLEAR_ERROR_FIRST] == 0) target = -2;
    else if (orders[CLEAR_FIRST] == 0) target = 2;
    else break;
    clear_race(target, distance, orders, missed);
    if (k > 0 && missed) off++;
  end
  read_log("after the races", count);
  clear_log("after the races", count);
  $display("log clear: newer error before the clear %0d, in its cycle %0d, after it %0d",
           orders[CLEAR_ERROR_FIRST], orders[CLEAR_SAME_CYCLE], orders[CLEAR_FIRST]);
  $display("log clear: %0d tries off their aim", off);
  tb_check(orders[CLEAR_ERROR_FIRST] > 0 && orders[CLEAR_SAME_CYCLE] > 0 && orders[CLEAR_FIRST] > 0,
           "the race missed the error before, in or after the clear");

  for (int i = 0; i < 3; i++) begin
    $display("log clear: %s %0d", names[i], log_outcomes[i]);
    tb_check(log_outcomes[i] > 0, $sformatf("log clear: no clear was %s", names[i]));
  end
  $display("log clear: coverage %0.1f%%", log_clear_coverage.get_coverage());

  // The error jobs are checked above, and good jobs follow
  for (int i = 0; i < log_next; i++) retire_now(log_jobs[i]);
  foreach (tc.jobs[i]) if (tc.jobs[i].role != "error") kept.push_back(tc.jobs[i]);
  tc.jobs = kept;
  sw.handle_errors = 1'b1;
  sw.named_clear = 1'b1;
  sw.enable_interrupts(32'h1FFF);
  sw.resume();
  run_case_jobs("good");
  closing_checks(0);
endtask
