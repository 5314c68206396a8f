Design review
=============

The microarchitecture was reviewed before any RTL was written by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported only faults they could show. Every finding below was fixed in the plan, and the fix is what the RTL implements. The last column names the test, assertion or run that covers the row, and says so plainly where that test does not exist yet.

=====  ======================================================================  ==============  ==============================================================  ===================================================================
row    failing case                                                            severity        fix                                                             covered by
=====  ======================================================================  ==============  ==============================================================  ===================================================================
R1     Default code, last layer, an information column with shift 5, group    data            The staging has 16 banks by information symbol index mod 16,     Bit-exact top-level tests at the default (``converge``, ``mixed``)
       18: the window covers words 18 and 0 of the column, both even, so a     corruption      read at one address per output beat.                            and at Z = 32, P = 8. The Z = 48, P = 16 and Z = 24, P = 8
       staging built as two word-parity banks takes two writes in one bank                                                                                     builds do not exist yet.
       in one cycle.
R2     Same window: the wrapped lanes need word 0 of the column, but           data            Bank address is column base + ((w / P) + (b < w mod P)) mod      Same tests as R1, and the brd_mem checker assertion that every
       "base + 1" points into the next block column.                           corruption      (Z/P).                                                          lane's address maps back to symbol (r + s) mod Z.
R3     Column 5 holds min1 of deviations 1 and 2, column 9 holds both min2.    wrong result    min2 columns are stored too (454 bits a row), and the pair      C model self-test on the check-node function. The brd_cnu unit
       For output column 9 the pair rule added min2 values from column 9                       rule uses first and second choices that never come from the     testbench with this case does not exist yet.
       itself.                                                                                 output's own column.
R4     With R even, the issue read and the retire write hit the same APP       data            R is odd and at most 61, checked at elaboration in brd_top.     brd_mem checker assertion that no sub-bank sees a read and a
       sub-bank on most cycles.                                                corruption      brd_sched checks the retire's sub-bank after every issue gap.   write in one cycle, on in every top-level test. The perf run does
                                                                                                                                                               not exist yet.
R5     A decision change updated all three checks of a symbol with one         wrong result    Each check gets its own coefficient, and the working array is   Unsatisfied counts of failed sectors bit-exact (``fail_limit``).
       coefficient, and a retry started from the first attempt's syndrome.                     reloaded at every attempt.                                      The retry test does not exist yet.
R6     Two deltas tie at the truncation boundary and were broken by            requirement     Ties go to the lower field element z XOR eta.                   C model self-test on the V2C function. The top-level corner case
       deviation index, but the requirement says field index.                  miss                                                                            does not exist yet.
R7     A write to OFFSET in iteration 4 changed the fill value mid-sector,     wrong result    brd_term samples the registers at sector start and sends each   Register writes during decoding and a retry with another offset
       and the retry never reached brd_vnu with its own offset.                                attempt's offset with the attempt start.                        do not exist yet as tests.
R8     A sector without tlast closed at 4,560 beats, then the next sector      requirement     A sector closes at N/2 beats and the next beat starts the next  Not yet tested at the top level.
       was dropped while waiting for a tlast.                                  miss            sector. No beat is dropped.
R9     Z = P = 8: the retire pointer still showed layer 2 of the previous      data            The retire pointer carries a layer sequence number across       brd_sched checker shadow-table assertion in every top-level test.
       iteration, which looked like "layer 0 finished", and layer 1 read       corruption      iterations and attempts.                                        The Z = 8 and Z = 16, P = 16 builds and the formal proof do not
       stale APP.                                                                                                                                              exist yet.
R10    Z = 8 gives K = 216, 13.5 beats. The top half of the last beat was      wrong result    ceil(K/16) beats, zero above K, and the changed count covers    The Z = 8 build does not exist yet.
       never written and counted parity symbols as changed.                                    the K information symbols only.
R11    With buffers held through output, a two and four iteration mix gave     target miss     The target is measured at exactly three iterations per sector,  The 200-sector perf run does not exist yet.
       2,060 cycles per iteration, and a busy-cycle metric would have hidden                   and the mixed figure is reported beside it (see R15).
       the idle time.
R12    At P = 8 each output beat needed two words from each of the 8           port conflict   The channel buffer has 16 banks by symbol index mod 16 at       Z = 32, P = 8 top-level tests with zero-iteration and decoded
       channel banks.                                                                          every P.                                                        sectors. Z = 32, P = 4 does not exist yet.
R13    One 9-bit add plus three compare-select levels takes about 2.3 ns at    timing          A stage holds one add and one compare-select, or three          ``make synth`` does not exist yet.
       the slow corner against 2.083 ns.                                                       compare-selects. R stays at or below 61.
R14    A 285 x 128-bit APP sub-bank plus a stored hard decision fitted no      area            The APP word has no stored hard decision and is 128 bits.       ``make synth`` macro count does not exist yet.
       macro well.
R15    Sectors alternating four and two iterations (three on average), input  target miss     A third channel buffer, with its own load syndrome array, so    The variable-iteration throughput run does not exist yet.
       always valid, output never held. With two channel buffers, one held                     one sector can load while one decodes and one is output.
       by the output and one decoding, the next sector cannot load, and the
       decoder idles for about 1,650 cycles every two sectors, which gives
       2.94 Gb/s against the 3.0 Gb/s required.
=====  ======================================================================  ==============  ==============================================================  ===================================================================

R15 came from a second reading of the plan against the requirements, after the RTL had started. It changes the channel memory from two buffers to three (NUM_CH_BUF in ``rtl/brd_pkg.sv``).
