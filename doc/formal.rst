Formal verification
===================

We prove the ordering, hazard and bound properties of the decoder with SymbiYosys at a configuration small enough for the solvers: Z = 4, P = 2, NB_COLS = 4, N_M = 4 and W_M = 6, with the code table of ``dv/cfg/brd_code_z4_c4_pkg.sv``. Each proof is a wrapper ``formal/brd_formal_<name>.sv`` around the fewest units that hold the property. The units it leaves out are replaced by free inputs, kept to the rules that :doc:`units` and :doc:`interface` give those units, so a proof covers every behaviour the contracts allow and not only the ones the real neighbours produce. The wrappers reset the units in the first cycle and never again.

At this configuration a sector has 16 symbols in 8 input beats and 4 information symbols in one output beat. A layer is two groups of four columns, the round trip is 31 cycles, and there are six extrinsic banks.

Running the proofs
------------------

``make formal`` runs three things for every proof listed in ``formal/formal.mk``, FORMAL_JOBS at a time (two by default): the proof itself, its cover tasks, and the proof on a copy of the sources with a deliberate test bug. It prints one line for each and a closing count, and fails if any line fails::

    PASS vnu_list [41 s]
    PASS vnu_list cover (c_list step 14) [24 s]
    PASS vnu_list planted (rtl/brd_vnu_issue.sv:216, check fails, a_list_fill at step 14) [32 s]
    ...
    45 passed, 0 failed

The three runs of a proof are also targets of their own (``make formal-vnu_list``, ``make formal-cover-vnu_list`` and ``make formal-planted-vnu_list``), and ``make ci`` runs each as an item beside the simulations, with a limit of the proof's wall-clock limit plus two minutes. So a proof that stops failing on its bug, or a cover that is no longer reached, fails CI like a proof that fails.

Each proof has a wall-clock limit in ``formal/formal.mk``, which also holds for its cover and planted runs. A run still going at its limit is undecided and counts as failed. The logs and work folders of a proof are in ``build/formal/<name>``. The tasks of a ``.sby`` file whose line holds the word ``cover`` are its cover tasks, and all other tasks make up the proof. A run passes when sby exits cleanly and every task ends in PASS, which for a cover task means that every cover statement was reached.

The detector proofs of ``formal/det`` add themselves to FORMAL_PROOFS in ``formal/det/det_formal.mk``, which ``formal/formal.mk`` includes. Their ``.sby`` files are found in ``formal/det``, their rows go into the same table of deliberate test bugs, and they get the same three runs.

==============  ==============  ==========================================================  ======================  =========
proof           units           what is proved                                              method                  time
==============  ==============  ==========================================================  ======================  =========
vnu_list        brd_vnu         every V2C list starts with (0, 0), holds no value above     k-induction, 16 steps   15 s
                                saturation and carries fill = min(last + offset, MSG_MAX)
vnu_compare     brd_vnu_sort    the rank stage holds the message of its list and the        k-induction, 2 steps,   23 s
                                compares of its keys, and the compares are transitive       and PDR, unbounded
vnu_rank        brd_vnu_sort    counting facts of the rank adders and of tournaments over   PDR, unbounded          60 s
                                the compares
vnu_key         brd_vnu_sort    the compares of the unit put a lower key at a lower rank,   k-induction, 1 step     516 s
                                and ranks 0 to N_M - 1 are taken
vnu_order       brd_vnu_sort    list slots in (value, element) order, with the values of    k-induction, 2 steps    32 s
                                their elements, and no element left out ahead of the last
                                slot
cnu_gen         brd_cnu_gen     every C2V reliability is min(MSG_MAX, its terms), so none   k-induction, 3 steps    107 s
                                is above MSG_MAX and no sum wraps
sched_hazard    brd_sched       no APP read before the previous layer's write to that       k-induction, 2 steps,   94 s
                                symbol is retired, in every iteration, attempt and sector,  unbounded
                                and no read and write in one APP sub-bank
sched_bound     brd_sched       every iteration, from any start or continue pulse, ends     bounded, 158 cycles     140 s
                                within 120 cycles, the worst case at this configuration,    from the pulse
                                not counting staging-busy cycles
sched_shift     brd_sched       two copies whose sequence numbers differ by a constant and  k-induction, 2 steps,   7 s
                (two copies)    whose extrinsic banks are turned by a constant run alike    unbounded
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
sched_contract  brd_sched       the iteration rules of the decoder model of term_order:     k-induction, 2 steps,   95 s
                                done pulse, hard-decision beats and staging wait, in        unbounded
                                every iteration, attempt and sector
det_acs_bound   brd_det_acs     the two candidates of every compare of the detector         k-induction, 1 and 3    296 s
                (both ways)     recursion differ, modulo 2^PM_W, by at most 5 * BM_MAX,     steps, unbounded
                                below half the range, and every compare keeps the
                                candidate that a compare of the true metrics keeps
==============  ==============  ==========================================================  ======================  =========

The times in the table are wall-clock times of ``make formal-<name>`` on a shared 8-core machine with other work running, from before the base tasks of `Showing that a proof can fail`_ were added and before sby was held to two processes a run (FORMAL_SBY_JOBS). The last ``make formal`` in that form, three at a time beside a coverage run, passed all 14 proofs in 8 minutes 51 seconds, with the slowest proof (sched_bound) at 336 s. The times of vnu_key, sched_bound and det_acs_bound are those of their present form, each from ``make formal-<name>`` with two processes a run, beside other work at a load of 10 to 20. det_acs_bound took 506 s in an earlier run beside a coverage build.

With the base tasks and two processes a run, a proof with several tasks takes longer, because its tasks no longer all run at once. We ran ``make formal`` with FORMAL_JOBS=4 in both forms at the same time, on the shared machine at a load of 20 to 30 on its 8 cores. The earlier form passed its 15 proofs in 823 s, and the present one passed all 45 runs in 888 s, so the covers, the planted bugs and the base tasks add about 65 s of wall time on four jobs. In that run the covers took 251 s and the planted runs 135 s of run time in all. The slowest runs were det_acs_bound (686 s, against 308 s with all its tasks at once), sched_bound (646 s) and vnu_key (360 s). In earlier runs at a load of up to 50, vnu_rank, sched_bound and det_acs_bound were undecided at their limits of then (600, 900 and 900 s) and passed in 856 s, 1,146 s and 558 s with longer limits. The model of vnu_rank was the same AIG, bit for bit, as one that had passed in 80 s, so we read those times as load. We raised the limits of vnu_order and cnu_gen to 600 s, of vnu_rank to 900 s and of vnu_key, sched_bound and det_acs_bound to 1,200 s.

Showing that a proof can fail
-----------------------------

A proof that passes tells us nothing if it could not have failed. Its assumptions may rule out every trace in which the checked event happens, or its checks may never see such an event. So every proof has two more runs, and it counts only while both pass.

The cover tasks ask the solver for a trace to the event that the property is about, under exactly the assumptions of the proof and no narrowing of their own. They drop the assertions, because a cover only needs reachability, and the lemmas that the proof assumes stay assumed. A reached cover shows that the assumptions leave the event in.

The planted run applies a deliberate test bug to a copy of the sources and runs the proof on it. It passes only if the proof fails with a counterexample trace. ``formal/planted.tsv`` holds one bug for each proof: the file, the line number, the text the line must hold, the text that replaces it and a short reason. ``scripts/formal_planted.py`` copies the sources that the proof's ``.sby`` file lists into ``build/formal/<name>/planted``, checks that the line still holds the old text, replaces it, and runs the tasks of the proof one by one until one fails with a trace. A row whose line no longer holds its text fails, so the table has to follow edits of the RTL. The run fails if no task fails with a trace (a task that passes, or an induction step that fails while its base case passes, is no kill), and at once on an error or at the time limit. The bugs live only in the table and in the copy, and the product has no switch or parameter for them.

The table gives each deliberate test bug, the task and assertion at which the proof fails on it, and the cover statements with the step at which the solver reached them. A step counts cycles from reset, or from the start state for sched_shift and sched_bound.

==============  ==============================  ==================================  ==================================  ==============================
proof           file and line                   deliberate bug                      the proof fails (task: assertion)   cover reached at step
==============  ==============================  ==================================  ==================================  ==============================
vnu_list        rtl/brd_vnu_issue.sv:216        the fill wraps instead of           check: a_list_fill at step 14       c_list step 14
                                                saturating
vnu_compare     rtl/brd_vnu_sort.sv:38          a tie puts the higher element       pipe: l_compare at step 1           c_compare_tie step 1
                                                first
vnu_rank        rtl/brd_vnu_sort.sv:65          the rank adder leaves out its last  count: l_rank_one_more              c_winner_last step 1
                                                compare
vnu_key         rtl/brd_vnu_sort.sv:38          the compares ignore the lowest bit  base: l_key_rank at step 1          c_key_ahead step 1
                                                of the values
vnu_order       rtl/brd_vnu_sort.sv:86          the select gives the neighbour of   base: a_left_out at step 3          c_boundary_tie step 3
                                                the ranked element
cnu_gen         rtl/brd_cnu_gen.sv:112          a pair sum wraps instead of         stage: l_stage_pair at step 2       c_pair_wins step 3,
                                                saturating                                                              c_saturated step 3
sched_hazard    rtl/brd_sched.sv:255            the interlock ignores the sequence  base: a_read_after_retire at step   c_layer1_read step 43
                                                number of the pointer               13
sched_bound     rtl/brd_sched.sv:280            the issue holds on every predicted  check: a_iteration_bound at step    c_layer1_issue step 40
                                                write, whatever its sub-bank        121
sched_shift     rtl/brd_sched.sv:282            extrinsic bank 0 skips its hold     check: a_shifted at step 1          c_shifted_done step 1
                                                time
ingest_order    rtl/brd_in.sv:235               the report carries an inverted tag  base: a_report_tag at step 11       c_early_tlast step 2,
                                                                                                                        c_fourth_report step 35,
                                                                                                                        c_input_idle step 3,
                                                                                                                        c_missing_tlast step 9
term_order      rtl/brd_term.sv:192             a zero-syndrome result carries an   base: a_result_tag at step 14       c_fourth_result step 18,
                                                inverted tag                                                            c_zero_syndrome step 14
