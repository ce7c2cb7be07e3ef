// ============================================================================
// tb_ms_rot.sv : ms_rot against the rotation model
// ============================================================================

module tb_ms_rot;
  parameter int ITERATIVE = 0;
  `include "ms_defs.vh"

  import "DPI-C" function int ms_model_qr_wide(
    input int n,
    input int m,
    input int mod,
    input int h[256],
    input int unsigned noise,
    input int root,
    output int unsigned wrec[96],
    output int qh[256],
    output int q2h[128]
  );
  import "DPI-C" function void ms_model_rot_wide(
    input int n,
    input int m,
    input int unsigned wrec[96],
    input int qh[256],
    input int y[32],
    output int yp[16]
  );

  localparam int INFO_W = MS_TINFO_W;
  localparam int PARTS = MS_DEC_PARTS;
  localparam int DECOMPOSITIONS = MS_SUBCARRIERS * MS_HALF_LAYERS;
  localparam int VEC_ROWS = MS_VEC_ROWS;
  localparam int WIDE_PORTS[4] = '{9, 11, 13, 16};
  localparam logic [INFO_W-1:0] RELOAD = 1 << MS_TINFO_RELOAD;
  localparam logic [INFO_W-1:0] SPILL = 1 << MS_TINFO_SPILL;
  localparam logic [INFO_W-1:0] KILL = 1 << MS_TINFO_KILL;
  localparam logic [INFO_W-1:0] LAST = 1 << MS_TINFO_LAST;
  localparam logic [INFO_W-1:0] EMPTY = 1 << MS_TINFO_EMPTY;
  localparam logic [INFO_W-1:0] PART_LAST = 1 << MS_TINFO_PART_LAST;

  logic clk = 0, rst_n = 0;
  always #1 clk = ~clk;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
  int errors = 0, checks = 0;
  task automatic fail(string s);
    errors++;
    $error("%s", s);
    if (errors > 20) $fatal(1, "too many");
  endtask

  // --------------------------------------------------------------------------
  // Job slots and tiles
  // --------------------------------------------------------------------------
  logic [2047:0] desc = '0;
  logic [3:0] kill = '0;
  int slot_n[4], slot_m[4];
  bit slot_permute[4];

  // A tile holds one decomposition per subcarrier, or N per subcarrier in a
  // PERMUTE tile (decomposition d = N sc + rho, root rho), and as many
  // parts of the decomposition store as it fills. rrec is the R record in
  // its memory format, 512 bits for N up to 4 and 2048 bits above, and
  // wrec the model's own record of the same decomposition.
  typedef struct {
    logic [INFO_W-1:0] info;
    int n, m, mod;
    int passes;
    int parts;
    int live_parts;
    logic [2047:0] rrec[DECOMPOSITIONS];
    int unsigned wrec[DECOMPOSITIONS][96];
    int qh[DECOMPOSITIONS][256];
    int y[168][32];
    logic [31:0] yrec[168][16];
  } tile_t;
  tile_t tiles[$];
  int vec_fill = 0, dec_fill = 0;  // next tile index to fill
  int expect_tile = 0, expect_index = 0, expect_pass = 0;

  // --------------------------------------------------------------------------
  // Stores
  // --------------------------------------------------------------------------
  // The vector store has two halves. The decomposition store has twelve
  // parts, filled one at a time and shown to ms_rot a tile at a time once
  // the part marked PART_LAST is full, as ms_tile does. Each part lane of
  // the Q^H and R ports keeps its read data until that lane reads again.
  logic [31:0] vmem[2][8][VEC_ROWS];
  logic [255:0] qmem[PARTS][48];
  logic [511:0] rmem[PARTS][12];
  bit vfull[2], dfull[PARTS];
  logic [INFO_W-1:0] vinfo[2], dinfo[PARTS];
  int dtile[PARTS];
  int vfp = 0, vdp = 0, dfp = 0, ddp = 0, dec_part_no = 0;
  int parts_held = 0, most_parts_held = 0, dec_wraps = 0, dec_tiles_freed = 0;

  logic dec_drain_valid;
  logic [INFO_W-1:0] dec_drain_info;
  int dec_head_parts;

  always_comb begin
    bit open;
    dec_drain_valid = 1'b0;
    dec_drain_info = '0;
    dec_head_parts = 0;
    open = 1'b1;
    for (int j = 0; j < MS_TILE_PARTS; j++) begin
      if (open && !dfull[(ddp+j)%PARTS]) open = 1'b0;
      if (open && dinfo[(ddp+j)%PARTS][MS_TINFO_PART_LAST]) begin
        dec_drain_valid = 1'b1;
        dec_drain_info = dinfo[(ddp+j)%PARTS];
        dec_head_parts = j + 1;
        open = 1'b0;
      end
    end
  end

  // Part enables that the held tile calls for: two Q^H parts for a tile of
  // more than 8 ports or 4 layers, four R parts for more than 4 layers
  bit dec_head_wide, dec_head_eight;
  always_comb begin
    dec_head_wide  = 0;
    dec_head_eight = 0;
    if (dec_drain_valid && dtile[ddp] < tiles.size()) begin
      dec_head_eight = tiles[dtile[ddp]].n > 4;
      dec_head_wide  = !tiles[dtile[ddp]].info[MS_TINFO_PERMUTE] &&
                       (tiles[dtile[ddp]].n > 4 || tiles[dtile[ddp]].m > 8);
    end
  end

  function automatic bit dec_part_held(logic [MS_PART_W-1:0] part);
    return dec_drain_valid && int'(part) < PARTS && (int'(part) + PARTS - ddp) % PARTS < dec_head_parts;
  endfunction

  // A vector half is shown at its fill, and its symbol runs land later, each
  // at its own time. The words of a run are written only when it lands, so a
  // read ahead of the landing gives the wrong y'. The half is filled again
  // once it is drained and every run of it has landed. Run modes: 0 lands
  // every run with the fill, 1 lands each run at a random time up to
  // run_late cycles after the fill, 2 lands them in reverse order over
  // run_late cycles.
  typedef struct {
    int half;
    int run;
    int due;
    int tile;
  } landing_t;
  logic [MS_SYMBOLS-1:0] vruns[2] = '{'0, '0};
  int run_left[2] = '{0, 0};
  int land_cycle[2][MS_SYMBOLS];
  int run_mode = 0, run_late = 0;
  landing_t landings[$];
  int read_runs[$];
  int run_waits = 0, runs_ahead = 0, reads_checked = 0;

  wire vec_drain_valid = vfull[vdp];
  wire [INFO_W-1:0] vec_drain_info = vinfo[vdp];
  wire [MS_SYMBOLS-1:0] vec_run_full = vruns[vdp];
  wire [MS_SYM_W-1:0] vec_rd_sym;
  wire [MS_PART_W-1:0] dec_drain_part = MS_PART_W'(ddp);
  wire vec_done, dec_done, vec_rd_en, vec_rd_half;
  wire [ 1:0] q_rd_en;
  wire [ 3:0] r_rd_en;
  wire [71:0] vec_rd_row;
  wire [MS_PART_W-1:0] q_rd_part, r_rd_part;
  wire [5:0] q_rd_addr;
  wire [3:0] r_rd_addr;
  logic [255:0] vec_rd_data;
  logic [511:0] q_rd_data;
  logic [2047:0] r_rd_data;
  logic [255:0] vec_ram_data;
  logic [511:0] q_ram_data;
  logic [2047:0] r_ram_data;
  logic pack_credit = 0;
  wire vvalid, vmarker, vpass_last;
  wire [INFO_W-1:0] vinfo_o;
  wire [7:0] vindex;
  wire [MS_PASS_W-1:0] vpass;
  wire [319:0] vy;
  wire [2047:0] vr;
  wire spill_valid, spill_end, spill_first, spill_last;
  wire [1:0] spill_tag;
  wire [39:0] spill_addr;
  wire [255:0] spill_data;
  wire [31:0] spill_strb;
  wire [95:0] spill_stats;
  wire apri_next;
  logic spill_ready = 1;
  logic [7:0] apri_avail = 0;

  ms_rot #(
      .ITERATIVE(ITERATIVE)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_slot_desc      (desc),
      .regs_slot_kill      (kill),
      .tile_vec_drain_valid(vec_drain_valid),
      .tile_vec_drain_info (vec_drain_info),
      .tile_vec_run_full   (vec_run_full),
      .rot_vec_drain_done  (vec_done),
      .rot_vec_rd_en       (vec_rd_en),
      .rot_vec_rd_half     (vec_rd_half),
      .rot_vec_rd_row      (vec_rd_row),
      .rot_vec_rd_sym      (vec_rd_sym),
      .tile_vec_rd_data    (vec_rd_data),
      .tile_dec_drain_valid(dec_drain_valid),
      .tile_dec_drain_info (dec_drain_info),
      .tile_dec_drain_part (dec_drain_part),
      .rot_dec_drain_done  (dec_done),
      .rot_q_rd_en         (q_rd_en),
      .rot_q_rd_part       (q_rd_part),
      .rot_q_rd_addr       (q_rd_addr),
      .tile_q_rd_data      (q_rd_data),
      .rot_r_rd_en         (r_rd_en),
      .rot_r_rd_part       (r_rd_part),
      .rot_r_rd_addr       (r_rd_addr),
      .tile_r_rd_data      (r_rd_data),
      .pack_credit         (pack_credit),
      .rot_vec_valid       (vvalid),
      .rot_vec_marker      (vmarker),
      .rot_vec_info        (vinfo_o),
      .rot_vec_index       (vindex),
      .rot_vec_pass        (vpass),
      .rot_vec_pass_last   (vpass_last),
      .rot_vec_y           (vy),
      .rot_vec_r           (vr),
      .rot_spill_valid     (spill_valid),
      .dma_spill_ready     (spill_ready),
      .rot_spill_end       (spill_end),
      .rot_spill_first     (spill_first),
      .rot_spill_last      (spill_last),
      .rot_spill_tag       (spill_tag),
      .rot_spill_addr      (spill_addr),
      .rot_spill_data      (spill_data),
      .rot_spill_strb      (spill_strb),
      .rot_spill_stats     (spill_stats),
      .llr_apri_avail      (apri_avail),
      .rot_apri_next       (apri_next)
  );

  // Reads (RAM cycle and the store's read data register) and ownership
  always @(posedge clk) begin
    if (vec_rd_en) begin
      if (rst_n && (!vfull[vec_rd_half] || vec_rd_half != vdp))
        fail("vec read of a half not owned");
      if (rst_n) begin
        if (int'(vec_rd_sym) >= MS_SYMBOLS || !vruns[vec_rd_half][vec_rd_sym]) begin
          fail($sformatf(
               "vec read of run %0d before it landed (runs %h)", vec_rd_sym, vruns[vec_rd_half]));
        end else if (cycle - land_cycle[vec_rd_half][vec_rd_sym] <= 3) begin
          run_waits++;
        end
        read_runs.push_back(int'(vec_rd_sym));
      end
      for (int b = 0; b < 8; b++) begin
        int row;
        row = int'(vec_rd_row[9*b+:9]);
        vec_ram_data[32*b+:32] <= (row < VEC_ROWS) ? vmem[vec_rd_half][b][row] : 32'hxxxxxxxx;
      end
    end
    for (int g = 0; g < 2; g++) begin
      if (q_rd_en[g]) begin
        int part;
        part = (int'(q_rd_part) + g) % PARTS;
        if (rst_n && !dec_part_held(MS_PART_W'(part)))
          fail($sformatf("Q^H read of part %0d, held %0d parts from %0d", part, dec_head_parts, ddp
               ));
        if (rst_n && dinfo[ddp][MS_TINFO_RELOAD]) fail("Q^H read on a reloaded tile");
        q_ram_data[256*g+:256] <= qmem[part][q_rd_addr];
      end
    end
    for (int j = 0; j < 4; j++) begin
      if (r_rd_en[j]) begin
        int part;
        part = (int'(r_rd_part) + j) % PARTS;
        if (rst_n && !dec_part_held(MS_PART_W'(part)))
          fail($sformatf("R read of part %0d, held %0d parts from %0d", part, dec_head_parts, ddp));
        r_ram_data[512*j+:512] <= rmem[part][r_rd_addr];
      end
    end
    if (rst_n && (q_rd_en[1] && !q_rd_en[0] || r_rd_en[3:1] != 0 && !r_rd_en[0]))
      fail($sformatf("part enables Q^H %b R %b", q_rd_en, r_rd_en));
    if (rst_n && q_rd_en != 0) begin
      checks++;
      if (q_rd_en != (dec_head_wide ? 2'b11 : 2'b01))
        fail($sformatf("Q^H part enables %b for a tile of %0d parts", q_rd_en, dec_head_parts));
    end
    if (rst_n && r_rd_en != 0) begin
      checks++;
      if (r_rd_en != (dec_head_eight ? 4'b1111 : 4'b0001))
        fail($sformatf("R part enables %b for a tile of %0d parts", r_rd_en, dec_head_parts));
    end
    vec_rd_data <= vec_ram_data;
    q_rd_data   <= q_ram_data;
    r_rd_data   <= r_ram_data;
  end

  // Fills in tile order at random, and the drains of ms_rot
  int fill_delay = 0;  // percent chance per cycle to fill
  always @(posedge clk) begin
    if (rst_n) begin
      if (vec_done) begin
        if (!vfull[vdp]) fail("vec done on empty");
        vfull[vdp] <= 0;
        vdp <= 1 - vdp;
      end
      if (dec_done) begin
        if (!dec_drain_valid) fail("dec done with no tile");
        for (int j = 0; j < dec_head_parts; j++) dfull[(ddp+j)%PARTS] <= 0;
        if (ddp + dec_head_parts > PARTS) dec_wraps++;
        ddp <= (ddp + dec_head_parts) % PARTS;
        parts_held -= dec_head_parts;
        dec_tiles_freed++;
      end
      begin
        logic     [MS_SYMBOLS-1:0] landed [2];
        landing_t                  waiting[$];
        landed  = vruns;
        waiting = {};
        if (!vfull[vfp] && run_left[vfp] == 0 && vec_fill < tiles.size() && $urandom_range(
                99
            ) < fill_delay) begin
          for (int b = 0; b < 8; b++) for (int r = 0; r < VEC_ROWS; r++) vmem[vfp][b][r] = $urandom;
          landed[vfp]   = '0;
          run_left[vfp] = MS_SYMBOLS;
          for (int run = 0; run < MS_SYMBOLS; run++) begin
            landing_t item;
            item.half = vfp;
            item.run  = run;
            item.due  = cycle;
            item.tile = vec_fill;
            if (run_mode == 1) item.due = cycle + $urandom_range(run_late);
            if (run_mode == 2)
              item.due = cycle + (MS_SYMBOLS - 1 - run) * run_late / (MS_SYMBOLS - 1);
            landings.push_back(item);
          end
          vfull[vfp] <= 1;
          vinfo[vfp] <= tiles[vec_fill].info;
          vfp <= 1 - vfp;
          vec_fill++;
        end

        // Runs that land in this cycle
        foreach (landings[index]) begin
          landing_t item;
          tile_t    t;
          item = landings[index];
          if (item.due > cycle) begin
            waiting.push_back(item);
            continue;
          end
          t = tiles[item.tile];
          for (int early = 0; early < item.run; early++) begin
            if (!landed[item.half][early]) begin
              runs_ahead++;
              break;
            end
          end
          for (int v = MS_SUBCARRIERS * item.run; v < MS_SUBCARRIERS * (item.run + 1); v++) begin
            if (t.info[MS_TINFO_RELOAD] && t.n <= 4) begin
              for (int l = 0; l < 8; l++) vmem[item.half][l][v] = t.yrec[v][l];
            end else if (t.info[MS_TINFO_RELOAD]) begin
              for (int l = 0; l < 16; l++) vmem[item.half][l%8][2*v+l/8] = t.yrec[v][l];
            end else begin
              for (int m = 0; m < t.m; m++) begin
                int w;
                w = v * t.m + m;
                vmem[item.half][w%8][w/8] = {t.y[v][2*m+1][15:0], t.y[v][2*m][15:0]};
              end
            end
          end
          landed[item.half][item.run] = 1'b1;
          land_cycle[item.half][item.run] = cycle;
          run_left[item.half]--;
        end
        landings = waiting;
        vruns <= landed;
      end
      // One part at a time, the last part of each tile marked. A normal
      // tile of 2 or 4 parts keeps Q^H entry (k, m) in part 2 (k div 4) +
      // (m div 8), row 4 sc + (k mod 4), word m mod 8, and the 512-bit word
      // j of an 8-layer R record in part j. Entries of ports at or above M,
      // layers at or above N, R words past the record and bits 2047:1280 of
      // an 8-layer record are filled with noise, which ms_rot must not use.
      if (!dfull[dfp] && dec_fill < tiles.size() && $urandom_range(99) < fill_delay) begin
        tile_t t;
        bit wide_tile;
        t = tiles[dec_fill];
        wide_tile = !t.info[MS_TINFO_PERMUTE] && t.parts > 1;
        for (int row = 0; row < 12; row++) begin
          int d;
          d = wide_tile ? row : 12 * dec_part_no + row;
          for (int kk = 0; kk < 4; kk++)
          for (int mm = 0; mm < 8; mm++) begin
            int k, m;
            k = wide_tile ? 4 * (dec_part_no / 2) + kk : kk;
            m = wide_tile ? 8 * (dec_part_no % 2) + mm : mm;
            if (t.info[MS_TINFO_RELOAD]) qmem[dfp][4*row+kk][32*mm+:32] = 32'hxxxxxxxx;
            else if (k >= t.n || m >= t.m) qmem[dfp][4*row+kk][32*mm+:32] = $urandom;
            else
              qmem[dfp][4*row+kk][32*mm+:32] = {
                t.qh[d][2*(16*k+m)+1][15:0], t.qh[d][2*(16*k+m)][15:0]
              };
          end
          if (!wide_tile) rmem[dfp][row] = t.rrec[d][511:0];
          else if (t.n > 4) begin
            logic [2047:0] stored;
            stored = t.rrec[d];
            for (int w = 40; w < 64; w++) stored[32*w+:32] = $urandom;
            rmem[dfp][row] = stored[512*dec_part_no+:512];
          end else if (dec_part_no == 0) rmem[dfp][row] = t.rrec[d][511:0];
          else rmem[dfp][row] = {16{$urandom}};
        end
        dfull[dfp] <= 1;
        dinfo[dfp] <= t.info | ((dec_part_no == t.parts - 1) ? PART_LAST : '0);
        dtile[dfp] <= dec_fill;
        dfp <= (dfp + 1) % PARTS;
        parts_held++;
        if (parts_held > most_parts_held) most_parts_held = parts_held;
        if (dec_part_no == t.parts - 1) begin
          dec_fill++;
          dec_part_no = 0;
        end else dec_part_no++;
      end
    end
  end

  // Credits come back after a delay, one per vector or marker
  int credit_due[$];
  int credit_delay = 30;
  always @(posedge clk) begin
    pack_credit <= 0;
    if (credit_due.size() > 0 && credit_due[0] <= cycle) begin
      void'(credit_due.pop_front());
      pack_credit <= 1;
    end
  end

  // --------------------------------------------------------------------------
  // Launches
  // --------------------------------------------------------------------------
  // Every pass of a vector carries its index, passes follow each other in
  // consecutive slots, and y' and the R record of pass rho come from
  // decomposition N sc + rho. A steady phase also checks the time of a
  // whole tile, 4 cycles per launch for N up to 4 and 8 above, and that
  // each launch follows the one before it by the interval of its own tile.
  int last_launch = -100, gaps_bad = 0, launches = 0, phase_launches = 0, steady = 0, markers = 0;
  int data = 0, reloads = 0, tile_start = 0, tile_times_bad = 0, passes_seen[5];
  int permute_tiles[5], wide_data = 0, wide_reloads = 0, wide_tiles = 0;
  int layer_vectors[9], port_vectors[17], small_exponents = 0;
  int kill_cycle[4] = '{default: 1 << 30};
  bit last_wide = 0, this_wide;
  int to_split = 0, to_joined = 0;
  always @(negedge clk) begin
    if (rst_n && vvalid) begin
      int ti;
      ti = expect_tile;
      launches++;
      phase_launches++;
      this_wide = !vmarker && tiles[ti].n > 4;
      if (steady && last_launch >= 0 && cycle - last_launch != launch_interval(ti, this_wide)) begin
        gaps_bad++;
        $display("gap %0d at %0d (tile %0d index %0d pass %0d)", cycle - last_launch, cycle, ti,
                 vindex, vpass);
      end
      if (cycle - last_launch < 4) fail("launches closer than 4 cycles");
      if (last_wide && !this_wide && cycle - last_launch < MS_SPAN_SPLIT_GAP)
        fail($sformatf("split launch %0d cycles after a joined one", cycle - last_launch));
      if (steady && last_launch >= 0 && last_wide != this_wide) begin
        if (this_wide) to_joined++;
        else to_split++;
      end
      last_launch = cycle;
      last_wide   = this_wide;
      checks++;
      if (vindex != expect_index)
        fail($sformatf("index %0d expected %0d (tile %0d)", vindex, expect_index, ti));
      if (expect_index == 0 && expect_pass == 0) tile_start = cycle;
      if (ITERATIVE) note_launch(ti);
      if (vmarker) begin
        markers++;
        if (expect_pass != 0)
          fail($sformatf("marker after pass %0d of vector %0d", expect_pass - 1, expect_index));
        if (vpass != 0 || !vpass_last) fail("marker pass fields");
        if (vinfo_o !== (tiles[ti].info | KILL))
          fail($sformatf("marker info %h tile %h", vinfo_o, tiles[ti].info));
        if (!(tiles[ti].info[MS_TINFO_KILL] || tiles[ti].info[MS_TINFO_EMPTY] || kill_cycle[tiles[ti].info[1:0]] < cycle))
          fail("marker for a live tile");
        credit_due.push_back(cycle + credit_delay + $urandom_range(credit_delay));
        expect_tile++;
        expect_index = 0;
      end else begin
        int yp[16];
        int sc, d, passes;
        data++;
        passes = tiles[ti].passes;
        layer_vectors[tiles[ti].n]++;
        if (!tiles[ti].info[MS_TINFO_RELOAD] && tiles[ti].wrec[passes*(expect_index%12)+expect_pass][32] < 2)
          small_exponents++;
        port_vectors[tiles[ti].m]++;
        if (tiles[ti].n > 4) wide_data++;
        if (tiles[ti].info[MS_TINFO_KILL] || tiles[ti].info[MS_TINFO_EMPTY])
          fail("data of a killed tile");
        if (expect_pass == 0 && kill_cycle[tiles[ti].info[1:0]] + MS_ROT_LATENCY8 + 2 < cycle)
          fail("data long after kill");
        if (vinfo_o !== tiles[ti].info) fail("data info");
        if (vpass != expect_pass || vpass_last != (expect_pass == passes - 1))
          fail($sformatf(
               "tile %0d vec %0d: pass %0d last %0d, expected pass %0d of %0d",
               ti,
               expect_index,
               vpass,
               vpass_last,
               expect_pass,
               passes
               ));
        sc = expect_index % 12;
        d  = passes * sc + expect_pass;
        // One vector read, or two for a vector of more than 8 words
        begin
          int words, reads;
          words = !tiles[ti].info[MS_TINFO_RELOAD] ? tiles[ti].m : (tiles[ti].n > 4) ? 16 : 8;
          reads = (words > 8) ? 2 : 1;
          for (int r = 0; r < reads; r++) begin
            if (read_runs.size() == 0) begin
              fail($sformatf("tile %0d vec %0d launched with %0d vector reads", ti, expect_index, r
                   ));
              break;
            end else begin
              int run;
              run = read_runs.pop_front();
              if (run != expect_index / MS_SUBCARRIERS)
                fail($sformatf(
                     "tile %0d vec %0d pass %0d read as run %0d", ti, expect_index, expect_pass, run
                     ));
            end
          end
          reads_checked++;
        end
        if (tiles[ti].info[MS_TINFO_RELOAD]) begin
          for (int l = 0; l < 16; l++)
          yp[l] = (l < 2 * tiles[ti].n) ? int'($signed(tiles[ti].yrec[expect_index][l][19:0])) : 0;
          reloads++;
          if (tiles[ti].n > 4) wide_reloads++;
        end else begin
          ms_model_rot_wide(tiles[ti].n, tiles[ti].m, tiles[ti].wrec[d], tiles[ti].qh[d],
                            tiles[ti].y[expect_index], yp);
        end
        if (ITERATIVE && tiles[ti].info[MS_TINFO_SPILL]) expect_spill(ti, expect_index, yp);
        for (int l = 0; l < 16; l++) begin
          checks++;
          if ($signed(vy[20*l+:20]) != yp[l])
            fail($sformatf(
                 "tile %0d vec %0d pass %0d level %0d: y' %0d model %0d",
                 ti,
                 expect_index,
                 expect_pass,
                 l,
                 $signed(
                     vy[20*l+:20]
                 ),
                 yp[l]
                 ));
        end
        checks++;
        if (vr !== tiles[ti].rrec[d])
          fail($sformatf(
               "R record of vec %0d pass %0d (N = %0d)", expect_index, expect_pass, tiles[ti].n));
        if (expect_pass < passes - 1) begin
          expect_pass++;
        end else begin
          passes_seen[passes]++;
          credit_due.push_back(cycle + credit_delay + $urandom_range(credit_delay));
          if (ITERATIVE && expect_index == 167 && tiles[ti].info[MS_TINFO_LAST])
            expect_end(tiles[ti].info[1:0]);
          expect_pass = 0;
          expect_index++;
          if (expect_index == 168) begin
            if (steady && cycle - tile_start != tile_interval(ti) * (168 * passes - 1)) begin
              tile_times_bad++;
              $display("tile %0d of %0d passes took %0d cycles", ti, passes, cycle - tile_start);
            end
            if (tiles[ti].info[MS_TINFO_PERMUTE]) permute_tiles[passes]++;
            if (tiles[ti].n > 4) wide_tiles++;
            expect_tile++;
            expect_index = 0;
          end
        end
      end
    end
  end

  function automatic int tile_interval(int ti);
    return (tiles[ti].n > 4) ? MS_VECTOR_CYCLES8 : MS_VECTOR_CYCLES;
  endfunction

  // At full rate a split launch after a joined one waits for the split
  // launch gap, and no other switch costs a cycle
  function automatic int launch_interval(int ti, bit wide);
    if (last_wide && !wide)
      return (MS_SPAN_SPLIT_GAP > MS_VECTOR_CYCLES) ? MS_SPAN_SPLIT_GAP : MS_VECTOR_CYCLES;
    return wide ? MS_VECTOR_CYCLES8 : tile_interval(ti);
  endfunction

  // --------------------------------------------------------------------------
  // Spill queue: expected entries from the launches, layout of the context
  // --------------------------------------------------------------------------
  typedef struct {
    bit is_end, first, last;
    logic [1:0] tag;
    logic [39:0] addr;
    logic [255:0] data;
  } beat_t;
  beat_t spill_expect[$];
  beat_t run_pending[$];
  logic [39:0] slot_ctx[4];
  bit slot_spill[4], slot_apri[4];
  int spill_beats = 0, spill_ends = 0, spill_ready_pct = 100, spill_hold = 0, last_tiles = 0;
  int tile_frame [$];  // frame of each tile, -1 for none
  int frame_words[$];  // words of each frame on chip
  bit frame_hold [$];  // words never arrive (frame of a tile killed early)
  int head_frame = 0, apri_pct = 0, apri_pulses = 0;
  bit apri_switch = 0;

  // Context of tile j: N up to 4 at 6144 j, R records of 2 beats at 64 sc
  // and y' records of 1 beat at 768 + 32 (12 t + sc); N above 4 at
  // 13824 j, R records of 8 beats at 256 sc and y' records of 2 beats at
  // 3072 + 64 (12 t + sc)
  function automatic logic [39:0] tile_base(int ti);
    return slot_ctx[tiles[ti].info[1:0]] +
        ((tiles[ti].n > 4) ? 40'd13824 : 40'd6144) * tiles[ti].info[10:2];
  endfunction

  int spill_wide_beats = 0;
  function automatic void expect_spill(int ti, int index, int yp[16]);
    beat_t b;
    int sc, r_beats, y_beats;
    bit wide;
    sc = index % 12;
    wide = tiles[ti].n > 4;
    r_beats = wide ? 8 : 2;
    y_beats = wide ? 2 : 1;
    b.is_end = 0;
    b.tag = tiles[ti].info[1:0];
    if (index < 12)
      for (int beat = 0; beat < r_beats; beat++) begin
        b.first = (beat == 0);
        b.last  = (beat == r_beats - 1);
        b.addr  = tile_base(ti) + 32 * r_beats * sc + 32 * beat;
        b.data  = tiles[ti].rrec[sc][256*beat+:256];
        spill_expect.push_back(b);
      end
    for (int beat = 0; beat < y_beats; beat++) begin
      b.first = (sc == 0 && beat == 0);
      b.last  = (sc == 11 && beat == y_beats - 1);
      b.addr  = tile_base(ti) + (wide ? 3072 : 768) + 32 * y_beats * index + 32 * beat;
      for (int l = 0; l < 8; l++) b.data[32*l+:32] = yp[8*beat+l];
      run_pending.push_back(b);
    end
    if (wide) spill_wide_beats += y_beats + ((index < 12) ? r_beats : 0);
    if (sc == 11) begin
      while (run_pending.size() > 0) spill_expect.push_back(run_pending.pop_front());
    end
  endfunction

  function automatic void expect_end(logic [1:0] tag);
    beat_t b;
    b.is_end = 1;
    b.first = 0;
    b.last = 0;
    b.tag = tag;
    b.addr = '0;
    b.data = '0;
    spill_expect.push_back(b);
  endfunction

  // A tile killed part way through queues no partial y' run. The frame of
  // a tile that owns one must have had the vector's word at issue, which
  // is MS_ROT_LATENCY cycles before the launch (MS_ROT_LATENCY8 for N
  // above 4), at every pass.
  int hist_frame[64], hist_avail[64];
  task automatic note_launch(int ti);
    int c;
    c = (cycle - ((tiles[ti].n > 4 && !vmarker) ? MS_ROT_LATENCY8 : MS_ROT_LATENCY)) % 64;
    if (vmarker) begin
      run_pending.delete();
      if (tiles[ti].info[MS_TINFO_LAST]) expect_end(tiles[ti].info[1:0]);
    end else if (tile_frame[ti] >= 0) begin
      checks++;
      if (hist_frame[c] != tile_frame[ti] || vindex >= hist_avail[c])
        fail($sformatf(
             "vector %0d pass %0d of frame %0d issued with frame %0d avail %0d",
             vindex,
             vpass,
             tile_frame[ti],
             hist_frame[c],
             hist_avail[c]
             ));
    end
  endtask

  logic  spill_held = 0;
  beat_t held;
  always @(posedge clk) begin
    if (spill_hold > 0) begin
      spill_ready <= 0;
      spill_hold--;
    end else if (ITERATIVE && spill_ready_pct < 100 && $urandom_range(999) == 0)
      spill_hold = $urandom_range(300, 40);
    else spill_ready <= ($urandom_range(99) < spill_ready_pct);
    if (rst_n) begin
      if (!ITERATIVE && (spill_valid || apri_next))
        fail("spill queue or a-priori activity in the uplink build");
      // valid is held with its entry until taken
      if (spill_held && (!spill_valid || spill_end !== held.is_end || spill_addr !== held.addr ||
                         spill_data !== held.data || spill_tag !== held.tag))
        fail("spill entry changed before it was taken");
      spill_held <= spill_valid && !spill_ready;
      held.is_end = spill_end;
      held.addr = spill_addr;
      held.data = spill_data;
      held.tag = spill_tag;
      if (spill_valid && spill_ready) begin
        beat_t e;
        spill_beats++;
        checks++;
        if (spill_expect.size() == 0)
          fail($sformatf("spill entry not expected: end %0d addr %h", spill_end, spill_addr));
        else begin
          e = spill_expect.pop_front();
          if (spill_end !== e.is_end || spill_tag !== e.tag)
            fail($sformatf(
                 "spill entry end %0d tag %0d, expected end %0d tag %0d",
                 spill_end,
                 spill_tag,
                 e.is_end,
                 e.tag
                 ));
          else if (e.is_end) begin
            spill_ends++;
            if (spill_strb !== '0) fail("job end with strobes");
          end else begin
            if (spill_addr !== e.addr)
              fail($sformatf("spill address %h expected %h", spill_addr, e.addr));
            if (spill_data !== e.data)
              fail($sformatf("spill data at %h: %h expected %h", spill_addr, spill_data, e.data));
            if (spill_first !== e.first || spill_last !== e.last)
              fail($sformatf("spill run flags at %h", spill_addr));
            if (spill_strb !== '1) fail("spill beat strobes");
          end
          if (spill_stats !== '0) fail("spill statistics not zero");
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // A-priori input: frames in tile order, words arriving at random
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    hist_frame[cycle%64] <= apri_switch ? -1 : head_frame;
    hist_avail[cycle%64] <= apri_avail;
    if (rst_n) begin
      // Words arrive a few at a time, at most the 168 of a frame
      for (int f = head_frame; f < head_frame + 2 && f < frame_words.size(); f++) begin
        if (!frame_hold[f] && frame_words[f] < 168 && $urandom_range(99) < apri_pct) begin
          frame_words[f] += $urandom_range(8, 1);
          if (frame_words[f] > 168) frame_words[f] = 168;
        end
      end
      // The count shows the next frame from the second cycle after the pulse
      if (apri_next) begin
        apri_pulses++;
        if (head_frame >= frame_words.size()) fail("a-priori pulse with no frame");
        apri_switch <= 1;
      end else if (apri_switch) begin
        apri_switch <= 0;
        head_frame  <= head_frame + 1;
        apri_avail  <= (head_frame + 1 < frame_words.size()) ? frame_words[head_frame+1] : 0;
      end else begin
        apri_avail <= (head_frame < frame_words.size()) ? frame_words[head_frame] : 0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tiles and jobs
  // --------------------------------------------------------------------------
  // A tile of a PERMUTE job that is live when its decompositions start has
  // N parts. A tile already killed or EMPTY then has one, and a kill that
  // comes later does not change that.
  function automatic void make_tile(int tag, logic [INFO_W-1:0] flags, int tile_no, bit hold = 0);
    tile_t t;
    int h[256];
    int q2h[128];
    int amp;
    bit tiny;
    int unsigned noise;
    t.info = flags;
    t.info[1:0] = tag;
    t.info[10:2] = tile_no;
    if (ITERATIVE && slot_spill[tag]) t.info[MS_TINFO_SPILL] = 1;
    t.info[MS_TINFO_PERMUTE] = slot_permute[tag] && !flags[MS_TINFO_EMPTY];
    if (flags[MS_TINFO_LAST]) last_tiles++;
    t.n = slot_n[tag];
    t.m = slot_m[tag];
    t.mod = desc[512*tag+40+:2];
    t.passes = t.info[MS_TINFO_PERMUTE] ? t.n : 1;
    t.live_parts = t.info[MS_TINFO_PERMUTE] ? t.n : (t.n > 4) ? 4 : (t.m > 8) ? 2 : 1;
    t.parts = (flags[MS_TINFO_KILL] || flags[MS_TINFO_EMPTY]) ? 1 : t.live_parts;
    for (int sc = 0; sc < 12; sc++) begin
      // One subcarrier in about 16 has a channel and sigma so small that the
      // block exponent is 0 or 1, where y' is shifted left
      tiny = ($urandom_range(15) == 0);
      amp  = tiny ? 1 : 1 << $urandom_range(15, 4);
      for (int i = 0; i < 256; i++) begin
        h[i] = $signed($urandom_range(2 * amp)) - amp;
        if (h[i] > 32767) h[i] = 32767;
      end
      noise = ($urandom & 32'hFFFF0000) | (tiny ? $urandom_range(8, 1) : $urandom_range(4000, 1));
      for (int rho = 0; rho < t.passes; rho++) begin
        int d;
        d = t.passes * sc + rho;
        void'(ms_model_qr_wide(
            t.n, t.m, t.mod, h, noise, t.info[MS_TINFO_PERMUTE] ? rho : -1, t.wrec[d], t.qh[d], q2h
        ));
        t.rrec[d] = pack_record(t.n, t.wrec[d]);
      end
    end
    for (int v = 0; v < 168; v++)
    for (int i = 0; i < 32; i++) t.y[v][i] = $signed($urandom_range(65535)) - 32768;
    // y' records: 20-bit levels under noise in bits 31:20 and in the levels
    // at or above 2N, which ms_rot ignores
    for (int v = 0; v < 168; v++) for (int l = 0; l < 16; l++) t.yrec[v][l] = $urandom;
    if (ITERATIVE && slot_apri[tag] && !flags[MS_TINFO_EMPTY]) begin
      tile_frame.push_back(frame_words.size());
      frame_words.push_back(0);
      frame_hold.push_back(hold);
    end else tile_frame.push_back(-1);
    tiles.push_back(t);
  endfunction

  // The R record in its memory format from the model's record: 512 bits for
  // N up to 4 and 2048 bits above, bits past the fields zero
  function automatic logic [2047:0] pack_record(int n, int unsigned wrec[96]);
    logic [2047:0] r;
    int pair;
    r = '0;
    pair = 0;
    if (n <= 4) begin
      for (int k = 0; k < 4; k++) begin
        r[16*k+:16] = wrec[k][15:0];
        r[256+16*k+:16] = wrec[8+k][15:0];
        r[320+4*k+:4] = wrec[16+k][3:0];
        r[336+2*k+:2] = wrec[24+k][1:0];
      end
      for (int k = 0; k < 4; k++)
      for (int j = k + 1; j < 4; j++) begin
        r[64+32*pair+:32] = {wrec[36+2*wide_pair(k, j)+1][15:0], wrec[36+2*wide_pair(k, j)][15:0]};
        pair++;
      end
      r[344+:5]  = wrec[32][4:0];
      r[352+:20] = wrec[33][19:0];
      r[384+:32] = wrec[34];
    end else begin
      for (int k = 0; k < 8; k++) begin
        r[16*k+:16] = wrec[k][15:0];
        r[1024+16*k+:16] = wrec[8+k][15:0];
        r[1152+4*k+:4] = wrec[16+k][3:0];
        r[1184+3*k+:3] = wrec[24+k][2:0];
      end
      for (int k = 0; k < 8; k++)
      for (int j = k + 1; j < 8; j++) begin
        r[128+32*pair+:32] = {wrec[36+2*wide_pair(k, j)+1][15:0], wrec[36+2*wide_pair(k, j)][15:0]};
        pair++;
      end
      r[1208+:5]  = wrec[32][4:0];
      r[1216+:20] = wrec[33][19:0];
      r[1248+:32] = wrec[34];
    end
    return r;
  endfunction

  // Place of r_kj (k < j < 8) in the model's record, row by row
  function automatic int wide_pair(int k, int j);
    int index;
    index = 0;
    for (int row = 0; row < k; row++) index += 7 - row;
    return index + j - k - 1;
  endfunction

  // N = 0 picks N at random
  // M = 0 picks M at random from N to 8, or to 16 when N is above 4
  task automatic set_slot(int s, bit spill = 0, bit apri = 0, bit permute = 0, int n = 0,
                          int m = 0);
    slot_n[s] = (n > 0) ? n : $urandom_range(4, 1);
    slot_m[s] = (m > 0) ? m : $urandom_range((slot_n[s] > 4) ? 16 : 8, slot_n[s]);
    desc[512*s+:512] = {16{$urandom}};
    desc[512*s+MS_D_N_LSB+:MS_D_N_W] = MS_D_N_W'(slot_n[s]);
    desc[512*s+MS_D_M_LSB+:MS_D_M_W] = MS_D_M_W'(slot_m[s] % 16);
    desc[512*s+MS_D_M_HI] = slot_m[s] / 16;
    desc[512*s+MS_D_FLAG_PERMUTE] = permute;
    slot_permute[s] = permute;
    if (ITERATIVE) begin
      // CTX_BASE is 64-byte aligned, at times just below a 4 KB page
      slot_ctx[s] = {$urandom, $urandom} & 40'hFF_FFFF_FFC0;
      if ($urandom_range(1)) slot_ctx[s][11:6] = 6'h3F;
      desc[512*s+MS_D_CTX_LO_LSB+:32] = slot_ctx[s][31:0];
      desc[512*s+MS_D_CTX_HI_LSB+:8] = slot_ctx[s][39:32];
      desc[512*s+MS_D_FLAG_SPILL] = spill;
      desc[512*s+MS_D_FLAG_RELOAD] = 0;
      desc[512*s+MS_D_FLAG_APRIORI] = apri;
      slot_spill[s] = spill;
      slot_apri[s] = apri;
    end
  endtask

  task automatic wait_tiles(int count, int limit);
    for (int w = 0; w < limit && expect_tile != count; w++) @(negedge clk);
    if (expect_tile != count)
      fail($sformatf("stalled at tile %0d index %0d", expect_tile, expect_index));
  endtask

  task automatic check_gaps(string phase);
    $display("%s: %0d launches, %0d bad gaps, %0d tiles off their interval", phase, phase_launches,
             gaps_bad, tile_times_bad);
    if (gaps_bad != 0) fail($sformatf("launch gaps at full rate in %s", phase));
    if (tile_times_bad != 0) fail($sformatf("tile times off their interval in %s", phase));
  endtask

  task automatic steady_start();
    phase_launches = 0;
    gaps_bad = 0;
    tile_times_bad = 0;
    last_launch = -100;
    wait (vvalid);
    @(negedge clk);
    steady = 1;
  endtask

  // A kill of one slot when the launches reach a pass of a vector of a tile,
  // cleared once the tile named last has ended
  task automatic kill_at(int tile_no, int index, int pass, int tag, int last_tile);
    wait (expect_tile == tile_no && expect_index == index && expect_pass == pass);
    kill[tag] = 1;
    kill_cycle[tag] = cycle;
    wait (expect_tile == last_tile + 1);
    kill[tag] = 0;
    kill_cycle[tag] = 1 << 30;
  endtask

  // Every output is idle while rst_n is low, and the testbench drops its own
  // state with the block's
  task automatic reset_block(int cycles);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) begin
      @(negedge clk);
      checks++;
      if (vvalid || spill_valid || apri_next || vec_done || dec_done || vec_rd_en || q_rd_en || r_rd_en)
        fail("output active in reset");
    end
    tiles.delete();
    tile_frame.delete();
    frame_words.delete();
    frame_hold.delete();
    vec_fill = 0;
    dec_fill = 0;
    expect_tile = 0;
    expect_index = 0;
    expect_pass = 0;
    vfull = '{default: 0};
    dfull = '{default: 0};
    vfp = 0;
    vdp = 0;
    vruns = '{'0, '0};
    run_left = '{0, 0};
    landings.delete();
    read_runs.delete();
    dfp = 0;
    ddp = 0;
    dec_part_no = 0;
    parts_held = 0;
    spill_expect.delete();
    run_pending.delete();
    credit_due.delete();
    head_frame = 0;
    apri_switch = 0;
    apri_avail = 0;
    spill_held = 0;
    last_launch = -100;
    last_wide = 0;
    kill = 0;
    spill_ends = 0;
    last_tiles = 0;
    apri_pulses = 0;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int base;
    for (int s = 0; s < 4; s++) set_slot(s, s != 1, 0);
    // phase 1: full rate, mixed jobs, no kills
    for (int i = 0; i < 6; i++)
    make_tile($urandom_range(3), (i == 5 || (ITERATIVE && i == 2)) ? LAST : '0, i);
    fill_delay = 100;
    repeat (3) @(negedge clk);
    rst_n = 1;
    steady_start();
    wait (expect_tile == 6);
    steady = 0;
    check_gaps("phase 1");
    // phase 2: killed and empty tiles, slow fills, scarce credits, kill mid
    // tile, spill queue stalls
    credit_delay = 200;
    fill_delay = 3;
    spill_ready_pct = 30;
    make_tile(0, KILL, 0);
    make_tile(1, KILL | LAST | EMPTY, 0);
    make_tile(2, '0, 1);
    make_tile(3, '0, 2);
    make_tile(3, LAST, 3);
    make_tile(0, '0, 4);
    wait (expect_tile == 8 && expect_index == 20);
    kill[3] = 1;
    kill_cycle[3] = cycle;
    kill[2] = 1;
    kill_cycle[2] = cycle;
    wait (expect_tile == 11);
    kill = 0;
    kill_cycle = '{default: 1 << 30};
    wait_tiles(12, 20000);
    base = 12;

    // phase P1: PERMUTE tiles of every N at full rate, between normal
    // tiles, so that the mode switches both ways with no bubble
    credit_delay = 30;
    fill_delay = 100;
    spill_ready_pct = 100;
    for (int w = 0; w < 20000 && (spill_expect.size() != 0 || credit_due.size() != 0); w++)
    @(negedge clk);
    set_slot(0, 0, 0, 0);
    set_slot(1, 0, 0, 1, 1);
    set_slot(2, 0, 0, 1, 2);
    set_slot(3, 0, 0, 1, 3);
    make_tile(0, '0, 20);
    make_tile(1, '0, 21);
    make_tile(2, '0, 22);
    make_tile(0, '0, 23);
    make_tile(3, '0, 24);
    make_tile(2, LAST, 25);
    steady_start();
    wait_tiles(base + 6, 40000);
    steady = 0;
    check_gaps("phase P1");
    base += 6;
    set_slot(1, 0, 0, 1, 4);
    set_slot(2, 0, 0, 0);
    make_tile(1, '0, 26);
    make_tile(3, '0, 27);
    make_tile(2, '0, 28);
    make_tile(1, LAST, 29);
    steady_start();
    wait_tiles(base + 4, 40000);
    steady = 0;
    check_gaps("phase P1, N = 4");
    base += 4;

    // phase P2: PERMUTE tiles killed by their record, killed after their
    // parts were decided, and killed part way through; slow fills and
    // scarce credits, so that the nine parts fill and the store wraps
    credit_delay = 150;
    fill_delay   = 20;
    set_slot(0, 0, 0, 1, 4);
    set_slot(1, 0, 0, 1, 3);
    set_slot(2, 0, 0, 1, 2);
    set_slot(3, 0, 0, 0);
    make_tile(0, '0, 0);
    make_tile(1, KILL, 1);
    make_tile(2, '0, 2);
    make_tile(3, '0, 3);
    make_tile(1, '0, 4);
    make_tile(0, '0, 5);
    make_tile(2, '0, 6);
    make_tile(0, LAST, 7);
    make_tile(1, LAST, 8);
    kill_at(base + 2, 0, 1, 2, base + 2);
    kill_at(base + 3, 100, 0, 1, base + 4);
    kill_at(base + 5, 37, 2, 0, base + 5);
    kill_at(base + 6, 90, 1, 2, base + 6);
    wait_tiles(base + 9, 400000);
    base += 9;
    $display("permute: tiles of N = 1 to 4: %0d %0d %0d %0d, at most %0d parts held, %0d wraps",
             permute_tiles[1], permute_tiles[2], permute_tiles[3], permute_tiles[4],
             most_parts_held, dec_wraps);
    for (int n = 1; n <= 4; n++)
    if (permute_tiles[n] == 0) fail($sformatf("no whole PERMUTE tile of N = %0d", n));
    if (most_parts_held != PARTS) fail($sformatf("at most %0d parts held", most_parts_held));
    if (dec_wraps == 0) fail("no tile across the last part");

    // phase R1: runs that land late and out of order, then in reverse order,
    // with normal and PERMUTE tiles and plenty of credits
    credit_delay = 30;
    fill_delay   = 100;
    set_slot(0, 0, 0, 0);
    set_slot(1, 0, 0, 1, 2);
    set_slot(2, 0, 0, 0);
    set_slot(3, 0, 0, 0);
    run_mode = 1;
    run_late = 900;
    make_tile(0, '0, 30);
    make_tile(1, '0, 31);
    make_tile(2, '0, 32);
    make_tile(3, LAST, 33);
    wait_tiles(base + 4, 60000);
    base += 4;
    run_mode = 2;
    run_late = 700;
    make_tile(2, '0, 34);
    make_tile(1, '0, 35);
    make_tile(0, LAST, 36);
    wait_tiles(base + 3, 60000);
    base += 3;

    // phase R2: a kill while ms_rot waits for run 0 of the tile, which lands
    // after the tile has been drained with a marker
    run_late = 1300;
    make_tile(3, '0, 37);
    make_tile(3, LAST, 38);
    make_tile(0, '0, 39);
    wait (expect_tile == base && vfull[vdp] && !vruns[vdp][0]);
    repeat (20) @(negedge clk);
    kill[3] = 1;
    kill_cycle[3] = cycle;
    wait (expect_tile == base + 2);
    kill[3] = 0;
    kill_cycle = '{default: 1 << 30};
    wait_tiles(base + 3, 60000);
    base += 3;
    $display("runs: %0d launches right after their run landed, %0d runs ahead of an earlier one",
             run_waits, runs_ahead);
    if (run_waits == 0) fail("no launch waited for its run");
    if (runs_ahead == 0) fail("no run landed ahead of an earlier one");

    // phase R3: runs that land late and out of order but in time, at full
    // rate from the second tile
    run_mode = 1;
    run_late = 250;
    make_tile(0, '0, 40);
    make_tile(1, '0, 41);
    make_tile(2, '0, 42);
    make_tile(1, '0, 43);
    make_tile(0, LAST, 44);
    wait (expect_tile == base + 1);
    steady_start();
    wait_tiles(base + 5, 40000);
    steady = 0;
    check_gaps("phase R3");
    base += 5;
    run_mode = 0;

    // phase W1: tiles of more than 4 layers or 8 ports at full rate, with
    // switches between 4- and 8-cycle intervals both ways and a tile of
    // release 1.1 size between them
    credit_delay = 30;
    fill_delay = 100;
    for (int w = 0; w < 20000 && credit_due.size() != 0; w++) @(negedge clk);
    set_slot(0, 0, 0, 0, 8, 16);
    set_slot(1, 0, 0, 0, 4, 16);
    set_slot(2, 0, 0, 0, 6, 11);
    set_slot(3, 0, 0, 0, 3, 9);
    make_tile(0, '0, 50);
    make_tile(1, '0, 51);
    make_tile(2, LAST, 52);
    make_tile(3, '0, 53);
    make_tile(0, LAST, 54);
    make_tile(3, LAST, 55);
    steady_start();
    wait_tiles(base + 6, 60000);
    steady = 0;
    check_gaps("phase W1");
    base += 6;
    set_slot(2, 0, 0, 0, 4, 8);
    set_slot(3, 0, 0, 0, 5, 5);
    make_tile(1, LAST, 56);
    make_tile(2, LAST, 57);
    make_tile(3, '0, 58);
    make_tile(2, '0, 59);
    make_tile(3, LAST, 60);
    steady_start();
    wait_tiles(base + 5, 60000);
    steady = 0;
    check_gaps("phase W1, switches");
    base += 5;

    // phase W2: wide tiles killed by their record (one part, which ms_rot
    // learns from the store), killed after their parts were taken, killed
    // part way through, and EMPTY; slow fills and scarce credits, so that
    // the twelve parts fill and the store wraps
    credit_delay = 150;
    fill_delay = 20;
    most_parts_held = 0;
    dec_wraps = 0;
    set_slot(0, 0, 0, 0, 8, 16);
    set_slot(1, 0, 0, 0, 2, 13);
    set_slot(2, 0, 0, 0, 7, 8);
    set_slot(3, 0, 0, 0, 4, 7);
    make_tile(0, '0, 0);
    make_tile(1, KILL, 1);
    make_tile(0, KILL, 2);
    make_tile(2, '0, 3);
    make_tile(1, '0, 4);
    make_tile(0, '0, 5);
    make_tile(3, '0, 6);
    make_tile(2, KILL | LAST | EMPTY, 7);
    make_tile(2, '0, 8);
    make_tile(1, LAST, 9);
    make_tile(0, LAST, 10);
    make_tile(2, LAST, 11);
    make_tile(3, LAST, 12);
    kill_at(base + 3, 0, 0, 2, base + 3);
    kill_at(base + 5, 70, 0, 0, base + 5);
    wait_tiles(base + 13, 400000);
    base += 13;
    $display("wide: at most %0d parts held, %0d wraps", most_parts_held, dec_wraps);
    if (most_parts_held != PARTS) fail($sformatf("at most %0d parts held", most_parts_held));
    if (dec_wraps == 0) fail("no wide tile across the last part");

    if (ITERATIVE) begin
      // phase 3: reloaded tiles between computed ones at full rate
      credit_delay = 30;
      fill_delay = 100;
      spill_ready_pct = 100;
      for (int s = 0; s < 4; s++) set_slot(s, s != 1, 0);
      for (int w = 0; w < 20000 && (spill_expect.size() != 0 || credit_due.size() != 0); w++)
      @(negedge clk);
      make_tile(1, RELOAD, 5);
      make_tile(1, RELOAD, 6);
      make_tile(0, '0, 7);
      make_tile(1, RELOAD | LAST, 8);
      make_tile(2, LAST, 9);
      steady_start();
      wait_tiles(base + 5, 20000);
      steady = 0;
      check_gaps("phase 3");
      base += 5;
      if (reloads != 3 * 168) fail($sformatf("%0d reloaded vectors", reloads));
      // phase 4: a-priori words arriving at random, a killed frame tile
      // whose words never arrive, an EMPTY tile, spill stalls, and PERMUTE
      // tiles that read each word once per pass
      set_slot(1, 0, 1);
      set_slot(3, 0, 1);
      set_slot(2, 0, 1, 1, 3);
      apri_pct = 12;
      spill_ready_pct = 60;
      fill_delay = 50;
      make_tile(1, '0, 0);
      make_tile(3, '0, 0);
      make_tile(1, KILL, 1, 1);
      make_tile(2, '0, 0);
      make_tile(0, '0, 2);
      make_tile(1, RELOAD, 3);
      make_tile(2, LAST, 1);
      make_tile(3, KILL | LAST | EMPTY, 0);
      make_tile(1, LAST, 4);
      wait_tiles(base + 9, 120000);
      base += 9;
      for (int w = 0; w < 20000 && spill_expect.size() != 0; w++) @(negedge clk);
      if (spill_expect.size() != 0)
        fail($sformatf("%0d spill entries never sent", spill_expect.size()));
      if (apri_pulses != 7) fail($sformatf("%0d a-priori pulses for 7 frames", apri_pulses));
      if (spill_ends != last_tiles)
        fail($sformatf("%0d job ends on the spill queue, %0d expected", spill_ends, last_tiles));
      $display("spill: %0d entries, %0d job ends; a-priori: %0d frames", spill_beats, spill_ends,
               apri_pulses);

      // phase W3: 8-layer and 16-port SPILL tiles at full rate with the
      // spill queue always ready, so the spill buffer must never hold back
      // an issue at either interval, and a reloaded tile of 6 layers with
      // its y' records of 16 words
      credit_delay = 30;
      fill_delay = 100;
      spill_ready_pct = 100;
      apri_pct = 0;
      for (int w = 0; w < 20000 && (spill_expect.size() != 0 || credit_due.size() != 0); w++)
      @(negedge clk);
      set_slot(0, 1, 0, 0, 8, 16);
      set_slot(1, 1, 0, 0, 5, 7);
      set_slot(2, 0, 0, 0, 6, 12);
      set_slot(3, 1, 0, 0, 4, 16);
      make_tile(0, '0, 3);
      make_tile(1, LAST, 4);
      make_tile(3, '0, 5);
      make_tile(2, RELOAD, 6);
      make_tile(0, LAST, 7);
      make_tile(2, RELOAD | LAST, 8);
      make_tile(3, LAST, 9);
      steady_start();
      wait_tiles(base + 7, 60000);
      steady = 0;
      check_gaps("phase W3");
      base += 7;
      // and with spill stalls and a wide SPILL tile killed part way through
      spill_ready_pct = 40;
      make_tile(0, '0, 10);
      make_tile(0, '0, 11);
      make_tile(1, '0, 12);
      make_tile(0, LAST, 13);
      make_tile(1, LAST, 14);
      kill_at(base + 1, 50, 0, 0, base + 1);
      wait_tiles(base + 5, 200000);
      base += 5;
      for (int w = 0; w < 40000 && spill_expect.size() != 0; w++) @(negedge clk);
      if (spill_expect.size() != 0)
        fail($sformatf("%0d spill entries never sent in phase W3", spill_expect.size()));
      if (spill_ends != last_tiles)
        fail($sformatf("%0d job ends on the spill queue, %0d expected", spill_ends, last_tiles));
      $display("spill of 8-layer records: %0d beats; %0d vectors of 8-layer tiles reloaded",
               spill_wide_beats, wide_reloads);
      if (spill_wide_beats == 0) fail("no spill beat of an 8-layer tile");
      if (wide_reloads != 2 * 168) fail($sformatf("%0d wide vectors reloaded", wide_reloads));
      // phase 5: reset with launches and spill entries in flight, and tiles
      // waiting in the stores from the first cycle after the release
      set_slot(0, 1, 0);
      set_slot(1, 0, 1);
      set_slot(2, 0, 0, 1, 4);
      spill_ready_pct = 10;
      fill_delay = 100;
      apri_pct = 30;
      make_tile(0, '0, 10);
      make_tile(0, '0, 11);
      make_tile(1, LAST, 12);
      wait (expect_tile == base + 1 && expect_index == 30);
      if (spill_expect.size() == 0) fail("no spill entry in flight at the reset");
      reset_block(3);
      make_tile(0, '0, 0);
      make_tile(1, RELOAD, 1);
      make_tile(2, '0, 0);
      make_tile(1, LAST, 2);
      make_tile(0, LAST, 3);
      @(negedge clk);
      rst_n = 1;
      spill_ready_pct = 60;
      wait_tiles(5, 40000);
      for (int w = 0; w < 20000 && spill_expect.size() != 0; w++) @(negedge clk);
      if (spill_expect.size() != 0)
        fail($sformatf("%0d spill entries never sent after the reset", spill_expect.size()));
      if (apri_pulses != 2)
        fail($sformatf("%0d a-priori pulses for 2 frames after the reset", apri_pulses));
      if (spill_ends != last_tiles)
        fail($sformatf("%0d job ends after the reset, %0d expected", spill_ends, last_tiles));
    end else begin
      // Reset while a PERMUTE tile runs, then a PERMUTE tile waiting in the
      // stores from the first cycle after the release
      set_slot(0, 0, 0, 1, 3);
      fill_delay   = 100;
      credit_delay = 30;
      make_tile(0, '0, 0);
      make_tile(0, LAST, 1);
      wait (expect_tile == base + 1 && expect_index == 50 && expect_pass == 1);
      reset_block(3);
      make_tile(0, '0, 0);
      make_tile(0, LAST, 1);
      @(negedge clk);
      rst_n = 1;
      wait_tiles(2, 20000);
    end
    if (dec_tiles_freed == 0 || parts_held != 0)
      fail($sformatf(
           "%0d decomposition tiles freed, %0d parts still held", dec_tiles_freed, parts_held));
    $display(
        "tb_ms_rot: %0d launches (%0d data, %0d markers), passes of N = 1 to 4 vectors: %0d %0d %0d %0d",
        launches, data, markers, passes_seen[1], passes_seen[2], passes_seen[3], passes_seen[4]);
    $display("tb_ms_rot: %0d vectors of more than 4 layers in %0d whole tiles", wide_data,
             wide_tiles);
    $display("tb_ms_rot: %0d switches to split and %0d to joined at full rate", to_split,
             to_joined);
    if (to_split == 0 || to_joined == 0) fail("no switch between split and joined at full rate");
    for (int n = 1; n <= 8; n++)
    if (layer_vectors[n] == 0) fail($sformatf("no vector of %0d layers", n));
    $display("tb_ms_rot: %0d vectors rotated with a block exponent below 2", small_exponents);
    if (small_exponents == 0) fail("no vector with a block exponent below 2");
    foreach (WIDE_PORTS[i])
    if (port_vectors[WIDE_PORTS[i]] == 0) fail($sformatf("no vector of %0d ports", WIDE_PORTS[i]));
    if (reads_checked != data || read_runs.size() != 0)
      fail(
          $sformatf(
          "%0d vectors read for %0d launches, %0d reads left", reads_checked, data, read_runs.size()
          ));
    $display("tb_ms_rot: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
  initial begin
    #8000000;
    $fatal(1, "watchdog");
  end
endmodule
