// ============================================================================
// tb_ms_llr_apri_in.sv : a-priori input against a stream and launch model
// ============================================================================

module tb_ms_llr_apri_in;

  `include "ms_defs.vh"

  localparam int VECTORS = MS_TILE_VECTORS;
  localparam int SLOTS = MS_SLOTS;
  localparam longint ISSUE_TO_LAUNCH = 12;
  localparam longint LAUNCH_TO_GROUP = MS_SPAN_LATENCY;
  localparam longint LAUNCH_TO_READ = MS_SPAN_LATENCY - 2;
  localparam longint LAUNCH_TO_GROUP8 = MS_SPAN_LATENCY8;
  localparam longint LAUNCH_TO_READ8 = MS_SPAN_LATENCY8 - 2;
  localparam int ERROR_LIMIT = 20;
  localparam longint EPOCH_CYCLES = 600000;

  localparam int FRAME_OK = 0;
  localparam int FRAME_EARLY = 1;
  localparam int FRAME_MISSING = 2;

  // --------------------------------------------------------------------------
  // Clock, reset and design
  // --------------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic [2047:0] regs_slot_desc = '0;
  logic          apri_tvalid = 1'b0;
  logic          apri_tready;
  logic [  63:0] apri_tdata = '0;
  logic          apri_tlast = 1'b0;
  logic          jobq_tile_valid = 1'b0;
  logic          dma_tile_ready = 1'b0;
  logic [  17:0] jobq_tile_info = '0;
  logic          rot_vec_valid = 1'b0;
  logic          rot_vec_marker = 1'b0;
  logic [  17:0] rot_vec_info = '0;
  logic [   7:0] rot_vec_index = '0;
  logic          rot_vec_pass_last = 1'b1;
  logic          rot_apri_next = 1'b0;
  logic [   7:0] llr_apri_avail;
  logic [ 511:0] apri_vec_llr;
  logic          llr_frame_err_valid;
  logic [   1:0] llr_frame_err_tag;
  logic [   3:0] llr_apri_busy;

  always #1 clk = ~clk;

  ms_llr_apri_in u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_slot_desc     (regs_slot_desc),
      .apri_tvalid        (apri_tvalid),
      .apri_tready        (apri_tready),
      .apri_tdata         (apri_tdata),
      .apri_tlast         (apri_tlast),
      .jobq_tile_valid    (jobq_tile_valid),
      .dma_tile_ready     (dma_tile_ready),
      .jobq_tile_info     (jobq_tile_info),
      .rot_vec_valid      (rot_vec_valid),
      .rot_vec_marker     (rot_vec_marker),
      .rot_vec_info       (rot_vec_info),
      .rot_vec_index      (rot_vec_index),
      .rot_vec_pass_last  (rot_vec_pass_last),
      .rot_apri_next      (rot_apri_next),
      .llr_apri_avail     (llr_apri_avail),
      .apri_vec_llr       (apri_vec_llr),
      .llr_frame_err_valid(llr_frame_err_valid),
      .llr_frame_err_tag  (llr_frame_err_tag),
      .llr_apri_busy      (llr_apri_busy)
  );

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int words_checked = 0;
  int pass_words_checked = 0;
  int permute_frames = 0;
  int waits_for_last_pass = 0;
  int zero_checked = 0;
  int frames_sent = 0;
  int early_sent = 0;
  int missing_sent = 0;
  int markers_sent = 0;
  int resets_mid_frame = 0;
  int small_frames = 0;
  int first_cycle_offers = 0;
  int joined_sent = 0;
  int wide_frames = 0;
  int splits_at_gap = 0;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
    if (errors >= ERROR_LIMIT) begin
      $display("TEST FAILED");
      $finish;
    end
  endtask

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Epoch state
  // --------------------------------------------------------------------------
  // Jobs
  int                   job_tag            [    $];
  int                   job_n              [    $];
  int                   job_mod            [    $];
  int                   job_rbs            [    $];
  bit                   job_apri           [    $];
  bit                   job_permute        [    $];
  bit                   job_empty          [    $];
  bit                   job_aborted        [    $];
  bit                   job_killed         [    $];
  int                   job_launched       [    $];
  int                   job_first_frame    [    $];

  // Frames, one per owning tile in order, bytes in one flat queue
  byte unsigned         frame_data         [    $];
  int                   frame_base         [    $];
  int                   frame_job          [    $];
  int                   frame_nq           [    $];
  int                   frame_beats        [    $];
  int                   frame_kind         [    $];
  int                   frame_cut          [    $];
  int                   frame_taken        [    $];
  longint               frame_read_done    [    $];

  // Tiles in command order, with the cycle at which ms_rot may take them
  int                   tile_job           [    $];
  int                   tile_rb            [    $];
  int                   tile_frame         [    $];
  int                   rot_tile_q         [    $];
  longint               rot_ready_q        [    $];

  // Launches and expected words
  longint               launch_time        [    $];
  logic         [ 17:0] launch_info        [    $];
  logic         [  7:0] launch_index       [    $];
  bit                   launch_marker      [    $];
  bit                   launch_joined      [    $];
  bit                   launch_last        [    $];
  int                   launch_frame       [    $];
  longint               expect_time        [    $];
  logic         [511:0] expect_word        [    $];
  bit                   expect_later_pass  [    $];
  int                   expect_err         [    $];

  // Progress
  longint               cycle;
  int                   next_job;
  int                   slot_job           [SLOTS];
  longint               slot_since         [SLOTS];
  int                   cmd_q              [    $];
  int                   rot_vec;
  longint               rot_last_issue;
  longint               rot_last_joined;
  longint               rot_gap;
  int                   src_frame;
  int                   src_beat;
  int                   src_junk;
  bit                   src_taken;
  int                   apri_next_seen     [    $];
  longint               apri_next_time     [    $];
  longint               apri_next_due      [    $];

  // Knobs of the epoch
  int                   stall_percent;
  int                   ready_percent;
  int                   gap_extra;
  int                   kill_permille;
  bit                   full_rate;
  bit                   traffic_on = 1'b0;
  bit                   first_offer = 1'b0;
  realtime              cycle_time = -1.0;
  longint               rate_first;
  longint               rate_last;
  longint               rate_vectors;
  int                   frame_stalls;

  // --------------------------------------------------------------------------
  // Stimulus construction
  // --------------------------------------------------------------------------
  function automatic int bits_per_symbol(input int mod);
    return 2 * (mod + 1);
  endfunction

  function automatic void clear_epoch();
    job_tag.delete();
    job_n.delete();
    job_mod.delete();
    job_rbs.delete();
    job_apri.delete();
    job_permute.delete();
    job_empty.delete();
    job_aborted.delete();
    job_killed.delete();
    job_launched.delete();
    job_first_frame.delete();
    frame_data.delete();
    frame_base.delete();
    frame_job.delete();
    frame_nq.delete();
    frame_beats.delete();
    frame_kind.delete();
    frame_cut.delete();
    frame_taken.delete();
    frame_read_done.delete();
    tile_job.delete();
    tile_rb.delete();
    tile_frame.delete();
    rot_tile_q.delete();
    rot_ready_q.delete();
    launch_time.delete();
    launch_info.delete();
    launch_index.delete();
    launch_marker.delete();
    launch_joined.delete();
    launch_last.delete();
    launch_frame.delete();
    expect_time.delete();
    expect_word.delete();
    expect_later_pass.delete();
    expect_err.delete();
    cmd_q.delete();
    apri_next_seen.delete();
    apri_next_time.delete();
    apri_next_due.delete();
    next_job = 0;
    for (int s = 0; s < SLOTS; s++) slot_job[s] = -1;
    rot_vec = 0;
    rot_last_issue = -100;
    rot_last_joined = -100;
    rot_gap = 4;
    src_frame = 0;
    src_beat = 0;
    src_junk = 0;
    src_taken = 1'b0;
    rate_first = -1;
    rate_last = -1;
    rate_vectors = 0;
    frame_stalls = 0;
  endfunction

  // One job with its tiles and frames. Frame errors are drawn per frame.
  function automatic void add_job(input int n, input int mod, input int rbs, input bit apri,
                                  input bit empty, input bit aborted, input int error_percent,
                                  input bit permute = 1'b0);
    int job = job_tag.size();
    job_tag.push_back(job % SLOTS);
    job_n.push_back(n);
    job_mod.push_back(mod);
    job_rbs.push_back(empty ? 1 : rbs);
    job_apri.push_back(apri);
    job_permute.push_back(permute && !empty);
    job_empty.push_back(empty);
    job_aborted.push_back(aborted);
    job_killed.push_back(aborted);
    job_launched.push_back(0);
    job_first_frame.push_back(frame_job.size());
    for (int rb = 0; rb < (empty ? 1 : rbs); rb++) begin
      tile_job.push_back(job);
      tile_rb.push_back(rb);
      if (apri && !empty) begin
        int nq = n * bits_per_symbol(mod);
        int draw = $urandom_range(99);
        tile_frame.push_back(frame_job.size());
        frame_job.push_back(job);
        frame_nq.push_back(nq);
        frame_beats.push_back(21 * nq);
        frame_base.push_back(frame_data.size());
        frame_taken.push_back(0);
        frame_read_done.push_back(-1);
        if (permute) permute_frames++;
        if (draw < error_percent / 2) begin
          frame_kind.push_back(FRAME_EARLY);
          frame_cut.push_back($urandom_range(21 * nq - 2));
        end else if (draw < error_percent) begin
          frame_kind.push_back(FRAME_MISSING);
          frame_cut.push_back($urandom_range(3, 1));
        end else begin
          frame_kind.push_back(FRAME_OK);
          frame_cut.push_back(0);
        end
        for (int i = 0; i < VECTORS * nq; i++) frame_data.push_back(8'($urandom));
        if (nq < 8) small_frames++;
        if (n > 4) wide_frames++;
      end else begin
        tile_frame.push_back(-1);
      end
    end
  endfunction

  // Word of vector v of frame f: layer n bit b at byte 8 n + b
  function automatic logic [511:0] frame_word(input int f, input int v);
    logic [511:0] word = '0;
    int job = frame_job[f];
    int q = bits_per_symbol(job_mod[job]);
    for (int layer = 0; layer < job_n[job]; layer++) begin
      for (int b = 0; b < q; b++) begin
        word[8*(8*layer+b)+:8] = frame_data[frame_base[f]+v*frame_nq[f]+layer*q+b];
      end
    end
    return word;
  endfunction

  // Vectors whose bytes lie inside the beats the input has taken
  function automatic int vectors_taken(input int f);
    int beats = frame_taken[f];
    int limit = VECTORS;
    if (frame_kind[f] == FRAME_EARLY && beats > frame_cut[f]) beats = frame_cut[f] + 1;
    if ((beats * 8) / frame_nq[f] < limit) limit = (beats * 8) / frame_nq[f];
    return limit;
  endfunction

  function automatic logic [17:0] tile_info(input int tile);
    int job = tile_job[tile];
    logic [17:0] info = '0;
    info[MS_TINFO_TAG_LSB+:MS_TAG_W] = 2'(job_tag[job]);
    info[MS_TINFO_TILE_LSB+:MS_RB_W] = 9'(tile_rb[tile]);
    info[MS_TINFO_KILL] = job_aborted[job] || job_empty[job];
    info[MS_TINFO_LAST] = tile_rb[tile] == job_rbs[job] - 1;
    info[MS_TINFO_EMPTY] = job_empty[job];
    info[MS_TINFO_PERMUTE] = job_permute[job];
    return info;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle model
  // --------------------------------------------------------------------------
  // Inputs change at the falling edge. Outputs of the design come from
  // flops, so they are stable there and a handshake is known before the
  // rising edge that completes it.
  function automatic bit slot_done(input int s);
    int job = slot_job[s];
    if (job < 0) return 1'b1;
    if (job_launched[job] < job_rbs[job]) return 1'b0;
    if (cycle < slot_since[s] + LAUNCH_TO_GROUP8 + ISSUE_TO_LAUNCH + 8) return 1'b0;
    return !llr_apri_busy[s];
  endfunction

  // Job starts: a slot is reused once its job has launched every tile and
  // the input no longer reports frames owed to it. Every frame of the job
  // must have been taken whole by then.
  function automatic void step_jobs();
    if (next_job < job_tag.size()) begin
      int s = job_tag[next_job];
      if (slot_done(s)) begin
        if (slot_job[s] >= 0) begin
          int old = slot_job[s];
          for (int f = job_first_frame[old]; f < frame_job.size() && frame_job[f] == old; f++) begin
            check(
                frame_taken[f] == ((frame_kind[f] == FRAME_EARLY) ? frame_cut[f] + 1 : frame_beats[f]),
                $sformatf("slot %0d reported free before frame %0d was taken", s, f));
          end
        end
        slot_job[s] = next_job;
        regs_slot_desc[512*s+MS_D_N_LSB+:MS_D_N_W] = MS_D_N_W'(job_n[next_job]);
        regs_slot_desc[512*s+MS_D_MOD_LSB+:MS_D_MOD_W] = 2'(job_mod[next_job]);
        regs_slot_desc[512*s+MS_D_FLAG_APRIORI] = job_apri[next_job];
        for (int t = 0; t < tile_job.size(); t++) begin
          if (tile_job[t] == next_job) cmd_q.push_back(t);
        end
        next_job++;
      end
    end
  endfunction

  // Tile commands, taken when the random ready is high
  function automatic void step_commands();
    if (jobq_tile_valid && dma_tile_ready) begin
      int tile = cmd_q.pop_front();
      rot_tile_q.push_back(tile);
      rot_ready_q.push_back(cycle + longint'($urandom_range(full_rate ? 2 : 40, 2)));
    end
    jobq_tile_valid = cmd_q.size() > 0;
    jobq_tile_info  = (cmd_q.size() > 0) ? tile_info(cmd_q[0]) : '0;
    dma_tile_ready  = $urandom_range(99) < ready_percent;
  endfunction

  // ms_rot rules: vector i of a tile that owns a frame is issued only when
  // i is below llr_apri_avail, issues are at least 4 cycles apart (8 after a
  // vector of more than four layers), launches follow 12 cycles later, and
  // a killed tile ends with a marker. A vector of a PERMUTE tile is N
  // launches in consecutive 4-cycle slots, the test of llr_apri_avail is
  // made before the first, and rot_apri_next goes with the issue of the last
  // pass of vector 167. A marker or a vector of up to four layers comes at
  // least MS_SPAN_SPLIT_GAP cycles after the last vector of more.
  function automatic void issue(input int tile, input bit marker, input int index);
    int job = tile_job[tile];
    bit owns = tile_frame[tile] >= 0;
    int passes = (marker || !job_permute[job]) ? 1 : job_n[job];
    bit joined = !marker && job_n[job] > 4;
    for (int p = 0; p < passes; p++) begin
      launch_time.push_back(cycle + ISSUE_TO_LAUNCH + 4 * p);
      launch_info.push_back(tile_info(tile) | (job_killed[job] ? 18'h2000 : 18'h0000));
      launch_index.push_back(8'(index));
      launch_marker.push_back(marker);
      launch_joined.push_back(joined);
      launch_last.push_back(p == passes - 1);
      launch_frame.push_back(
          (owns && (marker || index == VECTORS - 1) && p == passes - 1) ? tile_frame[tile] : -1);
      if (!marker) begin
        expect_time.push_back(
            cycle + ISSUE_TO_LAUNCH + 4 * p + (joined ? LAUNCH_TO_GROUP8 : LAUNCH_TO_GROUP));
        expect_word.push_back(owns ? frame_word(tile_frame[tile], index) : '0);
        expect_later_pass.push_back(p > 0);
      end
    end
    if (marker) markers_sent++;
    if (owns && (marker || index == VECTORS - 1)) begin
      apri_next_due.push_back(cycle + 4 * (passes - 1));
    end
    rot_last_issue = cycle;
    if (joined) begin
      rot_last_joined = cycle;
      joined_sent++;
    end
    rot_gap = (joined ? 8 : 4 * passes) + longint'($urandom_range(gap_extra));
  endfunction

  // rot_apri_next, after the issue of the cycle
  function automatic void step_apri_next();
    rot_apri_next = 1'b0;
    if (apri_next_due.size() > 0 && apri_next_due[0] == cycle) begin
      void'(apri_next_due.pop_front());
      rot_apri_next = 1'b1;
      apri_next_time.push_back(cycle);
    end
  endfunction

  function automatic void step_rot();
    if (rot_tile_q.size() == 0 || rot_ready_q[0] > cycle) return;
    if (cycle < rot_last_issue + rot_gap) return;
    begin
      int tile = rot_tile_q[0];
      int job = tile_job[tile];
      bit owns = tile_frame[tile] >= 0;
      bit done = 1'b0;


      if (!job_killed[job] && !job_empty[job] && $urandom_range(999) < kill_permille) begin
        job_killed[job] = 1'b1;
      end
      if ((job_n[job] <= 4 || job_killed[job] || job_empty[job]) &&
          cycle < rot_last_joined + MS_SPAN_SPLIT_GAP) begin
        return;
      end
      if (job_n[job] <= 4 && cycle == rot_last_joined + MS_SPAN_SPLIT_GAP) begin
        splits_at_gap++;
      end
      if (job_killed[job] || job_empty[job]) begin
        issue(tile, 1'b1, 0);
        done = 1'b1;
      end else if (!owns || rot_vec < llr_apri_avail) begin
        if (full_rate) begin
          if (tile_rb[tile] > 0 || job > 0) begin
            if (rate_first < 0) rate_first = cycle;
            rate_last = cycle;
            rate_vectors++;
          end
        end
        issue(tile, 1'b0, rot_vec);
        done = rot_vec == VECTORS - 1;
        rot_vec++;
      end
      if (done) begin
        job_launched[job]++;
        if (job_launched[job] == job_rbs[job]) slot_since[job_tag[job]] = cycle;
        rot_tile_q.pop_front();
        rot_ready_q.pop_front();
        rot_vec = 0;
      end
    end
  endfunction

  function automatic void step_launch();
    rot_vec_valid     = 1'b0;
    rot_vec_marker    = 1'b0;
    rot_vec_pass_last = 1'($urandom);
    if (launch_time.size() > 0 && launch_time[0] == cycle) begin
      int frame;
      bit joined;
      rot_vec_valid     = 1'b1;
      rot_vec_marker    = launch_marker.pop_front();
      joined            = launch_joined.pop_front();
      rot_vec_info      = launch_info.pop_front();
      rot_vec_index     = launch_index.pop_front();
      rot_vec_pass_last = launch_last.pop_front();
      frame             = launch_frame.pop_front();
      if (frame >= 0) frame_read_done[frame] = cycle + (joined ? LAUNCH_TO_READ8 : LAUNCH_TO_READ);
      void'(launch_time.pop_front());
    end
  endfunction

  // The word of each launched pass is due in its group 0 cycle
  function automatic void step_words();
    if (expect_time.size() > 0 && expect_time[0] == cycle) begin
      logic [511:0] want = expect_word.pop_front();
      bit later_pass = expect_later_pass.pop_front();
      void'(expect_time.pop_front());
      check(apri_vec_llr === want, $sformatf(
            "a-priori word %h, expected %h%s",
            apri_vec_llr,
            want,
            later_pass ? " at a later pass" : ""
            ));
      if (want != '0) words_checked++;
      else zero_checked++;
      if (later_pass && want != '0) pass_words_checked++;
    end
  endfunction

  // The head frame counts rot_apri_next from the second cycle after it
  function automatic void step_avail();
    int head = 0;
    int frame;
    foreach (apri_next_time[i]) if (apri_next_time[i] <= cycle - 2) head++;
    frame = (head < frame_job.size()) ? head : -1;
    check(int'(llr_apri_avail) <= ((frame >= 0) ? vectors_taken(frame) : 0), $sformatf(
          "llr_apri_avail %0d is ahead of the stream for frame %0d", llr_apri_avail, frame));
  endfunction

  // Framing errors arrive in stream order and kill their job
  function automatic void step_errors();
    if (llr_frame_err_valid) begin
      if (expect_err.size() == 0) begin
        check(1'b0, "framing error without a bad frame");
      end else begin
        int job = expect_err.pop_front();
        check(llr_frame_err_tag == 2'(job_tag[job]), $sformatf(
              "framing error for slot %0d, expected slot %0d", llr_frame_err_tag, job_tag[job]));
        job_killed[job] = 1'b1;
      end
    end
  endfunction

  // Stream source: frames in order, random stalls, early TLAST cuts a
  // frame, a missing TLAST is followed by junk beats up to a TLAST
  function automatic void source_advance();
    if (src_taken) begin
      if (src_junk > 0) begin
        src_junk--;
        if (src_junk == 0) begin
          src_frame++;
          src_beat = 0;
        end
      end else begin
        int f = src_frame;
        frame_taken[f]++;

        // A frame may start only once the final launch of the tile two
        // frames back, the last pass of its vector 167 or its marker, has
        // had its word read
        if (src_beat == 0 && f >= 2) begin
          longint done = frame_read_done[f-2];
          check(done >= 0 && cycle - 1 > done, $sformatf(
                "frame %0d started at cycle %0d before frame %0d was read (%0d)",
                f,
                cycle - 1,
                f - 2,
                done
                ));
          if (done >= 0 && cycle - 1 - done <= 4 && job_permute[frame_job[f-2]]) begin
            waits_for_last_pass++;
          end
        end
        if (frame_kind[f] == FRAME_EARLY && src_beat == frame_cut[f]) begin
          expect_err.push_back(frame_job[f]);
          src_frame++;
          src_beat = 0;
        end else if (src_beat == frame_beats[f] - 1) begin
          if (frame_kind[f] == FRAME_MISSING) begin
            expect_err.push_back(frame_job[f]);
            src_junk = frame_cut[f];
          end else begin
            src_frame++;
          end
          src_beat = 0;
        end else begin
          src_beat++;
        end
      end
    end
  endfunction

  function automatic void offer_beat();
    if (src_frame >= frame_job.size()) begin
      apri_tvalid = 1'b0;
    end else if (!first_offer && $urandom_range(99) < stall_percent) begin
      apri_tvalid = 1'b0;
    end else if (src_junk > 0) begin
      apri_tvalid = 1'b1;
      apri_tdata  = {$urandom, $urandom};
      apri_tlast  = src_junk == 1;
    end else begin
      int f = src_frame;
      apri_tvalid = 1'b1;
      for (int i = 0; i < 8; i++) apri_tdata[8*i+:8] = frame_data[frame_base[f]+8*src_beat+i];
      apri_tlast = (frame_kind[f] == FRAME_EARLY) ? (src_beat == frame_cut[f])
                 : (frame_kind[f] == FRAME_OK && src_beat == frame_beats[f] - 1);
    end
  endfunction

  // A beat on offer is held until it is taken
  function automatic void source_drive();
    if (!apri_tvalid || src_taken) offer_beat();
    first_offer = 1'b0;
    if (full_rate && apri_tvalid && !apri_tready && src_beat > 0 && src_junk == 0) frame_stalls++;
    src_taken = apri_tvalid && apri_tready;
  endfunction

  // One step per falling edge, whether the edge wakes the reset task or
  // this block first
  function automatic void traffic_step();
    if (cycle_time == $realtime) return;
    cycle_time = $realtime;
    source_advance();
    step_errors();
    step_words();
    step_avail();
    step_jobs();
    step_commands();
    step_rot();
    step_apri_next();
    step_launch();
    source_drive();
    cycle++;
  endfunction

  always @(negedge clk) begin
    if (traffic_on) traffic_step();
  end

  function automatic bit epoch_done();
    return next_job == job_tag.size() && cmd_q.size() == 0 && rot_tile_q.size() == 0
        && launch_time.size() == 0 && expect_time.size() == 0 && src_frame >= frame_job.size()
        && llr_apri_busy == '0;
  endfunction

  // --------------------------------------------------------------------------
  // Epochs
  // --------------------------------------------------------------------------
  task automatic quiet_inputs();
    apri_tvalid = 1'b0;
    apri_tlast = 1'b0;
    jobq_tile_valid = 1'b0;
    dma_tile_ready = 1'b0;
    rot_vec_valid = 1'b0;
    rot_vec_marker = 1'b0;
    rot_apri_next = 1'b0;
  endtask

  // Reset held for a few cycles. Traffic resumes in the first cycle after
  // the release, with a beat and a tile command on offer.
  task automatic apply_reset(input int hold);
    traffic_on = 1'b0;
    @(negedge clk);
    quiet_inputs();
    rst_n = 1'b0;
    repeat (hold) @(negedge clk);
    check(apri_tready === 1'b0, "apri_tready is high in reset");
    rst_n = 1'b1;
    first_offer = 1'b1;
    traffic_on = 1'b1;
    traffic_step();
    if (apri_tvalid && jobq_tile_valid) first_cycle_offers++;
  endtask

  task automatic run_epoch(input string name, input bit cut_mid_frame);
    longint start = cycle;
    longint cut_at = cycle + longint'($urandom_range(6000, 500));
    traffic_on = 1'b1;
    while (!epoch_done()) begin
      @(posedge clk);
      if (cycle - start > EPOCH_CYCLES) begin
        fail($sformatf(
             "epoch %s did not finish in %0d cycles: job %0d of %0d, %0d commands, %0d tiles at ms_rot (vector %0d), frame %0d of %0d beat %0d, avail %0d, busy %b",
             name,
             EPOCH_CYCLES,
             next_job,
             job_tag.size(),
             cmd_q.size(),
             rot_tile_q.size(),
             rot_vec,
             src_frame,
             frame_job.size(),
             src_beat,
             llr_apri_avail,
             llr_apri_busy
             ));
        break;
      end
      if (cut_mid_frame && cycle > cut_at && src_beat > 1 && src_junk == 0
          && src_frame < frame_job.size()) begin
        resets_mid_frame++;
        break;
      end
    end
    check(cut_mid_frame || expect_err.size() == 0, $sformatf(
          "epoch %s: %0d framing errors missing", name, expect_err.size()));
    foreach (frame_kind[f]) begin
      if (f < src_frame) begin
        frames_sent++;
        if (frame_kind[f] == FRAME_EARLY) early_sent++;
        if (frame_kind[f] == FRAME_MISSING) missing_sent++;
      end
    end
    $display("tb_ms_llr_apri_in: epoch %s, %0d jobs, %0d frames, %0d cycles%s", name,
             job_tag.size(), frame_job.size(), cycle - start,
             cut_mid_frame ? ", reset in a frame" : "");
  endtask

  function automatic void random_jobs(input int jobs, input int error_percent);
    for (int j = 0; j < jobs; j++) begin
      int kind = $urandom_range(99);
      int n = $urandom_range(8, 1);
      add_job(n, $urandom_range(3), $urandom_range(3, 1), kind < 80, kind >= 95,
              kind >= 85 && kind < 95, error_percent, n <= 4 && $urandom_range(2) == 0);
    end
  endfunction

  // Jobs without stalls, the vectors of the tiles after the first one
  // issued back to back
  task automatic full_rate_epoch(input string name, input int n, input int mod, input bit permute);
    int interval = permute ? 4 * n : ((n > 4) ? 8 : 4);
    clear_epoch();
    full_rate = 1'b1;
    stall_percent = 0;
    ready_percent = 100;
    gap_extra = 0;
    kill_permille = 0;
    for (int j = 0; j < 3; j++) add_job(n, mod, 3, 1'b1, 1'b0, 1'b0, 0, permute);
    apply_reset(3);
    run_epoch(name, 1'b0);
    $display("tb_ms_llr_apri_in: %s %0d vectors in %0d cycles, %0d stalls inside frames", name,
             rate_vectors, rate_last - rate_first, frame_stalls);
    check(rate_vectors > 0 && rate_last - rate_first == interval * (rate_vectors - 1), $sformatf(
          "the vectors after the first tile are not issued every %0d cycles", interval));
    check(frame_stalls == 0, "apri_tready dropped inside a frame at full rate");
  endtask

  initial begin
    int epochs;
    int jobs;

    if (!$value$plusargs("epochs=%d", epochs)) epochs = 6;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 10;
    cycle = 0;

    // Full rate of 4 layers of 256-QAM, one vector every 4 cycles, and
    // PERMUTE jobs of N = 4 and N = 2 at one vector every 4 N cycles
    full_rate_epoch("full_rate", 4, 3, 1'b0);
    full_rate_epoch("full_rate_n8", 8, 3, 1'b0);
    full_rate_epoch("permute_n4", 4, 3, 1'b1);
    full_rate_epoch("permute_n2", 2, 1, 1'b1);

    // Small frames: one layer of QPSK, four vectors per beat, then tiles
    // that own no frame
    clear_epoch();
    full_rate = 1'b0;
    stall_percent = 0;
    ready_percent = 100;
    gap_extra = 0;
    for (int j = 0; j < 4; j++) add_job(1, 0, 2, 1'b1, 1'b0, 1'b0, 0);
    add_job(3, 2, 2, 1'b1, 1'b0, 1'b0, 0);
    add_job(1, 1, 2, 1'b1, 1'b0, 1'b0, 0);
    add_job(2, 0, 2, 1'b1, 1'b0, 1'b0, 0, 1'b1);
    add_job(2, 1, 1, 1'b0, 1'b0, 1'b0, 0, 1'b1);
    add_job(1, 3, 1, 1'b0, 1'b0, 1'b0, 0);
    apply_reset(2);
    run_epoch("small", 1'b0);

    // Jobs of more and of up to four layers back to back, every N from 5 to
    // 8 and every modulation among them, so that launches of up to four
    // layers follow joined ones at the split gap
    clear_epoch();
    full_rate = 1'b0;
    stall_percent = 0;
    ready_percent = 100;
    gap_extra = 0;
    kill_permille = 0;
    for (int j = 0; j < 8; j++) begin
      add_job(5 + j % 4, j % 4, 1, 1'b1, 1'b0, 1'b0, 0);
      add_job(1 + j % 4, (j + 1) % 4, 1, 1'b1, 1'b0, 1'b0, 0, j % 2 == 1);
    end
    apply_reset(2);
    run_epoch("modes", 1'b0);

    // Random jobs, stalls, kills, framing errors, and a reset in a frame
    // in every other epoch
    for (int e = 0; e < epochs; e++) begin
      bit cut;
      cut = e % 2 == 1;
      clear_epoch();
      stall_percent = $urandom_range(60);
      ready_percent = $urandom_range(100, 20);
      gap_extra = $urandom_range(3);
      kill_permille = $urandom_range(2);
      random_jobs(jobs, 20);
      apply_reset($urandom_range(5, 1));
      run_epoch($sformatf("random %0d", e), cut);
    end

    traffic_on = 1'b0;
    $display(
        "tb_ms_llr_apri_in: %0d frames (%0d early TLAST, %0d missing TLAST, %0d small), %0d markers",
        frames_sent, early_sent, missing_sent, small_frames, markers_sent);
    $display(
        "tb_ms_llr_apri_in: %0d words and %0d zero words checked, %0d resets in a frame, %0d checks, %0d errors",
        words_checked, zero_checked, resets_mid_frame, checks, errors);
    $display(
        "tb_ms_llr_apri_in: %0d resets followed by a beat and a tile command in their first cycle",
        first_cycle_offers);
    $display(
        "tb_ms_llr_apri_in: %0d PERMUTE frames, %0d words of later passes, %0d frames started as the last pass of a PERMUTE tile was read",
        permute_frames, pass_words_checked, waits_for_last_pass);
    $display(
        "tb_ms_llr_apri_in: %0d frames of more than four layers, %0d joined launches, %0d launches of up to four layers at the split gap",
        wide_frames, joined_sent, splits_at_gap);
    if (early_sent == 0 || missing_sent == 0 || resets_mid_frame == 0 || zero_checked == 0
        || markers_sent == 0 || small_frames == 0 || first_cycle_offers == 0
        || permute_frames == 0 || pass_words_checked == 0 || waits_for_last_pass == 0
        || wide_frames == 0 || joined_sent == 0 || splits_at_gap == 0) begin
      fail("the stimulus missed a case");
    end
    if (errors == 0 && words_checked > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
