// ============================================================================
// ms_tb_job.svh : one job of a case and its progress
// ============================================================================

typedef enum int {
  JOB_IDLE,
  JOB_POSTED,
  JOB_RECORDED,
  JOB_DONE,
  JOB_ABANDONED
} ms_tb_job_state_e;

// First rule of the descriptor check that a job breaks
typedef enum int {
  REASON_NONE,
  REASON_N_RANGE,
  REASON_M_RANGE,
  REASON_M_BELOW_N,
  REASON_RB_RANGE,
  REASON_CLIP,
  REASON_SPAN,
  REASON_ALIGN,
  REASON_FLAGS,
  REASON_RING,
  REASON_PERMUTE
} ms_tb_reason_e;

// The layer-permutation mode keeps to 4 layers over 8 ports whatever the
// limits of the descriptor check
localparam int PERMUTE_MAX_LAYERS = 4;
localparam int PERMUTE_MAX_PORTS = 8;

// What the scoreboard holds the job's LLR area to
typedef enum int {
  CHECK_NONE,
  CHECK_FULL,
  CHECK_WRITTEN
} ms_tb_check_e;

class ms_tb_job;
  int                       id;
  int                       ring;
  string                    role;
  bit               [511:0] desc;

  longint unsigned          err_beat     [$];
  int                       err_resp     [$];
  longint unsigned          err_burst    [$];
  longint unsigned          werr_beat    [$];
  int                       werr_resp    [$];

  ms_tb_job_state_e         state;
  int                       index;
  int                       slot;
  longint unsigned          desc_addr;
  longint unsigned          cmpl_addr;
  bit               [255:0] record;
  bit                       record_failed;
  longint unsigned          record_cycle;
  ms_tb_check_e             check;
  int                       model_status;

  // Clip and miss counts of each vector in the model's clean run, by tile
  // and vector of the tile
  byte                      vector_clipped[];
  byte                      vector_missing[];

  function new(int id, int ring, string role);
    this.id   = id;
    this.ring = ring;
    this.role = role;
    state     = JOB_IDLE;
    index     = -1;
    slot      = -1;
    check     = CHECK_NONE;
  endfunction

  // --------------------------------------------------------------------------
  // Descriptor fields
  // --------------------------------------------------------------------------
  function bit [31:0] word(int i);
    return desc[32*i+:32];
  endfunction

  function int layers();
    return int'(desc[MS_D_N_LSB+:MS_D_N_W]);
  endfunction

  // M has a fifth bit apart from the others
  function int ports();
    return int'({desc[MS_D_M_HI], desc[MS_D_M_LSB+:MS_D_M_W]});
  endfunction

  function int modulation();
    return int'(desc[MS_D_MOD_LSB+:MS_D_MOD_W]);
  endfunction

  function int bits_per_symbol();
    return 2 * (modulation() + 1);
  endfunction

  function int pam();
    return 2 << modulation();
  endfunction

  function int rb_start();
    return int'(desc[MS_D_RB_START_LSB+:MS_D_RB_START_W]);
  endfunction

  function int rb_count();
    return int'(desc[MS_D_RB_COUNT_LSB+:MS_D_RB_COUNT_W]);
  endfunction

  function int clip();
    return int'(desc[MS_D_CLIP_LSB+:MS_D_CLIP_W]);
  endfunction

  function bit irq();
    return desc[MS_D_FLAG_IRQ];
  endfunction

  function bit [31:0] cookie();
    return desc[MS_D_COOKIE_LSB+:32];
  endfunction

  function int span(int level);
    if (level >= MS_MAX_LEVELS) return 0;
    if (level >= MS_MAX_LEVELS / 2) begin
      return int'(desc[MS_D_SPAN_HI_LSB+MS_D_SPAN_W*(level-MS_MAX_LEVELS/2)+:MS_D_SPAN_W]);
    end
    return int'(desc[MS_D_SPAN_LSB+MS_D_SPAN_W*level+:MS_D_SPAN_W]);
  endfunction

  function bit permute();
    return desc[MS_D_FLAG_PERMUTE];
  endfunction

  // Launches per vector
  function int passes();
    return permute() ? layers() : 1;
  endfunction

  function longint unsigned address(int lo_lsb, int hi_lsb);
    return {24'd0, desc[hi_lsb+:8], desc[lo_lsb+:32]};
  endfunction

  function longint unsigned y_base();
    return address(MS_D_Y_LO_LSB, MS_D_Y_HI_LSB);
  endfunction

  function longint unsigned llr_base();
    return address(MS_D_LLR_LO_LSB, MS_D_LLR_HI_LSB);
  endfunction

  function longint unsigned h_base();
    return address(MS_D_H_LO_LSB, MS_D_H_HI_LSB);
  endfunction

  function longint unsigned noise_base();
    return address(MS_D_NOISE_LO_LSB, MS_D_NOISE_HI_LSB);
  endfunction

  function longint unsigned y_pitch();
    return longint'(desc[MS_D_Y_PITCH_LSB+:32]);
  endfunction

  function longint unsigned llr_pitch();
    return longint'(desc[MS_D_LLR_PITCH_LSB+:32]);
  endfunction

  // Symbol and tile of the first injected y read error
  function int err_symbol();
    return int'((err_beat[0] - y_base()) / y_pitch());
  endfunction

  function int err_tile();
    return int'(((err_beat[0] - y_base()) % y_pitch()) / longint'(4 * MS_SUBCARRIERS * ports()));
  endfunction

  // LLR bytes of one symbol row of the job
  function int run_bytes();
    return MS_SUBCARRIERS * rb_count() * layers() * bits_per_symbol();
  endfunction

  function int vector_bytes();
    return layers() * bits_per_symbol();
  endfunction

  function int vectors();
    return MS_TILE_VECTORS * rb_count();
  endfunction

  function longint unsigned llr_address(int symbol, int offset);
    return llr_base() + longint'(symbol) * llr_pitch() + longint'(offset);
  endfunction

  // --------------------------------------------------------------------------
  // Validity rules of the descriptor, read straight from the interface
  // specification so the result does not depend on the model
  // --------------------------------------------------------------------------
  function ms_tb_reason_e invalid_reason(bit iterative, int max_layers = MS_JOB_MAX_LAYERS,
                                         int max_ports = MS_JOB_MAX_PORTS);
    int     n;
    int     m;
    longint product;
    n = layers();
    m = ports();
    if (n == 0 || n > max_layers) return REASON_N_RANGE;
    if (m > max_ports) return REASON_M_RANGE;
    if (m < n) return REASON_M_BELOW_N;
    if (rb_count() == 0 || rb_start() + rb_count() > MS_MAX_RB) return REASON_RB_RANGE;
    if (clip() == 0 || clip() > 127) return REASON_CLIP;
    product = 1;
    for (int level = 0; level < 2 * n; level++) begin
      if (span(level) == 0 || span(level) > pam()) return REASON_SPAN;
      product *= span(level);
    end
    if (product > MS_MAX_LEAVES) return REASON_SPAN;
    if (y_base() % 4 != 0 || h_base() % 4 != 0 || llr_base() % 4 != 0) return REASON_ALIGN;
    if (noise_base() % 4 != 0 || y_pitch() % 4 != 0 || llr_pitch() % 4 != 0) return REASON_ALIGN;
    if ((desc[MS_D_FLAG_SPILL] || desc[MS_D_FLAG_RELOAD]) && address(
            MS_D_CTX_LO_LSB, MS_D_CTX_HI_LSB
        ) % 64 != 0) begin
      return REASON_ALIGN;
    end
    if (desc[MS_D_FLAG_SPILL] && desc[MS_D_FLAG_RELOAD]) return REASON_FLAGS;
    if (!iterative && (desc[MS_D_FLAG_SPILL] || desc[MS_D_FLAG_RELOAD]
                       || desc[MS_D_FLAG_APRIORI] || desc[MS_D_FLAG_STREAM])) begin
      return REASON_FLAGS;
    end
    if ((desc[MS_D_FLAG_APRIORI] || desc[MS_D_FLAG_STREAM]) && ring != 0) return REASON_RING;
    if (permute()) begin
      if (n > PERMUTE_MAX_LAYERS || m > PERMUTE_MAX_PORTS) return REASON_PERMUTE;
      if (desc[MS_D_FLAG_SPILL] || desc[MS_D_FLAG_RELOAD]) return REASON_PERMUTE;
      if (span(2 * n - 1) != 1 || span(2 * n - 2) != 1) return REASON_PERMUTE;
      if (leaves() > MS_MAX_LEAVES) return REASON_PERMUTE;
    end
    return REASON_NONE;
  endfunction

  function bit spec_invalid(bit iterative, int max_layers = MS_JOB_MAX_LAYERS,
                            int max_ports = MS_JOB_MAX_PORTS);
    return invalid_reason(iterative, max_layers, max_ports) != REASON_NONE;
  endfunction

  // Fields that release 1.1 left reserved: N bit 3, M bit 4 and SPAN[8] to
  // SPAN[15]
  function bit new_fields_zero();
    return desc[MS_D_N_LSB+3] == 1'b0 && desc[MS_D_M_HI] == 1'b0
           && desc[MS_D_SPAN_HI_LSB+:64] == '0;
  endfunction

  // Leaves of one pass. The root levels of a PERMUTE pass take P + 1
  // candidates in place of their spans.
  function int leaves();
    int product;
    int searched;
    product  = permute() ? pam() + 1 : 1;
    searched = permute() ? 2 * layers() - 2 : 2 * layers();
    for (int level = 0; level < searched; level++) product *= span(level);
    return product;
  endfunction

  function string describe();
    return $sformatf(
        "job %0d (ring %0d index %0d, N %0d M %0d MOD %0d RBs %0d%s)",
        id,
        ring,
        index,
        layers(),
        ports(),
        modulation(),
        rb_count(),
        permute() ? ", PERMUTE" : ""
    );
  endfunction

endclass
