// ============================================================================
// tb_decoder.sv : decoder model and frame check against model-driven streams
// ============================================================================

module tb_decoder;

  import ms_tb_pkg::*;

  localparam longint unsigned DESC_ADDR = 64'h01_0000_0000;
  localparam longint unsigned CMPL_ADDR = 64'h01_0000_1000;
  localparam longint unsigned H_BASE = 64'h02_0000_0000;
  localparam longint unsigned Y_BASE = 64'h03_0000_0000;
  localparam longint unsigned NOISE_BASE = 64'h04_0000_0000;
  localparam longint unsigned LLR_BASE = 64'h05_0000_0000;

  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic                 apri_tvalid;
  logic                 apri_tready = 1'b0;
  logic          [63:0] apri_tdata;
  logic                 apri_tlast;
  logic                 extr_tvalid = 1'b0;
  logic                 extr_tready;
  logic          [63:0] extr_tdata = '0;
  logic                 extr_tlast = 1'b0;

  always #1 clk = ~clk;

  ms_tb_decoder u_decoder (.*);

  ms_tb_frames          frames;
  ms_tb_iter_scoreboard isb;
  ms_tb_stream_beat     source     [$];
  int                   sink_ready;
  int                   source_valid;

  // --------------------------------------------------------------------------
  // Block side: a random sink for a-priori beats, a source of extrinsic beats
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      apri_tready <= int'($urandom_range(99)) < sink_ready;
      if (extr_tvalid && extr_tready) void'(source.pop_front());
      if (!(extr_tvalid && !extr_tready)) begin
        if (source.size() != 0 && int'($urandom_range(99)) < source_valid) begin
          extr_tvalid <= 1'b1;
          {extr_tlast, extr_tdata} <= source[0];
        end else begin
          extr_tvalid <= 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // One job of random shape with random channels, vectors and noise words
  // --------------------------------------------------------------------------
  function automatic void poke_word(longint unsigned addr, bit [31:0] value);
    for (int b = 0; b < 4; b++) ms_model_mem_write(addr + b, int'(value[8*b+:8]));
  endfunction

  function automatic ms_tb_job make_job(int id);
    ms_tb_job        job;
    int              n;
    int              m;
    int              modulation;
    int              rbs;
    int              q;
    bit       [31:0] w             [16];
    n          = $urandom_range(MS_MAX_LAYERS, 1);
    m          = $urandom_range(MS_MAX_PORTS, n);
    modulation = $urandom_range(3);
    rbs        = $urandom_range(2, 1);

    // The first job has the longest frames, 1,344 beats
    if (id == 0) begin
      n          = MS_MAX_LAYERS;
      m          = MS_MAX_PORTS;
      modulation = 3;
    end
    q    = 2 * (modulation + 1);
    w    = '{default: 0};
    w[0] = 32'(rbs) << 16;
    w[1] = 32'(n) | (32'(m % 16) << 4) | (32'(m / 16) << 10) | (32'(modulation) << 8)
           | (32'($urandom_range(127, 1)) << 16) | (32'($urandom_range(1)) << 28) | (32'h1 << 29);

    // SPAN[0] to SPAN[7] in words 2 and 3, SPAN[8] to SPAN[15] in words 14 and 15
    for (int l = 0; l < 2 * n; l++) begin
      w[(l < 8 ? 2 : 12)+l/4] |= 32'(l < 2 ? 2 : 1) << (8 * (l % 4));
    end
    w[4]  = 32'(id);
    w[5]  = Y_BASE[31:0];
    w[6]  = LLR_BASE[31:0];
    w[7]  = H_BASE[31:0];
    w[8]  = NOISE_BASE[31:0];
    w[10] = {NOISE_BASE[39:32], H_BASE[39:32], LLR_BASE[39:32], Y_BASE[39:32]};
    w[12] = 32'(48 * m * rbs);
    w[13] = 32'(12 * n * q * rbs);

    job = new(id, 0, "clean");
    for (int i = 0; i < 16; i++) begin
      job.desc[32*i+:32] = w[i];
      poke_word(DESC_ADDR + 4 * i, w[i]);
    end
    job.desc_addr = DESC_ADDR;
    job.cmpl_addr = CMPL_ADDR;
    job.index     = id;

    for (int i = 0; i < 12 * rbs * m * n; i++) begin
      poke_word(H_BASE + 4 * i, {16'($urandom_range(4000) - 2000), 16'($urandom_range(4000) - 2000)});
    end
    for (int i = 0; i < MS_SYMBOLS * 12 * rbs * m; i++) begin
      poke_word(Y_BASE + 4 * i, {16'($urandom_range(6000) - 3000), 16'($urandom_range(6000) - 3000)});
    end
    for (int j = 0; j < rbs; j++) begin
      poke_word(NOISE_BASE + 4 * j, {5'($urandom_range(12, 4)), 11'($urandom()), 16'($urandom_range(
                400, 20))});
    end
    return job;
  endfunction

  // --------------------------------------------------------------------------
  // Each job: frames taken, model run, beats sent back with one planted fault
  // of the kinds in the table below, mismatches counted
  // --------------------------------------------------------------------------
  initial begin
    ms_tb_job         job;
    ms_tb_stream_beat beats   [$];
    int               jobs;
    int               mode;
    int               pick;
    int               expected;
    int               planned;
    longint unsigned  compared;
    longint unsigned  waited;
    int               mode_count[6];
    int               longest;
    bit               found;

    if (!$value$plusargs("jobs=%d", jobs)) jobs = 20;
    if (!$value$plusargs("sink_ready=%d", sink_ready)) sink_ready = 50;
    if (!$value$plusargs("source_valid=%d", source_valid)) source_valid = 60;
    frames          = new();
    frames.quiet    = 1'b1;
    isb             = new(null, null, frames);
    u_decoder.frames = frames;
    ms_model_mem_reset();
    ms_model_set_build(1);
    if (ms_model_set_job_limits(MS_MAX_LAYERS, MS_MAX_PORTS) == 0) begin
      tb_fail($sformatf("the model refuses jobs of %0d layers over %0d ports", MS_MAX_LAYERS,
                        MS_MAX_PORTS));
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    expected = 0;
    for (int id = 0; id < jobs; id++) begin
      job = make_job(id);
      planned = 0;
      if (job.desc[MS_D_FLAG_APRIORI]) planned = job.rb_count() * ms_tb_frames::frame_beats(job);
      frames.plan_job(job);
      for (waited = 0; (frames.apri_plan.size() != 0 || apri_tvalid) && waited < 100_000; waited++) begin
        @(posedge clk);
      end
      tb_check(frames.apri_plan.size() == 0 && ms_model_apri_left() == planned, $sformatf(
               "job %0d: %0d a-priori beats reached the model, %0d planned", id, ms_model_apri_left(), planned));

      void'(isb.model_stream_job(job, 0, beats));
      tb_check(job.model_status == MS_ST_OK && beats.size() == job.rb_count()
               * ms_tb_frames::frame_beats(job) && ms_model_apri_left() == 0, $sformatf(
               "job %0d: model status %0d with %0d extrinsic beats", id, job.model_status,
               beats.size()));

      // 0 exact, 1 one LLR changed, 2 zeros where zeros may stand, 3 one LLR
      // changed where zeros may stand, 4 TLAST moved, 5 a nonzero beat zeroed
      // where zeros may not stand
      mode = id % 6;
      mode_count[mode]++;
      frames.expect_job(job, beats, mode inside {2, 3});
      pick = $urandom_range(beats.size() - 1);
      case (mode)
        1: begin
          beats[pick][8*(pick%8)+:8] ^= 8'h01;
          expected++;
        end
        2: for (int i = 0; i < beats.size(); i += 3) beats[i][63:0] = '0;
        3: begin
          beats[pick][8*(pick%8)+:8] = beats[pick][8*(pick%8)+:8] == 8'h55 ? 8'h56 : 8'h55;
          expected++;
        end
        4: begin
          beats[pick][64] ^= 1'b1;
          expected++;
        end
        5: begin
          while (beats[pick][63:0] == 0) pick = (pick + 1) % beats.size();
          beats[pick][63:0] = '0;
          expected++;
        end
        default: ;
      endcase
      compared = frames.extr_compared;
      foreach (beats[i]) source.push_back(beats[i]);
      for (waited = 0; (source.size() != 0 || frames.extr_seen.size() != 0) && waited < 100_000;
           waited++) begin
        @(posedge clk);
      end
      tb_check(frames.extr_compared - compared == longint'(beats.size()), $sformatf(
               "job %0d: %0d of %0d extrinsic beats compared", id, frames.extr_compared - compared,
               beats.size()));
      tb_check(frames.extr_mismatches == expected, $sformatf(
               "job %0d (fault kind %0d): %0d mismatches counted, %0d planted", id, mode,
               frames.extr_mismatches, expected));
    end

    frames.final_check();
    foreach (mode_count[i]) tb_check(mode_count[i] != 0, $sformatf("fault kind %0d never tried", i));
    longest = 21 * MS_MAX_LAYERS * 8;
    found   = 1'b0;
    foreach (frames.extr_frame_beats[i]) if (frames.extr_frame_beats[i] == longest) found = 1'b1;
    tb_check(found, $sformatf(
             "no extrinsic frame of %0d beats (%0d layers of 256-QAM) was compared", longest,
             MS_MAX_LAYERS));
    $display("decoder self-test: %0d jobs, %0d beats compared, %0d planted faults found", jobs,
             frames.extr_compared, frames.extr_mismatches);
    if (tb_errors == 0 && tb_checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #2_000_000;
    tb_fail("watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
