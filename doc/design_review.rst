==================================
muleshoe-lsd Design Review Record
==================================

1 Findings
==========

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second review of the plan added rows 11
to 14. The findings, their severity, the change made and the test or run that
covers each are listed in the following table. A covering test named as
planned has not been run yet, and section 2 says which.

===  =============================================  ========  ==========================================  ==============================
Row  Failing case                                   Severity  Fix or reason                               Covered by
===  =============================================  ========  ==========================================  ==============================
1    At the acceptance job the last decomposition   High      Channel read queue that runs ahead, channel  top_throughput
     of the next tile lands after its first vector            handover on its own reads, a decomposition
     is due, so the rate falls to 5 to 8 cycles               store of three parts, L in the budget
2    A completion wins the write channel ahead of   High      A second job-end copy travels through the    Iterative tests (not built)
     the last spill bursts, so a FENCE reload pass            spill queue, and the completion waits for
     reads unwritten records                                  both copies and every write response
3    An aborted ring keeps fetching, and jobs       High      The abort write stops grants in the same     top_abort
     posted after the abort run                               cycle, a fetch in flight lands as an
                                                              aborted job, abort done waits for all
4    A killed tile leaves its a-priori frame, and   High      A valid job owns one frame per RB on every   Iterative tests (not built)
     the next job uses it                                     stream it uses, and killed tiles consume or
                                                              emit their frames
5    Streams are not in codeword order across a     High as   No change. Codeword order across a job       Interface specification,
     job                                            raised    would need the job's LLRs on chip. The       section 9
                                                              stream order is specified instead
6    Runs and context blocks cross 4 KB pages       Medium    One splitter for every stream, at 16 beats   AXI model assertions,
                                                              and at every 4 KB boundary                   top_pages, tb_ms_dma
7    The a-posteriori value is clipped before the   Medium    Only the extrinsic value is clipped, and a   tb_ms_llr, model self-test
     a-priori value is subtracted                             bit without counter-hypothesis takes the
                                                              clip value before the subtraction
8    The noise never reaches ms_llr                 Medium    Every R record carries sigma^2 and           top_noise_per_rb
                                                              1/sigma^2
9    The reconstruction-error run lacks the         Medium    The model's decomposition can also rotate    Accuracy run
     sigma-row block of Q                                     the last N identity columns
10   The squared term of the correct leaf           Medium    The term is rounded into a distance format   Accuracy run, model check
     saturates the 20-bit distance                            with 10 fraction bits dropped
11   Stream frames carry no job identity, and the   High      APRIORI and STREAM_OUT are accepted on       top_stream_ring (planned)
     hardware picks the job order across rings                ring 0 only, others complete as INVALID
12   An early TLAST makes the input drop the next   High      An early TLAST ends the tile's frame at      Iterative tests (not built)
     good frame and misaligns later jobs                      once. Only a missing TLAST drops up to
                                                              the next TLAST
13   A stream job aborted before its first read     High      Such a job passes one killed tile per RB     Iterative tests (not built)
     sends one tile but owns a frame per RB
14   A descriptor fetch error halts the ring but    High      Younger fetched descriptors of the ring are  top_fetch_error
     younger prefetched jobs still run                        dropped, FETCH rewinds to the failed one
===  =============================================  ========  ==========================================  ==============================

2 Status of the Covering Tests
==============================

The status of every covering test is kept in the known-issues list of the
README.
