// ============================================================================
// tb_axi_mem.f : AXI memory model self-test sources
// ============================================================================

+incdir+../../rtl/include
+incdir+../model
+incdir+.

ms_tb_cpu_if.sv
ms_tb_pkg.sv
ms_tb_axi_mem.sv
tb_axi_mem.sv
