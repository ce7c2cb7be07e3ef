// ============================================================================
// tb.sv : top-level testbench of both builds
// ============================================================================

// MS_TB_ITERATIVE selects the iterative build, its streams and decoder model

// The one internal net the testbench observes: vector launches of ms_rot.
// A netlist has no u_top, so its testbench defines the scope itself.
`ifndef TB_LAUNCH_SCOPE
`define TB_LAUNCH_SCOPE tb.dut.u_top
`endif

module tb;

  import ms_tb_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int VECTOR_INTERVAL = MS_VECTOR_CYCLES;
`ifdef MS_TB_ITERATIVE
  localparam bit ITERATIVE = 1'b1;
`else
  localparam bit ITERATIVE = 1'b0;
`endif

  // --------------------------------------------------------------------------
  // Clock, reset and ports
  // --------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n;

  logic [  4:0] axi_awid;
  logic [ 39:0] axi_awaddr;
  logic [  7:0] axi_awlen;
  logic [  2:0] axi_awsize;
  logic [  1:0] axi_awburst;
  logic [  3:0] axi_awcache;
  logic [  2:0] axi_awprot;
  logic         axi_awvalid;
  logic         axi_awready;
  logic [255:0] axi_wdata;
  logic [ 31:0] axi_wstrb;
  logic         axi_wlast;
  logic         axi_wvalid;
  logic         axi_wready;
  logic [  4:0] axi_bid;
  logic [  1:0] axi_bresp;
  logic         axi_bvalid;
  logic         axi_bready;
  logic [  4:0] axi_arid;
  logic [ 39:0] axi_araddr;
  logic [  7:0] axi_arlen;
  logic [  2:0] axi_arsize;
  logic [  1:0] axi_arburst;
  logic [  3:0] axi_arcache;
  logic [  2:0] axi_arprot;
  logic         axi_arvalid;
  logic         axi_arready;
  logic [  4:0] axi_rid;
  logic [255:0] axi_rdata;
  logic [  1:0] axi_rresp;
  logic         axi_rlast;
  logic         axi_rvalid;
  logic         axi_rready;

  logic         apri_tvalid;
  logic         apri_tready;
  logic [ 63:0] apri_tdata;
  logic         apri_tlast;
  logic         extr_tvalid;
  logic         extr_tready;
  logic [ 63:0] extr_tdata;
  logic         extr_tlast;

  always #1 clk = ~clk;

  ms_tb_cpu_if cpu (.clk(clk));

