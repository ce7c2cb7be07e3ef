// ============================================================================
// tb_ms_llr.f : sources of the ms_llr unit testbench
// ============================================================================

+incdir+../../rtl/include
+incdir+../model

../../rtl/lib/ms_ram_1r1w.v
../../rtl/ms_llr_min16.v
../../rtl/ms_llr_apri.v
../../rtl/ms_llr_metric.v
../../rtl/ms_llr_final.v
../../rtl/ms_llr.v
../checkers/ms_llr_checker.sv
tb_ms_llr.sv
