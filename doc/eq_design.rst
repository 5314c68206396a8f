Equalizer design
================

brd_eq_top is built as a front that runs the timing loop and issues interpolated beats, a core that equalizes them and derives the loop's and the LMS's errors, and a back that measures the preamble tone, finds the mark and forms the output sectors. :doc:`eq_interface` gives every rule that the output follows. This page describes how the units carry those rules out, and why the block meets its throughput and latency with a pipeline that never stalls.

::

    s_axis ──> brd_eq_in ──> brd_eq_nco ──> brd_eq_interp ──> brd_eq_fir ──┬──> brd_eq_ted ──> TE ──> brd_eq_nco
               framing,      window, loop,   8 polyphase       8-lane FIR   ├──> brd_eq_zps ──> dT, dP ──> brd_eq_nco
               slots         issue           interpolators     ^ brd_eq_lms ├──> brd_eq_sync ──> mark ──> ted, lms, out
                                                                            └──> brd_eq_out ──> FIFO ──> m_axis
                              brd_eq_regs (APB4: loop, target, sync, coefficients, counters, read-back)

The units pass one record a beat, ``brd_eq_beat_t`` of ``brd_eq_pkg``: the read's parameter slot, the beat's index in its read and in the stream since reset, its period and the flags of its mode. After the last formed beat of a read the NCO sends an end token with the number of formed beats, so every unit sees where each read ends, even a read that formed no beat. Every unit takes the registers of a read from its slot, ``in_units_params[read]``, which brd_eq_in fills at the read's first beat. Slots are taken and freed in read order.

The NCO is the only place that waits. It issues beat m of a read only when the timing error of beat m - D_T has arrived, the LMS has decided the update of the beat D_L before it in the stream, the ZPS result of the read is there at beat M_J, and the output FIFO has room for every item in flight. Everything behind the NCO runs at a fixed latency, so these waits never bind in steady state: the loop returns an error about 27 cycles after its beat, against D_T = 32 beats, and an LMS decision about 20 cycles after its beat, against D_L = 32.

Front: framing, sample window, timing loop and interpolation
------------------------------------------------------------

The front turns ADC beats into interpolated beats at the positions of the timing loop. brd_eq_in frames the reads and gives each one a parameter slot, brd_eq_nco holds a window of a few input beats, runs the loop and issues at most one interpolated beat a cycle, and brd_eq_interp forms the eight samples of a beat. From the NCO's issue on, the pipeline never stalls. The NCO therefore issues a beat only when everything that the beat and the pipeline behind it depend on is in place.

::

   s_axis ──> brd_eq_in ──> window (5 beats) ──> issue ──> taps ──> brd_eq_interp ──> FIR
              slots, tag          ^                ^
                                  │   position FIFO (8 beats)
                                  │                ^
                        drops     └──── loop L0..L4 <── error queue <── ted_nco
                                                    <── ZPS jump   <── zps_nco

Read framing and parameter slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

brd_eq_in counts the beats of a read and closes it on tlast or on beat READ_BEATS_MAX - 1, with a length error in the second case unless tlast is also set. The limit is the value sampled at the first beat, so a write of READ_BEATS_MAX never cuts a read in flight. Every read takes the next of the READ_SLOTS = 4 parameter slots in turn at its first beat. In the cycle of that beat the register values, the tag, the pending COEF_LOAD flag and the shadow coefficients are written into the slot. The coefficients are copied even without a load, so a slot that a read has used never holds unknown values, and the LMS prepares its select from them a cycle ahead. ``in_regs_load_taken`` is asserted in the same cycle, so the load is no longer pending from the next one. A beat that closes a read at READ_BEATS_MAX without tlast asserts ``in_regs_length_error`` in the cycle it is accepted, and the register unit counts it. A slot stays in use until ``out_in_release`` names it. Reads leave the output in order, so the slots are freed in the order they were taken, and a first beat whose slot is still in use is held with ``s_axis_tready`` low. ``s_axis_tready`` also drops when the output register of brd_eq_in is full and the window does not take it. It is low in reset.

The slot number is the read identifier that every later unit carries (``read`` in the beat record), and every unit reads its parameters from ``in_units_params[read]``. An accepted beat goes to the NCO through one register, with the slot, first, last and length-error flags.

