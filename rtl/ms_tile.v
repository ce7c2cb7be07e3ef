// ============================================================================
// ms_tile.v : vector, channel and decomposition stores
// ============================================================================

module ms_tile (
    clk,
    rst_n,
    dma_vec_wr_en,
    dma_vec_wr_half,
    dma_vec_wr_row,
    dma_vec_wr_data,
    dma_vec_wr_sym,
    tile_vec_fill_ready,
    dma_vec_fill_done,
    dma_vec_fill_info,
    dma_vec_run_done,
    dma_vec_run_half,
    rot_vec_rd_en,
    rot_vec_rd_half,
    rot_vec_rd_row,
    rot_vec_rd_sym,
    tile_vec_rd_data,
    tile_vec_drain_valid,
    tile_vec_drain_info,
    tile_vec_run_full,
    rot_vec_drain_done,
    dma_chn_wr_en,
    dma_chn_wr_half,
    dma_chn_wr_row,
    dma_chn_wr_data,
    tile_chn_fill_ready,
    dma_chn_fill_done,
    dma_chn_fill_info,
    sqrd_chn_rd_en,
    sqrd_chn_rd_half,
    sqrd_chn_rd_row,
    tile_chn_rd_data,
    tile_chn_drain_valid,
    tile_chn_drain_info,
    sqrd_chn_drain_done,
    sqrd_q_wr_en,
    sqrd_q_wr_part,
    sqrd_q_wr_addr,
    sqrd_q_wr_data,
    sqrd_r_wr_en,
    sqrd_r_wr_part,
    sqrd_r_wr_addr,
    sqrd_r_wr_data,
    tile_dec_fill_ready,
    sqrd_dec_fill_take,
    sqrd_dec_fill_count,
    sqrd_dec_fill_done,
    sqrd_dec_fill_info,
    rot_q_rd_en,
    rot_q_rd_part,
    rot_q_rd_addr,
    tile_q_rd_data,
    rot_r_rd_en,
    rot_r_rd_part,
    rot_r_rd_addr,
    tile_r_rd_data,
    tile_dec_drain_valid,
    tile_dec_drain_info,
    tile_dec_drain_part,
    tile_dec_freed,
    rot_dec_drain_done
);

  `include "ms_defs.vh"

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  // Vector store fill
  input wire [MS_BANKS-1:0] dma_vec_wr_en;
  input wire dma_vec_wr_half;
  input wire [MS_BANKS*MS_VEC_ROW_W-1:0] dma_vec_wr_row;
  input wire [MS_BANKS*MS_BANK_DW-1:0] dma_vec_wr_data;
  // The runs of the accesses are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-port
  input wire [MS_SYM_W-1:0] dma_vec_wr_sym;
  // slang lint_on unused-port
  /* verilator lint_on UNUSEDSIGNAL */
  output wire tile_vec_fill_ready;
  input wire dma_vec_fill_done;
  input wire [MS_TINFO_W-1:0] dma_vec_fill_info;
  input wire [MS_SYMBOLS-1:0] dma_vec_run_done;
  input wire dma_vec_run_half;

  // Vector store drain
  input wire rot_vec_rd_en;
  input wire rot_vec_rd_half;
  input wire [MS_BANKS*MS_VEC_ROW_W-1:0] rot_vec_rd_row;
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-port
  input wire [MS_SYM_W-1:0] rot_vec_rd_sym;
  // slang lint_on unused-port
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [MS_BANKS*MS_BANK_DW-1:0] tile_vec_rd_data;
  output wire tile_vec_drain_valid;
  output wire [MS_TINFO_W-1:0] tile_vec_drain_info;
  output wire [MS_SYMBOLS-1:0] tile_vec_run_full;
  input wire rot_vec_drain_done;

  // Channel store fill
  input wire [MS_BANKS-1:0] dma_chn_wr_en;
  input wire dma_chn_wr_half;
  input wire [MS_BANKS*MS_CHN_ROW_W-1:0] dma_chn_wr_row;
  input wire [MS_BANKS*MS_BANK_DW-1:0] dma_chn_wr_data;
  output wire tile_chn_fill_ready;
  input wire dma_chn_fill_done;
  input wire [MS_TINFO_W-1:0] dma_chn_fill_info;

  // Channel store drain
  input wire sqrd_chn_rd_en;
  input wire sqrd_chn_rd_half;
  input wire [MS_BANKS*MS_CHN_ROW_W-1:0] sqrd_chn_rd_row;
  output wire [MS_BANKS*MS_BANK_DW-1:0] tile_chn_rd_data;
  output wire tile_chn_drain_valid;
  output wire [MS_TINFO_W-1:0] tile_chn_drain_info;
  input wire sqrd_chn_drain_done;

  // Decomposition store fill
  input wire sqrd_q_wr_en;
  input wire [MS_PART_W-1:0] sqrd_q_wr_part;
  input wire [MS_QH_ADDR_W-1:0] sqrd_q_wr_addr;
  input wire [MS_QH_W-1:0] sqrd_q_wr_data;
  input wire sqrd_r_wr_en;
  input wire [MS_PART_W-1:0] sqrd_r_wr_part;
  input wire [MS_RREC_ADDR_W-1:0] sqrd_r_wr_addr;
  input wire [MS_RREC_W-1:0] sqrd_r_wr_data;
  output wire tile_dec_fill_ready;
  input wire sqrd_dec_fill_take;
  input wire [MS_DEC_COUNT_W-1:0] sqrd_dec_fill_count;
  input wire sqrd_dec_fill_done;
  input wire [MS_TINFO_W-1:0] sqrd_dec_fill_info;

  // Decomposition store drain
  input wire [MS_QH_READ_PARTS-1:0] rot_q_rd_en;
  input wire [MS_PART_W-1:0] rot_q_rd_part;
  input wire [MS_QH_ADDR_W-1:0] rot_q_rd_addr;
  output wire [MS_QH_READ_W-1:0] tile_q_rd_data;
  input wire [MS_RREC_PARTS-1:0] rot_r_rd_en;
  input wire [MS_PART_W-1:0] rot_r_rd_part;
  input wire [MS_RREC_ADDR_W-1:0] rot_r_rd_addr;
  output wire [MS_RREC8_W-1:0] tile_r_rd_data;
  output wire tile_dec_drain_valid;
  output wire [MS_TINFO_W-1:0] tile_dec_drain_info;
  output wire [MS_PART_W-1:0] tile_dec_drain_part;
  output wire [MS_DEC_COUNT_W-1:0] tile_dec_freed;
  input wire rot_dec_drain_done;

  localparam HALVES = 2;
  localparam RREC_ROWS = MS_SUBCARRIERS;
  localparam [MS_PART_W-1:0] NO_PART = {MS_PART_W{1'b0}};

  // Part states, runs and counters, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  // slang lint_off unused-but-set-net
  // slang lint_off unused-net
  wire [MS_OWN_W*HALVES-1:0] tile_vec_state;
  wire [MS_SYMBOLS*HALVES-1:0] tile_vec_runs;
  wire [MS_DEC_COUNT_W-1:0] tile_vec_freed;
  wire tile_chn_run_full;
  wire [HALVES-1:0] tile_chn_runs;
  wire [MS_DEC_COUNT_W-1:0] tile_chn_freed;
  wire tile_dec_run_full;
  wire [MS_DEC_PARTS-1:0] tile_dec_runs;
  wire [MS_OWN_W*HALVES-1:0] tile_chn_state;
  wire [MS_OWN_W*MS_DEC_PARTS-1:0] tile_dec_state;
  wire [MS_PART_W-1:0] tile_vec_fill_part;
  wire [MS_PART_W-1:0] tile_vec_drain_part;
  wire [MS_PART_W-1:0] tile_chn_fill_part;
  wire [MS_PART_W-1:0] tile_chn_drain_part;
  wire [MS_PART_W-1:0] tile_dec_fill_part;
  wire [MS_PART_W-1:0] tile_dec_take_part;
  wire [MS_PART_W-1:0] tile_vec_take_part;
  wire [MS_PART_W-1:0] tile_chn_take_part;
  // slang lint_on unused-net
  // slang lint_on unused-but-set-net
  /* verilator lint_on UNUSEDSIGNAL */

  // Read data selects and registers
  reg tile_vec_read_q;
  reg tile_chn_read_q;
  reg tile_vec_rd_half_q;
  reg tile_chn_rd_half_q;

  // RAM outputs, one word per half or part
  localparam ROW_W = MS_BANKS * MS_BANK_DW;

  wire [HALVES*ROW_W-1:0] tile_vec_rd_word;
  wire [HALVES*ROW_W-1:0] tile_chn_rd_word;
  wire [MS_DEC_PARTS*MS_QH_W-1:0] tile_q_rd_word;
  wire [MS_DEC_PARTS*MS_RREC_W-1:0] tile_r_rd_word;
  wire [ROW_W-1:0] tile_vec_rd_select;
  wire [ROW_W-1:0] tile_chn_rd_select;
  reg [ROW_W-1:0] tile_vec_rd_data_q;
  reg [ROW_W-1:0] tile_chn_rd_data_q;

  // Parts read side by side, as a one-hot part per lane
  wire [MS_DEC_PARTS-1:0] tile_q_read;
  wire [MS_DEC_PARTS-1:0] tile_r_read;
  wire [MS_QH_READ_PARTS*MS_DEC_PARTS-1:0] tile_q_lane_part;
  wire [MS_RREC_PARTS*MS_DEC_PARTS-1:0] tile_r_lane_part;
  reg [MS_QH_READ_PARTS*MS_DEC_PARTS-1:0] tile_q_lane_part_q;
  reg [MS_RREC_PARTS*MS_DEC_PARTS-1:0] tile_r_lane_part_q;
  reg [MS_QH_READ_PARTS-1:0] tile_q_lane_read_q;
  reg [MS_RREC_PARTS-1:0] tile_r_lane_read_q;
  reg [MS_QH_READ_W-1:0] tile_q_rd_select;
  reg [MS_RREC8_W-1:0] tile_r_rd_select;
  reg [MS_QH_READ_W-1:0] tile_q_rd_data_q;
  reg [MS_RREC8_W-1:0] tile_r_rd_data_q;

  genvar half;
  genvar bank;
  genvar part;
  genvar lane;
  integer select;
  integer word;

  // --------------------------------------------------------------------------
  // Ownership
  // --------------------------------------------------------------------------
  // The vector store is handed over run by run, and the runs of a half
  // can still be handed over while the next half is filled
  ms_tile_own #(
      .PARTS     (HALVES),
      .RUNS      (MS_SYMBOLS),
      .TILE_DRAIN(0)
  ) u_vec_own (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_take  (1'b0),
      .fill_count ({MS_DEC_COUNT_W{1'b0}}),
      .fill_done  (dma_vec_fill_done),
      .fill_info  (dma_vec_fill_info),
      .run_done   (dma_vec_run_done),
      .run_part   ({{(MS_PART_W - 1) {1'b0}}, dma_vec_run_half}),
      .drain_done (rot_vec_drain_done),
      .fill_ready (tile_vec_fill_ready),
      .drain_valid(tile_vec_drain_valid),
      .drain_info (tile_vec_drain_info),
      .drain_runs (tile_vec_run_full),
      .drain_freed(tile_vec_freed),
      .fill_part  (tile_vec_fill_part),
      .take_part  (tile_vec_take_part),
      .drain_part (tile_vec_drain_part),
      .own_state  (tile_vec_state),
      .own_runs   (tile_vec_runs)
  );

  ms_tile_own #(
      .PARTS     (HALVES),
      .RUNS      (0),
      .TILE_DRAIN(0)
  ) u_chn_own (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_take  (1'b0),
      .fill_count ({MS_DEC_COUNT_W{1'b0}}),
      .fill_done  (dma_chn_fill_done),
      .fill_info  (dma_chn_fill_info),
      .run_done   (1'b0),
      .run_part   (NO_PART),
      .drain_done (sqrd_chn_drain_done),
      .fill_ready (tile_chn_fill_ready),
      .drain_valid(tile_chn_drain_valid),
      .drain_info (tile_chn_drain_info),
      .drain_runs (tile_chn_run_full),
      .drain_freed(tile_chn_freed),
      .fill_part  (tile_chn_fill_part),
      .take_part  (tile_chn_take_part),
      .drain_part (tile_chn_drain_part),
      .own_state  (tile_chn_state),
      .own_runs   (tile_chn_runs)
  );

  // The decomposition store is taken by the filler up to a tile at a time,
  // handed over part by part and drained tile by tile
  ms_tile_own #(
      .PARTS     (MS_DEC_PARTS),
      .RUNS      (0),
      .TILE_DRAIN(1),
      .FILL_TAKE (1)
  ) u_dec_own (
      .clk        (clk),
      .rst_n      (rst_n),
      .fill_take  (sqrd_dec_fill_take),
      .fill_count (sqrd_dec_fill_count),
      .fill_done  (sqrd_dec_fill_done),
      .fill_info  (sqrd_dec_fill_info),
      .run_done   (1'b0),
      .run_part   (NO_PART),
      .drain_done (rot_dec_drain_done),
      .fill_ready (tile_dec_fill_ready),
      .drain_valid(tile_dec_drain_valid),
      .drain_info (tile_dec_drain_info),
      .drain_runs (tile_dec_run_full),
      .drain_freed(tile_dec_freed),
      .fill_part  (tile_dec_fill_part),
      .take_part  (tile_dec_take_part),
      .drain_part (tile_dec_drain_part),
      .own_state  (tile_dec_state),
      .own_runs   (tile_dec_runs)
  );

  // --------------------------------------------------------------------------
  // Vector and channel banks
  // --------------------------------------------------------------------------
  // Each half of each bank is a RAM of its own. A vector half is filled and
  // drained at once, run by run, so its RAMs have a read and a write port.
  // A word belongs to one run, so the two ports never meet on one row. The
  // filler and the drainer never own the same channel half, so one port per
  // channel RAM is enough. Should both hit one, the write wins and the
  // checker fails.
  generate
    for (half = 0; half < HALVES; half = half + 1) begin : g_half
      for (bank = 0; bank < MS_BANKS; bank = bank + 1) begin : g_bank
        wire                    vec_write;
        wire                    vec_read;
        wire                    chn_write;
        wire                    chn_read;
        wire [MS_CHN_ROW_W-1:0] chn_addr;

        assign vec_write = dma_vec_wr_en[bank] & (dma_vec_wr_half == half);
        assign vec_read  = rot_vec_rd_en & (rot_vec_rd_half == half);

        // Read data is taken only in the cycle after a read
        ms_ram_1r1w #(
            .DEPTH(MS_VEC_ROWS),
            .WIDTH(MS_BANK_DW),
            .HOLD (0)
        ) u_vec_ram (
            .clk  (clk),
            .re   (vec_read),
            .raddr(rot_vec_rd_row[MS_VEC_ROW_W*bank+:MS_VEC_ROW_W]),
            .rdata(tile_vec_rd_word[ROW_W*half+MS_BANK_DW*bank+:MS_BANK_DW]),
            .we   (vec_write),
            .waddr(dma_vec_wr_row[MS_VEC_ROW_W*bank+:MS_VEC_ROW_W]),
            .wdata(dma_vec_wr_data[MS_BANK_DW*bank+:MS_BANK_DW])
        );

        assign chn_write = dma_chn_wr_en[bank] & (dma_chn_wr_half == half);
        assign chn_read = sqrd_chn_rd_en & (sqrd_chn_rd_half == half);
        assign chn_addr  = chn_write ? dma_chn_wr_row[MS_CHN_ROW_W*bank+:MS_CHN_ROW_W] :
                                       sqrd_chn_rd_row[MS_CHN_ROW_W*bank+:MS_CHN_ROW_W];

        ms_ram_1rw #(
            .DEPTH(MS_CHN_ROWS),
            .WIDTH(MS_BANK_DW)
        ) u_chn_ram (
            .clk  (clk),
            .en   (chn_write | chn_read),
            .we   (chn_write),
            .addr (chn_addr),
            .wdata(dma_chn_wr_data[MS_BANK_DW*bank+:MS_BANK_DW]),
            .rdata(tile_chn_rd_word[ROW_W*half+MS_BANK_DW*bank+:MS_BANK_DW])
        );
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Decomposition parts
  // --------------------------------------------------------------------------
  // Lane g of a read takes part (rot_q_rd_part + g) mod MS_DEC_PARTS, found by
  // comparing the first part with a constant per lane and part. A first part
  // past the last part matches none, so its lanes read no RAM and give zero.
  generate
    for (lane = 0; lane < MS_QH_READ_PARTS; lane = lane + 1) begin : g_q_lane
      for (part = 0; part < MS_DEC_PARTS; part = part + 1) begin : g_match
        localparam [MS_PART_W-1:0] FIRST = (part + MS_DEC_PARTS - lane) % MS_DEC_PARTS;

        assign tile_q_lane_part[MS_DEC_PARTS*lane+part] = rot_q_rd_en[lane] &
                                                          (rot_q_rd_part == FIRST);
      end
    end

    for (lane = 0; lane < MS_RREC_PARTS; lane = lane + 1) begin : g_r_lane
      for (part = 0; part < MS_DEC_PARTS; part = part + 1) begin : g_match
        localparam [MS_PART_W-1:0] FIRST = (part + MS_DEC_PARTS - lane) % MS_DEC_PARTS;

        assign tile_r_lane_part[MS_DEC_PARTS*lane+part] = rot_r_rd_en[lane] &
                                                          (rot_r_rd_part == FIRST);
      end
    end

    for (part = 0; part < MS_DEC_PARTS; part = part + 1) begin : g_part
      wire                        q_write;
      wire                        r_write;
      wire [MS_QH_READ_PARTS-1:0] q_lanes;
      wire [   MS_RREC_PARTS-1:0] r_lanes;

      for (lane = 0; lane < MS_QH_READ_PARTS; lane = lane + 1) begin : g_q_hit
        assign q_lanes[lane] = tile_q_lane_part[MS_DEC_PARTS*lane+part];
      end
      for (lane = 0; lane < MS_RREC_PARTS; lane = lane + 1) begin : g_r_hit
        assign r_lanes[lane] = tile_r_lane_part[MS_DEC_PARTS*lane+part];
      end

      assign tile_q_read[part] = |q_lanes;
      assign tile_r_read[part] = |r_lanes;
      assign q_write           = sqrd_q_wr_en & (sqrd_q_wr_part == part);
      assign r_write           = sqrd_r_wr_en & (sqrd_r_wr_part == part);

      ms_ram_1rw #(
          .DEPTH(MS_QH_ROWS),
          .WIDTH(MS_QH_W)
      ) u_q_ram (
          .clk  (clk),
          .en   (q_write | tile_q_read[part]),
          .we   (q_write),
          .addr (q_write ? sqrd_q_wr_addr : rot_q_rd_addr),
          .wdata(sqrd_q_wr_data),
          .rdata(tile_q_rd_word[MS_QH_W*part+:MS_QH_W])
      );

      ms_ram_1rw #(
          .DEPTH(RREC_ROWS),
          .WIDTH(MS_RREC_W)
      ) u_r_ram (
          .clk  (clk),
          .en   (r_write | tile_r_read[part]),
          .we   (r_write),
          .addr (r_write ? sqrd_r_wr_addr : rot_r_rd_addr),
          .wdata(sqrd_r_wr_data),
          .rdata(tile_r_rd_word[MS_RREC_W*part+:MS_RREC_W])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  // The select follows the read by one cycle and the read data register by
  // two. The RAM macros see a late clock, so their data is registered after
  // the select before it leaves the unit. Like the RAM output, the register
  // holds between reads, lane by lane for the decomposition store.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_vec_read_q    <= 1'b0;
      tile_chn_read_q    <= 1'b0;
      tile_q_lane_read_q <= {MS_QH_READ_PARTS{1'b0}};
      tile_r_lane_read_q <= {MS_RREC_PARTS{1'b0}};
      tile_q_lane_part_q <= {(MS_QH_READ_PARTS * MS_DEC_PARTS) {1'b0}};
      tile_r_lane_part_q <= {(MS_RREC_PARTS * MS_DEC_PARTS) {1'b0}};
      tile_vec_rd_half_q <= 1'b0;
      tile_chn_rd_half_q <= 1'b0;
    end else begin
      tile_vec_read_q    <= rot_vec_rd_en;
      tile_chn_read_q    <= sqrd_chn_rd_en;
      tile_q_lane_read_q <= rot_q_rd_en;
      tile_r_lane_read_q <= rot_r_rd_en;
      tile_q_lane_part_q <= tile_q_lane_part;
      tile_r_lane_part_q <= tile_r_lane_part;
      if (rot_vec_rd_en) begin
        tile_vec_rd_half_q <= rot_vec_rd_half;
      end
      if (sqrd_chn_rd_en) begin
        tile_chn_rd_half_q <= sqrd_chn_rd_half;
      end
    end
  end

  // Lane selects by AND-OR over the one-hot parts
  always @(*) begin
    tile_q_rd_select = {MS_QH_READ_W{1'b0}};
    tile_r_rd_select = {MS_RREC8_W{1'b0}};
    for (word = 0; word < MS_QH_READ_PARTS; word = word + 1) begin
      for (select = 0; select < MS_DEC_PARTS; select = select + 1) begin
        if (tile_q_lane_part_q[MS_DEC_PARTS*word+select]) begin
          tile_q_rd_select[MS_QH_W*word+:MS_QH_W] = tile_q_rd_select[MS_QH_W*word+:MS_QH_W] |
                                                    tile_q_rd_word[MS_QH_W*select+:MS_QH_W];
        end
      end
    end
    for (word = 0; word < MS_RREC_PARTS; word = word + 1) begin
      for (select = 0; select < MS_DEC_PARTS; select = select + 1) begin
        if (tile_r_lane_part_q[MS_DEC_PARTS*word+select]) begin
          tile_r_rd_select[MS_RREC_W*word+:MS_RREC_W] =
              tile_r_rd_select[MS_RREC_W*word+:MS_RREC_W] |
              tile_r_rd_word[MS_RREC_W*select+:MS_RREC_W];
        end
      end
    end
  end

  assign tile_vec_rd_select = tile_vec_rd_word[tile_vec_rd_half_q*ROW_W+:ROW_W];
  assign tile_chn_rd_select = tile_chn_rd_word[tile_chn_rd_half_q*ROW_W+:ROW_W];

  always @(posedge clk) begin
    if (tile_vec_read_q) begin
      tile_vec_rd_data_q <= tile_vec_rd_select;
    end
    if (tile_chn_read_q) begin
      tile_chn_rd_data_q <= tile_chn_rd_select;
    end
  end

  generate
    for (lane = 0; lane < MS_QH_READ_PARTS; lane = lane + 1) begin : g_q_data
      always @(posedge clk) begin
        if (tile_q_lane_read_q[lane]) begin
          tile_q_rd_data_q[MS_QH_W*lane+:MS_QH_W] <= tile_q_rd_select[MS_QH_W*lane+:MS_QH_W];
        end
      end
    end

    for (lane = 0; lane < MS_RREC_PARTS; lane = lane + 1) begin : g_r_data
      always @(posedge clk) begin
        if (tile_r_lane_read_q[lane]) begin
          tile_r_rd_data_q[MS_RREC_W*lane+:MS_RREC_W] <= tile_r_rd_select[MS_RREC_W*lane+:MS_RREC_W];
        end
      end
    end
  endgenerate

  assign tile_vec_rd_data = tile_vec_rd_data_q;
  assign tile_chn_rd_data = tile_chn_rd_data_q;
  assign tile_q_rd_data   = tile_q_rd_data_q;
  assign tile_r_rd_data   = tile_r_rd_data_q;

endmodule
