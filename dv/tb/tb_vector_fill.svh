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

// ----------------------------------------------------------------------------
// Every tile's y reads returned from the last symbol's run to the first
// ----------------------------------------------------------------------------
task automatic test_reverse_fill();
  int run;
  int groups;
  int reversed;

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
  u_axi.reverse_runs = 1'b1;
  test_run();

  reversed = u_axi.reversed_groups(MS_SYMBOLS);
  fill_coverage.sample(reversed, 0);
  $display("reverse fill: %0d of %0d tiles had every run asked for and returned in reverse order",
           reversed, groups);
  tb_check(reversed > 0, "reverse fill: no tile had its runs returned in reverse order");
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
  ms_tb_job late[$];
  ms_tb_job good[$];

  select_jobs("late", late);
  select_jobs("good", good);
  tb_check(late.size() != 0 && late.size() == good.size(), $sformatf(
           "case: %0d jobs with a late read error and %0d good ones", late.size(), good.size()));
  setup_rings();
  fork
    sw.service_loop();
  join_none
  for (int i = 0; i < late.size() && i < good.size(); i++) late_run_error(late[i], good[i]);
  closing_checks(0);
endtask
