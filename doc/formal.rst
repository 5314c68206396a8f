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
vnu_list        brd_vnu         every V2C list starts with (0, 0), holds no value above     k-induction, 14 steps   15 s
                                saturation and carries fill = min(last + offset, MSG_MAX)
vnu_compare     brd_vnu_sort    the rank stage holds the message of its list and the        k-induction, 1 step,    23 s
                                compares of its keys, and the compares are transitive       and PDR, unbounded
vnu_rank        brd_vnu_sort    counting facts of the rank adders and of tournaments over   PDR, unbounded          60 s
                                the compares
vnu_key         brd_vnu_sort    a lower key gets a lower rank, and ranks 0 to N_M - 1 are   k-induction, 1 step     115 s
                                taken
vnu_order       brd_vnu_sort    list slots in (value, element) order, with the values of    k-induction, 2 steps    32 s
                                their elements, and no element left out ahead of the last
                                slot
cnu_gen         brd_cnu_gen     every C2V reliability is min(MSG_MAX, its terms), so none   k-induction, 3 steps    107 s
                                is above MSG_MAX and no sum wraps
sched_hazard    brd_sched       no APP read before the previous layer's write to that       bounded, 135 cycles     302 s
                                symbol is retired, and an iteration ends within 120 cycles
ingest_order    brd_in          sectors reported loaded in input order with their tags and  PDR, unbounded          182 s
                                length errors, in buffer turn, each to a free buffer
term_order      brd_term        one result per reported sector, in order, held until        k-induction, 20 steps   132 s
                                taken, and a stop decision within 12 cycles of an
                                iteration's end
out_order       brd_out         one status beat per result, in order, after exactly its     PDR, unbounded          5 s
                                data beats, the buffer released next, all within 10 cycles
                                of the take when the output is not held
==============  ==============  ==========================================================  ======================  =========

The times were measured on an otherwise idle 8-core machine. PDR times vary from run to run (ingest_order took between 125 and 320 seconds). Run two at a time, the set took 7.5 minutes.

Message order and saturation
----------------------------

The V2C list of every lane is proved on brd_vnu, and its order on brd_vnu_sort alone, with a free message in every cycle, which covers every message the issue pipeline can hand it. The C2V messages are proved on brd_cnu_gen with free row states, which covers both of its instances in brd_cnu (the old and the new C2V).

vnu_list drives brd_vnu with free APP words, old C2V messages, commands and offsets. The contract adds only four rules: the old C2V arrives with the APP words, a command addresses a block of the code (layer below 3), a command comes only after the first attempt start, and a new offset arrives only when no command is in flight, which brd_sched guarantees by draining the datapath between attempts. The wrapper carries the attempt offset beside the issue pipeline and checks every list on ``vnu_cnu_list`` against it. The proof closes by k-induction at 14 steps with two lemmas: the output valid follows the input valid by LAT_VNU_ISSUE cycles, and the offset register holds the offset of the last start. Entry 0 is a constant in the RTL and every value is six bits wide, so the head and saturation checks are short. The fill rule is the part that needs the offset lemma.

The sort ranks each entry by counting the entries ahead of it and picks slot k as the entry of rank k. That the ranks order the list is a counting argument, and in one piece it defeated every engine (PDR, k-induction with yices and bitwuzla, and the bounded engines of ABC each ran out of time). We split it into four proofs on the same wrapper, ``formal/brd_formal_vnu_sort.sv``, where one define picks the step. Each step asserts its own lemmas and assumes only lemmas asserted by an earlier step, and the rank adders are a cut point wherever their lemmas stand in for them.

============  ==========================================================  ===================  ===============================
proof         asserts                                                     assumes              engine
============  ==========================================================  ===================  ===============================
vnu_compare   the rank stage holds the message of its list and exactly    nothing              k-induction (1 step), PDR
              the compares of its keys, and the compares are transitive
vnu_rank      counting facts of the rank adders for any compares (no      transitive compares  PDR
              entry ahead gives rank 0, a strictly larger set ahead a
              larger rank, one more entry ahead a rank one higher), and
              that the winner of a tournament over the entries left is
              new and comes before all of them
vnu_key       a lower key gets a lower rank, and the tournament winners   vnu_compare,         k-induction (1 step)
              of slots 0 to N_M - 1 have ranks 0 to N_M - 1, one task a   vnu_rank
              slot, each slot assuming the ones below it
vnu_order     the list in (value, element) order, each slot value the     vnu_key, message of  k-induction (2 steps)
              value of its element in the message, and every element      the rank stage
              left out after the last slot
============  ==========================================================  ===================  ===============================

