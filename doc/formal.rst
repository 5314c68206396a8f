Formal verification
===================

We prove the ordering, hazard and bound properties of the decoder with SymbiYosys at a configuration small enough for the solvers: Z = 4, P = 2, NB_COLS = 4, N_M = 4 and W_M = 6, with the code table of ``dv/cfg/brd_code_z4_c4_pkg.sv``. Each proof is a wrapper ``formal/brd_formal_<name>.sv`` around the fewest units that hold the property. The units it leaves out are replaced by free inputs, kept to the rules that :doc:`units` and :doc:`interface` give those units, so a proof covers every behaviour the contracts allow and not only the ones the real neighbours produce. The wrappers reset the units in the first cycle and never again.

At this configuration a sector has 16 symbols in 8 input beats and 4 information symbols in one output beat. A layer is two groups of four columns, the round trip is 31 cycles, and there are six extrinsic banks.

Running the proofs
------------------

``make formal`` runs every proof listed in ``formal/formal.mk`` two at a time, prints one line per proof and a closing count, and fails if any proof fails::

    PASS sched_hazard [302 s]
    FAIL vnu_order (undecided after 120 s) [120 s]
    6 passed, 1 failed

Each proof has a wall-clock limit in ``formal/formal.mk``. A proof still running at its limit is undecided and counts as failed. The logs and work folders are in ``build/formal``. Most proofs have a second task that asks the solver for a trace reaching the checked events (a fourth sector report, a second status beat, a layer-1 APP read), which shows that the assumptions do not rule the checks out. A proof passes only if both tasks pass.

==============  ==============  ==========================================================  ======================  =========
proof           units           what is proved                                              method                  time
==============  ==============  ==========================================================  ======================  =========
vnu_list        brd_vnu         every V2C list starts with (0, 0), holds no value above     k-induction, 14 steps   14 s
                                saturation and carries fill = min(last + offset, MSG_MAX)
vnu_rank        brd_vnu_sort    no two field elements get the same rank                     PDR, unbounded          24 s
vnu_order       brd_vnu_sort    list slots in (value, element) order, with the values of    PDR                     undecided
                                their elements, and no element left out ahead of the last
                                slot
sched_hazard    brd_sched       no APP read before the previous layer's write to that       k-induction, 2 steps,   135 s
                                symbol is retired, in every iteration, attempt and sector,  unbounded
                                and no read and write in one APP sub-bank
sched_bound     brd_sched       every iteration, from any start or continue pulse, ends     bounded, 172 cycles     411 s
                                within 134 cycles, not counting staging-busy cycles         from the pulse
ingest_order    brd_in          sectors reported loaded in input order with their tags and  k-induction, 4 steps    7 s
                                length errors, in buffer turn, each to a free buffer
term_order      brd_term        one result per reported sector, in order, held until        k-induction, 14 steps   111 s
                                taken
term_bounds     brd_term        the brd_sched handshake, iterations within the sampled      k-induction, 16 steps   36 s
                                limit, at most one retry, a decision within 12 cycles of
                                an iteration's end, and no beat while a result is offered
out_order       brd_out         one status beat per result, in order, after exactly its     PDR, unbounded          22 s
                                data beats, the buffer released next and one at a time,
                                the status within 16 cycles of the stop when the output
                                is not held
sched_contract  brd_sched       the iteration rules of the decoder model of term_order:     bounded, 135 cycles     593 s
                                done pulse, hard-decision beats and staging wait
==============  ==============  ==========================================================  ======================  =========

The times were measured on an otherwise idle 8-core machine. PDR times vary from run to run (ingest_order took between 125 and 320 seconds). Run two at a time, the set took 7.5 minutes.

V2C lists
---------

The wrapper drives brd_vnu with free APP words, old C2V messages, commands and offsets. The contract adds only four rules: the old C2V arrives with the APP words, a command addresses a block of the code (layer below 3), a command comes only after the first attempt start, and a new offset arrives only when no command is in flight, which brd_sched guarantees by draining the datapath between attempts. The wrapper carries the attempt offset beside the issue pipeline and checks every list on ``vnu_cnu_list`` against it. The proof closes by k-induction at 14 steps with two lemmas: the output valid follows the input valid by LAT_VNU_ISSUE cycles, and the offset register holds the offset of the last start.

Entry 0 is a constant in the RTL and every value is six bits wide, so the head and saturation checks are short. The fill rule is the part that needs the offset lemma.

