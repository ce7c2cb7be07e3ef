// ============================================================================
// ms_tb_scoreboard.svh : completion records and LLR memory against the model
// ============================================================================

class ms_tb_scoreboard;
  ms_tb_memory   mem;
  ms_tb_software sw;
  bit            iterative;

  byte unsigned  expected[longint unsigned];
  ms_tb_job      checked                    [$];
  ms_tb_job      sampled                    [$];
  int            records;
  int            report_limit;
  int            reported;
  int            permute_records;

  function new(ms_tb_memory mem, ms_tb_software sw, bit iterative);
    this.mem       = mem;
    this.sw        = sw;
    this.iterative = iterative;
    records         = 0;
    permute_records = 0;
    report_limit    = 10;
    reported       = 0;
  endfunction

  task automatic run();
    ms_tb_beat beat;
    forever begin
      mem.watched.get(beat);
      take_record(beat);
    end
  endtask

  static function string status_name(int code);
    case (code)
      MS_ST_OK:        return "OK";
      MS_ST_INVALID:   return "INVALID";
      MS_ST_ABORTED:   return "ABORTED";
      MS_ST_RD_ERR:    return "READ_ERROR";
      MS_ST_WR_ERR:    return "WRITE_ERROR";
      MS_ST_FRAME_ERR: return "FRAMING_ERROR";
      default:         return $sformatf("code %0d", code);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Model runs
  // --------------------------------------------------------------------------
  function bit [255:0] model_record(longint unsigned addr);
    bit [255:0] value;
    for (int i = 0; i < 32; i++) value[8*i+:8] = 8'(ms_model_mem_read(addr + i));
    return value;
  endfunction

  // The job runs once without its read errors, which gives the LLR bytes that
  // any tile the block did write must hold, and once more with them.
  function bit [255:0] model_job(ms_tb_job job, int slot);
    bit [255:0] value;
    for (int w = 0; w < MS_DESC_WORDS; w++) begin
      for (int b = 0; b < 4; b++) begin
        ms_model_mem_write(job.desc_addr + 4 * w + b, int'(job.word(w) >> (8 * b)) & 8'hFF);
      end
    end
    void'(ms_model_run_job(job.ring, slot, job.index, job.desc_addr, job.cmpl_addr));
    value = model_record(job.cmpl_addr);
    job.model_status = int'(value[MS_C_STATUS_LSB+:8]);
    // A job that the descriptor rules refuse has no LLR area of its own, and
    // its disagreement with the model is reported once in take_record
    if (job.model_status == MS_ST_OK && !job.spec_invalid(iterative)) snapshot(job);

    if (job.err_beat.size() != 0) begin
      foreach (job.err_beat[i]) ms_model_read_error(job.err_beat[i], job.err_resp[i]);
      void'(ms_model_run_job(job.ring, slot, job.index, job.desc_addr, job.cmpl_addr));
      value = model_record(job.cmpl_addr);
      job.model_status = int'(value[MS_C_STATUS_LSB+:8]);
    end
    return value;
  endfunction

  function void snapshot(ms_tb_job job);
    longint unsigned addr;
    for (int t = 0; t < MS_SYMBOLS; t++) begin
      for (int i = 0; i < job.run_bytes(); i++) begin
        addr = job.llr_address(t, i);
        tb_check(!expected.exists(addr), $sformatf(
                 "%s: LLR byte %010h belongs to two jobs of the case", job.describe(), addr));
        expected[addr] = 8'(ms_model_mem_read(addr));
      end
    end
    checked.push_back(job);
    vector_counts(job, 1'b1);
  endfunction

  // Counts of the model's last job. A vector that a complete run of the job
  // left out is an error, and one that a failed run left out is marked -1.
  function void vector_counts(ms_tb_job job, bit complete);
    int clipped;
    int missing;
    job.vector_clipped = new[job.vectors()];
    job.vector_missing = new[job.vectors()];
    for (int v = 0; v < job.vectors(); v++) begin
      if (ms_model_job_vector_counts(v / MS_TILE_VECTORS, v % MS_TILE_VECTORS, clipped, missing))
          begin
        job.vector_clipped[v] = 8'(clipped);
        job.vector_missing[v] = 8'(missing);
      end else begin
        job.vector_clipped[v] = -1;
        job.vector_missing[v] = -1;
        if (complete) tb_fail($sformatf("%s: the model did not run vector %0d", job.describe(), v));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Completion records, in the order the block wrote them
  // --------------------------------------------------------------------------
  function void take_record(ms_tb_beat beat);
    ms_tb_job         job;
    bit       [255:0] dut;
    bit       [255:0] model;
    int               ring;
    int               index;
    int               slot;
    int               status;

    dut    = beat.data;
    ring   = int'(dut[MS_C_RING_LSB+:MS_RING_W]);
    index  = int'(dut[MS_C_INDEX_LSB+:16]);
    slot   = int'(dut[MS_C_SLOT_LSB+:MS_TAG_W]);
    status = int'(dut[MS_C_STATUS_LSB+:8]);

    tb_check(beat.strb == '1, $sformatf(
             "completion record at %010h written with strobes %08h", beat.addr, beat.strb));

    job = sw.configured[ring] ? sw.lookup(ring, index) : null;
    if (job == null || job.state != JOB_POSTED) begin
      tb_fail($sformatf(
              "completion record at %010h names ring %0d index %0d, which is not waiting",
              beat.addr,
              ring,
              index
              ));
      return;
    end
    tb_check(beat.addr == job.cmpl_addr, $sformatf(
             "%s: completion record at %010h, expected at %010h",
             job.describe(),
             beat.addr,
             job.cmpl_addr
             ));
    tb_check(slot == records % MS_SLOTS, $sformatf(
             "%s: slot %0d, expected %0d in start order", job.describe(), slot, records % MS_SLOTS
             ));
    records++;
    job.slot = slot;
    job.record = dut;
    job.state = JOB_RECORDED;
    job.record_failed = beat.resp != 2'b00;
    job.record_cycle = beat.cycle;

    model = model_job(job, slot);
    sampled.push_back(job);
    $display("[%0t] %s: %s, model %s%s", $time, job.describe(), status_name(status), status_name(
             job.model_status), job.record_failed ? ", record write failed" : "");

    // Validity is also taken straight from the specification
    tb_check((job.model_status == MS_ST_INVALID) == job.spec_invalid(iterative), $sformatf(
             "%s: model status %s disagrees with the descriptor rules",
             job.describe(),
             status_name(
                 job.model_status
             )
             ));

    if (job.model_status == MS_ST_OK && status == MS_ST_OK) begin
      compare_record(job, dut, model, 8'hFF);
      job.check = CHECK_FULL;
    end else if (job.model_status == MS_ST_OK && status == MS_ST_ABORTED && job.role == "abortable")
        begin
      compare_record(job, dut, aborted_record(job, slot), 8'hE3);
      check_written(job);
    end else if (job.model_status == MS_ST_RD_ERR && status == MS_ST_RD_ERR) begin
      compare_record(job, dut, model, 8'hE3);
      check_burst_address(job, dut);
      check_written(job);
    end else if (job.model_status == MS_ST_RD_ERR && status == MS_ST_ABORTED
                 && job.role == "abortable") begin
      compare_record(job, dut, aborted_record(job, slot), 8'hE3);
      check_written(job);
    end else if (job.model_status == MS_ST_OK && status == MS_ST_WR_ERR
                 && job.werr_beat.size() != 0) begin
      compare_record(job, dut, write_error_record(job, slot), 8'hE3);
      check_written(job);
    end else if (job.model_status == MS_ST_INVALID && status == MS_ST_INVALID) begin
      compare_record(job, dut, model, 8'hFF);
    end else if (job.model_status == MS_ST_INVALID && status == MS_ST_ABORTED
                 && job.role == "abortable") begin
      // Killed before it started and was checked, so it has written nothing
      compare_record(job, dut, aborted_record(job, slot), 8'hFF);
    end else begin
      tb_fail($sformatf(
              "%s: status %s, model %s, expectation %s",
              job.describe(),
              status_name(
                  status
              ),
              status_name(
                  job.model_status
              ),
              job.role
              ));
    end
    if (job.permute()) check_permute_missing(job, dut);
  endfunction

  // Every bit of a PERMUTE vector has a counter-hypothesis, so the record
  // counts no missing LLR whatever the job's status, and neither does any
  // vector of the model's run
  function void check_permute_missing(ms_tb_job job, bit [255:0] dut);
    int missing;
    permute_records++;
    tb_check(dut[MS_C_MISSING_LSB+:32] == 0, $sformatf(
             "%s: MISSING is %0d in the record of a PERMUTE job", job.describe(),
             dut[MS_C_MISSING_LSB+:32]));
    missing = 0;
    foreach (job.vector_missing[v]) if (job.vector_missing[v] > 0) missing++;
    tb_check(missing == 0, $sformatf(
             "%s: the model counts missing LLRs in %0d vectors of a PERMUTE job", job.describe(),
             missing));
  endfunction

  function bit [255:0] aborted_record(ms_tb_job job, int slot);
    bit [255:0] value;
    value = '0;
    value[MS_C_COOKIE_LSB+:32] = job.cookie();
    value[MS_C_STATUS_LSB+:8] = MS_ST_ABORTED;
    value[MS_C_RING_LSB+:MS_RING_W] = MS_RING_W'(job.ring);
    value[MS_C_SLOT_LSB+:MS_TAG_W] = MS_TAG_W'(slot);
    value[MS_C_INDEX_LSB+:16] = 16'(job.index);
    return value;
  endfunction

  // The address is the block's own burst that got the injected response
  function bit [255:0] write_error_record(ms_tb_job job, int slot);
    bit [255:0] value;
    int         burst;
    value = aborted_record(job, slot);
    value[MS_C_STATUS_LSB+:8] = MS_ST_WR_ERR;
    burst = mem.write_error_burst(job.werr_beat[0]);
    if (burst < 0) begin
      tb_fail($sformatf(
              "%s: WRITE_ERROR, but no write of beat %010h got an error",
              job.describe(),
              job.werr_beat[0]
              ));
    end else begin
      value[MS_C_ERR_LO_LSB+:32]  = mem.werr_addr[burst][31:0];
      value[MS_C_ERR_HI_LSB+:8]   = mem.werr_addr[burst][39:32];
      value[MS_C_ERR_RESP_LSB+:2] = 2'(mem.werr_resp[burst]);
    end
    return value;
  endfunction

  // Words whose bit is clear in the mask are timing-dependent counts
  function void compare_record(ms_tb_job job, bit [255:0] dut, bit [255:0] model, bit [7:0] mask);
    string names[8] = '{
        "COOKIE",
        "STATUS/RING/SLOT/INDEX",
        "VECTORS",
        "CLIPPED",
        "MISSING",
        "ERR_ADDR_LO",
        "ERR_ADDR_HI/RESP",
        "reserved"
    };
    for (int w = 0; w < 8; w++) begin
      if (mask[w]) begin
        tb_check(dut[32*w+:32] == model[32*w+:32], $sformatf(
                 "%s: record word %0d (%s) is %08h, expected %08h",
                 job.describe(),
                 w,
                 names[w],
                 dut[32*w+:32],
                 model[32*w+:32]
                 ));
      end
    end
  endfunction

  function void check_burst_address(ms_tb_job job, bit [255:0] dut);
    longint unsigned addr;
    addr = {24'd0, dut[MS_C_ERR_HI_LSB+:8], dut[MS_C_ERR_LO_LSB+:32]};
    tb_check(job.err_burst.size() != 0 && addr == job.err_burst[0], $sformatf(
             "%s: error address %010h, the failing burst starts at %010h",
             job.describe(),
             addr,
             job.err_burst.size() != 0 ? job.err_burst[0] : 0
             ));
    tb_check(int'(dut[MS_C_ERR_RESP_LSB+:2]) == job.err_resp[0], $sformatf(
             "%s: error response %0d, injected %0d",
             job.describe(),
             dut[MS_C_ERR_RESP_LSB+:2],
             job.err_resp[0]
             ));
  endfunction

  // A killed job writes whole runs or nothing, and counts what it wrote. A
  // run that met an injected write error response, or shares a beat with
  // one, may count either way, because the block handed the run over whole.
  // A job that the model ran only up to its failure, as on a framing error,
  // takes its counts from that run, which is the model's last one here.
  function void check_written(ms_tb_job job);
    int vector;
    int partial;
    int count;
    int index;
    int written;
    bit failed;
    bit found;
    int run[3];
    int sums[3];
    int trial[3];
    int record[3];
    int unsure[$][3];
    int unrun;
    partial = 0;
    unrun   = 0;
    sums    = '{0, 0, 0};
    if (job.vector_clipped.size() == 0) vector_counts(job, 1'b0);
    for (int t = 0; t < MS_SYMBOLS; t++) begin
      for (int j = 0; j < job.rb_count(); j++) begin
        run     = '{0, 0, 0};
        written = 0;
        failed  = 1'b0;
        for (int sc = 0; sc < MS_SUBCARRIERS; sc++) begin
          vector  = MS_SUBCARRIERS * j + sc;
          count   = 0;
          for (int b = 0; b < job.vector_bytes(); b++) begin
            if (mem.written.exists(job.llr_address(t, vector * job.vector_bytes() + b))) count++;
            if (mem.write_error_burst(job.llr_address(t, vector * job.vector_bytes() + b)) >= 0)
              failed = 1'b1;
          end
          if (count == job.vector_bytes()) written++;
          else if (count != 0 && job.werr_beat.size() == 0) partial++;
          index = MS_TILE_VECTORS * j + MS_SUBCARRIERS * t + sc;
          run[0]++;
          if (job.vector_clipped[index] < 0) begin
            if (count != 0) unrun++;
          end else begin
            run[1] += int'(job.vector_clipped[index]);
            run[2] += int'(job.vector_missing[index]);
          end
        end
        if (written == MS_SUBCARRIERS) begin
          foreach (sums[k]) sums[k] += run[k];
        end else if (job.werr_beat.size() != 0 && (written != 0 || failed)) begin
          unsure.push_back(run);
        end else if (written != 0) begin
          partial++;
        end
      end
    end
    record[0] = int'(job.record[MS_C_VECTORS_LSB+:32]);
    record[1] = int'(job.record[MS_C_CLIPPED_LSB+:32]);
    record[2] = int'(job.record[MS_C_MISSING_LSB+:32]);
    tb_check(partial == 0, $sformatf("%s: %0d vectors or runs partly written", job.describe(),
                                     partial));
    tb_check(unrun == 0, $sformatf("%s: %0d vectors written that the model's run left out",
                                   job.describe(), unrun));
    tb_check(unsure.size() <= 8, $sformatf("%s: %0d runs meet a failed write burst",
                                           job.describe(), unsure.size()));

    found = 1'b0;
    for (int pick = 0; pick < (1 << unsure.size()) && unsure.size() <= 8 && !found; pick++) begin
      trial = sums;
      foreach (unsure[u]) begin
        if (pick[u]) foreach (trial[k]) trial[k] += unsure[u][k];
      end
      found = trial == record;
    end
    tb_check(found, $sformatf(
             {"%s: VECTORS, CLIPPED, MISSING %0d, %0d, %0d, the model gives %0d, %0d, %0d ",
              "over the runs written, with %0d more runs that met a failed write burst"},
             job.describe(), record[0], record[1], record[2], sums[0], sums[1], sums[2],
             unsure.size()));
    job.check = CHECK_WRITTEN;
  endfunction

  // --------------------------------------------------------------------------
  // Reset: jobs in flight are dropped, and whatever they wrote must still be
  // model data
  // --------------------------------------------------------------------------
  function void abandon();
    ms_tb_job job;
    for (int r = 0; r < MS_RINGS; r++) begin
      for (int i = 0; i < sw.waiting[r].size(); i++) begin
        job = sw.waiting[r][i];
        if (job.state == JOB_POSTED) begin
          void'(model_job(job, 0));
          job.state = JOB_ABANDONED;
          if (job.model_status == MS_ST_OK || job.err_beat.size() != 0) job.check = CHECK_WRITTEN;
        end
      end
    end
    records = 0;
  endfunction

  // --------------------------------------------------------------------------
  // End of test: every byte the block wrote, and every byte it had to write
  // --------------------------------------------------------------------------
  function void report(string kind, longint unsigned addr, int model_value, int dut_value);
    if (reported < report_limit) begin
      if (model_value < 0) $display("  %s at %010h: observed %02h", kind, addr, dut_value);
      else
        $display("  %s at %010h: expected %02h, observed %02h", kind, addr, model_value, dut_value);
    end
    reported++;
  endfunction

  function bit in_completion_area(longint unsigned addr);
    for (int r = 0; r < MS_RINGS; r++) begin
      if (sw.configured[r] && addr >= sw.cmpl[r]
          && addr < sw.cmpl[r] + (longint'(MS_CMPL_W / 8) << sw.size[r])) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void final_check();
    int              mismatches;
    int              strays;
    int              missing;
    int              compared;
    int              burst;
    longint unsigned addr;

    mismatches = 0;
    strays     = 0;
    missing    = 0;
    compared   = 0;
    reported   = 0;

    // An OK record whose own LLR burst got an error response
    foreach (checked[j]) begin
      if (checked[j].check != CHECK_FULL) continue;
      foreach (checked[j].werr_beat[i]) begin
        burst = mem.write_error_burst(checked[j].werr_beat[i]);
        tb_check(burst < 0, $sformatf(
                 "%s: status OK, but its write burst at %010h got response %0d",
                 checked[j].describe(),
                 burst < 0 ? 0 : mem.werr_addr[burst],
                 burst < 0 ? 0 : mem.werr_resp[burst]
                 ));
      end
    end

    foreach (checked[j]) begin
      if (checked[j].check == CHECK_FULL) begin
        for (int t = 0; t < MS_SYMBOLS; t++) begin
          for (int i = 0; i < checked[j].run_bytes(); i++) begin
            addr = checked[j].llr_address(t, i);
            if (!mem.written.exists(addr)) begin
              missing++;
              report("LLR byte never written", addr, int'(expected[addr]), int'(mem.peek(addr)));
            end
          end
        end
      end
    end

    foreach (mem.written[a]) begin
      if (expected.exists(a)) begin
        compared++;
        if (mem.data[a] != expected[a]) begin
          mismatches++;
          report("LLR mismatch", a, int'(expected[a]), int'(mem.data[a]));
        end
      end else if (!in_completion_area(a)) begin
        strays++;
        report("stray write", a, -1, int'(mem.data[a]));
      end
    end

    $display(
        "scoreboard: %0d records, %0d LLR bytes compared, %0d mismatches, %0d missing, %0d stray",
        records, compared, mismatches, missing, strays);
    if (permute_records != 0) begin
      $display("scoreboard: %0d records of PERMUTE jobs, MISSING checked zero in each",
               permute_records);
    end
    tb_count(compared);
    tb_check(mismatches == 0, $sformatf("%0d LLR bytes differ from the model", mismatches));
    tb_check(missing == 0, $sformatf("%0d LLR bytes of completed jobs were never written", missing
             ));
    tb_check(strays == 0, $sformatf(
             "%0d bytes written outside every LLR and completion area", strays));
    tb_check(ms_model_invariant_errors() == 0, $sformatf(
             "the model counted %0d invariant errors", ms_model_invariant_errors()));
  endfunction

endclass