The key of an entry is (value, field element), so equal values go to the lower element as :doc:`algorithm` requires, and on ``vnu_cnu_list`` the element of entry k is its deviation XOR the hard decision. The vnu_order cover task reaches a list whose last slot ties with an element left out.

cnu_gen drives brd_cnu_gen with free row states, output columns and first-iteration flags, and its stage enables as brd_cnu drives them. The wrapper builds every term of the check-node rule of :doc:`algorithm` at W_M + 1 bits, with no saturation, and checks that each reliability of the C2V message is at most MSG_MAX, at most every one of its terms, and equal to one of them or to MSG_MAX. So every reliability is exactly min(MSG_MAX, F, pair terms), and no sum wraps. The proof has two tasks. The stage task proves by k-induction at 3 steps that the pair stage holds the saturated terms of its message, and the hard decision of each message. The output task assumes that lemma and proves the reliabilities and the zero message of the first iteration at 1 step. With W_M bits no reliability can exceed MSG_MAX by its width alone, so the range check is the weakest part and the exact minimum is what the proof adds. Its cover task reaches a saturated pair sum and a pair term below the one-deviation term.

sby runs the tasks of a proof side by side, so vnu_key (five tasks) and cnu_gen (three) use more than one core for part of their run. The times in the table above are wall-clock times of ``make formal-<name>`` with one other proof running.

These proofs leave some steps to simulation:

* The order is proved on brd_vnu_sort. The step to ``vnu_cnu_list`` (entry k carries the element of slot k XOR that of slot 0, and slot 0 holds the zero of the normalized message) is not proved. The brd_vnu checker asserts the whole list order, with its tie rule, on ``vnu_cnu_list`` in every test.
* The consistency of the list with its V2C message is proved on the sort only, and the checker does not assert it, because the message is internal to brd_vnu_issue.
* cnu_gen proves the generator for any row state and column. That the stored state of the right group feeds it is asserted by the brd_cnu checker, and the row accumulator (the min1 and min2 update) is not proved.
* Everything is proved at the formal configuration only (16 entries, N_M = 4, W_M = 6).

Layer hazards
-------------

brd_sched runs against a model of the retire side that follows the datapath timing of :doc:`units`: the output phase of a group starts LAT_LAST_TO_RETIRE cycles after its last column is issued, retires one column a cycle, writes the APP LAT_MEM_WRITE cycles later and shows the write on the retire pointer one cycle after that. brd_term is replaced by free start, continue and stop pulses that keep the handshake (a start only between attempts, one decision after each iteration end), and the staging flag is free.

The wrapper watches one symbol, a free constant, so the proof holds for every symbol. It records the sequence number of the layer that last wrote the symbol, and in the cycle each APP read reaches the RAM it checks that the symbol was written by the layer before (sequence number one less) in an earlier cycle. Reads of the first layer of an attempt come from the channel buffer and are not checked. The same run checks that an iteration ends within 120 cycles of its start or continue pulse, not counting cycles in which the staging is busy, and that the model's output phases never overlap.

PDR did not close this proof in ten minutes, so it is a bounded check of 135 cycles from reset. An iteration takes about 120 cycles here, so an attempt started in the first cycles after reset has its whole first iteration inside the depth, and every read of its layers 1 and 2 is checked, for every start time, decision time and staging pattern that fits. The iteration bound is checked for iterations that start by cycle 14. Later iterations start from the same drained pipeline, so they repeat the interlock cases of the first, but that argument is not part of the proof, and the 8-bit sequence number wraps only after 256 layers, far beyond the depth. The brd_sched checker asserts the same hazard rule in every simulation.

Sector order
------------

The order from the input stream to the output stream is proved unit by unit. What each proof assumes of brd_in, brd_term and brd_out is asserted by the proof of that unit, and what it assumes of the scheduler and the datapath is fixed by the contracts of :doc:`units`, so the three together give the end-to-end rule.

* ingest_order: brd_in with a free input stream that holds an offered beat until it is taken, and free releases of loaded buffers, one at a time and in load order. The wrapper frames the stream by the rules of :doc:`interface` (a sector ends at tlast or at its eighth beat) and checks every sector report against the oldest framed sector: its tag, its length error (early or missing tlast), the buffer turn 0, 1, 2, and that the buffer is not holding an unreleased sector.
* term_order: brd_term with sector reports in buffer turn, each only to a buffer whose last result was taken, the decoder model below, free result ready and free registers. Every result taken must carry the buffer, tag and length error of the oldest reported sector without a result, and a result offered must stay unchanged until it is taken. The proof closes by k-induction at 20 steps with lemmas on what brd_term holds for each sector (tags, loaded flags, the sector being decoded, the sectors in the load pipeline). The same run proves that a continue or stop decision comes within 12 cycles of the end of an iteration.
* out_order: brd_out with results offered by a free source that holds each until it is taken, and free hard-decision, channel and APB inputs. Every status beat carries the tag and length error of the last result taken, follows exactly BEATS_OUT data beats, and is followed in the next cycle by the release of that result's buffer. A result is taken only when no other is in output.