term_bounds     rtl/brd_term.sv:208             a start names the inverted channel  check: a_buffer_range at step 14    c_limit step 21, c_retry step
                                                buffer                                                                  23
out_order       rtl/brd_out.sv:261              the status beat carries an          check: a_status_tag at step 10      c_second_status step 19,
                                                inverted tag                                                            c_status_held step 10,
                                                                                                                        c_status_never_held step 19
sched_contract  rtl/brd_sched.sv:409            the iteration ends after its first  base: a_done_in_iteration at step   c_beat step 35
                                                layer                               46
det_acs_bound   rtl/det/brd_det_acs.sv:46       every compare keeps the worse       select_forward: a_selected at step  c_keep_second step 1,
                                                candidate                           2                                   c_widest_gap step 5,
                                                                                                                        c_widest_spread step 5
==============  ==============================  ==================================  ==================================  ==============================

vnu_key checks the compares of brd_vnu_sort itself. Its key order task assumes neither the message of the rank stage nor its compares (the lemmas of vnu_compare's pipeline task), so in the one step of its induction the compare bits of the rank stage are those that the unit computed from the message a cycle before, and the proof checks them against the key order of that message. Only the rank adders are a cut point, kept to the counting lemmas of vnu_rank, and the compares are assumed transitive, which vnu_compare proves. Without that assumption the task gave no answer within seven minutes, and with it the task closed in 127 s on the loaded machine. A compare that is wrong but transitive, such as its deliberate test bug, therefore fails vnu_key itself. A compare that is not transitive fails vnu_compare and may leave the assumptions of vnu_key contradictory. An earlier form of the proof assumed the compare lemma too, so no line of brd_vnu_sort was left in its cone, and its deliberate test bug had to switch off the counting lemmas in the wrapper. The cover shows a rank stage with a higher element ahead of a lower one.

What was wrong
~~~~~~~~~~~~~~

Most planted bugs first gave no counterexample at all. A k-induction proof checks the first k cycles from reset in its base case and closes the rest by the induction step, and in nine proofs the base case ended before the first cycle in which anything was checked: vnu_list (k = 14, first list at cycle 14), vnu_compare (k = 1, first rank stage at cycle 1), vnu_key (k = 1), vnu_order (k = 2, first list at cycle 3), det_acs_bound (k = 1, where cycle 0 is the reset and nothing is asserted), ingest_order (k = 4, first report at cycle 11), term_order (k = 14, first result taken at cycle 14) and sched_hazard and sched_contract (k = 2, first checked read at cycle 13, first beat near cycle 35). The proofs were sound, since the induction step carried them, but on a wrong design each could only end undecided, which fails ``make formal`` without a trace to show why. We raised k where that was cheap (vnu_list to 16, the pipeline task of vnu_compare to 2). The others got a task ``base``, a bounded run from reset past the first checked event, which checks the properties without the induction lemmas, so that its counterexample is one of a property. The induction depths of those proofs are unchanged. term_bounds sees its first start within its base case of 16 cycles, but a retry after a failed retry, the bug we tried first, shows only at cycle 24, and a base run that deep made the proof too slow, so its bug is a start that names the wrong channel buffer.

The covers of sched_hazard and sched_contract added assumptions of their own: every pulse as early as the rules allow and the staging always free, and a single start in the first cycle. Those are gone. Without them the solver cannot unroll a whole iteration within the limit, so the covers now reach the first events of the properties (a checked read of layer 1 and a beat in an open iteration), and the earlier reachability of an iteration boundary, a retry and a done pulse, shown only under the narrowing, is no longer claimed. The det_acs_bound cover left out the assumption of its proof (every state passed in the cycle before), which it now keeps. vnu_compare, vnu_rank, vnu_key and sched_bound had no cover, and now have one.

The clocked assertions and assumptions of the wrappers (``assume property (@(posedge clk) expr)``) are sampled in the same step as an immediate one in this flow: a clocked assumption on an input holds at the last step of a trace. So the form itself hid no trace here. The one registered assumption, the check of every state in the cycle before in det_acs_bound, constrains only from the next cycle by design, and its base tasks assert every state, so the first state to fail shows.

Three bugs we tried first did not break the property that their proof checked then. In brd_sched, holding the issue on every predicted retire write, whatever its sub-bank (line 280), passed sched_bound while it checked the formula of 134 cycles, which has 14 cycles of slack at this configuration. sched_bound now checks the worst case of 120 cycles (`Iteration bound`_), on which that fault fails, and it is the proof's deliberate test bug. In brd_in, taking the tag of a closing sector always from the register (line 125) passed ingest_order, so at this configuration the close never falls on the first beat of a sector and the first arm of that select never decides a reported tag. In brd_det_acs, a compare that always keeps the first candidate, or one that keeps the worse candidate, passed det_acs_bound while it checked only the bound: the spread of the metrics stays within the bound whichever candidate each compare takes. The proof now also checks the choice itself (`Detector recursion bound`_), and the compare that keeps the worse candidate, which still passes every bound task, is its deliberate test bug.

What is proved and what is argued
---------------------------------

Proved by the solver, each with a reached cover and a planted bug that fails it:

* The decoder proofs of the table above, at the formal configuration only (Z = 4, P = 2, NB_COLS = 4, N_M = 4, W_M = 6, the code table of ``dv/cfg/brd_code_z4_c4_pkg.sv``), each on its own units with free neighbours kept to the rules of `Assumptions and cut points`_. All are unbounded except sched_bound, which is bounded at 158 cycles from the pulse and so covers the whole worst case of 120 cycles.
* det_acs_bound on brd_det_acs at the word lengths of ``brd_det_pkg``, which is the unit's only size, in both directions of the recursion and unbounded: the candidate bound, and the candidate that each compare keeps.

Argued, not proved:

* Every decoder property at any configuration other than the formal one. The simulations at the other configurations check the same rules as assertions of the bound checkers (`Simulation counterparts`_).
* The iteration bound formula at other configurations, the sector latency bound as a whole (its parts are proved, their composition in `Sector latency`_ is ours), and the step of the iteration bound beyond its 158 cycles (a staging hold longer than DRAIN + 3 cycles, see `Iteration bound`_).
* The retire side of the brd_sched proofs, which is a model of brd_mem, brd_vnu and brd_cnu (`Assumptions and cut points`_), and the contract of vnu_list with its neighbours.
* The step from the sort order to ``vnu_cnu_list``, the row accumulator of the check node, the V2C and APP datapath values, and the reset rules of :doc:`interface`.
* That the metrics of the detector recursion are the true metrics modulo 2^PM_W, which follows from det_acs_bound by the induction of `Detector recursion bound`_ and the trellis argument of :doc:`det_interface`.

Message order and saturation
----------------------------

The V2C list of every lane is proved on brd_vnu, and its order on brd_vnu_sort alone, with a free message in every cycle, which covers every message the issue pipeline can hand it. The C2V messages are proved on brd_cnu_gen with free row states, which covers both of its instances in brd_cnu (the old and the new C2V).

vnu_list drives brd_vnu with free APP words, old C2V messages, commands and offsets. The contract adds only four rules: the old C2V arrives with the APP words, a command addresses a block of the code (layer below 3), a command comes only after the first attempt start, and a new offset arrives only when no command is in flight, which brd_sched guarantees by draining the datapath between attempts. The wrapper carries the attempt offset beside the issue pipeline and checks every list on ``vnu_cnu_list`` against it. The proof closes by k-induction at 16 steps, two more than it needs, so that its base case reaches the first list at cycle 14. It has two lemmas: the output valid follows the input valid by LAT_VNU_ISSUE cycles, and the offset register holds the offset of the last start. Entry 0 is a constant in the RTL and every value is six bits wide, so the head and saturation checks are short. The fill rule is the part that needs the offset lemma.

The sort ranks each entry by counting the entries ahead of it and picks slot k as the entry of rank k. That the ranks order the list is a counting argument, and in one piece it defeated every engine (PDR, k-induction with yices and bitwuzla, and the bounded engines of ABC each ran out of time). We split it into four proofs on the same wrapper, ``formal/brd_formal_vnu_sort.sv``, where one define picks the step. Each step asserts its own lemmas and assumes only lemmas asserted by an earlier step, and the rank adders are a cut point wherever their lemmas stand in for them.

============  ==========================================================  ===================  ===============================
proof         asserts                                                     assumes              engine
============  ==========================================================  ===================  ===============================
vnu_compare   the rank stage holds the message of its list and exactly    nothing              k-induction (2 steps), PDR
              the compares of its keys, and the compares are transitive
vnu_rank      counting facts of the rank adders for any compares (no      transitive compares  PDR
              entry ahead gives rank 0, a strictly larger set ahead a
              larger rank, one more entry ahead a rank one higher), and
              that the winner of a tournament over the entries left is
              new and comes before all of them
vnu_key       the compares of the unit put a lower key at a lower rank,   transitive compares  k-induction (1 step)
              and the tournament winners of slots 0 to N_M - 1 have       (vnu_compare),
              ranks 0 to N_M - 1, one task a slot, each slot assuming     vnu_rank
              the ones below it
vnu_order     the list in (value, element) order, each slot value the     vnu_key, message of  k-induction (2 steps)
              value of its element in the message, and every element      the rank stage
              left out after the last slot
============  ==========================================================  ===================  ===============================

The key of an entry is (value, field element), so equal values go to the lower element as :doc:`algorithm` requires, and on ``vnu_cnu_list`` the element of entry k is its deviation XOR the hard decision. The vnu_order cover task reaches a list whose last slot ties with an element left out.

cnu_gen drives brd_cnu_gen with free row states, output columns and first-iteration flags, and its stage enables as brd_cnu drives them. The wrapper builds every term of the check-node rule of :doc:`algorithm` at W_M + 1 bits, with no saturation, and checks that each reliability of the C2V message is at most MSG_MAX, at most every one of its terms, and equal to one of them or to MSG_MAX. So every reliability is exactly min(MSG_MAX, F, pair terms), and no sum wraps. The proof has two tasks. The stage task proves by k-induction at 3 steps that the pair stage holds the saturated terms of its message, and the hard decision of each message. The output task assumes that lemma and proves the reliabilities and the zero message of the first iteration at 1 step. With W_M bits no reliability can exceed MSG_MAX by its width alone, so the range check is the weakest part and the exact minimum is what the proof adds. Its cover task reaches a saturated pair sum and a pair term below the one-deviation term.

These proofs leave some steps to simulation:

* The order is proved on brd_vnu_sort. The step to ``vnu_cnu_list`` (entry k carries the element of slot k XOR that of slot 0, and slot 0 holds the zero of the normalized message) is not proved. The brd_vnu checker asserts the whole list order, with its tie rule, on ``vnu_cnu_list`` in every test.
* The consistency of the list with its V2C message is proved on the sort only, and the checker does not assert it, because the message is internal to brd_vnu_issue.
* cnu_gen proves the generator for any row state and column. That the stored state of the right group feeds it is asserted by the brd_cnu checker, and the row accumulator (the min1 and min2 update) is not proved.
* Everything is proved at the formal configuration only (16 entries, N_M = 4, W_M = 6).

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

The lemmas compare sequence numbers only by their difference, so they hold through the wrap of the 8-bit number, and the induction covers every iteration, iteration boundary, retry attempt and new sector, not only the first. Its deliberate test bug removes the sequence number comparison from the interlock (the fault of design-review row R9), and the base task then finds a stale layer-1 read 13 cycles after reset.

The cover task reaches from reset, with free pulses and a free staging flag, a checked read of layer 1, which reads what layer 0 wrote (step 43).

The proofs leave out what the model stands for. That the datapath retires as the delay line does is asserted in simulation by the brd_mem checker, not proved, and the rules on brd_term's pulses are to be proved on brd_term. The unit is reset once, at the start. The values on the APP words are not looked at, only which layer wrote a symbol last.

Iteration bound
~~~~~~~~~~~~~~~

Every iteration ends within

    I = NB_ROWS * (GROUPS * (NB_COLS + 1) + 1 + DRAIN) - 1

cycles of its start or continue pulse, not counting cycles in which the staging is busy, where GROUPS is the number of groups per layer and DRAIN = ROUND_TRIP + LAT_CMD_TO_RAM + 2 is the time from the last issue of a layer to the pointer showing its last retire. At the formal configuration DRAIN = 34 and I = 134, at the default DRAIN = 60 and I = 1949. The argument behind the formula: an iteration starts with the datapath drained, so layer 0 waits for nothing. Every later layer can issue all its commands at the latest from the cycle in which the layer before has retired, DRAIN cycles after its last issue. Once issuing, a layer is held only by sub-bank clashes with retire writes (the extrinsic banks never hold, by the choice of NUM_EXT_BANKS). A hold puts the read and write streams out of step, and they stay so until one of them breaks off, so a layer sees at most one hold per group of its own retires and one more. The done pulse follows DRAIN + 1 cycles after the last issue.

sched_bound proves a tighter bound at the formal configuration, its worst case. There a layer issues its GROUPS * NB_COLS = 8 commands in far fewer cycles than the round trip of 31, so it never meets its own writes, and only the writes of the layer before can hold it. The formula allows both a full drain wait and GROUPS + 1 holds in every layer, but these exclude each other: a layer that waits for the last retire of the layer before finds no write left and issues without a hold. The longest iteration is then the one in which every layer waits for the whole round trip. Its first command issues two cycles after the pulse (one cycle to enter RUN and one more while the head fills after reset), each layer issues for GROUPS * NB_COLS cycles, the first command of a layer follows the last of the layer before by ROUND_TRIP cycles, and the done pulse follows the last issue by DRAIN + 1 cycles:

    I_max = 2 + NB_ROWS * (GROUPS * NB_COLS - 1) + (NB_ROWS - 1) * ROUND_TRIP + DRAIN + 1

which is 120 cycles at the formal configuration, 14 below I. That no other schedule takes longer is what the proof shows, at this configuration only. With the limit lowered to 119 the check fails at step 120 on a trace of exactly this schedule, so I_max is reached. A unit that holds the issue on every predicted write, whatever its sub-bank, takes at least 122 cycles, which I = 134 let pass. It is the proof's deliberate test bug.

The proof runs on the same wrapper with ``BRD_FORMAL_SCHED_BOUND`` defined. It starts from any state at a start or continue pulse that the lemmas of sched_hazard allow, which by that proof includes every state in which an iteration starts, first or later, in any attempt and sector, and checks every trace of 158 cycles from the pulse. It counts every cycle except those in which the staging holds the first command of layer 2, which are fewer than the cycles in which the staging is busy, so the bound also holds as stated above. The start state has sequence number 0 and next extrinsic bank 0, because left free these two values made the check several times slower. That loses nothing: sched_shift proves on two copies of the unit, from any state and with any inputs, that a copy whose sequence numbers are all lower by a constant and whose extrinsic banks are all turned on by a constant issues, holds and ends iterations in exactly the same cycles. The 158 cycles cover the iteration with a staging hold of up to DRAIN + 3 cycles. That a longer hold cannot change the result is argued, not proved: after DRAIN cycles of holding, the delay line is empty and every extrinsic bank free, so the state no longer changes and a longer hold behaves as a hold of DRAIN cycles. Its cover task reaches the first command of layer 1 from the start state (step 40), so the assumptions let the iteration run past the drain of layer 0. The end of the iteration, more than 100 cycles out, is too deep for a cover within the limit, but the deliberate test bug shows traces of 121 cycles under the same assumptions.

The formula I holds at the default and the other configurations by the argument above only, and I_max is only defined where a layer issues in less than the round trip, which the wrapper checks at elaboration. At the default a layer issues 570 commands against a round trip of 57 cycles, so it meets its own writes, and how much slack I has there is not known. The brd_sched checker asserts I, with the cycles in which the staging is busy left out, in every simulation at every configuration. So at the formal configuration it would let pass holds that cost up to 14 cycles an iteration, which only sched_bound catches.

Sector order
------------

The order from the input stream to the output stream is proved unit by unit, and the unit proofs are composed. Every rule that a proof assumes at a unit's input is an assertion in the proof of the unit that drives that input, as the table in `Assumptions and cut points`_ lists. What the proofs rest on is then the interface rule of the input stream and the datapath timing of :doc:`units`, which the retire model of the brd_sched proofs stands for.

* ingest_order: brd_in with a free input stream that holds an offered beat until it is taken, and free releases of loaded buffers, one at a time and in load order. The wrapper frames the stream by the rules of :doc:`interface` (a sector ends at tlast or at its eighth beat) and checks every sector report against the oldest framed sector: its tag, its length error (early or missing tlast), the buffer turn 0, 1, 2, and that the buffer is not holding an unreleased sector. Input idles are free, in and between sectors. PDR closed this proof in 125 to 320 seconds on an idle machine and ran past ten minutes on a loaded one, so it now closes by k-induction at 4 steps, with lemmas that match the framing of brd_in to the wrapper's, place the sector in the fill or the report pipeline, and give the buffers in use and the release queue.
* term_order: brd_term with sector reports in buffer turn, each only to a buffer whose last result was taken, the decoder model below, free result ready and free registers. Every result taken must carry the buffer, tag and length error of the oldest reported sector without a result, and a result offered must stay unchanged until it is taken. The proof closes by k-induction at 14 steps with lemmas on what brd_term holds for each sector (tags, loaded flags, the sector being decoded, the sectors in the load pipeline).
* term_bounds: the same wrapper with ``BRD_FORMAL_TERM_BOUNDS`` defined, which swaps the order assertions for those of the handshake toward brd_sched (a start only between attempts and on a buffer below 3, exactly one continue or stop after each iteration end), the attempt bounds of `Sector latency`_, and that no hard-decision beat arrives while a result is offered. It closes by k-induction at 16 steps with lemmas on the attempt (state against the handshake, iteration count, sampled registers). Together in one proof the two sets did not close in ten minutes.
* out_order: brd_out with results offered by a free source that holds each until it is taken, free output ready, and free hard-decision, channel and APB inputs, except that no hard-decision beat arrives while a result is offered. Every status beat carries the tag and length error of the last result taken, follows exactly BEATS_OUT data beats, and is followed in the next cycle by the release of that result's buffer. A result is taken only when no other is in output, and two releases are never in consecutive cycles.
* sched_contract: the wrapper of sched_hazard, which holds brd_sched, the delay-line retire side and the rules of the brd_term handshake that term_bounds proves, inside ``formal/brd_formal_sched_env.sv``. It proves the rules of the decoder model on brd_sched itself (see below). The environment derives the hard-decision beats from the delay line: column j of a group retires LAT_LAST_TO_RETIRE + j cycles after the group's last column, LAT_MEM_WRITE cycles ahead of its APP write, and two groups whose retires meet count as overlapping output phases. The proof is unbounded and closes by k-induction at 2 steps. The lemmas of sched_hazard are asserted again in it, and three more tie the wrapper's record to the unit: the iteration open in the wrapper is the one brd_sched runs and agrees with it on the first iteration, the staging is still awaited only while nothing of layer 2 has been issued in the iteration, and the count of cycles since the last beat matches the beats still on the delay line. With the staging wait removed from brd_sched the proof fails at the staging lemma. Its cover task reaches a hard-decision beat in an open iteration (step 35).

The decoder model (``formal/brd_formal_decoder_model.sv``) stands in for brd_sched and the datapath in term_order and term_bounds. An iteration runs from a start or continue pulse to a done pulse at a free time, carries any number of hard-decision beats of layers 0 to 2 with free contents, and ends no earlier than LAST_BEAT_TO_DONE (4) cycles after its last beat, as the retire pointer delays the done pulse of brd_sched. The first iteration of an attempt sends layer-2 beats and ends only once the staging has been seen free. sched_contract checks each of these rules as an assertion on brd_sched, with the retire that the environment derives from the delay line of the retire model as the hard-decision beat, which is where brd_vnu puts it (``vnu_hd_valid`` comes with the retire, LAT_MEM_WRITE cycles ahead of its APP write). The contract proof found that the model had held the done pulse back one cycle too long (five cycles after the last beat where brd_sched can give it after four), which left the earliest done pulse out of term_order. The model now allows it, and both brd_term proofs pass with it.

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
beat in an open iteration                        sched_contract  ``c_beat``
===============================================  ==============  =======================

Sector latency
--------------

The latency bound is composed from parts that the solver proves, each on the unit that holds it, with the output never held (``m_axis_tready`` high whenever a beat is offered). An end-to-end property on brd_term and brd_out together did not close with PDR in 15 minutes, and a bounded check deep enough for three sectors with retries was far too slow, so the composition below is ours, while every part of it is a proved assertion.

==================================================  =====  ========================================
part                                                bound  proved by
==================================================  =====  ========================================
sector report to its take, brd_term free            11     term_order ``a_lemma_done`` (the load
                                                           pipeline is exactly 10 stages)
start or continue pulse to iteration end, in        I=134  sched_bound ``a_iteration_bound``
cycles with the staging free                               (every iteration)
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

Here L is the iteration limit and R the retry limit that brd_term samples when it takes the sector, with R = 0 when retry is disabled. I stands for the iteration bound of brd_sched, which counts the cycles from the pulse to the done pulse in which the staging is free, 134 cycles at the formal configuration as `Iteration bound`_ gives it. sched_bound proves the lower I_max = 120 there, but the composition keeps the formula, so that it reads the same at every configuration. The staging is busy only from the take of the sector before, for at most G cycles, so an iteration takes at most I + S cycles from its pulse to the next pulse, and the first one of a sector G more.

brd_term takes a sector one cycle after its result register is empty and the sector is loaded, starts it a cycle later, and offers the result in the cycle of the final stop, so a sector holds brd_term from its take to the next take for at most

    C = (L + R) * (I + S) + G + W + 3 cycles,

and its buffer is released at most (L + R) * (I + S) + G + X + 3 cycles after its take. A sector reported when nothing is ahead of it is taken within 11 cycles. A newly reported sector has at most two sectors ahead of it, one in each other channel buffer, and its report means that the sector before those has been released, so the first of them is taken within 11 cycles of the report. From its report, the buffer of the worst sector, with one sector decoding and one waiting ahead of it, is released within

    B = 3 * (L + R) * (I + S) + 3 * G + 2 * W + X + 20 cycles.

At the formal configuration I + S = 146, and 3 * G + 2 * W + X + 20 = 58:

================================  ===========================  ===================================
registers                         one sector, report to        worst sector, report to release (B)
                                  release
================================  ===========================  ===================================
L = 20, no retry                  2,952                        8,818
L = 20, retry with R = 20         5,872                        17,578
L = 31, no retry                  4,558                        13,636
L = 31, retry with R = 31         9,084                        27,214
================================  ===========================  ===================================

A single sector's figure is (L + R) * (I + S) + G + X + 14 cycles. The parts are proved at the formal configuration only. There I holds for every iteration, first or later, in any attempt and sector, by sched_bound and the two steps of its argument that are not proved (a staging hold longer than DRAIN + 3 cycles, and the start at sequence number 0 and extrinsic bank 0). At other configurations I is argued, not proved. The decoder model of term_bounds ends an iteration at a free time, so S, the limits and the retry hold whatever I is. The figures take the output as never held. Output back-pressure and input idles add their own cycles.

The testbench watchdog (``sector_budget`` in ``dv/tb/brd_tb.sv``) gives every queued sector its share C of this bound at the configuration under test, with I from the formula of `Iteration bound`_ (134 at the formal configuration, 1,949 at the default), and with W and G scaled by the output beats (BEATS_OUT + 8 and BEATS_OUT + 1). Its load and unload are stretched by the test's input idle and output stall rates, and 2,000 cycles a sector leave room for the gaps between test phases. The watchdog fails the test when it fires. This formula for I and the scaling of W and G with BEATS_OUT are not proved at other configurations. The brd_out checker asserts the scaled W, G and X whenever the output was not held, so every test with an unheld output checks them.

Assumptions and cut points
--------------------------

Each proof constrains the inputs of its units only by the rules below. A rule at a unit boundary is proved as an assertion on the unit that drives it, so the proofs compose. The rules of the input stream are those of :doc:`interface`, which the environment must keep.

=====================  ========================  ==============================================  ==================================================
boundary               assumed by                rule                                            proved by
=====================  ========================  ==============================================  ==================================================
input to brd_in        ingest_order              an offered input beat is held until taken       the environment, by :doc:`interface`
brd_in to brd_term     term_order, term_bounds   sector reports in buffer turn 0, 1, 2           ingest_order ``a_report_buffer_turn``
brd_in to brd_term     term_order, term_bounds   a report only to a buffer whose last result     ingest_order ``a_report_buffer_free`` (only to a
                                                 was taken                                       released buffer), with out_order
                                                                                                 ``a_release_after_status`` (a release only after
                                                                                                 the status beat of a taken result of that buffer)
brd_term to brd_sched  sched_hazard,             a start only between attempts, on a buffer      term_bounds ``a_start_idle`` and
                       sched_contract            below 3                                         ``a_buffer_range``
brd_term to brd_sched  sched_hazard,             one continue or stop, never both, only after    term_bounds ``a_decision``
                       sched_contract            an iteration end and before the next decision
brd_sched to brd_term  term_order, term_bounds   a done pulse only in an open iteration, once,   sched_contract ``a_done_in_iteration``
                       (decoder model)           and not before the staging was seen free in a
                                                 first iteration
brd_sched to brd_term  term_order, term_bounds   a done pulse no earlier than 4 cycles after     sched_contract ``a_done_quiet``
                       (decoder model)           the last beat, and never with a beat
brd_sched to brd_term  term_order, term_bounds   hard-decision beats only in an open iteration,  sched_contract ``a_beat_in_iteration``
                       (decoder model)           of layers 0 to 2
brd_sched to brd_term  term_order, term_bounds   no layer-2 beat in a first iteration before     sched_contract ``a_beat_staging``
                       (decoder model)           the staging was seen free
brd_term to brd_out    out_order                 an offered result is held until taken           term_order ``a_result_held``
brd_term to brd_out    out_order                 no hard-decision beat while a result is         term_bounds ``a_result_quiet``, with the decoder
                                                 offered                                         model's beats proved by sched_contract
brd_out to brd_in      ingest_order              releases only of reported buffers, in report    out_order ``a_release_after_status`` and
                                                 order                                           ``a_take_one_at_a_time``, with term_order
                                                                                                 ``a_result_buffer`` and ``a_result_has_sector``
brd_out to brd_in      ingest_order              never two releases in consecutive cycles        out_order ``a_release_apart``
datapath               sched_hazard,             the retire side follows the latencies of        not proved, see below
                       sched_contract            :doc:`units`
=====================  ========================  ==============================================  ==================================================

The inputs that no rule constrains are free: tags, length errors, registers, result ready in the brd_term proofs, output ready, the staging flag, channel and APB inputs. The syndrome counts of brd_term and the data beat of brd_out are cut points. vnu_list assumes of its own neighbours that the old C2V comes with the APP words, that a command addresses a layer below 3 and comes only after a start, and that the offset changes only when the datapath is drained. These are not yet proved on brd_mem, brd_cnu and brd_sched.

The retire side of sched_hazard and sched_contract (``formal/brd_formal_retire_model.sv``) stands in for brd_mem, brd_vnu and brd_cnu between a command and its retire, APP write and retire pointer. It follows the fixed latencies of :doc:`units`, which the brd_vnu, brd_cnu and brd_mem checkers assert in every simulation, but no proof shows that those units keep them. That is the one boundary of the order and latency proofs that is left to simulation.

The retire side rules, as the hazard and bound proofs state them, are: column j of a group is written LAT_LAST_TO_WRITE + j cycles after the group's last column is on ``sched_cmd``; the retire pointer shows each write one cycle later with the command's sequence number, layer and group; and an APP read reaches the RAM LAT_CMD_TO_RAM cycles after its command and sees every write of an earlier cycle. sched_bound starts from any state that the lemmas of sched_hazard allow, under the same rules. sched_hazard leaves the staging flag free in every cycle, so it assumes nothing of brd_out.

The message proofs assume only what another of them proves: vnu_compare assumes nothing, vnu_rank that the compares are transitive (proved by vnu_compare), vnu_key the transitivity of the compares (vnu_compare) and the lemmas of vnu_rank with the rank adders cut, and vnu_order the lemmas of vnu_key and the message of the rank stage (vnu_compare), again with the rank adders cut. cnu_gen takes the stage enables as brd_cnu drives them, and its output task assumes the pair-stage lemma that its stage task proves.

Every proof but sched_bound and sched_shift starts from reset and sees no later reset (those two start from any state their assumptions allow), so the reset rules of :doc:`interface` are left to simulation. The datapath values (the V2C values against the algorithm, the row accumulator of the check node and the APP update) are not proved: an equivalence of the VNU datapath with a reference built from :doc:`algorithm` gave no answer within a few minutes either, and the C model comparison in simulation covers them.

Detector recursion bound
------------------------

The detector's recursion unit brd_det_acs keeps its path metrics modulo 2^PM_W and decides each compare by the sign of the wrapped difference of the two candidates. det_acs_bound proves that this difference, read as a signed PM_W-bit number, never exceeds 5 * BM_MAX = 1,275 in size, which is below 2^(PM_W - 1) = 2,048. It runs on the word lengths of ``brd_det_pkg``, since the unit has no other size. The wrapper (``formal/brd_formal_det_acs.sv``) resets the unit and starts it in the first cycle, and leaves the branch metrics, start and step free in every later cycle. A branch metric is 8 bits wide, so a free one covers 0 to BM_MAX.

The bound rests on one lemma. Two states that differ only in state bit i have metrics at most (4 - i) * BM_MAX apart in the forward unit and (i + 1) * BM_MAX apart in the backward unit, where bit 0 is the oldest bit of the state. The lemma is inductive: the predecessors of two such states are either the same states or again a pair one bit apart, one bit further from the newest decision, and one branch metric adds at most BM_MAX. The two candidates of a compare come from a pair that differs in the oldest bit (forward) or the newest bit (backward), which the lemma holds within 4 * BM_MAX, so the candidates differ by at most 5 * BM_MAX.

In one piece the induction did not close in 15 minutes with yices or bitwuzla. We therefore split it by state. Task ``forward_s`` (and ``backward_s``) asserts for state s only its four pairs and the candidates of the compares that take s as their first predecessor. It assumes that every state passed in the cycle before, through a register of the wrapper. This is sound because in any trace the first cycle in which some state fails is a counterexample to that state's own task. Each task closes by k-induction at one step with bitwuzla, which closes forward_0 in seconds where yices had not after five minutes. Because cycle 0 is the reset, where nothing is asserted, the one-step base case of these tasks checks nothing, so two bounded tasks (``base_forward`` and ``base_backward``) check every state from reset for 6 cycles. The cover tasks, under the same assumption, reach a compare whose candidates are exactly 1,275 apart and a state 1,020 above state 0, both at step 5.

The bound alone says nothing about which candidate a compare keeps, since the spread stays within it whichever candidate each compare takes. Tasks ``select_forward`` and ``select_backward`` prove the choice. For every compare the wrapper unwraps the metrics of the two predecessors around the first of them (their wrapped difference, read as a signed PM_W-bit number) and adds the two branch metrics at PM_W + 2 bits, where nothing wraps. While the spread lemma holds, that unwrapped difference is the true difference of the two predecessors' metrics, so its sign is the decision of a compare of the true metrics, with a tie kept by the first candidate as in the unit. The tasks assert that after every step each new metric is the candidate that this compare keeps, assuming, as the state tasks do, that every state passed its bounds in the cycle before. With that assumption the check looks at one step only, and it closes by k-induction with yices in under a minute, where bitwuzla gave no answer within three minutes. One step of induction would close it, and the tasks run three so that their base case reaches the first checked step (cycle 2, the first step after the reset). The compare that keeps the worse candidate fails ``select_forward`` there, and passes every bound task.

Together the two properties give the recursion in true arithmetic modulo 2^PM_W, by an induction over the steps that is argued, not proved by the solver. The metrics start equal and so agree with the true metrics modulo 2^PM_W. While they agree, the unwrapped difference of two states one bit apart is congruent to their true difference, and both are at most 4 * BM_MAX = 1,020 in size, the unwrapped one by the lemma and the true one by the trellis argument of :doc:`det_interface` (every state is reached from every other in four bits). Two numbers that are congruent modulo 4,096 and both at most 1,020 in size are equal, so the compare of ``select_forward`` is the compare of the true metrics, and by the proof the unit keeps its candidate, so the metrics still agree after the step. A version of the wrapper that carried a reference recursion in true arithmetic and checked the unit against it did not close in ten minutes for a single state.

The cover tasks reach a compare that keeps the second candidate (step 1), but not one whose candidates lie on both sides of the wrap, which needs at least 17 steps from the reset: the cover took 6.5 minutes to reach step 10 with yices and 3 minutes for step 6 alone with btormc. The induction covers those compares, and in simulation the brd_det_acs checker asserts the same choice on every step while the metrics wrap many times (``c_metric_wrap`` was hit 1,949 times in the run of the engine bench with seed 2).

Simulation counterparts
-----------------------

The rules proved here are also concurrent assertions in the bound checkers, so the simulator and Verilator check them in every test at every configuration. The brd_in checker asserts that sectors are reported in input order with their tags and length errors, each into a released buffer, and that buffers are released in report order and never in consecutive cycles. The brd_term checker asserts the handshake toward brd_sched, a decision within 12 cycles of each iteration end, no iteration past the sampled limit, at most one retry and only when enabled, a final stop that offers the result and any other stop followed by the retry start, the done pulse inside an attempt and no earlier than LAST_BEAT_TO_DONE cycles after the last hard-decision beat, beats of layers 0 to 2 only inside an iteration, no beat while a result is offered, and one result per loaded sector in buffer order, held until it is taken. The brd_out checker asserts the status order (each status beat carries the fields of its result), exactly BEATS_OUT data beats before it, the release in the next cycle, and, while the output is not held, the output latency: a take within W cycles of the offer, the staging free within G cycles of the take and the status within X cycles of the offer. The brd_sched checker asserts the layer hazard, the sub-bank rule, the staging wait of the last layer and the iteration bound, with the cycles of a busy staging left out. The brd_mem checker asserts that the datapath retires as the delay line of the retire model, with output phases that never overlap and a pointer that follows the write. The brd_vnu checker asserts the list head, order with its tie rule, distinct deviations, range and the exact fill rule, and the brd_cnu checker the column order and form of the lists it receives, the C2V range and every new C2V against the check-node rule. The brd_det_acs checker asserts after every start that the candidates of each compare differ by at most 5 * BM_MAX and the state metrics by at most 4 * BM_MAX, both modulo 2^PM_W, and that every step keeps the candidate of the unwrapped compare, and covers a spread of 3 * BM_MAX. Three proved rules are not asserted: the consistency of a list with its V2C message, which the checker cannot see, the bound of 11 cycles from a sector report to its take (term_order), and the induction lemmas, which describe the proof wrappers rather than the block.

Detector proofs
---------------

The stream, slot, bank and latency rules of brd_det_top are proved at a detector configuration small enough for the solvers: SAMPLE_W = 6, W = 16, A = 4, E = 2 and N_BITS = 24, set in ``formal/det/brd_det_formal_cfg_pkg.sv``. At this size PRE = POST = 8 samples, a window has one or two beats, a sample slot holds four rows, and a sector of full length has three beats in two windows, the second of them one beat long. Window g goes to engine g mod 2 and slot (g div 2) mod 2, so the engines and slots turn as at the default. The wrappers are in ``formal/det/`` and the proofs are listed in ``formal/det/det_formal.mk``.

We first ran the proofs on the whole of brd_det_top with the datapath left out by the tools (only its control reaches the checks). That did not scale. The first output beat can leave 38 cycles after reset, 36 after the first input beat, and the last beat of a full-length sector about 60 cycles after reset, while bounded model checking took 212 s to reach 45 cycles and more than a minute for each cycle after that, and PDR did not close in five minutes. Six proofs are therefore wrappers around one unit, with its neighbours replaced by free inputs kept to their rules, as for the decoder. Three more run on the whole block (``formal/det/brd_formal_det_top.sv``) and get around the cost in two ways. det_stream cuts the engines and keeps their outputs to the rules that det_engine proves, so a window can cross the block in five cycles. det_latency and det_commit keep the real engines but hold the input never idle, as the latency is specified, which leaves the solver only the tlast of each beat and takes bounded model checking past 100 cycles in about a minute.

==============  ==============  ==========================================================  ======================  =========
proof           unit            what is proved                                              method                  time
==============  ==============  ==========================================================  ======================  =========
det_merge       brd_det_out     the windows are read in window order, beat by beat and      k-induction, 2 steps,   9 s
                                only once ready, and every output beat leaves in the        unbounded
                                order of its read with the window's tag, and tlast high
                                exactly on the last beat of a window that ended its
                                sector on tlast
det_handshake   brd_det_out     an offered output beat is held with its data, tlast and     PDR, unbounded          14 s
                                tuser until it is taken
det_windows     brd_det_in      every beat is written into the rows of the windows it       PDR, unbounded          15 s
                                belongs to, and every window opens and closes, in the
                                engine and slot of its number, with the record of a
                                reference framing (tag, first window, bank, core beats,
                                post samples, last and tlast), across early tlast, a
                                sector closed at N_BITS without tlast and one-beat
                                sectors
det_slots       brd_det_in      no sample slot is written, and no window closed into it,    PDR, unbounded          6 s
                                between the close of its window and its release by the
                                backward pass, and no window opens into a slot before
                                the release of the window before
det_engine      brd_det_engine  every window reaches its output slot with the tag and bank   bounded, 64 cycles      71 s
                                of its open and the beats, last and tlast of its close,
                                no output slot is written while the merge has beats of
                                it left to read, and slots are released and filled only
                                by the rules of `Beats end to end`_
det_banks       brd_det_regs    a bank's parameters never change while one of its windows   k-induction, 2 steps,   14 s
                                is in flight, each bank's count equals its windows in       unbounded
                                flight, and a pending commit copies in the first cycle
                                the idle bank has no window in flight
det_stream      brd_det_top,    every accepted beat leaves as one output beat, in order,    bounded, 14 cycles      21 s
                engines cut     with its sector's tag and its own tlast, and no beat
                                leaves an empty block
det_latency     brd_det_top     with the input never idle and the output never held, the    bounded, 110 cycles     104 s
                                last beat of a sector leaves within 74 cycles of its last
                                input beat
det_commit      brd_det_top     with the input never idle until it stops after a sector     bounded, 100 cycles     76 s
                                end and the output never held, a pending commit copies
                                within 75 cycles of the stop
==============  ==============  ==========================================================  ======================  =========

The times of the first six are those of ``make formal-<name>`` with both tasks of the proof, the six run four at a time on the shared machine with other work running, which took 79 s in all, before det_slots and det_engine got the assertions of `Beats end to end`_. With them, det_engine took 82 to 111 s and det_slots 1 to 5 s. The times of the last three are single runs of ``make formal-<name>`` beside two or three other proofs. A whole ``make formal`` with FORMAL_JOBS=2 then passed all 72 runs in 36 minutes, at a load of about 30 on the shared machine. In it det_engine took 138 s, det_stream 14 s, det_latency 86 s and its cover 212 s, and det_commit 146 s.

Merge order and handshake
~~~~~~~~~~~~~~~~~~~~~~~~~

det_merge and det_handshake share the wrapper ``formal/det/brd_formal_det_merge.sv``. It stands in for the engines' output slots: a free input fills a free slot with a window record (tag, 1 to W/8 beats, last and tlast), the record holds until the merge reads the window's last beat, and the slot is free again from the next cycle. The slots fill in any order, which covers every order in which the engines finish, and the output data is free. A reference pointer in the wrapper walks the windows in order, window g in engine g mod E and slot (g div E) mod 2, each from beat 0 to its last, and det_merge asserts that every read of the merge is the reference's next read, of a ready slot, with the done on the window's last beat. For each read it notes the tag and tlast that the beat must carry (tlast only on the last beat of a window with last and tlast set). A free input picks one beat as it enters the output queue, and the wrapper counts the beats ahead of it. When the count reaches zero, the beat taken from ``m_axis`` must carry the noted tag and tlast. Since any beat can be picked, every beat leaves in the order of its read, and none is dropped or repeated in the queue. The proof closes by k-induction at two steps with four lemmas: the merge's read pointer is the reference's, the read in flight carries what was read, the queue count and the reserved count agree with the read in flight, and the picked beat waits in its queue entry. A first version that compared the stream against windows kept per slot was only feasible bounded at 12 cycles, and PDR did not close on it in seven minutes. det_handshake holds on every trace (PDR). brd_det_top takes its ``m_axis`` ports straight from brd_det_out, so both proofs speak of the block's output stream.

Slicer
~~~~~~

det_windows and det_slots share the wrapper ``formal/det/brd_formal_det_in.sv``. det_windows frames the input stream in the wrapper, as :doc:`det_interface` defines it, and numbers the windows across sectors. For every accepted beat it works out which rows of which windows the beat fills (the core of its own window, the post rows of the window before, the pre rows of the window after), which window opens and which windows close, with their records, and asserts that exactly those writes, opens and closes reach the engines in the next cycle, each in engine g mod E and slot (g div E) mod 2 of its window g. A window closes with the beat that ends its sector (its core beats, no post samples, last, and tlast as the beat had it) or with the last post row of the window after it (W/8 core beats and A post samples, or 8 per beat when the sector ends first). The input stream and the active bank are free, and the releases free under the rule below.

det_slots drives brd_det_in with a free input stream, held until taken, and a free active bank. The engines are replaced by free releases, under one rule: a slot is released only after its window has closed. The wrapper marks a slot closed from the close it receives until its release, and asserts that the slicer neither writes nor closes a window into a closed slot. The backward pass reads a slot only while it is closed, and the forward pass of a closed window reads it too, so no pass of the engine sees a write of another window. Before the close, the slot holds only writes of its own window. det_windows shows that every write lands in a slot of the window it belongs to, and windows that share a slot are 2E apart. Window g closes with the post rows of window g + 1 at the latest, before the first pre row of window g + 2E, and that row then waits for the release by det_slots. This last step is argued from the two proofs. det_slots also marks a slot taken from the open of a window until its release and asserts that no window opens into a taken slot, which is the slicer rule that det_engine assumes.

Engine output slots
~~~~~~~~~~~~~~~~~~~

det_engine drives one brd_det_engine (``formal/det/brd_formal_det_engine.sv``) with the slicer and the merge as free inputs. The slicer side keeps the rules that det_windows and det_slots prove: windows open in the engine's two slots in turn, each into a released slot, and close once with a legal record (1 to W/8 core beats, and A post samples unless the window is the last of its sector), and no write reaches a closed slot. The merge side reads the ready slots in turn, each window beat by beat from beat 0 whenever a free input allows, with the done on its last read. The sample data and the parameters are free. The wrapper keeps the record of each window from its open and close, moves it aside when the window's sample slot is released, and asserts that the slot becomes ready with exactly that record. It counts the beats of each ready slot that the merge has not read and asserts that the soft output writes no slot with beats left or still ready. For det_stream it also asserts the rules that the cut engines of that proof are kept to: a sample slot is released only while its window is closed and its output slot has no window waiting or ready, an output slot becomes ready only after a release, holds its record until the merge's done, and is not ready in the cycle after it.

det_engine is bounded at 64 cycles. Its cover task reaches the second window in each output slot being written, slot 0 at step 55 and slot 1 at step 63, so the bound covers two windows through each slot of the engine with every wait of the merge up to then. That a longer run brings nothing new is argued, not proved. PDR did not close in ten minutes.

Parameter banks
~~~~~~~~~~~~~~~

det_banks drives brd_det_regs with free APB accesses (kept to APB4), window opens, sector ends and window departures. The wrapper models the windows in flight by bank with the rules of :doc:`det_interface`: the first window of a sector opens on the active bank and its others on the same bank, the newest window of an open sector stays until the next one opens or the sector ends (it closes only then), and at most 4E + 4 windows are in flight. Windows may leave in any order. It watches one bit of the parameter sets, a free constant, so the proof holds for every bit, and asserts that the bit of a bank does not change across a cycle in which the bank had a window in flight or opening. It also asserts that the count of each bank in brd_det_regs equals the model's count, so neither count wraps while fewer than 256 windows are in flight, and that a pending commit copies in the first cycle in which the idle bank has no window in flight. The proof closes by k-induction with two lemmas: the open sector keeps a window on its bank, and the windows in flight fit the bound. The base case runs 12 cycles, so that the deliberate test bug below is caught.

The limit of 4E + 4 windows in flight is argued. A window in flight holds its sample slot until its backward pass releases it, its output slot from the start of the backward pass until the merge has read it, and after that has beats in the four-entry merge queue. At the default that is 36 windows, far below the 256 that the 8-bit counts hold.

Beats end to end
~~~~~~~~~~~~~~~~

That every input beat accepted by brd_det_top leaves as exactly one output beat, in order, with its sector's tag and its own tlast, is proved in two ways that support each other.

det_stream runs on the whole block with the engines cut. The engines are read as black boxes and their outputs (releases, ready flags, window records and read data) are free, kept to the rules that det_engine proves of an engine (see `Engine output slots`_). The slicer, the merge, the registers and the wiring of brd_det_top are the RTL. A free input picks one accepted beat, and the wrapper notes its sector's tag (the tuser of the sector's first beat), its tlast and the number of beats inside the block ahead of it. The proof asserts that the output beat taken when that count reaches zero carries the noted tag and tlast, and that no beat leaves a block with no beat inside. Since any beat can be picked, beats leave in order, none is repeated, and a lost beat shifts every later one onto the wrong count. The input stream is free under the hold rule, ``m_axis_tready`` is free, and the registers take any APB4 access. The proof is bounded at 14 cycles, with BMC. A cut engine can return a window five cycles after its last beat, so the depth takes a sector of each form through the block after reset: the cover reaches a one-beat sector's beat leaving at step 8, the tlast beat of a two-beat sector at step 10 and the last beat of a three-beat sector closed at N_BITS without tlast at step 12. In a trial, step 15 alone took 110 s, and PDR had not closed after four minutes. The count ahead of the picked beat is spread over every slot of the block, which no short induction captures.

