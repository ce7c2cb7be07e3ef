// ============================================================================
// tb_ms_ram_macro.f : sources of the RAM macro wrapper testbench
// ============================================================================

+incdir+../../rtl/include

../../rtl/lib/ms_ram_1rw.v
../../rtl/lib/ms_ram_1r1w.v
../../rtl/lib/ms_ram_macro_read.v
../../rtl/lib/ms_ram_1rw_macro.v
../../rtl/lib/ms_ram_1r1w_macro.v
asap7_macros.v
tb_ms_ram_macro.sv