Sample window and positions
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The window holds up to five input beats of one read in flops, oldest first. We keep the loop's position as Q = P - S, the index of the first tap of lane 0, modulo 64 samples with P_FRAC fraction bits, so that Q starts every read at zero. The window base counts the beats dropped since the read started, modulo 8. For a beat with position Q, lane j uses the samples from floor(Q + jT) on, which lie in input beat floor(Q / 8) and the two after it, because Q + 7T + INTERP_TAPS - 1 - 8 floor(Q / 8) is at most 22.

Each cycle the issue stage looks at the head of the position FIFO:

* The distance is floor(Q / 8) minus the window base, modulo 8, and is never more than 2, because P grows by 6.5 to 9.5 samples a beat.
* The need is the distance plus the input beat of the last tap of lane 7, counted from floor(Q / 8), so it is at most 4.
* The window drops as many beats as the distance, but never more than it holds and never the read's last beat. No later beat needs them, because positions only grow.
* The beat is issued when the window holds more beats than the need and the interlocks below allow it. Its three input beats from the distance on are copied into the issue register in the same cycle as the drop.

Five beats make both directions run at one beat a cycle. In steady state the window holds four beats, the issue drops one and the input adds one. A beat whose distance is 2 cannot be issued in the cycle that drops the two beats, which is the bubble that T > 1 gives now and then. With T < 1 a beat now and then drops nothing, the window fills and ``s_axis_tready`` drops through the output register of brd_eq_in. The window takes a beat only while it holds fewer than five, and only while the read's last beat is not yet in it, so it never holds two reads.

A beat is formed when its last tap lies in the read. With the read's last beat in the window, a head beat that needs a window beat past it is not formed, and the NCO issues the read's end token instead, with beat field M and the read's length error. The same cycle clears the window, the position FIFO, the loop pipeline, the error queue and the held ZPS result. The next read's first beat enters in the following cycle.

Timing loop pipeline
~~~~~~~~~~~~~~~~~~~~

The positions of a read depend only on its timing errors and its ZPS result, not on when beats are issued, so the loop runs ahead of the issue and pushes every beat's lane indices and phases into a position FIFO of eight entries. A read starts with one setup cycle, which takes FREQ_INIT, the four gains and the beat bounds of the modes (M_J, M_S, the two ZPS windows, the end of the SYNC window and the gain switch at M_J + D_T and M_S + D_T) from its slot. Then one beat a cycle at most enters the pipeline:

=====  ========================================================================================
stage  work
=====  ========================================================================================
L0     start of beat m: pop TE(m - D_T) when m >= D_T, select the gains of beat m - D_T's mode,
       shift u * 2^8 right by KP and by KI (31 gives 0), the mode flags of beat m
L1     clamp prop to +/-2^19, clamp the integral step to +/-2^26, add dT and dP at m = M_J
L2     F(m) from F(m - 1), and the position step 8 T(m - 1) + prop + dP
L3     P(m) = P(m - 1) plus the step, and j T(m) for the eight lanes
L4     lane positions P(m) + j T(m), split into sample index and phase, pushed into the FIFO
=====  ========================================================================================

The two recurrences are one add each. The clamp of F would add a compare after the add, so L1 also forms the step less F_MAX + 1 and the step less F_MIN, and L2 adds F to all three in parallel and selects by the signs of the last two. The two limit sums are carry-select adds, each a low half beside both possible high halves, so their signs are known well before a carry could ripple through 33 bits. Clamping the integral step at 2^26 changes no result, because F stays within 2^25 of F_MIN, and it keeps the adds 33 bits wide. L0 starts from flops, and L3 and L4 take T(m) from a copy of the top bits of F, so the integrator's flops drive only its own adds. The gain mode of the loop's beat is kept in a flop, which each start sets from the bounds for beat m + 1, and beat 0 never takes the acquisition gains, because they begin at M_J + D_T. A beat enters L0 only while fewer than eight beats are in the pipeline or the FIFO, so a push always finds room, and eight entries cover the five stages with room to spare, so the loop never limits the issue rate in steady state.

At m = M_J, L0 waits until the ZPS result of the read has arrived. The NCO keeps the first result whose read matches the loop's read and ignores any other, since a result of an earlier read can arrive after that read has ended. A read whose beat M_J - 1 is not formed never needs it.

Error queue
~~~~~~~~~~~