Beyond 14 cycles the claim rests on the unit proofs, composed by assume-guarantee. Each rule that a unit proof assumes of a neighbour is asserted in the proof of that neighbour:

===========================================================  ============================  ============================
rule at the interface                                        assumed by                    asserted by
===========================================================  ============================  ============================
a sample slot is released only while its window is closed,   det_windows, det_slots,       det_engine
and only once its output slot is free                        det_stream
windows open in an engine's two slots in turn, each into a   det_engine                    det_windows (turn), det_slots
released slot                                                                              (released slot)
a window closes once with a legal record, and no write       det_engine                    det_windows, det_slots
reaches a closed slot
an output slot becomes ready with the record of its          det_merge, det_stream         det_engine
window, holds it until the done and is free after it
the merge reads the slots in turn from beat 0, with the      det_engine                    det_merge
done on the last read
the input beat is held until taken                           det_windows, det_slots,       the source
                                                             det_stream
===========================================================  ============================  ============================

det_windows takes every beat into the window record of its number g, in engine g mod E and slot (g div E) mod 2, with its tag, beats, last and tlast. det_engine carries each record to the output slot of the same index. det_merge reads the slots in the order of g and gives each beat with the window's tag, and tlast on the last beat of a window that ended its sector on tlast. The chain is sound although the rules depend on each other. The slicer's outputs and the engines' outputs are flops, so their rules in a cycle depend only on earlier cycles, and the merge's reads depend on the engines' flops in the same cycle. Take the first cycle in which any rule fails. If a rule of a flop output fails, its unit saw only kept rules before, and if only a rule of the merge's reads fails, the merge saw kept rules up to that cycle, so in both cases one unit's proof has a counterexample. Every proof's assumptions can be met from any state by doing nothing (no release, no open, no read), so a trace that keeps them up to a cycle extends to one that keeps them for ever. det_engine is bounded at 64 cycles, so that link, and with it the chain, is proved for the first 64 cycles of an engine and argued after.

