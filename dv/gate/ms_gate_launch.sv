// ============================================================================
// ms_gate_launch.sv : launch monitor scope of the netlist testbench
// ============================================================================

// Synthesis keeps no net for the vector launch of ms_rot, so the launch
// monitor of the top-level testbench sees none on a netlist. A sequence that
// counts launches then fails rather than passing.
module ms_gate_launch;

  wire rot_vec_valid = 1'b0;
  wire rot_vec_marker = 1'b0;

endmodule

bind tb ms_gate_launch u_gate_launch ();
