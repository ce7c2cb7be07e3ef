// ============================================================================
// tb_iter_random.svh : mixed random test of the iterative build
// ============================================================================

// ----------------------------------------------------------------------------
// Job draw
// ----------------------------------------------------------------------------
typedef enum int {
  FAULT_NONE,
  FAULT_READ_Y,
  FAULT_READ_NOISE,
  FAULT_READ_CTX_R,
  FAULT_READ_CTX_Y,
  FAULT_WRITE_LLR,
  FAULT_WRITE_SPILL,
  FAULT_FRAME_SHORT,
  FAULT_FRAME_LONG,
  FAULT_FRAME_FIRST,
  FAULT_INVALID
} random_fault_e;

typedef struct {
  int            round;
  int            ring;
  int            layers;
  int            ports;
  int            modulation;
  int            rb_count;
  string         span;
  string         streams;
  bit            fence;
  bit            spill;
  bit            reload;
  bit            permute;
  int            context_index;
  random_fault_e fault;
  int            tile;
  int            symbol;
  int            subcarrier;
  int            resp;
  random_fault_e fault2;
  int            tile2;
  int            symbol2;
  string         invalid;
  bit            in_abort;
} random_job_t;

// A spilled context may be reloaded while it is whole. A spill that met a
// fault or an abort burns it, because it may leave the context part
// written. A read error on a context is marked in memory from the start, so
// it is drawn only for the first reload of the context, which also burns it.
typedef struct {
  int spill;
  int round;
  int ring;
  int reloads;
  bit burned;
} random_context_t;

random_job_t     random_jobs       [$];
random_context_t random_contexts   [$];
int              random_rounds;
int              random_ring_size  [MS_RINGS];
int              random_ring_weight[MS_RINGS];
int              random_abort_at   [$];
int              random_cmpl_at    [$];
int              random_cmpl_resp  [$];
int              random_abort_fetch[$];
bit              random_stalls;

// A-priori beats planned, and the beat numbers at which a framing fault
// shows, for the timing of errors against the log service
longint unsigned random_planned;
longint unsigned random_bad_beats  [$];
longint unsigned random_apri_taken = 0;

// Cycles of error responses and bad a-priori beats at the ports, and of the
// reads and clears of the error log
longint unsigned random_error_at   [$];
longint unsigned random_log_read   [$];
longint unsigned random_log_clear  [$];

localparam int RANDOM_INVALID_COUNT = 19;
localparam string RANDOM_INVALID_RULES[RANDOM_INVALID_COUNT] = '{
    "n_zero",
    "n_big",
    "m_below_n",
    "m_big",
    "rb_zero",
    "rb_past_end",
    "clip_zero",
    "clip_big",
    "span_zero",
    "span_over_pam",
    "span_product",
    "y_misaligned",
    "llr_pitch_misaligned",
    "spill_reload",
    "permute_spill",
    "permute_reload",
    "permute_root_real",
    "permute_root_imag",
    "permute_leaves"
};

// Jobs above 4 layers take 8 cycles a vector, so they get fewer RBs to keep
// the run length. With a limit of 4 layers the draw is not made at all, and
// the seeds give the jobs they gave before.
localparam int RANDOM_WIDE_PERCENT = 25;

function automatic bit random_chance(int percent);
  return int'($urandom_range(99)) < percent;
endfunction

function automatic bit random_apriori(random_job_t job);
  return job.streams == "apriori" || job.streams == "both";
endfunction

function automatic bit random_stream_out(random_job_t job);
  return job.streams == "stream" || job.streams == "both";
endfunction

function automatic bit random_read_fault(random_fault_e fault);
  return fault inside {FAULT_READ_Y, FAULT_READ_NOISE, FAULT_READ_CTX_R, FAULT_READ_CTX_Y};
endfunction

function automatic bit random_frame_fault(random_fault_e fault);
  return fault inside {FAULT_FRAME_SHORT, FAULT_FRAME_LONG, FAULT_FRAME_FIRST};
endfunction

function automatic bit random_llr_write(random_job_t job);
  return !random_stream_out(job) && job.layers * 2 * (job.modulation + 1) >= 8;
endfunction

function automatic random_job_t random_blank(int round, int ring, bit in_abort);
  random_job_t job;
  job.round         = round;
  job.ring          = ring;
  job.layers        = $urandom_range(4, 1);
  if (MS_JOB_MAX_LAYERS > 4 && random_chance(RANDOM_WIDE_PERCENT)) begin
    job.layers = $urandom_range(MS_JOB_MAX_LAYERS, 5);
  end
  job.ports         = $urandom_range(MS_JOB_MAX_PORTS, job.layers);
  job.modulation    = $urandom_range(3, 0);
  job.rb_count      = $urandom_range(3, 1);
  if (job.layers > 4) job.rb_count = (job.rb_count + 1) / 2;
  case ($urandom_range(99) / 20)
    0, 1, 2: job.span = "random";
    3:       job.span = "full";
    default: job.span = "ones";
  endcase
  job.streams       = "";
  job.fence         = random_chance(10);
  job.spill         = 1'b0;
  job.reload        = 1'b0;
  job.permute       = 1'b0;
  job.context_index = -1;
  job.fault         = FAULT_NONE;
  job.tile          = 0;
  job.symbol        = $urandom_range(13, 0);
  job.subcarrier    = $urandom_range(11, 0);
  job.resp          = $urandom_range(3, 2);
  job.fault2        = FAULT_NONE;
  job.tile2         = 0;
  job.symbol2       = $urandom_range(13, 0);
  job.invalid       = "";
  job.in_abort      = in_abort;
  return job;
endfunction

