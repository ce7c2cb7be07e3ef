# ============================================================================
# tile.sby : tile store handshake proof, RAM read data free
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --std 1800-2017 -I ms_defs --blackboxed-module ms_ram_1rw --blackboxed-module ms_ram_1r1w ms_ram_1rw.v ms_ram_1r1w.v ms_tile_own.v ms_tile.v ms_own_shadow.sv ms_own_run_shadow.sv ms_dec_shadow.sv ms_tile_formal.sv --top ms_tile_formal
cutpoint -blackbox
prep -top ms_tile_formal

[files]
ms_defs/ms_defs.vh ../rtl/include/ms_defs.vh
../rtl/lib/ms_ram_1rw.v
../rtl/lib/ms_ram_1r1w.v
../rtl/ms_tile_own.v
../rtl/ms_tile.v
ms_own_shadow.sv
ms_own_run_shadow.sv
ms_dec_shadow.sv
ms_tile_formal.sv