Timing errors arrive on ``ted_nco_*`` one per formed beat in beat order and are registered at the port. The queue takes an error only when its read is the loop's read and its beat is the next one expected, so errors of an earlier read, which go on arriving after its end token, never enter. It stores u = -TE, and L0 pops the head for beat m, which is TE(m - D_T) by construction. The queue is cleared with the window at each end token. Its head sits in a register of its own, like the head of the position FIFO, so L0 and the issue checks do not wait for a read mux. A pop loads the head from the entry behind it, and a push into an empty queue loads it directly.

The queue holds D_T = 32 errors. A short queue would be enough in steady state, where an error waits about D_T less the round trip below. The loop stalls at M_J for the ZPS result, however, while the beats up to the end of window B must still be issued for that result to appear, and their errors pile up. With ZPS_BEATS = 2^ZPS_GAP_LOG2 = 4, window B ends at M_J - 3, so up to D_T - 2 errors wait. The queue cannot overflow, because every error belongs to an issued beat, every issued beat has left L0, and beat m leaving L0 has popped the error of beat m - D_T.

Interlocks
~~~~~~~~~~

=====================================  ==================================================================
condition                              where it is checked
=====================================  ==================================================================
TE(m - D_T) has arrived, m >= D_T      L0 waits for a non-empty queue
ZPS result of the read, m = M_J        L0 waits for the held result
LMS has resolved beat g - D_L          issue waits while D_L formed beats are unresolved
output credit                          issue and end token wait for ``out_nco_ready``
window holds the beat's samples        issue waits for more window beats than the need
=====================================  ==================================================================

``nco_out_issue`` is asserted in the issue cycle of every beat and end token. The LMS count rises with every formed beat issued and falls with every ``lms_nco_resolved`` pulse. End tokens are not counted in the global beat number g, and an end token carries the g that the next formed beat will get.

Beat record and interpolation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The issue register holds the beat record, the eight lane indices and phases and the three input beats. The next stage selects INTERP_TAPS samples for each lane. brd_eq_interp looks up the coefficients of each lane's phase in the table of ``brd_eq_interp_pkg`` and multiplies in its first stage, and in its second it sums the products with the rounding constant 16, shifts right by 5 and saturates to X_W bits. End tokens go through both units in order, with their samples left as they fall.

The ``first`` flag marks the first record of a read, which is beat 0, or the end token of a read without a formed beat. The mode flags are those of beat m and are low on an end token.

Pipeline and loop timing
~~~~~~~~~~~~~~~~~~~~~~~~

==============================================================  ======
interval                                                        cycles
==============================================================  ======
input beat accepted to the window, at the earliest              2
issue cycle to ``nco_interp_valid``                             2
issue cycle to ``interp_fir_valid``                             4
input beat accepted to ``interp_fir_valid``, at the earliest    6
``ted_nco_valid`` to the error in the queue                     1
end token to the next read's beat 0 in L0                       4
end token to the next read's beat 0 issued, at the earliest     9
L0 of beat m to its FIFO entry                                  5
==============================================================  ======

In a continuous stream the window runs full, so an input beat waits behind up to four others. The unit testbench measured at most 13 cycles from the acceptance of the last input beat a beat uses to its ``interp_fir_valid`` with input never idle and output never held.

The loop delays bind the units behind the front. For the issue to run at one beat a cycle, TE(k) must be on ``ted_nco_*`` at most D_T - 7 = 25 cycles after the issue cycle of beat k, which leaves 21 cycles from ``interp_fir_valid`` to ``ted_nco_valid`` for the FIR and the timing detector (one cycle for the port register, five for L0 to L4 and one for the issue). The LMS must pulse ``lms_nco_resolved`` for beat g at most D_L - 1 = 31 cycles after its issue cycle, which is 27 cycles after its ``interp_fir_valid``. A later error or pulse stalls the issue but changes no result, because both are counted in beats. The unit testbench shows both edges: with the error one cycle later, or the pulse one cycle later, the share of cycles with an interpolated beat falls from 99.7% to 96.7% in the ``slow`` test.

Unit testbench
~~~~~~~~~~~~~~

