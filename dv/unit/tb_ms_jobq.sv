// ============================================================================
// tb_ms_jobq.sv : ms_regs and ms_jobq against a behavioral DMA
// ============================================================================

module tb_ms_jobq;

  parameter int ITERATIVE = 0;

  `include "ms_defs.vh"

  localparam int CYCLE_LIMIT = 3_000_000;
  localparam int ERROR_LIMIT = 20;
  localparam int RINGS = 4;
  localparam int SLOTS = 4;

  // Register map
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_BUILD = 12'h004;
  localparam logic [11:0] R_IRQ_STATUS = 12'h010;
  localparam logic [11:0] R_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] R_ERR_INFO = 12'h020;
  localparam logic [11:0] R_ERR_ADDR_LO = 12'h024;
  localparam logic [11:0] R_ERR_ADDR_HI = 12'h028;
  localparam logic [11:0] R_ERR_CLEAR = 12'h02C;
  localparam logic [11:0] R_RING = 12'h100;
  localparam logic [11:0] R_SLOT = 12'h400;
  localparam logic [5:0] RR_BASE_LO = 6'h00;
  localparam logic [5:0] RR_BASE_HI = 6'h04;
  localparam logic [5:0] RR_SIZE = 6'h08;
  localparam logic [5:0] RR_CMPL_LO = 6'h0C;
  localparam logic [5:0] RR_CMPL_HI = 6'h10;
  localparam logic [5:0] RR_PROD = 6'h14;
  localparam logic [5:0] RR_FETCH = 6'h18;
  localparam logic [5:0] RR_DONE = 6'h1C;
  localparam logic [5:0] RR_CTRL = 6'h20;
  localparam logic [5:0] RR_STATUS = 6'h24;

  // Status codes and error log codes
  localparam logic [7:0] ST_OK = 8'd0;
  localparam logic [7:0] ST_INVALID = 8'd1;
  localparam logic [7:0] ST_ABORTED = 8'd2;
  localparam logic [7:0] ST_READ = 8'd3;
  localparam logic [7:0] ST_WRITE = 8'd4;
  localparam logic [7:0] ST_FRAME = 8'd5;
  localparam logic [2:0] EC_READ = 3'd1;
  localparam logic [2:0] EC_WRITE = 3'd2;
  localparam logic [2:0] EC_FRAME = 3'd3;
  localparam logic [2:0] EC_FETCH = 3'd4;
  localparam logic [2:0] EC_CMPL = 3'd5;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  // Tile record bits
  localparam int T_RELOAD = 11;
  localparam int T_SPILL = 12;
  localparam int T_KILL = 13;
  localparam int T_LAST = 14;
  localparam int T_EMPTY = 15;
  localparam int T_PERMUTE = 16;
  localparam int T_PART_LAST = 17;

  // Descriptor fields of word 1
  localparam int D_M_HI = 42;
  localparam int D_SPILL = 58;
  localparam int D_RELOAD = 59;
  localparam int D_APRIORI = 60;
  localparam int D_STREAM = 61;
  localparam int D_PERMUTE = 62;

  localparam longint NEVER = 64'sh7FFF_FFFF_FFFF_FFFF;

  // ==========================================================================
  // Clock, reset and checks
  // ==========================================================================
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  int     checks = 0;
  int     errors = 0;

  always #1 clk = ~clk;

  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $error("[%0d] %s", cycle, what);
      if (errors >= ERROR_LIMIT) $fatal(1, "too many errors");
    end
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic                               apb_psel = 1'b0;
  logic                               apb_penable = 1'b0;
  logic                               apb_pwrite = 1'b0;
  logic [              MS_APB_AW-1:0] apb_paddr = '0;
  logic [              MS_APB_DW-1:0] apb_pwdata = '0;
  logic [              MS_APB_SW-1:0] apb_pstrb = '0;
  wire  [              MS_APB_DW-1:0] apb_prdata;
  wire                                apb_pready;
  wire                                apb_pslverr;
  wire                                irq;

  wire  [     MS_RINGS*MS_AXI_AW-1:0] regs_ring_base;
  wire  [MS_RINGS*MS_RING_SIZE_W-1:0] regs_ring_size;
  wire  [     MS_RINGS*MS_AXI_AW-1:0] regs_ring_cmpl;
  wire  [ MS_RINGS*MS_RING_IDX_W-1:0] regs_ring_prod;
  wire  [               MS_RINGS-1:0] regs_ring_enable;
  wire  [MS_RINGS*MS_RC_WEIGHT_W-1:0] regs_ring_weight;
  wire  [               MS_RINGS-1:0] regs_ring_abort;
  wire  [ MS_RINGS*MS_RING_IDX_W-1:0] jobq_ring_fetch;
  wire  [ MS_RINGS*MS_RING_IDX_W-1:0] jobq_ring_done;
  wire  [               MS_RINGS-1:0] jobq_ring_busy;
  wire  [               MS_RINGS-1:0] jobq_ring_aborting;
  wire  [               MS_RINGS-1:0] jobq_ring_abort_done;
  wire  [               MS_RINGS-1:0] jobq_ring_done_irq;
  wire                                jobq_start_valid;
  wire  [               MS_TAG_W-1:0] jobq_start_slot;
  wire  [              MS_RING_W-1:0] jobq_start_ring;
  wire  [          MS_RING_IDX_W-1:0] jobq_start_index;
  wire  [              MS_DESC_W-1:0] jobq_start_desc;
  wire  [            MS_STATUS_W-1:0] jobq_start_status;
  wire  [               MS_SLOTS-1:0] jobq_slot_kill;
  wire  [               MS_SLOTS-1:0] jobq_slot_free;
  wire                                jobq_fetch_err_valid;
  wire  [              MS_RING_W-1:0] jobq_fetch_err_ring;
  wire  [              MS_AXI_AW-1:0] jobq_fetch_err_addr;
  wire  [              MS_RESP_W-1:0] jobq_fetch_err_resp;
  wire                                jobq_cmpl_err_valid;
  wire  [               MS_TAG_W-1:0] jobq_cmpl_err_slot;
  wire  [              MS_AXI_AW-1:0] jobq_cmpl_err_addr;
  wire  [              MS_RESP_W-1:0] jobq_cmpl_err_resp;
  wire  [     MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  wire  [               MS_SLOTS-1:0] regs_slot_valid;
  wire  [               MS_SLOTS-1:0] regs_slot_kill;
  wire  [     MS_SLOTS*MS_RING_W-1:0] regs_slot_ring;
  wire  [ MS_SLOTS*MS_RING_IDX_W-1:0] regs_slot_index;
  wire  [   MS_SLOTS*MS_STATUS_W-1:0] regs_slot_status;
  wire  [     MS_SLOTS*MS_AXI_AW-1:0] regs_slot_err_addr;
  wire  [     MS_SLOTS*MS_RESP_W-1:0] regs_slot_err_resp;

  wire                                jobq_fetch_valid;
  logic                               dma_fetch_ready = 1'b0;
  wire  [              MS_AXI_AW-1:0] jobq_fetch_addr;
  wire  [          MS_PREFETCH_W-1:0] jobq_fetch_entry;
  logic                               dma_desc_valid = 1'b0;
  logic [          MS_PREFETCH_W-1:0] dma_desc_entry = '0;
  logic                               dma_desc_beat = 1'b0;
  logic [              MS_AXI_DW-1:0] dma_desc_data = '0;
  logic [              MS_RESP_W-1:0] dma_desc_resp = '0;
  wire                                jobq_tile_valid;
  logic                               dma_tile_ready = 1'b0;
  wire  [             MS_TINFO_W-1:0] jobq_tile_info;
  wire                                jobq_cmpl_valid;
  logic                               dma_cmpl_ready = 1'b0;
  wire  [              MS_AXI_AW-1:0] jobq_cmpl_addr;
  wire  [              MS_CMPL_W-1:0] jobq_cmpl_data;
  logic                               dma_cmpl_done = 1'b0;
  logic [              MS_RESP_W-1:0] dma_cmpl_resp = '0;
  logic                               dma_end_valid = 1'b0;
  logic [               MS_TAG_W-1:0] dma_end_tag = '0;
  logic [         MS_DMA_STATS_W-1:0] dma_end_stats = '0;
  logic [               MS_SLOTS-1:0] dma_wr_busy = '0;
  logic [               MS_SLOTS-1:0] dma_rd_busy = '0;
  logic                               dma_err_valid = 1'b0;
  logic [          MS_ERR_CODE_W-1:0] dma_err_code = '0;
  logic [               MS_TAG_W-1:0] dma_err_tag = '0;
  logic [              MS_AXI_AW-1:0] dma_err_addr = '0;
  logic [              MS_RESP_W-1:0] dma_err_resp = '0;
  logic                               llr_frame_err_valid = 1'b0;
  logic [               MS_TAG_W-1:0] llr_frame_err_tag = '0;
  logic [               MS_SLOTS-1:0] llr_apri_busy = '0;

  ms_regs #(
      .ITERATIVE(ITERATIVE)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (3'b000),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .irq                 (irq),
      .regs_ring_base      (regs_ring_base),
      .regs_ring_size      (regs_ring_size),
      .regs_ring_cmpl      (regs_ring_cmpl),
      .regs_ring_prod      (regs_ring_prod),
      .regs_ring_enable    (regs_ring_enable),
      .regs_ring_weight    (regs_ring_weight),
      .regs_ring_abort     (regs_ring_abort),
      .jobq_ring_fetch     (jobq_ring_fetch),
      .jobq_ring_done      (jobq_ring_done),
      .jobq_ring_busy      (jobq_ring_busy),
      .jobq_ring_aborting  (jobq_ring_aborting),
      .jobq_ring_abort_done(jobq_ring_abort_done),
      .jobq_ring_done_irq  (jobq_ring_done_irq),
      .jobq_start_valid    (jobq_start_valid),
      .jobq_start_slot     (jobq_start_slot),
      .jobq_start_ring     (jobq_start_ring),
      .jobq_start_index    (jobq_start_index),
      .jobq_start_desc     (jobq_start_desc),
      .jobq_start_status   (jobq_start_status),
      .jobq_slot_kill      (jobq_slot_kill),
      .jobq_slot_free      (jobq_slot_free),
      .jobq_fetch_err_valid(jobq_fetch_err_valid),
      .jobq_fetch_err_ring (jobq_fetch_err_ring),
      .jobq_fetch_err_addr (jobq_fetch_err_addr),
      .jobq_fetch_err_resp (jobq_fetch_err_resp),
      .jobq_cmpl_err_valid (jobq_cmpl_err_valid),
      .jobq_cmpl_err_slot  (jobq_cmpl_err_slot),
      .jobq_cmpl_err_addr  (jobq_cmpl_err_addr),
      .jobq_cmpl_err_resp  (jobq_cmpl_err_resp),
      .dma_err_valid       (dma_err_valid),
      .dma_err_code        (dma_err_code),
      .dma_err_tag         (dma_err_tag),
      .dma_err_addr        (dma_err_addr),
      .dma_err_resp        (dma_err_resp),
      .llr_frame_err_valid (llr_frame_err_valid),
      .llr_frame_err_tag   (llr_frame_err_tag),
      .regs_slot_desc      (regs_slot_desc),
      .regs_slot_valid     (regs_slot_valid),
      .regs_slot_kill      (regs_slot_kill),
      .regs_slot_ring      (regs_slot_ring),
      .regs_slot_index     (regs_slot_index),
      .regs_slot_status    (regs_slot_status),
      .regs_slot_err_addr  (regs_slot_err_addr),
      .regs_slot_err_resp  (regs_slot_err_resp)
  );

  ms_jobq #(
      .ITERATIVE(ITERATIVE)
  ) u_jobq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_ring_base      (regs_ring_base),
      .regs_ring_size      (regs_ring_size),
      .regs_ring_cmpl      (regs_ring_cmpl),
      .regs_ring_prod      (regs_ring_prod),
      .regs_ring_enable    (regs_ring_enable),
      .regs_ring_weight    (regs_ring_weight),
      .regs_ring_abort     (regs_ring_abort),
      .regs_slot_desc      (regs_slot_desc),
      .regs_slot_valid     (regs_slot_valid),
      .regs_slot_kill      (regs_slot_kill),
      .regs_slot_ring      (regs_slot_ring),
      .regs_slot_index     (regs_slot_index),
      .regs_slot_status    (regs_slot_status),
      .regs_slot_err_addr  (regs_slot_err_addr),
      .regs_slot_err_resp  (regs_slot_err_resp),
      .jobq_ring_fetch     (jobq_ring_fetch),
      .jobq_ring_done      (jobq_ring_done),
      .jobq_ring_busy      (jobq_ring_busy),
      .jobq_ring_aborting  (jobq_ring_aborting),
      .jobq_ring_abort_done(jobq_ring_abort_done),
      .jobq_ring_done_irq  (jobq_ring_done_irq),
      .jobq_start_valid    (jobq_start_valid),
      .jobq_start_slot     (jobq_start_slot),
      .jobq_start_ring     (jobq_start_ring),
      .jobq_start_index    (jobq_start_index),
      .jobq_start_desc     (jobq_start_desc),
      .jobq_start_status   (jobq_start_status),
      .jobq_slot_kill      (jobq_slot_kill),
      .jobq_slot_free      (jobq_slot_free),
      .jobq_fetch_err_valid(jobq_fetch_err_valid),
      .jobq_fetch_err_ring (jobq_fetch_err_ring),
      .jobq_fetch_err_addr (jobq_fetch_err_addr),
      .jobq_fetch_err_resp (jobq_fetch_err_resp),
      .jobq_cmpl_err_valid (jobq_cmpl_err_valid),
      .jobq_cmpl_err_slot  (jobq_cmpl_err_slot),
      .jobq_cmpl_err_addr  (jobq_cmpl_err_addr),
      .jobq_cmpl_err_resp  (jobq_cmpl_err_resp),
      .jobq_fetch_valid    (jobq_fetch_valid),
      .dma_fetch_ready     (dma_fetch_ready),
      .jobq_fetch_addr     (jobq_fetch_addr),
      .jobq_fetch_entry    (jobq_fetch_entry),
      .dma_desc_valid      (dma_desc_valid),
      .dma_desc_entry      (dma_desc_entry),
      .dma_desc_beat       (dma_desc_beat),
      .dma_desc_data       (dma_desc_data),
      .dma_desc_resp       (dma_desc_resp),
      .jobq_tile_valid     (jobq_tile_valid),
      .dma_tile_ready      (dma_tile_ready),
      .jobq_tile_info      (jobq_tile_info),
      .jobq_cmpl_valid     (jobq_cmpl_valid),
      .dma_cmpl_ready      (dma_cmpl_ready),
      .jobq_cmpl_addr      (jobq_cmpl_addr),
      .jobq_cmpl_data      (jobq_cmpl_data),
      .dma_cmpl_done       (dma_cmpl_done),
      .dma_cmpl_resp       (dma_cmpl_resp),
      .dma_end_valid       (dma_end_valid),
      .dma_end_tag         (dma_end_tag),
      .dma_end_stats       (dma_end_stats),
      .dma_wr_busy         (dma_wr_busy),
      .dma_rd_busy         (dma_rd_busy),
      .llr_apri_busy       (llr_apri_busy)
  );

  // ==========================================================================
  // Jobs and expectations
  // ==========================================================================
  typedef struct {
    logic [511:0] desc;
    bit           valid;
    bit           stream;
    bit           start_ok;
    int           ring;
    int           index;
    longint       post_edge;
    longint       start_edge;
    longint       present_edge;
    int           start_seq;
    int           tiles;
    bit           last_seen;
    logic [95:0]  stats;
    longint       err_edge;
    logic [7:0]   err_status;
    logic [39:0]  err_addr;
    logic [1:0]   err_resp;
    int           err_plan;
    bit           done;
    logic [7:0]   status;
  } job_t;

  job_t          jobs                 [int];
  int            start_order          [    $];
  int            slot_job             [SLOTS];
  int            start_count;
  int            tile_seq;
  int            presented;
  int            completed;

  logic   [31:0] mem                  [longint];
  bit            fetch_fail           [longint];
  bit            cmpl_fail            [longint];
  int            fetch_log            [    $];
  int            status_seen          [    8];
  int            fence_waits;
  int            cut_tiles;
  int            stream_killed;
  int            permute_tiles;

  logic   [39:0] ring_base            [RINGS];
  logic   [39:0] ring_cmpl            [RINGS];
  int            ring_size            [RINGS];
  int            ring_prod            [RINGS];
  int            ring_next            [RINGS];
  int            ring_done            [RINGS];
  int            ring_records         [RINGS];
  longint        ring_abort_edge      [RINGS];

  logic   [12:0] exp_irq;

  // Knobs of the DMA model, in percent
  int            fetch_ready_pct = 70;
  int            tile_ready_pct = 50;
  int            cmpl_ready_pct = 60;
  int            err_pct = 0;
  int            frame_pct = 0;

  // Error log: the logged error, the most recent one and COUNT
  typedef struct packed {
    logic [2:0]  code;
    logic [1:0]  ring;
    logic [1:0]  slot;
    logic [39:0] addr;
    logic [1:0]  resp;
  } log_error_t;

  localparam log_error_t NO_ERROR = '0;

  log_error_t exp_logged;
  log_error_t exp_recent;
  int         exp_err_count;
  // Only the first error of a cycle can be logged or kept as the most recent
  bit         error_seen;

  function automatic int key(int ring, int index);
    return ring * 65536 + (index & 16'hFFFF);
  endfunction

  function automatic logic [39:0] desc_addr(int ring, int index);
    return ring_base[ring] + 40'(64 * (index & ((1 << ring_size[ring]) - 1)));
  endfunction

  function automatic logic [39:0] record_addr(int ring, int index);
    return ring_cmpl[ring] + 40'(32 * (index & ((1 << ring_size[ring]) - 1)));
  endfunction

  task automatic log_error(input logic [2:0] code, input int ring, input int slot,
                           input logic [39:0] addr, input logic [1:0] resp);
    if (!error_seen) begin
      exp_recent = '{code, 2'(ring), 2'(slot), addr, resp};
      if (exp_logged.code == 3'd0) exp_logged = exp_recent;
    end
    error_seen = 1'b1;
    if (exp_err_count < 65535) exp_err_count++;
    exp_irq[12] = 1'b1;
  endtask

  // ERR_CLEAR with the named count, interface specification section 4.6
  task automatic clear_error_log(input int named);
    if (named == 0 || named >= exp_err_count) begin
      exp_logged    = NO_ERROR;
      exp_err_count = 0;
    end else begin
      exp_logged    = exp_recent;
      exp_err_count = exp_err_count - named;
    end
  endtask

  // --------------------------------------------------------------------------
  // Descriptor validity, interface specification section 5.2
  // --------------------------------------------------------------------------
  // SPAN[0] to SPAN[7] sit in words 2 and 3, SPAN[8] to SPAN[15] in words
  // 14 and 15
  function automatic int span_at(int level);
    return (level < 8) ? 64 + 8 * level : 448 + 8 * (level - 8);
  endfunction

  function automatic bit spec_valid(logic [511:0] d, int ring);
    int n = int'(d[35:32]);
    int m = int'({d[D_M_HI], d[39:36]});
    int pam = 2 << d[41:40];
    int clip = int'(d[55:48]);
    int rb_start = int'(d[8:0]);
    int rb_count = int'(d[24:16]);
    bit spill = d[58];
    bit reload = d[59];
    bit apriori = d[60];
    bit stream = d[61];
    bit permute = d[D_PERMUTE];
    int leaves = 1;
    int lower = 1;
    if (n == 0 || n > MS_JOB_MAX_LAYERS || m < n || m > MS_JOB_MAX_PORTS) return 0;
    if (rb_count == 0 || rb_start + rb_count > 273) return 0;
    if (clip == 0 || clip > 127) return 0;
    for (int l = 0; l < 2 * n; l++) begin
      int span = int'(d[span_at(l)+:8]);
      if (span == 0 || span > pam) return 0;
      leaves = leaves * span;
      if (l < 2 * n - 2) lower = lower * span;
    end
    if (leaves > 64) return 0;
    if (d[161:160] != 0 || d[193:192] != 0 || d[225:224] != 0 || d[257:256] != 0) return 0;
    if (d[385:384] != 0 || d[417:416] != 0) return 0;
    if ((spill || reload) && d[293:288] != 0) return 0;
    if (spill && reload) return 0;
    if (ITERATIVE == 0 && (spill || reload || apriori || stream)) return 0;
    if (ring != 0 && (apriori || stream)) return 0;
    if (permute && (spill || reload)) return 0;
    if (permute && (n > 4 || m > 8)) return 0;
    if (permute && (d[span_at(2*n-1)+:8] != 1 || d[span_at(2*n-2)+:8] != 1)) return 0;
    if (permute && (pam + 1) * lower > 64) return 0;
    return 1;
  endfunction

  // Spans of a PERMUTE job: both root levels at 1, and a product of the
  // lower levels up to 64 / (P + 1)
  function automatic logic [511:0] permute_spans(logic [511:0] d);
    int n = int'(d[35:32]);
    int pam = 2 << d[41:40];
    int lower = 1;
    int limit = 64 / (pam + 1);
    d[D_PERMUTE] = 1'b1;
    for (int l = 0; l < 2 * n - 2; l++) begin
      int most = (pam < limit / lower) ? pam : limit / lower;
      int span = $urandom_range(1, most);
      lower = lower * span;
      d[span_at(l)+:8] = 8'(span);
    end
    d[span_at(2*n-2)+:8] = 8'd1;
    d[span_at(2*n-1)+:8] = 8'd1;
    return d;
  endfunction

  // Lower spans of a PERMUTE job at the largest product that 64 / (P + 1)
  // allows, or at the smallest product above it that spans of at most P can
  // form. The layer count is raised where the lower levels need it.
  function automatic logic [511:0] permute_leaves(logic [511:0] d, bit over);
    int modulation = int'(d[41:40]);
    int n = int'(d[35:32]);
    if (modulation == 0) n = 4;
    else if (n < 2) n = 2;
    d[35:32] = 4'(n);
    if (int'(d[39:36]) < n) d[39:36] = 4'(n);
    d[D_PERMUTE] = 1'b1;
    for (int l = 0; l < 2 * n; l++) d[64+8*l+:8] = 8'd1;
    case (modulation)
      0: for (int l = 0; l < (over ? 5 : 4); l++) d[64+8*l+:8] = 8'd2;
      1: d[64+:16] = over ? 16'h0404 : 16'h0304;
      2: d[64+:8] = over ? 8'd8 : 8'd7;
      default: d[64+:8] = over ? 8'd4 : 8'd3;
    endcase
    return d;
  endfunction

  // --------------------------------------------------------------------------
  // Descriptor generator
  // --------------------------------------------------------------------------
  function automatic logic [511:0] make_desc(int ring, bit want_valid, int max_rb, int fence_pct);
    logic [511:0] d;
    int n = $urandom_range(1, MS_JOB_MAX_LAYERS);
    int m = $urandom_range(n, MS_JOB_MAX_PORTS);
    int modulation = $urandom_range(0, 3);
    int pam = 2 << modulation;
    int leaves = 1;
    int rb_count = $urandom_range(1, max_rb);
    int rb_start = chance(25) ? 273 - rb_count : $urandom_range(0, 273 - rb_count);
    for (int w = 0; w < 16; w++) d[32*w+:32] = $urandom;
    d[8:0] = 9'(rb_start);
    d[24:16] = 9'(rb_count);
    d[35:32] = 4'(n);
    d[39:36] = 4'(m % 16);
    d[D_M_HI] = (m >= 16);
    d[41:40] = 2'(modulation);
    d[55:48] = chance(10) ? 8'd127 : 8'($urandom_range(1, 127));
    d[57] = ($urandom_range(0, 99) < fence_pct);
    d[62:58] = 5'b00000;
    if (ITERATIVE != 0) begin
      case ($urandom_range(
          0, 3
      ))
        1: d[58] = 1'b1;
        2: d[59] = 1'b1;
        default: ;
      endcase
      if (ring == 0) d[61:60] = 2'($urandom_range(0, 3));
    end
    for (int l = 0; l < 2 * n; l++) begin
      int limit = (pam < 64 / leaves) ? pam : 64 / leaves;
      int span = $urandom_range(1, limit);
      leaves = leaves * span;
      d[span_at(l)+:8] = 8'(span);
    end
    if (modulation >= 2 && chance(20)) begin
      // exactly 64 leaves
      d[79:64] = 16'h0808;
      for (int l = 2; l < 2 * n; l++) d[span_at(l)+:8] = 8'd1;
    end
    d[161:160] = 2'b00;
    d[193:192] = 2'b00;
    d[225:224] = 2'b00;
    d[257:256] = 2'b00;
    d[293:288] = 6'd0;
    d[385:384] = 2'b00;
    d[417:416] = 2'b00;
    if (n <= 4 && m <= 8 && chance(25)) begin
      d = permute_spans(d);
      d[59:58] = 2'b00;
    end
    if (!want_valid) begin
      case ($urandom_range(
          0, 20
      ))
        0: d[35:32] = 4'd0;
        1:
        d[35:32] = chance(50) ? 4'(MS_JOB_MAX_LAYERS + 1) :
            4'($urandom_range(MS_JOB_MAX_LAYERS + 1, 15));
        2: begin
          d[35:32] = 4'd4;
          d[39:36] = 4'($urandom_range(0, 3));
        end
        3: begin
          if (chance(50)) d[39:36] = chance(50) ? 4'd9 : 4'($urandom_range(9, 15));
          else d[D_M_HI] = 1'b1;
        end
        4: d[24:16] = 9'd0;
        5: begin
          d[24:16] = 9'($urandom_range(1, 40));
          d[8:0]   = 9'(274 - int'(d[24:16]) + (chance(50) ? 0 : $urandom_range(1, 30)));
        end
        6: d[55:48] = 8'd0;
        7: d[55:48] = chance(50) ? 8'd128 : 8'($urandom_range(129, 255));
        8: d[span_at($urandom_range(0, 2*n-1))+:8] = 8'd0;
        9:
        d[span_at($urandom_range(0, 2*n-1))+:8] =
            8'(pam + (chance(50) ? 1 : $urandom_range(2, 20)));
        10: begin
          d[35:32] = 4'd2;
          d[39:36] = 4'd4;
          d[41:40] = 2'd3;
          d[95:64] = chance(50) ? 32'h0101_1010 : 32'h0101_0D05;
        end
        11: d[160+:2] = 2'($urandom_range(1, 3));
        12: d[192+:2] = 2'($urandom_range(1, 3));
        13: d[224+:2] = 2'($urandom_range(1, 3));
        14: d[256+:2] = 2'($urandom_range(1, 3));
        15: d[384+:2] = 2'($urandom_range(1, 3));
        16: d[416+:2] = 2'($urandom_range(1, 3));
        17: begin
          d = permute_spans(d);
          d[58+$urandom_range(0, 1)] = 1'b1;
        end
        18: begin
          d = permute_spans(d);
          d[span_at(2*n-$urandom_range(1, 2))+:8] = 8'($urandom_range(2, pam));
        end
        19: d = permute_leaves(d, 1);
        default: begin
          if (ITERATIVE == 0) d[58+$urandom_range(0, 3)] = 1'b1;
          else if (ring != 0) d[60+$urandom_range(0, 1)] = 1'b1;
          else d[59:58] = 2'b11;
        end
      endcase
    end
    return d;
  endfunction

  // ==========================================================================
  // APB driver
  // ==========================================================================
  longint apb_edge;

  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_pstrb   = strb;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    rdata    = apb_prdata;
    err      = apb_pslverr;
    apb_edge = cycle;
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input bit exp_err = 0);
    logic [31:0] rdata;
    bit err;
    apb_access(1'b1, addr, data, 4'hF, rdata, err);
    check(err == exp_err, $sformatf("write %03h: pslverr %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, input bit exp_err = 0);
    bit err;
    apb_access(1'b0, addr, '0, 4'h0, data, err);
    check(err == exp_err, $sformatf("read %03h: pslverr %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    apb_read(addr, data);
    check(data == value, $sformatf("%s: read %08h, expected %08h", what, data, value));
  endtask

  function automatic logic [11:0] ring_reg(int ring, logic [5:0] offset);
    return R_RING + 12'(ring * 'h40) + {6'd0, offset};
  endfunction

  // ==========================================================================
  // Behavioral DMA
  // ==========================================================================
  typedef struct {
    int          entry;
    logic [39:0] addr;
    longint      due;
    int          beat;
  } fetch_t;

  typedef struct {
    int     slot;
    longint due;
  } end_t;

  typedef struct {
    int     slot;
    longint due;
  } err_t;

  fetch_t fetch_queue   [    $];
  end_t   end_queue     [    $];
  err_t   err_queue     [    $];
  longint last_end_due;
  longint wr_clear_due  [SLOTS];
  longint apri_clear_due[SLOTS];
  bit     slot_ended    [SLOTS];
  bit     race_hold;
  bit     frame_hold;
  bit     cmpl_auto;
  int     cmpl_key;
  longint cmpl_due;
  bit     cmpl_pending;
  bit     cmpl_seen;

  function automatic bit chance(int pct);
    return $urandom_range(0, 99) < pct;
  endfunction

  function automatic bit killed_by(int k, longint stamp);
    job_t   j = jobs[k];
    longint abort_edge = ring_abort_edge[j.ring];
    if (!j.valid) return 1;
    if (abort_edge > j.post_edge && abort_edge < stamp) return 1;
    if (j.err_edge < stamp) return 1;
    return 0;
  endfunction

  function automatic logic [7:0] expected_status(int k, longint present);
    job_t j = jobs[k];
    longint abort_edge = ring_abort_edge[j.ring];
    longint first = NEVER;
    logic [7:0] status = ST_OK;
    if (!j.valid) begin
      first  = j.start_edge;
      status = ST_INVALID;
    end
    if (abort_edge > j.post_edge && abort_edge < present && abort_edge <= first) begin
      first  = abort_edge;
      status = ST_ABORTED;
    end
    if (j.err_edge < present && j.err_edge <= first) status = j.err_status;
    return status;
  endfunction

  // --------------------------------------------------------------------------
  // Tile checks
  // --------------------------------------------------------------------------
  task automatic take_tile(input logic [MS_TINFO_W-1:0] info);
    int slot = int'(info[1:0]);
    int tile = int'(info[10:2]);
    int k = slot_job[slot];
    int rb_count;
    bit first;
    check(jobs.exists(k), $sformatf("tile for slot %0d with no started job", slot));
    if (!jobs.exists(k)) return;
    rb_count = int'(jobs[k].desc[24:16]);
    first = (jobs[k].tiles == 0);
    check(!jobs[k].last_seen, $sformatf("tile after the last tile of job %0h", k));
    check(jobs[k].start_seq == tile_seq, $sformatf("tile of job %0h out of start order", k));
    check(tile == jobs[k].tiles, $sformatf("job %0h tile %0d, expected %0d", k, tile, jobs[k].tiles
          ));
    if (info[T_EMPTY]) begin
      check(info[T_LAST] && info[T_KILL], $sformatf("empty tile of job %0h not killed last", k));
      check(killed_by(k, cycle) && !(jobs[k].valid && jobs[k].stream), $sformatf(
            "empty tile of live job %0h", k));
    end else begin
      check(jobs[k].valid, $sformatf("data tile of invalid job %0h", k));
      check(info[T_LAST] == (tile == rb_count - 1), $sformatf(
            "job %0h tile %0d LAST %0d", k, tile, info[T_LAST]));
    end
    if (info[T_KILL]) begin
      check(killed_by(k, cycle), $sformatf("KILL on tile of live job %0h", k));
    end
    if (jobs[k].valid) begin
      check(info[T_RELOAD] == jobs[k].desc[59] && info[T_SPILL] == jobs[k].desc[58], $sformatf(
            "job %0h tile flags", k));
    end else begin
      check(info[T_RELOAD] == 1'b0 && info[T_SPILL] == 1'b0, $sformatf(
            "invalid job %0h tile flags", k));
    end
    check(info[T_PERMUTE] == (jobs[k].start_ok && jobs[k].desc[D_PERMUTE]), $sformatf(
          "job %0h tile PERMUTE %0d", k, info[T_PERMUTE]));
    check(!info[T_PART_LAST], $sformatf("job %0h tile with PART_LAST", k));
    if (info[T_PERMUTE]) permute_tiles++;
    if (info[T_EMPTY] && tile > 0) cut_tiles++;
    if (info[T_KILL] && !info[T_EMPTY] && jobs[k].stream) stream_killed++;
    if (first && !info[T_EMPTY] && jobs[k].desc[57]) begin
      check(completed == jobs[k].start_seq, $sformatf(
            "FENCE job %0h ran ahead of %0d jobs", k, jobs[k].start_seq - completed));
    end
    if (first) begin
      slot_ended[slot] = 1'b0;
      dma_rd_busy[slot] = 1'b1;
      dma_wr_busy[slot] = 1'b1;
      wr_clear_due[slot] = NEVER;
      apri_clear_due[slot] = NEVER;
      if (ITERATIVE != 0) llr_apri_busy[slot] = 1'b1;
      if (jobs[k].valid && jobs[k].err_plan > 0) begin
        for (int e = 0; e < jobs[k].err_plan; e++) begin
          err_queue.push_back('{slot, cycle + $urandom_range(1, 4)});
        end
      end
    end
    jobs[k].tiles++;
    if (info[T_LAST]) begin
      longint due = cycle + $urandom_range(6, 60);
      jobs[k].last_seen = 1'b1;
      tile_seq++;
      last_end_due = (due > last_end_due + 1) ? due : last_end_due + 1;
      end_queue.push_back('{slot, last_end_due});
    end
  endtask

  // --------------------------------------------------------------------------
  // Completion record checks
  // --------------------------------------------------------------------------
  task automatic take_record(input logic [39:0] addr, input logic [255:0] data);
    int k;
    job_t j;
    logic [7:0] status;
    bit err_fields;
    check(presented < start_order.size(), "completion record with no started job");
    if (presented >= start_order.size()) return;
    k = start_order[presented];
    j = jobs[k];
    status = expected_status(k, j.present_edge);
    err_fields = (status == ST_READ) || (status == ST_WRITE) || (status == ST_FRAME);
    check(j.last_seen, $sformatf("record of job %0h before its last tile", k));
    check(j.index == ring_next[j.ring], $sformatf(
          "ring %0d record %0d, expected %0d", j.ring, j.index, ring_next[j.ring]));
    check(addr == record_addr(j.ring, j.index), $sformatf("job %0h record at %010h", k, addr));
    check(data[31:0] == j.desc[159:128], $sformatf("job %0h cookie", k));
    check(data[39:32] == status, $sformatf(
          "job %0h status %0d, expected %0d", k, data[39:32], status));
    check(data[41:40] == 2'(j.ring) && data[43:42] == 2'(presented % SLOTS), $sformatf(
          "job %0h ring %0d slot %0d", k, data[41:40], data[43:42]));
    check(data[47:44] == 4'd0 && data[63:48] == 16'(j.index), $sformatf("job %0h index", k));
    check(data[159:64] == j.stats, $sformatf("job %0h statistics", k));
    if (err_fields) begin
      check(data[199:160] == j.err_addr && data[201:200] == j.err_resp, $sformatf(
            "job %0h error address %010h resp %0d", k, data[199:160], data[201:200]));
    end else begin
      check(data[201:160] == '0, $sformatf("job %0h error fields not zero", k));
    end
    check(data[255:202] == '0, $sformatf("job %0h reserved record bits", k));
    if (status == ST_OK && j.valid && !killed_by(k, j.present_edge)) begin
      check(j.tiles == int'(j.desc[24:16]), $sformatf("job %0h ran %0d tiles", k, j.tiles));
    end
    if (!j.valid) begin
      check(j.tiles == 1, $sformatf("invalid job %0h ran %0d tiles", k, j.tiles));
    end
    if (status < 8) status_seen[status]++;
    jobs[k].status = data[39:32];
    ring_next[j.ring]++;
    presented++;
  endtask

  // --------------------------------------------------------------------------
  // Sampling at the clock edge
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_queue.delete();
      end_queue.delete();
      err_queue.delete();
      cmpl_pending = 1'b0;
      cmpl_seen    = 1'b0;
    end else begin
      // a clear acts ahead of the errors of its cycle
      error_seen = 1'b0;
      if (apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == R_ERR_CLEAR &&
          apb_pstrb == 4'hF && apb_pwdata[0]) begin
        clear_error_log(int'(apb_pwdata[31:16]));
      end

      if (jobq_start_valid) begin
        automatic int k = key(int'(jobq_start_ring), int'(jobq_start_index));
        check(jobs.exists(k), $sformatf("start of unknown job %0h", k));
        if (jobs.exists(k)) begin
          check(int'(jobq_start_slot) == start_count % SLOTS, "start out of slot rotation");
          check(jobq_start_desc == jobs[k].desc, $sformatf("job %0h descriptor copy", k));
          check(jobs[k].start_edge == NEVER, $sformatf("job %0h started twice", k));
          jobs[k].start_edge = cycle;
          jobs[k].start_seq = start_count;
          // an abort of the ring after the doorbell, this cycle included,
          // starts the job ABORTED
          jobs[k].start_ok   = jobs[k].valid && !regs_ring_abort[jobs[k].ring] &&
              !(ring_abort_edge[jobs[k].ring] > jobs[k].post_edge);
          if (jobs[k].desc[57] && jobs[k].valid && start_count > completed) fence_waits++;
          slot_job[jobq_start_slot] = k;
          start_order.push_back(k);
          start_count++;
        end
      end

      if (jobq_fetch_valid && dma_fetch_ready) begin
        automatic int ring = -1;
        for (int r = 0; r < RINGS; r++) begin
          if (jobq_fetch_addr >= ring_base[r] &&
              jobq_fetch_addr < ring_base[r] + 40'(64 << ring_size[r]))
            ring = r;
        end
        check(ring >= 0, $sformatf("fetch outside every ring at %010h", jobq_fetch_addr));
        fetch_log.push_back(ring);
        fetch_queue.push_back('{int'(jobq_fetch_entry), jobq_fetch_addr,
                              cycle + $urandom_range(4, 40), 0});
      end

      if (jobq_tile_valid && dma_tile_ready) take_tile(jobq_tile_info);

      if (jobq_cmpl_valid && !cmpl_seen) begin
        cmpl_seen = 1'b1;
        if (presented < start_order.size()) begin
          automatic int k = start_order[presented];
          automatic int slot = presented % SLOTS;
          jobs[k].present_edge = cycle;
          check(
              !dma_wr_busy[slot] && !dma_rd_busy[slot] && !llr_apri_busy[slot] && jobs[k].last_seen,
              $sformatf("record of job %0h presented while it still had traffic", k));
        end
      end

      if (jobq_cmpl_valid && dma_cmpl_ready) begin
        cmpl_key = (presented < start_order.size()) ? start_order[presented] : -1;
        take_record(jobq_cmpl_addr, jobq_cmpl_data);
        cmpl_pending = 1'b1;
        cmpl_seen    = 1'b0;
        cmpl_due     = cycle + $urandom_range(2, 30);
      end

      if (dma_err_valid) begin
        automatic int k = slot_job[dma_err_tag];
        if (jobs[k].err_edge == NEVER) begin
          jobs[k].err_edge   = cycle;
          jobs[k].err_status = {5'd0, dma_err_code} + 8'd2;
          jobs[k].err_addr   = dma_err_addr;
          jobs[k].err_resp   = dma_err_resp;
        end
        log_error(dma_err_code, jobs[k].ring, int'(dma_err_tag), dma_err_addr, dma_err_resp);
      end

      if (llr_frame_err_valid && ITERATIVE != 0) begin
        automatic int k = slot_job[llr_frame_err_tag];
        if (jobs[k].err_edge == NEVER) begin
          jobs[k].err_edge   = cycle;
          jobs[k].err_status = ST_FRAME;
          jobs[k].err_addr   = '0;
          jobs[k].err_resp   = '0;
        end
        log_error(EC_FRAME, jobs[k].ring, int'(llr_frame_err_tag), '0, '0);
      end

      // errors in the order of the log: read or write, framing, record
      if (dma_cmpl_done) begin
        if (cmpl_key >= 0) begin
          automatic int ring = jobs[cmpl_key].ring;
          if (dma_cmpl_resp == 2'b00) begin
            jobs[cmpl_key].done = 1'b1;
            ring_done[ring] = jobs[cmpl_key].index + 1;
            if (jobs[cmpl_key].desc[56]) exp_irq[ring] = 1'b1;
          end else begin
            exp_irq[8+ring] = 1'b1;
            log_error(EC_CMPL, ring, completed % SLOTS, record_addr(ring, jobs[cmpl_key].index),
                      dma_cmpl_resp);
          end
          ring_records[ring]++;
        end
        completed++;
      end

      for (int r = 0; r < RINGS; r++) begin
        if (regs_ring_abort[r]) ring_abort_edge[r] = cycle;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Driving between clock edges
  // --------------------------------------------------------------------------
  always @(negedge clk) begin
    dma_desc_valid = 1'b0;
    dma_end_valid  = 1'b0;
    if (!frame_hold) llr_frame_err_valid = 1'b0;
    if (!race_hold) begin
      dma_cmpl_done = 1'b0;
      dma_err_valid = 1'b0;
    end
    if (!rst_n) begin
      dma_fetch_ready = 1'b0;
      dma_tile_ready  = 1'b0;
      dma_cmpl_ready  = 1'b0;
      dma_rd_busy     = '0;
      dma_wr_busy     = '0;
      llr_apri_busy   = '0;
    end else begin
      if (!race_hold) dma_fetch_ready = chance(fetch_ready_pct);
      dma_tile_ready = chance(tile_ready_pct);
      dma_cmpl_ready = !cmpl_pending && chance(cmpl_ready_pct);

      // one descriptor beat, bursts interleaved
      for (int i = 0; i < fetch_queue.size(); i++) begin
        if (fetch_queue[i].due <= cycle && chance(60)) begin
          automatic logic [39:0] addr = fetch_queue[i].addr + 40'(32 * fetch_queue[i].beat);
          dma_desc_valid = 1'b1;
          dma_desc_entry = 2'(fetch_queue[i].entry);
          dma_desc_beat  = fetch_queue[i].beat[0];
          for (int w = 0; w < 8; w++) begin
            dma_desc_data[32*w+:32] = mem.exists(addr + 40'(4 * w)) ? mem[addr+40'(4*w)] :
                32'hDEAD_BEEF;
          end
          dma_desc_resp = (fetch_fail.exists(fetch_queue[i].addr) && fetch_queue[i].beat == 1) ?
              SLVERR : 2'b00;
          fetch_queue[i].beat++;
          if (fetch_queue[i].beat == 2) fetch_queue.delete(i);
          break;
        end
      end

      // job end in order, then the write responses drain
      if (end_queue.size() > 0 && end_queue[0].due <= cycle) begin
        automatic int slot = end_queue[0].slot;
        automatic int k = slot_job[slot];
        end_queue.delete(0);
        dma_end_valid = 1'b1;
        dma_end_tag = 2'(slot);
        dma_end_stats = {$urandom, $urandom, $urandom};
        jobs[k].stats = dma_end_stats;
        slot_ended[slot] = 1'b1;
        dma_rd_busy[slot] = 1'b0;
        wr_clear_due[slot] = cycle + $urandom_range(0, 20);
        if (llr_apri_busy[slot]) apri_clear_due[slot] = cycle + $urandom_range(0, 40);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (wr_clear_due[s] <= cycle) begin
          dma_wr_busy[s]  = 1'b0;
          wr_clear_due[s] = NEVER;
        end
        if (apri_clear_due[s] <= cycle) begin
          llr_apri_busy[s]  = 1'b0;
          apri_clear_due[s] = NEVER;
        end
      end

      // slot errors, only before the job end
      if (err_queue.size() > 0 && err_queue[0].due <= cycle && !race_hold) begin
        automatic int slot = err_queue[0].slot;
        err_queue.delete(0);
        if (slot_ended[slot]) begin
        end else if (ITERATIVE != 0 && chance(frame_pct)) begin
          llr_frame_err_valid = 1'b1;
          llr_frame_err_tag   = 2'(slot);
        end else begin
          dma_err_valid = 1'b1;
          dma_err_tag   = 2'(slot);
          dma_err_code  = chance(50) ? EC_READ : EC_WRITE;
          dma_err_addr  = {$urandom, $urandom} & 40'hFF_FFFF_FFE0;
          dma_err_resp  = chance(50) ? SLVERR : DECERR;
        end
      end

      // completion write response
      if (cmpl_pending && cmpl_due <= cycle && cmpl_auto && !race_hold) begin
        automatic
        logic [39:0]
        addr = (cmpl_key >= 0) ? record_addr(
            jobs[cmpl_key].ring, jobs[cmpl_key].index
        ) : '0;
        cmpl_pending  = 1'b0;
        dma_cmpl_done = 1'b1;
        dma_cmpl_resp = cmpl_fail.exists(addr) ? SLVERR : 2'b00;
      end
    end
  end

  // ==========================================================================
  // Software
  // ==========================================================================
  task automatic reset_model();
    jobs.delete();
    start_order.delete();
    mem.delete();
    fetch_fail.delete();
    cmpl_fail.delete();
    fetch_log.delete();
    start_count  = 0;
    tile_seq     = 0;
    presented    = 0;
    completed    = 0;
    last_end_due = 0;
    race_hold    = 1'b0;
    cmpl_auto    = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      slot_job[s]       = -1;
      wr_clear_due[s]   = NEVER;
      apri_clear_due[s] = NEVER;
      slot_ended[s]     = 1'b1;
    end
    for (int r = 0; r < RINGS; r++) begin
      ring_base[r]       = 40'h10_0000_0000 + 40'(r) * 40'h0100_0000;
      ring_cmpl[r]       = 40'h80_0000_0000 + 40'(r) * 40'h0100_0000;
      ring_size[r]       = 0;
      ring_prod[r]       = 0;
      ring_next[r]       = 0;
      ring_done[r]       = 0;
      ring_records[r]    = 0;
      ring_abort_edge[r] = -1;
    end
    exp_irq       = '0;
    exp_logged    = NO_ERROR;
    exp_recent    = NO_ERROR;
    exp_err_count = 0;
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic setup_ring(input int ring, input int size, input int weight);
    ring_size[ring] = size;
    ring_base[ring] = ring_base[ring] + 40'(64 * $urandom_range(0, 1000));
    ring_cmpl[ring] = ring_cmpl[ring] + 40'(32 * $urandom_range(0, 1000));
    apb_write(ring_reg(ring, RR_BASE_LO), ring_base[ring][31:0]);
    apb_write(ring_reg(ring, RR_BASE_HI), {24'd0, ring_base[ring][39:32]});
    apb_write(ring_reg(ring, RR_SIZE), 32'(size));
    apb_write(ring_reg(ring, RR_CMPL_LO), ring_cmpl[ring][31:0]);
    apb_write(ring_reg(ring, RR_CMPL_HI), {24'd0, ring_cmpl[ring][39:32]});
    apb_write(ring_reg(ring, RR_CTRL), 32'h1 | (32'(weight) << 8));
  endtask

  // Writes descriptors into the ring and returns how many fit
  function automatic int room(int ring);
    return (1 << ring_size[ring]) - (ring_prod[ring] - ring_records[ring]);
  endfunction

  task automatic post(input int ring, input int count, input int valid_pct, input int max_rb,
                      input int fence_pct, input int err_plan_pct, input bit doorbell = 1,
                      input bit stream_job = 0);
    check(room(ring) >= count, $sformatf("ring %0d has no room for %0d descriptors", ring, count));
    for (int c = 0; c < count; c++) begin
      logic [511:0] desc = make_desc(ring, chance(valid_pct), max_rb, fence_pct);
      if (stream_job) begin
        desc[24:16] = 9'(max_rb);
        desc[8:0]   = 9'd0;
        desc[61:58] = 4'b1100;
      end
      write_job(ring, desc, chance(err_plan_pct) ? $urandom_range(1, 2) : 0);
    end
    if (doorbell) ring_doorbell(ring);
  endtask

  // Places one descriptor at the ring's producer index, without the doorbell
  task automatic write_job(input int ring, input logic [511:0] desc, input int err_plan);
    job_t j;
    int index = ring_prod[ring];
    logic [39:0] addr = desc_addr(ring, index);
    j.desc = desc;
    j.valid = spec_valid(j.desc, ring);
    j.stream = j.desc[60] || j.desc[61];
    j.start_ok = 0;
    j.ring = ring;
    j.index = index & 16'hFFFF;
    j.post_edge = NEVER;
    j.start_edge = NEVER;
    j.present_edge = NEVER;
    j.start_seq = -1;
    j.tiles = 0;
    j.last_seen = 0;
    j.stats = '0;
    j.err_edge = NEVER;
    j.err_status = ST_OK;
    j.err_addr = '0;
    j.err_resp = '0;
    j.err_plan = err_plan;
    j.done = 0;
    j.status = '1;
    jobs[key(ring, index)] = j;
    for (int w = 0; w < 16; w++) mem[addr+40'(4*w)] = j.desc[32*w+:32];
    ring_prod[ring] = (index + 1) & 16'hFFFF;
  endtask

  task automatic ring_doorbell(input int ring);
    apb_write(ring_reg(ring, RR_PROD), 32'(ring_prod[ring]));
    foreach (jobs[k]) begin
      if (jobs[k].ring == ring && jobs[k].post_edge == NEVER) jobs[k].post_edge = apb_edge;
    end
  endtask

  task automatic wait_records(input int ring, input int count, input int limit);
    longint start = cycle;
    while (ring_records[ring] < count && cycle - start < limit) @(posedge clk);
    check(ring_records[ring] >= count, $sformatf(
          "ring %0d: %0d of %0d records", ring, ring_records[ring], count));
  endtask

  task automatic wait_all(input int limit);
    for (int r = 0; r < RINGS; r++) wait_records(r, ring_prod[r], limit);
    repeat (20) @(posedge clk);
  endtask

  task automatic check_ring_state(input int ring, input bit enabled, input bit halted);
    logic [31:0] status;
    apb_expect(ring_reg(ring, RR_DONE), 32'(ring_done[ring] & 16'hFFFF), $sformatf(
               "ring %0d DONE", ring));
    apb_read(ring_reg(ring, RR_STATUS), status);
    check(status == {28'd0, 1'b0, halted, 1'b0, enabled}, $sformatf(
          "ring %0d STATUS %0h", ring, status));
  endtask

  task automatic check_irq_and_log();
    logic [31:0] info;
    logic [31:0] enable;
    apb_expect(R_IRQ_STATUS, {19'd0, exp_irq}, "IRQ_STATUS");
    apb_read(R_IRQ_ENABLE, enable);
    check(irq == ((exp_irq & enable[12:0]) != 0), "irq output against IRQ_STATUS");
    apb_read(R_ERR_INFO, info);
    check(info[2:0] == exp_logged.code && info[31:16] == 16'(exp_err_count), $sformatf(
          "ERR_INFO %08h, expected code %0d count %0d", info, exp_logged.code, exp_err_count));
    if (exp_logged.code != 0) begin
      check(
          info[5:4] == 2'(exp_logged.ring) && info[7:6] == 2'(exp_logged.slot) &&
            info[9:8] == exp_logged.resp,
          $sformatf("ERR_INFO fields %08h", info));
      apb_expect(R_ERR_ADDR_LO, exp_logged.addr[31:0], "ERR_ADDR_LO");
      apb_expect(R_ERR_ADDR_HI, {24'd0, exp_logged.addr[39:32]}, "ERR_ADDR_HI");
    end
    apb_write(R_ERR_CLEAR, {info[31:16], 16'h0001});
    apb_write(R_IRQ_STATUS, 32'h1FFF);
    exp_irq = '0;
    apb_expect(R_IRQ_STATUS, 32'h0, "IRQ_STATUS after clear");
    apb_expect(R_ERR_INFO, 32'h0, "ERR_INFO after clear");
  endtask

  // ==========================================================================
  // Phases
  // ==========================================================================
  task automatic phase_registers();
    logic [31:0] data;
    bit err;
    apb_expect(R_ID, 32'h4D53_4C44, "ID");
    apb_expect(R_BUILD, {15'd0, ITERATIVE != 0, MS_VERSION}, "BUILD");
    apb_expect(R_IRQ_STATUS, 32'h0, "IRQ_STATUS reset");
    apb_expect(R_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
    apb_expect(R_ERR_INFO, 32'h0, "ERR_INFO reset");
    apb_expect(R_ERR_CLEAR, 32'h0, "ERR_CLEAR reads zero");
    for (int r = 0; r < RINGS; r++) begin
      for (int o = 0; o <= 'h24; o += 4) begin
        apb_expect(ring_reg(r, 6'(o)), 32'h0, $sformatf("ring %0d offset %02h reset", r, o));
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      for (int o = 0; o <= 'h44; o += 4) begin
        apb_expect(R_SLOT + 12'(s * 'h80 + o), 32'h0, $sformatf("slot %0d offset %02h", s, o));
      end
    end

    // address, access and strobe errors
    apb_read(12'h008, data, 1);
    apb_read(ring_reg(1, 6'h28), data, 1);
    apb_read(R_SLOT + 12'h048, data, 1);
    apb_read(12'h800, data, 1);
    apb_read(12'h102, data, 1);
    apb_write(R_ID, 32'h1234, 1);
    apb_write(ring_reg(2, RR_FETCH), 32'h5, 1);
    apb_write(ring_reg(2, RR_DONE), 32'h5, 1);
    apb_write(ring_reg(2, RR_STATUS), 32'h5, 1);
    apb_write(R_SLOT + 12'h040, 32'h5, 1);
    apb_write(R_ERR_INFO, 32'h5, 1);
    apb_access(1'b1, ring_reg(0, RR_PROD), 32'h77, 4'b0111, data, err);
    check(err, "partial strobe write must fail");
    apb_expect(ring_reg(0, RR_PROD), 32'h0, "PROD after refused write");

    // field widths and read-as-zero bits
    apb_write(ring_reg(3, RR_BASE_LO), 32'hFFFF_FFFF);
    apb_expect(ring_reg(3, RR_BASE_LO), 32'hFFFF_FFC0, "BASE_LO low bits");
    apb_write(ring_reg(3, RR_BASE_HI), 32'hFFFF_FFFF);
    apb_expect(ring_reg(3, RR_BASE_HI), 32'h0000_00FF, "BASE_HI width");
    apb_write(ring_reg(3, RR_CMPL_LO), 32'hFFFF_FFFF);
    apb_expect(ring_reg(3, RR_CMPL_LO), 32'hFFFF_FFE0, "CMPL_LO low bits");
    apb_write(ring_reg(3, RR_SIZE), 32'hFFFF_FFF5);
    apb_expect(ring_reg(3, RR_SIZE), 32'h5, "SIZE width");
    apb_write(ring_reg(3, RR_PROD), 32'hABCD_1234);
    apb_expect(ring_reg(3, RR_PROD), 32'h1234, "PROD width");
    apb_write(ring_reg(3, RR_PROD), 32'h0);
    apb_write(R_IRQ_ENABLE, 32'hFFFF_FFFF);
    apb_expect(R_IRQ_ENABLE, 32'h1FFF, "IRQ_ENABLE width");

    // lock while enabled
    apb_write(ring_reg(3, RR_CTRL), 32'h0000_0501);
    apb_expect(ring_reg(3, RR_CTRL), 32'h0000_0501, "CTRL enable and weight");
    apb_expect(ring_reg(3, RR_STATUS), 32'h1, "STATUS enabled");
    apb_write(ring_reg(3, RR_BASE_LO), 32'h0, 1);
    apb_write(ring_reg(3, RR_SIZE), 32'h1, 1);
    apb_write(ring_reg(3, RR_CMPL_HI), 32'h1, 1);
    apb_expect(ring_reg(3, RR_SIZE), 32'h5, "SIZE kept while locked");
    apb_write(ring_reg(3, RR_CTRL), 32'h0000_0500);
    apb_write(ring_reg(3, RR_SIZE), 32'h2);
    apb_expect(ring_reg(3, RR_SIZE), 32'h2, "SIZE after unlock");
  endtask

  task automatic phase_access_at_release();
    logic [31:0] data;
    // setup phase while the reset is asserted, access phase at the release
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = R_ID;
    @(negedge clk);
    check(!apb_pready, "pready low in reset");
    rst_n       = 1'b1;
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    data = apb_prdata;
    check(data == 32'h4D53_4C44 && !apb_pslverr, "access held over the reset release");
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;

    // setup phase in the first cycle after the release
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n       = 1'b1;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = R_BUILD;
    @(negedge clk);
    apb_penable = 1'b1;
    @(posedge clk);
    check(apb_pready && !apb_pslverr && apb_prdata == {15'd0, ITERATIVE != 0, MS_VERSION},
          "access in the first cycle after the release");
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic phase_wrr();
    int weight[RINGS] = '{2, 1, 3, 0};
    int expect_ring[$];
    fetch_ready_pct = 0;
    for (int r = 0; r < RINGS; r++) setup_ring(r, 5, weight[r]);
    for (int r = RINGS - 1; r >= 0; r--) post(r, 24, 100, 1, 0, 0);
    repeat (5) @(negedge clk);
    fetch_ready_pct = 100;
    // ring 3 posts first and takes the first grant alone
    expect_ring.push_back(3);
    while (expect_ring.size() < 48) begin
      for (int r = 0; r < RINGS; r++) begin
        for (int g = 0; g < (weight[r] == 0 ? 1 : weight[r]); g++) expect_ring.push_back(r);
      end
    end
    fetch_ready_pct = 70;
    wait_all(200000);
    check(fetch_log.size() >= 48, "round robin fetch count");
    for (int i = 0; i < 48 && i < fetch_log.size(); i++) begin
      check(fetch_log[i] == expect_ring[i], $sformatf(
            "grant %0d went to ring %0d, expected %0d", i, fetch_log[i], expect_ring[i]));
    end
    for (int r = 0; r < RINGS; r++) check_ring_state(r, 1, 0);
    for (int r = 0; r < RINGS; r++) begin
      apb_expect(ring_reg(r, RR_FETCH), 32'(ring_prod[r]), $sformatf("ring %0d FETCH", r));
    end
    check_irq_and_log();
  endtask

  task automatic phase_random(input int count);
    int posted = 0;
    err_pct   = 15;
    frame_pct = 30;
    for (int r = 0; r < RINGS; r++) begin
      apb_write(ring_reg(r, RR_CTRL), 32'h0);
      wait (jobq_ring_busy[r] == 1'b0);
      setup_ring(r, $urandom_range(1, 4), $urandom_range(0, 3));
    end
    while (posted < count) begin
      int r = $urandom_range(0, RINGS - 1);
      int n = $urandom_range(1, 3);
      if (room(r) >= n) begin
        post(r, n, 75, 4, 15, err_pct);
        posted += n;
      end
      tile_ready_pct = $urandom_range(20, 100);
      if (chance(5)) begin
        // a ring disabled for a while keeps its fetched jobs running
        apb_write(ring_reg(r, RR_CTRL), 32'h0);
        repeat ($urandom_range(10, 200)) @(negedge clk);
        apb_write(ring_reg(r, RR_CTRL), 32'h1);
      end
      repeat ($urandom_range(0, 120)) @(negedge clk);
    end
    wait_all(400000);
    for (int r = 0; r < RINGS; r++) check_ring_state(r, 1, 0);
    check_irq_and_log();
    err_pct = 0;
  endtask

  // PERMUTE validity at its limits, on ring 0 where the stream flags are
  // legal. Every case is followed by a good PERMUTE job.
  int permute_keys[$];
  bit permute_want[$];

  function automatic logic [511:0] permute_base();
    logic [511:0] d = make_desc(0, 1, 3, 0);
    d[62:58] = 5'b00000;
    // a PERMUTE job keeps N at 4 and M at 8 or below
    if (d[35:32] > 4'd4) d[35:32] = 4'd4;
    if (d[D_M_HI] || d[39:36] > 4'd8) begin
      d[39:36]  = 4'd8;
      d[D_M_HI] = 1'b0;
    end
    return d;
  endfunction

  function automatic logic [511:0] permute_shape(logic [511:0] d, int n, int modulation);
    d[35:32] = 4'(n);
    d[39:36] = 4'($urandom_range(n, 8));
    d[D_M_HI] = 1'b0;
    d[41:40] = 2'(modulation);
    d[D_PERMUTE] = 1'b1;
    for (int l = 0; l < 2 * n; l++) d[64+8*l+:8] = 8'd1;
    return d;
  endfunction

  task automatic post_permute_case(input logic [511:0] d, input bit want);
    if (room(0) < 2) begin
      ring_doorbell(0);
      wait_records(0, ring_prod[0], 200000);
    end
    check(spec_valid(d, 0) == want, "PERMUTE case against the validity rules");
    permute_keys.push_back(key(0, ring_prod[0]));
    permute_want.push_back(want);
    write_job(0, d, 0);
    write_job(0, permute_spans(permute_base()), 0);
  endtask

  task automatic phase_permute();
    logic [511:0] d;
    resize_ring(0, 5);
    tile_ready_pct = 60;
    permute_keys.delete();
    permute_want.delete();

    // flags
    post_permute_case(permute_spans(permute_base()), 1);
    d = permute_spans(permute_base());
    d[D_SPILL] = 1'b1;
    post_permute_case(d, 0);
    d = permute_spans(permute_base());
    d[D_RELOAD] = 1'b1;
    post_permute_case(d, 0);
    d = permute_spans(permute_base());
    d[D_STREAM:D_APRIORI] = 2'b11;
    post_permute_case(d, ITERATIVE != 0);

    // root spans
    d = permute_shape(permute_base(), 4, 1);
    d[64+8*7+:8] = 8'd2;
    post_permute_case(d, 0);
    d = permute_shape(permute_base(), 4, 1);
    d[64+8*6+:8] = 8'd4;
    post_permute_case(d, 0);
    d = permute_shape(permute_base(), 1, 0);
    d[64+8*1+:8] = 8'd2;
    post_permute_case(d, 0);
    d = permute_shape(permute_base(), 2, 3);
    d[64+8*2+:8] = 8'd16;
    post_permute_case(d, 0);
    post_permute_case(permute_shape(permute_base(), 1, 3), 1);

    // leaves at the limit of each modulation and one step above it, and
    // the same spans without PERMUTE
    for (int modulation = 0; modulation < 4; modulation++) begin
      d = permute_base();
      d[41:40] = 2'(modulation);
      post_permute_case(permute_leaves(d, 0), 1);
      post_permute_case(permute_leaves(d, 1), 0);
      d = permute_leaves(d, 1);
      d[D_PERMUTE] = 1'b0;
      post_permute_case(d, 1);
    end

    ring_doorbell(0);
    wait_records(0, ring_prod[0], 200000);
    foreach (permute_keys[i]) begin
      int k = permute_keys[i];
      check(jobs[k].status == (permute_want[i] ? ST_OK : ST_INVALID), $sformatf(
            "PERMUTE case %0d: status %0d", i, jobs[k].status));
    end
    check(permute_tiles > 0, "PERMUTE tiles seen");
    check_ring_state(0, 1, 0);
    check_irq_and_log();
  endtask

  // --------------------------------------------------------------------------
  // Descriptor fields of this release
  // --------------------------------------------------------------------------
  // Each case runs on ring 0 and must complete OK or INVALID as the validity
  // rules give it. The expected outcome is written with the case.
  int field_keys[$];
  bit field_want[$];
  string field_names[$];

  // Word masks of the fields that release 1.1 defined
  localparam logic [31:0] RELEASE_1_1_MASK[16] = '{
      32'h01FF_01FF,
      32'h7FFF_03F7,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0000,
      32'h0000_0000
  };

  // A good job of N layers and M ports with every used span at 1
  function automatic logic [511:0] field_shape(int n, int m);
    logic [511:0] d = permute_base();
    d[35:32]  = 4'(n);
    d[39:36]  = 4'(m);
    d[D_M_HI] = 1'b0;
    for (int l = 0; l < 16; l++) d[span_at(l)+:8] = 8'd1;
    return d;
  endfunction

  task automatic post_field_case(input logic [511:0] d, input bit want, input string name);
    if (room(0) < 1) begin
      ring_doorbell(0);
      wait_records(0, ring_prod[0], 200000);
    end
    check(spec_valid(d, 0) == want, $sformatf("%s: against the validity rules", name));
    field_keys.push_back(key(0, ring_prod[0]));
    field_want.push_back(want);
    field_names.push_back(name);
    write_job(0, d, 0);
  endtask

  task automatic phase_fields();
    logic [511:0] d;
    resize_ring(0, 5);
    tile_ready_pct = 60;
    field_keys.delete();
    field_want.delete();
    field_names.delete();

    // N of 5 to 15 at M = 16, which bits 2:0 alone would read as 0 to 7 from
    // 8 on, and N of 5 to 8 at M = N
    for (int n = 5; n < 16; n++) begin
      d = field_shape(n, 0);
      d[D_M_HI] = 1'b1;
      post_field_case(d, (n <= MS_JOB_MAX_LAYERS), $sformatf("N = %0d, M = 16", n));
    end
    for (int n = 5; n <= 8; n++) begin
      post_field_case(field_shape(n, n), (n <= MS_JOB_MAX_LAYERS), $sformatf(
                      "N = %0d, M = %0d", n, n));
    end

    // PERMUTE above 4 layers, at M = 8 and at M = 16
    for (int n = 5; n <= 8; n++) begin
      d = permute_spans(field_shape(n, 8));
      post_field_case(d, 0, $sformatf("PERMUTE N = %0d, M = 8", n));
      d[39:36]  = 4'd0;
      d[D_M_HI] = 1'b1;
      post_field_case(d, 0, $sformatf("PERMUTE N = %0d, M = 16", n));
    end

    // A span of 0 at level 15 of N = 8, and a product over 64 made only by
    // the upper levels
    d = field_shape(8, 8);
    d[span_at(15)+:8] = 8'd0;
    post_field_case(d, 0, "N = 8, span of 0 at level 15");
    d = field_shape(8, 16 % 16);
    d[D_M_HI] = 1'b1;
    d[41:40] = 2'd3;
    d[span_at(14)+:8] = 8'd16;
    d[span_at(9)+:8] = 8'd4;
    post_field_case(d, (MS_JOB_MAX_LAYERS >= 8), "N = 8, M = 16, 64 leaves in levels 9 and 14");
    d[span_at(8)+:8] = 8'd2;
    post_field_case(d, 0, "N = 8, M = 16, 128 leaves");

    // M of 16 to 31 at N = 1, and bit 10 with bits 7:4 that alone are good
    for (int m = 16; m < 32; m++) begin
      d = field_shape(1, m % 16);
      d[D_M_HI] = 1'b1;
      post_field_case(d, (m <= MS_JOB_MAX_PORTS), $sformatf("N = 1, M = %0d", m));
    end

    // M of 9 to 16 at N = 4, normal and PERMUTE, which keeps M at 8 or below
    for (int m = 9; m <= 16; m++) begin
      d = field_shape(4, m % 16);
      d[D_M_HI] = (m >= 16);
      post_field_case(d, (m <= MS_JOB_MAX_PORTS), $sformatf("N = 4, M = %0d", m));
      d = permute_spans(d);
      d[59:58] = 2'b00;
      post_field_case(d, 0, $sformatf("PERMUTE N = 4, M = %0d", m));
    end
    for (int m = 4; m <= 8; m++) begin
      d = field_shape(4, m);
      d[D_M_HI] = 1'b1;
      post_field_case(d, 0, $sformatf("N = 4, M = %0d", m + 16));
    end

    // M below N with bit 10 clear
    for (int n = 2; n <= 4; n++) begin
      for (int m = 0; m < n; m++) begin
        post_field_case(field_shape(n, m), 0, $sformatf("N = %0d, M = %0d", n, m));
      end
    end

    // descriptors of release 1.1 with their reserved bits zero, among them
    // M = 8 at 256-QAM
    for (int c = 0; c < 6; c++) begin
      d = (c < 2) ? field_shape(4, 8) : permute_base();
      if (c < 2) d[41:40] = 2'd3;
      if (c == 1) d = permute_spans(d);
      for (int w = 0; w < 16; w++) d[32*w+:32] = d[32*w+:32] & RELEASE_1_1_MASK[w];
      post_field_case(d, 1, $sformatf("release 1.1 descriptor %0d", c));
    end

    // words 14 and 15 nonzero at N of 4 and below, with spans that would be
    // refused at levels 8 to 15
    for (int c = 0; c < 6; c++) begin
      d = (c < 4) ? field_shape(c + 1, 8) : permute_base();
      if (c == 5) d = permute_spans(d);
      d[511:448] = (c % 2 == 0) ? {64{1'b1}} : {$urandom, $urandom};
      if (c == 1) d[448+:8] = 8'd0;
      post_field_case(d, 1, $sformatf("words 14 and 15 set, case %0d", c));
    end

    ring_doorbell(0);
    wait_records(0, ring_prod[0], 200000);
    foreach (field_keys[i]) begin
      check(jobs[field_keys[i]].status == (field_want[i] ? ST_OK : ST_INVALID), $sformatf(
            "%s: status %0d", field_names[i], jobs[field_keys[i]].status));
    end
    check_ring_state(0, 1, 0);
    check_irq_and_log();
  endtask

  task automatic resize_ring(input int r, input int size);
    apb_write(ring_reg(r, RR_CTRL), 32'h0);
    wait (jobq_ring_busy[r] == 1'b0);
    setup_ring(r, size, 1);
  endtask

  task automatic phase_fetch_error();
    int r = 1;
    int bad;
    logic [31:0] data;
    resize_ring(r, 4);
    bad = ring_prod[r] + 2;
    fetch_fail[desc_addr(r, bad)] = 1'b1;
    post(r, 5, 100, 2, 0, 0);
    wait_records(r, bad, 100000);
    repeat (300) @(posedge clk);
    check(ring_records[r] == bad, "no record past the failed descriptor");
    exp_irq[8+r] = 1'b1;
    log_error(EC_FETCH, r, 0, desc_addr(r, bad), SLVERR);
    apb_expect(ring_reg(r, RR_FETCH), 32'(bad & 16'hFFFF), "FETCH rewound to the failed one");
    check_ring_state(r, 0, 1);
    check_irq_and_log();

    // repaired descriptor, ring resumes at FETCH
    fetch_fail.delete();
    apb_write(ring_reg(r, RR_CTRL), 32'h1);
    apb_read(ring_reg(r, RR_STATUS), data);
    check(data[2:0] == 3'b001, "halt cleared by enable");
    wait_records(r, ring_prod[r], 100000);
    repeat (20) @(posedge clk);
    check_ring_state(r, 1, 0);
    check_irq_and_log();
  endtask

  task automatic phase_cmpl_error();
    int r = 2;
    int bad;
    resize_ring(r, 4);
    resize_ring(0, 4);
    bad = ring_prod[r] + 1;
    cmpl_fail[record_addr(r, bad)] = 1'b1;
    post(r, 2, 100, 2, 0, 0);
    post(0, 3, 100, 2, 0, 0);
    wait_records(r, ring_prod[r], 100000);
    wait_records(0, ring_prod[0], 100000);
    repeat (20) @(posedge clk);
    check_ring_state(r, 0, 1);
    check(ring_done[r] == bad, "DONE stays at the record that failed");
    check_ring_state(0, 1, 0);
    check_irq_and_log();
    cmpl_fail.delete();
    apb_write(ring_reg(r, RR_CTRL), 32'h1);
    post(r, 2, 100, 2, 0, 0);
    wait_records(r, ring_prod[r], 100000);
    repeat (20) @(posedge clk);
    check_ring_state(r, 1, 0);
    check_irq_and_log();
  endtask

  task automatic phase_abort();
    int r = 2;
    logic [31:0] data;
    longint limit;
    int fetched;
    // slow tiles so that jobs are running, prefetched and being fetched
    tile_ready_pct  = 3;
    fetch_ready_pct = 20;
    setup_abort_ring(r);
    post(r, 7, 80, 30, 0, 10);
    post(0, 3, 100, 3, 0, 0);
    repeat ($urandom_range(200, 600)) @(negedge clk);
    apb_write(ring_reg(r, RR_CTRL), 32'h3);
    apb_read(ring_reg(r, RR_STATUS), data);
    check(data[1] == 1'b1 && data[0] == 1'b0, $sformatf("STATUS %0h while aborting", data));
    tile_ready_pct = 60;
    fetch_ready_pct = 70;
    limit = cycle + 200000;
    do apb_read(R_IRQ_STATUS, data); while (!data[4+r] && cycle < limit);
    check(data[4+r], "ABORT_DONE raised");
    exp_irq[4+r] = 1'b1;
    apb_read(ring_reg(r, RR_FETCH), data);
    fetched = int'(data[15:0]);
    check(ring_records[r] == fetched, $sformatf(
          "abort done with %0d of %0d fetched jobs recorded", ring_records[r], fetched));
    foreach (jobs[k]) begin
      if (jobs[k].ring == r && jobs[k].start_edge != NEVER) begin
        check(jobs[k].done || jobs[k].present_edge != NEVER, $sformatf(
              "started job %0h of the aborted ring not recorded", k));
      end
    end
    apb_expect(ring_reg(r, RR_STATUS), 32'h0, "STATUS after abort");
    wait_records(0, ring_prod[0], 100000);
    repeat (200) @(posedge clk);
    check(ring_records[r] == fetched, "record after abort done");
    ring_prod[r] = fetched;
    apb_write(ring_reg(r, RR_PROD), 32'(fetched));
    check_irq_and_log();

    // an abort of a ring with no job sets ABORT_DONE at once
    apb_write(ring_reg(3, RR_CTRL), 32'h2);
    repeat (3) @(posedge clk);
    apb_expect(R_IRQ_STATUS, 32'h1 << (4 + 3), "ABORT_DONE of an idle ring");
    exp_irq[4+3] = 1'b1;
    check_irq_and_log();

    // the aborted ring takes new work once enabled again
    apb_write(ring_reg(r, RR_CTRL), 32'h1);
    post(r, 3, 100, 2, 0, 0);
    wait_records(r, ring_prod[r], 100000);
    repeat (20) @(posedge clk);
    check_ring_state(r, 1, 0);
    check_irq_and_log();
  endtask

  task automatic setup_abort_ring(input int r);
    apb_write(ring_reg(r, RR_CTRL), 32'h0);
    wait (jobq_ring_busy[r] == 1'b0);
    apb_write(ring_reg(r, RR_SIZE), 32'h3);
    ring_size[r] = 3;
    apb_write(ring_reg(r, RR_CTRL), 32'h1);
  endtask

  // A register write whose access cycle meets an event on the DMA side. A
  // fetch handshake or a completion response is driven in the setup cycle,
  // because its effect (a grant or a slot start) follows one cycle later.
  localparam int RACE_ERROR = 0;
  localparam int RACE_FETCH = 1;
  localparam int RACE_CMPL = 2;

  task automatic apb_write_race(input logic [11:0] addr, input logic [31:0] wdata, input int kind,
                                input int slot, input logic [2:0] code, input logic [39:0] err_addr,
                                input logic [1:0] resp, input int frame_slot = -1);
    race_hold = 1'b1;
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b1;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_pstrb   = 4'hF;
    dma_fetch_ready = (kind == RACE_FETCH);
    if (kind == RACE_CMPL) begin
      dma_cmpl_done = 1'b1;
      dma_cmpl_resp = 2'b00;
      cmpl_pending  = 1'b0;
    end
    @(negedge clk);
    apb_penable     = 1'b1;
    dma_fetch_ready = 1'b0;
    dma_cmpl_done   = 1'b0;
    if (kind == RACE_ERROR) begin
      dma_err_valid = 1'b1;
      dma_err_code  = code;
      dma_err_tag   = 2'(slot);
      dma_err_addr  = err_addr;
      dma_err_resp  = resp;
    end
    if (frame_slot >= 0) begin
      frame_hold          = 1'b1;
      llr_frame_err_valid = 1'b1;
      llr_frame_err_tag   = 2'(frame_slot);
    end
    @(posedge clk);
    check(apb_pready && !apb_pslverr, $sformatf("race write to %03h", addr));
    apb_edge = cycle;
    @(negedge clk);
    dma_err_valid       = 1'b0;
    llr_frame_err_valid = 1'b0;
    frame_hold          = 1'b0;
    apb_psel            = 1'b0;
    apb_penable         = 1'b0;
    race_hold           = 1'b0;

    // outcome that the same-cycle rule gives
    if (addr == R_IRQ_STATUS) begin
      exp_irq = (exp_irq & ~wdata[12:0]) | ((kind == RACE_ERROR) ? 13'h1000 : 13'h0);
    end
  endtask

  task automatic wait_abort_done(input int r);
    logic [31:0] data;
    longint limit = cycle + 100000;
    do apb_read(ring_reg(r, RR_STATUS), data); while (data[1] && cycle < limit);
    check(data[1] == 1'b0, $sformatf("ring %0d abort finished", r));
    exp_irq[4+r] = 1'b1;
  endtask

  task automatic phase_races();
    logic [31:0] data;
    int slot;
    int k;
    int base;
    resize_ring(0, 4);
    resize_ring(1, 4);
    resize_ring(3, 4);

    // busy lock: a disabled ring with a job in flight refuses RW/L writes
    tile_ready_pct = 0;
    post(0, 1, 100, 4, 0, 0);
    wait (regs_slot_valid != 4'b0);
    apb_write(ring_reg(0, RR_CTRL), 32'h0);
    apb_expect(ring_reg(0, RR_STATUS), 32'h8, "STATUS busy while disabled");
    apb_write(ring_reg(0, RR_CMPL_LO), 32'h0, 1);

    // error and abort on the same job in one cycle: the error gives the status
    slot = (start_count - 1) % SLOTS;
    k = slot_job[slot];
    apb_write_race(ring_reg(0, RR_CTRL), 32'h2, RACE_ERROR, slot, EC_READ, 40'h55_0000_0040,
                   SLVERR);
    check(jobs[k].err_edge == ring_abort_edge[0], "error and abort met in one cycle");

    // an error in the cycle of ERR_CLEAR is logged after the clear, and an
    // event in the cycle of its W1C clear keeps the bit set
    apb_write_race(R_IRQ_ENABLE, 32'h1FFF, RACE_ERROR, slot, EC_WRITE, 40'h12_0000_0020, DECERR);
    apb_write_race(R_ERR_CLEAR, 32'h1, RACE_ERROR, slot, EC_READ, 40'h12_3456_7880, SLVERR);
    apb_read(R_ERR_INFO, data);
    check(data[2:0] == EC_READ && data[31:16] == 16'd1, $sformatf(
          "error in the clear cycle: ERR_INFO %08h", data));
    apb_expect(R_ERR_ADDR_LO, 32'h3456_7880, "error in the clear cycle: address");
    apb_write_race(R_IRQ_STATUS, 32'h1000, RACE_ERROR, slot, EC_WRITE, 40'h0, DECERR);
    apb_read(R_IRQ_STATUS, data);
    check(data[12] == 1'b1, "ERROR bit kept when set and cleared in one cycle");
    check(irq == 1'b1, "irq follows IRQ_STATUS and IRQ_ENABLE");
    apb_write(R_IRQ_ENABLE, 32'h0);
    @(posedge clk);
    @(posedge clk);
    check(irq == 1'b0, "irq masked by IRQ_ENABLE");

    // the error count saturates
    race_hold = 1'b1;
    @(negedge clk);
    dma_err_valid = 1'b1;
    dma_err_tag   = 2'(slot);
    dma_err_code  = EC_WRITE;
    dma_err_addr  = 40'h0;
    dma_err_resp  = SLVERR;
    repeat (65540) @(negedge clk);
    dma_err_valid = 1'b0;
    race_hold     = 1'b0;
    apb_read(R_ERR_INFO, data);
    check(data[31:16] == 16'hFFFF, $sformatf("saturated count %0d", data[31:16]));
    tile_ready_pct = 100;
    wait_records(0, ring_prod[0], 100000);
    wait_abort_done(0);
    check_irq_and_log();

    // abort in the cycle of a grant to the ring: the grant must not happen
    fetch_ready_pct = 0;
    apb_write(ring_reg(1, RR_CTRL), 32'h1);
    base = ring_prod[1];
    post(1, 3, 100, 1, 0, 0);
    repeat (20) @(negedge clk);
    apb_write_race(ring_reg(1, RR_CTRL), 32'h3, RACE_FETCH, 0, 3'd0, 40'h0, 2'b00);
    fetch_ready_pct = 70;
    wait_records(1, base + 1, 100000);
    wait_abort_done(1);
    apb_expect(ring_reg(1, RR_FETCH), 32'(base + 1), "no grant in the abort cycle");
    check(jobs[key(1, base)].present_edge != NEVER, "fetch in flight landed as a job");
    ring_prod[1] = base + 1;
    apb_write(ring_reg(1, RR_PROD), 32'(base + 1));
    check_irq_and_log();

    // abort in the cycle that the ring's job takes a freed slot
    apb_write(ring_reg(0, RR_CTRL), 32'h1);
    cmpl_auto = 1'b0;
    post(0, 4, 100, 1, 0, 0);
    wait (cmpl_pending);
    post(3, 1, 100, 1, 0, 0);
    k = key(3, ring_prod[3] - 1);
    repeat (300) @(negedge clk);
    apb_write_race(ring_reg(3, RR_CTRL), 32'h3, RACE_CMPL, 0, 3'd0, 40'h0, 2'b00);
    check(jobs[k].start_edge == ring_abort_edge[3], "start and abort met in one cycle");
    cmpl_auto = 1'b1;
    wait_records(0, ring_prod[0], 100000);
    wait_records(3, ring_prod[3], 100000);
    wait_abort_done(3);
    check_irq_and_log();
    apb_write(ring_reg(3, RR_CTRL), 32'h1);
    apb_write(ring_reg(0, RR_CTRL), 32'h1);
  endtask

  // --------------------------------------------------------------------------
  // Error log clear by the named count
  // --------------------------------------------------------------------------
  // Errors go straight into ms_regs on two jobs held in their slots, one on
  // ring 0 and one on ring 1. Every outcome is written out with its case and
  // must also match the reference of the rule.
  int clear_slot[2];
  int clear_ring[2] = '{0, 1};

  function automatic log_error_t clear_error(int index);
    log_error_t e;
    e.code = (index % 2 == 0) ? EC_READ : EC_WRITE;
    e.ring = 2'(clear_ring[index%2]);
    e.slot = 2'(clear_slot[index%2]);
    e.addr = 40'h3C_0000_0000 + 40'(index) * 40'h0101_0120;
    e.resp = (index % 3 == 0) ? DECERR : SLVERR;
    return e;
  endfunction

  // Drives one error, or holds the same error for several cycles
  task automatic inject_error(input log_error_t e, input int cycles = 1);
    race_hold = 1'b1;
    @(negedge clk);
    dma_err_valid = 1'b1;
    dma_err_tag   = 2'(e.slot);
    dma_err_code  = e.code;
    dma_err_addr  = e.addr;
    dma_err_resp  = e.resp;
    repeat (cycles) @(negedge clk);
    dma_err_valid = 1'b0;
    race_hold     = 1'b0;
  endtask

  task automatic expect_log(input log_error_t e, input int count, input string what);
    logic [31:0] info;
    logic [31:0] expected;
    expected = {16'(count), 6'd0, e.resp, e.slot, e.ring, 1'b0, e.code};
    apb_read(R_ERR_INFO, info);
    check(info == expected, $sformatf("%s: ERR_INFO %08h, expected %08h", what, info, expected));
    apb_expect(R_ERR_ADDR_LO, e.addr[31:0], $sformatf("%s: ERR_ADDR_LO", what));
    apb_expect(R_ERR_ADDR_HI, {24'd0, e.addr[39:32]}, $sformatf("%s: ERR_ADDR_HI", what));
    check(exp_logged == e && exp_err_count == count, $sformatf(
          "%s: reference of the rule gives code %0d count %0d", what, exp_logged.code, exp_err_count
          ));
  endtask

  task automatic clear_log(input int named);
    apb_write(R_ERR_CLEAR, {16'(named), 16'h0001});
  endtask

  task automatic race_clear(input int named, input log_error_t e, input int frame_slot = -1);
    apb_write_race(R_ERR_CLEAR, {16'(named), 16'h0001}, RACE_ERROR, e.slot, e.code, e.addr, e.resp,
                   frame_slot);
  endtask

  task automatic phase_err_clear();
    log_error_t e[12];
    resize_ring(0, 4);
    resize_ring(1, 4);
    tile_ready_pct = 0;
    for (int h = 0; h < 2; h++) begin
      int k;
      post(clear_ring[h], 1, 100, 2, 0, 0);
      k = key(clear_ring[h], ring_prod[clear_ring[h]] - 1);
      while (jobs[k].start_edge == NEVER) @(posedge clk);
      clear_slot[h] = jobs[k].start_seq % SLOTS;
    end
    foreach (e[i]) e[i] = clear_error(i);

    // no error between the read and the clear
    inject_error(e[0]);
    expect_log(e[0], 1, "one error");
    clear_log(1);
    expect_log(NO_ERROR, 0, "no error after the read");

    // one error between the read and the clear
    inject_error(e[1]);
    expect_log(e[1], 1, "first error");
    inject_error(e[2]);
    clear_log(1);
    expect_log(e[2], 1, "one error after the read");
    clear_log(1);
    expect_log(NO_ERROR, 0, "second read cleared");

    // several errors between, and a read of COUNT 2
    inject_error(e[3]);
    inject_error(e[4]);
    expect_log(e[3], 2, "two errors");
    inject_error(e[5]);
    inject_error(e[6]);
    inject_error(e[7]);
    clear_log(2);
    expect_log(e[7], 3, "three errors after the read");
    inject_error(e[8]);
    clear_log(3);
    expect_log(e[8], 1, "one more after the second read");
    clear_log(1);
    expect_log(NO_ERROR, 0, "third read cleared");

    // an error in the cycle of a clear that empties the log
    inject_error(e[9]);
    expect_log(e[9], 1, "before an emptying clear");
    race_clear(1, e[10]);
    expect_log(e[10], 1, "error in the cycle of an emptying clear");
    race_clear(0, e[11]);
    expect_log(e[11], 1, "error in the cycle of a clear of named count 0");
    clear_log(1);

    // an error in the cycle of a clear that keeps errors
    inject_error(e[0]);
    expect_log(e[0], 1, "before a keeping clear");
    inject_error(e[1]);
    race_clear(1, e[2]);
    expect_log(e[1], 2, "error in the cycle of a keeping clear");
    clear_log(1);
    expect_log(e[2], 1, "the error of the clear cycle is the most recent");
    clear_log(1);
    expect_log(NO_ERROR, 0, "cleared after the keeping clear");

    // named count 0, above COUNT, and a write with bit 0 clear
    inject_error(e[3]);
    inject_error(e[4]);
    inject_error(e[5]);
    clear_log(0);
    expect_log(NO_ERROR, 0, "named count 0");
    inject_error(e[6]);
    inject_error(e[7]);
    clear_log(5);
    expect_log(NO_ERROR, 0, "named count above COUNT");
    inject_error(e[8]);
    apb_write(R_ERR_CLEAR, 32'h0001_0000);
    expect_log(e[8], 1, "ERR_CLEAR with bit 0 clear");
    clear_log(1);

    // saturated COUNT: a keeping clear with an error in its cycle, a keeping
    // clear, and a named count of 65535 after later errors
    inject_error(e[9]);
    inject_error(e[10], 65535);
    inject_error(e[11]);
    expect_log(e[9], 65535, "saturated");
    race_clear(1, e[0]);
    expect_log(e[11], 65535, "saturated, error in the cycle of a keeping clear");
    clear_log(100);
    expect_log(e[0], 65435, "saturated, then a named count of 100");
    inject_error(e[1], 150);
    inject_error(e[2]);
    expect_log(e[0], 65535, "saturated again");
    inject_error(e[3]);

    // a keeping clear at 65535 with two errors in its cycle in the iterative
    // build, a read or write error and a framing error, of which the first
    // is kept as the most recent
    race_clear(1, e[4], (ITERATIVE != 0) ? clear_slot[1] : -1);
    expect_log(e[3], 65535, "saturated, errors in the cycle of a keeping clear");
    clear_log(1);
    expect_log(e[4], 65534, "the first error of the clear cycle is the most recent");
    inject_error(e[5]);
    clear_log(65535);
    expect_log(NO_ERROR, 0, "saturated, named count 65535 after a later error");

    tile_ready_pct = 100;
    wait_records(0, ring_prod[0], 100000);
    wait_records(1, ring_prod[1], 100000);
    repeat (20) @(posedge clk);
    check_ring_state(0, 1, 0);
    check_ring_state(1, 1, 0);
    check_irq_and_log();
  endtask

  // A valid stream job aborted while it waits for a slot keeps one killed
  // tile per RB, so the decoder keeps its frame count.
  task automatic phase_stream_abort();
    int k;
    cmpl_auto = 1'b0;
    apb_write(ring_reg(1, RR_CTRL), 32'h1);
    post(1, 4, 100, 1, 0, 0);
    wait (cmpl_pending);
    post(0, 1, 100, 3, 0, 0, 1, 1);
    k = key(0, ring_prod[0] - 1);
    check(jobs[k].valid && jobs[k].stream, "stream job is valid");
    repeat (300) @(negedge clk);
    check(jobs[k].start_edge == NEVER, "stream job still waits for a slot");
    apb_write(ring_reg(0, RR_CTRL), 32'h3);
    cmpl_auto = 1'b1;
    wait_records(1, ring_prod[1], 100000);
    wait_records(0, ring_prod[0], 100000);
    wait_abort_done(0);
    check(jobs[k].tiles == 3, $sformatf("aborted stream job sent %0d tiles", jobs[k].tiles));
    check_irq_and_log();
    apb_write(ring_reg(0, RR_CTRL), 32'h1);
  endtask

  task automatic phase_reset_in_traffic();
    tile_ready_pct = 40;
    for (int r = 0; r < RINGS; r++) begin
      apb_write(ring_reg(r, RR_CTRL), 32'h1);
    end
    post(0, 3, 90, 3, 0, 20);
    post(1, 2, 90, 3, 0, 20);
    repeat ($urandom_range(50, 400)) @(negedge clk);
    apply_reset(4);
    phase_registers();
    for (int r = 0; r < RINGS; r++) begin
      apb_write(ring_reg(r, RR_CTRL), 32'h0);
      setup_ring(r, 2, 1);
    end
    post(2, 3, 90, 2, 0, 0);
    post(3, 3, 90, 2, 0, 0);
    wait_all(100000);
    check_ring_state(2, 1, 0);
    check_ring_state(3, 1, 0);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    reset_model();
    apply_reset(5);
    phase_registers();
    phase_access_at_release();
    phase_wrr();
    phase_random(160);
    phase_permute();
    phase_fields();
    phase_fetch_error();
    phase_cmpl_error();
    phase_abort();
    phase_races();
    phase_err_clear();
    if (ITERATIVE != 0) phase_stream_abort();
    phase_reset_in_traffic();
    repeat (10) @(posedge clk);
    // every kind of outcome was reached
    check(status_seen[ST_OK] > 0 && status_seen[ST_INVALID] > 0 && status_seen[ST_ABORTED] > 0,
          "OK, INVALID and ABORTED records seen");
    check(status_seen[ST_READ] > 0 && status_seen[ST_WRITE] > 0, "error records seen");
    check(ITERATIVE == 0 || status_seen[ST_FRAME] > 0, "framing error records seen");
    check(fence_waits > 0 && cut_tiles > 0, "FENCE jobs held back and killed jobs cut short");
    check(ITERATIVE == 0 || stream_killed > 0, "killed stream jobs keep their tiles");
    $display("records: ok %0d invalid %0d aborted %0d read %0d write %0d framing %0d",
             status_seen[ST_OK], status_seen[ST_INVALID], status_seen[ST_ABORTED],
             status_seen[ST_READ], status_seen[ST_WRITE], status_seen[ST_FRAME]);
    $display("fence waits %0d, cut-short tiles %0d, killed stream tiles %0d", fence_waits,
             cut_tiles, stream_killed);
    $display("PERMUTE tiles %0d", permute_tiles);

    // the bound checkers report their own failures
    errors += u_regs.u_ms_regs_checker.failures + u_jobq.u_ms_jobq_checker.failures +
        u_jobq.u_ring.u_ms_jobq_ring_checker.failures;
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule
