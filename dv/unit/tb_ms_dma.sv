// ============================================================================
// tb_ms_dma.sv : ms_dma against an AXI4 memory and tile store models
// ============================================================================

module tb_ms_dma;

  `include "ms_defs.vh"

`ifdef MS_DMA_UPLINK
  localparam int ITERATIVE = 0;
`else
  localparam int ITERATIVE = 1;
`endif

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int K_DESC = 0;
  localparam int K_CHN = 1;
  localparam int K_VEC = 2;
  localparam int K_LLR = 3;
  localparam int K_SPILL = 4;
  localparam int K_CMPL = 5;

  localparam int S_CHN = 0;
  localparam int S_VEC = 1;

  localparam int H_FREE = 0;
  localparam int H_FILLING = 1;
  localparam int H_FULL = 2;

  // Store halves of the microarchitecture (section 4): 336 and 193 rows of
  // eight banks, the noise word after 12 channels of 16 by 8
  localparam int VEC_WORDS = 2688;
  localparam int CHN_WORDS = 1537;
  localparam int NOISE_WORD = 1536;
  localparam int VEC_ROW_BITS = 9;
  localparam int CHN_ROW_BITS = 8;
  localparam int ERROR_LIMIT = 20;
  localparam logic [MS_TINFO_W-1:0] KILL_BIT = MS_TINFO_W'(1) << MS_TINFO_KILL;

  localparam longint DESC_BASE = 40'h00_9000_0000;
  localparam longint CMPL_BASE = 40'h00_8000_0000;
  localparam longint PAGE = 4096;

  localparam int MODE_MIXED = 0;
  localparam int MODE_TAGS = 1;
  localparam int MODE_PAGES = 2;
  localparam int MODE_RATE = 3;
  localparam int MODE_PORTS16 = 4;
  localparam int MODE_SPILL8 = 5;

  // Tile times of the search and the decomposition at one vector per 4 cycles
  localparam int VEC_TILE_CYCLES = MS_TILE_VECTORS * MS_VECTOR_CYCLES;
  localparam int CHN_TILE_CYCLES = 576;
  localparam int RATE_TILES = 24;

  // The decomposition of a tile ends 11 intervals of 48 cycles and its
  // latency after ms_sqrd takes the channel half, at most two tile times
  // (microarchitecture, section 6). A tile's first launch waits for it.
  localparam int DECOMPOSITION_LEAD = 2 * VEC_TILE_CYCLES;

  // Cycles from the first spill beat until the write channel moves
  localparam int SPILL_START = 8;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int     knob_jobs = 24;
  int     knob_watchdog = 300000;
  int     knob_lat_min = 2;
  int     knob_lat_max = 150;
  int     knob_ar_ready = 70;
  int     knob_r_valid = 80;
  int     knob_aw_ready = 70;
  int     knob_w_ready = 75;
  int     knob_b_delay = 40;
  int     knob_rd_err = 15;
  int     knob_wr_err = 10;
  int     knob_cmpl_err = 40;
  int     knob_drain_max = 80;
  int     knob_fetches = 24;
  int     knob_aborts = 3;
  int     knob_rate_latency = 200;

  // Ports of the rate episode, gaps in the spill stream, and LLR runs held
  // until the job's spill has been sent
  int     rate_ports = 8;
  bit     spill_gaps = 1'b1;
  bit     llr_after_spill = 1'b0;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  logic [   MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  logic [             MS_SLOTS-1:0] regs_slot_kill;
  logic                             jobq_fetch_valid;
  logic                             dma_fetch_ready;
  logic [            MS_AXI_AW-1:0] jobq_fetch_addr;
  logic [             MS_TAG_W-1:0] jobq_fetch_entry;
  logic                             dma_desc_valid;
  logic [             MS_TAG_W-1:0] dma_desc_entry;
  logic                             dma_desc_beat;
  logic [            MS_AXI_DW-1:0] dma_desc_data;
  logic [        MS_DMA_RESP_W-1:0] dma_desc_resp;
  logic                             jobq_tile_valid;
  logic                             dma_tile_ready;
  logic [           MS_TINFO_W-1:0] jobq_tile_info;
  logic                             jobq_cmpl_valid;
  logic                             dma_cmpl_ready;
  logic [            MS_AXI_AW-1:0] jobq_cmpl_addr;
  logic [            MS_CMPL_W-1:0] jobq_cmpl_data;
  logic                             dma_cmpl_done;
  logic [        MS_DMA_RESP_W-1:0] dma_cmpl_resp;
  logic                             dma_end_valid;
  logic [             MS_TAG_W-1:0] dma_end_tag;
  logic [       MS_DMA_STATS_W-1:0] dma_end_stats;
  logic [             MS_SLOTS-1:0] dma_wr_busy;
  logic [             MS_SLOTS-1:0] dma_rd_busy;
  logic [             MS_BANKS-1:0] dma_vec_wr_en;
  logic                             dma_vec_wr_half;
  logic [MS_BANKS*MS_VEC_ROW_W-1:0] dma_vec_wr_row;
  logic [            MS_AXI_DW-1:0] dma_vec_wr_data;
  logic [             MS_SYM_W-1:0] dma_vec_wr_sym;
  logic [             MS_BANKS-1:0] dma_chn_wr_en;
  logic                             dma_chn_wr_half;
  logic [MS_BANKS*MS_CHN_ROW_W-1:0] dma_chn_wr_row;
  logic [            MS_AXI_DW-1:0] dma_chn_wr_data;
  logic                             tile_vec_fill_ready;
  logic                             dma_vec_fill_done;
  logic [           MS_TINFO_W-1:0] dma_vec_fill_info;
  logic [           MS_SYMBOLS-1:0] dma_vec_run_done;
  logic                             dma_vec_run_half;
  logic                             tile_chn_fill_ready;
  logic                             dma_chn_fill_done;
  logic [           MS_TINFO_W-1:0] dma_chn_fill_info;
  logic                             pack_wr_valid;
  logic                             dma_wr_ready;
  logic                             pack_wr_end;
  logic                             pack_wr_first;
  logic                             pack_wr_last;
  logic [             MS_TAG_W-1:0] pack_wr_tag;
  logic [            MS_AXI_AW-1:0] pack_wr_addr;
  logic [            MS_AXI_DW-1:0] pack_wr_data;
  logic [            MS_AXI_SW-1:0] pack_wr_strb;
  logic [       MS_DMA_STATS_W-1:0] pack_wr_stats;
  logic                             rot_spill_valid;
  logic                             dma_spill_ready;
  logic                             rot_spill_end;
  logic                             rot_spill_first;
  logic                             rot_spill_last;
  logic [             MS_TAG_W-1:0] rot_spill_tag;
  logic [            MS_AXI_AW-1:0] rot_spill_addr;
  logic [            MS_AXI_DW-1:0] rot_spill_data;
  logic [            MS_AXI_SW-1:0] rot_spill_strb;
  logic [       MS_DMA_STATS_W-1:0] rot_spill_stats;
  logic                             dma_err_valid;
  logic [    MS_DMA_ERR_CODE_W-1:0] dma_err_code;
  logic [             MS_TAG_W-1:0] dma_err_tag;
  logic [            MS_AXI_AW-1:0] dma_err_addr;
  logic [        MS_DMA_RESP_W-1:0] dma_err_resp;
  logic [           MS_AXI_IDW-1:0] axi_awid;
  logic [            MS_AXI_AW-1:0] axi_awaddr;
  logic [       MS_DMA_AXLEN_W-1:0] axi_awlen;
  logic [      MS_DMA_AXSIZE_W-1:0] axi_awsize;
  logic [     MS_DMA_AXBURST_W-1:0] axi_awburst;
  logic [     MS_DMA_AXCACHE_W-1:0] axi_awcache;
  logic [      MS_DMA_AXPROT_W-1:0] axi_awprot;
  logic                             axi_awvalid;
  logic                             axi_awready;
  logic [            MS_AXI_DW-1:0] axi_wdata;
  logic [            MS_AXI_SW-1:0] axi_wstrb;
  logic                             axi_wlast;
  logic                             axi_wvalid;
  logic                             axi_wready;
  logic [           MS_AXI_IDW-1:0] axi_bid;
  logic [        MS_DMA_RESP_W-1:0] axi_bresp;
  logic                             axi_bvalid;
  logic                             axi_bready;
  logic [           MS_AXI_IDW-1:0] axi_arid;
  logic [            MS_AXI_AW-1:0] axi_araddr;
  logic [       MS_DMA_AXLEN_W-1:0] axi_arlen;
  logic [      MS_DMA_AXSIZE_W-1:0] axi_arsize;
  logic [     MS_DMA_AXBURST_W-1:0] axi_arburst;
  logic [     MS_DMA_AXCACHE_W-1:0] axi_arcache;
  logic [      MS_DMA_AXPROT_W-1:0] axi_arprot;
  logic                             axi_arvalid;
  logic                             axi_arready;
  logic [           MS_AXI_IDW-1:0] axi_rid;
  logic [            MS_AXI_DW-1:0] axi_rdata;
  logic [        MS_DMA_RESP_W-1:0] axi_rresp;
  logic                             axi_rlast;
  logic                             axi_rvalid;
  logic                             axi_rready;

  ms_dma #(
      .ITERATIVE(ITERATIVE)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_slot_desc     (regs_slot_desc),
      .regs_slot_kill     (regs_slot_kill),
      .jobq_fetch_valid   (jobq_fetch_valid),
      .dma_fetch_ready    (dma_fetch_ready),
      .jobq_fetch_addr    (jobq_fetch_addr),
      .jobq_fetch_entry   (jobq_fetch_entry),
      .dma_desc_valid     (dma_desc_valid),
      .dma_desc_entry     (dma_desc_entry),
      .dma_desc_beat      (dma_desc_beat),
      .dma_desc_data      (dma_desc_data),
      .dma_desc_resp      (dma_desc_resp),
      .jobq_tile_valid    (jobq_tile_valid),
      .dma_tile_ready     (dma_tile_ready),
      .jobq_tile_info     (jobq_tile_info),
      .jobq_cmpl_valid    (jobq_cmpl_valid),
      .dma_cmpl_ready     (dma_cmpl_ready),
      .jobq_cmpl_addr     (jobq_cmpl_addr),
      .jobq_cmpl_data     (jobq_cmpl_data),
      .dma_cmpl_done      (dma_cmpl_done),
      .dma_cmpl_resp      (dma_cmpl_resp),
      .dma_end_valid      (dma_end_valid),
      .dma_end_tag        (dma_end_tag),
      .dma_end_stats      (dma_end_stats),
      .dma_wr_busy        (dma_wr_busy),
      .dma_rd_busy        (dma_rd_busy),
      .dma_vec_wr_en      (dma_vec_wr_en),
      .dma_vec_wr_half    (dma_vec_wr_half),
      .dma_vec_wr_row     (dma_vec_wr_row),
      .dma_vec_wr_data    (dma_vec_wr_data),
      .dma_vec_wr_sym     (dma_vec_wr_sym),
      .dma_chn_wr_en      (dma_chn_wr_en),
      .dma_chn_wr_half    (dma_chn_wr_half),
      .dma_chn_wr_row     (dma_chn_wr_row),
      .dma_chn_wr_data    (dma_chn_wr_data),
      .tile_vec_fill_ready(tile_vec_fill_ready),
      .dma_vec_fill_done  (dma_vec_fill_done),
      .dma_vec_fill_info  (dma_vec_fill_info),
      .dma_vec_run_done   (dma_vec_run_done),
      .dma_vec_run_half   (dma_vec_run_half),
      .tile_chn_fill_ready(tile_chn_fill_ready),
      .dma_chn_fill_done  (dma_chn_fill_done),
      .dma_chn_fill_info  (dma_chn_fill_info),
      .pack_wr_valid      (pack_wr_valid),
      .dma_wr_ready       (dma_wr_ready),
      .pack_wr_end        (pack_wr_end),
      .pack_wr_first      (pack_wr_first),
      .pack_wr_last       (pack_wr_last),
      .pack_wr_tag        (pack_wr_tag),
      .pack_wr_addr       (pack_wr_addr),
      .pack_wr_data       (pack_wr_data),
      .pack_wr_strb       (pack_wr_strb),
      .pack_wr_stats      (pack_wr_stats),
      .rot_spill_valid    (rot_spill_valid),
      .dma_spill_ready    (dma_spill_ready),
      .rot_spill_end      (rot_spill_end),
      .rot_spill_first    (rot_spill_first),
      .rot_spill_last     (rot_spill_last),
      .rot_spill_tag      (rot_spill_tag),
      .rot_spill_addr     (rot_spill_addr),
      .rot_spill_data     (rot_spill_data),
      .rot_spill_strb     (rot_spill_strb),
      .rot_spill_stats    (rot_spill_stats),
      .dma_err_valid      (dma_err_valid),
      .dma_err_code       (dma_err_code),
      .dma_err_tag        (dma_err_tag),
      .dma_err_addr       (dma_err_addr),
      .dma_err_resp       (dma_err_resp),
      .axi_awid           (axi_awid),
      .axi_awaddr         (axi_awaddr),
      .axi_awlen          (axi_awlen),
      .axi_awsize         (axi_awsize),
      .axi_awburst        (axi_awburst),
      .axi_awcache        (axi_awcache),
      .axi_awprot         (axi_awprot),
      .axi_awvalid        (axi_awvalid),
      .axi_awready        (axi_awready),
      .axi_wdata          (axi_wdata),
      .axi_wstrb          (axi_wstrb),
      .axi_wlast          (axi_wlast),
      .axi_wvalid         (axi_wvalid),
      .axi_wready         (axi_wready),
      .axi_bid            (axi_bid),
      .axi_bresp          (axi_bresp),
      .axi_bvalid         (axi_bvalid),
      .axi_bready         (axi_bready),
      .axi_arid           (axi_arid),
      .axi_araddr         (axi_araddr),
      .axi_arlen          (axi_arlen),
      .axi_arsize         (axi_arsize),
      .axi_arburst        (axi_arburst),
      .axi_arcache        (axi_arcache),
      .axi_arprot         (axi_arprot),
      .axi_arvalid        (axi_arvalid),
      .axi_arready        (axi_arready),
      .axi_rid            (axi_rid),
      .axi_rdata          (axi_rdata),
      .axi_rresp          (axi_rresp),
      .axi_rlast          (axi_rlast),
      .axi_rvalid         (axi_rvalid),
      .axi_rready         (axi_rready)
  );

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  int checks = 0;
  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors >= ERROR_LIMIT) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check(bit ok, string msg);
    if (ok) begin
      checks++;
    end else begin
      fail(msg);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Memory image
  // --------------------------------------------------------------------------
  // Read data is a fixed function of the word address, so every expected
  // word is computed from the layout rules alone.
  function automatic logic [31:0] mem_word(longint addr);
    logic [63:0] mix;
    mix = {26'd0, addr[39:2]} * 64'h9E37_79B9_7F4A_7C15;
    return mix[63:32] ^ mix[31:0] ^ {addr[39:32], 24'h5A_C3_96};
  endfunction

  function automatic logic [MS_AXI_DW-1:0] mem_beat(longint addr);
    logic [MS_AXI_DW-1:0] beat;
    for (int word = 0; word < 8; word++) begin
      beat[32*word+:32] = mem_word(addr + 4 * word);
    end
    return beat;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(99)) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Jobs and address regions
  // --------------------------------------------------------------------------
  typedef struct {
    bit valid;
    int id;
    int n;
    int m;
    int q;
    int rb;
    bit reload;
    bit spill;
    bit empty;
    bit prekill;
    bit permute;
    longint y_base;
    longint y_pitch;
    longint h_base;
    longint noise_base;
    longint ctx_base;
    longint llr_base;
    longint llr_pitch;
    longint cmpl_addr;
    logic [MS_AXI_DW-1:0] cmpl_data;
    logic [MS_DMA_STATS_W-1:0] stats;
    int tiles;
    int tiles_sent;
    bit killed;
    longint kill_cycle;
    bit read_error;
    bit write_error;
    bit llr_end_sent;
    bit spill_end_sent;
    bit end_seen;
    int ar_after_kill;
    int aw_after_kill;
    int ar_allowed;
    int aw_allowed;
    bit cmpl_done;
    logic [MS_DMA_RESP_W-1:0] cmpl_resp_expected;
    logic [MS_DMA_RESP_W-1:0] cmpl_resp;
  } job_t;

  typedef struct {
    longint low;
    longint high;
    int kind;
    int slot;
  } region_t;

  typedef struct {
    int slot;
    int id;
    logic [MS_TINFO_W-1:0] info;
  } tile_t;

  typedef struct {
    int slot;
    longint addr;
    int length;
  } run_t;

  typedef struct {
    int code;
    int tag;
    longint addr;
    logic [MS_DMA_RESP_W-1:0] resp;
  } err_t;

  job_t                     job                   [4];
  int                       job_hand              [4]                 [2];
  int                       job_beats             [4]                 [2];
  bit                       job_tile_error        [4]                 [2];
  logic    [ MS_DESC_W-1:0] slot_desc             [4];
  bit                       kill_request          [4];

  region_t                  rd_regions            [$];
  region_t                  wr_regions            [$];
  tile_t                    tile_expect_chn       [$];
  tile_t                    tile_expect_vec       [$];
  run_t                     wr_runs               [$];
  err_t                     err_expect            [$];
  logic    [           7:0] wr_expect             [longint];
  bit                       wr_seen               [longint];

  int                       epoch = 0;
  int                       next_slot = 0;
  int                       next_id = 0;
  int                       job_seq               [$];
  int                       jobs_done = 0;
  int                       fetches_done = 0;
  int                       seen_rd_errors = 0;
  int                       seen_wr_errors = 0;
  int                       seen_kills = 0;
  int                       seen_error_clash = 0;

  // Vector half whose record went to the drainer, until its last run
  bit                       vec_open              [2] = '{1'b0, 1'b0};
  tile_t                    vec_item              [2];
  logic    [MS_SYMBOLS-1:0] vec_handed            [2];
  int                       vec_fill_half = 0;
  int                       halves_both_open = 0;

  // Vector beats and failed reads of each tile, by job and tile
  int                       vec_tile_beats        [longint];
  bit                       vec_tile_error        [longint];
  bit                       run_failed            [longint];
  int                       runs_overtaken = 0;
  int                       runs_together = 0;

  // Return cycle of the last read of each run and of the first failed vector
  // read of each tile, by job, tile and run
  longint                   run_return            [longint];
  longint                   tile_fail_return      [longint];
  int                       runs_after_fail = 0;
  int                       reloads_narrow = 0;
  int                       reloads_wide = 0;
  int                       largest_chn_tiles = 0;

  // One read of this vector run of the first tile fails, and the runs
  // landed by the time it returns
  int                       force_error_run = -1;
  logic    [MS_SYMBOLS-1:0] landed_at_fail;
  bit                       fail_seen = 1'b0;

  assign regs_slot_desc = {slot_desc[3], slot_desc[2], slot_desc[1], slot_desc[0]};

  function automatic int find_rd_region(longint addr);
    for (int index = 0; index < rd_regions.size(); index++) begin
      if (addr >= rd_regions[index].low && addr < rd_regions[index].high) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic int find_wr_region(longint addr);
    for (int index = 0; index < wr_regions.size(); index++) begin
      if (addr >= wr_regions[index].low && addr < wr_regions[index].high) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic void add_region(bit write, longint low, longint high, int kind, int slot);
    region_t region;
    region.low  = low & ~longint'(31);
    region.high = (high + 31) & ~longint'(31);
    region.kind = kind;
    region.slot = slot;
    if (write) begin
      wr_regions.push_back(region);
    end else begin
      rd_regions.push_back(region);
    end
  endfunction

  function automatic void drop_regions(int slot);
    region_t kept[$];
    kept = {};
    foreach (rd_regions[index]) begin
      if (rd_regions[index].slot != slot) kept.push_back(rd_regions[index]);
    end
    rd_regions = kept;
    kept = {};
    foreach (wr_regions[index]) begin
      if (wr_regions[index].slot != slot) kept.push_back(wr_regions[index]);
    end
    wr_regions = kept;
  endfunction

  // Slot windows keep the regions of different jobs apart
  function automatic longint window(int slot, int kind);
    return (longint'(slot + 1) << 36) + (longint'(kind) << 32);
  endfunction

  function automatic longint pick_base(int slot, int kind, int align, bit near_page_end);
    longint base;
    if (near_page_end) begin
      base = window(slot, kind) + PAGE * rand_range(1, 64) - 4 * rand_range(1, 60);
    end else begin
      base = window(slot, kind) + 4 * rand_range(0, 1 << 18);
    end
    return base & ~longint'(align - 1);
  endfunction

  function automatic logic [MS_DESC_W-1:0] build_desc(job_t item);
    logic [MS_DESC_W-1:0] desc;
    desc = '0;
    desc[MS_D_RB_COUNT_LSB+:MS_D_RB_COUNT_W] = 9'(item.rb);
    desc[MS_D_N_LSB+:MS_D_N_W] = MS_D_N_W'(item.n);
    desc[MS_D_M_LSB+:MS_D_M_W] = 4'(item.m);
    desc[MS_D_M_HI] = item.m[4];
    desc[MS_D_FLAG_SPILL] = item.spill;
    desc[MS_D_FLAG_RELOAD] = item.reload;
    desc[MS_D_FLAG_PERMUTE] = item.permute;
    desc[MS_D_Y_LO_LSB+:32] = item.y_base[31:0];
    desc[MS_D_Y_HI_LSB+:8] = item.y_base[39:32];
    desc[MS_D_H_LO_LSB+:32] = item.h_base[31:0];
    desc[MS_D_H_HI_LSB+:8] = item.h_base[39:32];
    desc[MS_D_NOISE_LO_LSB+:32] = item.noise_base[31:0];
    desc[MS_D_NOISE_HI_LSB+:8] = item.noise_base[39:32];
    desc[MS_D_CTX_LO_LSB+:32] = item.ctx_base[31:0];
    desc[MS_D_CTX_HI_LSB+:8] = item.ctx_base[39:32];
    desc[MS_D_LLR_LO_LSB+:32] = item.llr_base[31:0];
    desc[MS_D_LLR_HI_LSB+:8] = item.llr_base[39:32];
    desc[MS_D_Y_PITCH_LSB+:32] = item.y_pitch[31:0];
    desc[MS_D_LLR_PITCH_LSB+:32] = item.llr_pitch[31:0];
    // Fields the DMA does not read carry noise
    desc[MS_D_COOKIE_LSB+:32] = $urandom;
    desc[MS_D_SPAN_LSB+:64] = {$urandom, $urandom};
    return desc;
  endfunction

  // --------------------------------------------------------------------------
  // Tile layout rules
  // --------------------------------------------------------------------------
  // Context tile of a job, from the interface specification (section 6.1):
  // 12 R records and then 168 y' records, both sized by N
  function automatic int ctx_stride(int slot);
    return (job[slot].n > 4) ? 13824 : 6144;
  endfunction

  function automatic int ctx_yrec_offset(int slot);
    return (job[slot].n > 4) ? 3072 : 768;
  endfunction

  function automatic int rrec_words(int slot);
    return (job[slot].n > 4) ? 64 : 16;
  endfunction

  function automatic int yrec_words(int slot);
    return (job[slot].n > 4) ? 16 : 8;
  endfunction

  function automatic longint ctx_tile(int slot, int tile);
    return job[slot].ctx_base + longint'(ctx_stride(slot)) * tile;
  endfunction

  // Memory byte address of the word at an offset of a tile half, or -1 when
  // the offset holds no word of the tile.
  function automatic longint word_source(int slot, int store, int tile, int offset);
    job_t item;
    int   run_words;
    item = job[slot];
    if (store == S_VEC) begin
      if (item.reload) begin
        if (offset >= MS_TILE_VECTORS * yrec_words(slot)) return -1;
        return ctx_tile(slot, tile) + ctx_yrec_offset(slot) + 4 * offset;
      end
      run_words = 12 * item.m;
      if (offset >= MS_SYMBOLS * run_words) return -1;
      return item.y_base + item.y_pitch * (offset / run_words) + 48 * item.m * tile +
             4 * (offset % run_words);
    end
    if (item.reload) begin
      if (offset >= MS_SUBCARRIERS * rrec_words(slot)) return -1;
      return ctx_tile(slot, tile) + 4 * offset;
    end
    if (offset == NOISE_WORD) return item.noise_base + 4 * tile;
    if (offset >= 12 * item.m * item.n) return -1;
    return item.h_base + 48 * item.m * item.n * tile + 4 * offset;
  endfunction

  function automatic int run_beats(longint addr, int words);
    return int'(((addr % 32) + 4 * words + 31) / 32);
  endfunction

  function automatic int tile_beats(int slot, int store, int tile);
    job_t item;
    int   beats;
    item  = job[slot];
    beats = 0;
    if (store == S_VEC) begin
      if (item.reload) begin
        return run_beats(ctx_tile(slot, tile) + ctx_yrec_offset(slot),
                         MS_TILE_VECTORS * yrec_words(slot));
      end
      for (int symbol = 0; symbol < MS_SYMBOLS; symbol++) begin
        beats += run_beats(item.y_base + item.y_pitch * symbol + 48 * item.m * tile, 12 * item.m);
      end
      return beats;
    end
    if (item.reload) begin
      return run_beats(ctx_tile(slot, tile), MS_SUBCARRIERS * rrec_words(slot));
    end
    return run_beats(
        item.h_base + 48 * item.m * item.n * tile, 12 * item.m * item.n
    ) + run_beats(
        item.noise_base + 4 * tile, 1
    );
  endfunction

  // Words of one symbol run in a vector half, and the first byte of run t of
  // a tile in memory. A reloaded tile has 14 runs of 12 y' records.
  function automatic int run_words(int slot);
    return job[slot].reload ? MS_SUBCARRIERS * yrec_words(slot) : 12 * job[slot].m;
  endfunction

  function automatic longint run_low(int slot, int tile, int run);
    if (job[slot].reload) begin
      return ctx_tile(slot, tile) + ctx_yrec_offset(slot) + 4 * run_words(slot) * run;
    end
    return job[slot].y_base + job[slot].y_pitch * run + 48 * job[slot].m * tile;
  endfunction

  function automatic longint run_key(int slot, int tile, int run);
    return (longint'(slot) << 20) | (longint'(tile) << 4) | longint'(run);
  endfunction

  // The same by job, with run 15 standing for the whole tile
  function automatic longint job_key(int slot, int tile, int run);
    return (longint'(job[slot].id) << 20) | (longint'(tile) << 4) | longint'(run);
  endfunction

  // --------------------------------------------------------------------------
  // Tile store model
  // --------------------------------------------------------------------------
  // Two halves per store in rotation, as ms_tile holds them. A full half is
  // drained in order after a random delay.
  int                    half_state     [2]           [2];
  int                    half_fill      [2];
  int                    half_drain     [2];
  int                    half_timer     [2];
  int                    drain_fixed    [2] = '{0, 0};
  int                    drained        [2] = '{0, 0};
  int                    starved        [2] = '{0, 0};
  int                    rate_tiles = 0;
  logic [MS_BANK_DW-1:0] store_word     [2]           [2] [VEC_WORDS];
  int                    store_count    [2]           [2] [VEC_WORDS];

  // Vector runs handed over per half, as the drainer sees them. At the rated
  // clock the drainer reads run t in cycles 48 t to 48 t + 47 of its tile
  // and waits while that run is not handed over. Its first tile starts at
  // the job's first launch.
  localparam int RUN_CYCLES = VEC_TILE_CYCLES / MS_SYMBOLS;
  logic   [MS_SYMBOLS-1:0] store_runs        [         2];
  int                      drain_pos = 0;
  int                      run_waits = 0;

  // Landing cycle of each run, and the least lead of a run over the cycle
  // in which the drainer first reads it
  longint                  land_cycle        [         2] [MS_SYMBOLS];
  longint                  run_lead_min = -1;
  longint                  first_launch = -1;
  longint                  chn_start         [RATE_TILES];
  longint                  vec_start         [RATE_TILES];

  assign tile_chn_fill_ready = rst_n && (half_state[S_CHN][half_fill[S_CHN]] == H_FILLING);
  assign tile_vec_fill_ready = rst_n && (half_state[S_VEC][half_fill[S_VEC]] == H_FILLING);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int store = 0; store < 2; store++) begin
        half_state[store][0] <= H_FILLING;
        half_state[store][1] <= H_FREE;
        half_fill[store]     <= 0;
        half_drain[store]    <= 0;
        half_timer[store]    <= 0;
      end
      store_runs <= '{'0, '0};
      drain_pos  <= 0;
    end else begin
      begin
        logic [MS_SYMBOLS-1:0] runs[2];
        runs = store_runs;
        if (dma_vec_fill_done) begin
          runs[half_fill[S_VEC]] = '0;
        end
        runs[dma_vec_run_half] |= dma_vec_run_done;
        store_runs <= runs;
        for (int run = 0; run < MS_SYMBOLS; run++) begin
          if (dma_vec_run_done[run]) begin
            land_cycle[dma_vec_run_half][run] <= cycle;
          end
        end
      end

      for (int store = 0; store < 2; store++) begin
        int next_state [2];
        int next_fill;
        int next_drain;
        int next_timer;
        bit done;
        done       = (store == S_CHN) ? dma_chn_fill_done : dma_vec_fill_done;
        next_state = half_state[store];
        next_fill  = half_fill[store];
        next_drain = half_drain[store];
        next_timer = half_timer[store];
        if (done && half_state[store][half_fill[store]] == H_FILLING) begin
          next_state[half_fill[store]] = H_FULL;
          next_fill = 1 - half_fill[store];
        end
        // A drain takes its time from the cycle its half is full. A vector
        // half is free only once every run of it has been handed over too.
        if (store == S_VEC && drain_fixed[store] > 0) begin
          if (first_launch >= 0 && cycle >= first_launch) begin
            if (half_state[store][half_drain[store]] != H_FULL ||
                !store_runs[half_drain[store]][drain_pos/RUN_CYCLES]) begin
              if (drained[store] < rate_tiles) run_waits <= run_waits + 1;
            end else if (drain_pos + 1 < VEC_TILE_CYCLES) begin
              if (drain_pos == 0 && drained[store] < rate_tiles) begin
                vec_start[drained[store]] <= cycle;
              end
              if (drain_pos % RUN_CYCLES == 0 && drained[store] < rate_tiles) begin
                longint lead;
                lead = cycle - land_cycle[half_drain[store]][drain_pos/RUN_CYCLES];
                if (run_lead_min < 0 || lead < run_lead_min) run_lead_min <= lead;
              end
              drain_pos <= drain_pos + 1;
            end else begin
              next_state[half_drain[store]] = H_FREE;
              next_drain = 1 - half_drain[store];
              drain_pos <= 0;
              drained[store] <= drained[store] + 1;
            end
          end
        end else if (half_state[store][half_drain[store]] == H_FULL) begin
          if (half_timer[store] == 0) begin
            next_timer = (drain_fixed[store] > 0) ? drain_fixed[store] :
                rand_range(1, knob_drain_max);
            // ms_sqrd takes the channel half, and the job's first launch
            // follows its first decomposition tile
            if (store == S_CHN && drain_fixed[store] > 0 && drained[store] < rate_tiles) begin
              chn_start[drained[store]] <= cycle;
              if (first_launch < 0) first_launch <= cycle + DECOMPOSITION_LEAD;
            end
          end else if (half_timer[store] == 1) begin
            if (store == S_VEC && !(&store_runs[half_drain[store]])) begin
              next_timer = 1;
            end else begin
              next_state[half_drain[store]] = H_FREE;
              next_drain = 1 - half_drain[store];
              next_timer = 0;
              // At the rated clock the next tile is full before this one drains
              if (drain_fixed[store] > 0 && drained[store] + 1 < rate_tiles &&
                half_state[store][1-half_drain[store]] != H_FULL) begin
                starved[store] <= starved[store] + 1;
              end
              drained[store] <= drained[store] + 1;
            end
          end else begin
            next_timer = half_timer[store] - 1;
          end
        end
        for (int half = 0; half < 2; half++) begin
          if (next_state[half] == H_FREE && next_fill == half) next_state[half] = H_FILLING;
        end
        half_state[store] <= next_state;
        half_fill[store]  <= next_fill;
        half_drain[store] <= next_drain;
        half_timer[store] <= next_timer;
      end
    end
  end

  // --------------------------------------------------------------------------
  // AXI4 memory model state
  // --------------------------------------------------------------------------
  bit                         rd_busy_tag            [32];
  longint                     rd_addr                [32];
  int                         rd_len                 [32];
  int                         rd_beat                [32];
  longint                     rd_ready_at            [32];
  int                         rd_error_beat          [32];
  logic   [MS_DMA_RESP_W-1:0] rd_error_resp          [32];
  int                         rd_kind                [32];
  int                         rd_slot                [32];
  int                         rd_vtile               [32];
  int                         rd_run                 [32];
  int                         runs_unplaced = 0;
  int                         rd_seq                 [32];
  int                         rd_seq_next = 0;
  bit                         rd_newest = 1'b0;
  int                         rd_outstanding = 0;
  int                         rd_outstanding_max = 0;
  bit                         rd_hold = 1'b0;
  bit                         r_taken = 1'b0;
  int                         r_candidates           [ $];

  typedef struct {
    longint addr;
    int len;
    int beats;
    int kind;
    int slot;
  } aw_t;

  typedef struct {
    longint ready_at;
    logic [MS_DMA_RESP_W-1:0] resp;
  } b_t;

  aw_t                        aw_queue            [$];
  b_t                         b_queue             [$];
  int                         wr_open = 0;
  bit                         b_taken = 1'b0;
  bit                         b_park = 1'b0;
  bit                         split_errors = 1'b0;
  longint                     b_release_at = 0;
  int                         b_sweep = 0;
  int                         report_delay = 0;
  longint                     rd_fail_cycle       [longint];

  bit                         fetch_busy          [4];
  longint                     fetch_addr          [4];
  int                         fetch_beat          [4];
  logic   [MS_DMA_RESP_W-1:0] fetch_resp          [4]       [2];

  // --------------------------------------------------------------------------
  // Memory model drive
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    if (!rst_n) begin
      axi_arready = 1'b0;
      axi_awready = 1'b0;
      axi_wready  = 1'b0;
      axi_rvalid  = 1'b0;
      axi_bvalid  = 1'b0;
      axi_rid     = '0;
      axi_rdata   = '0;
      axi_rresp   = '0;
      axi_rlast   = 1'b0;
      axi_bresp   = '0;
      axi_bid     = '0;
      r_taken     = 1'b0;
      b_taken     = 1'b0;
    end else begin
      axi_arready = chance(knob_ar_ready);
      axi_awready = chance(knob_aw_ready);
      axi_wready  = chance(knob_w_ready);

      // Read data: any tag whose latency has passed, one beat at a time, so
      // bursts of different tags interleave and overtake each other
      if (!axi_rvalid || r_taken) begin
        r_taken    = 1'b0;
        axi_rvalid = 1'b0;
        if (!rd_hold && chance(knob_r_valid)) begin
          r_candidates = {};
          for (int tag = 0; tag < 32; tag++) begin
            if (rd_busy_tag[tag] && rd_ready_at[tag] <= cycle) r_candidates.push_back(tag);
          end
          if (r_candidates.size() > 0) begin
            int tag;
            int beat;
            tag = r_candidates[$urandom_range(r_candidates.size()-1)];
            if (rd_newest) begin
              foreach (r_candidates[index]) begin
                if (rd_seq[r_candidates[index]] > rd_seq[tag]) tag = r_candidates[index];
              end
            end
            beat      = rd_beat[tag];
            axi_rid   = 5'(tag);
            axi_rdata = mem_beat(rd_addr[tag] + 32 * beat);
            axi_rlast = (beat == rd_len[tag]);
            axi_rresp = MS_RESP_OKAY;
            if (rd_error_beat[tag] >= 0 && beat == rd_error_beat[tag]) begin
              axi_rresp = rd_error_resp[tag];
            end else if (rd_error_beat[tag] >= 0 && beat > rd_error_beat[tag] && chance(50)) begin
              axi_rresp = chance(50) ? MS_RESP_SLVERR : MS_RESP_DECERR;
            end
            if (rd_kind[tag] == K_DESC) begin
              int entry;
              entry = int'((rd_addr[tag] - DESC_BASE) >> 20);
              fetch_resp[entry][beat] = axi_rresp;
            end
            axi_rvalid = 1'b1;
          end
        end
      end

      // Write responses in order, each after its own delay
      if (!axi_bvalid || b_taken) begin
        b_taken    = 1'b0;
        axi_bvalid = 1'b0;
        if (b_queue.size() > 0 && b_queue[0].ready_at <= cycle &&
            (!b_park || b_queue[0].resp == MS_RESP_OKAY ||
             (cycle >= b_release_at && cycle <= b_release_at + 2) ||
             b_queue[0].ready_at + 500 < cycle)) begin
          axi_bvalid = 1'b1;
          axi_bresp  = b_queue[0].resp;
        end
      end

      // Kill flags from error reports and aborts, as ms_regs sets them
      for (int slot = 0; slot < 4; slot++) begin
        if (kill_request[slot] && !regs_slot_kill[slot]) begin
          regs_slot_kill[slot] = 1'b1;
          seen_kills++;
          job[slot].killed     = 1'b1;
          job[slot].kill_cycle = cycle;
          // Only bursts already in an address register may still leave, and
          // that register is empty while its valid is low
          job[slot].ar_allowed = axi_arvalid ? 2 : 0;
          job[slot].aw_allowed = axi_awvalid ? 2 : 0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  function automatic void on_ar();
    longint addr;
    int     len;
    int     tag;
    int     index;
    addr = longint'(axi_araddr);
    len  = int'(axi_arlen);
    tag  = int'(axi_arid);
    check(!rd_busy_tag[tag], $sformatf("ARID %0d reused while in flight", tag));
    check(rd_outstanding < 32, "33rd read issued");
    check(len <= 15 && ((addr % PAGE) + 32 * (len + 1)) <= PAGE, $sformatf(
          "read burst %h len %0d breaks the 16-beat or 4 KB rule", addr, len));
    index = find_rd_region(addr);
    if (index < 0) begin
      fail($sformatf("read at %h outside every region", addr));
      return;
    end
    check(addr + 32 * (len + 1) <= rd_regions[index].high, $sformatf(
          "read burst %h runs past its region", addr));
    rd_busy_tag[tag]   = 1'b1;
    rd_addr[tag]       = addr;
    rd_len[tag]        = len;
    rd_beat[tag]       = 0;
    rd_ready_at[tag]   = cycle + rand_range(knob_lat_min, knob_lat_max);
    rd_kind[tag]       = rd_regions[index].kind;
    rd_slot[tag]       = rd_regions[index].slot;
    rd_error_beat[tag] = -1;
    rd_seq[tag]        = rd_seq_next++;
    rd_outstanding++;
    if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;

    if (rd_kind[tag] == K_DESC) begin
      int entry;
      entry = int'((addr - DESC_BASE) >> 20);
      check(fetch_busy[entry] && fetch_addr[entry] == addr && len == 1, $sformatf(
            "fetch burst %h len %0d matches no request", addr, len));
      if (chance(knob_rd_err / 2)) begin
        rd_error_beat[tag] = rand_range(0, len);
        rd_error_resp[tag] = chance(50) ? MS_RESP_SLVERR : MS_RESP_DECERR;
      end
      return;
    end

    begin
      int   slot;
      int   store;
      err_t item;
      slot  = rd_slot[tag];
      store = (rd_kind[tag] == K_VEC) ? S_VEC : S_CHN;
      if (store == S_VEC) begin
        place_read(tag, slot, addr, len);
        if (rd_vtile[tag] >= 0) vec_tile_beats[job_key(slot, rd_vtile[tag], 15)] += len + 1;
      end else begin
        job_beats[slot][store] += len + 1;
      end
      if (job[slot].killed && job[slot].kill_cycle < cycle) begin
        job[slot].ar_after_kill++;
        check(job[slot].ar_after_kill <= job[slot].ar_allowed, $sformatf(
              "slot %0d reads after its kill", slot));
      end
      if ((int'($urandom_range(
              999
          )) < knob_rd_err && !(split_errors && job[slot].id % 2 == 1)) ||
              (store == S_VEC && force_error_run >= 0 && rd_run[tag] == force_error_run &&
               rd_vtile[tag] == 0)) begin
        force_error_run    = -1;
        rd_error_beat[tag] = rand_range(0, len);
        rd_error_resp[tag] = chance(50) ? MS_RESP_SLVERR : MS_RESP_DECERR;
        item.code          = 1;
        item.tag           = slot;
        item.addr          = addr;
        item.resp          = rd_error_resp[tag];
        err_expect.push_back(item);
        job[slot].read_error = 1'b1;
        if (store == S_VEC && rd_vtile[tag] >= 0) begin
          vec_tile_error[job_key(slot, rd_vtile[tag], 15)] = 1'b1;
        end else begin
          job_tile_error[slot][store] = 1'b1;
        end
        if (store == S_VEC && rd_run[tag] >= 0) begin
          run_failed[run_key(slot, rd_vtile[tag], rd_run[tag])] = 1'b1;
        end
      end
    end
  endfunction

  // A vector read belongs to the tile in fill, and its run is the one whose
  // bytes it overlaps most. A burst that two runs share equally stays
  // unplaced and is left out of the run checks: a beat that adjacent runs
  // share, or a burst of reloaded y' records split evenly between two runs.
  function automatic void place_read(int tag, int slot, longint addr, int len);
    longint high;
    longint best_bytes;
    bit     tie;
    int     tile;
    high          = addr + 32 * (len + 1);
    best_bytes    = 0;
    tie           = 1'b0;
    tile          = -1;
    rd_run[tag]   = -1;
    rd_vtile[tag] = -1;
    if (vec_open[vec_fill_half] && vec_item[vec_fill_half].slot == slot) begin
      tile = int'(vec_item[vec_fill_half].info[MS_TINFO_TILE_LSB+:MS_RB_W]);
    end else if (tile_expect_vec.size() > 0 && tile_expect_vec[0].slot == slot) begin
      tile = int'(tile_expect_vec[0].info[MS_TINFO_TILE_LSB+:MS_RB_W]);
    end
    check(tile >= 0, $sformatf("vector read %h of slot %0d with no tile in fill", addr, slot));
    for (int run = 0; run < MS_SYMBOLS && tile >= 0; run++) begin
      longint low;
      longint bytes;
      low = run_low(slot, tile, run);
      bytes = ((high < low + 4 * run_words(slot)) ? high : low + 4 * run_words(slot)) -
          ((addr > low) ? addr : low);
      if (bytes > best_bytes) begin
        best_bytes  = bytes;
        tie         = 1'b0;
        rd_run[tag] = run;
      end else if (bytes == best_bytes && bytes > 0) begin
        tie = 1'b1;
      end
    end
    rd_vtile[tag] = tile;
    if (tie || rd_run[tag] < 0) begin
      rd_run[tag] = -1;
      runs_unplaced++;
    end
  endfunction

  function automatic void on_r();
    int tag;
    tag = int'(axi_rid);
    r_taken = 1'b1;
    if (!rd_busy_tag[tag]) begin
      fail($sformatf("model sent data for idle tag %0d", tag));
      return;
    end
    rd_beat[tag]++;
    // Parked write errors are let go at a sweep of delays after a failed
    // read completes, so that some pair meets on the error port, and for
    // three cycles, so that a second one can follow at once
    if (axi_rlast && rd_error_beat[tag] >= 0 && rd_kind[tag] != K_DESC) begin
      rd_fail_cycle[rd_addr[tag]] = cycle;
      if (report_delay > 0) begin
        b_release_at = cycle + report_delay - 3 + b_sweep % 3;
      end else begin
        b_release_at = cycle + b_sweep;
      end
      b_sweep = (b_sweep + 1) % 9;
    end
    if (axi_rlast && rd_kind[tag] == K_VEC && rd_vtile[tag] >= 0) begin
      int     slot;
      longint tile_key;
      bit     first_fail;
      slot       = rd_slot[tag];
      tile_key   = job_key(slot, rd_vtile[tag], 15);
      first_fail = rd_error_beat[tag] >= 0 && !tile_fail_return.exists(tile_key);
      if (rd_run[tag] >= 0) run_return[job_key(slot, rd_vtile[tag], rd_run[tag])] = cycle;
      if (first_fail) begin
        tile_fail_return[tile_key] = cycle;
        for (int half = 0; half < 2; half++) begin
          if (!fail_seen && vec_open[half] && vec_item[half].slot == slot &&
              int'(vec_item[half].info[MS_TINFO_TILE_LSB+:MS_RB_W]) == rd_vtile[tag]) begin
            fail_seen      = 1'b1;
            landed_at_fail = vec_handed[half];
          end
        end
      end
    end
    if (axi_rlast) begin
      check(rd_beat[tag] == rd_len[tag] + 1, "read burst beat count");
      rd_busy_tag[tag] = 1'b0;
      rd_outstanding--;
    end
  endfunction

  function automatic void on_aw();
    aw_t item;
    int  index;
    item.addr  = longint'(axi_awaddr);
    item.len   = int'(axi_awlen);
    item.beats = 0;
    check(item.len <= 15 && ((item.addr % PAGE) + 32 * (item.len + 1)) <= PAGE, $sformatf(
          "write burst %h len %0d breaks the 16-beat or 4 KB rule", item.addr, item.len));
    index = find_wr_region(item.addr);
    if (index < 0) begin
      fail($sformatf("write at %h outside every region", item.addr));
      item.kind = K_CMPL;
      item.slot = 0;
    end else begin
      item.kind = wr_regions[index].kind;
      item.slot = wr_regions[index].slot;
    end
    // LLR bursts are never dropped, so only spill bursts stop at a kill
    if (item.kind != K_CMPL && item.kind != K_LLR && job[item.slot].killed &&
        job[item.slot].kill_cycle < cycle) begin
      job[item.slot].aw_after_kill++;
      check(job[item.slot].aw_after_kill <= job[item.slot].aw_allowed, $sformatf(
            "slot %0d writes after its kill", item.slot));
    end
    wr_open++;
    check(wr_open <= MS_WRITE_OUTSTANDING, "more than 16 writes await a response");
    aw_queue.push_back(item);
  endfunction

  function automatic void on_w();
    longint base;
    if (aw_queue.size() == 0) begin
      fail("write data before its address");
      return;
    end
    base = aw_queue[0].addr + 32 * aw_queue[0].beats;
    for (int lane = 0; lane < 32; lane++) begin
      if (axi_wstrb[lane]) begin
        longint addr;
        addr = base + lane;
        if (!wr_expect.exists(addr)) begin
          fail($sformatf("strobe set for byte %h outside every run", addr));
        end else begin
          check(!wr_seen.exists(addr), $sformatf("byte %h written twice", addr));
          check(axi_wdata[8*lane+:8] == wr_expect[addr], $sformatf("byte %h value", addr));
          wr_seen[addr] = 1'b1;
        end
      end
    end
    aw_queue[0].beats++;
    if (axi_wlast || aw_queue[0].beats > aw_queue[0].len) begin
      b_t response;
      check(axi_wlast && aw_queue[0].beats == aw_queue[0].len + 1, "wlast position");
      response.ready_at = cycle + rand_range(0, knob_b_delay);
      response.resp = MS_RESP_OKAY;
      if (aw_queue[0].kind == K_CMPL) begin
        if (chance(knob_cmpl_err)) response.resp = MS_RESP_SLVERR;
      end else if (int'($urandom_range(
              999
          )) < knob_wr_err && !(split_errors && job[aw_queue[0].slot].id % 2 == 0)) begin
        err_t item;
        response.resp = chance(50) ? MS_RESP_SLVERR : MS_RESP_DECERR;
        item.code = 2;
        item.tag = aw_queue[0].slot;
        item.addr = aw_queue[0].addr;
        item.resp = response.resp;
        err_expect.push_back(item);
        job[item.tag].write_error = 1'b1;
      end
      if (aw_queue[0].kind == K_CMPL) begin
        for (int slot = 0; slot < 4; slot++) begin
          if (job[slot].valid && job[slot].cmpl_addr == aw_queue[0].addr) begin
            job[slot].cmpl_resp_expected = response.resp;
          end
        end
      end
      b_queue.push_back(response);
      void'(aw_queue.pop_front());
    end
  endfunction

  function automatic void on_b();
    b_taken = 1'b1;
    void'(b_queue.pop_front());
    wr_open--;
  endfunction

  function automatic void on_store_write(int store);
    logic [MS_BANKS-1:0] enable;
    int                  half;
    int                  row_bits;
    enable   = (store == S_VEC) ? dma_vec_wr_en : dma_chn_wr_en;
    half     = (store == S_VEC) ? int'(dma_vec_wr_half) : int'(dma_chn_wr_half);
    row_bits = (store == S_VEC) ? MS_VEC_ROW_W : MS_CHN_ROW_W;
    if (enable == 8'd0) return;
    if (store == S_VEC && vec_open[half]) begin
      check(
          !vec_handed[half][dma_vec_wr_sym] &&
              !(dma_vec_run_done[dma_vec_wr_sym] && int'(dma_vec_run_half) == half),
          $sformatf(
          "vector write into run %0d of half %0d, which the DMA does not own", dma_vec_wr_sym, half
          ));
    end else begin
      check(half == half_fill[store] && half_state[store][half] == H_FILLING, $sformatf(
            "store %0d write into half %0d, which the DMA does not own", store, half));
    end
    for (int bank = 0; bank < 8; bank++) begin
      if (enable[bank]) begin
        int                    row;
        int                    offset;
        logic [MS_BANK_DW-1:0] data;
        row = (store == S_VEC) ? int'(dma_vec_wr_row[VEC_ROW_BITS*bank+:VEC_ROW_BITS]) :
            int'(dma_chn_wr_row[CHN_ROW_BITS*bank+:CHN_ROW_BITS]);
        offset = 8 * row + bank;
        data = (store == S_VEC) ? dma_vec_wr_data[32*bank+:32] : dma_chn_wr_data[32*bank+:32];
        if (offset >= ((store == S_VEC) ? VEC_WORDS : CHN_WORDS)) begin
          fail($sformatf("store %0d write at offset %0d past the half", store, offset));
        end else begin
          if (store == S_VEC) begin
            int slot;
            slot = vec_open[half] ? vec_item[half].slot :
                (tile_expect_vec.size() > 0) ? tile_expect_vec[0].slot : 0;
            check(offset / run_words(slot) == int'(dma_vec_wr_sym), $sformatf(
                  "vector word %0d written as run %0d", offset, dma_vec_wr_sym));
          end
          store_word[store][half][offset] = data;
          store_count[store][half][offset]++;
        end
      end
    end
  endfunction

  function automatic void on_chn_hand();
    int                     store;
    tile_t                  item;
    logic  [MS_TINFO_W-1:0] info;
    int                     half;
    int                     slot;
    int                     tile;
    int                     words;
    bit                     must_kill;
    bit                     may_kill;
    bit                     skipped;
    int                     pending;
    store = S_CHN;
    info  = dma_chn_fill_info;
    half  = half_fill[store];
    words = CHN_WORDS;
    if (tile_expect_chn.size() == 0) begin
      fail($sformatf("store %0d handover with no tile sent", store));
      return;
    end
    item = tile_expect_chn.pop_front();
    slot = item.slot;
    tile = int'(item.info[MS_TINFO_TILE_LSB+:MS_RB_W]);
    check(half_state[store][half] == H_FILLING, "handover of a half the DMA does not own");

    // Record fields other than KILL pass through
    check((info & ~KILL_BIT) == (item.info & ~KILL_BIT), $sformatf(
          "store %0d record %h, sent %h", store, info, item.info));
    must_kill = item.info[MS_TINFO_KILL] || job_tile_error[slot][store] ||
                (job[slot].killed && job[slot].kill_cycle + 2 < cycle);
    may_kill = must_kill || job[slot].killed;
    check(info[MS_TINFO_KILL] ? may_kill : !must_kill, $sformatf(
          "store %0d KILL %0d for slot %0d", store, info[MS_TINFO_KILL], slot));

    // Every read of the tile has returned
    pending = 0;
    for (int tag = 0; tag < 32; tag++) begin
      if (rd_busy_tag[tag] && rd_slot[tag] == slot && rd_kind[tag] == K_CHN) begin
        pending++;
      end
    end
    check(pending == 0, $sformatf("store %0d handover with %0d reads in flight", store, pending));

    // Words in place, each written once, nothing else written
    skipped = item.info[MS_TINFO_EMPTY] || may_kill;
    if (!skipped) begin
      check(job_beats[slot][store] == tile_beats(slot, store, tile), $sformatf(
            "store %0d tile read %0d beats, layout needs %0d",
            store,
            job_beats[slot][store],
            tile_beats(
                slot, store, tile
            )
            ));
    end
    if (item.info[MS_TINFO_EMPTY]) begin
      check(job_beats[slot][store] == 0, "an empty tile issued reads");
    end
    for (int offset = 0; offset < words; offset++) begin
      longint source;
      source = item.info[MS_TINFO_EMPTY] ? -1 : word_source(slot, store, tile, offset);
      if (source < 0) begin
        if (store_count[store][half][offset] != 0) begin
          fail($sformatf("store %0d offset %0d written outside the tile", store, offset));
        end
      end else if (store_count[store][half][offset] == 0) begin
        if (!skipped) fail($sformatf("store %0d offset %0d never written", store, offset));
      end else begin
        check(store_count[store][half][offset] == 1 && store_word[store][half][offset] == mem_word(
              source), $sformatf(
              "store %0d offset %0d: %h x%0d, expected %h",
              store,
              offset,
              store_word[store][half][offset],
              store_count[store][half][offset],
              mem_word(
                  source
              )
              ));
      end
      store_count[store][half][offset] = 0;
    end

    if (!skipped && !job[slot].reload && 12 * job[slot].m * job[slot].n == NOISE_WORD) begin
      largest_chn_tiles++;
    end
    job_hand[slot][store]++;
    job_beats[slot][store]      = 0;
    job_tile_error[slot][store] = 1'b0;
  endfunction

  // The vector record goes to the drainer once per half, before or with the
  // first run of the half. The halves are filled in rotation, and the next
  // record may come while runs of the other half are still open.
  function automatic void on_vec_fill();
    logic [MS_TINFO_W-1:0] info;
    int                    slot;
    int                    half;
    bit                    must_kill;
    bit                    may_kill;
    info = dma_vec_fill_info;
    half = half_fill[S_VEC];
    check(!vec_open[half], $sformatf(
          "vector record for half %0d before every run of its last tile was handed over", half));
    if (tile_expect_vec.size() == 0) begin
      fail("vector record with no tile sent");
      return;
    end
    vec_item[half] = tile_expect_vec.pop_front();
    slot = vec_item[half].slot;
    check(half_state[S_VEC][half] == H_FILLING, "vector record for a half the DMA does not own");
    check((info & ~KILL_BIT) == (vec_item[half].info & ~KILL_BIT), $sformatf(
          "vector record %h, sent %h", info, vec_item[half].info));

    // A kill seen before the record must be in it. Later kills and read
    // errors reach ms_rot through the slot flags.
    must_kill = vec_item[half].info[MS_TINFO_KILL] ||
        (job[slot].killed && job[slot].kill_cycle + 2 < cycle);
    may_kill = must_kill || job[slot].killed || job[slot].read_error;
    check(info[MS_TINFO_KILL] ? may_kill : !must_kill, $sformatf(
          "vector KILL %0d for slot %0d", info[MS_TINFO_KILL], slot));

    vec_open[half]   = 1'b1;
    vec_handed[half] = '0;
    vec_fill_half    = half;
    if (vec_open[1-half]) halves_both_open++;
  endfunction

  // A run is handed over when every read that writes it has returned, with
  // each of its words in place unless the tile was skipped or killed
  function automatic void on_vec_runs();
    int     half;
    int     slot;
    int     tile;
    int     words;
    bit     skipped;
    longint tile_key;
    half = int'(dma_vec_run_half);
    if (!vec_open[half]) begin
      fail($sformatf("runs %h of half %0d handed over with no vector record", dma_vec_run_done, half
           ));
      return;
    end
    slot = vec_item[half].slot;
    tile = int'(vec_item[half].info[MS_TINFO_TILE_LSB+:MS_RB_W]);
    words = run_words(slot);
    tile_key = job_key(slot, tile, 15);
    skipped  = vec_item[half].info[MS_TINFO_EMPTY] || vec_item[half].info[MS_TINFO_KILL] ||
        job[slot].killed;
    if (!$onehot(dma_vec_run_done)) runs_together++;
    for (int run = 0; run < MS_SYMBOLS; run++) begin
      int     pending;
      longint key;
      bit     late;
      if (!dma_vec_run_done[run]) continue;
      key = job_key(slot, tile, run);
      check(!vec_handed[half][run], $sformatf(
            "run %0d of slot %0d tile %0d handed over twice", run, slot, tile));
      for (int early = 0; early < run; early++) begin
        if (!vec_handed[half][early] && !dma_vec_run_done[early]) begin
          runs_overtaken++;
          break;
        end
      end

      pending = 0;
      for (int tag = 0; tag < 32; tag++) begin
        if (rd_busy_tag[tag] && rd_kind[tag] == K_VEC && rd_slot[tag] == slot &&
            rd_vtile[tag] == tile && rd_run[tag] == run) begin
          pending++;
        end
      end
      check(pending == 0, $sformatf(
            "run %0d of slot %0d tile %0d handed over with %0d reads in flight",
            run,
            slot,
            tile,
            pending
            ));
      if (run_failed.exists(run_key(slot, tile, run))) begin
        check(regs_slot_kill[slot], $sformatf(
              "run %0d of slot %0d with a failed read handed over before the kill", run, slot));
        run_failed.delete(run_key(slot, tile, run));
      end

      // A run whose reads ended after a failed read of its tile waits for
      // the kill as well
      late = tile_fail_return.exists(tile_key) && run_return.exists(key);
      if (late) late = run_return[key] >= tile_fail_return[tile_key];
      if (late) begin
        check(
            regs_slot_kill[slot], $sformatf(
            "run %0d of slot %0d, read after a failed read, handed over before the kill", run, slot
            ));
        runs_after_fail++;
      end
      run_return.delete(key);

      for (int offset = words * run; offset < words * (run + 1); offset++) begin
        longint source;
        source = vec_item[half].info[MS_TINFO_EMPTY] ? -1 : word_source(slot, S_VEC, tile, offset);
        if (store_count[S_VEC][half][offset] == 0) begin
          if (!skipped) begin
            fail($sformatf("run %0d offset %0d never written", run, offset));
          end
        end else if (source < 0) begin
          fail($sformatf("vector offset %0d written outside the tile", offset));
        end else begin
          check(
              store_count[S_VEC][half][offset] == 1 && store_word[S_VEC][half][offset] == mem_word(
              source), $sformatf(
              "run %0d offset %0d: %h x%0d, expected %h",
              run,
              offset,
              store_word[S_VEC][half][offset],
              store_count[S_VEC][half][offset],
              mem_word(
                  source
              )
              ));
        end
        store_count[S_VEC][half][offset] = 0;
      end
      vec_handed[half][run] = 1'b1;
    end

    if (!(&vec_handed[half])) return;

    // Last run of the half: nothing outside the runs, and the whole tile read
    for (int offset = words * MS_SYMBOLS; offset < VEC_WORDS; offset++) begin
      if (store_count[S_VEC][half][offset] != 0) begin
        fail($sformatf("vector offset %0d written outside the tile", offset));
      end
      store_count[S_VEC][half][offset] = 0;
    end
    if (vec_item[half].info[MS_TINFO_EMPTY]) begin
      check(!vec_tile_beats.exists(tile_key), "an empty tile issued reads");
    end else if (!skipped && !vec_tile_error.exists(tile_key)) begin
      int beats;
      beats = vec_tile_beats.exists(tile_key) ? vec_tile_beats[tile_key] : 0;
      check(beats == tile_beats(slot, S_VEC, tile), $sformatf(
            "vector tile read %0d beats, layout needs %0d", beats, tile_beats(slot, S_VEC, tile)));
    end
    job_hand[slot][S_VEC]++;
    vec_tile_beats.delete(tile_key);
    vec_tile_error.delete(tile_key);
    vec_open[half] = 1'b0;
    tile_fail_return.delete(tile_key);
  endfunction

  function automatic void on_desc();
    int entry;
    int beat;
    entry = int'(dma_desc_entry);
    beat  = int'(dma_desc_beat);
    if (!fetch_busy[entry]) begin
      fail($sformatf("descriptor beat for idle entry %0d", entry));
      return;
    end
    check(beat == fetch_beat[entry], "descriptor beat order");
    check(dma_desc_data == mem_beat(fetch_addr[entry] + 32 * beat), "descriptor beat data");
    check(dma_desc_resp == fetch_resp[entry][beat], "descriptor beat response");
    fetch_beat[entry]++;
    if (fetch_beat[entry] == 2) begin
      fetch_busy[entry] = 1'b0;
      fetches_done++;
    end
  endfunction

  function automatic void on_err();
    int found;
    found = -1;
    foreach (err_expect[index]) begin
      if (found < 0 && err_expect[index].code == int'(dma_err_code) &&
          err_expect[index].tag == int'(dma_err_tag) &&
          err_expect[index].addr == longint'(dma_err_addr) &&
          err_expect[index].resp == dma_err_resp) begin
        found = index;
      end
    end
    check(found >= 0, $sformatf(
          "error report code %0d slot %0d addr %h resp %0d matches no failed burst",
          dma_err_code,
          dma_err_tag,
          dma_err_addr,
          dma_err_resp
          ));
    if (found >= 0) err_expect.delete(found);
    if (dma_err_code == 3'd1) seen_rd_errors++;
    // The delay from a failed burst to its report aims the parked writes
    if (dma_err_code == 3'd1 && rd_fail_cycle.exists(longint'(dma_err_addr))) begin
      report_delay = int'(cycle - rd_fail_cycle[longint'(dma_err_addr)]);
      rd_fail_cycle.delete(longint'(dma_err_addr));
    end
    if (dma_err_code == 3'd2) seen_wr_errors++;
    kill_request[dma_err_tag] = 1'b1;
  endfunction

  function automatic void on_end();
    int slot;
    slot = int'(dma_end_tag);
    check(job[slot].valid && !job[slot].end_seen, $sformatf("job end for slot %0d", slot));
    check(job[slot].llr_end_sent && (ITERATIVE == 0 || job[slot].spill_end_sent),
          "job end before both end entries were taken");
    check(dma_end_stats == job[slot].stats, "job end statistics");
    job[slot].end_seen = 1'b1;
  endfunction

  function automatic void on_cmpl_done();
    int found;
    found = 0;
    for (int slot = 0; slot < 4; slot++) begin
      if (job[slot].valid && job[slot].end_seen && !job[slot].cmpl_done && !found &&
          jobq_cmpl_addr == job[slot].cmpl_addr[MS_AXI_AW-1:0]) begin
        job[slot].cmpl_done = 1'b1;
        job[slot].cmpl_resp = dma_cmpl_resp;
        found = 1;
      end
    end
    check(found == 1, "completion response with no record in flight");
  endfunction

  // Coverage only: a read and a write error reported in the same cycle
  always @(posedge clk) begin
    if (rst_n && u_dut.dma_rd_err_valid && u_dut.dma_wr_err_valid) seen_error_clash++;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > knob_watchdog) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (rst_n) begin
      if (axi_wvalid && axi_wready) on_w();
      if (axi_awvalid && axi_awready) on_aw();
      if (axi_bvalid && axi_bready) on_b();
      if (axi_rvalid && axi_rready) on_r();
      if (axi_arvalid && axi_arready) on_ar();
      on_store_write(S_CHN);
      on_store_write(S_VEC);
      if (dma_chn_fill_done) on_chn_hand();
      if (dma_vec_fill_done) on_vec_fill();
      if (|dma_vec_run_done) on_vec_runs();
      if (dma_desc_valid) on_desc();
      if (dma_err_valid) on_err();
      if (dma_end_valid) on_end();
      if (dma_cmpl_done) on_cmpl_done();
    end
  end

  // --------------------------------------------------------------------------
  // Job setup
  // --------------------------------------------------------------------------
  function automatic void make_job(int slot, int mode);
    job_t item;
    int   row_bytes;
    item       = '{default: 0};
    item.valid = 1'b1;
    item.id    = next_id++;
    item.n     = rand_range(1, 8);
    item.m     = rand_range(item.n, 16);
    item.q     = 2 * rand_range(1, 4);
    item.rb    = rand_range(1, 3);
    if (ITERATIVE != 0) begin
      item.reload = chance(15);
      item.spill  = !item.reload && chance(25);
    end
    item.empty = (mode == MODE_MIXED) && chance(6);
    item.prekill = (mode == MODE_MIXED) && !item.empty && chance(5);
    item.permute = !item.empty && !item.reload && !item.spill && item.n <= 4 && item.m <= 8 &&
        chance(30);
    if (mode == MODE_RATE) begin
      item.n      = 4;
      item.m      = rate_ports;
      item.q      = 8;
      item.rb     = RATE_TILES;
      item.reload = 1'b0;
      item.spill  = 1'b0;
    end
    if (mode == MODE_TAGS) begin
      item.n      = 4;
      item.m      = 8;
      item.rb     = 2;
      item.reload = 1'b0;
      item.spill  = 1'b0;
    end
    if (mode == MODE_PORTS16) begin
      item.n       = 8;
      item.m       = 16;
      item.rb      = 2;
      item.reload  = 1'b0;
      item.spill   = 1'b0;
      item.permute = 1'b0;
    end
    if (mode == MODE_SPILL8) begin
      item.n       = 8;
      item.m       = 16;
      item.rb      = 2;
      item.reload  = 1'b0;
      item.spill   = 1'b1;
      item.permute = 1'b0;
    end

    row_bytes = 48 * item.m * item.rb;
    if (mode == MODE_RATE) begin
      item.y_pitch = 48 * item.m * MS_MAX_RB;
      item.y_base  = pick_base(slot, 0, 4, 1'b0);
    end else if (mode == MODE_TAGS) begin
      item.y_pitch = PAGE;
      item.y_base  = window(slot, 0) + PAGE * 8 - 100;
    end else if (mode == MODE_PORTS16) begin
      // Runs of 24 beats in two bursts each, none across a page
      item.y_pitch = PAGE / 2;
      item.y_base  = window(slot, 0) + PAGE * 8;
    end else if (mode == MODE_PAGES || chance(30)) begin
      item.y_pitch = PAGE * rand_range(1, 3) + 4 * rand_range(0, 8) - 16;
      item.y_base  = pick_base(slot, 0, 4, 1'b1);
    end else begin
      item.y_pitch = row_bytes + 4 * rand_range(0, 2048);
      item.y_base  = pick_base(slot, 0, 4, 1'b0);
    end
    item.h_base = pick_base(slot, 1, 4, chance(50));
    item.noise_base = pick_base(slot, 2, 4, chance(50));
    item.ctx_base = pick_base(slot, 3, 64, 1'b0);
    item.llr_base = pick_base(slot, 4, 4, chance(50));
    item.llr_pitch = 12 * item.n * item.q * item.rb + 4 * rand_range(0, 1500);
    item.cmpl_addr = CMPL_BASE + 32 * longint'(item.id % 4096);
    item.cmpl_data = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    item.stats = {$urandom, $urandom, $urandom};
    item.tiles = item.empty ? 1 : item.rb;
    if (item.reload && !item.empty) begin
      if (item.n > 4) reloads_wide++;
      else reloads_narrow++;
    end

    job[slot] = item;
    slot_desc[slot] = build_desc(item);
    for (int store = 0; store < 2; store++) begin
      job_hand[slot][store]       = 0;
      job_beats[slot][store]      = 0;
      job_tile_error[slot][store] = 1'b0;
    end
    kill_request[slot]   = 1'b0;
    regs_slot_kill[slot] = 1'b0;
    if (item.prekill) begin
      kill_request[slot] = 1'b1;
    end

    // Read regions
    if (!item.empty) begin
      if (item.reload) begin
        for (int tile = 0; tile < item.rb; tile++) begin
          longint base;
          base = ctx_tile(slot, tile);
          add_region(1'b0, base, base + ctx_yrec_offset(slot), K_CHN, slot);
          add_region(1'b0, base + ctx_yrec_offset(slot), base + ctx_stride(slot), K_VEC, slot);
        end
      end else begin
        add_region(1'b0, item.y_base, item.y_base + item.y_pitch * 13 + row_bytes, K_VEC, slot);
        add_region(1'b0, item.h_base, item.h_base + row_bytes * item.n, K_CHN, slot);
        add_region(1'b0, item.noise_base, item.noise_base + 4 * item.rb, K_CHN, slot);
      end
    end

    // Write regions
    add_region(1'b1, item.llr_base,
               item.llr_base + item.llr_pitch * 13 + 12 * item.n * item.q * item.rb, K_LLR, slot);
    add_region(1'b1, item.ctx_base, ctx_tile(slot, item.rb), K_SPILL, slot);
    add_region(1'b1, item.cmpl_addr, item.cmpl_addr + 32, K_CMPL, slot);
  endfunction

  function automatic void clear_job(int slot);
    run_t kept[$];
    kept = {};
    foreach (wr_runs[index]) begin
      if (wr_runs[index].slot != slot) begin
        kept.push_back(wr_runs[index]);
      end else begin
        for (int offset = 0; offset < wr_runs[index].length; offset++) begin
          wr_expect.delete(wr_runs[index].addr + offset);
          wr_seen.delete(wr_runs[index].addr + offset);
        end
      end
    end
    wr_runs = kept;
    drop_regions(slot);
    job[slot].valid      = 1'b0;
    kill_request[slot]   = 1'b0;
    regs_slot_kill[slot] = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  // Drivers change inputs at the falling edge. Every ready of the DUT comes
  // from a flop, so valid and ready seen here are what the next rising edge
  // sees.
  task automatic idle_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic send_tile(int my_epoch, int slot, logic [MS_TINFO_W-1:0] info);
    tile_t item;
    idle_cycles(rand_range(0, 3));
    if (epoch != my_epoch) return;
    jobq_tile_info  = info;
    jobq_tile_valid = 1'b1;
    while (!dma_tile_ready) begin
      @(negedge clk);
      if (epoch != my_epoch) return;
    end
    item.slot = slot;
    item.id   = job[slot].id;
    item.info = info;
    tile_expect_chn.push_back(item);
    tile_expect_vec.push_back(item);
    job[slot].tiles_sent++;
    @(negedge clk);
    jobq_tile_valid = 1'b0;
  endtask

  function automatic void expect_run(int slot, longint addr, int length);
    run_t item;
    item.slot   = slot;
    item.addr   = addr;
    item.length = length;
    wr_runs.push_back(item);
    for (int offset = 0; offset < length; offset++) begin
      wr_expect[addr+offset] = 8'($urandom);
    end
  endfunction

  task automatic send_beat(int my_epoch, bit spill, bit is_end, bit first, bit last, int slot,
                           longint addr, logic [MS_AXI_DW-1:0] data, logic [MS_AXI_SW-1:0] strb,
                           logic [MS_DMA_STATS_W-1:0] stats);
    if ((!spill || spill_gaps) && chance(30)) idle_cycles(rand_range(1, 4));
    if (epoch != my_epoch) return;
    if (spill) begin
      rot_spill_end   = is_end;
      rot_spill_first = first;
      rot_spill_last  = last;
      rot_spill_tag   = 2'(slot);
      rot_spill_addr  = addr[MS_AXI_AW-1:0];
      rot_spill_data  = data;
      rot_spill_strb  = strb;
      rot_spill_stats = stats;
      rot_spill_valid = 1'b1;
      while (!dma_spill_ready) begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end
      @(negedge clk);
      rot_spill_valid = 1'b0;
    end else begin
      pack_wr_end   = is_end;
      pack_wr_first = first;
      pack_wr_last  = last;
      pack_wr_tag   = 2'(slot);
      pack_wr_addr  = addr[MS_AXI_AW-1:0];
      pack_wr_data  = data;
      pack_wr_strb  = strb;
      pack_wr_stats = stats;
      pack_wr_valid = 1'b1;
      while (!dma_wr_ready) begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end
      @(negedge clk);
      pack_wr_valid = 1'b0;
    end
  endtask

  task automatic send_run(int my_epoch, bit spill, int slot, longint addr, int length);
    longint first_beat;
    longint last_beat;
    expect_run(slot, addr, length);
    first_beat = addr & ~longint'(31);
    last_beat  = (addr + length - 1) & ~longint'(31);
    for (longint beat = first_beat; beat <= last_beat; beat += 32) begin
      logic [MS_AXI_DW-1:0] data;
      logic [MS_AXI_SW-1:0] strb;
      for (int lane = 0; lane < 32; lane++) begin
        longint byte_addr;
        byte_addr = beat + lane;
        strb[lane] = (byte_addr >= addr) && (byte_addr < addr + length);
        data[8*lane+:8] = strb[lane] ? wr_expect[byte_addr] : 8'($urandom);
      end
      send_beat(my_epoch, spill, 1'b0, beat == first_beat, beat == last_beat, slot, beat, data,
                strb, '0);
      if (epoch != my_epoch) return;
    end
  endtask

  task automatic wait_job(int my_epoch, int index, output int slot);
    slot = -1;
    while (job_seq.size() <= index) begin
      @(negedge clk);
      if (epoch != my_epoch) return;
    end
    slot = job_seq[index];
  endtask

  // Tile commands, one job after another in slot rotation
  task automatic run_tiles(int my_epoch, int count, int mode);
    for (int index = 0; index < count; index++) begin
      int slot;
      slot      = next_slot;
      next_slot = (next_slot + 1) % 4;
      while (job[slot].valid) begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end
      make_job(slot, mode);
      job_seq.push_back(slot);
      for (int tile = 0; tile < job[slot].tiles; tile++) begin
        logic [MS_TINFO_W-1:0] info;
        info                             = '0;
        info[MS_TINFO_TAG_LSB+:MS_TAG_W] = 2'(slot);
        info[MS_TINFO_TILE_LSB+:MS_RB_W] = 9'(tile);
        info[MS_TINFO_RELOAD]            = job[slot].reload;
        info[MS_TINFO_SPILL]             = job[slot].spill;
        info[MS_TINFO_KILL]              = job[slot].prekill || job[slot].empty;
        info[MS_TINFO_LAST]              = (tile == job[slot].tiles - 1);
        info[MS_TINFO_EMPTY]             = job[slot].empty;
        info[MS_TINFO_PERMUTE]           = job[slot].permute;
        send_tile(my_epoch, slot, info);
        if (epoch != my_epoch) return;
      end
    end
  endtask

  // LLR runs of every tile, symbol by symbol, then the job end
  task automatic run_llr(int my_epoch, int count);
    for (int index = 0; index < count; index++) begin
      int slot;
      int length;
      wait_job(my_epoch, index, slot);
      if (slot < 0) return;
      while (llr_after_spill && job[slot].spill && !job[slot].spill_end_sent) begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end
      length = 12 * job[slot].n * job[slot].q;
      if (!job[slot].empty) begin
        for (int tile = 0; tile < job[slot].rb; tile++) begin
          for (int symbol = 0; symbol < MS_SYMBOLS; symbol++) begin
            send_run(my_epoch, 1'b0, slot,
                     job[slot].llr_base + job[slot].llr_pitch * symbol + length * tile, length);
            if (epoch != my_epoch) return;
          end
        end
      end
      send_beat(my_epoch, 1'b0, 1'b1, 1'b0, 1'b0, slot, 0, '0, '0, job[slot].stats);
      if (epoch != my_epoch) return;
      job[slot].llr_end_sent = 1'b1;
    end
  endtask

  // Context records of spilled tiles, then the second job end
  task automatic run_spill(int my_epoch, int count);
    for (int index = 0; index < count; index++) begin
      int slot;
      wait_job(my_epoch, index, slot);
      if (slot < 0) return;
      // ms_rot's order: the 12 R records of a tile, then its y' records one
      // symbol run at a time
      if (job[slot].spill) begin
        for (int tile = 0; tile < job[slot].rb; tile++) begin
          longint base;
          int     r_bytes;
          int     y_bytes;
          base    = ctx_tile(slot, tile);
          r_bytes = 4 * rrec_words(slot);
          y_bytes = 4 * yrec_words(slot);
          for (int sc = 0; sc < MS_SUBCARRIERS; sc++) begin
            send_run(my_epoch, 1'b1, slot, base + r_bytes * sc, r_bytes);
            if (epoch != my_epoch) return;
          end
          for (int symbol = 0; symbol < MS_SYMBOLS; symbol++) begin
            send_run(my_epoch, 1'b1, slot, base + ctx_yrec_offset(slot
                     ) + MS_SUBCARRIERS * y_bytes * symbol, MS_SUBCARRIERS * y_bytes);
            if (epoch != my_epoch) return;
          end
        end
      end
      send_beat(my_epoch, 1'b1, 1'b1, 1'b0, 1'b0, slot, 0, '0, '0, {$urandom, $urandom, $urandom});
      if (epoch != my_epoch) return;
      job[slot].spill_end_sent = 1'b1;
    end
  endtask

  // Completions in job order, as ms_jobq writes them
  task automatic run_cmpl(int my_epoch, int count);
    for (int index = 0; index < count; index++) begin
      int slot;
      bit clean;
      wait_job(my_epoch, index, slot);
      if (slot < 0) return;
      while (!(job[slot].end_seen && job[slot].tiles_sent == job[slot].tiles &&
               !dma_rd_busy[slot] && !dma_wr_busy[slot])) begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end
      check(job_hand[slot][S_CHN] == job[slot].tiles && job_hand[slot][S_VEC] == job[slot].tiles,
            $sformatf("slot %0d reads idle before its handovers", slot));
      begin
        int in_flight;
        in_flight = 0;
        for (int tag = 0; tag < 32; tag++) begin
          if (rd_busy_tag[tag] && rd_kind[tag] != K_DESC && rd_slot[tag] == slot) in_flight++;
        end
        check(in_flight == 0, $sformatf("slot %0d reads idle with %0d in flight", slot, in_flight));
      end

      // A job that ran clean has every LLR and spill byte in memory once its
      // end has been seen and its writes are idle
      clean = !job[slot].killed && !job[slot].write_error;
      if (clean) begin
        int missing;
        missing = 0;
        foreach (wr_runs[run]) begin
          if (wr_runs[run].slot == slot) begin
            for (int offset = 0; offset < wr_runs[run].length; offset++) begin
              if (!wr_seen.exists(wr_runs[run].addr + offset)) missing++;
            end
          end
        end
        check(missing == 0, $sformatf("slot %0d writes idle with %0d bytes unwritten", slot, missing
              ));
      end

      expect_run(slot, job[slot].cmpl_addr, 32);
      for (int lane = 0; lane < 32; lane++) begin
        wr_expect[job[slot].cmpl_addr+lane] = job[slot].cmpl_data[8*lane+:8];
      end
      jobq_cmpl_addr  = job[slot].cmpl_addr[MS_AXI_AW-1:0];
      jobq_cmpl_data  = job[slot].cmpl_data;
      jobq_cmpl_valid = 1'b1;
      while (!dma_cmpl_ready) begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end
      @(negedge clk);
      jobq_cmpl_valid = 1'b0;
      while (!job[slot].cmpl_done) begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end
      check(job[slot].cmpl_resp == job[slot].cmpl_resp_expected, "completion response");
      for (int lane = 0; lane < 32; lane++) begin
        check(wr_seen.exists(job[slot].cmpl_addr + lane), "completion record byte missing");
      end
      clear_job(slot);
      jobs_done++;
    end
  endtask

  // Descriptor fetches into the four prefetch entries
  task automatic run_fetch(int my_epoch, int count);
    for (int index = 0; index < count; index++) begin
      int entry;
      entry = rand_range(0, 3);
      idle_cycles(rand_range(0, 40));
      if (epoch != my_epoch) return;
      while (fetch_busy[entry]) begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end
      fetch_busy[entry] = 1'b1;
      fetch_beat[entry] = 0;
      fetch_addr[entry] = DESC_BASE + (longint'(entry) << 20) + 64 * rand_range(0, 4000);
      jobq_fetch_addr   = fetch_addr[entry][MS_AXI_AW-1:0];
      jobq_fetch_entry  = 2'(entry);
      jobq_fetch_valid  = 1'b1;
      while (!dma_fetch_ready) begin
        @(negedge clk);
        if (epoch != my_epoch) return;
      end
      @(negedge clk);
      jobq_fetch_valid = 1'b0;
    end
  endtask

  // Aborts kill a running job at a random time
  task automatic run_aborts(int my_epoch, int count);
    for (int index = 0; index < count; index++) begin
      int slot;
      idle_cycles(rand_range(200, 3000));
      if (epoch != my_epoch) return;
      slot = rand_range(0, 3);
      if (job[slot].valid && !job[slot].empty) kill_request[slot] = 1'b1;
    end
  endtask

  task automatic wait_quiet(int my_epoch, int jobs, int fetches);
    while (!(jobs_done == jobs && fetches_done == fetches && rd_outstanding == 0 &&
             wr_open == 0)) begin
      @(negedge clk);
      if (epoch != my_epoch) return;
    end
  endtask

  // --------------------------------------------------------------------------
  // Episodes
  // --------------------------------------------------------------------------
  task automatic clear_models();
    for (int slot = 0; slot < 4; slot++) begin
      job[slot].valid      = 1'b0;
      kill_request[slot]   = 1'b0;
      regs_slot_kill[slot] = 1'b0;
      fetch_busy[slot]     = 1'b0;
    end
    for (int tag = 0; tag < 32; tag++) rd_busy_tag[tag] = 1'b0;
    for (int store = 0; store < 2; store++) begin
      for (int half = 0; half < 2; half++) begin
        for (int offset = 0; offset < VEC_WORDS; offset++) store_count[store][half][offset] = 0;
      end
    end
    rd_outstanding = 0;
    wr_open        = 0;
    vec_open       = '{1'b0, 1'b0};
    vec_tile_beats.delete();
    vec_tile_error.delete();
    run_failed.delete();
    run_return.delete();
    tile_fail_return.delete();
    rd_hold         = 1'b0;
    aw_queue        = {};
    b_queue         = {};
    rd_regions      = {};
    wr_regions      = {};
    tile_expect_chn = {};
    tile_expect_vec = {};
    wr_runs         = {};
    err_expect      = {};
    wr_expect.delete();
    wr_seen.delete();
    job_seq          = {};
    jobs_done        = 0;
    fetches_done     = 0;
    next_slot        = 0;
    jobq_tile_valid  = 1'b0;
    jobq_fetch_valid = 1'b0;
    jobq_cmpl_valid  = 1'b0;
    pack_wr_valid    = 1'b0;
    rot_spill_valid  = 1'b0;
  endtask

  task automatic new_episode();
    drop_regions(-1);
    add_region(1'b0, DESC_BASE, DESC_BASE + (longint'(4) << 20), K_DESC, -1);
    job_seq      = {};
    jobs_done    = 0;
    fetches_done = 0;
  endtask

  task automatic finish_episode(string name);
    check(err_expect.size() == 0, $sformatf(
          "%s: %0d failed bursts never reported", name, err_expect.size()));
    check(
        tile_expect_chn.size() == 0 && tile_expect_vec.size() == 0 && !vec_open[0] && !vec_open[1],
        $sformatf("%s: tiles never handed over", name));
    $display(
        "episode %s done at cycle %0d: %0d checks, peak %0d reads in flight, %0d read and %0d %s",
        name, cycle, checks, rd_outstanding_max, seen_rd_errors, seen_wr_errors,
        $sformatf("write errors (%0d together), %0d kills, %0d runs ahead of an earlier one, %s",
                  seen_error_clash, seen_kills, runs_overtaken,
                  $sformatf("%0d handovers of several runs, %0d reads unplaced", runs_together,
                            runs_unplaced)));
  endtask

  task automatic episode_mixed(string name, int jobs, int mode, int aborts);
    int my_epoch;
    my_epoch = epoch;
    new_episode();
    fork
      run_tiles(my_epoch, jobs, mode);
      run_llr(my_epoch, jobs);
      if (ITERATIVE != 0) run_spill(my_epoch, jobs);
      run_cmpl(my_epoch, jobs);
      run_fetch(my_epoch, knob_fetches);
      run_aborts(my_epoch, aborts);
      wait_quiet(my_epoch, jobs, knob_fetches);
    join
    finish_episode(name);
  endtask

  // Read data is held back until every tag is in flight, so a 33rd burst
  // would have to wait for a tag
  task automatic episode_tags();
    int my_epoch;
    int saved_ready;
    int saved_err;
    int saved_wr_err;
    my_epoch = epoch;
    new_episode();
    saved_ready        = knob_ar_ready;
    saved_err          = knob_rd_err;
    saved_wr_err       = knob_wr_err;
    knob_ar_ready      = 100;
    knob_rd_err        = 0;
    knob_wr_err        = 0;
    rd_hold            = 1'b1;
    rd_outstanding_max = 0;
    fork
      run_tiles(my_epoch, 1, MODE_TAGS);
      run_llr(my_epoch, 1);
      if (ITERATIVE != 0) run_spill(my_epoch, 1);
      run_cmpl(my_epoch, 1);
      run_fetch(my_epoch, 4);
      begin
        int waited;
        waited = 0;
        while (rd_outstanding < 32 && waited < 5000) begin
          @(negedge clk);
          waited++;
        end
        check(rd_outstanding == 32, $sformatf(
              "only %0d reads in flight with data held", rd_outstanding));
        idle_cycles(300);
        check(rd_outstanding == 32 && rd_outstanding_max == 32,
              "reads in flight with all tags taken");
        rd_hold = 1'b0;
      end
      wait_quiet(my_epoch, 1, 4);
    join
    knob_ar_ready = saved_ready;
    knob_rd_err   = saved_err;
    knob_wr_err   = saved_wr_err;
    finish_episode("tags");
  endtask

  // Read data is held until the reads in flight stop growing, and then the
  // newest burst returns first, so that the runs of the first tile land in
  // reverse order
  task automatic episode_reverse(string name, int mode);
    int my_epoch;
    int saved_ready;
    int saved_err;
    int saved_wr_err;
    int overtaken;
    my_epoch = epoch;
    new_episode();
    saved_ready   = knob_ar_ready;
    saved_err     = knob_rd_err;
    saved_wr_err  = knob_wr_err;
    knob_ar_ready = 100;
    knob_rd_err   = 0;
    knob_wr_err   = 0;
    overtaken     = runs_overtaken;
    rd_hold       = 1'b1;
    fork
      run_tiles(my_epoch, 1, mode);
      run_llr(my_epoch, 1);
      if (ITERATIVE != 0) run_spill(my_epoch, 1);
      run_cmpl(my_epoch, 1);
      begin
        int stable;
        int last;
        stable = 0;
        last   = -1;
        while (stable < 200) begin
          @(negedge clk);
          stable = (rd_outstanding == last && rd_outstanding > 0) ? stable + 1 : 0;
          last   = rd_outstanding;
        end
        rd_newest = 1'b1;
        rd_hold   = 1'b0;
      end
      wait_quiet(my_epoch, 1, 0);
    join
    rd_newest     = 1'b0;
    knob_ar_ready = saved_ready;
    knob_rd_err   = saved_err;
    knob_wr_err   = saved_wr_err;
    check(runs_overtaken - overtaken >= MS_SYMBOLS - 1, $sformatf(
          "%s: %0d runs handed over ahead of an earlier one", name, runs_overtaken - overtaken));
    finish_episode(name);
  endtask

  // A 24-RB job at 4 layers and 8 ports with 200 cycles of read latency. The
  // drainers hold each half for a search or decomposition tile time, and
  // neither may find its next half empty.
  task automatic episode_rate(int ports);
    int    saved[7];
    string name;
    name = $sformatf("rate M=%0d at %0d cycles", ports, knob_rate_latency);
    saved = '{
        knob_lat_min,
        knob_lat_max,
        knob_ar_ready,
        knob_r_valid,
        knob_rd_err,
        knob_wr_err,
        knob_fetches
    };
    knob_lat_min = knob_rate_latency;
    knob_lat_max = knob_rate_latency;
    knob_ar_ready = 100;
    knob_r_valid = 100;
    knob_rd_err = 0;
    knob_wr_err = 0;
    knob_fetches = 0;
    while (half_state[S_CHN][0] == H_FULL || half_state[S_CHN][1] == H_FULL ||
           half_state[S_VEC][0] == H_FULL || half_state[S_VEC][1] == H_FULL) begin
      @(negedge clk);
    end
    drain_fixed  = '{CHN_TILE_CYCLES, VEC_TILE_CYCLES};
    drained      = '{0, 0};
    starved      = '{0, 0};
    run_waits    = 0;
    run_lead_min = -1;
    first_launch = -1;
    rate_tiles   = RATE_TILES;
    rate_ports   = ports;
    episode_mixed(name, 1, MODE_RATE, 0);
    while (drained[S_CHN] < RATE_TILES || drained[S_VEC] < RATE_TILES) @(negedge clk);
    check(drained[S_CHN] == RATE_TILES && drained[S_VEC] == RATE_TILES, $sformatf(
          "%s: tiles drained", name));
    check(run_waits == 0, $sformatf(
          "%s: vector drainer waited %0d cycles for a run", name, run_waits));
    $display("%s: every run landed at least %0d cycles before its first read", name, run_lead_min);

    // ms_sqrd takes each channel half as soon as it is full, at most one a
    // decomposition tile time. A half may come later than that pace, but
    // early enough for its decomposition to end before the tile's first
    // launch.
    begin
      longint lead_min;
      lead_min = -1;
      for (int tile = 0; tile < RATE_TILES; tile++) begin
        longint lead;
        lead = vec_start[tile] - chn_start[tile];
        if (lead_min < 0 || lead < lead_min) lead_min = lead;
      end
      check(lead_min >= DECOMPOSITION_LEAD, $sformatf(
            "%s: a channel half was taken only %0d cycles before the tile's first launch",
            name,
            lead_min
            ));
      $display("%s: channel halves taken at least %0d cycles before the first launch, %0d %s",
               name, lead_min, starved[S_CHN], "late for the decomposition's own pace");
    end
    drain_fixed   = '{0, 0};
    rate_tiles    = 0;
    knob_lat_min  = saved[0];
    knob_lat_max  = saved[1];
    knob_ar_ready = saved[2];
    knob_r_valid  = saved[3];
    knob_rd_err   = saved[4];
    knob_wr_err   = saved[5];
    knob_fetches  = saved[6];
  endtask

  // Error responses on many bursts, reads failing on even jobs and writes on
  // odd ones, so that read and write errors meet on the error port
  task automatic episode_errors();
    int saved_rd;
    int saved_wr;
    int saved_delay;
    int clash;
    saved_rd     = knob_rd_err;
    saved_wr     = knob_wr_err;
    saved_delay  = knob_b_delay;
    knob_rd_err  = 300;
    knob_wr_err  = 300;
    knob_b_delay = 3;
    b_park       = 1'b1;
    split_errors = 1'b1;
    clash        = seen_error_clash;
    // Rounds repeat until a pair has met, at most four
    for (int round = 0; round < 4 && seen_error_clash == clash; round++) begin
      episode_mixed("errors", knob_jobs, MODE_MIXED, 0);
    end
    b_park = 1'b0;
    check(seen_error_clash > clash, "no read and write error met on the error port");
    knob_rd_err  = saved_rd;
    knob_wr_err  = saved_wr;
    knob_b_delay = saved_delay;
  endtask

  // Sixteen ports with every read held until the vector queue stops. One
  // read of run 6 of the first tile fails, and the newest bursts return
  // first, so the failure meets a half whose later runs have landed.
  task automatic episode_run_error();
    int my_epoch;
    int saved[3];
    int checked;
    my_epoch = epoch;
    new_episode();
    saved           = '{knob_ar_ready, knob_rd_err, knob_wr_err};
    knob_ar_ready   = 100;
    knob_rd_err     = 0;
    knob_wr_err     = 0;
    fail_seen       = 1'b0;
    checked         = runs_after_fail;
    force_error_run = 6;
    rd_hold         = 1'b1;
    fork
      run_tiles(my_epoch, 1, MODE_PORTS16);
      run_llr(my_epoch, 1);
      if (ITERATIVE != 0) run_spill(my_epoch, 1);
      run_cmpl(my_epoch, 1);
      begin
        int stable;
        int last;
        stable = 0;
        last   = -1;
        while (stable < 200) begin
          @(negedge clk);
          stable = (rd_outstanding == last && rd_outstanding > 0) ? stable + 1 : 0;
          last   = rd_outstanding;
        end
        rd_newest = 1'b1;
        rd_hold   = 1'b0;
      end
      wait_quiet(my_epoch, 1, 0);
    join
    rd_newest       = 1'b0;
    force_error_run = -1;
    knob_ar_ready   = saved[0];
    knob_rd_err     = saved[1];
    knob_wr_err     = saved[2];
    check(fail_seen && !landed_at_fail[6] && landed_at_fail != '0, $sformatf(
          "run error: runs %h landed when the read of run 6 failed", landed_at_fail));
    check(runs_after_fail > checked, "run error: no run returned after the failed read");
    finish_episode("run error");
  endtask

  // Sixteen ports with every read held until 32 are in flight, then an
  // abort of the job before any data returns
  task automatic episode_abort_full();
    int my_epoch;
    int saved[3];
    my_epoch = epoch;
    new_episode();
    saved         = '{knob_ar_ready, knob_rd_err, knob_wr_err};
    knob_ar_ready = 100;
    knob_rd_err   = 0;
    knob_wr_err   = 0;
    rd_hold       = 1'b1;
    fork
      run_tiles(my_epoch, 1, MODE_PORTS16);
      run_llr(my_epoch, 1);
      if (ITERATIVE != 0) run_spill(my_epoch, 1);
      run_cmpl(my_epoch, 1);
      begin
        int waited;
        int slot;
        waited = 0;
        while (rd_outstanding < 32 && waited < 5000) begin
          @(negedge clk);
          waited++;
        end
        check(rd_outstanding == 32, $sformatf(
              "abort: only %0d reads in flight with data held", rd_outstanding));
        wait_job(my_epoch, 0, slot);
        kill_request[slot] = 1'b1;
        idle_cycles(100);
        check(rd_outstanding == 32 && dma_rd_busy[slot], "abort: reads in flight after the kill");
        rd_hold = 1'b0;
      end
      wait_quiet(my_epoch, 1, 0);
    join
    knob_ar_ready = saved[0];
    knob_rd_err   = saved[1];
    knob_wr_err   = saved[2];
    finish_episode("abort");
  endtask

  // A spilled job of 8 layers: 12 R records of 8 beats at each tile start,
  // then y' runs of 24 beats, offered back to back with the write channel
  // open. The write path moves a beat a cycle with at most one idle cycle
  // between bursts, so the stream may stall only that often.
  int spill_stalls = 0;
  bit spill_measure = 1'b0;

  always @(posedge clk) begin
    if (rst_n && spill_measure && rot_spill_valid && !dma_spill_ready) spill_stalls++;
  end

  function automatic int run_bursts(longint addr, int bytes);
    int     bursts;
    longint beat;
    longint last;
    bursts = 0;
    beat   = addr & ~longint'(31);
    last   = (addr + bytes - 1) & ~longint'(31);
    while (beat <= last) begin
      longint page_end;
      longint burst_end;
      page_end  = (beat & ~(PAGE - 1)) + PAGE - 32;
      burst_end = beat + 32 * 15;
      if (burst_end > page_end) burst_end = page_end;
      if (burst_end > last) burst_end = last;
      bursts++;
      beat = burst_end + 32;
    end
    return bursts;
  endfunction

  task automatic episode_spill_rate();
    int saved  [6];
    int bursts;
    int beats;
    int slot;
    saved = '{knob_aw_ready, knob_w_ready, knob_b_delay, knob_rd_err, knob_wr_err, knob_fetches};
    knob_aw_ready = 100;
    knob_w_ready = 100;
    knob_b_delay = 4;
    knob_rd_err = 0;
    knob_wr_err = 0;
    knob_fetches = 0;
    spill_gaps = 1'b0;
    llr_after_spill = 1'b1;
    spill_stalls = 0;
    spill_measure = 1'b1;
    slot = next_slot;
    episode_mixed("spill rate", 1, MODE_SPILL8, 0);
    spill_measure   = 1'b0;
    spill_gaps      = 1'b1;
    llr_after_spill = 1'b0;
    bursts          = 0;
    beats           = 0;
    for (int tile = 0; tile < 2; tile++) begin
      for (int sc = 0; sc < MS_SUBCARRIERS; sc++) begin
        bursts += run_bursts(ctx_tile(slot, tile) + 256 * sc, 256);
        beats += 8;
      end
      for (int symbol = 0; symbol < MS_SYMBOLS; symbol++) begin
        bursts += run_bursts(ctx_tile(slot, tile) + 3072 + 768 * symbol, 768);
        beats += 24;
      end
    end
    check(spill_stalls <= bursts + SPILL_START, $sformatf(
          "spill rate: %0d beats in %0d bursts stalled %0d cycles", beats, bursts, spill_stalls));
    $display("spill rate: %0d beats in %0d bursts stalled %0d cycles", beats, bursts, spill_stalls);
    knob_aw_ready = saved[0];
    knob_w_ready  = saved[1];
    knob_b_delay  = saved[2];
    knob_rd_err   = saved[3];
    knob_wr_err   = saved[4];
    knob_fetches  = saved[5];
  endtask

  // Reset in mid-traffic, then a clean episode from the first cycle after
  // the release
  task automatic episode_reset(int at_cycle);
    int my_epoch;
    my_epoch = epoch;
    new_episode();
    fork
      run_tiles(my_epoch, knob_jobs, MODE_MIXED);
      run_llr(my_epoch, knob_jobs);
      if (ITERATIVE != 0) run_spill(my_epoch, knob_jobs);
      run_cmpl(my_epoch, knob_jobs);
      run_fetch(my_epoch, knob_fetches);
      begin
        idle_cycles(at_cycle);
        epoch++;
        rst_n = 1'b0;
        repeat (4) begin
          @(negedge clk);
          check(
              !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready && !axi_bready &&
                !dma_tile_ready && !dma_wr_ready && !dma_fetch_ready && !dma_cmpl_ready,
              "a port is open during reset");
        end
        clear_models();
        rst_n = 1'b1;
      end
    join
    $display("reset at cycle %0d", cycle);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("jobs=%d", knob_jobs));
    void'($value$plusargs("watchdog=%d", knob_watchdog));
    void'($value$plusargs("lat_min=%d", knob_lat_min));
    void'($value$plusargs("lat_max=%d", knob_lat_max));
    void'($value$plusargs("ar_ready=%d", knob_ar_ready));
    void'($value$plusargs("r_valid=%d", knob_r_valid));
    void'($value$plusargs("aw_ready=%d", knob_aw_ready));
    void'($value$plusargs("w_ready=%d", knob_w_ready));
    void'($value$plusargs("rd_err=%d", knob_rd_err));
    void'($value$plusargs("wr_err=%d", knob_wr_err));
    void'($value$plusargs("fetches=%d", knob_fetches));
    void'($value$plusargs("rate_latency=%d", knob_rate_latency));

    // The reset falls before the first clock edge so every flop starts known
    #0.1 rst_n = 1'b0;
    for (int slot = 0; slot < 4; slot++) slot_desc[slot] = '0;
    regs_slot_kill = '0;
    clear_models();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    episode_mixed("mixed", knob_jobs, MODE_MIXED, knob_aborts);
    episode_tags();
    episode_reverse("reverse", MODE_TAGS);
    episode_reverse("reverse M=16", MODE_PORTS16);
    episode_run_error();
    episode_abort_full();
    episode_rate(8);
    episode_rate(16);
    if (ITERATIVE != 0) episode_spill_rate();
    episode_mixed("pages", knob_jobs / 2, MODE_PAGES, 0);
    episode_errors();
    episode_reset(rand_range(500, 4000));
    episode_mixed("after reset", knob_jobs / 2, MODE_MIXED, 1);

    if (ITERATIVE != 0) begin
      check(reloads_narrow > 0 && reloads_wide > 0, $sformatf(
            "%0d reloads of up to 4 layers and %0d of more ran", reloads_narrow, reloads_wide));
    end
    $display("%0d runs checked against a failed read of their tile", runs_after_fail);
    check(largest_chn_tiles > 0, "no channel tile of 16 ports and 8 layers was checked");
    check(halves_both_open > 0, "no vector record came while runs of the other half were open");
    $display("%0d vector records while runs of the other half were open", halves_both_open);

    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors, %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
