+incdir+../../rtl/include
../../rtl/lib/ms_ram_1rw.v
../../rtl/lib/ms_ram_1r1w.v
../../rtl/ms_tile_own.v
../../rtl/ms_tile.v
../checkers/ms_tile_checker.sv
tb_ms_tile.sv