The decoder model (``formal/brd_formal_decoder_model.sv``) stands in for brd_sched and the datapath in term_order. An iteration runs from a start or continue pulse to a done pulse at a free time, carries any number of hard-decision beats with free contents, and ends no earlier than LAST_BEAT_TO_DONE (4) cycles after its last beat, as the retire pointer delays the done pulse of brd_sched. The first iteration of an attempt sends layer-2 beats and ends only once the staging has been seen free.

Tags are compared on bit 0 only. No unit reads a tag, so every bit travels the path of bit 0, and a free bit 0 is enough to show any sector lost, repeated or swapped. The syndrome counts of brd_term (``select_count`` and ``work_count``) and the data beat of brd_out are cut points, free in every cycle, so converged, failed and not-decoded sectors all occur.

Sector latency
--------------

An end-to-end latency property on brd_term and brd_out did not close with PDR in 15 minutes, and a bounded check deep enough for three sectors with retries was far too slow, so the bound is put together by hand from proved parts. With the output never held:

============================================================  ======  ==============================
part                                                          cycles  proved by
============================================================  ======  ==============================
sector report to its loaded flag in brd_term (load pipeline)  10      fixed pipeline of brd_term
start or continue pulse to iteration end, staging free        I=120   sched_hazard (first iteration)
iteration end to the continue or stop decision                S=12    term_order
result taken to buffer release                                O=10    out_order
============================================================  ======  ==============================

brd_term decodes one sector at a time, in order, and takes the next one only once its result register is empty. A newly loaded sector has at most two sectors ahead of it, one per other channel buffer. Each sector costs at most (L + R) iterations of I + S cycles, where L is the iteration limit and R the retry limit (0 without retry), plus four cycles for the take, the start and a retry start, plus up to O cycles waiting for brd_out to take the result and up to O cycles of staging wait in the first iteration. So from its report a sector's buffer is released within

    B = 10 + 3 * ((L + R) * (I + S) + 2 * O + 4) + O cycles,

which at the formal configuration and the default registers (L = 20, no retry) is 8,012 cycles, and 15,932 with a retry at limit 20. The parts are proved at the formal configuration only, I for the first iteration only, and the sum is ours, not a solver's.

Assumptions and cut points
--------------------------

=============  ==========================================================================================
proof          assumptions
=============  ==========================================================================================
vnu_list       old C2V with the APP words, layer below 3, commands only after a start, offset only when drained
vnu_compare    none (free message in every cycle)
vnu_rank       compares transitive (vnu_compare)
vnu_key        lemmas of vnu_compare and vnu_rank, rank adders cut, each slot task the slots below it
vnu_order      lemmas of vnu_key, message of the rank stage (vnu_compare), rank adders cut
cnu_gen        stage enables as brd_cnu drives them, the output task the pair stage lemma
sched_hazard   start only between attempts, one continue or stop after each iteration end, buffer below 3
ingest_order   an offered input beat is held until taken, releases in load order and one at a time
term_order     reports in buffer turn, only to a buffer whose last result was taken, and the decoder model
out_order      an offered result is held until taken
=============  ==========================================================================================

Every proof starts from reset and sees no later reset, so the reset rules of :doc:`interface` are left to simulation. The datapath values (the V2C values against the algorithm, the row accumulator of the check node and the APP update) are not proved: an equivalence of the VNU datapath with a reference built from :doc:`algorithm` gave no answer within a few minutes either, and the C model comparison in simulation covers them.

Simulation counterparts
-----------------------

The rules proved here are also concurrent assertions in the bound checkers, so the simulator and Verilator check them in every test at every configuration: the list head, order with its tie rule, distinct deviations, range and exact fill rule in the brd_vnu checker, the C2V range and the new C2V against the check-node rule in the brd_cnu checker, the layer hazard and the sub-bank rule in the brd_sched checker, result order and the result handshake in the brd_term checker, and the status order, data beat count and release in the brd_out checker. The consistency of a list with its V2C message, which the checker cannot see, the iteration, decision and output bounds, and the tags and length errors of the input framing are not asserted in the checkers.
