Design review
=============

The microarchitecture was reviewed before any RTL was written by reviewers who had only the requirements and the plan. They worked concrete cases through it and reported only faults they could show. Every finding below was fixed in the plan, and the fix is what the RTL implements. The last column names the test, assertion or run that covers the row. :doc:`verification` lists the same rows beside the corner cases of the requirements.

=====  ==========================================================  ==============  ==============================================  ==================================================
row    failing case                                                severity        fix                                             covered by
=====  ==========================================================  ==============  ==============================================  ==================================================
R1     Default code, last layer, an information column with shift  data            The staging has 16 banks by information symbol  Bit-exact top-level tests at the default and at
       5, group 18: the window covers words 18 and 0 of the        corruption      index mod 16, read at one address per output    z48_p16 and z24_p8 (``mixed``, ``random``).
       column, both even, so a staging built as two word-parity                    beat.
       banks takes two writes in one bank in one cycle.
R2     Same window: the wrapped lanes need word 0 of the column,   data            Bank address is column base + ((w / P) + (b <   The runs of R1, and the brd_mem checker assertion
       but "base + 1" points into the next block column.           corruption      w mod P)) mod (Z/P).                            that every lane's address maps back to symbol (r +
                                                                                                                                   s) mod Z.
R3     Column 5 holds min1 of deviations 1 and 2, column 9 holds   wrong result    min2 columns are stored too (454 bits a row),   Case R3 of the brd_cnu unit testbench and of the C
       both min2. For output column 9 the pair rule added min2                     and the pair rule uses first and second         model self-tests, and every decoded sector of the
       values from column 9 itself.                                                choices that never come from the output's own   top-level tests, and the cnu_gen proof of
                                                                                   column.                                         :doc:`formal`.
R4     With R even, the issue read and the retire write hit the    data            R is odd and at most 61 (57 at the default),    brd_mem checker assertion that no sub-bank sees a
       same APP sub-bank on most cycles.                           corruption      checked at elaboration in brd_top. brd_sched    read and a write in one cycle, on in every test,
                                                                                   checks the retire's sub-bank after every issue  and ``perf_fixed`` at 1,789 cycles per iteration.
                                                                                   gap.                                            No test looks for a retire stall directly.
                                                                                                                                   The unbounded sched_hazard proof of :doc:`formal`.
R5     A decision change updated all three checks of a symbol      wrong result    Each check gets its own coefficient, and the    Unsatisfied counts of failed sectors in
       with one coefficient, and a retry started from the first                    working array is reloaded at every attempt.     ``fail_limit``, ``no_converge`` and
       attempt's syndrome.                                                                                                         ``reg_decode``, and retries that converge in
                                                                                                                                   ``retry`` and ``retry_offset``.
R6     Two deltas tie at the truncation boundary and were broken   requirement     Ties go to the lower field element z XOR eta.   ``corners`` (tie sector), tie sectors of
       by deviation index, but the requirement says field index.   miss                                                            ``random``, the boundary case of the brd_vnu unit
                                                                                                                                   testbench, the C model self-test, and the
                                                                                                                                   vnu_order proof of :doc:`formal`.
R7     A write to OFFSET in iteration 4 changed the fill value     wrong result    brd_term samples the registers when it takes a  ``reg_decode``, ``reg_update`` and
       mid-sector, and the retry never reached brd_vnu with its                    sector up and sends each attempt's offset with  ``retry_offset``.
       own offset.                                                                 the attempt start.
R8     A sector without tlast closed at 4,560 beats, then the      requirement     A sector closes at N/2 beats and the next beat  ``framing`` at the default, z32_p8 and z8_p8, and
       next sector was dropped while waiting for a tlast.          miss            starts the next sector. No beat is dropped.     framing errors in ``random``.
R9     Z = P = 8: the retire pointer still showed layer 2 of the   data            The retire pointer carries a layer sequence     The brd_sched checker shadow-table assertion in
       previous iteration, which looked like "layer 0 finished",   corruption      number across iterations and attempts.          every test, ``mixed`` and ``random`` at z16_p16,
       and layer 1 read stale APP.                                                                                                 z8_p8 and z4_p2_c4, and the unbounded sched_hazard
                                                                                                                                   proof of :doc:`formal` over every iteration,
                                                                                                                                   attempt and sector.
