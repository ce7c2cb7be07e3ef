// ============================================================================
// tb_decoder.f : decoder model self-test sources
// ============================================================================

+incdir+../../rtl/include
+incdir+../model
+incdir+.

ms_tb_cpu_if.sv
ms_tb_pkg.sv
ms_tb_decoder.sv
tb_decoder.sv