That no beat stays in the block forever is a liveness property, which these safety proofs do not give. det_latency gives it with the input never idle and the output never held.

Deliberate test bugs and covers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each proof has one deliberate test bug in ``formal/planted.tsv``, applied to a copy of the sources, and its proof must fail on it with a counterexample. Each proof also has a cover task under exactly the assumptions of its check.

==============  ==============================================================  ===============================================
proof           deliberate test bug                                             verdict on the copy
==============  ==============================================================  ===============================================
det_merge       the merge reads one beat past the end of every window           fails, ``a_read_in_order`` at step 2
det_handshake   the output queue drops its head whether or not it was taken     fails, ``a_output_held`` at step 5
det_windows     a sector closed at N_BITS without tlast is recorded as ended    fails, ``a_close_record`` at step 4
                on tlast
det_slots       the slicer takes a sample slot without waiting for its release  fails, ``a_no_close_when_closed`` at step 8
det_engine      the backward pass starts into an output slot that the merge     fails, ``a_output_held`` at step 34
                has not read
det_banks       a commit copies into the idle bank while its windows are in     fails, ``a_bank_held`` at step 9
                flight
det_stream      a window after the first of its sector takes its tag from its   fails, ``a_watched_beat`` at step 12
                own first beat
det_latency     the forward pass of a window waits until the backward pass has  fails, ``a_latency`` at step 82
                read all alpha of the window before
