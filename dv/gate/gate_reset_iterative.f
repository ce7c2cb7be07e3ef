// ============================================================================
// gate_reset_iterative.f : reset check of the iterative build
// ============================================================================

+define+MS_TB_ITERATIVE

tb_gate_reset.sv