R10    Z = 8 gives K = 216, 13.5 beats. The top half of the last   wrong result    ceil(K/16) beats, zero above K, and the         z8_p8 (``framing``, ``allzero_sat``, ``mixed``,
       beat was never written and counted parity symbols as                        changed count covers the K information symbols  ``random``), z8_p4 and z4_p2_c4.
       changed.                                                                    only.
R11    With buffers held through output, a two and four iteration  target miss     The target is measured at exactly three         ``perf_fixed`` and ``perf_mixed`` in ``make
       mix gave 2,060 cycles per iteration, and a busy-cycle                       iterations per sector, and the mixed figure is  perf``, and a 12-sector ``perf_fixed`` in the test
       metric would have hidden the idle time.                                     reported beside it (see R15).                   list.
R12    At P = 8 each output beat needed two words from each of     port conflict   The channel buffer has 16 banks by symbol       ``zero_syndrome``, ``mixed`` and ``random`` at
       the 8 channel banks.                                                        index mod 16 at every P.                        z32_p8, and ``mixed`` and ``random`` at z32_p4 and
                                                                                                                                   z8_p4.
R13    One 9-bit add plus three compare-select levels takes about  timing          A stage holds one add and one compare-select,   ``make synth`` at the default size, which meets
       2.3 ns at the slow corner against 2.083 ns.                                 or three compare-selects. R stays at or below   480 MHz before repair (see :doc:`synthesis`).
                                                                                   61.
R14    A 285 x 128-bit APP sub-bank plus a stored hard decision    area            The APP word has no stored hard decision and    ``make synth`` macro count (two fakeram7_256x256
       fitted no macro well.                                                       is 128 bits.                                    per APP sub-bank, 64 in all).
R15    Sectors alternating four and two iterations (three on       target miss     A third channel buffer, with its own load       ``perf_alternating``: 200 sectors in ``make perf``
       average), input always valid, output never held. With two                   syndrome array, so one sector can load while    (3.26 Gb/s) and 13 in the test list, both failing
       channel buffers, one held by the output and one decoding,                   one decodes and one is output.                  below 3.0 Gb/s.
       the next sector cannot load, the decoder idles for about
       1,650 cycles every two sectors, and the block gives 2.94
       Gb/s against the 3.0 Gb/s required.
=====  ==========================================================  ==============  ==============================================  ==================================================

R15 came from a second reading of the plan against the requirements, after the RTL had started. It changes the channel memory from two buffers to three (NUM_CH_BUF in ``rtl/brd_pkg.sv``).

Detector
--------

The detector's plan was reviewed the same way before its RTL, by a reviewer who had only the requirements, the decoder's plan and the detector's plan. The rows below are the faults found, each fixed in the plan. The tests named are those of ``dv/tests/det_top.list``, and the checkers are those of ``dv/det/checkers``.

=====  ==========================================================  ==============  ==============================================  ==================================================
row    failing case                                                severity        fix                                             covered by
=====  ==========================================================  ==============  ==============================================  ==================================================
D1     Three sample slots, and a forward pass that starts only on  target miss     Two sample slots per engine. The forward unit   ``perf`` (latency at most 600 cycles, 465
       a full slot: the input runs a window period ahead, and the                  starts on the first core beat of its window     measured) and the one-beat sector after a full
       last window of every full sector waits for the forward                      and follows the slicer's write pointer.         sector in ``framing``.
       pass of window 181 before its own, so its last output beat
       leaves about 645 cycles after the last input beat.
D2     Sector S uses bank 0, a one-beat sector S+1 uses bank 1     data            A count of windows in flight for each bank.     ``commit_one_beat`` and ``commit_first_beat``,
       after a commit, and a second commit at the first beat of    corruption      The shadow is copied into the idle bank only    bit-exact with the bank of every sector predicted
       S+2 overwrites bank 0 while the last windows of S still                     when its count is zero, the commit stays        from the ports, and the brd_det_regs checker
       read it.                                                                    pending until then, and shadow writes while     assertion that a bank is never written while its
                                                                                   pending get PSLVERR.                            count is nonzero.