brd_eq_nco_tb runs brd_eq_in, brd_eq_nco and brd_eq_interp with their bound checkers and stubs for the timing detector, the LMS, ZPS and the output credit. It computes P(m), T(m), the formed beats, the mode flags and every interpolated sample of each read from the timing loop and interpolation rules of the interface specification, with timing errors that are a fixed function of the read and the beat, and compares every record at ``interp_fir_valid``. The random test draws the gains (31 included), FREQ_INIT, the ZPS and mode registers, the ZPS results, the read lengths and length errors, with input idles and credit drops. The test ``reset`` asserts the reset in the middle of a read and checks that the next read starts from slot 0, beat 0 and g = 0. The tests ``fast`` and ``slow`` stream five reads of the default format with T = 1.002 and 0.998, input never idle and credit never withheld, and report the share of cycles with ``s_axis_tready`` and with an interpolated beat between the end of the first read's input and the end of the fourth's.

==========  ==========================  ===============================
test        ``s_axis_tready`` high      interpolated beat in the cycle
==========  ==========================  ===============================
fast        99.72%                      99.53%
slow        99.51%                      99.70%
==========  ==========================  ===============================

These are figures of the front alone, run with the unit testbench (brd_eq_nco_tb with ``+test=fast`` and ``+test=slow``). The block's targets are measured at its ports over 200 reads. Each read costs about nine cycles at its end, from the end token to the next read's beat 0, and the window holds the input for part of that time.

FIR, timing detector and LMS
----------------------------

brd_eq_core holds the three units that work on interpolated beats. brd_eq_fir forms the equalized samples y, brd_eq_ted decides every sample and forms one timing error a beat, and brd_eq_lms adapts the coefficients from the decided beats. Beats and end tokens flow through the FIR and the timing detector in order, at most one a cycle, and nothing in the core ever stalls. The timing detector hands each decided beat to the LMS, which sends the coefficient set for the next beat back to the FIR.

::

   interp_fir ──> brd_eq_fir ──> fir_units (y to the detector, ZPS, mark search, output)
                    ^   │
                    │   └──> brd_eq_ted ──> ted_nco (one timing error a beat)
                    │          ^    │
      coefficients  │   sync_units  └──> brd_eq_lms ──> lms_nco_resolved
                    └────────────────────────┘

FIR
~~~

Each beat is multiplied with the coefficient set that brd_eq_lms offers in the cycle the beat enters, so the set a beat uses is fixed at its first stage. The set travels with the beat and leaves beside y on ``fir_out_coef``, from which brd_eq_out keeps the read-back. A window keeps the last N_TAPS - 1 samples of the read and is emptied at the read's first beat, which gives x(k) = 0 for k < 0 without waiting for the previous read's end token. The same window unit (brd_eq_window) serves the LMS.

Stage 1 forms the 8 N_TAPS products of 10-bit coefficients and 10-bit samples. Every coefficient bit feeds the multipliers of all eight samples, so the FIR registers the set as radix-4 digits of -2 to 2 rather than as bits, and each product is a sum of COEF_W / 2 selected multiples of the sample. A negative digit adds the inverted multiple and a one at its weight. COEF_W must therefore be even. Each output sample then sums its products in a tree with one add a stage. The rounding constant 2^(FIR_SHIFT - 1) joins the tree as one more operand, and the operands are padded with zeros to a power of two, so every level halves them. The last stage adds the final pair, shifts by FIR_SHIFT and saturates. The FIR therefore takes 1 + ceil(log2(N_TAPS + 1)) cycles: 5 at the default and at N_TAPS of 7 to 14, 4 at N_TAPS = 6. End tokens pass with ``fir_units_valid`` high and y undefined.

Timing detector
~~~~~~~~~~~~~~~

The timing detector runs every beat through one pipeline, whatever its mode, and decides the mode late, when the mark is known. The table gives the stages for a beat m whose next beat reaches the FIR output one cycle after it.

=======  ==========================================================================  ================================
stage    work                                                                        cycle after ``fir_units_valid``
=======  ==========================================================================  ================================
wait     MARK_WAIT = 4 plain register stages                                         1 to 4
1        y(k) minus each of the eight target values, registers of the read taken     5
2        the 64 squared errors                                                        6
hold     the beat waits for the next item of its read                                7
3        best third bit and the second bit's square, first-bit square difference     8
4        best second bit, as a margin of a first bit of 0 over 1                     9
5        decision compares, the chain of eight selects, modes, products y x d        10
6        ideal values, the eight error terms, hand-over to the LMS                   11
7 to 9   sum of the terms, ``ted_nco_valid`` after stage 9                           12 to 14
=======  ==========================================================================  ================================

FDTS/DF decisions
^^^^^^^^^^^^^^^^^