Sorting is the hard part. brd_vnu_sort ranks each element by counting the elements ahead of it, and a proof that the ranks order the list needs a counting argument that SAT-based engines find very hard. We prove, on the sort alone with a free message in every cycle, that no two elements share a rank (vnu_rank), so no list slot is claimed twice. The full order (vnu_order) is stated on the same wrapper, with ``BRD_FORMAL_SORT_ORDER`` defined, as three groups of small assertions: consecutive slots in strictly increasing (value, element) order, each slot value equal to the value of its element, and every element left out ranked after the last slot. PDR and a bounded check of a single sort with yices each ran 20 minutes without an answer, and bitwuzla, the bounded engine of ABC and its SAT sweeping gave none within five minutes. It stays in ``make formal`` and fails there as undecided. The list order is checked in simulation by the ``a_list_sorted`` and ``a_list_distinct`` assertions of the brd_vnu checker.

Layer hazards
-------------

brd_sched runs against a model of the retire side in which the datapath is a delay line (``formal/brd_formal_retire_model.sv``). Column j of a group is written to the APP RAM LAT_LAST_TO_WRITE + j cycles after the group's last column was on ``sched_cmd``, and shows on the retire pointer one cycle later with the sequence number, layer and group of that command. The brd_mem checker asserts in every simulation that the real datapath does exactly this: each column retires LAT_LAST_TO_RETIRE + j cycles after its group's last column, one column a cycle, with that command's place and sequence number, and the pointer follows the write with the same context. brd_term is replaced by free start, continue and stop pulses, and the staging flag is free.

The wrapper watches one symbol, a free constant, so the proof holds for every symbol. It records the sequence number of the last write of the symbol, and in the cycle each APP read reaches the RAM it checks that a read of a window holding the symbol finds it written by the layer before (sequence number one less) in an earlier cycle. Reads of layer 0 in the first iteration of an attempt come from the channel buffer and are not checked. The same run proves that a read and a write never use one APP sub-bank in one cycle.

The proof is unbounded. It closes by k-induction at depth 2 with these lemmas on the state of the unit and the model:

* The generator stages hold consecutive places of the walk, with the flags and the interlock target of their place, and the last command issued is the place before the head.
* The groups on the delay line follow the last write one by one in walk order, NB_COLS or more cycles apart, and the head's group follows the newest of them.
* The pointer of brd_sched, new or held, is the last write, and the watched symbol carries the sequence number of the last write's layer once that layer has passed it, otherwise the one before.
* The groups in flight are at most one layer ahead of the last write and the head at most two. While an iteration runs, the last write belongs to it or is the end of the iteration before, and between iterations the delay line is empty.
* The retire prediction of brd_sched matches the delay line, and an extrinsic bank that is still held was taken by the group on the line EXT_BANK_HOLD - 1 - count cycles back.

The lemmas compare sequence numbers only by their difference, so they hold through the wrap of the 8-bit number, and the induction covers every iteration, iteration boundary, retry attempt and new sector, not only the first. As a check that the proof can fail, the interlock with the sequence number comparison removed (the fault of design-review row R9) gives a stale layer-1 read 13 cycles after reset.

The cover task shows from reset a checked layer-1 read (cycle 43), a checked read of layer 0 after an iteration boundary (cycle 125), a retry attempt (a start with the buffer of the attempt before) and the attempt of another sector (both cycle 123). To keep its search short it gives every pulse as soon as the rules allow and keeps the staging free, which can only make the events harder to reach.

The proofs leave out what the model stands for. That the datapath retires as the delay line does is asserted in simulation by the brd_mem checker, not proved, and the rules on brd_term's pulses are to be proved on brd_term. The unit is reset once, at the start. The values on the APP words are not looked at, only which layer wrote a symbol last.

Iteration bound
~~~~~~~~~~~~~~~

Every iteration ends within

    I = NB_ROWS * (GROUPS * (NB_COLS + 1) + 1 + DRAIN) - 1

cycles of its start or continue pulse, not counting cycles in which the staging is busy, where GROUPS is the number of groups per layer and DRAIN = ROUND_TRIP + LAT_CMD_TO_RAM + 2 is the time from the last issue of a layer to the pointer showing its last retire. At the formal configuration DRAIN = 34 and I = 134, at the default DRAIN = 60 and I = 1949. The argument behind the formula: an iteration starts with the datapath drained, so layer 0 waits for nothing. Every later layer can issue all its commands at the latest from the cycle in which the layer before has retired, DRAIN cycles after its last issue. Once issuing, a layer is held only by sub-bank clashes with retire writes (the extrinsic banks never hold, by the choice of NUM_EXT_BANKS). A hold puts the read and write streams out of step, and they stay so until one of them breaks off, so a layer sees at most one hold per group of its own retires and one more. The done pulse follows DRAIN + 1 cycles after the last issue.