// Faults that the job's kind allows, one drawn
function automatic void random_fault(inout random_job_t job);
  random_fault_e kinds[$];
  if (!job.reload && job.ports >= 2) kinds.push_back(FAULT_READ_Y);
  if (!job.reload) kinds.push_back(FAULT_READ_NOISE);
  if (random_llr_write(job)) kinds.push_back(FAULT_WRITE_LLR);
  if (job.spill) kinds.push_back(FAULT_WRITE_SPILL);
  for (int k = 0; k < (job.in_abort ? 2 : 1) && random_apriori(job); k++) begin
    kinds.push_back(FAULT_FRAME_SHORT);
    kinds.push_back(FAULT_FRAME_LONG);
    kinds.push_back(FAULT_FRAME_FIRST);
  end
  if (job.reload && random_contexts[job.context_index].reloads == 0) begin
    kinds.push_back(FAULT_READ_CTX_R);
    kinds.push_back(FAULT_READ_CTX_Y);
  end
  if (kinds.size() == 0) return;
  job.fault = kinds[$urandom_range(kinds.size() - 1)];
  job.tile  = $urandom_range(job.rb_count - 1);
endfunction

// A second fault goes only where the first is sure to reach the slot first.
// After a read error on tile j no run of tile j or later is written, and the
// frame of tile j + 2 is taken only after tile j has ended, so after its
// reads have returned. After a framing error no later tile is written.
function automatic void random_second_fault(inout random_job_t job);
  random_fault_e kinds[$];
  int            from [$];
  int            pick;
  if (random_read_fault(job.fault)) begin
    if (random_llr_write(job)) begin
      kinds.push_back(FAULT_WRITE_LLR);
      from.push_back(job.tile);
    end
    if (job.spill) begin
      kinds.push_back(FAULT_WRITE_SPILL);
      from.push_back(job.tile);
    end
    if (random_apriori(job) && job.tile + 2 < job.rb_count) begin
      kinds.push_back(FAULT_FRAME_SHORT);
      from.push_back(job.tile + 2);
      kinds.push_back(FAULT_FRAME_LONG);
      from.push_back(job.tile + 2);
      kinds.push_back(FAULT_FRAME_FIRST);
      from.push_back(job.tile + 2);
    end
  end else if (random_frame_fault(job.fault)) begin
    if (random_llr_write(job) && job.tile + 1 < job.rb_count) begin
      kinds.push_back(FAULT_WRITE_LLR);
      from.push_back(job.tile + 1);
    end
  end
  if (kinds.size() == 0) return;
  pick       = $urandom_range(kinds.size() - 1);
  job.fault2 = kinds[pick];
  job.tile2  = $urandom_range(job.rb_count - 1, from[pick]);
endfunction

function automatic random_job_t random_draw_job(int round, int ring, bit in_abort);
  random_job_t job;
  int          usable[$];
  int          pick;
  string       sets  [3] = '{"apriori", "stream", "both"};

  job = random_blank(round, ring, in_abort);

  // INVALID: a broken field, or stream flags off ring 0. Stream flags may
  // also go with a broken field, on any ring, aborted or not, because an
  // INVALID job owns no frame.
  if (random_chance(8)) begin
    job.fault = FAULT_INVALID;
    if (ring != 0 && random_chance(30)) begin
      job.streams = sets[$urandom_range(2)];
    end else begin
      job.invalid = RANDOM_INVALID_RULES[$urandom_range(RANDOM_INVALID_COUNT - 1)];
      if (random_chance(30)) job.streams = sets[$urandom_range(2)];
      if (job.invalid == "span_product") begin
        if (job.layers < 2) job.layers = 2;
        if (job.ports < job.layers) job.ports = job.layers;
        if (job.modulation == 0) job.modulation = 1;
      end
      if (job.invalid.substr(0, 7) == "permute_") job.permute = 1'b1;
      // Above 64 leaves with the root cross needs two lower levels of
      // 16-QAM or more, or six of QPSK
      if (job.invalid == "permute_leaves" && job.layers < 4) begin
        if (job.layers < 2) job.layers = 2;
        if (job.ports < job.layers) job.ports = job.layers;
        if (job.modulation == 0) job.modulation = 1;
      end
    end
    return job;
  end

  if (ring == 0 && random_chance(70)) job.streams = sets[$urandom_range(2)];

  // A reload of a whole context, spilled in an earlier round or earlier on
  // this ring, behind a FENCE
  foreach (random_contexts[c]) begin
    if (!random_contexts[c].burned && (random_contexts[c].round < round
        || random_contexts[c].ring == ring)) begin
      usable.push_back(c);
    end
  end
  if (usable.size() != 0 && random_chance(30)) begin
    pick              = usable[$urandom_range(usable.size() - 1)];
    job.reload        = 1'b1;
    job.fence         = 1'b1;
    job.context_index = pick;
    job.layers        = random_jobs[random_contexts[pick].spill].layers;
    job.ports         = random_jobs[random_contexts[pick].spill].ports;
    job.modulation    = random_jobs[random_contexts[pick].spill].modulation;
    job.rb_count      = random_jobs[random_contexts[pick].spill].rb_count;
  end else if (random_chance(25)) begin
    job.spill         = 1'b1;
    job.context_index = random_contexts.size();
  end else if (job.layers <= PERMUTE_MAX_LAYERS && random_chance(30)) begin
    job.permute = 1'b1;
    if (job.ports > 8) job.ports = $urandom_range(8, job.layers);
  end

  // Every APRIORI job of an aborted ring has a fault, mostly a framing
  // fault, so that framing errors meet aborts
  if (random_chance(job.in_abort && random_apriori(job) ? 100 : 30)) begin
    random_fault(job);
    if (random_chance(25)) random_second_fault(job);
  end
  if (job.reload) random_contexts[job.context_index].reloads++;
  if (job.fault inside {FAULT_READ_CTX_R, FAULT_READ_CTX_Y}) begin
    random_contexts[job.context_index].burned = 1'b1;
  end
  return job;