det_commit      a window leaves its bank's count only if it ended its sector    fails, ``a_commit_bound`` at step 83
                on tlast
==============  ==============================================================  ===============================================

==============  ==========================================================================================================
proof           covers reached
==============  ==========================================================================================================
det_merge       a window of W/8 beats without tlast is read to its end (step 3), the beat of a one-beat window with tlast
                leaves (step 4), and a picked beat leaves after waiting behind three others (step 7)
det_handshake   a held beat is taken (step 5), and a beat is held with the queue full (step 7)
det_windows     a one-beat sector (step 2), an early tlast after two beats (step 3), a sector closed at N_BITS without tlast
                (step 4) and a window closed by the one after it (step 4)
det_slots       each engine writes one slot while its other slot is closed (steps 4 and 5), and writes and opens a slot one
                or two cycles after its release (steps 6 and 7)
det_engine      each output slot is written for its second window after the merge has read its first (steps 55 and 63)
det_banks       a commit waits while both banks have windows in flight (step 6), each bank is copied in the cycle after its
                last window left (steps 6 and 9), and a window opens on the idle bank (step 4)
det_stream      the picked beat leaves as a one-beat sector (step 8), as the tlast beat of a longer sector (step 10) and as
                the last beat of a sector closed at N_BITS without tlast (step 12)