sched_bound proves I = 134 at the formal configuration on the same wrapper with ``BRD_FORMAL_SCHED_BOUND`` defined. It starts from any state at a start or continue pulse that the lemmas of sched_hazard allow, which by that proof includes every state in which an iteration starts, first or later, in any attempt and sector, and checks every trace of 172 cycles from the pulse. It counts every cycle except those in which the staging holds the first command of layer 2, which are fewer than the cycles in which the staging is busy, so the bound also holds as stated above. The 172 cycles cover the iteration with a staging hold of up to DRAIN + 3 cycles. Two steps of the proof are argued, not proved. A longer hold cannot change the result: after DRAIN cycles of holding the delay line is empty and the state no longer changes, so a longer hold behaves as a hold of DRAIN cycles. The start state has sequence number 0 and extrinsic bank 0: the unit only compares sequence numbers with each other, so adding a constant to all of them gives the same run, and between iterations every bank is free, so the bank rotation looks the same from any bank. Left free, these two values made the check several times slower.

The formula holds at the default and the other configurations by the argument above only. The brd_sched checker asserts it, with the cycles in which the staging is busy left out, in every simulation at every configuration.

Sector order
------------

The order from the input stream to the output stream is proved unit by unit, and the unit proofs are composed. Every rule that a proof assumes at a unit's input is an assertion in the proof of the unit that drives that input, as the table in `Assumptions and cut points`_ lists. What the proofs rest on is then the interface rule of the input stream and the datapath timing of :doc:`units`, which the retire model of the brd_sched proofs stands for.

* ingest_order: brd_in with a free input stream that holds an offered beat until it is taken, and free releases of loaded buffers, one at a time and in load order. The wrapper frames the stream by the rules of :doc:`interface` (a sector ends at tlast or at its eighth beat) and checks every sector report against the oldest framed sector: its tag, its length error (early or missing tlast), the buffer turn 0, 1, 2, and that the buffer is not holding an unreleased sector. Input idles are free, in and between sectors. PDR closed this proof in 125 to 320 seconds on an idle machine and ran past ten minutes on a loaded one, so it now closes by k-induction at 4 steps, with lemmas that match the framing of brd_in to the wrapper's, place the sector in the fill or the report pipeline, and give the buffers in use and the release queue.
* term_order: brd_term with sector reports in buffer turn, each only to a buffer whose last result was taken, the decoder model below, free result ready and free registers. Every result taken must carry the buffer, tag and length error of the oldest reported sector without a result, and a result offered must stay unchanged until it is taken. The proof closes by k-induction at 14 steps with lemmas on what brd_term holds for each sector (tags, loaded flags, the sector being decoded, the sectors in the load pipeline).
* term_bounds: the same wrapper with ``BRD_FORMAL_TERM_BOUNDS`` defined, which swaps the order assertions for those of the handshake toward brd_sched (a start only between attempts and on a buffer below 3, exactly one continue or stop after each iteration end), the attempt bounds of `Sector latency`_, and that no hard-decision beat arrives while a result is offered. It closes by k-induction at 16 steps with lemmas on the attempt (state against the handshake, iteration count, sampled registers). Together in one proof the two sets did not close in ten minutes.
* out_order: brd_out with results offered by a free source that holds each until it is taken, free output ready, and free hard-decision, channel and APB inputs, except that no hard-decision beat arrives while a result is offered. Every status beat carries the tag and length error of the last result taken, follows exactly BEATS_OUT data beats, and is followed in the next cycle by the release of that result's buffer. A result is taken only when no other is in output, and two releases are never in consecutive cycles.
* sched_contract: brd_sched with the retire side of sched_hazard (``formal/brd_formal_sched_env.sv`` holds the two and the brd_term handshake that term_bounds proves). It proves the rules of the decoder model on brd_sched itself (see below). PDR did not close it in ten minutes, so like sched_hazard it is a bounded check of 135 cycles from reset, which holds the whole first iteration of an attempt started in the first 14 cycles, its done pulse and the decision after it. Later iterations and a retry start from a drained pipeline, but that argument is not part of the proof. A k-induction at 36 steps, with lemmas on the generator stages, the layers in flight on the retire side and the handshake, passed its base case, but its induction step was still undecided after 15 minutes. Its cover task drives a single attempt from the first cycle and reaches the done pulse at step 122.

