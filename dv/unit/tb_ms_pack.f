+incdir+../../rtl/include
../../rtl/lib/ms_fifo.v
../../rtl/lib/ms_skid.v
../../rtl/lib/ms_ram_1r1w.v
../../rtl/ms_pack_order.v
../../rtl/ms_pack_buf.v
../../rtl/ms_pack_beat.v
../../rtl/ms_pack_stream.v
../../rtl/ms_pack.v
../checkers/ms_fifo_checker.sv
../checkers/ms_pack_checker.sv
tb_ms_pack.sv
