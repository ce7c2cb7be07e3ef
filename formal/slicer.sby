# ============================================================================
# slicer.sby : slicer rank order proof
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --std 1800-2017 -I ms_defs ms_span_slicer.v ms_slicer_formal.sv --top ms_slicer_formal
prep -top ms_slicer_formal

[files]
ms_defs/ms_defs.vh ../rtl/include/ms_defs.vh
../rtl/ms_span_slicer.v
ms_slicer_formal.sv
