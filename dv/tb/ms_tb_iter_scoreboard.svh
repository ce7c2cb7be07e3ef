// ============================================================================
// ms_tb_iter_scoreboard.svh : stream jobs and spilled context against the model
// ============================================================================

class ms_tb_iter_scoreboard extends ms_tb_scoreboard;
  ms_tb_frames frames;
  ms_tb_job    spilled[$];
  int          model_dry;

  function new(ms_tb_memory mem, ms_tb_software sw, ms_tb_frames frames);
    super.new(mem, sw, 1'b1);
    this.frames = frames;
    model_dry   = 0;
  endfunction

  task automatic run();
    ms_tb_beat beat;
    forever begin
      mem.watched.get(beat);
      take_record(beat);
    end
  endtask

  static function bit uses_stream(ms_tb_job job);
    return job.desc[MS_D_FLAG_APRIORI] || job.desc[MS_D_FLAG_STREAM];
  endfunction

  // A PERMUTE descriptor that breaks one of the mode's own rules (interface
  // specification, section 5.2)
  static function bit permute_invalid(ms_tb_job job);
    int     n;
    longint lower;
    n = job.layers();
    if (!job.permute() || n < 1 || n > MS_JOB_MAX_LAYERS) return 1'b0;
    if (n > PERMUTE_MAX_LAYERS || job.ports() > PERMUTE_MAX_PORTS) return 1'b1;
    if (job.desc[MS_D_FLAG_SPILL] || job.desc[MS_D_FLAG_RELOAD]) return 1'b1;
    if (job.span(2 * n - 1) != 1 || job.span(2 * n - 2) != 1) return 1'b1;
    lower = 1;
    for (int level = 0; level < 2 * n - 2; level++) lower *= job.span(level);
    return longint'(job.pam() + 1) * lower > MS_MAX_LEAVES;
  endfunction

  static function longint unsigned context_base(ms_tb_job job);
    return job.address(MS_D_CTX_LO_LSB, MS_D_CTX_HI_LSB);
  endfunction

  // --------------------------------------------------------------------------
  // Spilled context: every byte the model holds there is expected
  // --------------------------------------------------------------------------
  function void note_context(ms_tb_job job);
    longint unsigned base;
    base = context_base(job);
    for (longint unsigned i = 0; i < 64'(context_tile_bytes(job.layers()) * job.rb_count()); i++)
        begin
      expected[base+i] = 8'(ms_model_mem_read(base + i));
    end
    if (job.state inside {JOB_RECORDED, JOB_DONE} && job.model_status == MS_ST_OK
        && int'(job.record[MS_C_STATUS_LSB+:8]) == MS_ST_OK) begin
      spilled.push_back(job);
    end
  endfunction

  // LLR bytes that the model's run of a failed job wrote
  function void snapshot_written(ms_tb_job job);
    longint unsigned addr;
    for (int t = 0; t < MS_SYMBOLS; t++) begin
      for (int i = 0; i < job.run_bytes(); i++) begin
        addr = job.llr_address(t, i);
        if (ms_model_job_wrote(addr)) expected[addr] = 8'(ms_model_mem_read(addr));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Model run of a stream job: the a-priori frames are rewound for the run
  // with read errors, and the extrinsic frames of the last run are kept
  // --------------------------------------------------------------------------
  function bit [255:0] model_stream_job(ms_tb_job job, int slot, ref ms_tb_stream_beat beats[$]);
    bit          [255:0] value;
    int                  position;
    int                  status;
    int unsigned         beat      [3];

    for (int w = 0; w < MS_DESC_WORDS; w++) begin
      for (int b = 0; b < 4; b++) begin
        ms_model_mem_write(job.desc_addr + 4 * w + b, int'(job.word(w) >> (8 * b)) & 8'hFF);
      end
    end
    while (ms_model_extr_pop(beat) != 0) begin
    end

    position = ms_model_apri_tell();
    status = ms_model_run_job(job.ring, slot, job.index, job.desc_addr, job.cmpl_addr);
    if (status == -2) begin
      model_dry++;
      tb_fail($sformatf(
              "%s completed before the block took its a-priori frames", job.describe()));
    end
    value = model_record(job.cmpl_addr);
    job.model_status = int'(value[MS_C_STATUS_LSB+:8]);
    if (!job.desc[MS_D_FLAG_STREAM] && !job.spec_invalid(1'b1)) begin
      if (job.model_status == MS_ST_OK) snapshot(job);
      else if (job.model_status == MS_ST_FRAME_ERR) snapshot_written(job);
    end

    if (job.err_beat.size() != 0 && status != -2) begin
      while (ms_model_extr_pop(beat) != 0) begin
      end
      ms_model_apri_seek(position);
      foreach (job.err_beat[i]) ms_model_read_error(job.err_beat[i], job.err_resp[i]);
      void'(ms_model_run_job(job.ring, slot, job.index, job.desc_addr, job.cmpl_addr));
      value = model_record(job.cmpl_addr);
      job.model_status = int'(value[MS_C_STATUS_LSB+:8]);
    end

    beats.delete();
    while (ms_model_extr_pop(beat) != 0) begin
      beats.push_back({beat[2][0], beat[1], beat[0]});
    end
    if (job.desc[MS_D_FLAG_STREAM]) vector_counts(job, 1'b0);
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Completion records
  // --------------------------------------------------------------------------
  function void take_record(ms_tb_beat beat);
    ms_tb_job job;
    int       ring;
    int       index;
    ring  = int'(beat.data[MS_C_RING_LSB+:MS_RING_W]);
    index = int'(beat.data[MS_C_INDEX_LSB+:16]);
    job   = sw.configured[ring] ? sw.lookup(ring, index) : null;
    if (job != null && job.state == JOB_POSTED && uses_stream(job)) begin
      take_stream_record(beat, job);
    end else begin
      super.take_record(beat);
    end
    if (job != null && job.desc[MS_D_FLAG_SPILL] && job.state == JOB_RECORDED) note_context(job);
  endfunction

  function void take_stream_record(ms_tb_beat beat, ms_tb_job job);
    bit               [255:0] dut;
    bit               [255:0] model;
    int                       slot;
    int                       status;
    bit                       stream_out;
    ms_tb_stream_beat         beats     [$];

    dut        = beat.data;
    slot       = int'(dut[MS_C_SLOT_LSB+:MS_TAG_W]);
    status     = int'(dut[MS_C_STATUS_LSB+:8]);
    stream_out = job.desc[MS_D_FLAG_STREAM];

    tb_check(beat.strb == '1, $sformatf(
             "completion record at %010h written with strobes %08h", beat.addr, beat.strb));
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
    job.slot          = slot;
    job.record        = dut;
    job.state         = JOB_RECORDED;
    job.record_failed = beat.resp != 2'b00;
    job.record_cycle  = beat.cycle;

    model = model_stream_job(job, slot, beats);
    sampled.push_back(job);
    $display("[%0t] %s: %s, model %s, %0d extrinsic beats%s", $time, job.describe(), status_name(
             status), status_name(job.model_status), beats.size(),
             job.record_failed ? ", record write failed" : "");

    tb_check((job.model_status == MS_ST_INVALID) == job.spec_invalid(1'b1), $sformatf(
             "%s: model status %s disagrees with the descriptor rules",
             job.describe(),
             status_name(
                 job.model_status
             )
             ));
    tb_check(job.model_status == MS_ST_INVALID || !stream_out
             || beats.size() == job.rb_count() * ms_tb_frames::frame_beats(job), $sformatf(
             "%s: the model sent %0d extrinsic beats", job.describe(), beats.size()));

    if (job.model_status == MS_ST_OK && status == MS_ST_OK) begin
      compare_record(job, dut, model, 8'hFF);
      job.check = stream_out ? CHECK_NONE : CHECK_FULL;
      frames.expect_job(job, beats, 1'b0);
    end else if (job.model_status == MS_ST_INVALID && status == MS_ST_INVALID) begin
      compare_record(job, dut, model, 8'hFF);
      frames.expect_job(job, beats, 1'b0);
    end else if (job.model_status == MS_ST_INVALID && status == MS_ST_ABORTED
                 && job.role == "abortable") begin
      compare_record(job, dut, aborted_record(job, slot), 8'hFF);
    end else if (job.model_status inside {MS_ST_OK, MS_ST_RD_ERR} && status == MS_ST_ABORTED
                 && job.role == "abortable") begin
      compare_record(job, dut, aborted_record(job, slot), 8'hE3);
      check_failed(job, beats);
      frames.expect_job(job, beats, 1'b1);
    end else if (job.model_status == MS_ST_RD_ERR && status == MS_ST_RD_ERR) begin
      compare_record(job, dut, model, 8'hE3);
      check_burst_address(job, dut);
      check_failed(job, beats);
      frames.expect_job(job, beats, 1'b1);
    end else if (job.model_status == MS_ST_FRAME_ERR && status == MS_ST_FRAME_ERR) begin
      compare_record(job, dut, model, 8'hE3);
      check_failed(job, beats);
      frames.expect_job(job, beats, 1'b1);
    end else if (job.model_status == MS_ST_FRAME_ERR && status == MS_ST_ABORTED
                 && job.role == "abortable") begin
      // The abort reached the slot before the bad TLAST did
      compare_record(job, dut, aborted_record(job, slot), 8'hE3);
      check_failed(job, beats);
      frames.expect_job(job, beats, 1'b1);
    end else if (job.model_status == MS_ST_OK && status == MS_ST_WR_ERR
                 && job.werr_beat.size() != 0) begin
      compare_record(job, dut, write_error_record(job, slot), 8'hE3);
      check_failed(job, beats);
      frames.expect_job(job, beats, 1'b1);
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
      // The frames still go on the stream, so later jobs stay in step
      frames.expect_job(job, beats, 1'b1);
    end
    if (job.permute()) check_permute_missing(job, dut);
  endfunction

  // A job with LLRs in memory is checked run by run, a STREAM_OUT job
  // against the vectors that its extrinsic frames carry
  function void check_failed(ms_tb_job job, ms_tb_stream_beat beats[$]);
    if (!job.desc[MS_D_FLAG_STREAM]) begin
      check_written(job);
      return;
    end
    frames.count_job(job, beats);
    job.check = CHECK_NONE;
  endfunction

  // --------------------------------------------------------------------------
  // Reset: stream jobs in flight owe nothing, other jobs as in the uplink
  // build, and the streams restart at a frame boundary
  // --------------------------------------------------------------------------
  function void abandon();
    ms_tb_job job;
    for (int r = 0; r < MS_RINGS; r++) begin
      for (int i = 0; i < sw.waiting[r].size(); i++) begin
        job = sw.waiting[r][i];
        if (job.state != JOB_POSTED) continue;
        if (uses_stream(job)) begin
          job.state = JOB_ABANDONED;
          job.check = CHECK_NONE;
        end else begin
          void'(model_job(job, 0));
          job.state = JOB_ABANDONED;
          if (job.model_status == MS_ST_OK || job.err_beat.size() != 0) job.check = CHECK_WRITTEN;
          if (job.desc[MS_D_FLAG_SPILL]) note_context(job);
        end
      end
    end
    records = 0;
    frames.reset();
  endfunction

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  function void final_check();
    longint unsigned base;
    int              missing;
    missing = 0;
    foreach (spilled[j]) begin
      base = context_base(spilled[j]);
      for (longint unsigned i = 0;
           i < 64'(context_tile_bytes(spilled[j].layers()) * spilled[j].rb_count()); i++) begin
        if (!mem.written.exists(base + i)) missing++;
      end
    end
    $display("scoreboard: %0d spilled jobs, %0d context bytes never written", spilled.size(),
             missing);
    tb_check(missing == 0, $sformatf("%0d context bytes of spilled jobs were never written",
                                     missing));
    super.final_check();
    frames.final_check();
  endfunction

endclass
