// ============================================================================
// tb_permute.svh : sequences of the layer-permutation mode
// ============================================================================

// ----------------------------------------------------------------------------
// Decomposition parts and launched tiles, in the order they pass
// ----------------------------------------------------------------------------
// ms_sqrd hands a tile's parts over one by one with the last marked, and
// ms_rot launches tiles in job order. An entry counts the parts of one tile,
// or the launches of one tile with its markers.
typedef struct {
  logic [MS_TINFO_W-1:0] info;
  int                    count;
  int                    markers;
  longint unsigned       first;
  longint unsigned       last;
} tb_tile_seen_t;

tb_tile_seen_t part_tiles  [$];
tb_tile_seen_t part_open;
tb_tile_seen_t launch_tiles[$];

function automatic bit same_tile(logic [MS_TINFO_W-1:0] a, logic [MS_TINFO_W-1:0] b);
  return a[MS_TINFO_TAG_LSB+:MS_TAG_W] === b[MS_TINFO_TAG_LSB+:MS_TAG_W]
      && a[MS_TINFO_TILE_LSB+:MS_RB_W] === b[MS_TINFO_TILE_LSB+:MS_RB_W];
endfunction

function automatic int info_tag(logic [MS_TINFO_W-1:0] info);
  return int'(info[MS_TINFO_TAG_LSB+:MS_TAG_W]);
endfunction

function automatic int info_tile(logic [MS_TINFO_W-1:0] info);
  return int'(info[MS_TINFO_TILE_LSB+:MS_RB_W]);
endfunction