det_latency     the last beat of a sector leaves 69 cycles after its last input beat (step 96)
det_commit      a commit pending once the input has stopped copies 66 cycles later (step 75)
==============  ==========================================================================================================

Latency and commit bound
~~~~~~~~~~~~~~~~~~~~~~~~

Let C be the core beats of the sector's last window, A' = A (or 0 when that window is the sector's first), and D the cycles from the acceptance of the last input beat to the start of that window's forward pass. The forward pass then reads A' + 8C samples, the backward pass starts the cycle after it ends (the last window has no post samples) and takes 8C - 3 cycles, the branch metric pipeline, the recursion and the soft output add 17 cycles until the output slot is ready, and the merge reads the C beats one a cycle and puts the last on ``m_axis`` two cycles after its read. That gives

    L = D + A' + 17C + 16

when the merge and the output slot do not hold the backward pass. D is the wait for the forward unit, which may still be busy with the window before in the same engine. The rows of that window are all written by then, so it needs at most W + A more reads. With D = W + A, A' = A and C = W/8 we take as the bound

    L_max = W + 2A + 17 W/8 + 16

which is 74 cycles at the formal configuration and 680 at the default.

det_latency proves L_max at the formal configuration with the input never idle and ``m_axis_tready`` always high, the conditions under which :doc:`det_interface` specifies the latency. A free input picks the last beat of a sector as it is accepted, and the wrapper counts the beats inside the block up to it. The proof asserts that the count reaches zero, which is the sector's last output beat, at most L_max cycles after the pick. The registers are held idle in this proof, because they steer only the parameters and the bank bit, which reach no control. It is bounded at 110 cycles with BMC, so every sector whose last beat is accepted by step 36 is checked to its end. The longest latency found is 69 cycles, in the cover's trace: three one-beat sectors and then two full-length sectors back to back from reset, the second of which ends at step 27. A bound of 66 fails at step 93 on a similar run. In these runs the slicer waits for released slots from step 7 on, so the block is as full as it gets early. That sectors further from reset do no worse is argued, not proved: a sector's last window waits for at most one window in its engine's forward unit and one in its backward unit, whatever came before. PDR had not closed on this property after six minutes, and with a free input BMC needed more than a minute a step past 77 cycles.

``make det-perf`` measured 465 cycles over 200 back-to-back sectors at the default, against 680 from L_max and the 600 cycles of :doc:`det_interface`. The formula takes the forward unit busy for a whole window, while the measurement puts D at 9 cycles, so the proved bound does not show the 600-cycle figure at the default. That figure rests on the measurement.

det_commit shows that a pending commit copies within L_max + 1 = 75 cycles once the input stops. The input is never idle until a free input stops it, in a cycle in which no sector is open and no beat waits, and it stays idle from then on. ``m_axis_tready`` is always high and the registers take any APB4 access, so a commit can be written at any time. The wrapper counts the cycles in which a commit is pending and not copying, from the stop or from the write if that comes later, and asserts that the count stays within 75. The reason is that det_banks copies as soon as the idle bank has no window in flight, and every window has left within L_max of the last input beat. The proof is bounded at 100 cycles, so a stop up to step 25 is checked to the end of the wait. The bound needs the stop to follow a sector end. If the input stops inside a sector that took the idle bank, the sector's last window never closes and the commit waits for the next beat.

What is argued only
~~~~~~~~~~~~~~~~~~~

* The beat order end to end after the first 64 cycles of an engine, where det_engine stops, and on the whole block after 14 cycles, where det_stream stops.
* The latency and commit bounds beyond the depths of their proofs, with an input that idles before the stop, and with the output held. With the output held there is no bound, and the beats wait as det_handshake shows.
* The formula L_max at other configurations. The brd_det_top checker asserts it in simulation.
* The input stream's hold rule binds the source. det_windows, det_slots and det_stream assume it, and the brd_det_in checker asserts it of the testbench.
* The limit of windows in flight, as argued above.
* Everything is proved at the formal configuration only.

The proved rules are also assertions of the bound checkers: the brd_det_out checker asserts the window order with tags and tlast and the output hold, the brd_det_engine checker that a sample slot is not written after its window closed or while its backward pass reads it, nor closed again before its release, and the brd_det_regs checker the bank counts, the copy only with no window in flight and the copy of a pending commit into a free idle bank. The brd_det_top checker keeps the beats inside the block in a queue and asserts that every output beat is the oldest of them, with its sector's tag and its tlast, and that no beat leaves an empty block. It also asserts L_max for every sector during whose latency ``m_axis_tready`` stays high, and COMMIT_BOUND = L_max + 1 on the cycles a commit stays pending while no beat is accepted, no sector is open and the output is not held. Of the tests, only the perf test at the default never holds the output, so only it checks the latency bound, at 680 cycles.

Equalizer proofs
----------------

The framing, sector order, credit, port and loop rules of brd_eq_top are proved at an equalizer configuration small enough for the solvers: ADC_W = 6, OUT_W = 6, N_TAPS = 6, INTERP_TAPS = 4 and N_BITS = 16, set in ``formal/eq/brd_eq_formal_cfg_pkg.sv``. A sector then has two output beats. Every read takes its READ_BEATS_MAX from a free register value of 1 to 4, so reads end on tlast or at one to four beats without it. The wrappers are in ``formal/eq/`` and the proofs are listed in ``formal/eq/eq_formal.mk``, which ``formal/formal.mk`` includes and which also lets the runs find their ``.sby`` files in ``formal/eq``. The rows of their deliberate test bugs are in the same table as the others.

``formal/eq/brd_formal_eq_frame.sv`` holds brd_eq_in, brd_eq_out, brd_eq_interp and brd_eq_fir as RTL for eq_order, eq_credit and eq_handshake, and eq_handshake adds brd_eq_regs and brd_rst_sync. ``formal/eq/brd_formal_eq_loop.sv`` holds brd_eq_nco. All four proofs are unbounded.

==============  ==============  ==========================================================  ======================  =========
proof           units           what is proved                                              method                  time
==============  ==============  ==========================================================  ======================  =========
eq_loop         brd_eq_nco      the step into beat m takes the error of beat m - D_T of     k-induction, 3 steps    223 s
                                the loop's own read with its value, no error of another
                                read enters the error queue, and no queued error is taken
                                by the step of another beat
eq_order        brd_eq_in,      every accepted input beat reaches the NCO with the slot,    k-induction, 1 step     182 s
                brd_eq_out,     first, last and length error flags of a reference
                brd_eq_interp,  framing (tlast, or beat READ_BEATS_MAX - 1 without it),
                brd_eq_fir      every output beat belongs to the oldest read whose sector
                                has not left and carries its tag, tlast comes after
                                exactly the beats of the read's outcome, and a held beat
                                stays offered with its tag, in every cycle and for every
                                read, a read that reuses a parameter slot included
eq_credit       same as         the output queue is never written when full, at most 64     k-induction, 2 steps    118 s
                eq_order        credits are taken, and every credit taken is a beat or
                                token in flight, a formed beat waiting or pushed, or a
                                beat in the queue
eq_handshake    same, with      s_axis_tready, m_axis_tvalid and apb_pready are low in      k-induction, 2 steps    37 s
                brd_eq_regs     reset, and an offered beat that is held keeps its data and
                                tlast while it is offered, with reset asserted at any time
==============  ==============  ==========================================================  ======================  =========

The times are wall-clock times of the check tasks (``make formal-<name>``) in one run of all twelve runs of these proofs, three at a time, on the shared 8-core machine at a load of 25 to 30. The covers of eq_order and eq_credit took 321 s and 266 s in that run, and 360 s and 413 s in earlier runs at a load of 40 to 50, so those two proofs have a wall-clock limit of 900 s and the other two keep theirs (600 s and 300 s).

Units cut to models
~~~~~~~~~~~~~~~~~~~

Every unit that a wrapper leaves out is replaced by free inputs. Where a free input could do what the real unit never does, the wrapper holds it to the unit's rule, and that rule is a cut: the proof holds only as far as the real unit keeps it. The table lists every cut of the four proofs and what checks the rule outside them. A free input without a rule (the samples, the coefficient set, the register values) is no cut, because it allows every value the unit could give.

==========================  ========================================================  ====================  ====================================================
unit                        rule the free inputs are held to                          proofs                checked outside the proofs
==========================  ========================================================  ====================  ====================================================
brd_eq_nco                  it takes the beats of one read at a time and none after   eq_order, eq_credit,  the brd_eq_nco checker asserts the issue only
                            the read's last until its end token, forms beats only     eq_handshake          against a credit and the record order (beats 0 to M
                            once a beat of the read is in, at most 4 a read (24 in                          - 1 of a read, then its end token with M). The rest
                            eq_credit), sends the end token only after the last beat                        is argued.
                            is in, issues only against a credit, and gives beat m
                            the number m and the end token the number of beats
                            formed
