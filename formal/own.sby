# ============================================================================
# own.sby : tile part ownership proof at 2 and 3 parts
# ============================================================================

[tasks]
halves
parts

[options]
mode prove

[engines]
abc pdr

[script]
halves: read_slang --std 1800-2017 -I ms_defs ms_tile_own.v ms_own_shadow.sv ms_own_formal.sv --top ms_own_formal -G PARTS=2
parts: read_slang --std 1800-2017 -I ms_defs ms_tile_own.v ms_own_shadow.sv ms_own_formal.sv --top ms_own_formal -G PARTS=3
prep -top ms_own_formal

[files]
ms_defs/ms_defs.vh ../rtl/include/ms_defs.vh
../rtl/ms_tile_own.v
ms_own_shadow.sv
ms_own_formal.sv
