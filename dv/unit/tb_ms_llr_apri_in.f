// ============================================================================
// tb_ms_llr_apri_in.f : sources of the a-priori input unit testbench
// ============================================================================

+incdir+../../rtl/include

../../rtl/lib/ms_fifo.v
../../rtl/lib/ms_ram_1r1w.v
../../rtl/ms_llr_apri_unpack.v
../../rtl/ms_llr_apri_in.v
../checkers/ms_fifo_checker.sv
../checkers/ms_llr_apri_in_checker.sv
tb_ms_llr_apri_in.sv
