// ============================================================================
// gate_tb.f : testbench additions for a netlist
// ============================================================================

+define+TB_LAUNCH_SCOPE=tb.u_gate_launch

../unit/asap7_macros.v
ms_gate_launch.sv
