# ============================================================================
# tile.sby : tile store handshake proof
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --std 1800-2017 -I ms_defs --blackboxed-module ms_ram_1rw ms_ram_1rw.v ms_tile_own.v ms_tile.v ms_own_shadow.sv ms_tile_formal.sv --top ms_tile_formal
prep -top ms_tile_formal

[files]
ms_defs/ms_defs.vh ../rtl/include/ms_defs.vh
../rtl/lib/ms_ram_1rw.v
../rtl/ms_tile_own.v
../rtl/ms_tile.v
ms_own_shadow.sv
ms_tile_formal.sv
