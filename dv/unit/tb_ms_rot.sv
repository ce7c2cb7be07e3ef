// ============================================================================
// tb_ms_rot.sv : ms_rot against the rotation model
// ============================================================================

module tb_ms_rot;
  `include "ms_defs.vh"
  import "DPI-C" function int ms_model_qr(input int n, input int m, input int mod, input int h[64],
      input int unsigned noise, output int unsigned rrec[16], output int qh[64]);
  import "DPI-C" function void ms_model_rot(input int n, input int m, input int unsigned rrec[16],
      input int qh[64], input int y[16], output int yp[8]);

  logic clk = 0, rst_n = 0;
  always #1 clk = ~clk;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
  int errors = 0, checks = 0;
  task automatic fail(string s); errors++; $error("%s", s); if (errors > 20) $fatal(1, "too many"); endtask

  // job slots
  logic [2047:0] desc = '0;
  logic [3:0] kill = '0;
  int slot_n[4], slot_m[4];

  // tiles
  typedef struct {
    logic [15:0] info;
    int n, m, mod;
    int unsigned rrec[12][16];
    int qh[12][64];
    int y[168][16];
  } tile_t;
  tile_t tiles[$];
  int vec_fill = 0, dec_fill = 0;   // next tile index to fill
  int expect_tile = 0, expect_index = 0;

  // stores
  logic [31:0] vmem[2][8][168];
  logic [255:0] qmem[3][48];
  logic [511:0] rmem[3][12];
  bit vfull[2], dfull[3];
  logic [15:0] vinfo[2], dinfo[3];
  int vfp = 0, vdp = 0, dfp = 0, ddp = 0;

  wire vec_drain_valid = vfull[vdp];
  wire [15:0] vec_drain_info = vinfo[vdp];
  wire dec_drain_valid = dfull[ddp];
  wire [15:0] dec_drain_info = dinfo[ddp];
  wire vec_done, dec_done, vec_rd_en, vec_rd_half, q_rd_en, r_rd_en;
  wire [63:0] vec_rd_row; wire [1:0] q_rd_part, r_rd_part; wire [5:0] q_rd_addr; wire [3:0] r_rd_addr;
  logic [255:0] vec_rd_data, q_rd_data; logic [511:0] r_rd_data;
  logic pack_credit = 0;
  wire vvalid, vmarker; wire [15:0] vinfo_o; wire [7:0] vindex; wire [159:0] vy; wire [511:0] vr;

  ms_rot dut(.clk(clk), .rst_n(rst_n), .regs_slot_desc(desc), .regs_slot_kill(kill),
    .tile_vec_drain_valid(vec_drain_valid), .tile_vec_drain_info(vec_drain_info), .rot_vec_drain_done(vec_done),
    .rot_vec_rd_en(vec_rd_en), .rot_vec_rd_half(vec_rd_half), .rot_vec_rd_row(vec_rd_row), .tile_vec_rd_data(vec_rd_data),
    .tile_dec_drain_valid(dec_drain_valid), .tile_dec_drain_info(dec_drain_info), .rot_dec_drain_done(dec_done),
    .rot_q_rd_en(q_rd_en), .rot_q_rd_part(q_rd_part), .rot_q_rd_addr(q_rd_addr), .tile_q_rd_data(q_rd_data),
    .rot_r_rd_en(r_rd_en), .rot_r_rd_part(r_rd_part), .rot_r_rd_addr(r_rd_addr), .tile_r_rd_data(r_rd_data),
    .pack_credit(pack_credit), .rot_vec_valid(vvalid), .rot_vec_marker(vmarker), .rot_vec_info(vinfo_o),
    .rot_vec_index(vindex), .rot_vec_y(vy), .rot_vec_r(vr));

  // reads (one cycle latency) and ownership
  always @(posedge clk) begin
    if (vec_rd_en) begin
      if (rst_n && (!vfull[vec_rd_half] || vec_rd_half != vdp)) fail("vec read of a half not owned");
      for (int b = 0; b < 8; b++) vec_rd_data[32*b+:32] <= vmem[vec_rd_half][b][vec_rd_row[8*b+:8]];
    end
    if (q_rd_en) begin
      if (rst_n && (!dfull[q_rd_part] || q_rd_part != ddp)) fail("q read of a part not owned");
      q_rd_data <= qmem[q_rd_part][q_rd_addr];
    end
    if (r_rd_en) begin
      if (rst_n && (!dfull[r_rd_part] || r_rd_part != ddp)) fail("r read of a part not owned");
      r_rd_data <= rmem[r_rd_part][r_rd_addr];
    end
  end

  int fill_delay = 0;   // percent chance per cycle to fill
  always @(posedge clk) begin
    if (rst_n) begin
      if (vec_done) begin if (!vfull[vdp]) fail("vec done on empty"); vfull[vdp] <= 0; vdp <= 1 - vdp; end
      if (dec_done) begin if (!dfull[ddp]) fail("dec done on empty"); dfull[ddp] <= 0; ddp <= (ddp + 1) % 3; end
      if (!vfull[vfp] && !(vdp == vfp && vec_done && 0) && vec_fill < tiles.size() && $urandom_range(99) < fill_delay) begin
        tile_t t; t = tiles[vec_fill];
        for (int v = 0; v < 168; v++) for (int m = 0; m < t.m; m++) begin
          int w; w = v * t.m + m;
          vmem[vfp][w % 8][w / 8] = {t.y[v][2*m+1][15:0], t.y[v][2*m][15:0]};
        end
        vfull[vfp] <= 1; vinfo[vfp] <= t.info; vfp <= 1 - vfp; vec_fill++;
      end
      if (!dfull[dfp] && dec_fill < tiles.size() && $urandom_range(99) < fill_delay) begin
        tile_t t; t = tiles[dec_fill];
        for (int sc = 0; sc < 12; sc++) begin
          for (int k = 0; k < 4; k++) for (int m = 0; m < 8; m++)
            qmem[dfp][4*sc+k][32*m+:32] = {t.qh[sc][2*(8*k+m)+1][15:0], t.qh[sc][2*(8*k+m)][15:0]};
          for (int w = 0; w < 16; w++) rmem[dfp][sc][32*w+:32] = t.rrec[sc][w];
        end
        dfull[dfp] <= 1; dinfo[dfp] <= t.info; dfp <= (dfp + 1) % 3; dec_fill++;
      end
    end
  end

  // credits come back after a delay
  int credit_due[$];
  int credit_delay = 30;
  always @(posedge clk) begin
    pack_credit <= 0;
    if (credit_due.size() > 0 && credit_due[0] <= cycle) begin
      void'(credit_due.pop_front()); pack_credit <= 1;
    end
  end

  // launch checks
  int last_launch = -100, gaps_bad = 0, launches = 0, steady = 0, markers = 0, data = 0;
  int kill_cycle[4] = '{default: 1 << 30};
  always @(negedge clk) begin
    if (rst_n && vvalid) begin
      tile_t t;
      launches++;
      credit_due.push_back(cycle + credit_delay + $urandom_range(credit_delay));
      if (steady && last_launch >= 0 && cycle - last_launch != 4) begin gaps_bad++; $display("gap %0d at %0d (tile %0d index %0d)", cycle - last_launch, cycle, expect_tile, vindex); end
      if (cycle - last_launch < 4) fail("launches closer than 4 cycles");
      last_launch = cycle;
      t = tiles[expect_tile];
      checks++;
      if (vindex != expect_index) fail($sformatf("index %0d expected %0d (tile %0d)", vindex, expect_index, expect_tile));
      if (vmarker) begin
        markers++;
        if (vinfo_o !== (t.info | 16'h2000)) fail($sformatf("marker info %h tile %h", vinfo_o, t.info));
        if (!(t.info[13] || t.info[15] || kill_cycle[t.info[1:0]] < cycle)) fail("marker for a live tile");
        expect_tile++; expect_index = 0;
      end else begin
        int yp[8]; int tt, sc;
        data++;
        if (t.info[13] || t.info[15]) fail("data of a killed tile");
        if (kill_cycle[t.info[1:0]] + 14 < cycle) fail("data long after kill");
        if (vinfo_o !== t.info) fail("data info");
        tt = expect_index / 12; sc = expect_index % 12;
        ms_model_rot(t.n, t.m, t.rrec[sc], t.qh[sc], t.y[expect_index], yp);
        for (int l = 0; l < 8; l++) begin
          checks++;
          if ($signed(vy[20*l+:20]) != yp[l]) fail($sformatf("tile %0d vec %0d level %0d: y' %0d model %0d", expect_tile, expect_index, l, $signed(vy[20*l+:20]), yp[l]));
        end
        for (int w = 0; w < 16; w++) if (vr[32*w+:32] !== t.rrec[sc][w]) begin fail("R record"); break; end
        expect_index++;
        if (expect_index == 168) begin expect_tile++; expect_index = 0; end
      end
    end
  end

  function automatic void make_tile(int tag, logic [15:0] flags, int tile_no);
    tile_t t; int h[64]; int amp;
    t.info = flags; t.info[1:0] = tag; t.info[10:2] = tile_no;
    t.n = slot_n[tag]; t.m = slot_m[tag]; t.mod = desc[512*tag + 40 +: 2];
    for (int sc = 0; sc < 12; sc++) begin
      amp = 1 << $urandom_range(15, 4);
      for (int i = 0; i < 64; i++) begin h[i] = $signed($urandom_range(2*amp)) - amp; if (h[i] > 32767) h[i] = 32767; end
      void'(ms_model_qr(t.n, t.m, t.mod, h, ($urandom & 32'hFFFF0000) | $urandom_range(4000, 1), t.rrec[sc], t.qh[sc]));
    end
    for (int v = 0; v < 168; v++) for (int i = 0; i < 16; i++) t.y[v][i] = $signed($urandom_range(65535)) - 32768;
    tiles.push_back(t);
  endfunction

  task automatic set_slot(int s);
    slot_n[s] = $urandom_range(4, 1); slot_m[s] = $urandom_range(8, slot_n[s]);
    desc[512*s+:512] = {16{$urandom}};
    desc[512*s + MS_D_N_LSB +: 3] = slot_n[s];
    desc[512*s + MS_D_M_LSB +: 4] = slot_m[s];
  endtask

  initial begin
    for (int s = 0; s < 4; s++) set_slot(s);
    // phase 1: full rate, mixed jobs, no kills
    for (int i = 0; i < 6; i++) make_tile($urandom_range(3), (i == 5) ? 16'h4000 : 16'h0000, i);
    fill_delay = 100;
    repeat (3) @(negedge clk); rst_n = 1;
    wait (vvalid); @(negedge clk); steady = 1;
    wait (expect_tile == 6);
    steady = 0;
    $display("phase 1: %0d launches, %0d bad gaps", launches, gaps_bad);
    if (gaps_bad != 0) fail("launch gaps at full rate");
    // phase 2: killed and empty tiles, slow fills, scarce credits, kill mid tile
    credit_delay = 200; fill_delay = 3;
    make_tile(0, 16'h2000, 0);
    make_tile(1, 16'hE000, 0);
    make_tile(2, 16'h0000, 1);
    make_tile(3, 16'h0000, 2);
    make_tile(3, 16'h0000, 3);
    make_tile(0, 16'h0000, 4);
    wait (expect_tile == 8 && expect_index == 20);
    kill[3] = 1; kill_cycle[3] = cycle; kill[2] = 1; kill_cycle[2] = cycle;
    wait (expect_tile == 11);
    kill = 0;
    for (int w = 0; w < 20000 && expect_tile != 12; w++) @(negedge clk);
    if (expect_tile != 12) fail($sformatf("stalled at tile %0d index %0d", expect_tile, expect_index));
    $display("tb_ms_rot: %0d launches (%0d data, %0d markers), %0d checks, %0d errors", launches, data, markers, checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED"); else $display("TEST FAILED");
    $finish;
  end
  initial begin #4000000; $fatal(1, "watchdog"); end
endmodule
