# ============================================================================
# own.sby : tile store ownership proofs, halves, runs and parts
# ============================================================================

[tasks]
halves
runs
runs_cover
parts

[options]
~runs_cover: mode prove
parts: depth 2
runs_cover: mode cover
runs_cover: depth 12

[engines]
halves: abc pdr
runs: abc pdr
runs_cover: smtbmc bitwuzla
parts: smtbmc bitwuzla

[script]
halves: read_slang --std 1800-2017 -I ms_defs ms_tile_own.v ms_own_shadow.sv ms_own_formal.sv --top ms_own_formal -G PARTS=2
runs: read_slang --std 1800-2017 -I ms_defs ms_tile_own.v ms_own_run_shadow.sv ms_own_runs_formal.sv --top ms_own_runs_formal -G PARTS=2 -G RUNS=14
runs_cover: read_slang --std 1800-2017 -I ms_defs -D RUN_COVERS ms_tile_own.v ms_own_run_shadow.sv ms_own_runs_formal.sv --top ms_own_runs_formal -G PARTS=2 -G RUNS=14
parts: read_slang --std 1800-2017 -I ms_defs ms_tile_own.v ms_dec_shadow.sv ms_dec_formal.sv --top ms_dec_formal -G PARTS=12
halves: prep -top ms_own_formal
runs: prep -top ms_own_runs_formal
runs_cover: prep -top ms_own_runs_formal
parts: prep -top ms_dec_formal

[files]
ms_defs/ms_defs.vh ../rtl/include/ms_defs.vh
../rtl/ms_tile_own.v
ms_own_shadow.sv
ms_own_formal.sv
ms_own_run_shadow.sv
ms_own_runs_formal.sv
ms_dec_shadow.sv
ms_dec_formal.sv