Every metric is a sum of three squared errors, and each error is a sample minus one of the eight values T0 a0 + T1 a1 + T2 a2. So stage 2 squares y(n) - I(v) for every sample n and target index v = (b0, b1, b2), newest bit first, and every path metric of every past pair is a sum of three of these squares. For sample k with past bits p1 = b(k - 1) and p2 = b(k - 2):

* stage 3 takes the best third bit, R(b0, b1) = min over b2 of SQ(k + 2, (b2, b1, b0)), adds the second square, Q(b0, b1, p1) = SQ(k + 1, (b1, b0, p1)) + R(b0, b1), and forms the first-bit difference D(p1, p2) = SQ(k, (1, p1, p2)) - SQ(k, (0, p1, p2));
* stage 4 takes the best second bit, U(b0, p1) = min over b1 of Q, and forms the margin E(p1) = U(0, p1) - U(1, p1);
* stage 5 decides b(k) = 1 for the past pair (p1, p2) exactly when D(p1, p2) < E(p1).

The last rule is the spec's comparison of the best metric with b0 = 1 against the best with b0 = 0, rearranged so that the square of the first sample needs no add of its own. A tie gives 0, as the spec requires. Samples k + 1 and k + 2 run past the beat for k = 8m + 6 and 8m + 7, and their squares come from the first two samples of the next beat. This is why a beat waits in the hold stage until the next item of its read reaches stage 2. The item after a beat is always the next beat of its read or the read's end token, and after an end token the beat has no next beat.

Stage 5 holds the one recurrence of the unit. The four decision bits of each of the eight samples are ready in parallel, and a chain of eight 4:1 selects picks b(8m) to b(8m + 7), each steered by the two bits before it. The chain works on eleven bits, positions -3 to 7 of the beat, and the last three are carried into the next beat. In beat m_f the positions up to the mark's offset o are forced. Positions o - 2 to o take the last three mark bits, and the earlier ones take 0, which no later decision or ideal value reads. With o = 5, for example, positions 3, 4 and 5 hold mark bits SM_LEN - 3 to SM_LEN - 1, the chain decides positions 6 and 7, and the first DATA beat starts from positions 5 to 7 as its carried bits. Before the mark the chain runs on whatever it carries, and nothing uses its bits.

Modes and the mark
^^^^^^^^^^^^^^^^^^

Stage 5 also uses the mode of the beat, which stage 4 takes from its ``acq`` and ``sync_window`` flags and the mark of its read slot. A beat is DATA when its read found its mark in an earlier beat and it lies no further than m_f + N_BITS / 8. Otherwise it is preamble-aided when it carries either flag, and it gives no timing error when it carries neither (ZPS before the window, DRAIN after a miss or after the data). The mark of a slot is written when ``sync_units_valid`` arrives with a found mark, together with m_f + N_BITS / 8, the forced bits of beat m_f and whether o = 7, and it is cleared when the last beat of the read in the slot leaves stage 5. A miss is not needed, because a beat that sees no mark of an earlier beat is not DATA.

Stage 4 reads the mark registers of the slot as they will stand after its cycle, with a mark or a clear of that cycle bypassed, and registers the modes and the forced bits of the beat, so the chain of stage 5 starts from flops. The mark of beat m_f must therefore arrive by the cycle in which beat m_f is in stage 4, which is 8 cycles after its ``fir_units_valid`` at the earliest. The mark search answers 8 cycles after ``fir_units_valid`` of beat m_f, so MARK_WAIT = 4 is exactly enough. A slower mark search needs a larger MARK_WAIT, and every extra cycle adds one cycle to the timing loop. The bound checker asserts that no mark arrives after its beat's decisions.

Each slot keeps its eight target values and the two preamble levels (plus and minus TARGET1), formed from the slot's TARGET fields in two register stages. A beat takes its read's values at stage 1 and carries them, with LMS_EN and LMS_MU, because the output can release a slot while the read's last beats are still in the pipeline.

Timing error
^^^^^^^^^^^^

