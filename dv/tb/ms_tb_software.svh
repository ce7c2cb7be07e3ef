// ============================================================================
// ms_tb_software.svh : driver software of the interface specification
// ============================================================================

class ms_tb_software;
  ms_tb_apb                   apb;
  ms_tb_memory                mem;
  virtual ms_tb_cpu_if        cpu;

  // Ring setup
  bit                         configured    [MS_RINGS];
  longint unsigned            base          [MS_RINGS];
  int                         size          [MS_RINGS];
  longint unsigned            cmpl          [MS_RINGS];
  int                         weight        [MS_RINGS];

  // Software view of the indices, 16-bit free-running
  int unsigned                prod          [MS_RINGS];
  int unsigned                done          [MS_RINGS];
  int                         ahead         [MS_RINGS];
  ms_tb_job                   by_index      [MS_RINGS][int];
  ms_tb_job                   waiting       [MS_RINGS]      [$];

  // Interrupt bookkeeping
  bit                  [31:0] irq_enable;
  bit                         owed          [MS_RINGS];
  int                         irq_jobs      [MS_RINGS];
  bit                  [31:0] status_seen;
  bit                  [31:0] err_info_seen [       $];
  longint unsigned            err_addr_seen [       $];
  bit                         handle_errors;
  bit                         named_clear;

  int                         poll_cycles;
  bit                         polling;
  bit                         paused;
  bit                         in_service;
  int unsigned                completions;

  function new(ms_tb_apb apb, ms_tb_memory mem, virtual ms_tb_cpu_if cpu);
    this.apb      = apb;
    this.mem      = mem;
    this.cpu      = cpu;
    poll_cycles   = 150;
    handle_errors = 1'b1;
    named_clear   = 1'b0;
    forget();
  endfunction

  // Everything the block dropped at reset is dropped here as well
  function void forget();
    for (int r = 0; r < MS_RINGS; r++) begin
      configured[r] = 1'b0;
      prod[r]       = 0;
      done[r]       = 0;
      ahead[r]      = 0;
      owed[r]       = 1'b0;
      by_index[r].delete();
      waiting[r].delete();
    end
    irq_enable  = '0;
    status_seen = '0;
    err_info_seen.delete();
    err_addr_seen.delete();
    mem.unwatch_all();
  endfunction

  static function bit [11:0] ring_reg(int ring, bit [5:0] offset);
    return MS_REG_RING0 + MS_REG_RING_STRIDE * 12'(ring) + 12'(offset);
  endfunction

  function longint unsigned entry_addr(longint unsigned area, int ring, int unsigned index,
                                       int bytes);
    return area + longint'(bytes) * longint'(index % (1 << size[ring]));
  endfunction

  // --------------------------------------------------------------------------
  // Setup
  // --------------------------------------------------------------------------
  task automatic enable_interrupts(bit [31:0] mask = 32'h1FFF);
    irq_enable = mask;
    apb.write(MS_REG_IRQ_ENABLE, mask);
  endtask

  task automatic setup_ring(int ring, longint unsigned ring_base, int ring_size,
                            longint unsigned cmpl_base, int ring_weight);
    base[ring]       = ring_base;
    size[ring]       = ring_size;
    cmpl[ring]       = cmpl_base;
    weight[ring]     = ring_weight;
    configured[ring] = 1'b1;
    apb.write(ring_reg(ring, MS_RR_BASE_LO), ring_base[31:0]);
    apb.write(ring_reg(ring, MS_RR_BASE_HI), {24'd0, ring_base[39:32]});
    apb.write(ring_reg(ring, MS_RR_SIZE), 32'(ring_size));
    apb.write(ring_reg(ring, MS_RR_CMPL_LO), cmpl_base[31:0]);
    apb.write(ring_reg(ring, MS_RR_CMPL_HI), {24'd0, cmpl_base[39:32]});
    mem.watch(cmpl_base, longint'(MS_CMPL_W / 8) << ring_size);
    enable_ring(ring);
  endtask

  task automatic enable_ring(int ring);
    apb.write(ring_reg(ring, MS_RR_CTRL), (32'(weight[ring]) << MS_RC_WEIGHT_LSB) | 32'h1);
  endtask

  // --------------------------------------------------------------------------
  // Posting: descriptors first, then one doorbell for the batch
  // --------------------------------------------------------------------------
  function ms_tb_job lookup(int ring, int unsigned index);
    if (by_index[ring].exists(int'(index & 16'hFFFF))) return by_index[ring][int'(index&16'hFFFF)];
    return null;
  endfunction

  function int unsigned space(int ring);
    return (1 << size[ring]) - ((prod[ring] - done[ring]) & 16'hFFFF);
  endfunction

  function void place(ms_tb_job job);
    int r;
    r             = job.ring;
    job.index     = int'(prod[r] & 16'hFFFF);
    job.desc_addr = entry_addr(base[r], r, prod[r], MS_DESC_W / 8);
    job.cmpl_addr = entry_addr(cmpl[r], r, prod[r], MS_CMPL_W / 8);
    for (int w = 0; w < MS_DESC_WORDS; w++) begin
      mem.poke_word(job.desc_addr + 4 * w, job.word(w));
    end
    job.state = JOB_POSTED;
    by_index[r][job.index] = job;
    waiting[r].push_back(job);
    prod[r] = (prod[r] + 1) & 16'hFFFF;
  endfunction

  task automatic doorbell(int ring);
    apb.write(ring_reg(ring, MS_RR_PROD), prod[ring]);
  endtask

  task automatic post(ms_tb_job jobs[$], longint unsigned cycle_limit);
    bit              touched[MS_RINGS];
    longint unsigned waited;
    foreach (jobs[i]) begin
      if (space(jobs[i].ring) == 0) begin
        ring_doorbells(touched);
        waited = 0;
        while (space(
            jobs[i].ring
        ) == 0) begin
          if (!polling) service();
          repeat (poll_cycles) @(posedge cpu.clk);
          waited += longint'(poll_cycles);
          if (waited > cycle_limit) begin
            tb_fail($sformatf("ring %0d stayed full for %0d cycles", jobs[i].ring, cycle_limit));
            return;
          end
        end
      end
      place(jobs[i]);
      touched[jobs[i].ring] = 1'b1;
    end
    ring_doorbells(touched);
  endtask

  task automatic ring_doorbells(inout bit touched[MS_RINGS]);
    for (int r = 0; r < MS_RINGS; r++) begin
      if (touched[r]) doorbell(r);
      touched[r] = 1'b0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Completion service
  // --------------------------------------------------------------------------
  task automatic service();
    bit [31:0] status;
    bit [31:0] clear;
    bit [31:0] value;
    int        logged;

    apb.read(MS_REG_IRQ_STATUS, status);
    status_seen |= status;
    for (int r = 0; r < MS_RINGS; r++) begin
      if (status[MS_IRQ_DONE_LSB+r]) begin
        owed[r] = 1'b0;
      end else if (owed[r]) begin
        tb_fail($sformatf("ring %0d completed a job with IRQ, but DONE[%0d] is not set", r, r));
        owed[r] = 1'b0;
      end
    end

    clear = status & 32'((1 << MS_IRQ_W) - 1);
    logged = err_info_seen.size();
    // With the clear by count, ERROR is cleared before the log is read, so
    // an error that lands between the read and the clear raises it again
    if (handle_errors && status[MS_IRQ_ERROR]) begin
      if (named_clear) begin
        apb.write(MS_REG_IRQ_STATUS, 32'h1 << MS_IRQ_ERROR);
        clear[MS_IRQ_ERROR] = 1'b0;
      end
      log_error();
    end
    if (clear != 0) apb.write(MS_REG_IRQ_STATUS, clear);

    for (int r = 0; r < MS_RINGS; r++) begin
      if (configured[r]) begin
        apb.read(ring_reg(r, MS_RR_DONE), value);
        retire(r, value[15:0], status[MS_IRQ_DONE_LSB+r]);
      end
    end

    for (int k = logged; k < err_info_seen.size(); k++) begin
      if (err_info_seen[k][2:0] == MS_ERR_CMPL) begin
        repair(int'(err_info_seen[k][5:4]), err_addr_seen[k]);
      end
    end
  endtask

  // A record lost to a completion write error is retired here, as DONE will
  // not pass it before the ring writes another record, which may never come.
  // DONE is read first, so a record that it has already passed is gone.
  function void repair(int ring, longint unsigned addr);
    ms_tb_job job;
    if (!configured[ring]) return;
    foreach (waiting[ring][i]) begin
      if (waiting[ring][i].cmpl_addr == addr && waiting[ring][i].record_failed) begin
        job = waiting[ring][i];
        tb_check(i == 0, $sformatf(
                 "%s: completion write error logged with %0d older jobs of the ring waiting",
                 job.describe(), i));
        if (i != 0) return;
        void'(waiting[ring].pop_front());
        job.state = JOB_DONE;
        ahead[ring]++;
        completions++;
        $display("[%0t] %s: record lost to a completion write error, retired by software",
                 $time, job.describe());
        return;
      end
    end
  endfunction

  task automatic log_error();
    bit [31:0] info;
    bit [31:0] lo;
    bit [31:0] hi;
    apb.read(MS_REG_ERR_INFO, info);
    apb.read(MS_REG_ERR_ADDR_LO, lo);
    apb.read(MS_REG_ERR_ADDR_HI, hi);
    if (named_clear) begin
      // An error counted between the clear of ERROR and this read sets ERROR
      // again, so the next read can find the log empty
      if (info[31:16] == 0) return;
      apb.write(MS_REG_ERR_CLEAR, {info[31:16], 16'h0001});
    end else begin
      apb.write(MS_REG_ERR_CLEAR, 32'h1);
    end
    err_info_seen.push_back(info);
    err_addr_seen.push_back({24'd0, hi[7:0], lo});
    $display("[%0t] error log: code %0d ring %0d slot %0d resp %0d count %0d address %010h", $time,
             info[2:0], info[5:4], info[7:6], info[9:8], info[31:16], {hi[7:0], lo});
  endtask

  // A DONE bit that software clears may hide a completion that landed between
  // the read and the clear, so the bit is owed only when it was seen clear.
  // Records that software retired ahead of DONE are passed over first.
  function void retire(int ring, bit [15:0] new_done, bit bit_seen);
    ms_tb_job job;
    int       count;
    int       skipped;
    count = int'((new_done - done[ring][15:0]) & 16'hFFFF);
    tb_check(count <= waiting[ring].size() + ahead[ring], $sformatf(
             "ring %0d DONE moved from %0d to %0d with %0d jobs posted",
             ring,
             done[ring],
             new_done,
             waiting[ring].size() + ahead[ring]
             ));
    if (count != 0 && ahead[ring] != 0) begin
      skipped = count < ahead[ring] ? count : ahead[ring];
      tb_check(count > ahead[ring], $sformatf(
               "ring %0d DONE moved from %0d to %0d past a lost record alone",
               ring, done[ring], new_done));
      ahead[ring] -= skipped;
      count       -= skipped;
      done[ring]   = (done[ring] + skipped) & 16'hFFFF;
    end
    for (int i = 0; i < count && waiting[ring].size() != 0; i++) begin
      job = waiting[ring].pop_front();
      tb_check(job.index == int'(done[ring]), $sformatf(
               "ring %0d completed index %0d while %0d was oldest", ring, done[ring], job.index));
      tb_check(job.state == JOB_RECORDED, $sformatf(
               "%s: DONE advanced before its completion record was written", job.describe()));
      // DONE passes a record that failed to write only together with the
      // next record of the ring
      if (job.record_failed) begin
        tb_check(i + 1 < count, $sformatf(
                 "%s: DONE moved past its failed completion record alone", job.describe()));
      end else begin
        tb_check(mem.peek_beat(job.cmpl_addr) == job.record, $sformatf(
                 "%s: completion record changed after it was written", job.describe()));
      end
      job.state = JOB_DONE;
      if (job.irq()) begin
        irq_jobs[ring]++;
        if (!bit_seen && !job.record_failed) owed[ring] = 1'b1;
      end
      done[ring] = (done[ring] + 1) & 16'hFFFF;
      completions++;
    end
  endfunction

  task automatic service_loop();
    polling = 1'b1;
    forever begin
      @(posedge cpu.clk);
      for (int i = 1; i < poll_cycles && cpu.irq !== 1'b1; i++) @(posedge cpu.clk);
      if (!paused) begin
        in_service = 1'b1;
        service();
        in_service = 1'b0;
      end
    end
  endtask

  task automatic pause();
    paused = 1'b1;
    while (in_service) @(posedge cpu.clk);
  endtask

  function void resume();
    paused = 1'b0;
  endfunction

  function int pending();
    int count;
    count = 0;
    for (int r = 0; r < MS_RINGS; r++) count += waiting[r].size();
    return count;
  endfunction

  task automatic wait_idle(longint unsigned cycle_limit, output bit idle);
    longint unsigned waited;
    waited = 0;
    while (pending() != 0 && waited < cycle_limit) begin
      @(posedge cpu.clk);
      waited++;
    end
    idle = pending() == 0;
  endtask

endclass
