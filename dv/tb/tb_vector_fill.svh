// ============================================================================
// tb_vector_fill.svh : vector store filled run by run
// ============================================================================

localparam int FILL_LAUNCH_LEAD = 2 * MS_SUBCARRIERS;
localparam longint unsigned FILL_LAUNCH_CYCLES = 20_000;

covergroup cg_fill with function sample (int reversed, int late_error);
  cp_reversed: coverpoint reversed {bins tiles = {[1 : $]};}
  cp_late_error: coverpoint late_error {bins launching = {1};}
endgroup

cg_fill fill_coverage = new();

// Order in which the 14 runs of a tile landed, by the ports of its job
localparam int FILL_REVERSE = 0;
localparam int FILL_OTHER = 1;

covergroup cg_fill_order with function sample (int order, bit wide);
  cp_order: coverpoint order {bins reverse = {FILL_REVERSE}; bins other = {FILL_OTHER};}
  cp_wide: coverpoint wide {bins narrow = {1'b0}; bins wide = {1'b1};}
  x_order_wide: cross cp_order, cp_wide;
endgroup

cg_fill_order                     fill_order_coverage = new();

// ----------------------------------------------------------------------------
// Launches against the runs returned
// ----------------------------------------------------------------------------
// Tiles reach ms_rot in the order in which the memory saw their first y
// read, so the k-th tile record launched is the k-th group, and the two must
// name the same tile of the job. Every pass of a vector of symbol t must
// come after the last beat of run t went out.
bit                               fill_watch = 1'b0;
int                               fill_tile = -1;
logic            [MS_TINFO_W-1:0] fill_info;
longint unsigned                  fill_launches = 0;

