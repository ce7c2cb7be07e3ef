// ============================================================================
// tb_ms_sqrd.f : sources of the ms_sqrd unit testbench
// ============================================================================

+incdir+../../rtl/include

../../rtl/lib/ms_ram_1r1w.v
../../rtl/ms_sqrd_comp.v
../../rtl/ms_sqrd_cordic.v
../../rtl/ms_sqrd_recip.v
../../rtl/ms_sqrd_tree.v
../../rtl/ms_sqrd_input.v
../../rtl/ms_sqrd_array.v
../../rtl/ms_sqrd_pivot.v
../../rtl/ms_sqrd_output.v
../../rtl/ms_sqrd.v
../checkers/ms_sqrd_checker.sv
tb_ms_sqrd.sv