`ifdef MS_TB_ITERATIVE
  ms_top_iterative dut (
`else
  ms_top_uplink dut (
`endif
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (cpu.psel),
      .apb_penable(cpu.penable),
      .apb_pwrite (cpu.pwrite),
      .apb_paddr  (cpu.paddr),
      .apb_pwdata (cpu.pwdata),
      .apb_pstrb  (cpu.pstrb),
      .apb_pprot  (cpu.pprot),
      .apb_prdata (cpu.prdata),
      .apb_pready (cpu.pready),
      .apb_pslverr(cpu.pslverr),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
`ifdef MS_TB_ITERATIVE
      .apri_tvalid(apri_tvalid),
      .apri_tready(apri_tready),
      .apri_tdata (apri_tdata),
      .apri_tlast (apri_tlast),
      .extr_tvalid(extr_tvalid),
      .extr_tready(extr_tready),
      .extr_tdata (extr_tdata),
      .extr_tlast (extr_tlast),
`endif
      .irq        (cpu.irq)
  );

`ifdef MS_TB_ITERATIVE
  ms_tb_decoder u_decoder (
      .clk        (clk),
      .rst_n      (rst_n),
      .apri_tvalid(apri_tvalid),
      .apri_tready(apri_tready),
      .apri_tdata (apri_tdata),
      .apri_tlast (apri_tlast),
      .extr_tvalid(extr_tvalid),
      .extr_tready(extr_tready),
      .extr_tdata (extr_tdata),
      .extr_tlast (extr_tlast)
  );
`else
  assign apri_tready = 1'b0;
  assign extr_tvalid = 1'b0;
  assign extr_tdata  = '0;
  assign extr_tlast  = 1'b0;
  assign apri_tvalid = 1'b0;
  assign apri_tdata  = '0;
  assign apri_tlast  = 1'b0;
  assign extr_tready = 1'b0;
`endif

  ms_tb_axi_mem u_axi (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  ms_tb_memory     memory;
  ms_tb_apb        apb;
  ms_tb_software   sw;
  ms_tb_scoreboard sb;
  ms_tb_case       tc;
  ms_tb_iter_scoreboard isb;
  ms_tb_frames     frames;

  string           test_name;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles;

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    wait (cycle >= watchdog_cycles);
    tb_errors++;
    $error("watchdog: %0d cycles elapsed", watchdog_cycles);
    $display("TEST FAILED");
    $fatal(1, "watchdog");
  end

  // --------------------------------------------------------------------------
  // Ports around reset
  // --------------------------------------------------------------------------
  // The first edge under reset is skipped: a block that starts from a random
  // state clears its registers on that edge.
  int reset_edges = 0;
  int release_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges   <= reset_edges + 1;
      release_edges <= 0;
    end else begin
      reset_edges <= 0;
      if (release_edges < 7) release_edges <= release_edges + 1;
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edges >= 1 |->
    !(cpu.pready || axi_awvalid || axi_wvalid || axi_bready || axi_arvalid || axi_rready || cpu.irq))
  else tb_fail("outputs active while rst_n is low");

  a_quiet_at_release :
  assert property (@(posedge clk) rst_n && release_edges <= 1 |->
    !(cpu.pready || axi_awvalid || axi_wvalid || axi_bready || axi_arvalid || axi_rready
      || cpu.irq))
  else tb_fail("outputs active before the synchronized release");

  a_streams_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n && reset_edges >= 1) || (rst_n && release_edges <= 1)
    |-> !(apri_tready || extr_tvalid))
  else tb_fail("a stream port active in reset or before the synchronized release");

  a_rready_high :
  assert property (@(posedge clk) rst_n && release_edges >= 3 |-> axi_rready)
  else tb_fail("axi_rready low out of reset");

  // --------------------------------------------------------------------------
  // Launch monitor
  // --------------------------------------------------------------------------
  // Only the last pass of a vector counts as its launch, and the interval
  // allowed before it is 4 cycles per pass. With launch_from_tile set, the
  // count starts at the first launch of a later tile.
  bit              launch_watch = 1'b0;
  int              launch_interval = VECTOR_INTERVAL;
  int              launch_from_tile = 0;
  longint unsigned launch_last = 0;
  longint unsigned launch_first = 0;
  longint unsigned launch_count = 0;
  longint unsigned launch_over = 0;
  longint unsigned launch_max = 0;
  int              launch_passes_min = 0;
  int              launch_passes_max = 0;
  longint unsigned launch_pass_steps = 0;

  always @(posedge clk) begin
    int passes;
    int tile;
    if (rst_n && launch_watch && `TB_LAUNCH_SCOPE.rot_vec_valid === 1'b1
        && `TB_LAUNCH_SCOPE.rot_vec_marker === 1'b0) begin
      passes = int'(`TB_LAUNCH_SCOPE.rot_vec_pass) + 1;
      tile   = int'(`TB_LAUNCH_SCOPE.rot_vec_info[MS_TINFO_TILE_LSB+:MS_RB_W]);
      if (`TB_LAUNCH_SCOPE.rot_vec_pass_last !== 1'b1) begin
        if (launch_count != 0) launch_pass_steps++;
      end else if (launch_count != 0 || tile >= launch_from_tile) begin
        if (launch_count == 0) begin
          launch_first      = cycle;
          launch_passes_min = passes;
          launch_passes_max = passes;
        end else begin
          if (cycle - launch_last > launch_max) launch_max = cycle - launch_last;
          if (cycle - launch_last > launch_interval * passes) begin
            launch_over++;
            if (launch_over <= 5) begin
              $display("[%0t] launch interval of %0d cycles after vector %0d", $time,
                       cycle - launch_last, launch_count);
            end
          end
          if (passes < launch_passes_min) launch_passes_min = passes;
          if (passes > launch_passes_max) launch_passes_max = passes;
        end
        launch_last = cycle;
        launch_count++;
      end
    end
  end

  // Every vector launched, whatever the watch
  longint unsigned vector_launches = 0;

  always @(posedge clk) begin
    if (rst_n && `TB_LAUNCH_SCOPE.rot_vec_valid === 1'b1 && `TB_LAUNCH_SCOPE.rot_vec_marker === 1'b0
        && `TB_LAUNCH_SCOPE.rot_vec_pass_last === 1'b1) begin
      vector_launches++;
    end
  end

  // The passes of a PERMUTE vector follow each other every 4 cycles with one
  // tile record and vector index, and a marker or a new vector never cuts
  // them. A normal vector and a marker are pass 0 and the last pass.
  bit                      pass_open = 1'b0;
  longint unsigned         pass_cycle;
  int                      pass_number;
  logic [  MS_TINFO_W-1:0] pass_info;
  logic [MS_VEC_IDX_W-1:0] pass_vector;

  always @(posedge clk) begin
    int number;
    bit last;
    bit single;
    if (!rst_n) begin
      pass_open = 1'b0;
    end else if (`TB_LAUNCH_SCOPE.rot_vec_valid === 1'b1) begin
      number = int'(`TB_LAUNCH_SCOPE.rot_vec_pass);
      last   = `TB_LAUNCH_SCOPE.rot_vec_pass_last === 1'b1;
      single = `TB_LAUNCH_SCOPE.rot_vec_marker === 1'b1
               || `TB_LAUNCH_SCOPE.rot_vec_info[MS_TINFO_PERMUTE] === 1'b0;
      if (pass_open) begin
        tb_check(`TB_LAUNCH_SCOPE.rot_vec_marker === 1'b0 && number == pass_number + 1
                 && cycle - pass_cycle == VECTOR_INTERVAL
                 && `TB_LAUNCH_SCOPE.rot_vec_info === pass_info
                 && `TB_LAUNCH_SCOPE.rot_vec_index === pass_vector, $sformatf(
                 {"launch of pass %0d (marker %b, record %h, vector %0d) %0d cycles after ",
                  "pass %0d of record %h vector %0d"},
                 number, `TB_LAUNCH_SCOPE.rot_vec_marker, `TB_LAUNCH_SCOPE.rot_vec_info,
                 `TB_LAUNCH_SCOPE.rot_vec_index, cycle - pass_cycle, pass_number, pass_info,
                 pass_vector));
      end else begin
        tb_check(number == 0, $sformatf("launch of pass %0d (record %h, vector %0d) opens a vector",
                                        number, `TB_LAUNCH_SCOPE.rot_vec_info,
                                        `TB_LAUNCH_SCOPE.rot_vec_index));
      end
      if (single) begin
        tb_check(number == 0 && last, $sformatf(
                 "normal vector or marker launched as pass %0d, last pass %b (record %h)", number,
                 last, `TB_LAUNCH_SCOPE.rot_vec_info));
      end
      pass_open   = !last;
      pass_cycle  = cycle;
      pass_number = number;
      pass_info   = `TB_LAUNCH_SCOPE.rot_vec_info;
      pass_vector = `TB_LAUNCH_SCOPE.rot_vec_index;
    end
  end

  // --------------------------------------------------------------------------
  // Job coverage, one sample per completion record
  // --------------------------------------------------------------------------
  covergroup cg_job with function sample (
      int n, int m, int modulation, int leaves, int status, int ring, int rb_count, bit permute
  );
    cp_n: coverpoint n {bins layers[] = {[1 : 4]};}
    cp_m: coverpoint m {bins ports[] = {[1 : 8]};}
    cp_modulation: coverpoint modulation {bins codes[] = {[0 : 3]};}
    cp_leaves: coverpoint leaves {
      bins one = {1}; bins few = {[2 : 15]}; bins many = {[16 : 63]}; bins full = {64};
    }
    cp_status: coverpoint status {
      bins ok = {MS_ST_OK};
      bins invalid = {MS_ST_INVALID};
      bins aborted = {MS_ST_ABORTED};
      bins read_error = {MS_ST_RD_ERR};
      bins write_error = {MS_ST_WR_ERR};
    }
    cp_ring: coverpoint ring {bins rings[] = {[0 : 3]};}
    cp_rb_count: coverpoint rb_count {
      bins single = {1}; bins several = {[2 : 23]}; bins acceptance = {[24 : 273]};
    }
    cp_permute: coverpoint permute;
    x_n_m: cross cp_n, cp_m;
    x_n_modulation: cross cp_n, cp_modulation;
    x_modulation_leaves: cross cp_modulation, cp_leaves;
    x_permute_n: cross cp_permute, cp_n;
    x_permute_modulation: cross cp_permute, cp_modulation;
  endgroup

  cg_job job_coverage = new();

  // Jobs of 9 to 16 ports that completed OK
  covergroup cg_wide_job with function sample (int n, int m, int modulation);
    cp_n: coverpoint n {bins layers[] = {[1 : 4]};}
    cp_m: coverpoint m {bins ports[] = {[9 : 16]};}
    cp_modulation: coverpoint modulation {bins codes[] = {[0 : 3]};}
  endgroup

  cg_wide_job wide_job_coverage = new();

  // Jobs of 5 to 8 layers that completed OK
  covergroup cg_joined_job with function sample (int n, int m, int modulation, int leaves);
    cp_n: coverpoint n {bins layers[] = {[5 : 8]};}
    cp_m: coverpoint m {bins ports[] = {[5 : 16]};}
    cp_modulation: coverpoint modulation {bins codes[] = {[0 : 3]};}
    cp_leaves: coverpoint leaves {
      bins one = {1}; bins few = {[2 : 15]}; bins many = {[16 : 63]}; bins full = {64};
    }
    x_n_modulation: cross cp_n, cp_modulation;
  endgroup

  cg_joined_job joined_job_coverage = new();

  always @(posedge clk) begin
    ms_tb_job job;
    int       status;
    if (sb != null) begin
      while (sb.sampled.size() != 0) begin
        job    = sb.sampled.pop_front();
        status = int'(job.record[MS_C_STATUS_LSB+:8]);
        job_coverage.sample(job.layers(), job.ports(), job.modulation(), job.leaves(), status,
                            job.ring, job.rb_count(), job.permute());
        if (status == MS_ST_OK && job.ports() > 8) begin
          wide_job_coverage.sample(job.layers(), job.ports(), job.modulation());
        end
        if (status == MS_ST_OK && job.layers() > MS_HALF_LAYERS) begin
          joined_job_coverage.sample(job.layers(), job.ports(), job.modulation(), job.leaves());
        end
`ifdef MS_TB_ITERATIVE
        sample_iter_ports(job);
`endif
      end
    end
  end

  // --------------------------------------------------------------------------
  // Common steps
  // --------------------------------------------------------------------------
  // rst_n rises together with the setup phase of a read of ID, so the access
  // starts in the first cycle after reset
  task automatic release_reset();
    bit [31:0] value;
    apb.allow_waits = 1'b1;
    fork
      begin
        @(negedge clk);
        rst_n = 1'b1;
      end
      apb.read(MS_REG_ID, value);
    join
    apb.allow_waits = 1'b0;
    tb_check(value == MS_ID_VALUE, $sformatf("ID read in the first cycle after reset is %08h", value
             ));
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic setup_rings();
    sw.enable_interrupts();
    for (int r = 0; r < MS_RINGS; r++) begin
      if (tc.ring_used[r]) begin
        sw.setup_ring(r, tc.ring_base[r], tc.ring_size[r], tc.ring_cmpl[r], tc.ring_weight[r]);
      end
    end
  endtask

  function automatic void select_jobs(string role, ref ms_tb_job jobs[$]);
    jobs.delete();
    foreach (tc.jobs[i]) begin
      if (role == "" || tc.jobs[i].role == role) jobs.push_back(tc.jobs[i]);
    end
  endfunction

  task automatic wait_jobs(longint unsigned limit);
    bit idle;
    sw.wait_idle(limit, idle);
    tb_check(idle, $sformatf("%0d jobs still waiting after %0d cycles", sw.pending(), limit));
  endtask

  task automatic wait_status(int bit_index, longint unsigned limit, output bit seen);
    longint unsigned waited;
    waited = 0;
    while (!sw.status_seen[bit_index] && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    seen = sw.status_seen[bit_index];
  endtask

  task automatic read_ring(int ring, bit [5:0] offset, output bit [31:0] value);
    apb.read(ms_tb_software::ring_reg(ring, offset), value);
  endtask

  // --------------------------------------------------------------------------
  // End of test checks
  // --------------------------------------------------------------------------
  task automatic check_rings_idle();
    bit [31:0] value;
    for (int r = 0; r < MS_RINGS; r++) begin
      if (sw.configured[r]) begin
        read_ring(r, MS_RR_FETCH, value);
        tb_check(value[15:0] == sw.prod[r][15:0], $sformatf(
                 "ring %0d FETCH %0d at the end, PROD %0d", r, value[15:0], sw.prod[r]));
        read_ring(r, MS_RR_DONE, value);
        tb_check(value[15:0] == sw.done[r][15:0], $sformatf(
                 "ring %0d DONE %0d at the end, software saw %0d", r, value[15:0], sw.done[r]));
        read_ring(r, MS_RR_STATUS, value);
        tb_check(value[MS_RS_BUSY] == 1'b0 && value[MS_RS_ABORTING] == 1'b0, $sformatf(
                 "ring %0d STATUS %08h at the end", r, value));
      end
    end
  endtask

  // A job dropped by reset owes nothing, because the reset also cleared the
  // log. An aborted job owes the errors of the bursts that still returned one.
  function automatic bit read_error_owed(ms_tb_job job);
    if (job.state == JOB_ABANDONED || job.err_beat.size() == 0) return 1'b0;
    if (job.model_status != MS_ST_RD_ERR) return 1'b0;
    if (job.state inside {JOB_RECORDED, JOB_DONE}
        && job.record[MS_C_STATUS_LSB+:8] == MS_ST_ABORTED) begin
      return memory.error_seen.exists(job.err_beat[0]);
    end
    return 1'b1;
  endfunction

  function automatic bit write_error_owed(ms_tb_job job, output longint unsigned addr);
    int burst;
    addr = 0;
    if (!(job.state inside {JOB_RECORDED, JOB_DONE}) || job.werr_beat.size() == 0) return 1'b0;
    case (int'(job.record[MS_C_STATUS_LSB+:8]))
      MS_ST_WR_ERR: begin
        addr = {job.record[MS_C_ERR_HI_LSB+:8], job.record[MS_C_ERR_LO_LSB+:32]};
        return 1'b1;
      end
      MS_ST_ABORTED: begin
        burst = memory.write_error_burst(job.werr_beat[0]);
        if (burst >= 0) addr = memory.werr_addr[burst];
        return burst >= 0;
      end
      default: return 1'b0;
    endcase
  endfunction

  // Errors the case injected must be in the log, and nothing else. Errors
  // that the sequence injected itself come in as extra_errors. The log keeps
  // only the first of errors that meet before software reads it, so a test
  // whose errors may meet sets error_log_merged, and an error that is not
  // the first of an entry must then be counted behind another.
  bit error_log_merged = 1'b0;

  task automatic check_error_log(int extra_errors);
    int              expected;
    int              logged;
    int              hidden;
    int              behind;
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
        if (!found && error_log_merged) begin
          hidden++;
        end else begin
          tb_check(found, $sformatf(
                   "%s: its read error is not in the error log", tc.jobs[i].describe()));
        end
      end
    end
    foreach (tc.jobs[i]) begin
      if (write_error_owed(tc.jobs[i], burst_addr)) begin
        expected++;
        found = 1'b0;
        foreach (sw.err_addr_seen[k]) begin
          if (sw.err_addr_seen[k] == burst_addr
              && sw.err_info_seen[k][2:0] == MS_ERR_WRITE
              && int'(sw.err_info_seen[k][5:4]) == tc.jobs[i].ring
              && int'(sw.err_info_seen[k][7:6]) == tc.jobs[i].slot) begin
            found = 1'b1;
          end
        end
        if (!found && error_log_merged) begin
          hidden++;
        end else begin
          tb_check(found, $sformatf(
                   "%s: its write error is not in the error log", tc.jobs[i].describe()));
        end
      end
    end
    logged = 0;
    foreach (sw.err_info_seen[k]) logged += int'(sw.err_info_seen[k][31:16]);
    if (error_log_merged) begin
      behind = logged - sw.err_info_seen.size();
      tb_check(hidden <= behind, $sformatf(
               "%0d injected errors are not in the error log, %0d were counted behind others",
               hidden, behind));
    end
    tb_check(logged == expected, $sformatf(
             "error log counted %0d errors, %0d expected", logged, expected));
    tb_check(sw.status_seen[MS_IRQ_ERROR] == (expected != 0), $sformatf(
             "ERROR interrupt seen %0d with %0d errors", sw.status_seen[MS_IRQ_ERROR], expected));
  endtask

  task automatic check_interrupts_quiet();
    bit [31:0] value;
    sw.service();
    apb.read(MS_REG_IRQ_STATUS, value);
    tb_check(value == 0, $sformatf("IRQ_STATUS %08h after every event was cleared", value));
    tb_check(cpu.irq === 1'b0, "irq high with IRQ_STATUS clear");
    for (int r = 0; r < MS_RINGS; r++) begin
      tb_check(!sw.status_seen[MS_IRQ_DONE_LSB+r] || sw.irq_jobs[r] != 0, $sformatf(
               "DONE[%0d] was set, but no job of ring %0d asked for it", r, r));
    end
  endtask

  task automatic finish_test();
    repeat (200) @(posedge clk);
    if (isb != null) isb.final_check();
    else sb.final_check();
    $display("axi: %0d read beats, %0d write beats, %0d reads in flight at most",
             memory.read_beats, memory.write_beats, u_axi.rd_outstanding_max);
    $display("job coverage %0.1f%%", job_coverage.get_coverage());
    $display("%s: %0d checks, %0d errors, %0d cycles", test_name, tb_checks, tb_errors, cycle);
    if (tb_errors == 0 && tb_checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  `include "tb_tests.svh"
  `include "tb_exokay.svh"
  `include "tb_permute.svh"
  `include "tb_descriptor.svh"
  `include "tb_log_clear.svh"
  `include "tb_vector_fill.svh"
  `include "tb_layers.svh"
`ifdef MS_TB_ITERATIVE
  `include "tb_iter_tests.svh"
  `include "tb_iter_random.svh"
  `include "tb_torn_runs.svh"
  `include "tb_iter_wide.svh"
`endif

  initial begin
    string root;
    string definition;
    string python;
    int    case_seed;

    // rst_n falls before the first clock edge, so every asynchronous reset
    // sees an edge whatever state the block started in
    rst_n = 1'b1;
    apb   = new(cpu);
    apb.idle();
    memory    = new();
    u_axi.mem = memory;
    sw        = new(apb, memory, cpu);
    tc        = new();
    if (ITERATIVE) begin
      frames = new();
      isb    = new(memory, sw, frames);
      sb     = isb;
`ifdef MS_TB_ITERATIVE
      u_decoder.frames = frames;
`endif
    end else begin
      sb = new(memory, sw, 1'b0);
    end
    ms_model_mem_reset();
    ms_model_set_build(int'(ITERATIVE));

    // The model's descriptor check takes the limits of this build
    if (ms_model_set_job_limits(MS_JOB_MAX_LAYERS, MS_JOB_MAX_PORTS) == 0) begin
      tb_fail($sformatf("the model refuses the limits of %0d layers and %0d ports",
                        MS_JOB_MAX_LAYERS, MS_JOB_MAX_PORTS));
    end
    $display("tb: descriptor check limits MS_JOB_MAX_LAYERS %0d, MS_JOB_MAX_PORTS %0d",
             MS_JOB_MAX_LAYERS, MS_JOB_MAX_PORTS);

    $display("tb: start");
    if (!$value$plusargs("test=%s", test_name)) test_name = "run";
    if (!$value$plusargs("root=%s", root)) root = "../../../..";
    if (!$value$plusargs("python=%s", python)) python = "python3";
    if (!$value$plusargs("case_seed=%d", case_seed)) case_seed = 1;
    void'($value$plusargs("report_limit=%d", sb.report_limit));

    if ($value$plusargs("case=%s", definition)) begin
      if (!tc.make(
              {
                python, " ", root, "/dv/py/gen_case.py"
              },
              {
                root, "/dv/tests/cases/", definition, ".json"
              },
              case_seed,
              "case"
          )) begin
        finish_test();
      end
      void'(tc.load("case", memory));
    end

    #0.5 rst_n = 1'b0;
    fork
      if (isb != null) isb.run();
      else sb.run();
    join_none

    apply_reset(RESET_CYCLES);
    release_reset();
    repeat (4) @(posedge clk);

    case (test_name)
      "run":                test_run();
      "throughput":         test_throughput();
      "apb":                test_apb();
      "reset":              test_reset();
      "fetch_error":        test_fetch_error();
      "abort":              test_abort();
      "cmpl_error":         test_cmpl_error();
      "cmpl_last":          test_cmpl_last();
      "fence":              test_fence();
      "stats":              test_stats();
      "err_clear":          test_err_clear();
      "wrr_change":         test_wrr_change();
      "apb_reset":          test_apb_reset();
      "backpressure":       test_backpressure();
      "concurrent":         test_concurrent();
      "read_hold":          test_read_hold();
      "races":              test_races();
      "wrr":                test_wrr();
      "reset_points":       test_reset_points();
      "exokay":             test_exokay();
      "permute_throughput": test_permute_throughput();
      "permute_switch":     test_permute_switch();
      "permute_kill":       test_permute_kill();
      "permute_mix":        test_permute_mix();
      "validity":           test_validity();
      "log_clear":          test_log_clear();
      "reverse_fill":       test_reverse_fill();
      "late_run_error":     test_late_run_error();
      "layer_switch":       test_layer_switch();
      "layer_validity":     test_layer_validity();
`ifdef MS_TB_ITERATIVE
      "torn_runs":          iter_torn_runs();
      default:              iter_test(test_name);
`else
      default:              tb_fail($sformatf("unknown test %s", test_name));
`endif
    endcase
    finish_test();
  end

endmodule
