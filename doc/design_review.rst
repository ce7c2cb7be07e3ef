==================================
muleshoe-lsd Design Review Record
==================================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second review of the plan added rows 11
to 14, the review of the layer-permutation mode added rows 15 to 18, and the
review of eight layers over sixteen ports added rows 19 to 22. The findings,
their severity, the change made and the test or run that covers each are
listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - Row
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - 1
     - At the acceptance job the last decomposition of the next tile lands after its first vector is due, so the rate falls to 5 to 8 cycles per vector.
     - High
     - A channel read queue that runs ahead, channel handover on its own reads, a decomposition store of three parts and L in the budget.
     - top_throughput (4.000 cycles per vector), sqrd_unit (L = 739, and 1,411 above 4 layers)
   * - 2
     - A completion wins the write channel ahead of the last spill bursts, so a FENCE reload pass reads unwritten records.
     - High
     - A second job-end copy travels through the spill queue, and the completion waits for both copies and every write response.
     - iter_spill_reload (SPILL pass with the write channel held at its end, then a FENCE RELOAD pass), dma_iterative and rot_iterative for the two copies
   * - 3
     - An aborted ring keeps fetching, and jobs posted after the abort run.
     - High
     - The abort write stops grants in the same cycle, a fetch in flight lands as an aborted job, and abort done waits for all of them.
     - top_abort, jobq_uplink
   * - 4
     - A killed tile leaves its a-priori frame, and the next job uses it.
     - High
     - A valid job owns one frame per RB on every stream it uses, and killed tiles consume or emit their frames.
     - iter_frames_killed (frame counts on both streams after a read error and an abort), llr_apri_in, pack_iterative
   * - 5
     - Streams are not in codeword order across a job.
     - High as raised
     - No change. Codeword order across a job would need the job's LLRs on chip, so the stream order is specified instead.
     - Interface specification, section 9
   * - 6
     - Runs and context blocks cross 4 KB pages.
     - Medium
     - One splitter for every stream, at 16 beats and at every 4 KB boundary.
     - AXI model assertions, top_pages, dma_uplink
   * - 7
     - The a-posteriori value is clipped before the a-priori value is subtracted.
     - Medium
     - Only the extrinsic value is clipped, and a bit without counter-hypothesis takes the clip value before the subtraction.
     - llr_iterative (large a-priori values against the model)
   * - 8
     - The noise never reaches ms_llr.
     - Medium
     - Every R record carries sigma^2 and 1/sigma^2.
     - top_noise_per_rb
   * - 9
     - The reconstruction-error run lacks the sigma-row block of Q.
     - Medium
     - The model's decomposition can also rotate the last N identity columns.
     - Accuracy run (verification document, section 5.2)
   * - 10
     - The squared term of the correct leaf saturates the 20-bit distance.
     - Medium
     - The term is rounded into a distance format with 10 fraction bits dropped, and y' is 20 bits wide.
     - Accuracy run, transmitted-leaf check
   * - 11
     - Stream frames carry no job identity, and the hardware picks the job order across rings.
     - High
     - APRIORI and STREAM_OUT are accepted on ring 0 only, and such jobs on other rings complete as INVALID.
     - iter_stream_ring, jobq_iterative
   * - 12
     - An early TLAST makes the input drop the next good frame and misaligns later jobs.
     - High
     - An early TLAST ends the tile's frame at once. Only a missing TLAST drops beats up to the next TLAST.
     - iter_tlast_early (an early and a missing TLAST, each followed by a bit-exact job), llr_apri_in
   * - 13
     - A stream job aborted before its first read sends one tile but owns a frame per RB.
     - High
     - Such a job passes one killed tile per RB, and its completion waits until its a-priori frames have been taken.
     - iter_frames_killed, jobq_iterative
   * - 14
     - A descriptor fetch error halts the ring but younger prefetched jobs still run.
     - High
     - Younger fetched descriptors of the ring are dropped, and FETCH rewinds to the failed one.
     - top_fetch_error
   * - 15
     - A PERMUTE N = 4 tile that ms_sqrd has taken is killed by a read error or an abort before ms_rot takes it. ms_sqrd fills four parts, ms_rot frees one, and after two such events no tile can get four parts, so the block hangs.
     - High
     - ms_sqrd fixes a tile's part count when it takes the channel half and marks the last part. The decomposition store shows and frees a tile's parts up to the mark, whatever the kill bit.
     - top_permute_kill (read error and abort in that window, each followed by a PERMUTE and a normal job), sqrd_unit (kills after the take keep N parts), tile_random, the ownership proof with tiles of several parts
   * - 16
     - A-priori input advanced on every pass, so pass 1 of vector 167 takes its word from the next tile's frame and the frame end fires twice per tile.
     - Medium
     - Every launch carries its pass index and a last-pass mark. The input reads the vector's word on every pass and advances only on the last pass or a marker.
     - iter_permute_streams (PERMUTE with APRIORI and STREAM_OUT at N = 2 and 4, decoder stalls), llr_apri_in
   * - 17
     - With the three-tile limit, the first PERMUTE N = 4 tile behind a normal job finishes its decompositions about 1,474 cycles after the last normal tile, and the search idles.
     - Low
     - ms_sqrd admits parts against the nine parts alone, so a normal job lets it run ahead. The cost behind a short job is stated in the budget.
     - top_permute_switch (idle cycles at the switch reported), top_permute_rate_n4, sqrd_unit
   * - 18
     - A second pass of a PERMUTE job cannot reload its context, whose N decompositions per subcarrier do not fit the stores that a reload fills.
     - Low
     - No change. PERMUTE with SPILL or RELOAD is INVALID, and the interface specification states the limitation and its reason.
     - iter_permute_valid, jobq_iterative, jobq_uplink
   * - 19
     - N = 4, M = 16, 256-QAM, 24 RBs and 200-cycle reads. A vector half handed over whole needs its 336 beats and the channel reads of the tile within 472 cycles, 88 to 95 % of the read channel, so random latency misses the 4-cycle rate at each tile switch.
     - High
     - The vector store is handed over run by run, with each of the 14 symbol runs of a half owned on its own. ms_rot launches symbol t once run t is handed over, the half is free again only when it is drained and every run handed over, and vector reads go ahead of channel reads. The read engine takes the next tile once every read of the current one is issued, so the reads of two tiles, one in each half, can be in flight, because waiting for the last run of the tile before left almost no room for a read latency above 200 cycles.
     - top_reverse_fill, iter_reverse_fill, top_late_run_error, tile_random, tile_long, dma_iterative, rot_unit, the run ownership proof with a kill during the fill. dma_uplink and dma_iterative measure the vector fill at M = 16 with 200-cycle reads (no run late, least lead 216 cycles), and dma_latency with 300-cycle reads. At the top level, top_throughput_wide (4.000 cycles per vector and no launch interval above 4 under 200 to 250 cycles of random read latency with reordering), top_reverse_fill_wide, top_late_run_error_wide and iter_spill_rate_m16 (4.000 cycles per vector in the SPILL and RELOAD passes at M = 16).
   * - 20
     - SPILL at N = 8, M = 16 writes about 10 bytes a cycle with the R records in a burst at the tile start, so a spill queue sized in release 1.1 beats stalls launches, and the context of a tile outgrows the release 1.1 stride.
     - Low
     - The budget states the burst. The interface specification fixes the record sizes by N and the tile stride. The spill buffer of ms_rot keeps records at the 8-layer size and holds 32 y' records, 16 R records and 16 queue entries, so that it never holds back an issue at either interval while the spill queue is ready. The spill queue of ms_dma keeps its 32 beats and 8 bursts, which pass an 8-layer spill stream at one stall per burst at most.
     - rot_iterative (SPILL tiles of N = 8, M = 16 and of N = 4, M = 16 at full rate with no interval above the tile's, spill entries of both formats at their addresses, reload of 16-word y' records bit-exact), dma_iterative (the 8-layer spill stream through the spill queue, reload of both record sizes at their strides). At the top level, iter_spill_rate_n8 (8.000 cycles per vector in the SPILL and RELOAD passes at N = 8, M = 16, every 13,824-byte context tile equal to the model's, reload bit-exact) in make test and iter_spill_rate_n8_long at 24 RBs in make regress.
   * - 21
     - A long N = 8 job followed by PERMUTE N = 4. The 4-part tiles hold all twelve parts, so the first PERMUTE tile finishes its decompositions about 130 cycles after the last N = 8 tile's search.
     - Low
     - The interface specification (section 8.5) states the cost at this switch, and the promise of the layer-permutation mode is limited to normal jobs of N <= 4 ahead of it. The estimate of about 130 cycles did not hold: the decomposition latency grew to 739 cycles, and a decomposition of up to 4 layers waits once for the output of the last 8-layer one, so the first PERMUTE launch comes 769 cycles after the last joined one behind 6 RBs of N = 8. ms_sqrd also kept a pace of 64 cycles per decomposition after 8-layer work until its lane turn was made to pass on in idle intervals.
     - top_switch_n8 (N = 8, N = 4, N = 8, PERMUTE N = 4 back to back, bit-exact, idle cycles at every switch reported, the plan's bound of 150 cycles checked and missed, a known issue), top_switch_n8_long in make regress, top_mix_n8 (every split launch 39 cycles after a joined one), top_rate_after_n8 (a 12-RB job of N = 4 behind an N = 8 job at 4.000 cycles per vector after its first tile), sqrd_unit (48.00 and 96.00 cycles per decomposition across changes between 8 layers and 4 and into PERMUTE).
   * - 22
     - M cannot take bit 8 as its fifth bit, because MOD sits there, and a driver that set reserved bits in release 1.1 would turn N = 4 into N = 12.
     - Low
     - N takes word 1 bits 3:0, M keeps bits 7:4 with bit 10 as its fifth bit, and SPAN[8] to SPAN[15] take words 14 and 15. The interface specification says reserved bits are written as zero and names the bits that changed meaning.
     - top_validity, iter_validity (N of 9 to 15 and of 5 to 8, M of 17 to 31, M above 16 with bits 7:4 below N, M below N, PERMUTE above 8 ports, M of 9 to 16 judged by the limits of the build, release 1.1 descriptors replayed), jobq_uplink, jobq_iterative
