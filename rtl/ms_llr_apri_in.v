// ============================================================================
// ms_llr_apri_in.v : a-priori stream input and frame buffer
// ============================================================================

module ms_llr_apri_in (
    clk,
    rst_n,
    regs_slot_desc,
    apri_tvalid,
    apri_tready,
    apri_tdata,
    apri_tlast,
    jobq_tile_valid,
    dma_tile_ready,
    jobq_tile_info,
    rot_vec_valid,
    rot_vec_marker,
    rot_vec_info,
    rot_vec_index,
    rot_vec_pass_last,
    rot_apri_next,
    llr_apri_avail,
    apri_vec_llr,
    llr_frame_err_valid,
    llr_frame_err_tag,
    llr_apri_busy
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Sizes and formats
  // --------------------------------------------------------------------------
  localparam WORD_W = MS_LLR_BITS * MS_LLR_W;
  localparam FRAMES = 2;
  localparam BANK_DEPTH = 64;
  localparam BANK_AW = $clog2(BANK_DEPTH);
  localparam ENTRY_BANKS = (MS_TILE_VECTORS + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam BANKS = FRAMES * ENTRY_BANKS;
  localparam BANK_SEL_W = MS_VEC_IDX_W - BANK_AW;
  localparam NQ_W = 7;
  localparam BEAT_W = 11;
  localparam OWED_W = MS_D_RB_COUNT_W;
  localparam SEQ_W = 12;
  localparam COUNT_W = MS_VEC_IDX_W;
  localparam JOB_DEPTH = MS_SLOTS;
  localparam LAUNCH_DEPTH = 16;
  localparam READ_TAP = MS_SPAN_LATENCY - 2;
  localparam READ_TAP8 = MS_SPAN_LATENCY8 - 2;

  // Job queue entry
  localparam JOB_LAST_LSB = 0;
  localparam JOB_NQ_LSB = JOB_LAST_LSB + BEAT_W;
  localparam JOB_MOD_LSB = JOB_NQ_LSB + NQ_W;
  localparam JOB_N_LSB = JOB_MOD_LSB + MS_D_MOD_W;
  localparam JOB_TAG_LSB = JOB_N_LSB + MS_D_N_W;
  localparam JOB_W = JOB_TAG_LSB + MS_TAG_W;

  // Beat queue entry
  localparam BEAT_NQ_LSB = 0;
  localparam BEAT_MOD_LSB = BEAT_NQ_LSB + NQ_W;
  localparam BEAT_N_LSB = BEAT_MOD_LSB + MS_D_MOD_W;
  localparam BEAT_ENTRY = BEAT_N_LSB + MS_D_N_W;
  localparam BEAT_END = BEAT_ENTRY + 1;
  localparam BEAT_FIRST = BEAT_END + 1;
  localparam BEAT_DATA_LSB = BEAT_FIRST + 1;
  localparam BEAT_ENTRY_W = BEAT_DATA_LSB + MS_STREAM_DW;

  // Launch queue entry
  localparam LAUNCH_INDEX_LSB = 0;
  localparam LAUNCH_FINISH = LAUNCH_INDEX_LSB + MS_VEC_IDX_W;
  localparam LAUNCH_READ = LAUNCH_FINISH + 1;
  localparam LAUNCH_W = LAUNCH_READ + 1;

  localparam [MS_VEC_IDX_W-1:0] LAST_VECTOR = MS_TILE_VECTORS - 1;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [SEQ_W-1:0] SEQ_TWO = 2;
  localparam [MS_D_N_W-1:0] N_HALF = MS_HALF_LAYERS;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MS_SLOTS*MS_DESC_W-1:0] regs_slot_desc;
  input wire apri_tvalid;
  output wire apri_tready;
  input wire [MS_STREAM_DW-1:0] apri_tdata;
  input wire apri_tlast;
  input wire jobq_tile_valid;
  input wire dma_tile_ready;
  input wire [MS_TINFO_W-1:0] jobq_tile_info;
  input wire rot_vec_valid;
  input wire rot_vec_marker;
  input wire [MS_TINFO_W-1:0] rot_vec_info;
  input wire [MS_VEC_IDX_W-1:0] rot_vec_index;
  input wire rot_vec_pass_last;
  input wire rot_apri_next;
  output reg [COUNT_W-1:0] llr_apri_avail;
  output reg [WORD_W-1:0] apri_vec_llr;
  output reg llr_frame_err_valid;
  output reg [MS_TAG_W-1:0] llr_frame_err_tag;
  output wire [MS_SLOTS-1:0] llr_apri_busy;

  genvar slot;

  // Queue flags and occupancy read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-net
  wire                           llr_job_push_ready;
  wire [$clog2(JOB_DEPTH+1)-1:0] llr_job_count;
  wire [                    1:0] llr_beat_count;
  wire                           llr_launch_push_ready;
  wire                           llr_launch_valid;
  wire [                    4:0] llr_launch_count;
  // slang lint_on unused-but-set-net
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Tile commands
  // --------------------------------------------------------------------------
  // A tile of an APRIORI job that is not EMPTY owns the next frame. The
  // first tile of a job queues the job's frame format, and every owning
  // tile adds one to the frames its slot is owed.
  wire [           MS_SLOTS-1:0] llr_slot_apriori;
  wire [           MS_TAG_W-1:0] llr_cmd_tag;
  wire                           llr_cmd_owns;
  reg                            llr_tile_valid_q;
  reg  [           MS_TAG_W-1:0] llr_tile_tag_q;
  reg                            llr_tile_first_q;
  reg                            llr_tile_last_q;
  reg  [           MS_D_N_W-1:0] llr_tile_n;
  reg  [         MS_D_MOD_W-1:0] llr_tile_mod;
  wire [               NQ_W-2:0] llr_tile_pairs;
  wire [               NQ_W-1:0] llr_tile_nq;
  wire [             BEAT_W-1:0] llr_tile_beats;

  generate
    for (slot = 0; slot < MS_SLOTS; slot = slot + 1) begin : g_slot_flag
      assign llr_slot_apriori[slot] = regs_slot_desc[MS_DESC_W*slot+MS_D_FLAG_APRIORI];
    end
  endgenerate

  assign llr_cmd_tag  = jobq_tile_info[MS_TINFO_TAG_LSB+:MS_TAG_W];
  assign llr_cmd_owns = llr_slot_apriori[llr_cmd_tag] && !jobq_tile_info[MS_TINFO_EMPTY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_tile_valid_q <= 1'b0;
      llr_tile_tag_q   <= {MS_TAG_W{1'b0}};
      llr_tile_first_q <= 1'b0;
      llr_tile_last_q  <= 1'b0;
    end else begin
      llr_tile_valid_q <= jobq_tile_valid && dma_tile_ready && llr_cmd_owns;
      llr_tile_tag_q   <= llr_cmd_tag;
      llr_tile_first_q <= jobq_tile_info[MS_TINFO_TILE_LSB+:MS_RB_W] == {MS_RB_W{1'b0}};
      llr_tile_last_q  <= jobq_tile_info[MS_TINFO_LAST];
    end
  end

  always @(*) begin
    case (llr_tile_tag_q)
      2'd0: begin
        llr_tile_n   = regs_slot_desc[MS_D_N_LSB+:MS_D_N_W];
        llr_tile_mod = regs_slot_desc[MS_D_MOD_LSB+:MS_D_MOD_W];
      end
      2'd1: begin
        llr_tile_n   = regs_slot_desc[MS_DESC_W+MS_D_N_LSB+:MS_D_N_W];
        llr_tile_mod = regs_slot_desc[MS_DESC_W+MS_D_MOD_LSB+:MS_D_MOD_W];
      end
      2'd2: begin
        llr_tile_n   = regs_slot_desc[2*MS_DESC_W+MS_D_N_LSB+:MS_D_N_W];
        llr_tile_mod = regs_slot_desc[2*MS_DESC_W+MS_D_MOD_LSB+:MS_D_MOD_W];
      end
      default: begin
        llr_tile_n   = regs_slot_desc[3*MS_DESC_W+MS_D_N_LSB+:MS_D_N_W];
        llr_tile_mod = regs_slot_desc[3*MS_DESC_W+MS_D_MOD_LSB+:MS_D_MOD_W];
      end
    endcase
  end

  // N Q bytes per vector, 21 N Q beats per frame
  assign llr_tile_pairs = {2'd0, llr_tile_n} * ({4'd0, llr_tile_mod} + 6'd1);
  assign llr_tile_nq = {llr_tile_pairs, 1'b0};
  assign llr_tile_beats = ({llr_tile_nq, 4'd0} + {2'd0, llr_tile_nq, 2'd0})
      + {4'd0, llr_tile_nq} - 1'b1;

  // --------------------------------------------------------------------------
  // Job queue and owed frames
  // --------------------------------------------------------------------------
  wire                       llr_job_push;
  wire                       llr_job_valid;
  wire                       llr_job_pop;
  wire [          JOB_W-1:0] llr_job_head;
  wire [       MS_TAG_W-1:0] llr_head_tag;
  reg  [MS_SLOTS*OWED_W-1:0] llr_owed_q;
  reg  [       MS_SLOTS-1:0] llr_last_seen_q;
  reg  [       MS_SLOTS-1:0] llr_pending_q;
  reg  [       MS_SLOTS-1:0] llr_owes_q;
  wire                       llr_can_open;
  wire                       llr_open;
  wire                       llr_room;
  reg                        llr_room_q;
  reg                        llr_room_next_q;
  reg                        llr_ended_q;
  reg  [          SEQ_W-1:0] llr_intake_seq_q;
  reg  [          SEQ_W-1:0] llr_read_seq_q;
  wire [          SEQ_W-1:0] llr_ahead;

  assign llr_job_push = llr_tile_valid_q && llr_tile_first_q;
  assign llr_head_tag = llr_job_head[JOB_TAG_LSB+:MS_TAG_W];

  ms_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(JOB_W)
  ) u_job_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(llr_job_push),
      .push_ready(llr_job_push_ready),
      .push_data ({llr_tile_tag_q, llr_tile_n, llr_tile_mod, llr_tile_nq, llr_tile_beats}),
      .pop_valid (llr_job_valid),
      .pop_ready (llr_job_pop),
      .pop_data  (llr_job_head),
      .count     (llr_job_count)
  );

  // A frame may start only once the frame two back has had its last launch
  // read. A killed tile can finish reading before its frame arrives, so the
  // difference may be negative. The test is registered for the frame to
  // open and for the one after it, to keep the subtraction off the path to
  // apri_tready. A read seen one cycle late only delays a start.
  assign llr_ahead = llr_intake_seq_q - llr_read_seq_q;
  assign llr_room  = llr_ended_q ? llr_room_next_q : llr_room_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_room_q      <= 1'b0;
      llr_room_next_q <= 1'b0;
    end else begin
      llr_room_q      <= llr_ahead[SEQ_W-1] || (llr_ahead <= SEQ_ONE);
      llr_room_next_q <= llr_ahead[SEQ_W-1] || (llr_ahead == {SEQ_W{1'b0}});
    end
  end

  assign llr_can_open = llr_job_valid && llr_owes_q[llr_head_tag] && llr_room;
  assign llr_job_pop  = llr_job_valid && !llr_owes_q[llr_head_tag] && llr_last_seen_q[llr_head_tag];

  generate
    for (slot = 0; slot < MS_SLOTS; slot = slot + 1) begin : g_owed
      wire              add;
      wire              take;
      wire              done;
      wire [OWED_W-1:0] owed;
      wire [OWED_W-1:0] owed_next;

      assign add       = llr_tile_valid_q && (llr_tile_tag_q == slot);
      assign take      = llr_open && (llr_head_tag == slot);
      assign done      = llr_job_pop && (llr_head_tag == slot);
      assign owed      = llr_owed_q[OWED_W*slot+:OWED_W];
      assign owed_next = owed + {{(OWED_W - 1) {1'b0}}, add} - {{(OWED_W - 1) {1'b0}}, take};

      // The nonzero flag is kept as a flop of its own, so the frame start
      // test reads one bit per slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          llr_owed_q[OWED_W*slot+:OWED_W] <= {OWED_W{1'b0}};
          llr_owes_q[slot]                <= 1'b0;
          llr_last_seen_q[slot]           <= 1'b0;
          llr_pending_q[slot]             <= 1'b0;
        end else begin
          llr_owed_q[OWED_W*slot+:OWED_W] <= owed_next;
          llr_owes_q[slot]                <= owed_next != {OWED_W{1'b0}};
          if (add && llr_tile_last_q) begin
            llr_last_seen_q[slot] <= 1'b1;
          end else if (done) begin
            llr_last_seen_q[slot] <= 1'b0;
          end
          if (llr_job_push && (llr_tile_tag_q == slot)) begin
            llr_pending_q[slot] <= 1'b1;
          end else if (done) begin
            llr_pending_q[slot] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Stream intake and framing
  // --------------------------------------------------------------------------
  // Beats of the frame are counted as they are accepted. An early TLAST
  // ends the frame at its beat. A missing TLAST ends it at the expected
  // last beat and drops what follows, up to and including the next TLAST.
  reg                   llr_frame_active_q;
  reg  [    BEAT_W-1:0] llr_frame_beat_q;
  reg  [    BEAT_W-1:0] llr_frame_last_q;
  reg  [  MS_TAG_W-1:0] llr_frame_tag_q;
  reg  [  MS_D_N_W-1:0] llr_frame_n_q;
  reg  [MS_D_MOD_W-1:0] llr_frame_mod_q;
  reg  [      NQ_W-1:0] llr_frame_nq_q;
  reg                   llr_drop_q;
  wire                  llr_beat_push_ready;
  wire                  llr_accept;
  wire                  llr_push;
  wire [    BEAT_W-1:0] llr_beat_index;
  wire [    BEAT_W-1:0] llr_sel_last;
  wire [  MS_TAG_W-1:0] llr_sel_tag;
  wire [  MS_D_N_W-1:0] llr_sel_n;
  wire [MS_D_MOD_W-1:0] llr_sel_mod;
  wire [      NQ_W-1:0] llr_sel_nq;
  wire                  llr_at_last;
  wire                  llr_beat_end;

  assign apri_tready = llr_drop_q || (llr_beat_push_ready && (llr_frame_active_q || llr_can_open));
  assign llr_accept = apri_tvalid && apri_tready;
  assign llr_push = llr_accept && !llr_drop_q;
  assign llr_open = llr_push && !llr_frame_active_q;

  assign llr_beat_index = llr_frame_active_q ? llr_frame_beat_q : {BEAT_W{1'b0}};
  assign llr_sel_last = llr_frame_active_q ? llr_frame_last_q : llr_job_head[JOB_LAST_LSB+:BEAT_W];
  assign llr_sel_tag = llr_frame_active_q ? llr_frame_tag_q : llr_head_tag;
  assign llr_sel_n = llr_frame_active_q ? llr_frame_n_q : llr_job_head[JOB_N_LSB+:MS_D_N_W];
  assign llr_sel_mod = llr_frame_active_q ? llr_frame_mod_q : llr_job_head[JOB_MOD_LSB+:MS_D_MOD_W];
  assign llr_sel_nq = llr_frame_active_q ? llr_frame_nq_q : llr_job_head[JOB_NQ_LSB+:NQ_W];
  assign llr_at_last = llr_beat_index == llr_sel_last;
  assign llr_beat_end = apri_tlast || llr_at_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_frame_active_q  <= 1'b0;
      llr_frame_beat_q    <= {BEAT_W{1'b0}};
      llr_frame_last_q    <= {BEAT_W{1'b0}};
      llr_frame_tag_q     <= {MS_TAG_W{1'b0}};
      llr_frame_n_q       <= {MS_D_N_W{1'b0}};
      llr_frame_mod_q     <= {MS_D_MOD_W{1'b0}};
      llr_frame_nq_q      <= {NQ_W{1'b0}};
      llr_drop_q          <= 1'b0;
      llr_intake_seq_q    <= {SEQ_W{1'b0}};
      llr_frame_err_valid <= 1'b0;
      llr_frame_err_tag   <= {MS_TAG_W{1'b0}};
      llr_ended_q         <= 1'b0;
    end else begin
      llr_frame_err_valid <= llr_push && (apri_tlast != llr_at_last);
      llr_ended_q         <= llr_push && llr_beat_end;
      if (llr_push) begin
        llr_frame_active_q <= !llr_beat_end;
        llr_frame_beat_q   <= llr_beat_index + 1'b1;
        llr_frame_err_tag  <= llr_sel_tag;
        if (llr_beat_end) begin
          llr_intake_seq_q <= llr_intake_seq_q + 1'b1;
        end
        if (llr_at_last && !apri_tlast) begin
          llr_drop_q <= 1'b1;
        end
      end else if (llr_accept && apri_tlast) begin
        llr_drop_q <= 1'b0;
      end
      if (llr_open) begin
        llr_frame_last_q <= llr_sel_last;
        llr_frame_tag_q  <= llr_sel_tag;
        llr_frame_n_q    <= llr_sel_n;
        llr_frame_mod_q  <= llr_sel_mod;
        llr_frame_nq_q   <= llr_sel_nq;
      end
    end
  end

  // A slot stays busy until every frame owed to its job has been taken
  generate
    for (slot = 0; slot < MS_SLOTS; slot = slot + 1) begin : g_busy
      assign llr_apri_busy[slot] = llr_pending_q[slot]
          || (llr_frame_active_q && (llr_frame_tag_q == slot));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Beat queue and unpacking
  // --------------------------------------------------------------------------
  wire                    llr_beat_valid;
  wire                    llr_beat_ready;
  wire [BEAT_ENTRY_W-1:0] llr_beat_head;
  wire                    llr_wr_valid;
  wire                    llr_wr_entry;
  wire [MS_VEC_IDX_W-1:0] llr_wr_index;
  wire [      WORD_W-1:0] llr_wr_word;
  wire                    llr_frame_start;
  wire                    llr_frame_end;

  ms_fifo #(
      .DEPTH(2),
      .WIDTH(BEAT_ENTRY_W)
  ) u_beat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(llr_push),
      .push_ready(llr_beat_push_ready),
      .push_data({
        apri_tdata, llr_open, llr_beat_end, llr_intake_seq_q[0], llr_sel_n, llr_sel_mod, llr_sel_nq
      }),
      .pop_valid(llr_beat_valid),
      .pop_ready(llr_beat_ready),
      .pop_data(llr_beat_head),
      .count(llr_beat_count)
  );

  ms_llr_apri_unpack u_unpack (
      .clk               (clk),
      .rst_n             (rst_n),
      .beat_valid        (llr_beat_valid),
      .beat_ready        (llr_beat_ready),
      .beat_data         (llr_beat_head[BEAT_DATA_LSB+:MS_STREAM_DW]),
      .beat_first        (llr_beat_head[BEAT_FIRST]),
      .beat_end          (llr_beat_head[BEAT_END]),
      .beat_entry        (llr_beat_head[BEAT_ENTRY]),
      .beat_n            (llr_beat_head[BEAT_N_LSB+:MS_D_N_W]),
      .beat_mod          (llr_beat_head[BEAT_MOD_LSB+:MS_D_MOD_W]),
      .beat_nq           (llr_beat_head[BEAT_NQ_LSB+:NQ_W]),
      .unpack_wr_valid   (llr_wr_valid),
      .unpack_wr_entry   (llr_wr_entry),
      .unpack_wr_index   (llr_wr_index),
      .unpack_wr_word    (llr_wr_word),
      .unpack_frame_start(llr_frame_start),
      .unpack_frame_end  (llr_frame_end)
  );

  // --------------------------------------------------------------------------
  // Frame buffer
  // --------------------------------------------------------------------------
  // Frame f sits in entry f mod 2, 168 words each. Words are written whole.
  // Each entry is split into banks of 64 words, which layout builds from
  // fakeregfile_64x64. The deeper fakeregfile_128x64 has its pins beside
  // its own M4 supply straps, and the router could not reach them cleanly.
  wire    [       BANKS-1:0] llr_bank_write;
  wire    [       BANKS-1:0] llr_bank_read;
  wire    [WORD_W*BANKS-1:0] llr_bank_word;
  reg     [       BANKS-1:0] llr_rd_bank_q;
  reg     [      WORD_W-1:0] llr_rd_word;
  wire                       llr_rd_en;
  wire    [MS_VEC_IDX_W-1:0] llr_rd_index;
  integer                    bank_index;

  genvar bank;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [31:0] ENTRY = bank / ENTRY_BANKS;
      localparam [31:0] PART = bank % ENTRY_BANKS;

      assign llr_bank_write[bank] = llr_wr_valid && (llr_wr_entry == ENTRY[0])
          && (llr_wr_index[MS_VEC_IDX_W-1:BANK_AW] == PART[BANK_SEL_W-1:0]);
      assign llr_bank_read[bank] = llr_rd_en && (llr_read_seq_q[0] == ENTRY[0])
          && (llr_rd_index[MS_VEC_IDX_W-1:BANK_AW] == PART[BANK_SEL_W-1:0]);

      // A bank's word is used only in the cycle after its read, which lets
      // the macro banks go without a holding register.
      ms_ram_1r1w #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W),
          .HOLD (0)
      ) u_bank (
          .clk  (clk),
          .re   (llr_bank_read[bank]),
          .raddr(llr_rd_index[BANK_AW-1:0]),
          .rdata(llr_bank_word[WORD_W*bank+:WORD_W]),
          .we   (llr_bank_write[bank]),
          .waddr(llr_wr_index[BANK_AW-1:0]),
          .wdata(llr_wr_word)
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_rd_bank_q <= {BANKS{1'b0}};
    end else begin
      llr_rd_bank_q <= llr_bank_read;
    end
  end

  // Read word of the bank read last cycle, zero after no read
  always @(*) begin
    llr_rd_word = {WORD_W{1'b0}};
    for (bank_index = 0; bank_index < BANKS; bank_index = bank_index + 1) begin
      llr_rd_word = llr_rd_word
          | (llr_bank_word[WORD_W*bank_index+:WORD_W] & {WORD_W{llr_rd_bank_q[bank_index]}});
    end
  end

  // --------------------------------------------------------------------------
  // Vectors on chip
  // --------------------------------------------------------------------------
  // Counts move with the buffer writes. The head frame is the one ms_rot
  // issues from. It is on chip when the unpacker is working on it or has
  // finished it, and the frame after it may also be finished. Its count is
  // then that of its entry.
  reg  [FRAMES*COUNT_W-1:0] llr_count_q;
  reg  [         SEQ_W-1:0] llr_unpack_seq_q;
  reg                       llr_unpack_active_q;
  reg  [         SEQ_W-1:0] llr_issue_seq_q;
  wire [         SEQ_W-1:0] llr_behind;
  wire                      llr_head_here;
  wire [       COUNT_W-1:0] llr_head_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_count_q         <= {(FRAMES * COUNT_W) {1'b0}};
      llr_unpack_seq_q    <= {SEQ_W{1'b0}};
      llr_unpack_active_q <= 1'b0;
    end else begin
      if (llr_frame_start) begin
        llr_count_q[COUNT_W*llr_wr_entry+:COUNT_W] <= {{(COUNT_W - 1) {1'b0}}, llr_wr_valid};
      end else if (llr_wr_valid) begin
        llr_count_q[COUNT_W*llr_wr_entry+:COUNT_W] <=
            llr_count_q[COUNT_W*llr_wr_entry+:COUNT_W] + 1'b1;
      end
      if (llr_frame_end) begin
        llr_unpack_seq_q    <= llr_unpack_seq_q + 1'b1;
        llr_unpack_active_q <= 1'b0;
      end else if (llr_frame_start) begin
        llr_unpack_active_q <= 1'b1;
      end
    end
  end

  assign llr_behind = llr_unpack_seq_q - llr_issue_seq_q;
  assign llr_head_here = (llr_behind == SEQ_ONE) || (llr_behind == SEQ_TWO)
      || ((llr_behind == {SEQ_W{1'b0}}) && llr_unpack_active_q);
  assign llr_head_count = llr_count_q[COUNT_W*llr_issue_seq_q[0]+:COUNT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_issue_seq_q <= {SEQ_W{1'b0}};
      llr_apri_avail  <= {COUNT_W{1'b0}};
    end else begin
      if (rot_apri_next) begin
        llr_issue_seq_q <= llr_issue_seq_q + 1'b1;
      end
      llr_apri_avail <= llr_head_here ? llr_head_count : {COUNT_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Launch reads
  // --------------------------------------------------------------------------
  // A launch is read READ_TAP cycles later, or READ_TAP8 for a vector of
  // more than four layers, so its word is registered into apri_vec_llr in
  // the cycle of its group 0. Every pass of a PERMUTE vector reads the
  // vector's word, and only its last pass can finish the frame.
  //
  // The two delay lines share one queue in launch order. That holds because
  // a launch of up to four layers or a marker follows the last joined launch
  // by at least MS_SPAN_SPLIT_GAP cycles, which exceeds the difference of
  // the two search latencies, so reads stay in launch order and never fall
  // due in one cycle.
  wire                 llr_launch_owns;
  wire                 llr_launch_read;
  wire                 llr_launch_finish;
  wire                 llr_launch_joined;
  wire [ MS_D_N_W-1:0] llr_launch_n;
  reg  [ READ_TAP-1:0] llr_launch_line_q;
  reg  [READ_TAP8-1:0] llr_launch_line8_q;
  wire [ LAUNCH_W-1:0] llr_launch_head;
  wire                 llr_launch_due;

  assign llr_launch_n = regs_slot_desc[MS_DESC_W*rot_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W]
      +MS_D_N_LSB+:MS_D_N_W];
  assign llr_launch_joined = !rot_vec_marker && (llr_launch_n > N_HALF);
  assign llr_launch_owns = llr_slot_apriori[rot_vec_info[MS_TINFO_TAG_LSB+:MS_TAG_W]]
      && !rot_vec_info[MS_TINFO_EMPTY];
  assign llr_launch_read = llr_launch_owns && !rot_vec_marker;
  assign llr_launch_finish = llr_launch_owns
      && (rot_vec_marker || (rot_vec_pass_last && (rot_vec_index == LAST_VECTOR)));
  assign llr_launch_due = llr_launch_line_q[READ_TAP-1] || llr_launch_line8_q[READ_TAP8-1];

  ms_fifo #(
      .DEPTH(LAUNCH_DEPTH),
      .WIDTH(LAUNCH_W)
  ) u_launch_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rot_vec_valid),
      .push_ready(llr_launch_push_ready),
      .push_data ({llr_launch_read, llr_launch_finish, rot_vec_index}),
      .pop_valid (llr_launch_valid),
      .pop_ready (llr_launch_due),
      .pop_data  (llr_launch_head),
      .count     (llr_launch_count)
  );

  assign llr_rd_en    = llr_launch_due && llr_launch_head[LAUNCH_READ];
  assign llr_rd_index = llr_launch_head[LAUNCH_INDEX_LSB+:MS_VEC_IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_launch_line_q  <= {READ_TAP{1'b0}};
      llr_launch_line8_q <= {READ_TAP8{1'b0}};
      llr_read_seq_q     <= {SEQ_W{1'b0}};
      apri_vec_llr       <= {WORD_W{1'b0}};
    end else begin
      llr_launch_line_q <= {llr_launch_line_q[READ_TAP-2:0], rot_vec_valid && !llr_launch_joined};
      llr_launch_line8_q <= {llr_launch_line8_q[READ_TAP8-2:0], rot_vec_valid && llr_launch_joined};
      if (llr_launch_due && llr_launch_head[LAUNCH_FINISH]) begin
        llr_read_seq_q <= llr_read_seq_q + 1'b1;
      end
      apri_vec_llr <= llr_rd_word;
    end
  end

endmodule