// A reset drops the parts of an unfinished tile
always @(posedge clk) begin
  logic [MS_TINFO_W-1:0] info;
  if (!rst_n) begin
    part_open.count = 0;
  end else begin
    if (`TB_LAUNCH_SCOPE.sqrd_dec_fill_done === 1'b1) begin
      info = `TB_LAUNCH_SCOPE.sqrd_dec_fill_info;
      if (part_open.count == 0) begin
        part_open.info  = info;
        part_open.first = cycle;
      end else begin
        tb_check(same_tile(info, part_open.info)
                 && info[MS_TINFO_PERMUTE] === part_open.info[MS_TINFO_PERMUTE]
                 && info[MS_TINFO_EMPTY] === part_open.info[MS_TINFO_EMPTY], $sformatf(
                 "decomposition part with record %h follows part %0d of record %h", info,
                 part_open.count, part_open.info));
      end
      part_open.count++;
      part_open.last = cycle;
      if (info[MS_TINFO_PART_LAST] === 1'b1) begin
        part_open.info = info;
        part_tiles.push_back(part_open);
        part_open.count = 0;
      end
    end

    if (`TB_LAUNCH_SCOPE.rot_vec_valid === 1'b1) begin
      info = `TB_LAUNCH_SCOPE.rot_vec_info;
      if (launch_tiles.size() == 0 || !same_tile(info, launch_tiles[$].info)) begin
        launch_tiles.push_back('{info: info, count: 0, markers: 0, first: cycle, last: cycle});
      end
      if (`TB_LAUNCH_SCOPE.rot_vec_marker === 1'b1) launch_tiles[$].markers++;
      else launch_tiles[$].count++;
      launch_tiles[$].last = cycle;
    end
  end
end

// First cycle of a tile's parts or launches among the entries from a mark,
// or 0. The tile of a finished or open part list is found alike.
function automatic longint unsigned tile_part_start(int from, int tag, int tile);
  for (int i = from; i < part_tiles.size(); i++) begin
    if (info_tag(part_tiles[i].info) == tag && info_tile(part_tiles[i].info) == tile) begin
      return part_tiles[i].first;
    end
  end
  if (part_open.count != 0 && info_tag(part_open.info) == tag
      && info_tile(part_open.info) == tile) begin
    return part_open.first;
  end
  return 0;
endfunction

function automatic int tile_part_count(int from, int tag, int tile);
  for (int i = from; i < part_tiles.size(); i++) begin
    if (info_tag(part_tiles[i].info) == tag && info_tile(part_tiles[i].info) == tile) begin
      return part_tiles[i].count;
    end
  end
  return -1;
endfunction

function automatic longint unsigned tile_launch_start(int from, int tag, int tile);
  for (int i = from; i < launch_tiles.size(); i++) begin
    if (info_tag(launch_tiles[i].info) == tag && info_tile(launch_tiles[i].info) == tile) begin
      return launch_tiles[i].first;
    end
  end
  return 0;
endfunction

// ----------------------------------------------------------------------------
// Launch rate of PERMUTE jobs of one N
// ----------------------------------------------------------------------------
// The first tile waits for its 12 N decompositions, so the rate is measured
// from the first launch of the second tile
localparam real RATE_TOLERANCE = 0.0005;

task automatic test_permute_throughput();
  longint unsigned vectors;
  real             mean;
  int              layers;

  layers  = tc.jobs[0].layers();
  vectors = 0;
  foreach (tc.jobs[i]) begin
    tb_check(tc.jobs[i].permute() && tc.jobs[i].layers() == layers,
             "the case needs PERMUTE jobs of one N");
    vectors += longint'(tc.jobs[i].vectors());
  end
  vectors -= MS_TILE_VECTORS;

  launch_from_tile = 1;
  launch_watch     = 1'b1;
  test_run();
  launch_watch = 1'b0;

  mean = launch_count > 1 ? real'(launch_last - launch_first) / real'(launch_count - 1) : 0.0;
  $display("throughput: N %0d, %0d vectors launched after the first tile", layers, launch_count);
  $display("throughput: largest interval %0d cycles, %0.3f cycles per vector", launch_max, mean);
  $display("throughput: %0d to %0d passes per vector, %0d passes 4 cycles after the one before",
           launch_passes_min, launch_passes_max, launch_pass_steps);
  tb_check(launch_count == vectors, $sformatf(
           "%0d vectors launched after the first tile, the jobs hold %0d", launch_count, vectors));
  tb_check(launch_over == 0, $sformatf(
           "%0d vector intervals above %0d cycles", launch_over, VECTOR_INTERVAL * layers));
  tb_check(launch_passes_min == layers && launch_passes_max == layers, $sformatf(
           "vectors launched in %0d to %0d passes at N = %0d", launch_passes_min,
           launch_passes_max, layers));
  tb_check(launch_pass_steps == (launch_count - 1) * longint'(layers - 1), $sformatf(
           "%0d passes after the first of their vector, %0d expected", launch_pass_steps,
           (launch_count - 1) * longint'(layers - 1)));
  tb_check(mean > real'(VECTOR_INTERVAL * layers) - RATE_TOLERANCE
           && mean < real'(VECTOR_INTERVAL * layers) + RATE_TOLERANCE, $sformatf(
           "%0.3f cycles per vector, %0d expected", mean, VECTOR_INTERVAL * layers));
endtask

// ----------------------------------------------------------------------------
// Search idle at the switch from a normal to a PERMUTE job
// ----------------------------------------------------------------------------
task automatic test_permute_switch();
  ms_tb_job        normal        [$];
  ms_tb_job        permuted      [$];
  longint unsigned last_normal;
  longint unsigned first_permute;
  longint signed   idle;
  int              ready;
  int              parts;

  select_jobs("normal", normal);
  select_jobs("permute", permuted);
  tb_check(normal.size() == 1 && permuted.size() == 1 && !normal[0].permute()
           && permuted[0].permute(), "the case needs one normal job and then one PERMUTE job");

  test_run();

  last_normal   = 0;
  first_permute = 0;
  foreach (launch_tiles[i]) begin
    if (launch_tiles[i].info[MS_TINFO_PERMUTE] !== 1'b1) begin
      last_normal = launch_tiles[i].last;
    end else if (first_permute == 0) begin
      first_permute = launch_tiles[i].first;
    end
  end

  // Parts of the first PERMUTE tile already full at the last normal launch
  ready = 0;
  parts = 0;
  foreach (part_tiles[i]) begin
    if (part_tiles[i].info[MS_TINFO_PERMUTE] === 1'b1 && info_tile(part_tiles[i].info) == 0) begin
      parts = part_tiles[i].count;
      if (part_tiles[i].last <= last_normal) ready = parts;
    end
  end

  tb_check(last_normal != 0 && first_permute > last_normal, $sformatf(
           "last normal launch in cycle %0d, first PERMUTE launch in cycle %0d", last_normal,
           first_permute));
  idle = longint'(first_permute) - longint'(last_normal) - VECTOR_INTERVAL;
  $display("switch: %0d idle cycles of the search between the normal and the PERMUTE job", idle);
  $display("switch: the first PERMUTE tile had %0s of %0d parts full at the last normal launch",
           ready == parts ? "all" : $sformatf("%0d", ready), parts);
endtask

// ----------------------------------------------------------------------------
// Kill of a PERMUTE job after ms_sqrd has taken its next tile
// ----------------------------------------------------------------------------
// The job is killed while tile T is searched and tile T + 1 has its first
// part full. ms_sqrd fixed the part count of T + 1 when it took the tile, so
// all N of its parts must still be filled, and the jobs behind must run as
// if nothing had happened.
task automatic wait_taken(ms_tb_job job, int tag, int tile, int parts_from, int launch_from,
                          output bit seen);
  longint unsigned waited;
  for (waited = 0; waited < JOB_CYCLES
       && (tile_part_start(parts_from, tag, tile + 1) == 0
           || tile_launch_start(launch_from, tag, tile) == 0); waited++) begin
    @(posedge clk);
  end
  seen = tile_part_start(parts_from, tag, tile + 1) != 0
      && tile_launch_start(launch_from, tag, tile) != 0;
  tb_check(seen, $sformatf("%s: tile %0d was never taken while tile %0d was searched",
                           job.describe(), tile + 1, tile));
endtask

// The kill lands in the window when it falls after the first part of the
// next tile is full and the tile before it is launched, and before the next
// tile launches anything
function automatic bit kill_hit(string what, int tag, int tile, int parts_from, int launch_from,
                                longint unsigned killed);
  longint unsigned taken;
  longint unsigned searched;
  longint unsigned next;
  taken    = tile_part_start(parts_from, tag, tile + 1);
  searched = tile_launch_start(launch_from, tag, tile);
  next     = tile_launch_start(launch_from, tag, tile + 1);
  $display("permute_kill: %s in cycle %0d", what, killed);
  $display("permute_kill: tile %0d first part full in cycle %0d, first launch of tile %0d in %0d",
           tile + 1, taken, tile, searched);
  $display("permute_kill: first launch or marker of tile %0d in %0d", tile + 1, next);
  return killed != 0 && killed > taken && killed > searched && (next == 0 || killed < next);
endfunction

task automatic check_kill_parts(ms_tb_job job, int tag, int tile, int parts_from);
  int parts;
  parts = tile_part_count(parts_from, tag, tile + 1);
  $display("permute_kill: tile %0d of %s filled %0d decomposition parts", tile + 1,
           job.describe(), parts);
  tb_check(parts == job.layers(), $sformatf(
           "%s: tile %0d taken before the kill filled %0d parts, %0d expected", job.describe(),
           tile + 1, parts, job.layers()));
  // A later tile is taken whole, taken killed, or never sent
  for (int t = tile + 2; t < job.rb_count(); t++) begin
    parts = tile_part_count(parts_from, tag, t);
    tb_check(parts == -1 || parts == 1 || parts == job.layers(), $sformatf(
             "%s: tile %0d filled %0d parts, 1 or %0d expected", job.describe(), t, parts,
             job.layers()));
  end
endtask

task automatic test_permute_kill();
  ms_tb_job        read_kill   [$];
  ms_tb_job        abort_kill  [$];
  ms_tb_job        after       [$];
  ms_tb_job        jobs        [$];
  ms_tb_job        job;
  int              tile;
  int              tag;
  int              parts_from;
  int              launch_from;
  int              hits;
  longint unsigned beat;
  longint unsigned killed;
  bit              seen;

  if (!$value$plusargs("kill_tile=%d", tile)) tile = 1;
  select_jobs("read_kill", read_kill);
  select_jobs("abort_kill", abort_kill);
  select_jobs("after", after);
  tb_check(read_kill.size() == 1 && abort_kill.size() == 1 && after.size() == 4,
           "the case needs a read_kill and an abort_kill job and four after jobs");
  foreach (read_kill[i]) begin
    tb_check(read_kill[i].permute() && read_kill[i].err_beat.size() == 1
             && read_kill[i].rb_count() > tile + 1 && read_kill[i].ring == 0,
             "the read_kill job needs PERMUTE, one read error and more than kill_tile + 1 RBs");
  end
  foreach (abort_kill[i]) begin
    tb_check(abort_kill[i].permute() && abort_kill[i].rb_count() > tile + 1
             && abort_kill[i].ring == 0 && abort_kill[i].role == "abort_kill",
             "the abort_kill job needs PERMUTE and more than kill_tile + 1 RBs on ring 0");
    abort_kill[i].role = "abortable";
  end

  setup_rings();
  fork
    sw.service_loop();
  join_none
  hits = 0;

  // Read error on a y run of tile T + 1, held until the tile is taken
  job         = read_kill[0];
  tag         = int'(sb.records % MS_SLOTS);
  parts_from  = part_tiles.size();
  launch_from = launch_tiles.size();
  beat        = job.err_beat[0];
  memory.read_gate[beat] = 1'b1;
  port_r_error.delete(job.err_burst[0]);
  jobs = '{job, after[0], after[1]};
  sw.post(jobs, JOB_CYCLES);
  wait_taken(job, tag, tile, parts_from, launch_from, seen);
  @(negedge clk);
  memory.read_gate.delete(beat);
  wait_jobs(JOB_CYCLES);
  killed = port_r_error.exists(job.err_burst[0]) ? port_r_error[job.err_burst[0]] : 0;
  if (kill_hit("read error returned", tag, tile, parts_from, launch_from, killed)) hits++;
  else tb_fail($sformatf("%s: the read error missed the window", job.describe()));
  tb_check(status_of(job) == MS_ST_RD_ERR, $sformatf("%s: status %0d, READ_ERROR expected",
                                                     job.describe(), status_of(job)));
  check_kill_parts(job, tag, tile, parts_from);

  // Abort in the same window
  job         = abort_kill[0];
  tag         = int'(sb.records % MS_SLOTS);
  parts_from  = part_tiles.size();
  launch_from = launch_tiles.size();
  port_apb_write.delete(ctrl_reg(0));
  jobs = '{job};
  sw.post(jobs, JOB_CYCLES);
  wait_taken(job, tag, tile, parts_from, launch_from, seen);
  abort_ring(0);
  wait_status(MS_IRQ_ABORT_LSB + 0, EVENT_CYCLES, seen);
  tb_check(seen, "ABORT_DONE[0] never set");
  wait_jobs(JOB_CYCLES);
  killed = port_apb_write.exists(ctrl_reg(0)) ? port_apb_write[ctrl_reg(0)] : 0;
  if (kill_hit("abort written", tag, tile, parts_from, launch_from, killed)) hits++;
  else tb_fail($sformatf("%s: the abort missed the window", job.describe()));
  tb_check(status_of(job) == MS_ST_ABORTED, $sformatf("%s: status %0d, ABORTED expected",
                                                      job.describe(), status_of(job)));
  check_kill_parts(job, tag, tile, parts_from);

  sw.enable_ring(0);
  jobs = '{after[2], after[3]};
  sw.post(jobs, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);

  $display("permute_kill: %0d of 2 kills landed while tile %0d was searched and tile %0d taken",
           hits, tile, tile + 1);
  closing_checks(0);
endtask

// ----------------------------------------------------------------------------
// Back-to-back jobs of both modes, with the parts and launches of every tile
// ----------------------------------------------------------------------------
// Jobs start in posting order on one ring and take the slots in rotation, so
// the tiles must pass ms_sqrd and ms_rot in that order with the part count
// of the microarchitecture: N for a PERMUTE tile, one for a normal or EMPTY
// tile.
localparam int MIX_ROTATIONS = 3;

task automatic test_permute_mix();
  tb_tile_seen_t expected[$];
  tb_tile_seen_t tile;
  int            parts;
  int            wrong;
  int            start;
  bit            valid;

  tb_check(!tc.ring_used[1] && !tc.ring_used[2] && !tc.ring_used[3],
           "the case needs every job on ring 0");
  start = int'(sb.records);
  test_run();

  parts = 0;
  foreach (tc.jobs[k]) begin
    valid = !tc.jobs[k].spec_invalid(ITERATIVE);
    for (int t = 0; t < (valid ? tc.jobs[k].rb_count() : 1); t++) begin
      tile.info                             = '0;
      tile.info[MS_TINFO_TAG_LSB+:MS_TAG_W] = MS_TAG_W'((start + k) % MS_SLOTS);
      tile.info[MS_TINFO_TILE_LSB+:MS_RB_W] = MS_RB_W'(t);
      tile.info[MS_TINFO_PERMUTE]           = valid && tc.jobs[k].permute();
      tile.info[MS_TINFO_EMPTY]             = !valid;
      tile.count                            = valid ? tc.jobs[k].passes() : 1;
      tile.markers                          = valid ? 0 : 1;
      expected.push_back(tile);
      parts += tile.count;
    end
  end

  tb_check(part_tiles.size() == expected.size() && launch_tiles.size() == expected.size(),
           $sformatf("%0d tiles decomposed and %0d launched, the jobs hold %0d",
                     part_tiles.size(), launch_tiles.size(), expected.size()));
  wrong = 0;
  foreach (expected[i]) begin
    if (i < part_tiles.size()) begin
      if (!same_tile(part_tiles[i].info, expected[i].info)
          || part_tiles[i].info[MS_TINFO_PERMUTE] !== expected[i].info[MS_TINFO_PERMUTE]
          || part_tiles[i].info[MS_TINFO_EMPTY] !== expected[i].info[MS_TINFO_EMPTY]
          || part_tiles[i].count != expected[i].count) begin
        if (wrong++ < 5) begin
          $display("  tile %0d: parts %0d of record %h, expected %0d of %h", i,
                   part_tiles[i].count, part_tiles[i].info, expected[i].count,
                   expected[i].info);
        end
      end
    end
    if (i < launch_tiles.size()) begin
      if (!same_tile(launch_tiles[i].info, expected[i].info)
          || launch_tiles[i].count != (expected[i].markers != 0 ? 0 :
                                       expected[i].count * MS_TILE_VECTORS)
          || launch_tiles[i].markers != expected[i].markers) begin
        if (wrong++ < 5) begin
          $display("  tile %0d: %0d launches and %0d markers of record %h, expected %0d and %0d",
                   i, launch_tiles[i].count, launch_tiles[i].markers, launch_tiles[i].info,
                   expected[i].markers != 0 ? 0 : expected[i].count * MS_TILE_VECTORS,
                   expected[i].markers);
        end
      end
    end
  end
  $display("permute_mix: %0d tiles, %0d decomposition parts, %0.1f rotations of the %0d parts",
           expected.size(), parts, real'(parts) / real'(MS_DEC_PARTS), MS_DEC_PARTS);
  tb_check(wrong == 0, $sformatf("%0d tiles with the wrong parts or launches", wrong));
  tb_check(parts >= MIX_ROTATIONS * MS_DEC_PARTS, $sformatf(
           "the case fills %0d parts, fewer than %0d rotations", parts, MIX_ROTATIONS));
endtask