endfunction

task automatic random_draw(int seed);
  random_job_t job;
  int          count;
  int          ring;
  int          abort_ring;
  int          cmpl_ring;
  int          candidates[$];
  int          on_ring   [MS_RINGS];
  int          last_job  [MS_RINGS];
  int          cmpl;
  bit          held      [MS_RINGS];

  process::self().srandom(seed);
  for (int r = 0; r < MS_RINGS; r++) begin
    random_ring_size[r]   = $urandom_range(4, 1);
    random_ring_weight[r] = $urandom_range(4, 0);
  end
  random_rounds = $urandom_range(7, 5);
  held = '{0, 0, 0, 0};
  for (int round = 0; round < random_rounds; round++) begin
    abort_ring = random_chance(40) ? $urandom_range(4, 0) % MS_RINGS : -1;
    cmpl_ring  = random_chance(40) ? $urandom_range(3, 0) : -1;
    if (cmpl_ring >= 0 && cmpl_ring == abort_ring) cmpl_ring = (cmpl_ring + 1) % MS_RINGS;
    count = $urandom_range(9, 5);
    candidates.delete();
    on_ring  = '{0, 0, 0, 0};
    last_job = '{-1, -1, -1, -1};
    for (int k = 0; k < count; k++) begin
      ring = $urandom_range(9, 0);
      ring = ring < 4 ? 0 : (ring - 2) / 2;
      job  = random_draw_job(round, ring, ring == abort_ring);
      if (job.spill) begin
        random_contexts.push_back('{random_jobs.size(), round, ring, 0,
                                    job.fault != FAULT_NONE || job.in_abort});
      end
      // The lost record must be the first of its ring entry in the round
      if (ring == cmpl_ring && on_ring[ring] < (1 << random_ring_size[ring])) begin
        candidates.push_back(random_jobs.size());
      end
      on_ring[ring]++;
      last_job[ring] = random_jobs.size();
      random_jobs.push_back(job);
    end
    random_abort_at.push_back(abort_ring);
    cmpl = candidates.size() != 0 ? candidates[$urandom_range(candidates.size() - 1)] : -1;

    // DONE stays on a lost record until the ring writes its next one. A
    // second lost record before that would fill a ring of two entries for
    // good, so a ring that still holds one loses no record as its first job.
    if (cmpl >= 0 && held[cmpl_ring] && cmpl == candidates[0]) cmpl = -1;
    for (int r = 0; r < MS_RINGS; r++) begin
      if (on_ring[r] != 0) held[r] = cmpl >= 0 && last_job[r] == cmpl;
    end
    random_cmpl_at.push_back(cmpl);
    random_cmpl_resp.push_back($urandom_range(3, 2));
    random_abort_fetch.push_back(-1);
  end
endtask

// ----------------------------------------------------------------------------
// Case definition for the generator
// ----------------------------------------------------------------------------
function automatic string random_resp_name(int resp);
  return resp == 3 ? "decerr" : "slverr";
endfunction

function automatic string random_group(random_job_t job);
  string text;
  text = $sformatf(
      {"    {\"ring\": %0d, \"n\": %0d, \"m\": %0d, \"mod\": %0d, \"rb_count\": %0d, ",
       "\"span\": \"%s\", \"snr_db\": \"random\", \"channel\": \"random\", \"fence\": %0d, ",
       "\"role\": \"%s\""},
      job.ring, job.layers, job.ports, job.modulation, job.rb_count, job.span, job.fence,
      job.in_abort ? "abortable" : "clean");
  if (job.streams != "") text = {text, $sformatf(", \"streams\": \"%s\"", job.streams)};
  if (job.permute) text = {text, ", \"permute\": 1"};
  if (job.spill) begin
    text = {text, $sformatf(", \"spill\": 1, \"context\": \"c%0d\"", job.context_index)};
  end
  if (job.reload) begin
    text = {text, $sformatf(", \"reload\": 1, \"context\": \"c%0d\"", job.context_index)};
  end
  // N and M one above their limits, which may lie above 4 and 8
  if (job.invalid == "m_big") begin
    text = {text, $sformatf(", \"invalid\": \"m_value\", \"invalid_value\": %0d",
                            MS_JOB_MAX_PORTS + 1)};
  end else if (job.invalid == "n_big") begin
    text = {text, $sformatf(", \"invalid\": \"n_value\", \"invalid_value\": %0d",
                            MS_JOB_MAX_LAYERS + 1)};
  end else if (job.invalid != "") begin
    text = {text, $sformatf(", \"invalid\": \"%s\"", job.invalid)};
  end
  text = {text, random_fault_text(job.fault, job.tile, job.symbol, job.subcarrier, job.resp)};
  text = {text, random_fault_text(job.fault2, job.tile2, job.symbol2, job.subcarrier, job.resp)};
  return {text, "}"};
endfunction

