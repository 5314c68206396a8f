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
sched_hazard    brd_sched       no APP read before the previous layer's write to that       k-induction, 2 steps,   94 s
                                symbol is retired, in every iteration, attempt and sector,  unbounded
                                and no read and write in one APP sub-bank
sched_bound     brd_sched       every iteration, from any start or continue pulse, ends     bounded, 172 cycles     278 s
                                within 134 cycles, not counting staging-busy cycles         from the pulse
sched_shift     brd_sched       two copies whose sequence numbers differ by a constant and  k-induction, 2 steps,   7 s
                (two copies)    whose extrinsic banks are turned by a constant run alike    unbounded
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

sched_bound proves I = 134 at the formal configuration on the same wrapper with ``BRD_FORMAL_SCHED_BOUND`` defined. It starts from any state at a start or continue pulse that the lemmas of sched_hazard allow, which by that proof includes every state in which an iteration starts, first or later, in any attempt and sector, and checks every trace of 172 cycles from the pulse. It counts every cycle except those in which the staging holds the first command of layer 2, which are fewer than the cycles in which the staging is busy, so the bound also holds as stated above. The start state has sequence number 0 and next extrinsic bank 0, because left free these two values made the check several times slower. That loses nothing: sched_shift proves on two copies of the unit, from any state and with any inputs, that a copy whose sequence numbers are all lower by a constant and whose extrinsic banks are all turned on by a constant issues, holds and ends iterations in exactly the same cycles. The 172 cycles cover the iteration with a staging hold of up to DRAIN + 3 cycles. That a longer hold cannot change the result is argued, not proved: after DRAIN cycles of holding, the delay line is empty and every extrinsic bank free, so the state no longer changes and a longer hold behaves as a hold of DRAIN cycles.

The formula holds at the default and the other configurations by the argument above only. The brd_sched checker asserts it, with the cycles in which the staging is busy left out, in every simulation at every configuration.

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
sched_hazard   brd_term: a start only while no attempt runs (before the first start or after a stop), with a buffer below 3
               brd_term: after each done pulse at most one continue or stop, never both in one cycle, and neither at any other time
               brd_out: none, the staging flag is free in every cycle
               datapath: column j of a group is written LAT_LAST_TO_WRITE + j cycles after the group's last column is on sched_cmd
               datapath: the retire pointer shows each write one cycle later with the command's sequence number, layer and group
               datapath: an APP read reaches the RAM LAT_CMD_TO_RAM cycles after its command and sees every write of an earlier cycle
sched_bound    the rules of sched_hazard, and a start state that its lemmas allow
sched_shift    none, any start state and any inputs
ingest_order   an offered input beat is held until taken, releases in load order and one at a time
term_order     reports in buffer turn, only to a buffer whose last result was taken, and the decoder model
out_order      an offered result is held until taken
=============  ==========================================================================================

Every proof starts from reset and sees no later reset, so the reset rules of :doc:`interface` are left to simulation. The datapath values (the V2C values against the algorithm, the check node and the APP update) are not proved: an equivalence of the VNU datapath with a reference built from :doc:`algorithm` gave no answer within a few minutes either, and the C model comparison in simulation covers them.

Simulation counterparts
-----------------------

The rules proved here are also concurrent assertions in the bound checkers, so the simulator and Verilator check them in every test at every configuration: the list head, order, distinct deviations, range and a fill at or above the last value in the brd_vnu checker, the layer hazard and the sub-bank rule in the brd_sched checker, result order and the result handshake in the brd_term checker, and the status order, data beat count and release in the brd_out checker. The exact fill rule, the iteration, decision and output bounds, and the tags and length errors of the input framing are not asserted in the checkers.
