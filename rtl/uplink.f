// ============================================================================
// uplink.f : source list of the uplink build
// ============================================================================

+incdir+include

// Primitives
lib/ms_rst_sync.v
lib/ms_skid.v
lib/ms_fifo.v
lib/ms_ram_1rw.v
lib/ms_ram_1r1w.v

// Units
ms_regs.v
ms_jobq_check.v
ms_jobq_cmpl.v
ms_jobq_ring.v
ms_jobq_tile.v
ms_jobq.v
ms_dma_arb.v
ms_dma_cmdq.v
ms_dma_rd.v
ms_dma_runs.v
ms_dma_rdq.v
ms_dma_rret.v
ms_dma_split.v
ms_dma_tags.v
ms_dma_wq.v
ms_dma_wr.v
ms_dma.v
ms_tile_own.v
ms_tile.v
ms_sqrd_array.v
ms_sqrd_comp.v
ms_sqrd_cordic.v
ms_sqrd_input.v
ms_sqrd_output.v
ms_sqrd_pivot.v
ms_sqrd_recip.v
ms_sqrd_tree.v
ms_sqrd.v
ms_rot_issue.v
ms_rot_mac.v
ms_rot_spill.v
ms_rot.v
ms_span_cancel.v
ms_span_delay.v
ms_span_digit.v
ms_span_half.v
ms_span_ranks.v
ms_span_level.v
ms_span_ring.v
ms_span_slicer.v
ms_span_taps.v
ms_span.v
ms_llr_apri.v
ms_llr_apri_unpack.v
ms_llr_apri_in.v
ms_llr_min16.v
ms_llr_metric.v
ms_llr_final.v
ms_llr.v
ms_pack_beat.v
ms_pack_buf.v
ms_pack_order.v
ms_pack_stream.v
ms_pack.v
ms_top.v

// Build top
ms_top_uplink.v
