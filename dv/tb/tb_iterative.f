// ============================================================================
// tb_iterative.f : top-level testbench sources, iterative build
// ============================================================================

+define+MS_TB_ITERATIVE

-F tb.f
ms_tb_decoder.sv