issue stages of brd_eq_nco  every beat or token reaches brd_eq_interp two cycles      eq_order, eq_credit,  argued from the two registers of the issue path
                            after its issue, in order                                 eq_handshake
brd_eq_sync                 one outcome a read, in the cycle its deciding beat or     eq_order, eq_credit,  brd_eq_formal_rules_checker asserts that every
                            token leaves the delay line of brd_eq_out: found at a     eq_handshake          outcome comes as its beat or token leaves the delay
                            beat with any offset, missed at a beat, or missed at the                        line, with that item's slot and beat, and never as
                            end token when the read has none yet                                            found at an end token. That a read has exactly one
                                                                                                            outcome is argued.
brd_eq_zps                  no result (``zps_out_valid`` low)                         eq_order, eq_credit,  nothing, because its results only write the phase
                                                                                      eq_handshake          and delta that the registers read back, which no
                                                                                                            proved rule reads
brd_eq_ted                  while the loop is set up for a read or runs it, every     eq_loop               argued. The brd_eq_nco checker asserts the result
                            error that carries the read's slot is an error of that                          (each step takes TE(m - D_T) of the loop's own
                            read, of a beat already issued, in beat order and one a                         read), not the rule.
                            beat
beat counter of brd_eq_nco  never reaches its top value, 2^17 - 1                     eq_loop               argued: READ_BEATS_MAX is at most 65,535 and T at
                                                                                                            least 15/16, so a read forms fewer beats
