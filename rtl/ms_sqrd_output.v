// ============================================================================
// ms_sqrd_output.v : result buffer, R record assembly and store writes
// ============================================================================

module ms_sqrd_output #(
    parameter OFS_W  = 6,
    parameter RBUF_W = 768
) (
    clk,
    rst_n,
    ofs,
    end_slot,
    pivot_wr_en,
    pivot_wr_addr,
    pivot_wr_data,
    reload_wr_en,
    reload_wr_addr,
    reload_wr_data,
    ctx_kind,
    ctx_part_end,
    ctx_parts,
    ctx_row,
    ctx_info,
    ctx_n,
    ctx_m,
    ctx_perm,
    ctx_exp,
    ctx_sig2,
    ctx_noise,
    sqrd_q_wr_en,
    sqrd_q_wr_part,
    sqrd_q_wr_addr,
    sqrd_q_wr_data,
    sqrd_r_wr_en,
    sqrd_r_wr_part,
    sqrd_r_wr_addr,
    sqrd_r_wr_data,
    sqrd_dec_fill_done,
    sqrd_dec_fill_info
);

  `include "ms_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [OFS_W-1:0] ofs;
  input wire [MS_SQRD_SLOT_W-1:0] end_slot;
  input wire pivot_wr_en;
  input wire [MS_SQRD_RBUF_AW-1:0] pivot_wr_addr;
  input wire [RBUF_W-1:0] pivot_wr_data;
  input wire reload_wr_en;
  input wire [MS_SQRD_RBUF_AW-1:0] reload_wr_addr;
  input wire [MS_BANKS*MS_BANK_DW-1:0] reload_wr_data;
  input wire [MS_SQRD_KIND_W-1:0] ctx_kind;
  input wire ctx_part_end;
  input wire [MS_DEC_COUNT_W-1:0] ctx_parts;
  input wire [MS_SC_W-1:0] ctx_row;
  input wire [MS_TINFO_W-1:0] ctx_info;
  input wire [MS_D_N_W-1:0] ctx_n;
  input wire [MS_D_M_W:0] ctx_m;
  input wire [MS_SQRD_PERM_W-1:0] ctx_perm;
  input wire [MS_EXP_W-1:0] ctx_exp;
  input wire [MS_SIG2_W-1:0] ctx_sig2;
  input wire [MS_SQRD_NOISE_W-1:0] ctx_noise;
  output wire sqrd_q_wr_en;
  output wire [MS_PART_W-1:0] sqrd_q_wr_part;
  output wire [MS_QH_ADDR_W-1:0] sqrd_q_wr_addr;
  output wire [MS_QH_W-1:0] sqrd_q_wr_data;
  output wire sqrd_r_wr_en;
  output wire [MS_PART_W-1:0] sqrd_r_wr_part;
  output wire [MS_SC_W-1:0] sqrd_r_wr_addr;
  output wire [MS_RREC_W-1:0] sqrd_r_wr_data;
  output wire sqrd_dec_fill_done;
  output wire [MS_TINFO_W-1:0] sqrd_dec_fill_info;

  // --------------------------------------------------------------------------
  // Offsets within the interval
  // --------------------------------------------------------------------------
  // The last survivor of the subcarrier is written at offset 38 of the
  // interval before, so the rows are read from offset 0. Read e takes row
  // e mod 8 and the upper half of its Q^H row for e from 8.
  localparam [OFS_W-1:0] OFS_READ_FIRST = 0;
  localparam [OFS_W-1:0] OFS_READ_LAST = 15;
  localparam [OFS_W-1:0] OFS_ROW_FIRST = 1;
  localparam [OFS_W-1:0] OFS_ROW_LAST = 16;
  localparam [OFS_W-1:0] OFS_RECORD = 19;
  localparam [OFS_W-1:0] OFS_RECORD_LAST = 22;
  localparam [OFS_W-1:0] OFS_HANDOVER = 23;
  localparam READ_W = 4;

  localparam R_W = MS_R_W;
  localparam integer LAST_PART = MS_DEC_PARTS - 1;
  localparam ENTRY_W = 2 * R_W;
  localparam LAYERS = MS_MAX_LAYERS;
  localparam ROW_HALF_W = MS_BANKS * MS_BANK_DW;
  localparam integer HALVES = MS_RREC_W / ROW_HALF_W;
  localparam K_W = MS_SQRD_K_W;
  localparam FIELD_W = 3;
  localparam [MS_D_M_W:0] PART_PORTS = MS_PART_PORTS;
  localparam PERM4_W = 2;

  wire out_normal = (ctx_kind == MS_SQRD_NORMAL);
  wire out_reload = (ctx_kind == MS_SQRD_RELOAD);
  wire out_pass = (ctx_kind != MS_SQRD_BUBBLE);

  localparam [MS_TINFO_W-1:0] PART_LAST_FLAG = 1 << MS_TINFO_PART_LAST;

  reg                      out_r_en_q;
  reg                      out_done_q;
  reg [MS_DEC_COUNT_W-1:0] out_left_q;
  reg [     MS_PART_W-1:0] out_part_q;

  // Part j of the group that starts at the fill pointer
  function automatic [MS_PART_W-1:0] out_wr_part;
    input [MS_PART_W-1:0] base;
    input [1:0] offset;
    reg [MS_PART_W:0] sum;
    begin
      sum = {1'b0, base} + {{(MS_PART_W - 1) {1'b0}}, offset};
      out_wr_part = (sum > LAST_PART[MS_PART_W:0]) ? sum[MS_PART_W-1:0] - MS_DEC_PARTS[MS_PART_W-1:0] :
                                                      sum[MS_PART_W-1:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Result buffer
  // --------------------------------------------------------------------------
  // The pivot and the reload copy write at offsets that never meet, which
  // the checker asserts.
  wire                       out_rd_en;
  wire [            K_W-1:0] out_rd_k;
  wire [MS_SQRD_RBUF_AW-1:0] out_rd_addr;
  wire [         RBUF_W-1:0] out_rd_data;
  wire                       out_wr_en;
  wire [MS_SQRD_RBUF_AW-1:0] out_wr_addr;
  wire [         RBUF_W-1:0] out_wr_data;

  assign out_rd_en = (ofs <= OFS_READ_LAST);
  assign out_rd_k = ofs[K_W-1:0] - OFS_READ_FIRST[K_W-1:0];
  assign out_rd_addr = {end_slot, out_rd_k};

  assign out_wr_en = pivot_wr_en | reload_wr_en;
  assign out_wr_addr = pivot_wr_en ? pivot_wr_addr : reload_wr_addr;
  assign out_wr_data = pivot_wr_en ? pivot_wr_data :
                                     {{(RBUF_W - ROW_HALF_W) {1'b0}}, reload_wr_data};

  ms_ram_1r1w #(
      .DEPTH(MS_SQRD_RBUF_DEPTH),
      .WIDTH(RBUF_W)
  ) u_result (
      .clk  (clk),
      .re   (out_rd_en),
      .raddr(out_rd_addr),
      .rdata(out_rd_data),
      .we   (out_wr_en),
      .waddr(out_wr_addr),
      .wdata(out_wr_data)
  );

  // --------------------------------------------------------------------------
  // Rows of the record
  // --------------------------------------------------------------------------
  wire                    out_row;
  wire [      READ_W-1:0] out_row_e;
  wire [         K_W-1:0] out_row_k;
  wire                    out_row_upper;
  wire                    out_row_first;
  reg                     out_q_en_q;
  reg  [MS_QH_ADDR_W-1:0] out_q_addr_q;
  reg  [   MS_PART_W-1:0] out_q_part_q;
  reg  [  ROW_HALF_W-1:0] out_q_data_q;
  reg                     out_diag_valid_q;
  reg  [         K_W-1:0] out_diag_k_q;
  reg  [         R_W-1:0] out_diag_q;
  reg  [   MS_RREC_W-1:0] out_record_q;
  wire [     ENTRY_W-1:0] out_entry        [0:LAYERS-1];
  wire                    out_layer;

  assign out_row = (ofs >= OFS_ROW_FIRST) && (ofs <= OFS_ROW_LAST);
  assign out_row_e = ofs[READ_W-1:0] - OFS_ROW_FIRST[READ_W-1:0];
  assign out_row_k = out_row_e[K_W-1:0];
  assign out_row_upper = out_row_e[READ_W-1];
  assign out_row_first = out_row && !out_row_upper;
  assign out_layer = ({{(MS_D_N_W - K_W) {1'b0}}, out_row_k} < ctx_n) &&
                     (!out_row_upper || (ctx_m > PART_PORTS));

  genvar column;

  generate
    for (column = 0; column < LAYERS; column = column + 1) begin : g_entry
      assign out_entry[column] = out_rd_data[MS_SQRD_RENT_LSB+column*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q_en_q       <= 1'b0;
      out_diag_valid_q <= 1'b0;
    end else begin
      out_q_en_q       <= out_row && out_normal && out_layer;
      out_diag_valid_q <= out_row_first && out_normal && out_layer;
    end
  end

  always @(posedge clk) begin
    out_q_addr_q <= {ctx_row, out_row_k[1:0]};
    out_q_part_q <= out_wr_part(out_part_q, {out_row_k[2], out_row_upper});
    out_q_data_q <= out_row_upper ? out_rd_data[ROW_HALF_W+:ROW_HALF_W] : out_rd_data[ROW_HALF_W-1:0];
    out_diag_k_q <= out_row_k;
    out_diag_q <= out_entry[ctx_perm[K_W*out_row_k+:K_W]][R_W-1:0];
  end

  assign sqrd_q_wr_en   = out_q_en_q;
  assign sqrd_q_wr_addr = out_q_addr_q;
  assign sqrd_q_wr_data = out_q_data_q;

  // --------------------------------------------------------------------------
  // Reciprocals
  // --------------------------------------------------------------------------
  wire               out_recip_valid;
  wire [    K_W-1:0] out_recip_k;
  wire [    R_W-1:0] out_recip;
  wire [MS_LZ_W-1:0] out_lz;

  ms_sqrd_recip #(
      .TAG_W(K_W)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_diag_valid_q),
      .in_tag   (out_diag_k_q),
      .in_r     (out_diag_q),
      .out_valid(out_recip_valid),
      .out_tag  (out_recip_k),
      .out_recip(out_recip),
      .out_lz   (out_lz)
  );

  // --------------------------------------------------------------------------
  // Record
  // --------------------------------------------------------------------------
  // Off-diagonal entry (k, j) is row k's entry in column perm[j]. Its field
  // index runs 0 to 5 over (0,1) (0,2) (0,3) (1,2) (1,3) (2,3).
  reg [FIELD_W-1:0] out_field_base;

  always @(*) begin
    case (out_row_k)
      0:       out_field_base = 0;
      1:       out_field_base = 2;
      default: out_field_base = 3;
    endcase
  end

  always @(posedge clk) begin : b_record
    integer later;
    reg [FIELD_W-1:0] field;
    if (ofs == OFS_READ_FIRST) begin
      out_record_q <= {MS_RREC_W{1'b0}};
      if (out_normal) begin
        out_record_q[MS_RR_EXP_LSB+:MS_EXP_W]    <= ctx_exp;
        out_record_q[MS_RR_SIG2_LSB+:MS_SIG2_W]  <= ctx_sig2;
        out_record_q[MS_RR_NOISE_LSB+:MS_SQRD_NOISE_W] <= ctx_noise;
      end
    end
    if (out_row_first && out_reload && (out_row_k < HALVES[K_W-1:0])) begin
      out_record_q[out_row_k[0]*ROW_HALF_W+:ROW_HALF_W] <= out_rd_data[ROW_HALF_W-1:0];
    end
    if (out_row_first && out_normal && out_layer) begin
      out_record_q[MS_RR_DIAG_LSB+out_row_k*R_W+:R_W] <=
          out_entry[ctx_perm[K_W*out_row_k+:K_W]][R_W-1:0];
      out_record_q[MS_RR_PERM_LSB+out_row_k*PERM4_W+:PERM4_W] <= ctx_perm[K_W*out_row_k+:PERM4_W];
      for (later = 1; later < LAYERS; later = later + 1) begin
        if ((later[K_W-1:0] > out_row_k) && ({{(MS_D_N_W - K_W) {1'b0}}, later[K_W-1:0]} < ctx_n)) begin
          field = out_field_base + later[FIELD_W-1:0] - 1'b1;
          out_record_q[MS_RR_OFF_LSB+field*ENTRY_W+:ENTRY_W] <= out_entry[ctx_perm[K_W*later+:K_W]];
        end
      end
    end
    if (out_recip_valid) begin
      out_record_q[MS_RR_RECIP_LSB+out_recip_k*R_W+:R_W] <= out_recip;
      out_record_q[MS_RR_LZ_LSB+out_recip_k*MS_LZ_W+:MS_LZ_W] <= out_lz;
    end
  end

  // --------------------------------------------------------------------------
  // 8-layer record
  // --------------------------------------------------------------------------
  // Entry (k, j) of the 28 off-diagonal entries sits at field base(k) +
  // j - k - 1, row by row.
  localparam FIELD8_W = 5;

  reg  [MS_RREC8_W-1:0] out_record8_q;
  reg  [  FIELD8_W-1:0] out_field8_base;
  wire                  out_eight;

  assign out_eight = (ctx_n > MS_PART_LAYERS[MS_D_N_W-1:0]);

  always @(*) begin
    case (out_row_k)
      3'd0:    out_field8_base = 5'd0;
      3'd1:    out_field8_base = 5'd7;
      3'd2:    out_field8_base = 5'd13;
      3'd3:    out_field8_base = 5'd18;
      3'd4:    out_field8_base = 5'd22;
      3'd5:    out_field8_base = 5'd25;
      default: out_field8_base = 5'd27;
    endcase
  end

  always @(posedge clk) begin : b_record8
    integer later;
    reg [FIELD8_W-1:0] field;
    if (ofs == OFS_READ_FIRST) begin
      out_record8_q <= {MS_RREC8_W{1'b0}};
      if (out_normal) begin
        out_record8_q[MS_RR8_EXP_LSB+:MS_EXP_W]          <= ctx_exp;
        out_record8_q[MS_RR8_SIG2_LSB+:MS_SIG2_W]        <= ctx_sig2;
        out_record8_q[MS_RR8_NOISE_LSB+:MS_SQRD_NOISE_W] <= ctx_noise;
      end
    end
    if (out_row_first && out_reload) begin
      out_record8_q[out_row_k*ROW_HALF_W+:ROW_HALF_W] <= out_rd_data[ROW_HALF_W-1:0];
    end
    if (out_row_first && out_normal && out_layer) begin
      out_record8_q[MS_RR8_DIAG_LSB+out_row_k*R_W+:R_W] <=
          out_entry[ctx_perm[K_W*out_row_k+:K_W]][R_W-1:0];
      out_record8_q[MS_RR8_PERM_LSB+out_row_k*K_W+:K_W] <= ctx_perm[K_W*out_row_k+:K_W];
      for (later = 1; later < LAYERS; later = later + 1) begin
        if ((later[K_W-1:0] > out_row_k) &&
            ({{(MS_D_N_W - K_W) {1'b0}}, later[K_W-1:0]} < ctx_n)) begin
          field = out_field8_base + later[FIELD8_W-1:0] - {2'b00, out_row_k} - 1'b1;
          out_record8_q[MS_RR8_OFF_LSB+field*ENTRY_W+:ENTRY_W] <= out_entry[ctx_perm[K_W*later+:K_W]];
        end
      end
    end
    if (out_recip_valid) begin
      out_record8_q[MS_RR8_RECIP_LSB+out_recip_k*R_W+:R_W] <= out_recip;
      out_record8_q[MS_RR8_LZ_LSB+out_recip_k*MS_LZ_W+:MS_LZ_W] <= out_lz;
    end
  end

  // --------------------------------------------------------------------------
  // Record write and handover
  // --------------------------------------------------------------------------
  // A part group ends with one fill_done per part in part order, and only
  // the last of them may carry PART_LAST.
  reg [   MS_SC_W-1:0] out_r_addr_q;
  reg [ MS_RREC_W-1:0] out_r_data_q;
  reg [ MS_PART_W-1:0] out_r_part_q;
  reg [MS_TINFO_W-1:0] out_info_q;
  reg [MS_TINFO_W-1:0] out_group_info_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_r_en_q <= 1'b0;
      out_done_q <= 1'b0;
      out_left_q <= {MS_DEC_COUNT_W{1'b0}};
      out_part_q <= {MS_PART_W{1'b0}};
    end else begin
      out_r_en_q <= (out_normal || out_reload) &&
                    ((ofs == OFS_RECORD) || (out_eight && (ofs > OFS_RECORD) && (ofs <= OFS_RECORD_LAST)));
      out_done_q <= (out_left_q != {MS_DEC_COUNT_W{1'b0}});
      if ((ofs == OFS_HANDOVER) && out_pass && ctx_part_end) begin
        out_left_q <= ctx_parts;
      end else if (out_left_q != {MS_DEC_COUNT_W{1'b0}}) begin
        out_left_q <= out_left_q - 1'b1;
      end
      if (out_done_q) begin
        out_part_q <= out_wr_part(out_part_q, 2'd1);
      end
    end
  end

  // A record of 8 layers goes out as four words of 512 bits, word j to part
  // j of the tile
  wire [1:0] out_r_word = ofs[1:0] - OFS_RECORD[1:0];

  always @(posedge clk) begin
    out_r_addr_q <= ctx_row;
    out_r_part_q <= out_wr_part(out_part_q, out_r_word);
    out_r_data_q <= !out_eight ? out_record_q : out_record8_q[out_r_word*MS_RREC_W+:MS_RREC_W];
    if ((ofs == OFS_HANDOVER) && out_pass && ctx_part_end) begin
      out_group_info_q <= ctx_info;
    end
    out_info_q <= (out_left_q == 3'd1) ? out_group_info_q : out_group_info_q & ~PART_LAST_FLAG;
  end

  assign sqrd_r_wr_en       = out_r_en_q;
  assign sqrd_r_wr_addr     = out_r_addr_q;
  assign sqrd_r_wr_data     = out_r_data_q;
  assign sqrd_q_wr_part     = out_q_part_q;
  assign sqrd_r_wr_part     = out_r_part_q;
  assign sqrd_dec_fill_done = out_done_q;
  assign sqrd_dec_fill_info = out_info_q;

endmodule
