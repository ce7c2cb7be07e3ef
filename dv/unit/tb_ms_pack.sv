// ============================================================================
// tb_ms_pack.sv : codeword order, runs, statistics and streams of ms_pack
// ============================================================================

module tb_ms_pack;

  `include "ms_defs.vh"

  parameter int ITERATIVE = 1;

  localparam int SLOTS = 4;
  localparam int CREDITS = 32;
  localparam int VECTORS = 168;
  localparam int ERROR_LIMIT = 20;
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int LAYERS = MS_MAX_LAYERS;
  localparam int PERM_W = MS_RR8_PERM_W;
  localparam int VECTOR_BYTES = MS_PACK_BITS;
  // A run of 12 vectors of 64 bytes from the last byte of a beat
  localparam int MAX_RUN_BEATS = (12 * VECTOR_BYTES + 31 + 31) / 32;
  localparam int FOUR_LAYER_RUN_BEATS = (12 * VECTOR_BYTES / 2 + 31 + 31) / 32;

  // Tile record fields
  localparam int TINFO_KILL = 13;
  localparam int TINFO_LAST = 14;
  localparam int TINFO_EMPTY = 15;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;

  logic [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc = '0;
  logic [          MS_SLOTS-1:0] regs_slot_kill = '0;
  logic                          llr_vec_valid = 1'b0;
  logic                          llr_vec_marker = 1'b0;
  logic [        MS_TINFO_W-1:0] llr_vec_info = '0;
  logic [      MS_VEC_IDX_W-1:0] llr_vec_index = '0;
  logic [     MS_PACK_LLR_W-1:0] llr_vec_llr = '0;
  logic [      MS_PACK_BITS-1:0] llr_vec_clip = '0;
  logic [      MS_PACK_BITS-1:0] llr_vec_miss = '0;
  logic [   MS_VSIDE_PERM_W-1:0] llr_vec_perm = '0;
  logic                          pack_credit;
  logic                          pack_wr_valid;
  logic                          dma_wr_ready = 1'b0;
  logic                          pack_wr_end;
  logic                          pack_wr_first;
  logic                          pack_wr_last;
  logic [          MS_TAG_W-1:0] pack_wr_tag;
  logic [         MS_AXI_AW-1:0] pack_wr_addr;
  logic [         MS_AXI_DW-1:0] pack_wr_data;
  logic [         MS_AXI_SW-1:0] pack_wr_strb;
  logic [    MS_DMA_STATS_W-1:0] pack_wr_stats;
  logic                          extr_tvalid;
  logic                          extr_tready = 1'b0;
  logic [      MS_STREAM_DW-1:0] extr_tdata;
  logic                          extr_tlast;

  always #1 clk = ~clk;

  ms_pack #(
      .ITERATIVE(ITERATIVE)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_slot_desc(regs_slot_desc),
      .regs_slot_kill(regs_slot_kill),
      .llr_vec_valid (llr_vec_valid),
      .llr_vec_marker(llr_vec_marker),
      .llr_vec_info  (llr_vec_info),
      .llr_vec_index (llr_vec_index),
      .llr_vec_llr   (llr_vec_llr),
      .llr_vec_clip  (llr_vec_clip),
      .llr_vec_miss  (llr_vec_miss),
      .llr_vec_perm  (llr_vec_perm),
      .pack_credit   (pack_credit),
      .pack_wr_valid (pack_wr_valid),
      .dma_wr_ready(dma_wr_ready),
      .pack_wr_end   (pack_wr_end),
      .pack_wr_first (pack_wr_first),
      .pack_wr_last  (pack_wr_last),
      .pack_wr_tag   (pack_wr_tag),
      .pack_wr_addr  (pack_wr_addr),
      .pack_wr_data  (pack_wr_data),
      .pack_wr_strb  (pack_wr_strb),
      .pack_wr_stats (pack_wr_stats),
      .extr_tvalid   (extr_tvalid),
      .extr_tready   (extr_tready),
      .extr_tdata    (extr_tdata),
      .extr_tlast    (extr_tlast)
  );

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  task automatic expect_int(input string what, input longint actual, input longint expected);
    checks++;
    if (actual != expected) fail($sformatf("%s is %0d, expected %0d", what, actual, expected));
  endtask

  // --------------------------------------------------------------------------
  // Job records
  // --------------------------------------------------------------------------
  // Expected bytes are placed by the interface formula
  //   LLR_BASE + t LLR_PITCH + (f N + n) Q + b, with f = 12 j + sc
  // for original layer n, independent of how the design builds its beats.
  typedef struct {
    int          id;
    int          tag;
    int          layers;
    int          modulation;
    int          bits;
    longint      base;
    longint      pitch;
    int          rb_count;
    bit          stream;
    bit          empty;
    bit          killed;
    bit          permute;       // one vector every 4 N cycles, layer order
    int          kill_at;       // launches of the job before the kill
    longint      kill_cycle;    // cycle the kill flag rose
    int          frames_through; // stream frames up to this job's last
  } job_t;

  // One run: the launched vectors of symbol t of tile j
  typedef struct {
    int     job;
    int     tile;
    int     symbol;
    int     launched;
    int     clipped;
    int     missing;
    int     total;
    int     present;
    int     wrong;
    bit     stream;         // LLRs leave on the stream, none in memory
    longint first_arrival;
  } run_t;

  job_t             jobs            [$];
  run_t             runs            [$];
  byte              expect_byte     [longint];
  int               byte_run        [longint];
  int               written         [longint];
  int               job_end_seen    [int];
  int               end_queue       [$];
  byte              stream_expect   [$];
  int               stream_frames_expected = 0;
  int               stream_frame_beats [$];
  int               stream_frame_layers [$];
  int               wide_frame_stalls = 0;
  int               long_runs = 0;
  int               stream_frames_seen = 0;
  longint           cycle = 0;
  int               credits = CREDITS;
  int               launches = 0;
  int               permute_launches = 0;
  int               beats_seen = 0;
  int               partial_runs = 0;
  int               dropped_runs = 0;
  int               slot_busy       [SLOTS];

  always @(posedge clk) cycle++;

  // --------------------------------------------------------------------------
  // Credits, as ms_rot keeps them
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && pack_credit) begin
      credits++;
      if (credits > CREDITS) fail("pack_credit returned a credit that was never taken");
    end
  end

  // --------------------------------------------------------------------------
  // Launches
  // --------------------------------------------------------------------------
  int gap_min = 4;
  int gap_max = 6;

  task automatic launch(input bit marker, input logic [MS_TINFO_W-1:0] info, input int index,
                        input logic [MS_PACK_LLR_W-1:0] llr, input logic [VECTOR_BYTES-1:0] clip,
                        input logic [VECTOR_BYTES-1:0] miss,
                        input logic [MS_VSIDE_PERM_W-1:0] perm);
    while (credits == 0) begin
      @(negedge clk);
    end
    llr_vec_valid  = 1'b1;
    llr_vec_marker = marker;
    llr_vec_info   = info;
    llr_vec_index  = 8'(index);
    llr_vec_llr    = llr;
    llr_vec_clip   = clip;
    llr_vec_miss   = miss;
    llr_vec_perm   = perm;
    credits--;
    launches++;
    if (info[MS_TINFO_PERMUTE]) permute_launches++;
    @(negedge clk);
    llr_vec_valid = 1'b0;
    repeat ($urandom_range(gap_max, gap_min) - 1) @(negedge clk);
  endtask

  function automatic logic [MS_TINFO_W-1:0] info_of(input int tag, input int tile, input bit kill,
                                                    input bit last, input bit empty,
                                                    input bit permute);
    logic [MS_TINFO_W-1:0] info;
    info = '0;
    info[1:0] = 2'(tag);
    info[10:2] = 9'(tile);
    info[TINFO_KILL] = kill;
    info[TINFO_LAST] = last;
    info[TINFO_EMPTY] = empty;
    info[MS_TINFO_PERMUTE] = permute;
    return info;
  endfunction

  task automatic set_slot(input job_t job);
    logic [511:0] desc;
    desc = '0;
    desc[16+:9] = 9'(job.rb_count);
    desc[32+:4] = 4'(job.layers);
    desc[36+:4] = 4'(job.layers);
    desc[40+:2] = 2'(job.modulation);
    desc[48+:8] = 8'd64;
    desc[32+29] = job.stream;
    desc[192+:32] = job.base[31:0];
    desc[328+:8] = job.base[39:32];
    desc[416+:32] = job.pitch[31:0];
    regs_slot_desc[512*job.tag+:512] = desc;
  endtask

  task automatic run_job(input job_t job);
    int     job_index;
    int     launched_in_job = 0;
    bit     kill_now;

    job_index = jobs.size();
    gap_min = job.permute ? 4 * job.layers : (job.layers > 4 ? 8 : 4);
    gap_max = gap_min + 2;
    job.frames_through = stream_frames_expected + ((job.stream && !job.empty) ? job.rb_count : 0);
    jobs.push_back(job);
    set_slot(job);
    slot_busy[job.tag] = 1;

    if (job.empty) begin
      launch(1'b1, info_of(job.tag, 0, 1'b1, 1'b1, 1'b1, 1'b0), 0, '0, '0, '0, '0);
      return;
    end

    for (int tile = 0; tile < job.rb_count; tile++) begin
      bit last_tile;
      last_tile = (tile == job.rb_count - 1);
      for (int v = 0; v < VECTORS; v++) begin
        logic [  MS_PACK_LLR_W-1:0] llr;
        logic [   VECTOR_BYTES-1:0] clip;
        logic [   VECTOR_BYTES-1:0] miss;
        logic [MS_VSIDE_PERM_W-1:0] perm;
        int           symbol;
        int           subcarrier;

        // Kill as ms_rot sees it before a launch
        if (job.killed && launched_in_job == job.kill_at && regs_slot_kill[job.tag] == 1'b0) begin
          regs_slot_kill[job.tag] = 1'b1;
          jobs[job_index].kill_cycle = cycle;
        end
        kill_now = regs_slot_kill[job.tag];
        // The marker's zeros are expected before it is launched, because
        // launch() returns only after the gap behind it, and a gap of 4 N
        // cycles outlasts the pipeline.
        if (kill_now) begin
          if (job.stream) begin
            int bytes_per_vector = job.layers * job.bits;
            for (int rest = v; rest < VECTORS; rest++) begin
              for (int k = 0; k < bytes_per_vector; k++) stream_expect.push_back(8'd0);
            end
            if (v == 0) begin
              stream_frames_expected++;
              stream_frame_beats.push_back(21 * bytes_per_vector);
              stream_frame_layers.push_back(job.layers);
            end
          end
          launch(1'b1, info_of(job.tag, tile, 1'b1, last_tile, 1'b0, job.permute), 0, '0, '0, '0,
                 '0);
          break;
        end

        // Random LLRs, a random layer order and random flags, with junk in
        // the bits past N and Q. A PERMUTE vector is already in layer order
        // and has every counter-hypothesis.
        begin
          int chosen[$];
          for (int n = 0; n < job.layers; n++) chosen.push_back(n);
          chosen.shuffle();
          perm = '0;
          for (int k = 0; k < LAYERS; k++) begin
            perm[PERM_W*k+:PERM_W] = (k < job.layers) ? 3'(chosen[k]) : 3'($urandom);
          end
          if (job.permute) begin
            for (int k = 0; k < LAYERS; k++) perm[PERM_W*k+:PERM_W] = 3'(k);
          end
        end
        for (int w = 0; w < MS_PACK_LLR_W / 32; w++) llr[32*w+:32] = $urandom;
        clip = {$urandom, $urandom};
        miss = job.permute ? '0 : {$urandom, $urandom};

        symbol     = v / 12;
        subcarrier = v % 12;
        begin
          longint addr;
          int     f;
          int     run_index;
          int     clipped = 0;
          int     missing = 0;
          f = 12 * tile + subcarrier;
          if (subcarrier == 0) begin
            run_t run;
            run.job = job_index;
            run.tile = tile;
            run.symbol = symbol;
            run.launched = 0;
            run.clipped = 0;
            run.missing = 0;
            run.first_arrival = cycle;
            run.total = 0;
            run.present = 0;
            run.wrong = 0;
            run.stream = job.stream;
            runs.push_back(run);
          end
          run_index = runs.size() - 1;
          for (int k = 0; k < job.layers; k++) begin
            for (int b = 0; b < job.bits; b++) begin
              int n;
              n = perm[PERM_W*k+:PERM_W];
              addr = job.base + symbol * job.pitch + (f * job.layers + n) * job.bits + b;
              if (!job.stream) begin
                expect_byte[addr] = llr[8*(8*k+b)+:8];
                byte_run[addr] = run_index;
              end
              runs[run_index].total++;
              clipped += clip[8*k+b];
              missing += miss[8*k+b];
            end
          end
          runs[run_index].launched++;
          runs[run_index].clipped += clipped;
          runs[run_index].missing += missing;
          if (job.stream) begin
            for (int n = 0; n < job.layers; n++) begin
              for (int k = 0; k < job.layers; k++) begin
                if (perm[PERM_W*k+:PERM_W] == n) begin
                  for (int b = 0; b < job.bits; b++) stream_expect.push_back(llr[8*(8*k+b)+:8]);
                end
              end
            end
            if (v == 0) begin
              stream_frames_expected++;
              stream_frame_beats.push_back(21 * job.layers * job.bits);
              stream_frame_layers.push_back(job.layers);
            end
          end
        end
        launch(1'b0, info_of(job.tag, tile, 1'b0, last_tile, 1'b0, job.permute), v, llr, clip, miss,
               perm);
        launched_in_job++;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Write engine
  // --------------------------------------------------------------------------
  int    ready_percent = 70;
  bit    in_run = 1'b0;
  longint run_next_beat;
  int    run_tag;
  int    run_beats;

  always @(negedge clk) begin
    dma_wr_ready <= rst_n && ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (rst_n && pack_wr_valid && dma_wr_ready) begin
      beats_seen++;
      if (pack_wr_end) begin
        if (in_run) fail("job end inside a run");
        end_queue.push_back(pack_wr_tag);
        check_job_end(pack_wr_tag, pack_wr_stats);
      end else begin
        longint beat;
        beat = pack_wr_addr >> 5;
        if (pack_wr_addr[4:0] != 0) fail("beat address not 32-byte aligned");
        if (pack_wr_first) begin
          if (in_run) fail("first beat inside a run");
          in_run    = 1'b1;
          run_tag   = pack_wr_tag;
          run_beats = 0;
        end else begin
          if (!in_run) fail("beat outside a run");
          if (beat != run_next_beat) fail($sformatf("beat %h does not follow %h", beat, run_next_beat - 1));
          if (pack_wr_tag != run_tag) fail("tag changed inside a run");
        end
        run_beats++;
        run_next_beat = beat + 1;
        if (pack_wr_last) in_run = 1'b0;
        if (pack_wr_last && run_beats > FOUR_LAYER_RUN_BEATS) long_runs++;
        if (run_beats > MAX_RUN_BEATS) fail($sformatf("run longer than %0d beats", MAX_RUN_BEATS));
        for (int i = 0; i < 32; i++) begin
          if (pack_wr_strb[i]) begin
            longint addr;
            addr = pack_wr_addr + i;
            checks++;
            if (!expect_byte.exists(addr)) begin
              fail($sformatf("strobe on byte %h, which is no LLR of a launched vector", addr));
            end else if (jobs[runs[byte_run[addr]].job].tag != pack_wr_tag) begin
              fail($sformatf("byte %h written with tag %0d", addr, pack_wr_tag));
            end
            if (written.exists(addr)) begin
              fail($sformatf("byte %h written twice", addr));
            end else if (expect_byte.exists(addr)) begin
              written[addr] = 1;
              runs[byte_run[addr]].present++;
              if (pack_wr_data[8*i+:8] !== expect_byte[addr]) runs[byte_run[addr]].wrong++;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Job end checks
  // --------------------------------------------------------------------------
  int next_end_job = 0;

  task automatic check_job_end(input int tag, input logic [95:0] stats);
    int vectors = 0;
    int clipped = 0;
    int missing = 0;
    int job_index;
    job_index = next_end_job++;
    if (job_index >= jobs.size()) begin
      fail("job end with no job in flight");
      return;
    end
    expect_int("job end tag", tag, jobs[job_index].tag);
    foreach (runs[r]) begin
      if (runs[r].job == job_index) begin
        int present;
        int wrong;
        int total;
        present = runs[r].present;
        wrong   = runs[r].wrong;
        total   = runs[r].total;
        checks++;
        if (runs[r].stream) begin
          // Every launched vector of a stream job is counted, and none of
          // its bytes may reach the write engine
          vectors += runs[r].launched;
          clipped += runs[r].clipped;
          missing += runs[r].missing;
          continue;
        end
        if (wrong != 0) fail($sformatf("job %0d tile %0d symbol %0d: %0d wrong bytes", job_index,
                                       runs[r].tile, runs[r].symbol, wrong));
        if (present != 0 && present != total) begin
          fail($sformatf("job %0d tile %0d symbol %0d: %0d of %0d bytes written", job_index,
                         runs[r].tile, runs[r].symbol, present, total));
        end
        if (present == total && total > 0) begin
          vectors += runs[r].launched;
          clipped += runs[r].clipped;
          missing += runs[r].missing;
          if (runs[r].launched != 12) partial_runs++;
        end else begin
          dropped_runs++;
        end
        if (!jobs[job_index].killed && present != total) begin
          fail($sformatf("job %0d tile %0d symbol %0d of a live job was dropped", job_index,
                         runs[r].tile, runs[r].symbol));
        end
        if (jobs[job_index].killed && jobs[job_index].kill_cycle >= 0 &&
            runs[r].first_arrival > jobs[job_index].kill_cycle + 2 && present != 0) begin
          fail($sformatf("job %0d tile %0d symbol %0d launched after the kill was written",
                         job_index, runs[r].tile, runs[r].symbol));
        end
      end
    end
    // Every stream job, aborted or not, completes only after its stream
    // frames have been passed
    if (jobs[job_index].stream) begin
      checks++;
      if (stream_frames_seen < jobs[job_index].frames_through) begin
        fail($sformatf("job %0d ended with %0d stream frames passed of %0d", job_index,
                       stream_frames_seen, jobs[job_index].frames_through));
      end
    end
    expect_int("VECTORS", stats[31:0], vectors);
    expect_int("CLIPPED", stats[63:32], clipped);
    expect_int("MISSING", stats[95:64], missing);
    regs_slot_kill[jobs[job_index].tag] = 1'b0;
    slot_busy[jobs[job_index].tag] = 0;
  endtask

  // --------------------------------------------------------------------------
  // Extrinsic stream
  // --------------------------------------------------------------------------
  int stream_ready_percent = 80;
  int frame_beats = 0;

  always @(negedge clk) begin
    extr_tready <= rst_n && ($urandom_range(99) < stream_ready_percent);
  end

  // Back-pressure on frames of more than four layers
  always @(posedge clk) begin
    if (rst_n && extr_tvalid && !extr_tready && stream_frame_layers.size() != 0 &&
        stream_frame_layers[0] > 4) begin
      wide_frame_stalls++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && extr_tvalid && extr_tready) begin
      frame_beats++;
      for (int i = 0; i < 8; i++) begin
        checks++;
        if (stream_expect.size() == 0) begin
          fail("stream beat with no LLR expected");
          break;
        end else begin
          byte expected;
          expected = stream_expect.pop_front();
          if (extr_tdata[8*i+:8] !== expected) begin
            fail($sformatf("stream byte %0d of frame %0d is %h, expected %h", i, stream_frames_seen,
                           extr_tdata[8*i+:8], expected));
          end
        end
      end
      checks++;
      if (stream_frame_beats.size() == 0) begin
        fail("stream beat outside any expected frame");
      end else if (extr_tlast !== (frame_beats == stream_frame_beats[0])) begin
        fail($sformatf("TLAST %b on beat %0d of a %0d-beat frame", extr_tlast, frame_beats,
                       stream_frame_beats[0]));
      end
      if (stream_frame_beats.size() != 0 && frame_beats == stream_frame_beats[0]) begin
        void'(stream_frame_beats.pop_front());
        void'(stream_frame_layers.pop_front());
        stream_frames_seen++;
        frame_beats = 0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic random_job(input int id, input int tag, input bit allow_kill);
    job_t job;
    int   row_bytes;
    job.id         = id;
    job.tag        = tag;
    job.layers     = $urandom_range(LAYERS, 1);
    job.modulation = $urandom_range(3);
    job.bits       = 2 * (job.modulation + 1);
    job.rb_count   = $urandom_range(3, 1);
    job.stream     = ITERATIVE && $urandom_range(1);
    job.empty      = allow_kill && ($urandom_range(9) == 0);
    job.killed     = allow_kill && !job.empty && ($urandom_range(3) == 0);
    job.permute    = job.layers <= 4 && $urandom_range(2) == 0;
    job.kill_at    = $urandom_range(job.rb_count * VECTORS - 1);
    job.kill_cycle = -1;
    job.base       = (longint'(id + 1) << 24) + 4 * $urandom_range(2047);
    // Pitches near a page put runs across 4 KB boundaries. A pitch below the
    // row of the job would overlap the symbols.
    row_bytes      = 12 * job.rb_count * job.layers * job.bits;
    job.pitch      = 4 * $urandom_range(1100, 288);
    if (job.pitch < row_bytes) job.pitch = row_bytes + 4 * $urandom_range(3);
    while (slot_busy[tag]) @(negedge clk);
    run_job(job);
  endtask

  initial begin
    int job_count;
    int id = 0;

    if (!$value$plusargs("jobs=%d", job_count)) job_count = 24;
    foreach (slot_busy[s]) slot_busy[s] = 0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Directed: every N and modulation once in each mode, full speed, no
    // kill. PERMUTE jobs give one vector every 4 N cycles.
    ready_percent = 100;
    stream_ready_percent = 100;
    for (int mode = 0; mode < 2; mode++) begin
      for (int n = 1; n <= (mode == 1 ? 4 : LAYERS); n++) begin
        for (int m = 0; m < 4; m++) begin
          job_t job;
          job.id = id;
          job.tag = id % SLOTS;
          job.layers = n;
          job.modulation = m;
          job.bits = 2 * (m + 1);
          job.rb_count = 1;
          job.stream = ITERATIVE;
          job.empty = 0;
          job.killed = 0;
          job.permute = mode == 1;
          job.kill_at = 0;
          job.kill_cycle = -1;
          job.base = (longint'(id + 1) << 24) + 4 * $urandom_range(1023);
          job.pitch = 4096;
          while (slot_busy[job.tag]) @(negedge clk);
          run_job(job);
          id++;
        end
      end
    end

    // Runs of 768 bytes across a 4 KB page, LLR_PITCH at its edges: equal to
    // the row, all ones in the low half, the largest value
    begin
      longint edge_pitch[4];
      edge_pitch = '{0, 64'h0000_FFFC, 64'h7FFF_FFFC, 64'hFFFF_FFFC};
      foreach (edge_pitch[e]) begin
        job_t job;
        job.id = id;
        job.tag = id % SLOTS;
        job.layers = LAYERS;
        job.modulation = 3;
        job.bits = 8;
        job.rb_count = (e == 0) ? 3 : 1;
        job.stream = 0;
        job.empty = 0;
        job.killed = 0;
        job.permute = 0;
        job.kill_at = 0;
        job.kill_cycle = -1;
        job.base = (longint'(e + 1) << 37) + 4096 - 4 * $urandom_range(190, 1);
        job.pitch = (e == 0) ? 12 * job.rb_count * VECTOR_BYTES : edge_pitch[e];
        while (slot_busy[job.tag]) @(negedge clk);
        run_job(job);
        id++;
      end
    end

    // Random jobs with kills, empty jobs and back-pressure
    for (int j = 0; j < job_count; j++) begin
      if (j % 8 == 0) begin
        ready_percent = $urandom_range(100, 20);
        stream_ready_percent = $urandom_range(100, 40);
      end
      random_job(id, id % SLOTS, 1'b1);
      id++;
    end

    // Drain
    ready_percent = 100;
    stream_ready_percent = 100;
    begin
      int waited;
      waited = 0;
      while ((next_end_job < jobs.size() || credits != CREDITS) && waited < 200000) begin
        @(negedge clk);
        waited++;
      end
    end
    repeat (50) @(negedge clk);

    expect_int("job ends", next_end_job, jobs.size());
    expect_int("credits back", credits, CREDITS);
    if (ITERATIVE) begin
      expect_int("stream frames", stream_frames_seen, stream_frames_expected);
      expect_int("stream bytes left", stream_expect.size(), 0);
    end
    $display("tb_ms_pack: %0d jobs, %0d launches, %0d beats, %0d partial runs, %0d dropped runs, %0d frames",
             jobs.size(), launches, beats_seen, partial_runs, dropped_runs, stream_frames_seen);
    $display("tb_ms_pack: %0d launches of PERMUTE jobs, one every 4 N to 4 N + 2 cycles",
             permute_launches);
    $display("tb_ms_pack: %0d runs of more than %0d beats, %0d stalls in frames of 5 to 8 layers",
             long_runs, FOUR_LAYER_RUN_BEATS, wide_frame_stalls);
    if (permute_launches == 0) fail("no PERMUTE job was launched");
    if (long_runs == 0) fail("no run was longer than four layers allow");
    if (ITERATIVE && wide_frame_stalls == 0) fail("no frame of more than four layers was stalled");
    $display("tb_ms_pack: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_ms_pack: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
