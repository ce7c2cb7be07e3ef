+incdir+../../../rtl/include
../../../rtl/lib/ms_fifo.v
../../../rtl/lib/ms_skid.v
../../../rtl/lib/ms_ram_1r1w.v
../../../rtl/ms_dma_split.v
../../../rtl/ms_dma_arb.v
../../../rtl/ms_dma_cmdq.v
../../../rtl/ms_dma_tags.v
../../../rtl/ms_dma_runs.v
../../../rtl/ms_dma_rdq.v
../../../rtl/ms_dma_rret.v
../../../rtl/ms_dma_rd.v
../../../rtl/ms_dma_wq.v
../../../rtl/ms_dma_wr.v
../../../rtl/ms_dma.v
../../checkers/ms_fifo_checker.sv
../../checkers/ms_dma_checker.sv
../tb_ms_dma.sv