D3     The modulo compare was sized for the spread of the state    wrong result    2^(PM_W - 1) exceeds the state spread plus the  The ``det_acs_bound`` proof of :doc:`formal`,
       metrics (PM_W = 11), but it compares candidates, which                      largest branch metric, 5 BM_MAX = 1,275 below   the brd_det_acs checker assertions on every
       differ by up to 1,275, read as -773, so the worse one                       2,048 at PM_W = 12. The bias is added before    compare, and ``saturated``, a sector with a long
       survives.                                                                   the saturation so that the bound holds.         stretch of rail samples, bit-exact.
D4     GAIN and GAIN_SHIFT were live registers, so a change in     wrong result    GAIN and GAIN_SHIFT belong to the committed     ``gain_change``, a gain change by commit in mid-
       mid-sector gave one codeword two scales, split inside                       parameter set and follow each window's bank     traffic, bit-exact.
       eight windows at once.                                                      bit.
=====  ==========================================================  ==============  ==============================================  ==================================================

Equalizer
---------

The equalizer's plan was reviewed the same way before its RTL, by a reviewer who had only the requirements, the detector's plan and the equalizer's plan, and who worked each case by hand and with small models of the loops. The rows below are the faults found, each fixed in the plan. The tests named are those of ``dv/tests/eq_top.list``, and the proofs those of ``formal/eq``.

=====  ==========================================================  ==============  ==============================================  ==================================================
row    failing case                                                severity        fix                                             covered by
=====  ==========================================================  ==============  ==============================================  ==================================================
E1     On the 1100 preamble a decision-feedback slicer has a       hang of the     Preamble-aided decisions until the mark: the    ``phases`` (reads from start phases spread over a
       second self-consistent state one bit late, in which the     timing loop,    preamble level with the sign of y(k), and no    bit period) and ``decision_state`` (reads whose
       Mueller-Mueller error is +0.5 at every sample whatever the  every read a    timing error from a beat whose signs break the  mark and first data bits give every carried pair
       phase, so T winds to its clamp.                             sync miss       pattern's period.                               of decisions), each locking, finding its mark and
                                                                                                                                   bit-exact to the model.
E2     Decision-feedback decisions weigh only the first target     target miss     The mark is found by correlating the FIR        ``mark_offsets`` (a mark ending at each of the
       tap, err on 14% of bits at the chain's operating point,     (lock, error    output with the mark's ideal values at the      eight offsets of a beat), the lock runs of the
       and miss a 32-bit mark in 16% of reads.                     rate)           eight offsets of a beat, and DATA decisions     model and ``make eq-fer`` (sync misses at every
                                                                                   come from FDTS/DF of depth 2.                   point, FDTS/DF beside a 4-state Viterbi).
E3     About 17 beats from the NCO to the loop filter: no gain     target miss     Two ZPS windows G beats apart give the          ``offsets`` (-0.2%, 0 and +0.2%, and T at both
       pair pulls in a 0.2% offset within 8,000 bits, and a        (lock)          frequency and the phase, extrapolated to the    ends of its range), the model's self-test lock
       single ZPS jump lands 0.35 T stale.                                         beat of the jump. The loop then tracks a        runs, and the loop's step response at D_T in
                                                                                   residual at D_T.                                ``make eq-wordlength``.
E4     The mark ends at position 7 of a beat and tlast follows     lost sector     A read that has found its mark always sends at  ``end_after_mark`` (a read ending at each of the
       within 8T + 3 samples: no data sample is formed, and the                    least one beat, zero-padded, with tlast and     eight positions right after its mark, one sector
       short-read rule sends nothing.                                              its tag.                                        each), and the proof that every read gives exactly
                                                                                                                                   one output sector in order (``make formal``).
=====  ==========================================================  ==============  ==============================================  ==================================================

The model's lock runs found the default format of the plan too short. With a preamble of 1,024 bits the ZPS jump and the first ACQ errors came too late for reads whose gate opened late, and about 1% of reads found their mark at the wrong bit whatever the gains. The default format now has a preamble of 2,048 bits and a ZPS gap of 64 beats (see :doc:`eq_interface`).
