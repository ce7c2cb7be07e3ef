# ============================================================================
# cmpl.sby : completion order proof
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --std 1800-2017 -I ms_defs ms_jobq_cmpl.v ms_cmpl_formal.sv --top ms_cmpl_formal
prep -top ms_cmpl_formal

[files]
ms_defs/ms_defs.vh ../rtl/include/ms_defs.vh
../rtl/ms_jobq_cmpl.v
ms_cmpl_formal.sv
