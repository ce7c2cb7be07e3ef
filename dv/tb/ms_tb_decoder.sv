// ============================================================================
// ms_tb_decoder.sv : behavioral decoder on the two LLR streams
// ============================================================================

module ms_tb_decoder (
    input  logic        clk,
    input  logic        rst_n,
    output logic        apri_tvalid,
    input  logic        apri_tready,
    output logic [63:0] apri_tdata,
    output logic        apri_tlast,
    input  logic        extr_tvalid,
    output logic        extr_tready,
    input  logic [63:0] extr_tdata,
    input  logic        extr_tlast
);

  import ms_tb_pkg::*;

  ms_tb_frames     frames;

  // Stall settings, in percent of cycles with TVALID or TREADY offered
  int              apri_valid_percent;
  int              extr_ready_percent;
  bit              extr_held;

  // While skip_reset is set, a reset of the block leaves the decoder running
  bit              skip_reset;
  wire             decoder_rst_n = rst_n || skip_reset;

  // The first cycle after a reset offers a beat and takes one
  bit              first_after_reset;
  bit              apri_offered_at_release;
  bit              extr_ready_at_release;

  initial begin
    if (!$value$plusargs("apri_valid=%d", apri_valid_percent)) apri_valid_percent = 70;
    if (!$value$plusargs("extr_ready=%d", extr_ready_percent)) extr_ready_percent = 70;
    extr_held               = 1'b0;
    skip_reset              = 1'b0;
    first_after_reset       = 1'b0;
    apri_offered_at_release = 1'b0;
    extr_ready_at_release   = 1'b0;
    apri_tvalid             = 1'b0;
    apri_tdata              = '0;
    apri_tlast              = 1'b0;
    extr_tready             = 1'b0;
  end

  function automatic bit chance(int percent);
    return percent >= 100 || int'($urandom_range(99)) < percent;
  endfunction

  // --------------------------------------------------------------------------
  // Both streams
  // --------------------------------------------------------------------------
  // The decoder is reset with the block, so a beat it offered is withdrawn
  always @(posedge clk or negedge decoder_rst_n) begin
    if (!decoder_rst_n) begin
      apri_tvalid <= 1'b0;
      apri_tlast  <= 1'b0;
      extr_tready <= 1'b0;
      first_after_reset       = 1'b1;
      apri_offered_at_release = 1'b0;
      extr_ready_at_release   = 1'b0;
    end else begin
      // A-priori beat taken, next one offered
      if (apri_tvalid && apri_tready) begin
        if (frames != null) begin
          frames.take_apri({apri_tlast, apri_tdata});
          void'(frames.apri_plan.pop_front());
        end
        apri_tvalid <= 1'b0;
      end
      if (!(apri_tvalid && !apri_tready) && frames != null) begin
        if (frames.apri_plan.size() != 0
            && (first_after_reset || chance(apri_valid_percent))) begin
          apri_tvalid <= 1'b1;
          {apri_tlast, apri_tdata} <= frames.apri_plan[0];
          if (first_after_reset) apri_offered_at_release = 1'b1;
        end else begin
          apri_tvalid <= 1'b0;
        end
      end

      // Extrinsic beat taken
      if (extr_tvalid && extr_tready) begin
        if (frames != null) frames.take_extr({extr_tlast, extr_tdata});
      end
      extr_tready <= !extr_held && (first_after_reset || chance(extr_ready_percent));
      if (first_after_reset) extr_ready_at_release = !extr_held;
      first_after_reset = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Stream rules on the block's side
  // --------------------------------------------------------------------------
  a_extr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    extr_tvalid && !extr_tready |=> extr_tvalid && $stable(extr_tdata) && $stable(extr_tlast))
  else tb_fail("extrinsic beat changed or withdrawn before it was taken");

  a_extr_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown(extr_tvalid) && !$isunknown(apri_tready)
      && (!extr_tvalid || !$isunknown({extr_tlast, extr_tdata})))
  else tb_fail("stream handshake or extrinsic beat unknown out of reset");

endmodule