reset                       asserted in the first cycle only                          eq_loop, eq_order,    eq_handshake takes a reset at any time, for the port
                                                                                      eq_credit             rules only
==========================  ========================================================  ====================  ====================================================

The register values are free in every cycle in eq_order and eq_credit, with READ_BEATS_MAX from 1 to 4. That limit and the limit of beats a read in the NCO model are part of the configuration, not cuts.

Earlier forms of these proofs had more cuts, which are gone. The interpolator and the FIR were a fixed delay of 8 cycles, and they are now RTL, with free samples, phases and coefficient set. The LMS read-back was a model, and brd_eq_out now takes each coefficient set with its beat from brd_eq_fir, so it has no such port. eq_order had only one free bit of the tag and a queue of eight entries, and now all 16 bits of the tag are free and the queue has its 64 entries.

Loop error order
~~~~~~~~~~~~~~~~

A free input picks one timing error at the port, of any read. The wrapper notes its beat and value and whether it is an error of the loop's own read, and follows it into the error queue with the write pointer it takes. It asserts that only an error of the loop's own read enters the queue, that the step into beat m finds the picked error at the head of the queue with its value when the error is of beat m - D_T, and that no step of another beat takes it. Since any error can be picked, every step takes exactly the error of beat m - D_T. The step reads the error from the head register of the queue, so the proof checks the picked error there. It closes by k-induction at 3 steps with lemmas on the queue (its count, pointers, the head register, which holds the entry at the read pointer, and the beats it holds, from the one the next step takes to the last pushed), on the beats issued and reserved in the loop, and on the place of the picked error. Its base task, a bounded run of 40 cycles without the lemmas, reaches the first step that takes an error (beat D_T = 32), so that its deliberate test bug fails with a trace.

Sector order
~~~~~~~~~~~~

A reference framing in the wrapper splits the input stream into reads as :doc:`eq_interface` defines them and gives each read the next slot in turn. eq_order asserts that brd_eq_in hands every accepted beat to the NCO with exactly those flags.

For the sectors we number the reads modulo 8 and count them at six points: in at the first input beat, opened and ended at the NCO, closed as the end token leaves the delay line, taken with the last beat of the sector, and freed with the slot. Under the number of each read the wrapper keeps the tag of its first beat, the beats the NCO formed and the mark outcome. At every output beat the proof asserts that a read is open and that the beat carries the tag of the oldest read not yet taken. It also asserts that the read's outcome is known and that tlast comes on beat max(1, ceil(n / 8)) of the sector, at most N_BITS / 8, for a read that found its mark (n the data samples formed after the mark), or on the first beat for a miss. For example, a read whose mark ends at sample 2 of beat 1 of four formed beats has n = 32 - 1 - 10 = 21, so its sector has three beats, cut to the two of N_BITS = 16. So no sector is lost, repeated or taken out of order, and none carries the tag of another read, also when its slot was used before.

The proof closes by k-induction at one step with the lemmas below, so it holds in every cycle after reset and for every read, whatever reads came before it. Each lemma is an assertion of the wrapper.

==========================================  =============================================================================
lemmas                                      what they state
==========================================  =============================================================================
l_in_frame                                  brd_eq_in frames the stream as the reference does
l_counts, l_release                         at most four reads are in flight, the six counts keep their order, a read is
                                            freed in the cycle it is both closed and taken, and a release names the slot
                                            of the oldest read
l_slots                                     the busy, closed and taken flags of every slot and the tag it holds are those
                                            of the read in flight that owns it, a closed read knows its outcome and a
                                            read behind the exit does not
l_stage, l_input_open, l_input_closed,      the input stage and the NCO model hold the newest reads, with a first beat
l_nco                                       waiting in the stage or taken by the NCO
l_pipe                                      every beat and end token from the issue to the exit of the delay line (the
                                            issue stages, the interpolator, the FIR and the delay line) carries the read
                                            and beat number that the items ahead of it give, and every end token the beats
                                            formed
l_mark, l_started, l_emitted, l_pending     the outcome store and the sector state of brd_eq_out (started, beats formed,
                                            complete and the pending beat) follow the outcome and the beats of the read
                                            at the exit
l_entries, l_sent, l_fifo                   every formed beat not yet taken, from the head through the queue and the push
                                            stage to the pending beat, belongs to the read that the tlast beats ahead of
                                            it give, a closed read has its whole sector there, and the read at the exit
                                            has one beat for each beat it formed
==========================================  =============================================================================

The check task runs smtbmc with bitwuzla, which closed the induction in 88 s in a trial on the loaded machine, where yices had taken 629 s. The base task, a bounded run of 24 cycles without the lemmas, reaches the first sector (21 cycles after reset), so that the deliberate test bug fails a property with a trace.

The proof runs with the output queue of 64 entries that brd_eq_out has. By l_entries it never holds more than two beats for each of at most four reads, so it is never written when full (``a_queue_room``).

The sectors task of the covers reaches the sector of a sync miss and of a read closed at READ_BEATS_MAX without tlast at step 21, of a short read and of a read whose mark ends its last formed beat at step 22, and a full sector at step 23. It also reaches the first beat of a read into a slot that an earlier read used (step 22). The reuse task reaches the sector of such a read leaving at step 43. It checks only from step 43 on (sby's ``skip``), because the solver spent over nine minutes on step 40 without an answer. A trace that reaches the sector at step k can wait one more cycle at the start, so the skip hides no earlier reach that a later step would not show. Two more faults, each tried once on a copy against the earlier bounded form of this proof, failed it too: a read not closed at READ_BEATS_MAX (``a_in_frame`` at step 2) and a sector closed after its first beat (``a_sector_beats`` at step 22).

Credit
~~~~~~

eq_credit runs the same wrapper with sectors of 128 bits (16 beats) and up to 24 beats a read, so that four reads in flight can take all 64 credits. It proves by k-induction at 2 steps that the credit count equals the beats and tokens from the issue to the exit of the delay line, plus a formed beat waiting for its push, the push stage, the queue and its head, that the NCO sees a credit only while the count is below 64, and that the queue is never written when full. The queue holds 64 entries and its head, so the credit keeps one entry spare. Its base task runs 30 cycles without the lemmas. Every credit is one issued beat or token, so the cover needs at least 64 issues and is reached at step 73. Its search skips the first 73 steps (sby's ``skip``). With the interpolator and the FIR as RTL, a search that skipped 70 steps was still at step 72 after 600 s, and with the skip of 73 it took 413 s. As for the reuse cover, a trace can wait at the start, so a later reach shows any earlier one.

Ports
~~~~~

eq_handshake drives the reset through brd_rst_sync from a free input, low in the first cycle and free after that, and adds brd_eq_regs for ``apb_pready``. The beat held at the head of the output queue keeps its data and tlast while it stays offered. That it stays offered and keeps its tuser depends on the slot of its read, and is asserted by eq_order.

Deliberate test bugs and covers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============  ==============================================================  ===============================================
proof           deliberate test bug                                             verdict on the copy
==============  ==============================================================  ===============================================
eq_loop         the loop steps beat m with the error of beat m - D_T + 1        fails, ``a_no_other`` at step 35 of the base task
eq_order        a read's slot is freed at its close before its sector is taken  fails, ``a_sector_tag`` at step 21 of the base task
eq_credit       every beat leaving the delay line gives its credit back,        fails, ``a_credit_bound`` at step 22 of the base task
                formed or not
eq_handshake    ``s_axis_tready`` is high in reset, where the slots read as     fails, ``a_reset_ports`` at step 0
                free
==============  ==============================================================  ===============================================

==============  ==========================================================================================================
proof           covers reached
==============  ==========================================================================================================
eq_loop         the step into beat 32 takes the picked error (step 36), and an error of another slot arrives while the loop
                runs (step 4)
eq_order        the sector of a sync miss and of a read closed at READ_BEATS_MAX without tlast (step 21), of a short read
                and of a read whose mark ends its last formed beat (step 22), a full sector (step 23), the first beat of a
                read into a slot used before (step 22), and the sector of such a read (step 43, reuse task)
eq_credit       the NCO holds a beat for want of credit with all 64 credits taken (step 73)
eq_handshake    a held beat is taken (step 24), a reset meets an offered beat (step 24), and an input beat is taken in the
                first cycle after that reset (step 27)
==============  ==========================================================================================================

What is argued only
~~~~~~~~~~~~~~~~~~~

* The rules of the cuts in `Units cut to models`_, each as far as its last column says.
* Everything is proved at the formal configuration only, the credit at sectors of 128 bits.

The proved rules are also assertions of the bound checkers. The brd_eq_out checker asserts the output hold with tuser, the sector order by tag, the queue bound and the credit bound, the brd_eq_in checker the framing and the reset rule of ``s_axis_tready``, the port checker the reset rules of all three ports, and the brd_eq_nco checker the loop error. ``dv/eq/checkers/brd_eq_formal_rules_checker.sv`` adds the sector length of every read from its outcome and formed beats, the credit count, the full queue and the timing of the mark outcome. It is bound through ``dv/eq/checkers/checkers.f`` in the top-level tests, and it passed the top-level events test (seed 2) in the simulator. The back testbench has a file list of its own without it. We ran that testbench once with the checker added to a copy of its list (seeds 1 and 2), and it passed.
