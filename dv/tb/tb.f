// ============================================================================
// tb.f : top-level testbench sources
// ============================================================================

+incdir+../../rtl/include
+incdir+../model
+incdir+.

ms_tb_cpu_if.sv
ms_tb_pkg.sv
ms_tb_axi_mem.sv
ms_tb_port_checker.sv
tb.sv
