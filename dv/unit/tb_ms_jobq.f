+incdir+../../rtl/include
../../rtl/ms_regs.v
../../rtl/ms_jobq.v
../../rtl/ms_jobq_check.v
../../rtl/ms_jobq_ring.v
../../rtl/ms_jobq_tile.v
../../rtl/ms_jobq_cmpl.v
../checkers/ms_regs_checker.sv
../checkers/ms_jobq_checker.sv
../checkers/ms_jobq_ring_checker.sv
tb_ms_jobq.sv