// The generator's key of one fault, empty for a framing fault
function automatic string random_fault_text(random_fault_e fault, int tile, int symbol,
                                            int subcarrier, int resp);
  string text;
  text = "";
  case (fault)
    FAULT_READ_Y:
    text = $sformatf(
        ", \"read_error\": {\"what\": \"y\", \"tile\": %0d, \"symbol\": %0d, \"resp\": \"%s\"}",
        tile, symbol, random_resp_name(resp));
    FAULT_READ_NOISE:
    text = $sformatf(
        ", \"read_error\": {\"what\": \"noise\", \"tile\": %0d, \"resp\": \"%s\"}",
        tile, random_resp_name(resp));
    FAULT_READ_CTX_R:
    text = $sformatf(
        {", \"read_error\": {\"what\": \"ctx_r\", \"tile\": %0d, \"subcarrier\": %0d, ",
         "\"resp\": \"%s\"}"},
        tile, subcarrier, random_resp_name(resp));
    FAULT_READ_CTX_Y:
    text = $sformatf(
        {", \"read_error\": {\"what\": \"ctx_y\", \"tile\": %0d, \"symbol\": %0d, ",
         "\"subcarrier\": %0d, \"resp\": \"%s\"}"},
        tile, symbol, subcarrier, random_resp_name(resp));
    FAULT_WRITE_LLR:
    text = $sformatf(
        ", \"write_error\": {\"tile\": %0d, \"symbol\": %0d, \"resp\": \"%s\"}",
        tile, symbol, random_resp_name(resp));
    FAULT_WRITE_SPILL:
    text = $sformatf(
        {", \"write_error\": {\"what\": \"spill\", \"tile\": %0d, \"symbol\": %0d, ",
         "\"resp\": \"%s\"}"},
        tile, symbol, random_resp_name(resp));
    default: ;
  endcase
  return text;
endfunction

function automatic bit random_write_case(string path, int seed);
  int fd;
  fd = $fopen(path, "w");
  if (fd == 0) return 1'b0;
  $fdisplay(fd, "{");
  $fdisplay(fd, "  \"name\": \"iter_random_%0d\",", seed);
  $fdisplay(fd, "  \"rings\": [");
  for (int r = 0; r < MS_RINGS; r++) begin
    $fdisplay(fd, "    {\"ring\": %0d, \"size\": %0d, \"weight\": %0d}%s", r, random_ring_size[r],
              random_ring_weight[r], r + 1 < MS_RINGS ? "," : "");
  end
  $fdisplay(fd, "  ],");
  $fdisplay(fd, "  \"groups\": [");
  foreach (random_jobs[i]) begin
    $fdisplay(fd, "%s%s", random_group(random_jobs[i]), i + 1 < random_jobs.size() ? "," : "");
  end
  $fdisplay(fd, "  ]");
  $fdisplay(fd, "}");
  $fclose(fd);
  return 1'b1;
endfunction

// ----------------------------------------------------------------------------
// Memory and decoder behaviour
// ----------------------------------------------------------------------------
task automatic random_axi();
  u_axi.latency_max      = $urandom_range(300, 8);
  u_axi.latency_min      = $urandom_range(u_axi.latency_max / 2, 1);
  u_axi.ar_ready_percent = $urandom_range(100, 40);
  u_axi.aw_ready_percent = $urandom_range(100, 40);
  u_axi.w_ready_percent  = $urandom_range(100, 40);
  u_axi.r_valid_percent  = $urandom_range(100, 50);
  u_axi.b_valid_percent  = $urandom_range(100, 40);
  u_axi.b_delay_max      = $urandom_range(150, 0);
  u_axi.interleave       = random_chance(75);
  $display("[%0t] axi: latency %0d to %0d, AR %0d%%, AW %0d%%, W %0d%%, R %0d%%, B %0d%%",
           $time, u_axi.latency_min, u_axi.latency_max, u_axi.ar_ready_percent,
           u_axi.aw_ready_percent, u_axi.w_ready_percent, u_axi.r_valid_percent,
           u_axi.b_valid_percent);
endtask

// Stretches with TREADY low, with no a-priori beat offered, or both
task automatic random_stall_loop(int apri_percent);
  int length;
  int kind;
  while (random_stalls) begin
    for (int i = $urandom_range(5000, 300); i > 0 && random_stalls; i--) @(posedge clk);
    kind   = $urandom_range(2);
    length = $urandom_range(3000, 100);
    if (kind != 1) u_decoder.extr_held = 1'b1;
    if (kind != 0) u_decoder.apri_valid_percent = 0;
    for (int i = length; i > 0 && random_stalls; i--) @(posedge clk);
    u_decoder.extr_held          = 1'b0;
    u_decoder.apri_valid_percent = apri_percent;
  end
endtask

task automatic random_stalls_start();
  random_stalls = 1'b1;
  fork
    random_stall_loop(u_decoder.apri_valid_percent);
  join_none
endtask

function automatic void random_stalls_stop();
  random_stalls = 1'b0;
endfunction