The decoder model (``formal/brd_formal_decoder_model.sv``) stands in for brd_sched and the datapath in term_order and term_bounds. An iteration runs from a start or continue pulse to a done pulse at a free time, carries any number of hard-decision beats of layers 0 to 2 with free contents, and ends no earlier than LAST_BEAT_TO_DONE (4) cycles after its last beat, as the retire pointer delays the done pulse of brd_sched. The first iteration of an attempt sends layer-2 beats and ends only once the staging has been seen free. sched_contract checks each of these rules as an assertion on brd_sched, with the retire of the retire model as the hard-decision beat, which is where brd_vnu puts it (``vnu_hd_valid`` comes with the APP write of the retire). The contract proof found that the model had held the done pulse back one cycle too long (five cycles after the last beat where brd_sched can give it after four), which left the earliest done pulse out of term_order. The model now allows it, and both brd_term proofs pass with it.

The environment numbers the sectors it sends with the tag of their first beat. In each proof the tag is free and the wrapper keeps its own record of the tags its unit was given, so each proof shows that the n-th sector out of its unit carries the tag of the n-th sector in, for every choice of tags. Chained through ingest_order, term_order and out_order, the n-th status beat carries the tag of the n-th sector sent, and a numbering is one choice of tags, so a sector lost, repeated or swapped anywhere between the input and its status gives a status beat with the wrong number. Tags are compared on bit 0 only. No unit reads a tag, and every tag bit takes the path of bit 0 (a register copy at the first beat, at the report, at the result and in the status beat), so a free bit 0 is enough. The syndrome counts of brd_term (``select_count`` and ``work_count``) and the data beat of brd_out are cut points, free in every cycle, so converged, failed and not-decoded sectors all occur.

Each case that the order must survive is reached by a cover task, which shows that the assumptions leave it in:

===============================================  ==============  =======================
case                                             proof           cover
===============================================  ==============  =======================
input idle inside a sector                       ingest_order    ``c_input_idle``
early tlast (sector filled with erasures)        ingest_order    ``c_early_tlast``
missing tlast (sector closed at its last beat)   ingest_order    ``c_missing_tlast``
fourth sector, buffer 0 again                    ingest_order    ``c_fourth_report``
                                                 term_order      ``c_fourth_result``
zero-syndrome skip, reported without an attempt  term_order      ``c_zero_syndrome``
retry after a failed first attempt               term_bounds     ``c_retry``
stop at the iteration limit without convergence  term_bounds     ``c_limit``
status beat held by output back-pressure         out_order       ``c_status_held``
second status beat, output never held            out_order       ``c_status_never_held``
end of the first iteration of an attempt         sched_contract  ``c_done``
===============================================  ==============  =======================

Sector latency
--------------

The latency bound is composed from parts that the solver proves, each on the unit that holds it, with the output never held (``m_axis_tready`` high whenever a beat is offered). An end-to-end property on brd_term and brd_out together did not close with PDR in 15 minutes, and a bounded check deep enough for three sectors with retries was far too slow, so the composition below is ours, while every part of it is a proved assertion.

==================================================  =====  ========================================
part                                                bound  proved by
==================================================  =====  ========================================
sector report to its take, brd_term free            11     term_order ``a_lemma_done`` (the load
                                                           pipeline is exactly 10 stages)
start or continue pulse to iteration end, in        I=120  sched_hazard ``a_iteration_bound``
cycles with the staging free                               (first iteration only)
iteration end to the continue or stop decision      S=12   term_bounds ``a_settle_bound``
iterations of an attempt, against the limit         L, R   term_bounds ``a_iteration_limit``
sampled at the take
attempts of a sector: one, or two when retry was    2      term_bounds ``a_one_retry``
enabled at the take
stop decision to the result offer (same cycle) or   1      term_bounds ``a_stop_result``
the retry start
result offer to its take by brd_out                 W=8    out_order ``a_offer_to_take``
staging busy after a take                           G=2    out_order ``a_staging_bound``
result offer, the final stop, to its status beat    X=16   out_order ``a_offer_to_status``
status beat to the release of its buffer            1      out_order ``a_release_after_status``
==================================================  =====  ========================================

