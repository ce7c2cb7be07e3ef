// ============================================================================
// ms_tb_axi_mem.sv : AXI4 slave memory with latency, reordering and errors
// ============================================================================

module ms_tb_axi_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  4:0] axi_awid,
    input  logic [ 39:0] axi_awaddr,
    input  logic [  7:0] axi_awlen,
    input  logic [  2:0] axi_awsize,
    input  logic [  1:0] axi_awburst,
    input  logic [  3:0] axi_awcache,
    input  logic [  2:0] axi_awprot,
    input  logic         axi_awvalid,
    output logic         axi_awready,
    input  logic [255:0] axi_wdata,
    input  logic [ 31:0] axi_wstrb,
    input  logic         axi_wlast,
    input  logic         axi_wvalid,
    output logic         axi_wready,
    output logic [  4:0] axi_bid,
    output logic [  1:0] axi_bresp,
    output logic         axi_bvalid,
    input  logic         axi_bready,
    input  logic [  4:0] axi_arid,
    input  logic [ 39:0] axi_araddr,
    input  logic [  7:0] axi_arlen,
    input  logic [  2:0] axi_arsize,
    input  logic [  1:0] axi_arburst,
    input  logic [  3:0] axi_arcache,
    input  logic [  2:0] axi_arprot,
    input  logic         axi_arvalid,
    output logic         axi_arready,
    output logic [  4:0] axi_rid,
    output logic [255:0] axi_rdata,
    output logic [  1:0] axi_rresp,
    output logic         axi_rlast,
    output logic         axi_rvalid,
    input  logic         axi_rready
);

  import ms_tb_pkg::*;

  localparam int IDS = MS_READ_TAGS;
  localparam int BEAT = 32;
  localparam int PAGE = 4096;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;

  localparam int HOLD_AW = 0;
  localparam int HOLD_W = 1;
  localparam int HOLD_B = 2;
  localparam int HOLD_AR = 3;
  localparam int HOLD_R = 4;
  localparam int HOLDS = 5;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  ms_tb_memory mem;

  int          fixed_latency;
  int          latency_min;
  int          latency_max;
  int          ar_ready_percent;
  int          aw_ready_percent;
  int          w_ready_percent;
  int          r_valid_percent;
  int          b_valid_percent;
  int          b_delay_max;
  bit          interleave;
  int          hold_max         [HOLDS];
  int          hold_gap_max;
  bit          gate_first;
  bit          reverse_runs;
  bit          track_runs;
  int          reverse_wait;

  initial begin
    if (!$value$plusargs("axi_latency=%d", fixed_latency)) fixed_latency = 0;
    if (!$value$plusargs("axi_latency_min=%d", latency_min)) latency_min = 1;
    if (!$value$plusargs("axi_latency_max=%d", latency_max)) latency_max = 60;
    if (!$value$plusargs("axi_ar_ready=%d", ar_ready_percent)) ar_ready_percent = 80;
    if (!$value$plusargs("axi_aw_ready=%d", aw_ready_percent)) aw_ready_percent = 70;
    if (!$value$plusargs("axi_w_ready=%d", w_ready_percent)) w_ready_percent = 75;
    if (!$value$plusargs("axi_r_valid=%d", r_valid_percent)) r_valid_percent = 90;
    if (!$value$plusargs("axi_b_valid=%d", b_valid_percent)) b_valid_percent = 70;
    if (!$value$plusargs("axi_b_delay=%d", b_delay_max)) b_delay_max = 20;
    if (!$value$plusargs("axi_interleave=%d", interleave)) interleave = 1'b1;
    if (!$value$plusargs("axi_aw_hold=%d", hold_max[HOLD_AW])) hold_max[HOLD_AW] = 0;
    if (!$value$plusargs("axi_w_hold=%d", hold_max[HOLD_W])) hold_max[HOLD_W] = 0;
    if (!$value$plusargs("axi_b_hold=%d", hold_max[HOLD_B])) hold_max[HOLD_B] = 0;
    if (!$value$plusargs("axi_ar_hold=%d", hold_max[HOLD_AR])) hold_max[HOLD_AR] = 0;
    if (!$value$plusargs("axi_r_hold=%d", hold_max[HOLD_R])) hold_max[HOLD_R] = 0;
    if (!$value$plusargs("axi_hold_gap=%d", hold_gap_max)) hold_gap_max = 4000;
    if (!$value$plusargs("axi_reverse_runs=%d", reverse_runs)) reverse_runs = 1'b0;
    if (!$value$plusargs("axi_reverse_wait=%d", reverse_wait)) reverse_wait = 3000;
    track_runs = 1'b0;
    gate_first = 1'b0;
  end

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  longint unsigned       cycle;

  bit                    rd_active          [IDS];
  longint unsigned       rd_start           [IDS];
  longint unsigned       rd_addr            [IDS];
  int                    rd_left            [IDS];
  longint unsigned       rd_due             [IDS];
  longint unsigned       rd_order           [IDS];
  bit                    rd_gated           [IDS];
  bit                    rd_released        [IDS];
  longint unsigned       rd_gate_beat       [IDS];
  bit                    rd_held            [IDS];
  int                    rd_group           [IDS];
  int                    rd_run             [IDS];
  longint unsigned       rd_accepted;
  int                    rd_outstanding;
  int                    rd_outstanding_max;
  int                    rd_current;
  bit                    r_busy;

  // Reads that completed while an older one was still in flight, and beats
  // that left a burst before its last beat
  int                    rd_last_beat;
  longint unsigned       rd_overtaken;
  longint unsigned       rd_switches;

  longint unsigned       aw_addr_q          [  $];
  int                    aw_len_q           [  $];
  int                    w_beat;
  bit              [1:0] w_resp;
  bit                    w_exokay;
  longint unsigned       b_due_q            [  $];
  bit              [1:0] b_resp_q           [  $];
  longint unsigned       b_addr_q           [  $];
  int                    b_beats_q          [  $];
  int                    wr_outstanding;
  int                    wr_outstanding_max;
  longint unsigned       wr_bursts;
  bit                    b_busy;
  bit                    b_gate_seen;

  // Reverse run order: beats requested per group, the last request, the
  // runs in the order they were let go, the cycle each run's last beat went
  // out, and the groups in the order of their first read
  int                    group_requested    [int];
  longint unsigned       group_last         [int];
  bit                    group_whole        [int];
  int                    group_order        [int]   [$];
  int                    group_run_asked    [int]   [int];
  longint unsigned       group_landed       [int]   [int];
  int                    group_seq          [  $];

  // Hold-off stretches and the stalls they caused
  longint unsigned       hold_end           [HOLDS];
  longint unsigned       hold_next          [HOLDS];
  bit                    hold_stalled       [HOLDS];
  bit                    aw_forced;
  bit                    w_forced;
  bit                    ar_forced;
  longint unsigned       stall_run          [HOLDS];
  longint unsigned       stall_longest      [HOLDS];
  longint unsigned       stall_start        [HOLDS] [$];

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Hold-off stretches
  // --------------------------------------------------------------------------
  // A disabled channel draws no random numbers, so runs without holds keep
  // the random sequence they always had.
  function automatic void schedule_hold(int channel, longint unsigned from);
    hold_end[channel] = from + longint'($urandom_range(hold_max[channel], hold_max[channel] / 2));
    hold_next[channel] = hold_end[channel] + longint'($urandom_range(hold_gap_max, 1));
    hold_stalled[channel] = 1'b0;
  endfunction

  function automatic void step_holds();
    for (int channel = 0; channel < HOLDS; channel++) begin
      if (hold_max[channel] > 0 && cycle >= hold_next[channel]) schedule_hold(channel, cycle);
    end
  endfunction

  function automatic bit held(int channel);
    return hold_max[channel] > 0 && cycle < hold_end[channel];
  endfunction

  function automatic void note_stall(int channel, bit stalled);
    if (stalled) begin
      if (!hold_stalled[channel]) stall_start[channel].push_back(cycle);
      hold_stalled[channel] = 1'b1;
      stall_run[channel]++;
      if (stall_run[channel] > stall_longest[channel]) stall_longest[channel] = stall_run[channel];
    end else begin
      stall_run[channel] = 0;
    end
  endfunction

  // Stretches of a channel that stalled a transfer between two cycles
  function automatic int stalls_between(int channel, longint unsigned first,
                                        longint unsigned last);
    int count;
    count = 0;
    for (int i = 0; i < stall_start[channel].size(); i++) begin
      if (stall_start[channel][i] >= first && stall_start[channel][i] <= last) count++;
    end
    return count;
  endfunction

  function automatic int latency();
    if (fixed_latency > 0) return fixed_latency;
    return $urandom_range(latency_max, latency_min);
  endfunction

  // --------------------------------------------------------------------------
  // Burst rules of the interface specification (section 7)
  // --------------------------------------------------------------------------
  function automatic void check_burst(string kind, longint unsigned addr, int len, int size,
                                      int burst, int cache, int prot);
    tb_check(size == 5, $sformatf("%s %010h: size %0d, expected 5", kind, addr, size));
    tb_check(burst == 1, $sformatf("%s %010h: burst type %0d, expected INCR", kind, addr, burst));
    tb_check(addr % BEAT == 0, $sformatf("%s %010h: not 32-byte aligned", kind, addr));
    tb_check(len < MS_BURST_BEATS, $sformatf("%s %010h: %0d beats", kind, addr, len + 1));
    tb_check((addr % PAGE) + (len + 1) * BEAT <= PAGE, $sformatf(
             "%s %010h: %0d beats cross a 4 KB boundary", kind, addr, len + 1));
    tb_check(cache == 4'b0011 && prot == 0, $sformatf(
             "%s %010h: cache %b prot %b", kind, addr, cache[3:0], prot[2:0]));
  endfunction

  // --------------------------------------------------------------------------
  // Read channels
  // --------------------------------------------------------------------------
  function automatic void accept_read();
    int              id;
    int              delay;
    longint unsigned addr;
    id   = int'(axi_arid);
    addr = longint'(axi_araddr);
    check_burst("read", addr, int'(axi_arlen), int'(axi_arsize), int'(axi_arburst),
                int'(axi_arcache), int'(axi_arprot));
    tb_check(!rd_active[id], $sformatf("ARID %0d reused while in flight (read %010h)", id, addr));
    tb_check(rd_outstanding < IDS, $sformatf("read %010h: more than %0d reads in flight", addr, IDS
             ));

    delay = latency();
    rd_gated[id] = 1'b0;
    rd_released[id] = 1'b0;
    for (int beat = 0; beat <= int'(axi_arlen); beat++) begin
      mem.note_read(addr + BEAT * beat, cycle);
      if (mem.read_gated(addr + BEAT * beat)) begin
        rd_gated[id]     = 1'b1;
        rd_gate_beat[id] = addr + BEAT * beat;
      end
      if (mem.extra_delay(addr + BEAT * beat) > delay) begin
        delay = mem.extra_delay(addr + BEAT * beat);
      end
    end
    rd_active[id] = 1'b1;
    rd_start[id]  = addr;
    rd_addr[id]   = addr;
    rd_left[id]   = int'(axi_arlen) + 1;
    rd_due[id]    = cycle + longint'(delay);
    rd_order[id]  = rd_accepted++;
    rd_held[id]   = 1'b0;
    rd_group[id]  = -1;
    if (reverse_runs || track_runs) hold_run(id, addr, int'(axi_arlen) + 1);
    rd_outstanding++;
    if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
  endfunction

  // --------------------------------------------------------------------------
  // Grouped runs and the reverse run order
  // --------------------------------------------------------------------------
  // A burst of a grouped run is noted, and held in reverse run order. Once
  // every beat of the group has been asked for, or no burst of it has come
  // for reverse_wait cycles, the held runs go out one run at a time, the
  // highest symbol first, and the next run waits until the last beat of the
  // one before has gone.
  function automatic void hold_run(int id, longint unsigned addr, int beats);
    int group;
    int run;
    if (!mem.run_group.exists(addr)) return;
    group = mem.run_group[addr];
    if (!group_requested.exists(group)) begin
      group_requested[group] = 0;
      group_whole[group]     = 1'b0;
      group_seq.push_back(group);
    end
    run = mem.run_symbol[addr];
    if (!(group_run_asked.exists(group) && group_run_asked[group].exists(run))) begin
      group_run_asked[group][run] = 0;
    end
    for (int beat = 0; beat < beats; beat++) begin
      if (mem.run_group.exists(addr + BEAT * beat)) begin
        tb_check(mem.run_group[addr+BEAT*beat] == group && mem.run_symbol[addr+BEAT*beat] == run,
                 $sformatf("read %010h spans two grouped runs", addr));
        group_requested[group]++;
        group_run_asked[group][run]++;
      end
    end
    group_last[group] = cycle;
    rd_held[id]       = reverse_runs;
    rd_group[id]      = group;
    rd_run[id]        = run;
  endfunction

  function automatic void step_reverse();
    int  top;
    bit  busy;
    bit  held;
    foreach (group_requested[group]) begin
      held = 1'b0;
      busy = 1'b0;
      top  = -1;
      for (int id = 0; id < IDS; id++) begin
        if (rd_active[id] && rd_group[id] == group) begin
          if (rd_held[id]) begin
            held = 1'b1;
            if (rd_run[id] > top) top = rd_run[id];
          end else begin
            busy = 1'b1;
          end
        end
      end
      if (!held || busy) continue;
      if (group_requested[group] < mem.group_beats[group] && cycle - group_last[group] < reverse_wait)
        continue;
      if (!group_order.exists(group)) begin
        group_whole[group] = group_requested[group] == mem.group_beats[group];
      end
      for (int id = 0; id < IDS; id++) begin
        if (rd_active[id] && rd_held[id] && rd_group[id] == group && rd_run[id] == top) begin
          rd_held[id] = 1'b0;
        end
      end
      group_order[group].push_back(top);
    end
  endfunction

  // Groups whose every run was asked for before the first went out, and
  // whose runs then went out from the last symbol down to the first
  function automatic int reversed_groups(int runs);
    int count;
    bit reversed;
    count = 0;
    foreach (group_order[group]) begin
      reversed = group_whole[group] && group_order[group].size() == runs;
      for (int k = 0; k < group_order[group].size(); k++) begin
        if (group_order[group][k] != runs - 1 - k) reversed = 1'b0;
      end
      if (reversed) count++;
    end
    return count;
  endfunction

  // A run has landed once every beat of it was asked for and no burst of it
  // is left in flight
  function automatic void note_landed(int group, int run);
    if (group_run_asked[group][run] < mem.run_beats[group][run]) return;
    for (int id = 0; id < IDS; id++) begin
      if (rd_active[id] && rd_group[id] == group && rd_run[id] == run) return;
    end
    group_landed[group][run] = cycle;
  endfunction

  // Oldest burst first at fixed latency, otherwise any ready burst, switching
  // bursts beat by beat when interleaving is on
  function automatic int pick_read();
    int ready  [$];
    int oldest;
    for (int id = 0; id < IDS; id++) begin
      if (rd_gated[id] && !mem.read_gated(rd_gate_beat[id])) rd_gated[id] = 1'b0;
      if (rd_active[id] && rd_due[id] <= cycle && !rd_gated[id] && !rd_held[id]) ready.push_back(id);
    end
    if (ready.size() == 0) return -1;
    if (fixed_latency > 0) begin
      oldest = ready[0];
      foreach (ready[i]) begin
        if (rd_order[ready[i]] < rd_order[oldest]) oldest = ready[i];
      end
      return oldest;
    end
    if (!interleave && rd_current >= 0 && rd_active[rd_current] && rd_due[rd_current] <= cycle
        && !rd_gated[rd_current] && !rd_held[rd_current]) begin
      return rd_current;
    end
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  // With gate_first set, a burst whose gate has just opened goes out at once,
  // beat after beat, whatever its latency and the other bursts ready. Sweeps
  // that aim a register write at the response need this fixed distance.
  function automatic int released_read();
    for (int id = 0; id < IDS; id++) begin
      if (rd_active[id] && rd_gated[id] && !mem.read_gated(rd_gate_beat[id])) begin
        rd_gated[id]    = 1'b0;
        rd_released[id] = 1'b1;
      end
    end
    for (int id = 0; id < IDS; id++) begin
      if (rd_active[id] && rd_released[id] && !rd_held[id]) return id;
    end
    return -1;
  endfunction

  function automatic bit read_waiting();
    for (int id = 0; id < IDS; id++) begin
      if (rd_active[id] && rd_due[id] <= cycle && !rd_held[id]
          && !(rd_gated[id] && mem.read_gated(rd_gate_beat[id]))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic drive_read(int id);
    int unsigned resp;
    resp = mem.read_response(rd_addr[id]);
    axi_rid    <= 5'(id);
    axi_rlast  <= rd_left[id] == 1;
    axi_rvalid <= 1'b1;
    if (resp != 0) begin
      axi_rresp <= 2'(resp);
      axi_rdata <= {8{$urandom}};
      mem.note_error_return(rd_addr[id], cycle);
    end else if (mem.exokay_response(rd_addr[id])) begin
      axi_rresp <= RESP_EXOKAY;
      axi_rdata <= mem.read_beat(rd_addr[id], cycle);
      mem.note_exokay(rd_addr[id], cycle);
    end else begin
      axi_rresp <= 2'b00;
      axi_rdata <= mem.read_beat(rd_addr[id], cycle);
    end
    rd_current = id;
    r_busy     = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------
  function automatic void accept_write_address();
    longint unsigned addr;
    addr = longint'(axi_awaddr);
    check_burst("write", addr, int'(axi_awlen), int'(axi_awsize), int'(axi_awburst),
                int'(axi_awcache), int'(axi_awprot));
    tb_check(axi_awid == 0, $sformatf("write %010h: AWID %0d, expected 0", addr, axi_awid));
    tb_check(wr_outstanding < MS_WRITE_OUTSTANDING, $sformatf(
             "write %010h: more than %0d writes await a response", addr, MS_WRITE_OUTSTANDING));
    aw_addr_q.push_back(addr);
    aw_len_q.push_back(int'(axi_awlen));
    wr_outstanding++;
    wr_bursts++;
    if (wr_outstanding > wr_outstanding_max) wr_outstanding_max = wr_outstanding;
  endfunction

  function automatic void accept_write_data();
    longint unsigned addr;
    int unsigned     resp;
    addr = aw_addr_q[0] + longint'(BEAT * w_beat);
    resp = mem.write_response(addr);
    if (resp != 0) w_resp = 2'(resp);
    else if (mem.exokay.exists(addr)) w_exokay = 1'b1;
    tb_check(
        axi_wlast == (w_beat == aw_len_q[0]), $sformatf(
        "write %010h beat %0d of %0d: WLAST %0d", aw_addr_q[0], w_beat, aw_len_q[0] + 1, axi_wlast
        ));
    tb_check(!$isunknown(axi_wdata) && !$isunknown(axi_wstrb), $sformatf(
             "write %010h: unknown data or strobes", addr));
    mem.write_beat(addr, axi_wdata, axi_wstrb, 2'(resp), cycle);
    if (w_beat == aw_len_q[0]) begin
      b_due_q.push_back(cycle + longint'($urandom_range(b_delay_max)));
      b_resp_q.push_back(w_resp == 2'b00 && w_exokay ? RESP_EXOKAY : w_resp);
      b_addr_q.push_back(aw_addr_q[0]);
      b_beats_q.push_back(aw_len_q[0] + 1);
      void'(aw_addr_q.pop_front());
      void'(aw_len_q.pop_front());
      w_beat   = 0;
      w_resp   = 2'b00;
      w_exokay = 1'b0;
    end else begin
      w_beat++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    int id;
    if (!rst_n) begin
      // The interconnect is reset with the block, so nothing survives
      axi_awready <= 1'b0;
      axi_wready  <= 1'b0;
      axi_bvalid  <= 1'b0;
      axi_bid     <= '0;
      axi_bresp   <= '0;
      axi_arready <= 1'b0;
      axi_rvalid  <= 1'b0;
      axi_rid     <= '0;
      axi_rdata   <= '0;
      axi_rresp   <= '0;
      axi_rlast   <= 1'b0;
      for (int i = 0; i < IDS; i++) begin
        rd_active[i]   = 1'b0;
        rd_gated[i]    = 1'b0;
        rd_released[i] = 1'b0;
        rd_held[i]     = 1'b0;
        rd_group[i]    = -1;
      end
      rd_outstanding = 0;
      rd_current     = -1;
      r_busy         = 1'b0;
      aw_addr_q.delete();
      aw_len_q.delete();
      b_due_q.delete();
      b_resp_q.delete();
      b_addr_q.delete();
      b_beats_q.delete();
      w_beat         = 0;
      w_resp         = 2'b00;
      w_exokay       = 1'b0;
      wr_outstanding = 0;
      b_busy         = 1'b0;
      b_gate_seen    = 1'b0;
      aw_forced      = 1'b0;
      w_forced       = 1'b0;
      ar_forced      = 1'b0;
      for (int channel = 0; channel < HOLDS; channel++) begin
        hold_end[channel]  = 0;
        hold_next[channel] = 0;
        stall_run[channel] = 0;
        if (hold_max[channel] > 0) begin
          hold_next[channel] = cycle + longint'($urandom_range(hold_gap_max, 1));
        end
      end
    end else begin
      cycle++;
      step_holds();
      if (reverse_runs) step_reverse();

      // Read data
      if (r_busy && axi_rready) begin
        id = rd_current;
        rd_addr[id] += BEAT;
        rd_left[id]--;
        if (rd_last_beat >= 0 && rd_last_beat != id && rd_active[rd_last_beat]) rd_switches++;
        rd_last_beat = rd_left[id] == 0 ? -1 : id;
        if (rd_left[id] == 0) begin
          for (int older = 0; older < IDS; older++) begin
            if (older != id && rd_active[older] && rd_order[older] < rd_order[id]) begin
              rd_overtaken++;
              break;
            end
          end
          rd_active[id]   = 1'b0;
          rd_released[id] = 1'b0;
          rd_outstanding--;
          if (rd_group[id] >= 0) note_landed(rd_group[id], rd_run[id]);
        end
        r_busy = 1'b0;
        axi_rvalid <= 1'b0;
      end
      note_stall(HOLD_AR, axi_arvalid && !axi_arready && ar_forced);
      if (axi_arvalid && axi_arready) accept_read();
      if (held(HOLD_R)) begin
        note_stall(HOLD_R, !r_busy && read_waiting());
      end else begin
        note_stall(HOLD_R, 1'b0);
        id = gate_first && !r_busy ? released_read() : -1;
        if (id >= 0) begin
          drive_read(id);
        end else if (!r_busy && chance(r_valid_percent)) begin
          id = pick_read();
          if (id >= 0) drive_read(id);
        end
      end
      ar_forced = held(HOLD_AR);
      if (ar_forced) axi_arready <= 1'b0;
      else axi_arready <= chance(ar_ready_percent);

      // Write address and data
      if (axi_wvalid && aw_addr_q.size() == 0 && !axi_awvalid) begin
        tb_fail("write data offered ahead of its address");
      end
      note_stall(HOLD_AW, axi_awvalid && !axi_awready && aw_forced);
      note_stall(HOLD_W, axi_wvalid && !axi_wready && w_forced && aw_addr_q.size() != 0);
      if (axi_awvalid && axi_awready) accept_write_address();
      if (axi_wvalid && axi_wready) accept_write_data();
      aw_forced = held(HOLD_AW);
      w_forced  = held(HOLD_W);
      if (aw_forced) axi_awready <= 1'b0;
      else axi_awready <= chance(aw_ready_percent);
      if (w_forced) axi_wready <= 1'b0;
      else if (aw_addr_q.size() != 0 && mem.data_gated(aw_addr_q[0])) axi_wready <= 1'b0;
      else axi_wready <= (aw_addr_q.size() != 0) && chance(w_ready_percent);

      // Write responses, in issue order
      if (b_busy && axi_bready) begin
        b_busy = 1'b0;
        axi_bvalid <= 1'b0;
        wr_outstanding--;
      end
      note_stall(HOLD_B, !b_busy && b_due_q.size() != 0 && b_due_q[0] <= cycle && held(HOLD_B));
      if (b_due_q.size() != 0 && mem.response_gated(b_addr_q[0])) b_gate_seen = 1'b1;

      // A response whose gate has opened goes out at once under gate_first
      if (!b_busy && b_due_q.size() != 0 && !held(HOLD_B) && !mem.response_gated(b_addr_q[0])
          && (gate_first && b_gate_seen || b_due_q[0] <= cycle && chance(b_valid_percent))) begin
        b_gate_seen = 1'b0;
        void'(b_due_q.pop_front());
        if (b_resp_q[0] == RESP_EXOKAY) begin
          for (int beat = 0; beat < b_beats_q[0]; beat++) begin
            mem.note_exokay(b_addr_q[0] + longint'(BEAT * beat), cycle);
          end
        end else if (b_resp_q[0] != 2'b00) begin
          mem.note_write_error(b_addr_q[0], b_beats_q[0], b_resp_q[0]);
        end
        void'(b_addr_q.pop_front());
        void'(b_beats_q.pop_front());
        axi_bid    <= '0;
        axi_bresp  <= b_resp_q.pop_front();
        axi_bvalid <= 1'b1;
        b_busy = 1'b1;
      end
    end
  end

  initial begin
    cycle              = 0;
    rd_accepted        = 0;
    rd_outstanding_max = 0;
    wr_outstanding_max = 0;
    wr_bursts          = 0;
    rd_current         = -1;
    rd_last_beat       = -1;
    rd_overtaken       = 0;
    rd_switches        = 0;
    for (int id = 0; id < IDS; id++) rd_group[id] = -1;
    for (int channel = 0; channel < HOLDS; channel++) stall_longest[channel] = 0;
  end

endmodule
