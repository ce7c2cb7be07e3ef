+incdir+../../rtl/include
../../rtl/lib/ms_fifo.v
../../rtl/lib/ms_skid.v
../../rtl/ms_rot_mac.v
../../rtl/lib/ms_ram_1r1w.v
../../rtl/ms_rot_spill.v
../../rtl/ms_rot_issue.v
../../rtl/ms_rot.v
../checkers/ms_fifo_checker.sv
../checkers/ms_rot_checker.sv
../checkers/ms_rot_spill_checker.sv
tb_ms_rot.sv