Here L is the iteration limit and R the retry limit that brd_term samples when it takes the sector, with R = 0 when retry is disabled. I stands for the iteration bound of brd_sched, which counts the cycles from the pulse to the done pulse in which the staging is free. Until it is proved for every iteration we use its present proven value, 120 cycles for the first iteration at the formal configuration. The staging is busy only from the take of the sector before, for at most G cycles, so an iteration takes at most I + S cycles from its pulse to the next pulse, and the first one of a sector G more.

brd_term takes a sector one cycle after its result register is empty and the sector is loaded, starts it a cycle later, and offers the result in the cycle of the final stop, so a sector holds brd_term from its take to the next take for at most

    C = (L + R) * (I + S) + G + W + 3 cycles,

and its buffer is released at most (L + R) * (I + S) + G + X + 3 cycles after its take. A sector reported when nothing is ahead of it is taken within 11 cycles. A newly reported sector has at most two sectors ahead of it, one in each other channel buffer, and its report means that the sector before those has been released, so the first of them is taken within 11 cycles of the report. From its report, the buffer of the worst sector, with one sector decoding and one waiting ahead of it, is released within

    B = 3 * (L + R) * (I + S) + 3 * G + 2 * W + X + 20 cycles.

At the formal configuration I + S = 132, and 3 * G + 2 * W + X + 20 = 58:

================================  ===========================  ===================================
registers                         one sector, report to        worst sector, report to release (B)
                                  release
================================  ===========================  ===================================
L = 20, no retry                  2,672                        7,978
L = 20, retry with R = 20         5,312                        15,898
L = 31, no retry                  4,124                        12,334
L = 31, retry with R = 31         8,216                        24,610
================================  ===========================  ===================================

A single sector's figure is (L + R) * (I + S) + G + X + 14 cycles. The parts are proved at the formal configuration only, and I only for the first iteration of an attempt started in the first 14 cycles after reset, so the bound is complete only once the iteration bound holds for every iteration. The decoder model of term_bounds ends an iteration at a free time, so S, the limits and the retry hold whatever I is. The figures take the output as never held. Output back-pressure and input idles add their own cycles.

The testbench watchdog (``sector_budget`` in ``dv/tb/brd_tb.sv``) gives every queued sector its share C of this bound at the configuration under test, with I = NB_ROWS * (GROUPS * NB_COLS + ROUND_TRIP + 1), which is 120 at the formal configuration, and with W and G scaled by the output beats (BEATS_OUT + 8 and BEATS_OUT + 1). Its load and unload are stretched by the test's input idle and output stall rates, and 2,000 cycles a sector leave room for the gaps between test phases. The watchdog fails the test when it fires. This formula for I and the scaling of W and G with BEATS_OUT are not proved at other configurations. The brd_out checker asserts the scaled W, G and X whenever the output was not held, so every test with an unheld output checks them.

Assumptions and cut points
--------------------------

Each proof constrains the inputs of its units only by the rules below. A rule at a unit boundary is proved as an assertion on the unit that drives it, so the proofs compose. The rules of the input stream are those of :doc:`interface`, which the environment must keep.

=====================  ========================  ==============================================  ===========================================
The retire side rules, as the hazard and bound proofs state them, are: column j of a group is written LAT_LAST_TO_WRITE + j cycles after the group's last column is on ``sched_cmd``; the retire pointer shows each write one cycle later with the command's sequence number, layer and group; and an APP read reaches the RAM LAT_CMD_TO_RAM cycles after its command and sees every write of an earlier cycle. sched_bound starts from any state that the lemmas of sched_hazard allow, under the same rules. sched_hazard leaves the staging flag free in every cycle, so it assumes nothing of brd_out.

Every proof starts from reset and sees no later reset, so the reset rules of :doc:`interface` are left to simulation. The datapath values (the V2C values against the algorithm, the check node and the APP update) are not proved: an equivalence of the VNU datapath with a reference built from :doc:`algorithm` gave no answer within a few minutes either, and the C model comparison in simulation covers them.

Simulation counterparts
-----------------------

The rules proved here are also concurrent assertions in the bound checkers, so the simulator and Verilator check them in every test at every configuration: the list head, order, distinct deviations, range and a fill at or above the last value in the brd_vnu checker, the layer hazard and the sub-bank rule in the brd_sched checker, result order and the result handshake in the brd_term checker, and the status order, data beat count and release in the brd_out checker. The exact fill rule, the iteration, decision and output bounds, and the tags and length errors of the input framing are not asserted in the checkers.