// ----------------------------------------------------------------------------
// A-priori frames, with the drawn framing fault on its tile
// ----------------------------------------------------------------------------
task automatic random_plan_frames(ms_tb_job jobs[$]);
  random_job_t   draw;
  random_fault_e fault;
  int            beats;
  int            planned;
  int            at;
  foreach (jobs[i]) begin
    draw = random_jobs[jobs[i].id];
    if (jobs[i].spec_invalid(1'b1) || !jobs[i].desc[MS_D_FLAG_APRIORI]) continue;
    beats = ms_tb_frames::frame_beats(jobs[i]);
    for (int j = 0; j < jobs[i].rb_count(); j++) begin
      fault = FAULT_NONE;
      if (j == draw.tile) fault = draw.fault;
      else if (j == draw.tile2) fault = draw.fault2;
      planned = frames.apri_plan.size();
      case (fault)
        FAULT_FRAME_SHORT: begin
          at = $urandom_range(beats - 2, 1);
          frames.plan_frame(jobs[i], "short", at);
          random_bad_beats.push_back(random_planned + longint'(at));
        end
        FAULT_FRAME_FIRST: begin
          frames.plan_frame(jobs[i], "short", 0);
          random_bad_beats.push_back(random_planned);
        end
        FAULT_FRAME_LONG: begin
          frames.plan_frame(jobs[i], "long", $urandom_range(8, 1));
          random_bad_beats.push_back(random_planned + longint'(beats - 1));
        end
        default: frames.plan_frame(jobs[i]);
      endcase
      random_planned += longint'(frames.apri_plan.size() - planned);
    end
  end
endtask

// ----------------------------------------------------------------------------
// Abort of one ring in the middle of its round
// ----------------------------------------------------------------------------
task automatic random_abort(int round, int ring, ms_tb_job jobs[$]);
  bit              [31:0] value;
  bit                     seen;
  int                     target;
  int                     recorded;
  int                     fetch;
  longint unsigned        waited;

  target = $urandom_range(jobs.size() - 1, 0);
  for (waited = 0; waited < JOB_CYCLES; waited++) begin
    recorded = 0;
    foreach (jobs[i]) if (jobs[i].state != JOB_POSTED && jobs[i].state != JOB_IDLE) recorded++;
    if (recorded >= target) break;
    @(posedge clk);
  end
  repeat ($urandom_range(1500, 0)) @(posedge clk);

  sw.status_seen[MS_IRQ_ABORT_LSB+ring] = 1'b0;
  abort_ring(ring);
  $display("[%0t] round %0d: abort of ring %0d after %0d of its %0d jobs completed", $time, round,
           ring, recorded, jobs.size());
  wait_status(MS_IRQ_ABORT_LSB + ring, EVENT_CYCLES, seen);
  tb_check(seen, $sformatf("round %0d: ABORT_DONE[%0d] never set", round, ring));

  recorded = 0;
  foreach (jobs[i]) if (jobs[i].state inside {JOB_RECORDED, JOB_DONE}) recorded++;
  repeat (3000) @(posedge clk);
  foreach (jobs[i]) if (jobs[i].state inside {JOB_RECORDED, JOB_DONE}) recorded--;
  tb_check(recorded == 0, $sformatf(
           "round %0d: a job of ring %0d completed after ABORT_DONE", round, ring));
  read_ring(ring, MS_RR_STATUS, value);
  tb_check(value[MS_RS_ENABLED] == 0 && value[MS_RS_ABORTING] == 0 && value[MS_RS_BUSY] == 0,
           $sformatf("round %0d: ring %0d STATUS %08h after ABORT_DONE", round, ring, value));

  // Every fetched job has completed, and the rest run once the ring is
  // enabled again
  read_ring(ring, MS_RR_FETCH, value);
  fetch = int'(value[15:0]);
  random_abort_fetch[round] = fetch;
  foreach (jobs[i]) begin
    if (jobs[i].index >= 0 && jobs[i].index < fetch) begin
      tb_check(jobs[i].state != JOB_POSTED, $sformatf(
               "%s was fetched before the abort but has no completion", jobs[i].describe()));
    end else begin
      jobs[i].role = "clean";
    end
  end
  repeat ($urandom_range(500, 0)) @(posedge clk);
  sw.enable_ring(ring);
endtask

// ----------------------------------------------------------------------------
// Completion write error: the ring halts, and is enabled again
// ----------------------------------------------------------------------------
task automatic random_cmpl_watch(int round, ms_tb_job job, longint unsigned bad);
  bit              [31:0] value;
  longint unsigned        waited;
  int                     ring;

  ring = job.ring;
  for (waited = 0; job.state inside {JOB_IDLE, JOB_POSTED} && waited < JOB_CYCLES; waited++) begin
    @(posedge clk);
  end
  memory.write_error.delete(bad);
  tb_check(job.state != JOB_POSTED && job.record_failed && job.cmpl_addr == bad, $sformatf(
           "round %0d: %s did not meet the completion write error at %010h", round,
           job.describe(), bad));

  for (waited = 0; waited < EVENT_CYCLES; waited += 20) begin
    read_ring(ring, MS_RR_STATUS, value);
    if (value[MS_RS_HALTED]) break;
    repeat (20) @(posedge clk);
  end
  tb_check(value[MS_RS_HALTED] && !value[MS_RS_ENABLED], $sformatf(
           "round %0d: ring %0d STATUS %08h after its completion write error", round, ring,
           value));

  // The log entry of the record error is cleared unseen when the error meets
  // a read and clear of the log, so software retires the lost record on the
  // halt as well
  service_now();
  if (job.state == JOB_RECORDED) sw.repair(ring, bad);

  repeat ($urandom_range(2000, 0)) @(posedge clk);
  sw.enable_ring(ring);
  read_ring(ring, MS_RR_STATUS, value);
  tb_check(value[MS_RS_ENABLED] && !value[MS_RS_HALTED], $sformatf(
           "round %0d: ring %0d STATUS %08h after it was enabled again", round, ring, value));
endtask

// ----------------------------------------------------------------------------
// Status and counts of each job against its draw
// ----------------------------------------------------------------------------
function automatic int random_expected_status(random_job_t draw);
  case (draw.fault)
    FAULT_READ_Y, FAULT_READ_NOISE, FAULT_READ_CTX_R, FAULT_READ_CTX_Y: return MS_ST_RD_ERR;
    FAULT_WRITE_LLR, FAULT_WRITE_SPILL:                                  return MS_ST_WR_ERR;
    FAULT_FRAME_SHORT, FAULT_FRAME_LONG, FAULT_FRAME_FIRST:              return MS_ST_FRAME_ERR;
    FAULT_INVALID:                                                       return MS_ST_INVALID;
    default:                                                             return MS_ST_OK;
  endcase
endfunction

// Count rules that follow from the interface specification alone
function automatic void random_check_counts(ms_tb_job job, int status);
  int     vectors;
  int     clipped;
  int     missing;
  int     llrs;
  longint all_points;

  vectors = int'(job.record[MS_C_VECTORS_LSB+:32]);
  clipped = int'(job.record[MS_C_CLIPPED_LSB+:32]);
  missing = int'(job.record[MS_C_MISSING_LSB+:32]);
  if (status == MS_ST_INVALID) begin
    tb_check(vectors == 0 && clipped == 0 && missing == 0, $sformatf(
             "%s: INVALID with counts %0d, %0d, %0d", job.describe(), vectors, clipped, missing));
    return;
  end

  llrs = vectors * job.vector_bytes();
  tb_check(vectors <= job.vectors() && clipped <= llrs && missing <= llrs, $sformatf(
           "%s: VECTORS %0d, CLIPPED %0d, MISSING %0d for %0d vectors of %0d LLRs",
           job.describe(), vectors, clipped, missing, job.vectors(), job.vector_bytes()));
  if (!job.desc[MS_D_FLAG_STREAM]) begin
    tb_check(vectors % MS_SUBCARRIERS == 0, $sformatf(
             "%s: VECTORS %0d is not a number of whole LLR runs", job.describe(), vectors));
  end
  if (status != MS_ST_OK) return;

  tb_check(vectors == job.vectors(), $sformatf(
           "%s: OK with VECTORS %0d of %0d", job.describe(), vectors, job.vectors()));
  all_points = 1;
  for (int level = 0; level < 2 * job.layers(); level++) all_points *= job.pam();
  if (job.leaves() == 1) begin
    tb_check(missing == llrs, $sformatf(
             "%s: one leaf, MISSING %0d of %0d LLRs", job.describe(), missing, llrs));
  end
  if (longint'(job.leaves()) == all_points) begin
    tb_check(missing == 0, $sformatf(
             "%s: every point in the list, MISSING %0d", job.describe(), missing));
  end
endfunction

task automatic random_check_round(int round, ms_tb_job jobs[$]);
  random_job_t draw;
  int          expected;
  int          status;
  bit          may_abort;
  foreach (jobs[i]) begin
    draw      = random_jobs[jobs[i].id];
    expected  = random_expected_status(draw);
    status    = recorded_status(jobs[i]);
    may_abort = draw.in_abort && random_abort_fetch[round] >= 0
                && jobs[i].index < random_abort_fetch[round];
    tb_check(status == expected || (may_abort && status == MS_ST_ABORTED), $sformatf(
             "round %0d: %s: status %s, the draw gives %s%s", round, jobs[i].describe(),
             recorded_name(jobs[i]), ms_tb_scoreboard::status_name(expected),
             may_abort ? " or ABORTED" : ""));
    if (status >= 0) random_check_counts(jobs[i], status);
  end
endtask

// The record error must be the first of a log entry of its round, or be
// counted behind an error that met it before software read the log, or an
// error of the round may have been cleared unseen
function automatic bit random_cmpl_logged(int round, int from, ms_tb_job job,
                                          longint unsigned bad, int risks);
  int found;
  int behind;
  found  = 0;
  behind = 0;
  for (int k = from; k < sw.err_info_seen.size(); k++) begin
    behind += int'(sw.err_info_seen[k][31:16]) - 1;
    if (sw.err_info_seen[k][2:0] == MS_ERR_CMPL && int'(sw.err_info_seen[k][5:4]) == job.ring
        && int'(sw.err_info_seen[k][7:6]) == job.slot
        && int'(sw.err_info_seen[k][9:8]) == random_cmpl_resp[round]
        && sw.err_addr_seen[k] == bad) begin
      found++;
    end
  end
  return found == 1 || (found == 0 && (behind > 0 || risks > 0));
endfunction

// ----------------------------------------------------------------------------
// One round: jobs on every ring, an abort and a lost record at most
// ----------------------------------------------------------------------------
task automatic random_round(int round, inout int cmpl_errors);
  ms_tb_job        jobs       [$];
  ms_tb_job        abort_jobs [$];
  ms_tb_job        failed;
  longint unsigned bad;
  int              abort_ring;
  int              cmpl;
  int              index;
  int              logged_from;
  int              ring;
  longint unsigned started;

  foreach (tc.jobs[i]) if (random_jobs[i].round == round) jobs.push_back(tc.jobs[i]);
  abort_ring  = random_abort_at[round];
  cmpl        = random_cmpl_at[round];
  logged_from = sw.err_info_seen.size();
  started     = cycle;

  // New weight on one ring between rounds
  if (round != 0 && random_chance(40)) begin
    ring            = $urandom_range(3, 0);
    sw.weight[ring] = $urandom_range(4, 0);
    sw.enable_ring(ring);
  end
  random_axi();

  foreach (jobs[i]) if (jobs[i].ring == abort_ring) abort_jobs.push_back(jobs[i]);
  if (cmpl >= 0) begin
    failed = tc.jobs[cmpl];
    index  = int'(sw.prod[failed.ring]);
    foreach (jobs[i]) if (jobs[i].ring == failed.ring && jobs[i].id < cmpl) index++;
    bad = sw.entry_addr(sw.cmpl[failed.ring], failed.ring, index, MS_CMPL_W / 8);
    memory.write_error[bad] = random_cmpl_resp[round];
  end

  $display("[%0t] round %0d: %0d jobs, abort of ring %0d, completion write error on job %0d",
           $time, round, jobs.size(), abort_ring, cmpl);
  random_plan_frames(jobs);
  fork
    sw.post(jobs, JOB_CYCLES);
    if (abort_jobs.size() != 0) random_abort(round, abort_ring, abort_jobs);
    if (cmpl >= 0) random_cmpl_watch(round, failed, bad);
  join
  wait_jobs(JOB_CYCLES);

  random_check_round(round, jobs);
  if (cmpl >= 0) begin
    cmpl_errors++;
    tb_check(random_cmpl_logged(round, logged_from, failed, bad, random_log_risks(started)),
             $sformatf(
             "round %0d: the completion write error of %s at %010h is not in the error log",
             round, failed.describe(), bad));
  end
endtask

// ----------------------------------------------------------------------------
// Errors cleared before software saw them
// ----------------------------------------------------------------------------
// Software reads ERR_INFO and then writes ERR_CLEAR. A clear that names no
// count loses an error that the log counts between the two. This test clears
// by the count read, which keeps such an error, so the count must be exact,
// and the window below bounds the loss only for software that names none.
// Error responses and bad a-priori beats are timed at the ports. A read of
// the log was made because an error had been counted, so of the errors that
// land from LOG_LAG_CYCLES before the read up to its clear, all but one may
// be missing from the log.
localparam longint unsigned LOG_LAG_CYCLES = 64;

always @(posedge clk) begin
  if (rst_n && axi_rvalid === 1'b1 && axi_rready === 1'b1 && axi_rresp[1] === 1'b1) begin
    random_error_at.push_back(cycle);
  end
  if (rst_n && axi_bvalid === 1'b1 && axi_bready === 1'b1 && axi_bresp[1] === 1'b1) begin
    random_error_at.push_back(cycle);
  end
  if (rst_n && apri_tvalid === 1'b1 && apri_tready === 1'b1) begin
    if (random_bad_beats.size() != 0 && random_bad_beats[0] == random_apri_taken) begin
      random_error_at.push_back(cycle);
      void'(random_bad_beats.pop_front());
    end
    random_apri_taken <= random_apri_taken + 1;
  end
  if (cpu.psel && cpu.penable && cpu.pready && cpu.paddr == MS_REG_ERR_INFO && !cpu.pwrite) begin
    random_log_read.push_back(cycle);
  end
  if (cpu.psel && cpu.penable && cpu.pready && cpu.paddr == MS_REG_ERR_CLEAR && cpu.pwrite) begin
    random_log_clear.push_back(cycle);
  end
end

// Errors from a cycle on that the log may have lost. Each error is taken by
// the first read whose window holds it.
function automatic int random_log_risks(longint unsigned from);
  int count;
  int near;
  count = 0;
  for (int k = 0; k < random_log_read.size() && k < random_log_clear.size(); k++) begin
    near = 0;
    foreach (random_error_at[i]) begin
      if (random_error_at[i] >= from && random_error_at[i] + LOG_LAG_CYCLES >= random_log_read[k]
          && random_error_at[i] <= random_log_clear[k]
          && (k == 0 || random_error_at[i] > random_log_clear[k-1])) begin
        near++;
      end
    end
    if (near > 1) count += near - 1;
  end
  return count;
endfunction

// The error log check of the closing checks, which also lets the errors
// that met a read and clear of the log be missing
task automatic random_check_error_log(int extra_errors);
  int              expected;
  int              logged;
  int              hidden;
  int              behind;
  int              risks;
  bit              found;
  longint unsigned burst_addr;

  expected = extra_errors;
  hidden   = 0;
  foreach (tc.jobs[i]) begin
    if (read_error_owed(tc.jobs[i])) begin
      expected++;
      found = 1'b0;
      foreach (sw.err_addr_seen[k]) begin
        if (sw.err_addr_seen[k] == tc.jobs[i].err_burst[0]
            && sw.err_info_seen[k][2:0] == MS_ERR_READ
            && int'(sw.err_info_seen[k][9:8]) == tc.jobs[i].err_resp[0]
            && int'(sw.err_info_seen[k][5:4]) == tc.jobs[i].ring
            && int'(sw.err_info_seen[k][7:6]) == tc.jobs[i].slot) begin
          found = 1'b1;
        end
      end
      if (!found) hidden++;
    end
    if (write_error_owed(tc.jobs[i], burst_addr)) begin
      expected++;
      found = 1'b0;
      foreach (sw.err_addr_seen[k]) begin
        if (sw.err_addr_seen[k] == burst_addr && sw.err_info_seen[k][2:0] == MS_ERR_WRITE
            && int'(sw.err_info_seen[k][5:4]) == tc.jobs[i].ring
            && int'(sw.err_info_seen[k][7:6]) == tc.jobs[i].slot) begin
          found = 1'b1;
        end
      end
      if (!found) hidden++;
    end
  end

  logged = 0;
  foreach (sw.err_info_seen[k]) logged += int'(sw.err_info_seen[k][31:16]);
  behind = logged - sw.err_info_seen.size();
  risks  = random_log_risks(0);
  $display("error log: %0d errors counted, %0d expected, up to %0d may have been cleared unseen",
           logged, expected, risks);
  tb_check(logged <= expected && expected - logged <= risks, $sformatf(
           "error log counted %0d errors, %0d expected, up to %0d may have been cleared unseen",
           logged, expected, risks));
  tb_check(!sw.named_clear || logged == expected, $sformatf(
           "error log counted %0d errors with the clear by count, %0d expected", logged, expected
           ));
  tb_check(hidden <= behind + expected - logged, $sformatf(
           "%0d injected errors are not in the error log, %0d were counted behind others",
           hidden, behind));
  tb_check(sw.status_seen[MS_IRQ_ERROR] == (expected != 0), $sformatf(
           "ERROR interrupt seen %0d with %0d errors", sw.status_seen[MS_IRQ_ERROR], expected));
endtask

task automatic random_closing_checks(int extra_errors);
  sw.pause();
  check_rings_idle();
  random_check_error_log(extra_errors);
  check_interrupts_quiet();
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
function automatic void random_tally(ref int counts[string], input string name);
  if (!counts.exists(name)) counts[name] = 0;
  counts[name]++;
endfunction

task automatic random_summary(int seed);
  int kinds  [string];
  int results[string];
  random_job_t draw;
  string       line;
  foreach (tc.jobs[i]) begin
    draw = random_jobs[i];
    if (draw.fault == FAULT_INVALID) random_tally(kinds, "invalid");
    else if (draw.spill) random_tally(kinds, "spill");
    else if (draw.reload) random_tally(kinds, "reload");
    else if (draw.permute) random_tally(kinds, "permute");
    else random_tally(kinds, "plain");
    if (draw.fault == FAULT_INVALID && draw.permute) random_tally(kinds, "invalid permute");
    if (draw.fault == FAULT_INVALID && draw.streams != "") random_tally(kinds, "invalid stream");
    if (draw.fault2 != FAULT_NONE) random_tally(kinds, "second fault");
    if (draw.in_abort && random_frame_fault(draw.fault)) random_tally(kinds, "framing on abort");
    if (draw.streams != "" && draw.fault != FAULT_INVALID) begin
      random_tally(kinds, {"stream ", draw.streams});
    end
    if (random_expected_status(draw) == MS_ST_RD_ERR) random_tally(kinds, "read error");
    if (random_expected_status(draw) == MS_ST_WR_ERR) random_tally(kinds, "write error");
    if (random_frame_fault(draw.fault) || random_frame_fault(draw.fault2)) begin
      random_tally(kinds, "framing error");
    end
    if (draw.fence) random_tally(kinds, "fence");
    random_tally(results, recorded_name(tc.jobs[i]));
  end
  foreach (random_abort_at[round]) if (random_abort_at[round] >= 0) random_tally(kinds, "abort");
  foreach (random_cmpl_at[round]) begin
    if (random_cmpl_at[round] >= 0) random_tally(kinds, "completion write error");
  end
  line = "";
  foreach (kinds[name]) line = {line, $sformatf(", %0d %s", kinds[name], name)};
  $display("iter_random: seed %0d, %0d jobs in %0d rounds%s", seed, tc.jobs.size(), random_rounds,
           line);
  line = "";
  foreach (results[name]) line = {line, $sformatf(", %0d %s", results[name], name)};
  $display("iter_random: statuses%s", line);
endtask

task automatic iter_random();
  string    root;
  string    python;
  int       seed;
  int       cmpl_errors;
  int       framing;
  int       apri_percent;
  int       extr_percent;
  ms_tb_job all[$];

  if (!$value$plusargs("case_seed=%d", seed)) seed = 1;
  if (!$value$plusargs("root=%s", root)) root = "../../../..";
  if (!$value$plusargs("python=%s", python)) python = "python3";

  random_planned = 0;
  random_draw(seed);
  $display("iter_random: seed %0d drew %0d jobs in %0d rounds", seed, random_jobs.size(),
           random_rounds);
  if (!random_write_case("random_case.json", seed)) begin
    tb_fail("cannot write random_case.json");
    return;
  end
  if (!tc.make({python, " ", root, "/dv/py/gen_case.py"}, "random_case.json", seed, "case")) return;
  if (!tc.load("case", memory)) return;
  tb_check(tc.jobs.size() == random_jobs.size(), $sformatf(
           "the case holds %0d jobs, %0d were drawn", tc.jobs.size(), random_jobs.size()));
  if (tc.jobs.size() != random_jobs.size()) return;
  foreach (tc.jobs[i]) begin
    tb_check(tc.jobs[i].spec_invalid(1'b1) == (random_jobs[i].fault == FAULT_INVALID),
             $sformatf("%s: drawn %s, the descriptor rules say %s", tc.jobs[i].describe(),
                       random_jobs[i].fault == FAULT_INVALID ? "INVALID" : "valid",
                       tc.jobs[i].spec_invalid(1'b1) ? "INVALID" : "valid"));
    tb_check(tc.jobs[i].permute() == random_jobs[i].permute, $sformatf(
             "%s: PERMUTE drawn %0d, set %0d in the descriptor", tc.jobs[i].describe(),
             random_jobs[i].permute, tc.jobs[i].permute()));
  end

  // Decoder stalls from the seed
  apri_percent                 = $urandom_range(100, 30);
  extr_percent                 = $urandom_range(100, 30);
  u_decoder.apri_valid_percent = apri_percent;
  u_decoder.extr_ready_percent = extr_percent;
  $display("[%0t] decoder: TVALID %0d%%, TREADY %0d%%", $time, apri_percent, extr_percent);

  error_log_merged = 1'b1;
  sw.named_clear   = 1'b1;
  iter_start();
  random_stalls_start();

  cmpl_errors = 0;
  for (int round = 0; round < random_rounds; round++) random_round(round, cmpl_errors);
  random_stalls_stop();
  wait_jobs(JOB_CYCLES);

  // A killed job still takes its frames, so every framing fault is logged,
  // whether or not it gave the status
  framing = 0;
  foreach (random_jobs[i]) begin
    if (random_frame_fault(random_jobs[i].fault)) framing++;
    if (random_frame_fault(random_jobs[i].fault2)) framing++;
  end
  select_jobs("", all);
  check_frame_counts(all);
  random_summary(seed);
  random_closing_checks(framing + cmpl_errors);
endtask
