// ============================================================================
// ms_gate_launch.sv : launch monitor scope of the netlist testbench
// ============================================================================

// Synthesis keeps no net for the vector launch of ms_rot or the part
// handover of ms_sqrd, so the monitors of the top-level testbench see none
// on a netlist. A sequence that counts launches or parts then fails rather
// than passing.
module ms_gate_launch;

  `include "ms_defs.vh"

  wire                    rot_vec_valid = 1'b0;
  wire                    rot_vec_marker = 1'b0;
  wire [   MS_PASS_W-1:0] rot_vec_pass = {MS_PASS_W{1'b0}};
  wire                    rot_vec_pass_last = 1'b0;
  wire [  MS_TINFO_W-1:0] rot_vec_info = {MS_TINFO_W{1'b0}};
  wire [MS_VEC_IDX_W-1:0] rot_vec_index = {MS_VEC_IDX_W{1'b0}};
  wire                    sqrd_dec_fill_done = 1'b0;
  wire [  MS_TINFO_W-1:0] sqrd_dec_fill_info = {MS_TINFO_W{1'b0}};

endmodule

bind tb ms_gate_launch u_gate_launch ();
