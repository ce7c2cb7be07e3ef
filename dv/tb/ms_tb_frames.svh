// ============================================================================
// ms_tb_frames.svh : a-priori frame plan and extrinsic frame check
// ============================================================================

// A stream beat is {TLAST, TDATA}
typedef bit [64:0] ms_tb_stream_beat;

// Context tile by N (interface specification, section 6.1): stride, the
// offset of the y' records and the size of one y' record, in bytes
function automatic int context_tile_bytes(int layers);
  return layers > 4 ? 13824 : 6144;
endfunction

function automatic int context_yrec_offset(int layers);
  return layers > 4 ? 3072 : 768;
endfunction

function automatic int context_yrec_bytes(int layers);
  return layers > 4 ? 64 : 32;
endfunction

class ms_tb_frames;

  // A-priori beats still to send, and what the block took
  ms_tb_stream_beat apri_plan       [$];
  longint unsigned  apri_beats;
  longint unsigned  apri_frames;

  // Extrinsic beats seen at the port and beats the model sent
  ms_tb_stream_beat extr_seen       [$];
  ms_tb_stream_beat extr_expect     [$];
  bit               extr_loose      [$];
  int               extr_owner      [$];
  longint unsigned  extr_beats;
  longint unsigned  extr_frames;
  longint unsigned  extr_compared;
  int               apri_in_frame;
  int               extr_in_frame;
  int               extr_frame_beats[$];
  int               extr_mismatches;
  int               frames_of_job   [int];
  int               report_limit;

  // Failed STREAM_OUT jobs whose counts are taken from their frames
  ms_tb_job         counted         [int];
  ms_tb_stream_beat counted_model   [int][$];
  ms_tb_stream_beat counted_seen    [int][$];
  int               counted_left    [int];
  int               counts_checked;

  // The self-test of the decoder model counts mismatches it injected itself
  bit               quiet;

  function new();
    report_limit  = 10;
    quiet         = 1'b0;
    apri_in_frame = 0;
    extr_in_frame = 0;
    clear_counts();
  endfunction

  function void clear_counts();
    apri_beats      = 0;
    apri_frames     = 0;
    extr_beats      = 0;
    extr_frames     = 0;
    extr_compared   = 0;
    extr_mismatches = 0;
    extr_frame_beats.delete();
    counts_checked  = 0;
  endfunction

  // --------------------------------------------------------------------------
  // A-priori frames
  // --------------------------------------------------------------------------
  // Mostly moderate values, with the extremes and zero drawn often enough to
  // reach the saturation of the a-priori term
  static function bit [7:0] draw_llr();
    int pick;
    pick = $urandom_range(99);
    if (pick < 55) return 8'($urandom_range(32) - 16);
    if (pick < 80) return 8'($urandom_range(128) - 64);
    if (pick < 88) return 8'($urandom_range(255));
    if (pick < 92) return 8'h80;
    if (pick < 96) return 8'h7F;
    return 8'h00;
  endfunction

  static function int frame_beats(ms_tb_job job);
    return 21 * job.layers() * job.bits_per_symbol();
  endfunction

  // One frame of a tile. A short frame ends with TLAST after beat "at". A
  // long frame leaves TLAST off its last beat and adds "at" beats, the last
  // of them with TLAST.
  function void plan_frame(ms_tb_job job, string kind = "", int at = 0);
    int               beats;
    int               llrs;
    int               used;
    ms_tb_stream_beat beat;
    beats = frame_beats(job);
    llrs  = MS_TILE_VECTORS * job.layers() * job.bits_per_symbol();
    if (kind == "short") beats = at + 1;
    used = 0;
    for (int i = 0; i < beats; i++) begin
      beat = '0;
      for (int k = 0; k < 8; k++) begin
        if (used < llrs) beat[8*k+:8] = draw_llr();
        used++;
      end
      beat[64] = (i == beats - 1) && kind != "long";
      apri_plan.push_back(beat);
    end
    if (kind == "long") begin
      for (int i = 0; i < at; i++) begin
        beat      = '0;
        beat[63:0] = {$urandom(), $urandom()};
        beat[64]  = i == at - 1;
        apri_plan.push_back(beat);
      end
    end
  endfunction

  function void plan_job(ms_tb_job job);
    if (!job.desc[MS_D_FLAG_APRIORI]) return;
    for (int j = 0; j < job.rb_count(); j++) plan_frame(job);
  endfunction

  // Called by the decoder for each beat the block takes
  function void take_apri(ms_tb_stream_beat beat);
    ms_model_apri_push(beat[31:0], beat[63:32], int'(beat[64]));
    apri_beats++;
    if (beat[64]) apri_frames++;
    apri_in_frame = beat[64] ? 0 : apri_in_frame + 1;
  endfunction

  // --------------------------------------------------------------------------
  // Extrinsic frames
  // --------------------------------------------------------------------------
  function void take_extr(ms_tb_stream_beat beat);
    extr_seen.push_back(beat);
    extr_beats++;
    if (beat[64]) begin
      extr_frames++;
      extr_frame_beats.push_back(extr_in_frame + 1);
    end
    extr_in_frame = beat[64] ? 0 : extr_in_frame + 1;
    match();
  endfunction

  // Frames of one job in model order. On a failed job every LLR may also be
  // zero, because the block can kill a tile in the middle.
  function void expect_job(ms_tb_job job, ms_tb_stream_beat beats[$], bit loose);
    int count;
    count = 0;
    foreach (beats[i]) begin
      extr_expect.push_back(beats[i]);
      extr_loose.push_back(loose);
      extr_owner.push_back(job.id);
      if (beats[i][64]) count++;
    end
    frames_of_job[job.id] = count;
    match();
  endfunction

  function void match();
    ms_tb_stream_beat dut;
    ms_tb_stream_beat model;
    bit               loose;
    bit               good;
    int               owner;
    while (extr_seen.size() != 0 && extr_expect.size() != 0) begin
      dut   = extr_seen.pop_front();
      model = extr_expect.pop_front();
      loose = extr_loose.pop_front();
      owner = extr_owner.pop_front();
      good  = dut[64] == model[64];
      for (int k = 0; k < 8; k++) begin
        if (dut[8*k+:8] != model[8*k+:8] && !(loose && dut[8*k+:8] == 8'h00)) good = 1'b0;
      end
      extr_compared++;
      if (!good) extr_mismatches++;
      if (counted.exists(owner)) take_counted(owner, dut);
      if (quiet) continue;
      tb_check(good, $sformatf(
               "job %0d: extrinsic beat %0d is %0d/%016h, expected %0d/%016h%s",
               owner,
               extr_compared - 1,
               dut[64],
               dut[63:0],
               model[64],
               model[63:0],
               loose ? " or zero LLRs" : ""
               ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Counts of a failed STREAM_OUT job
  // --------------------------------------------------------------------------
  // Called before expect_job with the same beats. The job's vector counts
  // come from the model run that gave the beats.
  function void count_job(ms_tb_job job, ms_tb_stream_beat beats[$]);
    counted[job.id]       = job;
    counted_model[job.id] = beats;
    counted_left[job.id]  = beats.size();
    counted_seen[job.id]  = {};
    if (beats.size() == 0) check_counts(job.id);
  endfunction

  function void take_counted(int id, ms_tb_stream_beat beat);
    counted_seen[id].push_back(beat);
    counted_left[id]--;
    if (counted_left[id] == 0) check_counts(id);
  endfunction

  // The vectors sent with their own LLRs must be the first K of the job in
  // stream order, every later one all zeros, and the record must count
  // exactly those K. A vector whose model LLRs are all zero fits either
  // way, so K may lie in a range.
  function void check_counts(int id);
    ms_tb_job job;
    int       nq;
    int       total;
    int       low;
    int       high;
    int       byte_index;
    bit       own;
    bit       zero;
    bit [7:0] seen;
    bit [7:0] model;
    int       sums   [3];
    int       record [3];
    bit       found;
    int       found_at;

    job   = counted[id];
    nq    = job.layers() * job.bits_per_symbol();
    total = job.vectors();
    low   = 0;
    high  = total;
    for (int v = 0; v < total; v++) begin
      own  = job.vector_clipped.size() == total && job.vector_clipped[v] >= 0;
      zero = 1'b1;
      for (int b = 0; b < nq; b++) begin
        byte_index = v * nq + b;
        seen  = counted_seen[id][byte_index/8][8*(byte_index%8)+:8];
        model = counted_model[id][byte_index/8][8*(byte_index%8)+:8];
        if (seen != model) own = 1'b0;
        if (seen != 8'h00) zero = 1'b0;
      end
      if (!own && high == total) high = v;
      if (!zero) low = v + 1;
    end

    record[0] = int'(job.record[MS_C_VECTORS_LSB+:32]);
    record[1] = int'(job.record[MS_C_CLIPPED_LSB+:32]);
    record[2] = int'(job.record[MS_C_MISSING_LSB+:32]);
    sums      = '{0, 0, 0};
    found     = 1'b0;
    found_at  = -1;
    for (int k = 0; k <= high && low <= high; k++) begin
      if (k >= low && sums == record) begin
        found    = 1'b1;
        found_at = k;
        break;
      end
      if (k < high) begin
        sums[0]++;
        sums[1] += int'(job.vector_clipped[k]);
        sums[2] += int'(job.vector_missing[k]);
      end
    end
    counts_checked++;
    $display("streams: %s sent %0d to %0d of %0d vectors with their own LLRs, record %0d, %0d, %0d",
             job.describe(), low, high, total, record[0], record[1], record[2]);

    tb_check(low <= high, $sformatf(
             "%s: extrinsic vector %0d carries LLRs although vector %0d was sent without its own",
             job.describe(),
             low - 1,
             high
             ));
    tb_check(found, $sformatf(
             {"%s: VECTORS, CLIPPED, MISSING %0d, %0d, %0d do not count the first %0d to %0d ",
              "vectors, which the extrinsic frames show sent with their own LLRs"},
             job.describe(), record[0], record[1], record[2], low, high));
    counted.delete(id);
    counted_model.delete(id);
    counted_seen.delete(id);
    counted_left.delete(id);
  endfunction

  // --------------------------------------------------------------------------
  // Reset drops every frame in progress and every plan
  // --------------------------------------------------------------------------
  function void reset();
    apri_plan.delete();
    extr_seen.delete();
    extr_expect.delete();
    extr_loose.delete();
    extr_owner.delete();
    counted.delete();
    counted_model.delete();
    counted_seen.delete();
    counted_left.delete();
    ms_model_apri_reset();
    ms_model_extr_reset();
  endfunction

  // --------------------------------------------------------------------------
  // End of test: both streams drained, nothing left over
  // --------------------------------------------------------------------------
  function void final_check();
    $display("streams: a-priori %0d beats in %0d frames, extrinsic %0d beats in %0d frames",
             apri_beats, apri_frames, extr_beats, extr_frames);
    $display("streams: %0d extrinsic beats compared, %0d mismatches", extr_compared,
             extr_mismatches);
    $display("streams: counts of %0d failed STREAM_OUT jobs checked against their frames",
             counts_checked);
    tb_check(apri_plan.size() == 0, $sformatf(
             "%0d planned a-priori beats were never taken", apri_plan.size()));
    tb_check(ms_model_apri_left() == 0, $sformatf(
             "the block took %0d a-priori beats that no job used", ms_model_apri_left()));
    tb_check(extr_seen.size() == 0, $sformatf(
             "%0d extrinsic beats arrived beyond the model's frames", extr_seen.size()));
    tb_check(extr_expect.size() == 0, $sformatf(
             "%0d extrinsic beats of the model never arrived", extr_expect.size()));
    tb_check(counted.size() == 0, $sformatf(
             "%0d failed STREAM_OUT jobs never sent all their frames", counted.size()));
  endfunction

endclass
