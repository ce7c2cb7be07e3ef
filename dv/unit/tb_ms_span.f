// ============================================================================
// tb_ms_span.f : sources of the ms_span unit testbench
// ============================================================================

+incdir+../../rtl/include

../../rtl/lib/ms_ram_1r1w.v
../../rtl/ms_span_slicer.v
../../rtl/ms_span_level.v
../../rtl/ms_span_digit.v
../../rtl/ms_span_delay.v
../../rtl/ms_span_taps.v
../../rtl/ms_span_ring.v
../../rtl/ms_span_cancel.v
../../rtl/ms_span_ranks.v
../../rtl/ms_span_half.v
../../rtl/ms_span.v
../checkers/ms_span_checker.sv
tb_ms_span.sv
