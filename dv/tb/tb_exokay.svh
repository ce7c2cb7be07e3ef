// ============================================================================
// tb_exokay.svh : EXOKAY responses on every kind of burst
// ============================================================================

longint unsigned exokay_marks[$];
string           exokay_names[$];

function automatic void mark_exokay(longint unsigned addr, string name);
  memory.exokay[addr & ~longint'(31)] = 1'b1;
  exokay_marks.push_back(addr & ~longint'(31));
  exokay_names.push_back(name);
endfunction

// Descriptor and record of the next job posted to a ring
function automatic longint unsigned next_descriptor(int ring, int ahead);
  return sw.entry_addr(sw.base[ring], ring, sw.prod[ring] + ahead, MS_DESC_W / 8);
endfunction

function automatic longint unsigned next_record(int ring, int ahead);
  return sw.entry_addr(sw.cmpl[ring], ring, sw.prod[ring] + ahead, MS_CMPL_W / 8);
endfunction

localparam longint unsigned EXOKAY_CYCLES = 12_000;
localparam longint unsigned EXOKAY_RESUME_CYCLES = 3_000;

// A ring that halted anyway is enabled again with the marks removed, so the
// later kinds are still tried. DONE stays on a record that the block took
// as failed, so the wait after the resume is short.
task automatic settle_exokay(int ring, string when);
  bit [31:0] value;
  bit        idle;
  sw.wait_idle(EXOKAY_CYCLES, idle);
  read_ring(ring, MS_RR_STATUS, value);
  tb_check(value[MS_RS_ENABLED] && !value[MS_RS_HALTED], $sformatf(
           "ring %0d STATUS %08h %s, enabled and not halted expected", ring, value, when));
  tb_check(!sw.status_seen[MS_IRQ_HALT_LSB+ring], $sformatf("HALTED[%0d] set %s", ring, when));
  tb_check(idle, $sformatf("%0d jobs still waiting %s", sw.pending(), when));
  if (value[MS_RS_HALTED] || !idle) begin
    foreach (exokay_marks[i]) memory.exokay.delete(exokay_marks[i]);
    sw.enable_ring(ring);
    sw.wait_idle(EXOKAY_RESUME_CYCLES, idle);
  end
  sw.status_seen[MS_IRQ_HALT_LSB+ring] = 1'b0;
endtask

task automatic check_exokay_jobs(ms_tb_job jobs[$]);
  foreach (jobs[i]) begin
    tb_check(jobs[i].state inside {JOB_RECORDED, JOB_DONE}
             && status_of(jobs[i]) == MS_ST_OK && !jobs[i].record_failed, $sformatf(
             "%s (%s): status %s after EXOKAY",
             jobs[i].describe(),
             jobs[i].role,
             jobs[i].state inside {JOB_RECORDED, JOB_DONE}
                 ? ms_tb_scoreboard::status_name(status_of(jobs[i])) : "none"
             ));
  end
endtask

// The block makes no exclusive access, so EXOKAY is an interconnect fault.
// The interface specification counts only SLVERR and DECERR as errors, so a
// burst answered with EXOKAY must be taken as OKAY: its data used or written,
// nothing logged, no job killed and no ring halted.
task automatic test_exokay();
  ms_tb_job fetched[$];
  ms_tb_job tile   [$];
  ms_tb_job llr    [$];
  ms_tb_job record [$];
  ms_tb_job after  [$];
  ms_tb_job all    [$];
  ms_tb_job single [$];
  ms_tb_job job;

  tb_error_limit = 200;
  setup_rings();
  fork
    sw.service_loop();
  join_none
  select_jobs("fetch", fetched);
  select_jobs("tile", tile);
  select_jobs("llr", llr);
  select_jobs("record", record);
  select_jobs("after", after);

  // Ring 0: each beat of a descriptor fetch in turn
  foreach (fetched[i]) begin
    mark_exokay(next_descriptor(0, 0) + 32 * (1 - i % 2), $sformatf("descriptor beat %0d",
                                                                     1 - i % 2));
    single = {fetched[i]};
    sw.post(single, JOB_CYCLES);
    settle_exokay(0, $sformatf("after EXOKAY on descriptor beat %0d", 1 - i % 2));
  end

  // Ring 0: H, y and noise reads of a tile
  job = tile[0];
  mark_exokay(job.h_base(), "H read");
  mark_exokay(job.y_base() + 5 * job.y_pitch(), "y read");
  mark_exokay(job.noise_base() + 4 * (job.rb_count() - 1), "noise read");
  sw.post(tile, JOB_CYCLES);
  settle_exokay(0, "after EXOKAY on tile reads");

  // Ring 1: LLR writes, then a completion record
  job = llr[0];
  mark_exokay(job.llr_base(), "first LLR write");
  mark_exokay(job.llr_address(MS_SYMBOLS - 1, job.run_bytes() - 1), "last LLR write");
  sw.post(llr, JOB_CYCLES);
  settle_exokay(1, "after EXOKAY on LLR writes");
  mark_exokay(next_record(1, 0), "completion record");
  sw.post(record, JOB_CYCLES);
  settle_exokay(1, "after EXOKAY on a completion record");

  // Both rings must still fetch
  sw.post(after, JOB_CYCLES);
  settle_exokay(0, "at the end");
  settle_exokay(1, "at the end");

  foreach (exokay_marks[i]) begin
    tb_check(memory.exokay_seen.exists(exokay_marks[i]), $sformatf(
             "EXOKAY on the %s at %010h was never sent", exokay_names[i], exokay_marks[i]));
    if (memory.exokay_seen.exists(exokay_marks[i])) begin
      $display("exokay: %s at %010h answered at cycle %0d", exokay_names[i], exokay_marks[i],
               memory.exokay_seen[exokay_marks[i]]);
    end
  end
  select_jobs("", all);
  check_exokay_jobs(all);
  closing_checks(0);
endtask
