// ============================================================================
// ms_tile_formal.sv : tile store handshake proof harness
// ============================================================================

module ms_tile_formal (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] dma_vec_wr_en,
    input logic         dma_vec_wr_half,
    input logic [ 63:0] dma_vec_wr_row,
    input logic [255:0] dma_vec_wr_data,
    input logic         dma_vec_fill_done,
    input logic [ 15:0] dma_vec_fill_info,
    input logic         rot_vec_rd_en,
    input logic         rot_vec_rd_half,
    input logic [ 63:0] rot_vec_rd_row,
    input logic         rot_vec_drain_done,
    input logic [  7:0] dma_chn_wr_en,
    input logic         dma_chn_wr_half,
    input logic [ 47:0] dma_chn_wr_row,
    input logic [255:0] dma_chn_wr_data,
    input logic         dma_chn_fill_done,
    input logic [ 15:0] dma_chn_fill_info,
    input logic         sqrd_chn_rd_en,
    input logic         sqrd_chn_rd_half,
    input logic [ 47:0] sqrd_chn_rd_row,
    input logic         sqrd_chn_drain_done,
    input logic         sqrd_q_wr_en,
    input logic [  1:0] sqrd_q_wr_part,
    input logic [  5:0] sqrd_q_wr_addr,
    input logic [255:0] sqrd_q_wr_data,
    input logic         sqrd_r_wr_en,
    input logic [  1:0] sqrd_r_wr_part,
    input logic [  3:0] sqrd_r_wr_addr,
    input logic [511:0] sqrd_r_wr_data,
    input logic         sqrd_dec_fill_done,
    input logic [ 15:0] sqrd_dec_fill_info,
    input logic         rot_q_rd_en,
    input logic [  1:0] rot_q_rd_part,
    input logic [  5:0] rot_q_rd_addr,
    input logic         rot_r_rd_en,
    input logic [  1:0] rot_r_rd_part,
    input logic [  3:0] rot_r_rd_addr,
    input logic         rot_dec_drain_done
);

  logic [255:0] tile_vec_rd_data;
  logic [255:0] tile_chn_rd_data;
  logic [255:0] tile_q_rd_data;
  logic [511:0] tile_r_rd_data;
  logic         tile_vec_fill_ready;
  logic         tile_vec_drain_valid;
  logic [ 15:0] tile_vec_drain_info;
  logic         tile_chn_fill_ready;
  logic         tile_chn_drain_valid;
  logic [ 15:0] tile_chn_drain_info;
  logic         tile_dec_fill_ready;
  logic         tile_dec_drain_valid;
  logic [ 15:0] tile_dec_drain_info;

  // RAMs are black boxes here, so only the handshakes are in the proof
  ms_tile u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .dma_vec_wr_en       (dma_vec_wr_en),
      .dma_vec_wr_half     (dma_vec_wr_half),
      .dma_vec_wr_row      (dma_vec_wr_row),
      .dma_vec_wr_data     (dma_vec_wr_data),
      .tile_vec_fill_ready (tile_vec_fill_ready),
      .dma_vec_fill_done   (dma_vec_fill_done),
      .dma_vec_fill_info   (dma_vec_fill_info),
      .rot_vec_rd_en       (rot_vec_rd_en),
      .rot_vec_rd_half     (rot_vec_rd_half),
      .rot_vec_rd_row      (rot_vec_rd_row),
      .tile_vec_rd_data    (tile_vec_rd_data),
      .tile_vec_drain_valid(tile_vec_drain_valid),
      .tile_vec_drain_info (tile_vec_drain_info),
      .rot_vec_drain_done  (rot_vec_drain_done),
      .dma_chn_wr_en       (dma_chn_wr_en),
      .dma_chn_wr_half     (dma_chn_wr_half),
      .dma_chn_wr_row      (dma_chn_wr_row),
      .dma_chn_wr_data     (dma_chn_wr_data),
      .tile_chn_fill_ready (tile_chn_fill_ready),
      .dma_chn_fill_done   (dma_chn_fill_done),
      .dma_chn_fill_info   (dma_chn_fill_info),
      .sqrd_chn_rd_en      (sqrd_chn_rd_en),
      .sqrd_chn_rd_half    (sqrd_chn_rd_half),
      .sqrd_chn_rd_row     (sqrd_chn_rd_row),
      .tile_chn_rd_data    (tile_chn_rd_data),
      .tile_chn_drain_valid(tile_chn_drain_valid),
      .tile_chn_drain_info (tile_chn_drain_info),
      .sqrd_chn_drain_done (sqrd_chn_drain_done),
      .sqrd_q_wr_en        (sqrd_q_wr_en),
      .sqrd_q_wr_part      (sqrd_q_wr_part),
      .sqrd_q_wr_addr      (sqrd_q_wr_addr),
      .sqrd_q_wr_data      (sqrd_q_wr_data),
      .sqrd_r_wr_en        (sqrd_r_wr_en),
      .sqrd_r_wr_part      (sqrd_r_wr_part),
      .sqrd_r_wr_addr      (sqrd_r_wr_addr),
      .sqrd_r_wr_data      (sqrd_r_wr_data),
      .tile_dec_fill_ready (tile_dec_fill_ready),
      .sqrd_dec_fill_done  (sqrd_dec_fill_done),
      .sqrd_dec_fill_info  (sqrd_dec_fill_info),
      .rot_q_rd_en         (rot_q_rd_en),
      .rot_q_rd_part       (rot_q_rd_part),
      .rot_q_rd_addr       (rot_q_rd_addr),
      .tile_q_rd_data      (tile_q_rd_data),
      .rot_r_rd_en         (rot_r_rd_en),
      .rot_r_rd_part       (rot_r_rd_part),
      .rot_r_rd_addr       (rot_r_rd_addr),
      .tile_r_rd_data      (tile_r_rd_data),
      .tile_dec_drain_valid(tile_dec_drain_valid),
      .tile_dec_drain_info (tile_dec_drain_info),
      .rot_dec_drain_done  (rot_dec_drain_done)
  );

  // --------------------------------------------------------------------------
  // Reset at the start
  // --------------------------------------------------------------------------
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  a_reset_first : assume property (@(posedge clk) started || !rst_n);

  // --------------------------------------------------------------------------
  // One shadow rotation per store
  // --------------------------------------------------------------------------
  logic [1:0] vec_fill;
  logic [1:0] vec_drain;
  logic [2:0] vec_held;
  logic [1:0] chn_fill;
  logic [1:0] chn_drain;
  logic [2:0] chn_held;
  logic [1:0] dec_fill;
  logic [1:0] dec_drain;
  logic [2:0] dec_held;

  ms_own_shadow #(
      .PARTS(2)
  ) u_vec (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_done   (dma_vec_fill_done),
      .fill_info   (dma_vec_fill_info),
      .fill_ready  (tile_vec_fill_ready),
      .drain_done  (rot_vec_drain_done),
      .drain_valid (tile_vec_drain_valid),
      .drain_info  (tile_vec_drain_info),
      .shadow_fill (vec_fill),
      .shadow_drain(vec_drain),
      .shadow_held (vec_held)
  );

  ms_own_shadow #(
      .PARTS(2)
  ) u_chn (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_done   (dma_chn_fill_done),
      .fill_info   (dma_chn_fill_info),
      .fill_ready  (tile_chn_fill_ready),
      .drain_done  (sqrd_chn_drain_done),
      .drain_valid (tile_chn_drain_valid),
      .drain_info  (tile_chn_drain_info),
      .shadow_fill (chn_fill),
      .shadow_drain(chn_drain),
      .shadow_held (chn_held)
  );

  ms_own_shadow #(
      .PARTS(3)
  ) u_dec (
      .clk         (clk),
      .rst_n       (rst_n),
      .fill_done   (sqrd_dec_fill_done),
      .fill_info   (sqrd_dec_fill_info),
      .fill_ready  (tile_dec_fill_ready),
      .drain_done  (rot_dec_drain_done),
      .drain_valid (tile_dec_drain_valid),
      .drain_info  (tile_dec_drain_info),
      .shadow_fill (dec_fill),
      .shadow_drain(dec_drain),
      .shadow_held (dec_held)
  );

  // --------------------------------------------------------------------------
  // Part counters inside the store
  // --------------------------------------------------------------------------
  a_vec_parts :
  assert property (@(posedge clk) !rst_n ||
      (u_dut.tile_vec_fill_part == vec_fill && u_dut.tile_vec_drain_part == vec_drain));

  a_chn_parts :
  assert property (@(posedge clk) !rst_n ||
      (u_dut.tile_chn_fill_part == chn_fill && u_dut.tile_chn_drain_part == chn_drain));

  a_dec_parts :
  assert property (@(posedge clk) !rst_n ||
      (u_dut.tile_dec_fill_part == dec_fill && u_dut.tile_dec_drain_part == dec_drain));

endmodule