always @(posedge clk) begin
  int              group;
  int              symbol;
  bit              landed;
  longint unsigned now;
  if (fill_watch && rst_n && `TB_LAUNCH_SCOPE.rot_vec_valid === 1'b1
      && `TB_LAUNCH_SCOPE.rot_vec_marker === 1'b0) begin
    if (fill_tile < 0 || `TB_LAUNCH_SCOPE.rot_vec_info !== fill_info) begin
      fill_tile++;
      fill_info = `TB_LAUNCH_SCOPE.rot_vec_info;
    end
    symbol = int'(`TB_LAUNCH_SCOPE.rot_vec_index) / MS_SUBCARRIERS;
    now = u_axi.cycle;
    group = fill_tile < u_axi.group_seq.size() ? u_axi.group_seq[fill_tile] : -1;
    landed = group >= 0 && u_axi.group_landed.exists(group) &&
        u_axi.group_landed[group].exists(symbol);
    fill_launches++;
    tb_check(group >= 0 && group % MS_MAX_RB == int'(fill_info[MS_TINFO_TILE_LSB+:MS_RB_W]),
             $sformatf(
             "tile record %h launched as tile %0d, whose first y read was group %0d",
             fill_info,
             fill_tile,
             group
             ));
    tb_check(landed && u_axi.group_landed[group][symbol] < now, $sformatf(
             "vector %0d of tile record %h launched in memory cycle %0d, its run %s",
             `TB_LAUNCH_SCOPE.rot_vec_index,
             fill_info,
             now,
             landed ? $sformatf(
                 "landed in cycle %0d", u_axi.group_landed[group][symbol]
             ) : "had not landed"
             ));
  end
end

// Tiles of a job whose y reads the memory returns in reverse run order
function automatic int fill_group(ms_tb_job job, int tile);
  return job.id * MS_MAX_RB + tile;
endfunction

// The memory tells runs apart by beat, so every run must start on a beat
// and share none with another run
function automatic bit runs_apart(ms_tb_job job);
  int run;
  run = 4 * MS_SUBCARRIERS * job.ports();
  return job.y_base() % 32 == 0 && job.y_pitch() % 32 == 0
         && (run % 32 == 0 || job.rb_count() == 1);
endfunction

// The y runs of every tile of the case, grouped by tile
function automatic int group_case_runs();
  int run;
  int groups;
  groups = 0;
  foreach (tc.jobs[i]) begin
    tb_check(runs_apart(tc.jobs[i]), $sformatf(
             "case: %s has y runs that share beats", tc.jobs[i].describe()));
    run = 4 * MS_SUBCARRIERS * tc.jobs[i].ports();
    for (int tile = 0; tile < tc.jobs[i].rb_count(); tile++) begin
      for (int t = 0; t < MS_SYMBOLS; t++) begin
        memory.add_run(
            fill_group(tc.jobs[i], tile), t,
            tc.jobs[i].y_base() + longint'(t) * tc.jobs[i].y_pitch() + longint'(run * tile),
            longint'(run));
      end
      groups++;
    end
  end
  return groups;
endfunction

// Every grouped tile whose 14 runs all landed, sampled once by its order.
// A tile is reversed when each run landed before the run of the symbol
// below it.
function automatic void sample_fill_orders(output int wide_tiles, output int wide_reversed);
  int job;
  bit whole;
  bit reversed;
  bit wide;
  wide_tiles    = 0;
  wide_reversed = 0;
  foreach (u_axi.group_landed[group]) begin
    whole    = u_axi.group_landed[group].size() == MS_SYMBOLS;
    reversed = whole;
    for (int t = 1; t < MS_SYMBOLS && whole; t++) begin
      if (!u_axi.group_landed[group].exists(t) || !u_axi.group_landed[group].exists(t - 1)) begin
        whole = 1'b0;
      end else if (u_axi.group_landed[group][t] >= u_axi.group_landed[group][t-1]) begin
        reversed = 1'b0;
      end
    end
    job = group / MS_MAX_RB;
    if (whole && job < tc.jobs.size()) begin
      wide = tc.jobs[job].ports() > DESC_OLD_PORTS;
      fill_order_coverage.sample(reversed ? FILL_REVERSE : FILL_OTHER, wide);
      if (wide) begin
        wide_tiles++;
        if (reversed) wide_reversed++;
      end
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Every tile's y reads returned from the last symbol's run to the first
// ----------------------------------------------------------------------------
task automatic test_reverse_fill();
  int groups;
  int reversed;
  int wide_tiles;
  int wide_reversed;

  groups             = group_case_runs();
  u_axi.reverse_runs = 1'b1;
  fill_watch         = 1'b1;
  test_run();
  fill_watch = 1'b0;

  reversed   = u_axi.reversed_groups(MS_SYMBOLS);
  fill_coverage.sample(reversed, 0);
  sample_fill_orders(wide_tiles, wide_reversed);
  $display("reverse fill: %0d of %0d tiles had every run asked for and returned in reverse order",
           reversed, groups);
  $display(
      "reverse fill: %0d tiles of more than 8 ports landed whole, %0d of them in reverse order",
      wide_tiles, wide_reversed);
  tb_check(reversed > 0, "reverse fill: no tile had its runs returned in reverse order");
  if ($test$plusargs("wide_tiles")) begin
    tb_check(wide_reversed > 0,
             "reverse fill: no tile of more than 8 ports landed in reverse order");
  end
  $display("reverse fill: %0d vector launches of %0d tiles checked against the runs returned",
           fill_launches, fill_tile + 1);
  tb_check(fill_tile + 1 == groups && fill_launches != 0, $sformatf(
           "reverse fill: %0d tiles launched, %0d launches checked, the case has %0d tiles",
           fill_tile + 1,
           fill_launches,
           groups
           ));
endtask

// ----------------------------------------------------------------------------
// A read error on a late run while the tile's earlier symbols launch, then
// a good job
// ----------------------------------------------------------------------------
task automatic late_run_error(ms_tb_job job, ms_tb_job good);
  ms_tb_job        single   [$];
  longint unsigned launched;
  longint unsigned waited;
  longint unsigned wanted;
  bit              seen;

  launched = vector_launches;
  wanted = launched + longint'(MS_TILE_VECTORS * job.err_tile()) + FILL_LAUNCH_LEAD;
  memory.read_gate[job.err_beat[0]] = 1'b1;
  port_ar.delete(job.err_burst[0]);
  single = {job};
  sw.post(single, JOB_CYCLES);
  wait_port(port_ar, job.err_burst[0], "read burst with an error", seen);

  for (waited = 0; vector_launches < wanted && waited < FILL_LAUNCH_CYCLES; waited++) begin
    @(posedge clk);
  end
  $display("[%0t] %s: %0d vectors launched while the run of symbol %0d was held", $time,
           job.describe(), vector_launches - launched, job.err_symbol());
  tb_check(vector_launches >= wanted, $sformatf(
           "%s: %0d vectors launched in %0d cycles while a later run was held, %0d expected",
           job.describe(),
           vector_launches - launched,
           FILL_LAUNCH_CYCLES,
           wanted - launched
           ));
  tb_check(!port_r_last.exists(job.err_burst[0]), $sformatf(
           "%s: the held burst returned", job.describe()));
  fill_coverage.sample(0, vector_launches >= wanted);

  memory.read_gate.delete(job.err_beat[0]);
  wait_jobs(JOB_CYCLES);
  tb_check(status_of(job) == MS_ST_RD_ERR, $sformatf(
           "%s: status %s after a read error on a late run",
           job.describe(),
           ms_tb_scoreboard::status_name(
               status_of(job)
           )
           ));

  single = {good};
  sw.post(single, JOB_CYCLES);
  wait_jobs(JOB_CYCLES);
  tb_check(status_of(good) == MS_ST_OK, $sformatf(
           "%s after a read error on a late run: status %s",
           good.describe(),
           ms_tb_scoreboard::status_name(
               status_of(good)
           )
           ));
endtask

task automatic test_late_run_error();
  ms_tb_job late          [$];
  ms_tb_job good          [$];
  int       groups;
  int       wide_tiles;
  int       wide_reversed;

  select_jobs("late", late);
  select_jobs("good", good);
  tb_check(late.size() != 0 && late.size() == good.size(), $sformatf(
           "case: %0d jobs with a late read error and %0d good ones", late.size(), good.size()));
  groups           = group_case_runs();
  u_axi.track_runs = 1'b1;
  fill_watch       = 1'b1;
  setup_rings();
  fork
    sw.service_loop();
  join_none
  for (int i = 0; i < late.size() && i < good.size(); i++) late_run_error(late[i], good[i]);
  fill_watch = 1'b0;
  sample_fill_orders(wide_tiles, wide_reversed);
  $display("late run error: %0d tiles of more than 8 ports landed whole", wide_tiles);
  if ($test$plusargs("wide_tiles")) begin
    tb_check(wide_tiles > 0, "late run error: no tile of more than 8 ports landed whole");
  end

  $display("late run error: %0d vector launches of %0d tiles checked against the runs returned",
           fill_launches, fill_tile + 1);
  tb_check(fill_launches != 0 && fill_tile + 1 <= groups, $sformatf(
           "late run error: %0d launches checked in %0d tiles, the case has %0d tiles",
           fill_launches,
           fill_tile + 1,
           groups
           ));
  closing_checks(0);
endtask