Stage 5 multiplies the nine samples y(8m - 1) to y(8m + 7) with all ten ideal values in parallel with the chain, so stage 6 only selects. Every sample bit and ideal value bit would feed about a hundred gates of these products, so the multiplies read registered copies of both, each copy serving a share of the products. For each sample it picks the ideal value, d(k) from the decided bits in a DATA beat and TARGET1 times the sign of y(k) otherwise, and forms the term y(k - 1) d(k) - y(k) d(k - 1) as one subtraction of two selected products. The sample before the beat comes from a register of the previous beat, and at the read's first beat it is y(-1) = 0 with a positive sign. The terms are set to zero in ZPS and DRAIN beats, in irregular preamble beats and in a DATA beat without a next beat, and three stages of adds sum them. The error of beat m therefore leaves in beat order, 18 cycles after the next item of its read reached the FIR.

LMS
~~~

The LMS takes every formed beat from stage 6 of the timing detector, with the sign of y(k) - d(k) of each sample, the beat's interpolated samples and whether it updates. A beat updates when it is a DATA beat with a next beat, its eight samples are data samples (beat m_f + N_BITS / 8 only when o = 7) and its read has LMS_EN. ``lms_nco_resolved`` pulses for each of these beats, updating or not, because from here on its update is a fixed number of cycles away.

Five stages form the update: the signed terms of every tap but MAIN_TAP (x, -x or 0), three levels of adds to the gradients G(i), and in the last stage the common gradient of the neighbours and every step (G * 2^4) >> LMS_MU. The update then enters a queue of 32 entries with its global beat number. The queue's head sits in its own register, so the accumulator update starts from flops.

The head is applied as soon as the FIR has taken beat h + D_L - 1, the last beat that must not see it. Formed beats enter the FIR with consecutive global numbers, so the unit only counts them. The head is applied in the cycle in which beat h + D_L - 1 enters, or later, and beat h + D_L, which may enter in the next cycle, already sees it. The apply enables every accumulator, so its two checks of the head's age are set a cycle ahead in flops, one pair for each head that the next cycle can hold. Each tap other than MAIN_TAP and its neighbours takes its own step with the spec's clamp. The neighbours compute both new values and take them only when both fit, so their difference never changes. A step is narrower than an accumulator, so the bits above the step move by one at most, and a value leaves the range only from the top or bottom value of those bits. The range checks therefore take the borrow of the low bits alone, and the selects of the accumulators do not wait for the full difference.

A COEF_LOAD is taken when the first formed beat of a read that has one enters the FIR. The beat uses the loaded set at once, the accumulators take it, and the queue is emptied. The updates of earlier beats still in the LMS pipeline are dropped as they arrive, until the update of the loading beat itself comes through. An end token with no formed beat and a load leaves its set in a carry register, and the next first beat takes it unless its own read loads. The load flag and set of each slot, its own COEF values or the carried ones, are prepared a cycle ahead, so only the select by read lies in front of the multipliers. A slot's registers must therefore hold still in the cycle before its read's first beat enters the FIR. The front gives many cycles more than that, and the bound checker asserts it.

Loop and LMS timing
~~~~~~~~~~~~~~~~~~~

The figures below are cycles from ``interp_fir_valid`` of a beat whose next beat enters the FIR one cycle later. The unit testbench measures the two longer ones on every run and prints them on its LATENCY line (``make unit-run TB=brd_eq_core_tb FLIST=dv/eq/unit/core/tb.f``).

===========================  ======  =============================================
output                       cycles  rule for any spacing of beats
===========================  ======  =============================================
``fir_units_valid``          5       fixed
``lms_nco_resolved``         16      15 after the next item entered the FIR
``ted_nco_valid``            19      18 after the next item entered the FIR
update in the accumulators   23      7 after ``lms_nco_resolved``
===========================  ======  =============================================

The NCO waits for TE(m - D_T) before it issues beat m. With the front's 8 cycles from the NCO to the FIR input, an error returns about 27 cycles after its beat was issued, against the 32 cycles in which the NCO issues D_T beats at full rate.

The update of beat h is in the accumulators 22 cycles after beat h + 1 entered the FIR. Beat h + D_L enters at least D_L - 1 = 31 cycles after beat h + 1, so the update is always 9 cycles early and the NCO's wait on ``lms_nco_resolved`` never holds a beat. The bound checker asserts it for every beat, so a faster front would show there first.

Verification of the core
~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench (dv/eq/unit/core) drives brd_eq_core with reads of its own plan and computes every expected value by the equalization rules: the FIR with its rounding and saturation, FDTS/DF decisions by search over the eight paths, the timing errors of each mode, the LMS updates with the held tap, the common update of the neighbours and the clamps, and the loads with their dropped updates and the carry of an empty read. It plays the mark search itself, with a found mark 1 to 8 cycles after ``fir_units_valid`` of beat m_f, and the NCO, which issues beat g only after the resolution of beat g - D_L. Sectors are capped at 128 bits, so that one run holds many mark, data and drain sections. Plusargs set the number of reads, idle and stall rates, the front latency, the share of loads and of loads at the edge of the range, and a reset in mid-traffic.

It compares y and the coefficient set of every beat, every decision of a DATA beat, and every timing error with its read and beat. The checker brd_eq_core_checker is bound in and asserts the beat order of the errors, the held tap and the neighbours' difference, consecutive global numbers, steady slot registers before a first beat, that no update of beat g - D_L or earlier is in flight when beat g enters, that the queue never overflows and that every mark arrives before its beat's decisions.

Zero-phase start (brd_eq_zps)
-----------------------------

The unit watches the FIR output for beats flagged ``zps_a`` or ``zps_b`` and forms the tone sums I and Q of each window. A beat's position in its window comes from its beat number and the read's ZPS_START, ZPS_BEATS and ZPS_GAP_LOG2, so a window sum starts at the window's first beat and leaves for the CORDIC at its last. Windows A and B of a read share one pipeline. Window B always follows window A of the same read, so the angle of window A simply waits in one register until window B's angle comes out, and the angles of one read never meet those of another.

=======  ===================================================================
stage    work
=======  ===================================================================
1        the four sample differences of a beat, window position of the beat
2        the I and Q terms of the beat, first and last beat of the window
3        the window sums
4        rotation into the right half-plane with the two guard bits
5 to 14  one CORDIC iteration each
15       delta, phase, dT and dP, registered onto the outputs
=======  ===================================================================

We form -delta and -phase directly from the two angles, so dT and dP need only a shift. Each has one value where the negation leaves its range (delta = -2,048, and a phase of -512), and a select catches it. The results leave on ``zps_nco_*`` and ``zps_out_*`` in the same cycle. The latency from the last window-B beat on ``fir_units_valid`` to ``zps_nco_valid`` is 15 cycles. The CORDIC carries OUT_W + 10 bits, which the rules show is enough.

Mark search (brd_eq_sync)
-------------------------

A window of the last five FIR beats of the read (40 samples, cleared by a read's first beat because y(k) = 0 for k < 0) feeds eight correlators, one for each offset o of the newest beat. With q counting back from the mark's last sample, the weight of sample y(8m + o - q) is w(SM_LEN - 1 - q), and the weights of a read come from SYNC_PATTERN and SM_LEN in stage 1. Every slot forms its weights from its own registers, so stage 1 only selects those of the beat's read. A weight is -2 to 2, so a product is a select of y, 2y or zero. For a negative weight we add the inverted product rather than the negated one, and we lower the threshold by the number of negative weights instead, so no stage holds a negation before the adder tree.

=======  ===================================================================
stage    work
=======  ===================================================================
1        weights of the read, threshold, first beat past the SYNC beats
2        products and the first level of the adder tree (32 to 16)
3 to 6   the remaining four levels, with the threshold and the last SYNC beat
7        the compare of each offset's sum with the threshold
8        the outcome on ``sync_units_valid``
=======  ===================================================================

A read has exactly one outcome. It is found at the first SYNC beat with a hit, at its least offset, and a miss when the last SYNC beat (M_S + SYNC_BEATS - 1) has no hit or when the read's end token arrives first. Later beats of the read are ignored. The latency from beat m_f on ``fir_units_valid`` to ``sync_units_valid`` is 8 cycles, and so is that of a miss from the last SYNC beat or the end token.

Sector output (brd_eq_out)
--------------------------

Every beat and end token from the FIR enters a delay line of 8 stages, the latency of the mark search, and the outcome of the read is bypassed into the exit stage in the cycle it arrives. So when a beat leaves the delay line, its read's outcome is known if the beat is m_f or later. A beat of a read with no outcome yet lies before the mark and is dropped, as is every beat of a miss and every beat past the sector.

Realignment. The sector starts at sample k_end + 1 = 8m_f + o + 1, so output beat b takes samples o + 1 to 7 of FIR beat m_f + b and samples 0 to o of beat m_f + b + 1. Beat m_f is kept in a register, and each later beat forms one output beat from the kept beat and itself, then takes its place. For example, with o = 2 output beat 0 holds samples 3 to 7 of beat m_f and samples 0 to 2 of beat m_f + 1. The offset holds for the whole sector, so this is two beats and a select of 16 samples.

Sector end. The N_BITS/8-th output beat carries tlast and closes the sector. When the end token arrives first, the kept beat still holds the 7 - o samples after the last output beat, and they leave as the last beat, padded with zeros. At o = 7 every output beat is a whole FIR beat and nothing is left over, so we cannot know that a beat is the last of a short sector until the next beat or the end token. Such a beat waits in a pending register for one of them. A read that found its mark in its last formed beat at o = 7 has no data sample and gets one zero beat, and a miss gets one zero beat with tlast. The outcome flags travel with the last beat of each sector.

Queue and credit. The FIFO holds 64 entries and a registered head that drives m_axis, which a push into an empty queue reaches directly. The reset also masks ``m_axis_tvalid`` and ``out_nco_ready``, because a flop that powers up at 1 while the reset is already low keeps its value until the first clock edge. Every beat and end token the NCO issues gives at most one output beat, the beat at a sector end included, because it is charged to the end token. The unit keeps one count of the beats and tokens issued and not yet retired, the pending beat and the beats queued. A token or beat that leaves the delay line without forming a new output beat retires its credit, and so does every beat taken from m_axis. ``out_nco_ready`` is a flop set when that count for the next cycle is below 64, so the queue never overflows, and in steady state about 20 beats are in flight from the NCO to the queue, well within the depth at one beat a cycle.

Latency. A data beat leaves the FIR, passes the 8 delay stages, the push stage and the queue head, and is on m_axis 10 cycles after it was on ``fir_units_valid`` when the output is never held. At o = 7 the sector's last beat takes one cycle more, through the pending register, and every other beat waits there for the next FIR beat of its read. Apart from these and the last beat of a short read, which waits for the end token, no beat waits for later input. So with the input idle after the beats that a full sector needs, its last beat still leaves 10 or 11 cycles after beat m_d.

Read-back and release. Each FIR beat carries the coefficient set it used and its period along the delay line. Both are kept by read slot from every beat that forms or starts an output beat, which is every beat from m_f up to m_f + N_BITS/8 or the read's last, so the last ones written are those of beat m_d. Phase and delta from ``zps_out_*`` are kept by slot as well, and they arrive before beat M_J is issued, long before the mark. All of them are in place before the sector's last beat is queued, and they go to ``out_regs_*`` with ``out_regs_done`` in the cycle that beat is taken. A slot is written again only by a later read, after its release, so the registers never show the values of an older read in the same slot. A complete sector can be taken while its read is still being drained, so the slot is released (``out_in_release``) only once the last beat is taken and the end token has left the delay line.

Registers (brd_eq_regs)
-----------------------

The register unit follows the detector's. The read data and PSLVERR of an access are formed in its setup cycle from the addressed register and the write data merged under the strobes, and held in two flops without reset that load in every cycle outside an access phase, so an access that meets a reset is answered from the reset state. For PSLVERR every writable register checks its own word merged with the write data, and the address only selects among the finished checks. A write lands at the edge that ends its access phase if the response accepted it. The live words feed ``regs_in_params`` directly, and brd_eq_in samples them at a read's first beat. A COEF_LOAD sets the pending flag, and ``in_regs_load_taken`` clears it unless a new load is written in the same cycle. The outcome of a read, and the length error pulse of brd_eq_in, are registered once and the counters take them in the following cycle, so a CLEAR keeps exactly the reads counted in its own cycle. The bound checker asserts that every counter moves only by the events of two cycles before, or in a CLEAR to those of the cycle before. COEF_LIVE, FINAL_T and ZPS_PHASE load at the edge that ends the cycle of the done.

Verification of these units
---------------------------

The unit testbench (dv/eq/unit/back) checks them against its own implementation of the rules: the CORDIC on the eight compass points and on random windows of every width and gap, with the latency; the mark at every offset, full and short sectors, reads that end in the mark's beat, misses by threshold and by an early end, with back-pressure and idles and the read-back values; a coefficient set of its own on every beat, so that the read-back must be that of beat m_d; the last beat of a full sector at most 11 cycles after beat m_d with the output ready, also when the next item of the read follows 200 cycles later; and every register with its legal and illegal words, strobes, the load, CLEAR and the counter timing.
