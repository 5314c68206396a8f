Verification
============

The decoder is verified at the top level by one SystemVerilog testbench, ``brd_tb``, which drives ``brd_top`` through its three ports and compares everything that comes out with the C reference model. The testbench and its tests are written from :doc:`interface` and :doc:`algorithm` alone. Expected data beats and status fields come only from the model in fixed-point mode, called through DPI-C. Register behaviour is checked against the register table of :doc:`interface`.

Testbench
---------

The testbench is a plain module with tasks and a few classes. It uses no UVM and no ``randomize()``, so the same sources build in the simulator and in Verilator (``--binary --timing``). All stream gaps, stalls, tags and test choices come from a seeded generator inside the testbench, so a seed gives the same stimulus in both simulators. Bulk data (channel symbols) comes from the model.

=====================  ======================================================================
part                   what it does
=====================  ======================================================================
clock and reset        one clock, ``rst_n`` asserted at time 1 and released away from a clock edge. The testbench tracks the two-stage synchronizer, so it knows the first cycle in which the block is out of reset.
detector model         streams each sector's input beats into ``s_axis`` in order, with a random idle cycle before a beat at the idle percentage. The tag is on ``tuser`` of the first beat. Other beats carry a random ``tuser``, and the four ignored bits of every beat are random, to show that the block ignores them. ``tvalid`` is never withdrawn before a beat is taken.
output monitor         drives ``m_axis_tready`` low at the stall percentage and passes every accepted beat to the scoreboard.
scoreboard             compares each sector in arrival order: every data beat, then every status field, and ``tlast`` and ``tuser`` high on the status beat alone. It prints one line per sector.
APB master             read and write tasks with byte strobes, returning PRDATA and PSLVERR. Tests use them to set OFFSET, LIMIT, CTRL and the retry registers and to read ID, STATUS and the counters.
attempt monitor        records the cycle of every ``term_sched_start`` and ``term_sched_stop`` pulse on the ports of brd_term, through hierarchical references to the instance ``u_term``. These two pulses are the only internal signals the testbench looks at. ``reg_decode`` uses them to know which sector is taken up, the port monitor to tell a reset during an attempt, and the performance tests to time each sector's output from its last stop decision.
port monitor           follows what the ports show: the beats taken of the sector being received, the sectors in the block (closed at the input, status beat not yet taken), the data beats taken of the sector being output, and every APB access. It checks each access against a shadow of the register map and samples the cover points.
watchdog               fails the run with ``TEST FAILED: watchdog`` when the cycle count passes a budget. Every queued sector adds twice its load, its worst-case iterations at twice the edge count plus 400 cycles each, and its output, scaled for gaps and stalls.
reference model        ``dv/model`` in fixed-point mode. The testbench loads the code table of the configuration (``dv/cfg/code_z<Z>_c<NB_COLS>.txt``) and first checks that the model's coefficients equal ``edge_coef`` of the testbench package for every block.
=====================  ======================================================================

Each sector record keeps the register values it is decoded with. Most tests write the registers while no sector is in flight, or at a point where the sampling rule of :doc:`interface` fixes which values each sector takes. ``reg_decode`` instead writes during attempts and lets the model decode each sector only when the block takes it up, with the values held at that moment. Either way the model decodes with the values the block sampled.

Beyond the scoreboard the testbench checks these rules of :doc:`interface` on every cycle:

* ``s_axis_tready``, ``m_axis_tvalid`` and ``apb_pready`` are low in every cycle in which the block is in reset.
* Outside reset ``m_axis_tvalid`` and ``s_axis_tready`` are never unknown, and a valid output beat has no unknown bit.
* An output beat held by back-pressure keeps its data, ``tlast`` and ``tuser`` until it is taken.
* Every APB access completes without wait states and its response has no unknown bit.
* Every APB access gets the response that the register map gives. Reads of unmapped and unaligned addresses return zero with PSLVERR, and writes to unmapped or read-only registers and writes whose merged word is illegal are refused. ID, CTRL, OFFSET, LIMIT, RETRY_OFFSET and RETRY_LIMIT read back their reset value or the last write the block took. The map gives no outcome for a write to an unaligned address or for a LIMIT or RETRY_LIMIT word with bits set above bit 4 and a nonzero limit field, so these two are not checked.
* At the end of a test SECTOR_COUNT, FAILURE_COUNT and LENGTH_ERROR_COUNT equal the status beats the scoreboard took since the last reset or clear.

Sector classes
--------------

A test asks for a sector of a class and an outcome. The testbench draws model seeds until the model, decoding with the test's register values, gives that outcome, and fails the run if 40 seeds do not. So each test keeps its purpose at every configuration and every seed. All channels are BPSK over AWGN with QSCALE = 2, as :doc:`algorithm` describes.

=================  =============================================================  =========================================
class              built as                                                        outcome asked for
=================  =============================================================  =========================================
awgn               random codeword at 4.5 dB                                       decoded and converged, first attempt
awgn_fail          random codeword at 2.0 dB                                       not converged
awgn_retry         random codeword at 4.5 dB, limit 1, retry enabled               converged in the retry
awgn_retry_offset  random codeword at 4.2 dB, limit 1, retry enabled               retried, converged or not, and an output
                                                                                   that changes when the retry takes the
                                                                                   first attempt's offset
awgn_decoded       random codeword at 3.6 to 4.2 dB                                decoded (the model decodes it again at
                                                                                   take-up with the sampled values)
awgn_1             random codeword at 4.5 dB (5.5 dB at the default code)          converged in exactly 1 iteration
awgn_3             random codeword at 4.4 dB                                       converged in exactly 3 iterations
awgn_4, awgn_2     random codeword at 4.3 dB and at 5.0 dB                         converged in exactly 4 and exactly 2
                                                                                   iterations
awgn_any           random codeword at 3.5 to 6.0 dB (4.4 dB in ``perf_mixed``)     any
clean              random codeword at 12 dB                                        zero channel syndrome, not decoded
zero_sat           all-zero codeword, every reliability 63                         zero channel syndrome, not decoded
zero_sat_flip      zero_sat with 8 symbols given a wrong hard decision whose       any
                   true value has reliability 4 to 7
burst              random codeword at 5.5 dB with 64 consecutive erased symbols    any
                   (N/4 symbols in the formal configuration, which has 16)
tie                random codeword at 4.5 dB, four deviations tied across the      any
                   truncation boundary in every symbol
noise              random hard decisions and reliabilities, not a codeword         any (not converged in ``no_converge``)
=================  =============================================================  =========================================

At the default code a converging sector at 4.5 dB takes two or three iterations, and at Z = 32 one to five.

Tests
-----

A test is chosen with ``+TEST=<name>``. Every test starts with a reset, programs its registers and reads them back, streams its sectors, waits for every status, checks the counters and prints ``TEST PASSED`` as its last line. The sector counts below are for the default code, with the counts for Z of 64 and below in parentheses.

================  ==================================================================================  ===============================  ==================
test              what it does                                                                        requirement or corner case       design review
================  ==================================================================================  ===============================  ==================
converge          2 (8) awgn sectors back to back, no idle cycles, 25% stalls                         decoding, output, bit-exactness  R1, R2, R3
allzero_sat       zero_sat, 1 (4) zero_sat_flip, zero_sat                                             all-zero codeword at saturation  R10
fail_limit        2 (6) awgn_fail sectors at a limit of 1 or 2, reported with converged low and the   termination, failed sectors      R5
                  exact unsatisfied count
zero_syndrome     3 (8) clean sectors with 50% stalls                                                 stop before the first iteration  R12
mixed             two phases with different OFFSET and LIMIT, each a shuffled mix of the classes      all of the above, offset         R7, R9
                  above, 20% idle and 30% stalls
retry             1 (4) awgn_retry, then awgn_fail and clean, retry offset 4 and retry limit 6 (10)   retry without reload             R5, R7
retry_offset      1 (3) pairs of awgn_retry_offset sectors, one converging in the retry and one       retry with its own offset        R5, R7
                  not, at the reset OFFSET (0), limit 1, retry offset 12 and retry limit 6
corners           burst, tie, awgn_fail then clean, at a limit of 5 (12)                              erasure burst, ties at the       R6
                                                                                                      boundary, failed sector then
                                                                                                      a clean one
no_converge       1 (3) noise sectors, each run to its limit (20, the reset value, or 31 at small     never-converging sector
                  sizes) and followed by a clean sector, then one awgn sector                         followed by a clean one
framing           early tlast, missing tlast and a one-beat sector, each followed by a good sector    framing errors, length_error     R8, R10
reset_mid         four resets under traffic: while awgn_fail decodes with an awgn sector half         reset mid-decode with the next
                  loaded, while a status beat is held by back-pressure, halfway through the data      sector half loaded, reset
                  beats of a sector, and with a first sector half loaded. In the first cycle out of   mid-load and mid-output, access
                  reset the detector model offers the first beat of a clean sector, which must be     on every port in the first
                  taken, ``m_axis_tready`` is high with no valid beat, and an APB read of ID starts.  cycle after reset
                  Then register and counter reset values, and a clean and an awgn sector
reg_update        two awgn_fail sectors. New OFFSET and LIMIT are written once the first sector       register sampling per sector     R7
                  is loaded and the second is half loaded, so the first keeps the old values and
                  the second takes the new ones
reg_decode        4 (10) awgn_decoded sectors, 20% stalls. Early in most attempts, first or retry,    register writes during           R5, R7
                  one to four writes of random registers (one in ten an illegal value that must be    decoding
                  refused) and a STATUS read that must show decoding. A write inside an attempt
                  can only reach the next sector taken up, so each sector is decoded by the model
                  at the ``term_sched_start`` that takes it up, with the values held then. The run
                  fails if no sector would have decoded differently with the previous sector's
                  values, so a seed without a telling sector is reported.
regs              reset values, ID, unmapped and read-only accesses with PSLVERR, illegal values,     control registers
                  byte strobes, CTRL fields, counters after traffic, CLEAR, and a CLEAR written in
                  the cycle a status beat is accepted, which must leave SECTOR_COUNT at 1
random            2 (6) phases, each with random OFFSET, LIMIT (up to 31 at small sizes), retry       all of the above at random       R5, R7, R8
                  enable, retry offset and retry limit, and one to two (four) sectors of random
                  classes, one in ten with a framing error. Idle and stall percentages are random
counter_timing    18 sectors at a limit of 1, each status beat held and then taken in a cycle c that  counter timing, a clear meeting
                  the test chooses: twelve awgn_fail sectors with a missing tlast, then three pairs   an increment, all three channel
                  of such a sector and a clean one. The first status beat waits until the first beat  buffers busy
                  of the fourth sector is held with three sectors in the block. SECTOR_COUNT,
                  FAILURE_COUNT and LENGTH_ERROR_COUNT are each read with the access phase in cycle
                  c, c+1, c+2 and c+3. CLEAR is written with the access phase in cycle c, c+1 and
                  c+2, after a failed and after a converged sector, and the three counters are read
                  back.
first_access      for each of the ten registers, a reset while the block is idle and a read in the    access on every register in the
                  first cycle after it, then another reset and a write. Before each reset OFFSET,     first cycle after reset, reset
                  LIMIT, CTRL and the retry registers hold other values than their reset values, and  while idle
                  before each counter read an awgn_fail sector with a missing tlast leaves every
                  counter at 1. A read must give the reset value, and a write must be taken and read
                  back, or refused at a read-only register. Then an unaligned read, two byte-strobe
                  writes, and a clean and an awgn_fail sector
outcomes          an awgn_fail sector at a limit of 1 with the retry off, then with the retry on at   iteration counts and retry
                  a limit of 3 an awgn_1 and an awgn_3 sector, which converge in one iteration and    outcomes of the cover points
                  exactly at the limit and need no retry
perf_fixed        200 awgn_3 sectors at the reset register values, input never idle, output never     cycles per iteration, output     R4, R11
                  held. Fails above 1,900 cycles per iteration or 700 cycles of output latency        latency
perf_mixed        200 awgn_any sectors at 4.4 dB, same stream. Reports the throughput and the         throughput at three average      R11
                  average iterations, and fails on output latency only                                iterations
perf_alternating  200 sectors, awgn_4 and awgn_2 in turn, same stream. Fails below 3.0 Gb/s or        throughput, output latency       R15
                  above 700 cycles of output latency
================  ==================================================================================  ===============================  ==================

The three ``perf_`` tests run at the default configuration only and refuse any other.

``counter_timing`` reads the counter rule of :doc:`interface` as follows. A status beat accepted in cycle c counts in cycle c+1, and, like a write whose access phase is in cycle c+1, the new count holds from cycle c+2. A counter read returns the count of its access phase, so a read in c or c+1 gives the old count and one in c+2 or later the new count. A clear in c is followed by the increment and a clear in c+1 meets it, so both leave 1 in every counter the beat moves and 0 in the others, and a clear in c+2 leaves 0 in all three. To put an access on an exact cycle, the output monitor holds the status beat and takes it in the cycle the test chooses, and the test starts the access in the cycle before its access phase.

Cover points
------------

The cover points of the test plan are covergroups and cover properties in the testbench (``dv/tb/brd_tb_cover.svh``). They see only what the port monitor, the attempt monitor and the sector records see. Points inside the units, such as the waits of the scheduler, the tie inside the VNU and the buffer states, are cover statements of the bound checkers. Every bin is meant to be hit. Verilator counts covergroup bins and plain crosses but ignores ``binsof``, so where a cross would hold pairs that cannot occur, such as a failed sector below its limit, the legal pairs are written as the bins of one coverpoint instead.

A status beat is classed against the limit of its reported attempt, which is LIMIT, or RETRY_LIMIT for a retry. A failed attempt always runs to its limit, so the bins of a failed sector name that limit: 1, 2 to 30, or 31. A converged sector counts as at the limit before it counts as in one iteration, which matters only at a limit of 1. The retry bins are disabled (the first attempt failed with the retry off), not_needed (the retry on and the first attempt converged), converged and failed (the retry ran). A sector that is not decoded has no retry bin.

An input symbol is classed by the two reliabilities on either side of the truncation boundary, the n_m - 1 smallest of its 15 after saturation to W_M bits against the next one. A tie is counted apart at 0 (erasures) and at MSG_MAX (saturated sectors).

The block state at a reset is taken in the cycle before ``rst_n`` falls, and more than one flag can be set: idle (no sector in the block or at the input, no attempt running and no valid output beat), loading (part of a sector taken), decoding (an attempt started and not stopped) and outputting (a data beat of the sector taken, or an output beat valid). The reset at the start of a test is not counted, because the block has not yet run.

A delay is counted from the cycle in which a status beat is accepted to the access phase of a register access. A counter read is counted only when the beat moves that counter, so FAILURE_COUNT needs a failed sector and LENGTH_ERROR_COUNT one with a length error.

====================================================  ==============================================  ==========================================================
point                                                 bins                                            hit at z32_p8 by
====================================================  ==============================================  ==========================================================
``sector_status_group.iterations_and_outcome``        not_decoded, converged_in_one,                  ``outcomes`` (converged_in_one, converged_at_limit,
                                                      converged_between, converged_at_limit,          failed_at_one), ``counter_timing`` (failed_at_one),
                                                      failed_at_one, failed_between,                  ``no_converge`` (failed_at_maximum), most tests (the
                                                      failed_at_maximum                               others)
``sector_status_group.retry``                         disabled, not_needed, converged, failed         ``outcomes`` (disabled, not_needed), ``retry`` and
                                                                                                      ``retry_offset`` (converged, failed)
``input_framing_group.framing``                       full, early_tlast, one_beat, missing_tlast      ``framing``
``input_symbol_group.truncation_boundary``            distinct, tie, zero_tie, saturated_tie          ``corners`` (zero_tie from its burst), ``allzero_sat``
                                                                                                      (saturated_tie), most tests (the others)
``input_idle_in_sector``                              property                                        tests with idle cycles, such as ``corners`` and
                                                                                                      ``outcomes``
``input_held_three_sectors``                          property                                        ``counter_timing``, and ``mixed`` and ``converge`` among
                                                                                                      others
``output_data_back_pressure``                         property                                        tests with stalls, such as ``converge`` and
                                                                                                      ``counter_timing``
``output_status_back_pressure``                       property                                        ``counter_timing``, ``regs``, ``reset_mid``
``reset_group``                                       idle, loading, decoding and outputting, one     ``first_access`` (idle), ``reset_mid`` (the others)
                                                      bin each
``register_access_group.register_by_direction``       each of the ten registers and an unmapped       ``regs`` (unmapped address), ``first_access`` and ``regs``
                                                      address, read and written                       (read-only registers written), most tests (the others)
``register_access_group.unaligned``                   read                                            ``first_access``
``register_write_group.register_by_response``         each read-write register, accepted and refused  ``regs`` (refused), most tests (accepted)
``register_write_group.strobes``                      full_legal, full_illegal, partial_legal,        ``regs``, ``first_access`` (partial_legal)
                                                      partial_illegal, illegal_bytes_masked, none
``first_cycle_access_group.register_by_direction``    each of the ten registers, read and written     ``first_access``
``counter_read_group.counter_by_delay``               SECTOR_COUNT, FAILURE_COUNT and                 ``counter_timing``
                                                      LENGTH_ERROR_COUNT, each at a delay of 0, 1, 2
                                                      and 3
``counter_clear_group.delay_by_outcome``              a delay of 0, 1 and 2, each after a converged   ``counter_timing``
                                                      and after a failed sector
====================================================  ==============================================  ==========================================================

The coverpoints that a cross is built from have the same bins and are hit by the same runs. All 148 bins and properties were hit by the 20 z32_p8 lines of ``dv/tests/top.list``, each run with ``make coverage-run`` on the Verilator build of ``make coverage-build``, merged with ``verilator_coverage --write`` and read from the merged file. ``counter_timing``, ``first_access``, ``regs``, ``reset_mid``, ``framing`` and ``no_converge`` each hit bins that no other z32_p8 line hits, so the coverage runs must include them. ``outcomes`` is the only line that aims at converged_at_limit and not_needed, which otherwise only the seeds of ``random`` and ``retry_offset`` happen to reach. The z16_p16 and default lines were not run in Verilator.

Performance
-----------

The performance tests keep two sectors queued in the detector model, so the input is never idle, and hold ``m_axis_tready`` high. Each run fails if it sees a cycle with no input beat between the first and the last beat, or an output beat held. A figure is taken over one of two windows, chosen with ``+PERF_WINDOW``:

* ``full`` (the default) runs from the cycle of the first input beat to the cycle of the last status beat, inclusive, and counts every sector and iteration. It includes the first sector's load and the last sector's output, so it is slightly pessimistic.
* ``steady`` runs from the first status beat to the last one and counts the sectors after the first with their iterations. It leaves out the first sector's load (4,560 cycles), which a run of 12 sectors could not carry under the 1,900 limit, and is used by the short runs of the test list.

Cycles per iteration are the window's cycles over its iterations. Throughput is the window's sectors times 36,480 coded bits, over its cycles at 480 MHz. The output latency of a decoded sector is the cycle of its status beat minus the cycle of the ``term_sched_stop`` pulse of its last attempt, and every decoded sector is checked against 700 cycles.

``make perf`` runs the three tests at 200 sectors with the full window, seed 1 and a random start value, and prints each figure on a line of its own, with the wall-clock time of each run. ``make -j3 perf`` runs them side by side. The results below are from ``make -j2 perf`` on commit 69fc326, the RTL as it ships. The first runs, made before each channel buffer got its own write stage and before the group factor of ``brd_vnu_coef`` was read as a row, gave the same figures and the same cycle counts.

=====================================================  ===================  ======================================
figure                                                 target               measured
=====================================================  ===================  ======================================
cycles per iteration, 200 sectors of exactly three     at most 1,900        1,789.2 (1,073,492 cycles, 600
iterations (``perf_fixed``)                                                 iterations)
throughput at 4.4 dB (``perf_mixed``)                  reported             3.163 Gb/s at 3.10 iterations a sector
throughput, exactly four and two iterations in turn    at least 3.0 Gb/s    3.262 Gb/s at 3.00 iterations a sector
(``perf_alternating``)
worst output latency after the last stop decision      at most 700 cycles   520 cycles in each of the three runs
=====================================================  ===================  ======================================

Each 200-sector run simulates about 1.1 million cycles. With ``make -j3 perf`` and each run on a core of its own, they took 224 s to 230 s of wall-clock time, and about 7 minutes each when the machine was heavily loaded by other work. On commit 69fc326, two at a time on a shared machine with a layout running beside them, they took 292 s (``perf_mixed``), 332 s (``perf_fixed``) and 346 s (``perf_alternating``). The short runs of the test list measure 1,780.7 cycles per iteration over 11 steady sectors (``perf_fixed``, 12 sectors) and about 3.28 Gb/s (``perf_alternating``, 13 sectors), and take under a minute each.

Configurations
--------------

``CFG=default`` builds the shipped configuration. The others are in ``dv/cfg``, each a ``brd_cfg_pkg`` and a generated code package listed in ``dv/cfg/<name>.f``. Every configuration runs ``mixed`` or ``random`` or both in the test list, so sectors follow each other across iteration and sector boundaries at every size. N_M and W_M are each tried at both ends of their range and in the middle, in corner pairs around the default, not in every combination.

=============  ===  ==  =======  ===  ===  ===========================================================  ==============
name           Z    P   NB_COLS  N_M  W_M  why                                                          design review
=============  ===  ==  =======  ===  ===  ===========================================================  ==============
default        304  16  30       6    6    the shipped build                                            R1, R2
z64_p16        64   16  30       6    6    four groups a layer at the full lane count
z48_p16        48   16  30       6    6    Z/P odd, Z not a multiple of 16                              R1
z32_p8         32   8   30       6    6    the layout build, and P below 16 at the channel buffer       R12
z32_p4         32   4   30       6    6    smallest P                                                   R12
z24_p8         24   8   30       6    6    Z/P odd, Z not a multiple of 16                              R1
z16_p16        16   16  30       6    6    a layer of one group                                         R9
z8_p8          8    8   30       6    6    a layer of one group, K = 216 gives a half-filled beat       R9, R10
z8_p4          8    4   30       6    6    smallest Z with two groups a layer                           R10, R12
z4_p2_c4       4    2   4        4    6    the formal configuration, K = 4 in a single output beat      R9, R10
z32_p8_n4_w5   32   8   30       4    5    shortest lists, narrowest messages
z32_p8_n4_w7   32   8   30       4    7    shortest lists, widest messages
z32_p8_n10_w5  32   8   30       10   5    longest lists, narrowest messages
z32_p8_n10_w7  32   8   30       10   7    longest lists, widest messages
=============  ===  ==  =======  ===  ===  ===========================================================  ==============

Running a test
--------------

One test is run with ``make sim CFG=<cfg> TEST=<name> SEED=<n>``, and extra options go in ``PLUSARGS``. ``make test`` runs every line of ``dv/tests/top.list``, each as configuration, test, seed and optional plusargs. Every line starts from a random state (``+start_random``) with the bound checkers on, except one z32_p8 line of 90% stalls. A run passes only when the simulator exits with status 0, no line starts with ``TEST FAILED`` and the log has a ``TEST PASSED`` line. Lines of ``dv/tests/known_issues.list`` are expected to fail and carry their reason.

=================  ===========================================================================
plusarg            meaning
=================  ===========================================================================
+TEST=name         test to run (``+test=`` is accepted as well), default converge
+SEED=n            seed of the testbench generator and of the model sectors (``+seed=`` as well). Without it the simulator's seed is used.
+IDLE_PCT=n        chance in percent of an idle cycle before an input beat, in place of the test's own
+STALL_PCT=n       chance in percent of ``m_axis_tready`` low in a cycle, in place of the test's own
+SECTORS=n         number of sectors of the main class of the test
+PERF_WINDOW=name  ``full`` or ``steady``, the window of the performance figures
+CODE_FILE=path    code table for the model, when the run does not start in the repository root
+CFG=name          configuration name for the reports
=================  ===========================================================================

For example ``make sim CFG=z32_p8 TEST=mixed SEED=7 PLUSARGS=+STALL_PCT=80`` runs the mixed test under heavy back-pressure.

Failure reports
---------------

A difference is printed as one ``MISMATCH`` line with the configuration, test and seed, the sector number, tag, class and model seed, the beat index, the field (``data``, ``tlast``, ``tuser`` or a status field), the cycle, and the expected and seen values. At most four lines are printed per sector, followed by the number of differences in it. The run stops after three failing sectors. Other rule violations are printed as ``PROTOCOL`` lines. Either kind makes the run end with a ``TEST FAILED`` line and a non-zero exit. The performance tests print their figures on lines that start with ``PERF``.

Coverage of the requirements and the design review
--------------------------------------------------

Every corner case of the requirements and every row of :doc:`design_review` is listed here with what covers it. Unless a row says otherwise the tests named are top-level tests of ``dv/tests/top.list``.

===========================================  ==========================================================================================
case                                         covered by
===========================================  ==========================================================================================
all-zero codeword at saturated reliability   ``allzero_sat`` at default, z32_p8 and z8_p8
64-symbol erasure burst                      ``corners`` at default and z32_p8, burst sectors of ``random``
equal reliabilities at the truncation        ``corners`` (tie sector) at default and z32_p8, tie sectors of ``random``, and the
boundary                                     boundary case of the brd_vnu unit testbench. The tie bin of
                                             ``input_symbol_group.truncation_boundary`` counts the tied channel symbols sent.
never-converging sector followed by a        ``no_converge`` at default (20 iterations) and z32_p8 (31), and the awgn_fail then clean
clean one                                    pair of ``corners``
reset mid-decode with the next sector half   ``reset_mid`` at default and z32_p8, which also resets mid-load, mid-output and with a
loaded                                       status beat held, each followed by an access on every port in the first cycle out of
                                             reset
R1                                           bit-exact output at default (every test) and at z48_p16 and z24_p8 (``mixed``,
                                             ``random``)
R2                                           the same runs, and the brd_mem checker assertion that every lane's address maps back to
                                             symbol (r + s) mod Z
R3                                           every decoded sector of every test, and case R3 of the brd_cnu unit testbench
R4                                           the brd_mem checker assertion that no APP sub-bank sees a read and a write in one cycle,
                                             in every test. ``perf_fixed`` measures 1,789.2 cycles per iteration, but no test looks
                                             for a retire stall directly.
R5                                           unsatisfied counts of failed sectors in ``fail_limit``, ``no_converge`` and
                                             ``reg_decode``, and retries whose second attempt converges in ``retry`` and
                                             ``retry_offset``
R6                                           ``corners`` (tie sector), and the boundary case of the brd_vnu unit testbench
R7                                           ``reg_decode`` (writes of every decode register during first and retry attempts),
                                             ``reg_update``, ``retry_offset`` (a retry offset that changes the output), ``mixed``
R8                                           ``framing`` at default, z32_p8 and z8_p8, and framing errors in ``random``
R9                                           ``mixed`` and ``random`` at z16_p16, z8_p8 and z4_p2_c4. The formal hazard proof is not
                                             part of this testbench.
R10                                          z8_p8 (``framing``, ``allzero_sat``, ``mixed``, ``random``), z8_p4 and z4_p2_c4
R11                                          ``perf_fixed`` (cycles per iteration at exactly three) and ``perf_mixed`` (throughput
                                             at 4.4 dB), reported side by side by ``make perf``
R12                                          ``zero_syndrome``, ``mixed`` and ``random`` at z32_p8, ``mixed`` and ``random`` at
                                             z32_p4 and z8_p4
R13                                          none. It is a timing finding for synthesis at 480 MHz, which no simulation covers.
R14                                          none. It is an area finding for the synthesis macro count, which no simulation covers.
R15                                          ``perf_alternating``, 200 sectors in ``make perf`` and 13 in the test list
===========================================  ==========================================================================================

Status
------

Every line of ``dv/tests/top.list`` passed in a ``make test`` run with ``JOBS=2`` and the run held to two cores. The whole run, with builds, model self-tests, unit tests, mutants and the 59 top-level lines, took 8 minutes 11 seconds of wall-clock time, and the top-level lines alone added up to 578 seconds of simulation, under five minutes on two cores. The longest lines take 20 to 26 seconds each: the two short performance runs, ``reset_mid``, ``reg_decode`` and ``no_converge``, all at the default. The 200-sector runs are kept out of the list and run by ``make perf``.

To see that the new tests can fail, faults were planted in a copy of the testbench. ``reg_decode`` with every sector decoded at the first sector's offset failed on all six seeds tried at z32_p8, ``retry_offset`` with the expected values of a retry at the first attempt's offset failed on both seeds tried, and a 3-sector ``perf_fixed``, whose full window is dominated by the first load, failed the 1,900 check (2,346.4 cycles per iteration).

The testbench was also built in Verilator at z32_p8, where ``reg_decode``, ``reset_mid``, ``no_converge`` and ``retry_offset`` gave the same sector results, cycle for cycle, as the simulator. The performance tests and the other configurations were not run in Verilator. No new test has failed, so ``dv/tests/known_issues.list`` holds no line.

``counter_timing``, ``first_access`` and ``outcomes`` came later, with the port monitor and the cover points. They passed at default, taking 41 s, 31 s and 24 s of wall-clock time in the simulator (64 s, 44 s and 39 s when the machine was busier), and at z32_p8, where they also passed in Verilator with the same sector results and register values, cycle for cycle. With the register shadow in place, every z32_p8 and z16_p16 line passed again in the simulator, as did ``regs``, ``reset_mid`` and ``reg_decode`` at default, ``reg_decode`` and ``random`` at z4_p2_c4 and ``random`` at z32_p8_n4_w5 and z32_p8_n10_w7. The other lines were not run again. ``counter_timing`` was also run with the counter rule read one cycle early, as if a counter counted in the cycle of the acceptance, and then failed on the reads and the clear one cycle after the acceptance.

Unit testbenches
----------------

brd_cnu and brd_vnu are the two units whose arithmetic is hardest to reach from the ports of brd_top, so each has a testbench of its own in ``dv/unit``. A bench drives its unit alone, at exactly the cycle offsets of the datapath timing in :doc:`units`, and takes every expected value from the fixed-point steps of the C model through DPI-C. The entry points for the benches (``dv/model/include/brd_dpi_unit.h``) wrap the model's own check-node, extrinsic, truncation and APP update steps. They keep up to eight check-node rows and a generator of their own, so a seed gives the same stimulus in the simulator and in Verilator.

A bench plans its whole run before the clock starts. Every group becomes input values and expected outputs keyed by cycle, and one process compares the outputs of each cycle as it ends and drives the inputs of the next one. Idle buses carry random values, to show that the unit looks at data only under its valid. A valid output with no expectation, a missing one, an unknown bit in a valid output and a valid that is not low in reset are all errors. Each run ends with a reset asserted in the middle of a group, after which one more group (for brd_vnu a start pulse and an attempt) begins in the first cycle out of reset and must pass.

Check node
~~~~~~~~~~

For a group whose last command is at cycle T, the bench drives and checks the following, where t is the cycle of the command for column j.

==================================  ==========================================  ==============================================
port                                cycle                                       content
==================================  ==========================================  ==============================================
``sched_cmd``                       t                                           command, with gaps of up to three cycles between columns in some groups
``mem_cnu_state``                   t + LAT_CMD_TO_RAM + 1, first column only   stored row state of every lane, when not first_iter
``vnu_cnu_cmd``, ``vnu_cnu_list``   t + LAT_V2C                                 the command and the V2C list of every lane
``cnu_vnu_old`` (checked)           t + LAT_ISSUE_DATA                          old C2V of column j from the stored state, zero in the first iteration
``cnu_vnu_new`` (checked)           T + LAT_LAST_TO_NEW + j                     new C2V of column j, context equal to the command of column j
``cnu_mem_state`` (checked)         after the last list, once                   finished row state, layer and group
==================================  ==========================================  ==============================================

:doc:`units` gives no cycle for the row-state write, so the bench accepts it from the cycle after the group's last list to the end of the group's output phase, and requires the groups in order. The bound checker of brd_cnu pins it to two cycles after the last list.

Lists are built the way the variable node truncates a message: a check-domain vector is drawn, its deviations are sorted by value and field element, the first n_m - 1 are kept and the fill is the last kept value plus a drawn offset, saturated. The stored state for the old C2V is built by the model from a second set of lists of the same case. Groups start back to back with the previous one in about half the cases.

===========  ===========================================================================================
case         lists
===========  ===========================================================================================
random       values over the whole range or a random narrow band, offsets mostly small
tie          a template per lane that most columns repeat, so min1 and min2 tie across many columns
fill         every deviation in a band of three values with offset 0 or 1, so fills become min1 and min2
saturated    values at or near MSG_MAX, some columns all MSG_MAX, pair sums above MSG_MAX
pairs        deviations 1 and 2 and deviations 4 and 8 given their min1 and min2 on six chosen columns over a high background, which gives every first-choice and second-choice case of the pair rule
R3           design review row R3 exactly: column 5 holds min1 of deviations 1 and 2, column 9 holds both min2, every other value is MSG_MAX
===========  ===========================================================================================

In the R3 case the bench also checks the rule directly: for output column 9, c(3) must be MSG_MAX, and for column 0 it must be min1 + min2, saturated. Every case runs on both the new and the old C2V path.

Variable node
~~~~~~~~~~~~~

The brd_vnu bench runs attempts. Each starts with ``term_vnu_start`` and its offset once the previous attempt has fully retired, and runs two iterations of the three layers with one or two groups per layer. Layer 0 of the first iteration is channel-sourced and the whole first iteration has a zero old C2V. Groups take the extrinsic banks in turn, and a group waits until EXT_BANK_HOLD cycles after the last command of the previous group on its bank.

===========================================  ===================================  ==================================================
port                                         cycle                                content
===========================================  ===================================  ==================================================
``mem_vnu_*``, ``cnu_vnu_old``               t + LAT_ISSUE_DATA                   command, APP words, channel hard decisions, old C2V
``vnu_cnu_cmd``, ``vnu_cnu_list`` (checked)  t + LAT_V2C                          command and V2C list of every lane
``cnu_vnu_new``                              T + LAT_LAST_TO_NEW + j              new C2V, context equal to the command of column j
``vnu_mem_*``, ``vnu_hd_*`` (checked)        T + LAT_LAST_TO_RETIRE + j           new APP words, old and new hard decisions, context
===========================================  ===================================  ==================================================

The edge coefficient of lane k is h(i, j, P*g + k), computed by the model from the exponents of the code package. For a channel-sourced command the APP words carry the channel symbol in APP form, A(x) = R(x XOR z), and ``mem_vnu_ch_hd`` carries z, which the bench expects back as the old hard decision. :doc:`units` does not spell out this form of the channel word, so it is an assumption of the bench, taken from the microarchitecture. On other commands ``mem_vnu_ch_hd`` carries random values.

============  ======================================================================================================
case          APP words and messages
============  ======================================================================================================
random        APP words over the full range or below MSG_MAX, C2V over the full range or small
hd tie        APP words with many zero entries, zero or tiny C2V, channel symbols with zero reliabilities or erased
min tie       APP words from 0 to 3 and C2V from 0 to 2, so the minimum of D and the zeros of V tie
boundary      APP words laid out so that T is a chosen message whose deltas tie at the truncation boundary (design review row R6), usually with a message hard decision that puts field order against deviation order
saturated     APP words at APP_MAX with one zero, C2V near MSG_MAX, channel reliabilities all MSG_MAX
============  ======================================================================================================

The first five attempts take one case each, with the offsets 0, MSG_MAX, 2, 1 and MSG_MAX - 1. Later attempts mix the cases with random offsets. For every list the bench checks that the model itself kept the lower field element of a tie at the boundary.

Cover classes
~~~~~~~~~~~~~

Each bench counts classes of its stimulus from the model's results and fails the run when one of them is never seen, so a seed or configuration that stops reaching a case is reported.

=========  =================================================================================================================
bench      classes
=========  =================================================================================================================
brd_cnu    pairs from different columns, from one column with two, one or no second choice, own min1, own min1 in a pair from one column, a tie with min1, a tie with min2, a fill taking min1, a fill taking min2, a saturated message value, a saturated pair sum, the old-C2V path, the first iteration, back-to-back groups, R3
brd_vnu    tie of the old and of the new hard decision, tie of the minimum, zero-valued list entries, tie at the boundary, tie at the boundary decided by field order, T saturated at APP_MAX, V saturated at MSG_MAX, saturated fill, saturated APP update, channel source, channel decision different from hd(A), first and later iterations, offset 0, offset MSG_MAX
=========  =================================================================================================================

Configurations and runs
~~~~~~~~~~~~~~~~~~~~~~~

Each bench has a file list for the shipped configuration (``tb.f``) and one for each small configuration (``tb_<name>.f``), which adds the configuration's packages from ``dv/cfg`` to the bench sources.

====================  ===  ==  ===  ===
file list             Z    P   N_M  W_M
====================  ===  ==  ===  ===
tb.f                  304  16  6    6
tb_z32_p8.f           32   8   6    6
tb_z32_p8_n4_w5.f     32   8   4    5
tb_z32_p8_n4_w7.f     32   8   4    7
tb_z32_p8_n10_w5.f    32   8   10   5
tb_z32_p8_n10_w7.f    32   8   10   7
====================  ===  ==  ===  ===

One run is ``make unit TB=brd_cnu_tb FLIST=dv/unit/cnu/tb.f SEED=1``. ``make test`` runs every line of ``dv/tests/units.list``, each as bench, file list, seed and plusargs. A run takes a few seconds.

=====================  ===========================================================================
plusarg                meaning
=====================  ===========================================================================
+SEED=n                seed of the stimulus (``+seed=`` as well), default 1
+GROUPS=n              random groups of the brd_cnu bench besides its directed ones, default 12
+ATTEMPTS=n            attempts of the brd_vnu bench, default 6
+Z +P +N_M +W_M        sizes the run expects (``+N_M=4``), so a run fails at once on a build of another configuration
+start_random          the unit starts from a random two-state value
=====================  ===========================================================================

A difference is printed as a ``MISMATCH`` line with the unit, configuration, seed, cycle, group number and case, lane, column, port and field, and the expected and seen values, for example::

    MISMATCH unit brd_cnu cfg Z304_P16_NM6_WM6 seed 1 cycle 94 group 2 case CASE_R3 lane 6 column 0 cnu_vnu_old.rel[3] expected 31 seen 63

A valid at the wrong time is printed as a ``PROTOCOL`` line and a class never reached as a ``COVER`` line. The first 20 lines are printed, and any of them ends the run with ``TEST FAILED``. A watchdog fails the run when the cycle count passes the planned end by four drain times.

Both benches also build with Verilator (``--binary --timing --assert``) and give the same stimulus for a seed. ``make test`` runs the lines of ``tb.f`` there as well, from the builds of ``make coverage``, and their line and branch counts join the coverage merge. The other file lists run in the simulator only.

To see that the benches catch faults, one-line faults were drawn at random from the brd_cnu and brd_vnu sources and applied to copies of the RTL, each run at the shipped configuration with seed 1. Of 48 faults in three draws (``for`` lines left out), 41 were caught and 2 stopped the build at an elaboration check. The 5 survivors were strict compares made non-strict where the equal case cannot change the result (twice), an enable of a pipeline register widened to idle cycles (drawn twice) and the text of an elaboration message. We take these to change no behaviour, but none of them was proved equivalent.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL under ``rtl/`` and counts every cover statement of the bound checkers and every bin of the testbench's covergroups. The simulator counts no coverage, so the target builds the top-level testbench with Verilator (the same sources, checkers and DPI model) at three configurations, and the unit benches of brd_cnu and brd_vnu at the shipped size. It runs part of ``dv/tests/top.list`` and ``dv/tests/units.list`` in these builds and merges the counts of all runs. It fails when the lines or branches of any unit fall below 90% after exclusions, when a cover point is never hit or an illegal bin is hit, when a run fails, when a data file cannot be read and when an exclusion matches nothing. ``scripts/coverage_report.py`` does the merge and the report, and ``build/coverage/uncovered.txt`` lists every uncovered and every excluded point with its source line. The detector's benches run in the same target and report, as `Detector coverage`_ describes.

Verilator places a point on each procedural block and on each arm of an ``if``, ``case`` or ``?:``, including the implied ``else``. We count a line as covered when a point whose lines include it was hit, and a branch for every arm. Continuous assignments without a ``?:``, declarations and instances carry no point, so the figures say nothing about them. Counts are summed over the instances and parameterizations of a module, and a cover statement in a generate loop is counted once over all its instances. Code in a generate branch that no configuration elaborates is not counted at all.

``get_coverage()`` returns 0 in Verilator, so the report reads the count of every covergroup bin from the data files and prints each bin and cover statement with its count. Ignored bins are listed but need no hit. Verilator 5.052 writes the bins of a covergroup that has two instances from unset memory (counts near 10\ :sup:`9` after a few cycles), so the report takes a count above 10\ :sup:`8` in one run as a corrupt file, and each covergroup should have one instance.

Runs
~~~~

=================  ==================================================================================================
build              runs
=================  ==================================================================================================
default            converge, mixed, retry, framing, reset_mid, regs
z32_p8             converge, allzero_sat, fail_limit, zero_syndrome, mixed (two runs, one with 90% stalls), retry,
                   corners, framing, reset_mid, reg_update, regs, random (two runs), no_converge, retry_offset,
                   reg_decode
z16_p16            mixed, random
brd_cnu bench      both lines of ``tb.f`` in ``dv/tests/units.list`` (seeds 1 and 2)
brd_vnu bench      both lines of ``tb.f`` in ``dv/tests/units.list`` (seeds 1 and 2)
=================  ==================================================================================================

z32_p8 elaborates the P = 8 branches, and z16_p16 the flop RAMs of brd_ram_sp, which the shipped build does not. Each run keeps the seed and plusargs of its line in the list. ``COVERAGE_CFGS``, ``COVERAGE_TESTS`` (``COVERAGE_TESTS_<cfg>`` for one configuration) and ``COVERAGE_UNIT_LISTS`` change the choice, and ``make coverage-report`` prints the report again from the counts left by the last runs. ``make test`` also runs the two unit benches in Verilator, from the same builds. ``make ci`` leaves those items out, because its coverage items build and run them.

The builds compile the generated C++ without optimization, which makes a run about three times slower but the build about four times faster. They run two at a time (``COVERAGE_BUILD_JOBS``), each compiling on ``JOBS`` jobs. A default-size run takes 5 to 25 times the CPU time of the same test at z32_p8.

The figures below come from ``make coverage JOBS=2`` on the shared eight-core machine while it carried a load average of about 19, so the wall-clock times are long. The whole target took 32 minutes (943 s for the builds and 967 s for the 29 runs) and 2,993 CPU-seconds, of which the runs took 1,591. The two unit bench builds were found up to date by Verilator in that run and took 4 s each. Their rows below come from builds run on their own with ``/usr/bin/time``, as does the default build's second row.

=============================  ==========  =========  ===================================
build                          wall clock  CPU        memory
=============================  ==========  =========  ===================================
default                        758 s                  817 MB in Verilator
default, on its own            575 s       460 s      2.0 GB largest process
z32_p8                         515 s                  477 MB in Verilator
z16_p16                        427 s                  780 MB in Verilator
brd_cnu bench, on its own      368 s       236 s      0.9 GB largest process
brd_vnu bench, on its own      174 s       149 s      1.1 GB largest process
=============================  ==========  =========  ===================================

"In Verilator" is the front end's own figure. Each C++ compile job of the default build took up to about 1 GB, and its front end ran 127 CPU-seconds. Every run needs about 50 MB.

=============================  ===========  =============================  ===========
default run                    CPU          z32_p8 run                     CPU
=============================  ===========  =============================  ===========
converge (15,225 cycles)       77 s         converge                       14 s
mixed (48,281 cycles)          235 s        mixed                          19 s
retry (24,100 cycles)          122 s        retry                          19 s
framing (31,911 cycles)        157 s        framing                        10 s
reset_mid                      460 s        reset_mid                      21 s
regs                           58 s         regs                           2 s
=============================  ===========  =============================  ===========

The other z32_p8 runs took 3 to 81 CPU-seconds, the z16_p16 runs 11 and 21, and the unit bench runs 4 to 8. The longest chain is the default build followed by ``reset_mid`` at the default, so on eight free cores the target cannot take much less than 11 minutes. That figure is an estimate from the CPU times above. The target was not timed on an idle machine or inside ``make ci``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one rule a line: a file, the lines (a range, a pattern on the first line of a point, or a function by name, optionally one arm only) and the reason. Only code that no run can reach is excluded, with one exception marked ``~reset`` and described below. The 113 excluded points fall into five groups:

=====================================================  ======  ===========================================================================
group                                                  points  why no run reaches it
=====================================================  ======  ===========================================================================
table builders of brd_ram_sp, brd_mem, brd_vnu,        106     constant functions that only set a localparam, so they run at elaboration
brd_cnu, brd_sched, brd_term and brd_out
``default`` of three full case statements              3       two four-state machines on two bits, and a write decode whose enable
                                                               already requires one of the listed registers
guarded read of the flop RAMs of brd_ram_sp            1       every user addresses words below the RAM's depth
guarded read of the staging of brd_out                 1       reached only at the first edge of a random start, before the reset is seen
saturation in brd_in, partial last beat in brd_out     2       reachable only at W_M = 5, or where K is not a multiple of 16 symbols
=====================================================  ======  ===========================================================================

The staging of brd_out has a guarded read of the same kind. Outside reset its address comes from the beat counter, which stops at BEATS_OUT - 1 = STG_DEPTH - 1, and the brd_out checker asserts that every staging read outside reset lies below STG_DEPTH (``staging_read_in_range``). The out-of-range arm is still taken once, in the default ``framing`` run (seed 7), at the first rising clock edge and in all 16 banks. The coverage build starts every variable from a random value, and in that run the output of brd_rst_sync starts low. The testbench pulls ``rst_n`` low before the first edge, but the synchronized reset gets no falling edge, so the control flops of brd_out are reset only by the first clock edge. Until then ``out_in_rd_valid`` holds a random 1 and the read address, which has no reset, holds word 568. The read flops of the staging have no reset either and take the read, while ``read_valid_r2`` is cleared at the same edge, so the word never reaches a beat. In silicon a low reset holds the flops cleared without an edge, and this read cannot happen.

The arm is excluded again, with a rule marked ``~reset``. Such a rule may be hit, and the report lists its hits instead of failing, because the point is reached only at the first edge of a random start and ``staging_read_in_range`` holds it out of every later cycle. The cycle was first reported in ``mixed`` (seed 5), but on the current sources that run starts with the synchronized reset high, sees its falling edge before the first clock edge and never takes the arm.

The last two rules depend on the configuration. All three coverage configurations have W_M = 6, and K = 27 Z is a multiple of 16 at Z = 16, 32 and 304, so both still hold. They must be checked again if the coverage configurations change.

Cover points of the checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkers of brd_mem, brd_sched, brd_term and brd_vnu end with a block of cover statements for the test plan. Some of them need signals that are not on the checker's ports, and these are read by hierarchical name (``brd_sched.interlock_ok``, ``brd_top.in_out_buffer_busy``).

=====================  ======================  =========================================================================
checker                cover                   hit when
=====================  ======================  =========================================================================
brd_sched              c_wait_interlock        the next command waits for the layer interlock
brd_sched              c_wait_app_bank         the next command waits for an APP sub-bank bubble
brd_sched              c_ext_bank_earliest     an extrinsic bank is taken again as early as the rotation allows
brd_sched              c_wait_staging          the last layer of a first iteration waits for the staging
brd_mem                c_buffers_busy          a channel read while all three channel buffers are busy
brd_term               c_reset_decoding        a reset while an attempt runs
brd_term               c_retry_start           the retry attempt starts
brd_term               c_zero_syndrome_skip    a sector is reported without an attempt (zero load syndrome)
brd_vnu                c_boundary_field_order  a tie at the truncation boundary where the lower field element that is
                                               kept has the higher deviation (design review row R6)
=====================  ======================  =========================================================================

The extrinsic bank hold never makes a command wait. A bank is released ``EXT_BANK_HOLD`` cycles after the last column of its group, and NUM_EXT_BANKS = 1 + ceil((EXT_BANK_HOLD - 1) / NB_COLS) banks put at least (NUM_EXT_BANKS - 1) NB_COLS + 1 >= EXT_BANK_HOLD cycles between that column and the next use, at every configuration. We therefore cover the earliest reuse, which at the default is 61 cycles against a hold of 46.

In the runs above no default-size run waited on the interlock or on an APP sub-bank bubble. These two waits were seen only at z32_p8 and z16_p16, and the staging wait only in the z32_p8 run with 90% stalls. A reset under decoding was seen only in the two ``reset_mid`` runs, and the retry start in ``retry`` at the default and in ``retry``, ``retry_offset`` and both ``random`` runs at z32_p8. The earliest extrinsic bank reuse was seen at the default and at z32_p8, and every other cover point of the table at all three configurations.

Results
~~~~~~~

The figures below are from a ``make coverage JOBS=4`` run on the sources as they ship, which passed in 24 minutes 41 seconds on a shared 8-core machine (880 s of builds, two at a time, and 599 s for the 32 runs). Each configuration's line gives its own runs alone.

=================  ============================  ============================  ============================
build              before exclusions             after exclusions              runs
=================  ============================  ============================  ============================
default            1,448 of 1,671 lines (86.7%)  1,448 of 1,448 lines (100%)   6
                   555 of 608 branches (91.3%)   555 of 555 branches (100%)
z32_p8             1,457 of 1,680 lines (86.7%)  1,457 of 1,457 lines (100%)   20
                   559 of 612 branches (91.3%)   559 of 559 branches (100%)
z16_p16            1,433 of 1,676 lines (85.5%)  1,433 of 1,453 lines (98.6%)  2
                   549 of 614 branches (89.4%)   549 of 560 branches (98.0%)
brd_cnu bench      147 of 157 lines (93.6%)      147 of 147 lines (100%)       2
                   63 of 67 branches (94.0%)     63 of 63 branches (100%)
brd_vnu bench      194 of 276 lines (70.3%)      194 of 194 lines (100%)       2
                   76 of 100 branches (76.0%)    76 of 76 branches (100%)
merged             1,468 of 1,691 lines (86.8%)  1,468 of 1,468 lines (100%)   32
                   564 of 618 branches (91.3%)   564 of 564 branches (100%)
=================  ============================  ============================  ============================

The benches count only the files of their own unit (brd_vnu with brd_ram_sp).

=========  =================  =================
unit       lines              branches
=========  =================  =================
brd_in     110 of 110         42 of 42
brd_mem    182 of 182         60 of 60
brd_vnu    191 of 191         74 of 74
brd_cnu    147 of 147         63 of 63
brd_sched  156 of 156         59 of 59
brd_term   406 of 406         140 of 140
brd_out    259 of 259         117 of 117
shared     17 of 17           9 of 9
total      1,468 of 1,468     564 of 564
=========  =================  =================

"shared" is brd_pkg, brd_ram_sp and brd_rst_sync. All 189 cover points were hit in that run: 144 covergroup bins and 4 cover properties of the testbench, and 41 cover statements of the checkers, with a checker that is bound in a unit bench as well as at the top (brd_cnu, brd_vnu) counted once for each. The last run of ``make ci`` counted 178 cover points, 144 covergroup bins and 34 cover statements, all hit. The 11 fewer statements match the cover statements of the brd_cnu and brd_vnu checkers counted once, but why the count changed has not been looked into.

Full line and branch coverage here means that every procedural block and every arm was entered at least once. It does not show that every condition term or bit was exercised, because toggle and expression coverage are not collected.

Detector testbench
------------------

The detector has a testbench of its own, written from :doc:`det_interface` without the RTL bodies. ``brd_det_top_tb`` drives sectors with random input idles and takes the output with random back-pressure. Its scoreboard runs each sector through the detector's fixed-point C model, with the parameter set that the bank rules give the sector, and compares every output beat, tuser and tlast bit for bit. The bank of each sector is predicted from port events alone (windows open with their first core beat and leave with their last output beat, and the copy follows the counts as registers), and an APB model predicts every read and PSLVERR from its setup cycle. A cycle watchdog, scaled from the figures of 5,700 cycles a sector and 600 cycles of latency, fails a hung run.

The configurations are the shipped one and four smaller ones, each a file list in ``dv/det/cfg``:

==============  ========  ===  ==  =  ======
configuration   SAMPLE_W  W    A   E  N_BITS
==============  ========  ===  ==  =  ======
default         8         192  32  8  36,480
s6_w64_e2       6         64   16  2  1,024
s7_w96_e3       7         96   20  3  2,000
s8_w128_e5      8         128  24  5  4,096
s6_w48_e8       6         48   12  8  776
==============  ========  ===  ==  =  ======

The tests of ``dv/tests/det_top.list`` are ``random`` (at every configuration), ``framing`` (early and missing tlast, a one-beat sector, a sector shorter than a window, a one-beat sector after a full one), ``saturated`` (a long stretch of samples at the largest value, row D3), ``gain_change`` (row D4), ``commit_one_beat`` and ``commit_first_beat`` (row D2, two commits around a one-beat sector and a commit or copy in the cycle of a first beat), ``commit_pending`` (a second commit and shadow writes while pending, then a commit that waits for a sector's windows with the input stopped at the sector's end and the output always ready), ``regs`` and ``counters`` (every register, legal and illegal accesses, partial strobes, CLEAR in the cycle a sector is counted), ``reset_mid`` (reset in mid-sector, then an APB access and a beat in the first cycle after it) and ``perf``. Most runs start from a random state. ``brd_det_chain_tb`` feeds the detector's output straight into brd_top at the shipped sizes and checks the decoded output and status against the decoder's model fed by the detector's model.

``brd_det_engine_tb`` tests the engine alone against the model, playing the slicer and the merge with writes far ahead of the forward pass or just in front of it, opens and closes at every allowed time, both banks, one-beat windows, windows shorter than A, saturated samples, a slow reader and a reset in mid-traffic. It also checks that a window takes at most W + A cycles in steady state. Its lines in ``dv/tests/det_units.list`` also run in Verilator, at both file lists.

With ``+ENGINES=E`` the bench plays one engine of E and takes only the windows g with g mod E equal to its index (``+ENGINE_INDEX``, by default the seed mod E), as the slicer deals them. The covers of ``short`` are each about one window of a sector (the window cut short by the sector end, the last window of a sector without tlast, a one-beat sector), and at two engines that window fell to the other engine in every seed. The test therefore feeds one-beat sectors ahead of each of its sectors until the window that the sector is there for falls to this engine. With one engine it feeds none, so the lines at one engine keep their stimulus.

Besides the output pairs, the engine testbench compares the path metrics inside the engine with the model's. A fault in a recursion can move the metrics without moving a hard decision or a saturated reliability, and a comparison of the output alone then misses it. The testbench watches two places through hierarchical references to the ports of the sub-units:

===========================================  ============================================================
watched                                      compared with
===========================================  ============================================================
``alpha_wr_en``, ``alpha_wr_slot``,          alpha at boundary 4m + 4 of each core symbol m of the window,
``alpha_wr_addr``, ``alpha_wr_data`` of      in write order, at address m of the window's slot
``u_dut.u_fwd``
``soft_valid``, ``soft_slot``,               beta at the same boundary, last symbol first, with
``soft_symbol``, ``soft_beta`` of            ``soft_symbol`` equal to m
``u_dut.u_bwd``
===========================================  ============================================================

The recursions wrap, and the engine may start them from any value, so the testbench compares each state's metric less that of state 0, modulo 2^PM_W, with the model's difference taken the same way. The model gives the metrics of every symbol through ``brd_det_dpi_metrics`` when the sector is planned, because its sector buffers are reused before the engine reaches a late window. A mismatch names the window, the symbol, the first wrong state and the expected and seen differences as signed numbers. A window whose output is read before all of its alpha writes and beta hand-overs were seen also fails. The run prints how many of each were compared.

The forward acquisition is hard to see on channel data, because its survivors merge within a few bits, and the metrics at the first core boundary are then the same whichever bit the acquisition started on. The ``dropout`` test therefore zeroes, in every window but the first of a sector, the samples from a random point in the first half of the forward acquisition up to the end of the first core symbol. Zero samples fit both phases of the alternating pattern 0101 equally, so the two never merge over the dropout, and alpha at the first boundaries keeps the difference that the samples ahead of the dropout made. An acquisition that starts late, or skips samples there, then changes alpha at the first boundaries of a window, and it can change the reliabilities as well. ``dropout`` is part of ``+test=all``.

The bound checkers of ``dv/det/checkers`` hold the unit rules: the stream handshakes, slot ownership (no sample slot, alpha buffer or output slot written while in use), windows opened, closed and merged in order, no bank written while it has a window in flight, the candidate bound and the state spread of every recursion step (row D3), and the saturation of every reliability.

Detector coverage
-----------------

``make coverage`` measures the detector in the same run and the same report as the decoder. Verilator builds ``brd_det_top_tb`` at the shipped configuration and at s6_w64_e2, and ``brd_det_engine_tb`` from ``dv/det/unit/engine/tb.f``, each with the bound checkers and the C model of its file list. The small configuration has six-bit samples and two engines, and its alpha buffers and output slots are small enough to be flops, where the shipped build uses RAM macros. The runs are lines of ``dv/tests/det_top.list`` and ``dv/tests/det_units.list``, chosen by the ``+test=`` name of the line:

============  ==========================================================================================
build         runs
============  ==========================================================================================
default       every line but ``perf`` (seeds 1 to 10): random, framing, saturated, gain_change,
              commit_one_beat, commit_first_beat, commit_pending, regs, counters, reset_mid
s6_w64_e2     random (seed 21), and framing, saturated, commit_one_beat, commit_first_beat,
              commit_pending, counters and reset_mid (seeds 26 to 32)
engine bench  every line of ``tb.f`` (seeds 1 to 6)
============  ==========================================================================================

``DET_COVERAGE_BENCHES`` lists the builds as bench and file list, and ``DET_COVERAGE_TESTS_<list>`` the tests of each, where ``*`` takes every line. The seven s6_w64_e2 lines from seed 26 were added to the list for this. They run in ``make test`` as well, and each passed in the simulator with ``make unit``. ``perf`` is left out, because its 12 back-to-back sectors took 251 s in the same kind of build on the loaded machine, and in a run of its own it hit no line, branch or cover point that the other default lines missed. The other small configurations and ``brd_det_chain_tb`` are not run in Verilator. ``make test`` also runs every line of the engine bench in Verilator (``make det-vunit-run``, with the file lists of ``DET_VERILATOR_LISTS``). ``make ci`` leaves out the ``tb.f`` lines there, because its coverage items run the same lines, and runs the ``tb_s6_w64.f`` lines, which are not part of the coverage merge.

Each detector module is a unit of its own in the report, and the target fails when any unit, of the decoder or the detector, is below 90% of its lines or of its branches after exclusions. brd_det_top and brd_det_pkg carry no points. The top holds only instances and continuous assignments, and the functions of the package run at elaboration.

Figures
~~~~~~~

The figures below are from ``make coverage COVERAGE_CFGS= COVERAGE_UNIT_LISTS= JOBS=4``, which runs the detector's part of the target alone. A whole ``make coverage JOBS=4`` run gave the same detector figures, with 323 of 323 cover points of both designs hit and one waived. Each build's line gives its own runs, and the counts include brd_ram_sp and brd_rst_sync.

=============  ==============================  ==============================  ====
build          before exclusions               after exclusions                runs
=============  ==============================  ==============================  ====
default        681 of 742 lines (91.8%)        681 of 681 lines (100%)         10
               294 of 320 branches (91.9%)     294 of 294 branches (100%)
s6_w64_e2      684 of 745 lines (91.8%)        684 of 684 lines (100%)         8
               296 of 322 branches (91.9%)     296 of 296 branches (100%)
engine bench   395 of 456 lines (86.6%)        395 of 395 lines (100%)         6
               156 of 184 branches (84.8%)     156 of 158 branches (98.7%)
merged         687 of 748 lines (91.8%)        687 of 687 lines (100%)         24
               298 of 324 branches (92.0%)     298 of 298 branches (100%)
=============  ==============================  ==============================  ====

==============  ======================  ======================  =================  =================
unit            lines before            branches before         lines after        branches after
==============  ======================  ======================  =================  =================
brd_det_in      122 of 122              47 of 47                122 of 122         47 of 47
brd_det_bmu     74 of 82 (90.2%)        28 of 30 (93.3%)        74 of 74           28 of 28
brd_det_acs     9 of 9                  8 of 8                  9 of 9             8 of 8
brd_det_slots   22 of 22                16 of 16                22 of 22           16 of 16
brd_det_fwd     74 of 74                30 of 30                74 of 74           30 of 30
brd_det_bwd     80 of 80                19 of 19                80 of 80           19 of 19
brd_det_soft    71 of 71                26 of 26                71 of 71           26 of 26
brd_det_engine  62 of 62                29 of 29                62 of 62           29 of 29
brd_det_out     52 of 52                35 of 35                52 of 52           35 of 35
brd_det_regs    105 of 105              52 of 52                105 of 105         52 of 52
shared          16 of 69 (23.2%)        8 of 32 (25.0%)         16 of 16           8 of 8
total           687 of 748 (91.8%)      298 of 324 (92.0%)      687 of 687         298 of 298
==============  ======================  ======================  =================  =================

"shared" is brd_ram_sp and brd_rst_sync. Without them the detector's own units stand at 671 of 679 lines (98.8%) and 290 of 292 branches (99.3%) before exclusions, and at 100% after. The engine bench alone leaves two branches of its units open, which the top-level runs take.

``dv/coverage/det_exclusions.txt`` holds the detector's two rules, 36 points in all. Both are constant functions that only set a localparam and so run at elaboration: ``distance_limit`` of brd_det_bmu (DMAX, 4 points on 8 lines and 2 branches) and the table functions of brd_ram_sp (32 points), which ``dv/coverage/exclusions.txt`` also excludes for the decoder. Each design's file is read only when that design runs, and a rule counts as used where a rule of the other file took the same point.

Run time
~~~~~~~~

The detector's part alone, with its builds up to date, took 3 minutes 33 seconds, of which its 24 runs took 210 s on four jobs. From scratch its builds took 229 s (default), 139 s (s6_w64_e2) and 54 s (engine bench) inside a whole ``make coverage JOBS=4`` run on the shared 8-core machine at a load average of 25 to 37. That run took 49 minutes 18 seconds, 1,787 s for the eight builds, two at a time, and 1,168 s for the 56 runs. The detector's builds came last in the queue and lengthened the build phase by about 210 s. Its report passed, but the target failed, because the decoder's default ``reset_mid`` run reached the 900 s limit of a run under that load. Run again alone with ``make coverage-run`` and ``TEST_TIMEOUT=3000``, it passed after 16 minutes 44 seconds at a load average of up to 52, and ``make coverage-report`` over all 56 runs then passed with the detector figures above. A later run of the detector's part from scratch, with the metric comparison and the ``dropout`` test of the engine testbench in place, took 4 minutes 42 seconds at a load average of about 15 (186 s for the builds, two at a time, and 94 s for the runs) and gave the same figures. We estimate that the detector adds 4 to 7 minutes to ``make coverage``, and so to ``make ci``, which spends most of its time in that item: half the detector's build time, since its builds queue behind the decoder's two at a time, and its runs on four jobs. This is an estimate from the parts above and was not measured by running ``make ci`` with and without the detector.

Cover points
~~~~~~~~~~~~

The detector's test plan is covered by covergroup bins of ``brd_det_tb_cover.svh`` and by cover statements of the bound checkers. Each covergroup has a single instance. A cover statement of a checker that is bound into every engine or recursion unit is counted once, summed over its instances, so the engines and slots are told apart by covergroups of the testbench instead. These read ``in_engine_open``, ``in_engine_open_slot``, ``out_engine_rd_en`` and ``out_engine_rd_slot`` of brd_det_top by hierarchical name, sampling each window as it opens in a sample slot and as its first beat is read from an output slot. The counts are those of the 24 runs above, summed over both configurations. Engines 0 and 1 exist at both sizes, so their bins count more windows.

==========================================  ======================================================  ===========
test plan                                   cover point                                             count
==========================================  ======================================================  ===========
every engine in use, both sample slots      ``sample_slot_group.engine_by_slot``, 16 bins           343 to 540
                                            (8 engines by 2 slots)
both output slots of every engine           ``output_slot_group.engine_by_slot``, 16 bins           340 to 536
both banks active                           ``bank_group.bank``, the bank of each sector            35 and 73
                                            ``backpressure_group.both_banks_in_flight``, cycles     8,270
                                            with windows of both banks in flight
a COMMIT pending                            ``commit_group.delayed_copy``                           6
                                            brd_det_regs checker, a pending commit with windows of  6
                                            the idle bank in flight, then the copy
refused writes while pending                ``refusal_group.shadow_write_pending`` and              6 and 4
                                            ``commit_pending``
                                            brd_det_regs checker, a COMMIT refused while pending    4
                                            brd_det_regs checker, a shadow write while pending      6
a commit in the cycle of a first beat       ``commit_group.commit_in_first_beat_cycle`` and         2 and 2
                                            ``copy_in_first_beat_cycle``
                                            brd_det_regs checker, a copy as the first window of a   2
                                            sector opens
early tlast                                 ``framing_group.early_tlast``                           31
                                            brd_det_in checker, tlast before the last beat          44
missing tlast                               ``framing_group.missing_tlast``                         9
                                            brd_det_in checker, no tlast on the last beat           9
a one-beat sector                           ``framing_group.one_beat`` and ``one_beat_after_full``  6 and 5
                                            brd_det_in checker, a beat that is first and last       11
                                            brd_det_engine checker, a window of one core beat       48
a sector shorter than one window            ``framing_group.shorter_than_window``                   2
output held for a whole window              ``backpressure_group.held_for_window``, cycles in       269
                                            which a beat has waited W + A cycles or more
a reliability saturated at 63               brd_det_engine checker ``c_reliability_saturated``      3,738,281
a branch metric saturated                   brd_det_acs checker ``c_branch_metric_saturated``, a    2,752,541
                                            step with a metric at BM_MAX (255)
a path metric that wraps                    brd_det_acs checker ``c_metric_wrap``, the top bit of   94,822
                                            state 0 falling in a step
the input held back by full slots           brd_det_in checker, tvalid without tready, and the      35,178 and
                                            same outside a first beat                               34,142
                                            ``backpressure_group.input_throttled``                  35,178
==========================================  ======================================================  ===========

Every one of the detector's 145 cover points that needs a hit was hit, 122 covergroup bins and 23 cover statements, the bins of the register map and the accesses included. In that run one cover statement of the brd_det_engine checker, a close into sample slot 1 in the cycle of the release pulse of slot 1, was never hit and was waived. brd_det_in takes a slot again only in the cycle after its release pulse, and the engine releases a slot when the backward pass of its window ends, which starts only after that window has closed. So no window of that slot is open to close in the cycle of the pulse. The statement now covers the reachable event beside it, a window opened in slot 1 in the cycle after slot 1's release pulse, which is the earliest the slicer may take the slot again, and its waiver is gone. In one coverage run of the engine bench, its line with seed 2 (``make coverage-det-run`` on the engine build), the new statement was hit 21 times. ``make coverage`` has not been run in full since, so the figures above are those of the run with the waiver. The report still takes files of cover waivers (COVERAGE_COVER_WAIVERS), in the format of the exclusions, and none is given now. A waiver that matches no cover point fails the report, and so does a waived point that is hit.

The s6_w64_e2 runs alone hit every point of the table, and miss only bins of the register map, which ``regs`` at the default reaches. The stall of the input is counted at brd_det_in, whose checker asserts that the input stalls only while the slot of the beat is still held. ``c_metric_wrap`` looks at state 0 only, which is enough to show the modulo metrics wrapping in use, and ``c_branch_metric_saturated`` counts a metric at BM_MAX, which the saturation of brd_det_bmu gives, and which its saturating arm also shows as a branch point.

Detector performance
--------------------

The detector's throughput and latency are measured by the ``perf`` test of ``brd_det_top_tb`` at the shipped configuration. It streams full sectors back to back with the trained parameter set. The driver keeps two sectors queued, so ``s_axis_tvalid`` stays high from the first beat of the first sector to the last beat of the last one, and ``m_axis_tready`` is held high. Every output beat is still compared with the C model. The run fails if, in any cycle after the first beat, the driver has a beat ready and does not offer it, or a valid output beat is not taken at once.

All figures are counted in the cycles in which beats are accepted:

===============================  ==========================================================================================
figure                           how it is taken
===============================  ==========================================================================================
cycles per sector, steady state  cycles between the last output beats of the first and the last sector, over the sector
                                 periods between them (199 in a 200-sector run). The same figure is taken on the input
                                 from the last input beats, and both are checked against 5,700.
cycles per sector, whole run     cycles from the first input beat of the first sector to the last output beat of the
                                 last, inclusive, over the sector count. It includes the fill and drain of the pipeline,
                                 so it is slightly pessimistic. It is also checked against 5,700.
latency                          the cycle of a sector's last output beat minus the cycle of its last input beat. The
                                 worst over the run is checked against 600, and the mean is reported.
===============================  ==========================================================================================

``make det-perf`` runs the test at 200 sectors with seed 11 and prints the verdict, each figure on a line and the wall-clock time of the run. ``DET_PERF_SECTORS`` and ``DET_PERF_SEED`` change the run. The ``perf`` line of ``dv/tests/det_top.list`` runs the same test and checks at 12 sectors in ``make test``.

The results below are from one ``make det-perf`` run at 200 sectors. Throughput is 36,480 coded bits a sector over the steady cycles per sector, at 480 MHz.

====================================  ===================  ==================================================
figure                                target               measured
====================================  ===================  ==================================================
cycles per sector, steady state       at most 5,700        5,320.0 on the output and on the input (3.29 Gb/s)
cycles per sector, whole run          at most 5,700        5,322.0
latency, worst                        at most 600 cycles   465 cycles
latency, mean                         reported             464.8 cycles
====================================  ===================  ==================================================

The steady figure equals the engine rate of the design, 190 windows of W + A = 224 cycles shared by 8 engines. Because 190 windows are not a multiple of 8, the periods of single sectors can differ from it a little, and a short run need not read exactly 5,320. The run simulates 1,064,564 cycles and took 58 s to 61 s of wall-clock time on a shared machine. The 12-sector line of the test list measured 5,319.3 cycles per sector in steady state, 5,353.7 over the whole run and a worst latency of 465 cycles, in about 10 s.

Only the shipped configuration is checked against the targets. At other configurations the test prints its figures and checks only the idle input and the held output (a 12-sector run at s6_w64_e2 gave 640.0 cycles per sector and 178 cycles of latency). The performance test was not run in Verilator.

Detector mutants
----------------

The detector keeps its own table of 30 one-line faults, ``dv/mutants/det_mutants.tsv``, spread over brd_det_in, brd_det_bmu, brd_det_acs, the engine (brd_det_engine with brd_det_slots, brd_det_fwd, brd_det_bwd and brd_det_soft), brd_det_out and brd_det_regs. ``scripts/mutants.py draw --design det`` drew the lines with shuf from the seed ``brd-det``, once the engine ran at W + A cycles a window (the same command on the RTL of commit 33ecf78 gives the 30 rows again). The table was not committed before its rows were run: its first commit, 2c04291, already holds the two waived rows, the two ``equivalence`` rows, the ``formal`` row and row 21 on the ``regs`` test. Rows 31 to 34 were added by hand in 4ad65dc as deliberate test bugs, and 6d61956 reworded the note of row 31. No row has left the table, and no fault, line or test has been changed.

A candidate line is one that an operator of the decoder's fixed list can change, leaving out declarations, ``for`` headers, generate labels, assertions and system tasks. A line that names a handshake, counter, pointer, state, enable or reset counts as control logic, and any other as data. Half the rows are of each kind. The units differ in size far more than the decoder's (4 candidate lines in brd_det_acs, 145 in the engine), so each unit first gets one line of each kind where it has one, and the remaining rows of that kind are drawn from all units together.

=========  ====  =======  ====  ===============  =================  ======
unit       rows  control  data  killed by tests  proved equivalent  waived
=========  ====  =======  ====  ===============  =================  ======
in         6     3        3     5                0                  1
bmu        4     1        3     2                2                  0
acs        2     1        1     2                0                  0
engine     13    8        5     11               1                  1
out        2     1        1     2                0                  0
regs       3     1        2     3                0                  0
total      30    15       15    25               3                  2
=========  ====  =======  ====  ===============  =================  ======

A row names its test the way a line of ``dv/tests/det_top.list`` or ``dv/tests/det_units.list`` does (bench, file list, seed and plusargs). ``scripts/mutants.py run --design det`` copies ``rtl/`` into the build folder, applies the row at the line nearest its recorded one that still holds the old text, points the file list at the copy and runs the test with ``make unit``. The row is killed when the test fails, whether by the scoreboard, a bound checker or the cycle watchdog. A wall-clock time-out is not a kill, and a row whose line is gone fails. ``make test`` and ``make ci`` run every row as an item of its own (``41-det-mutant-<id>``, for the units in ``DET_MUTANT_UNITS``), and ``make mutants`` runs all three tables.

Two other kinds of row hold a proof instead of a test. An ``equivalence`` row synthesizes the mutated module alone and has the equivalence checker prove the netlist equal to the original RTL of that module (``make synth``, then ``make equiv`` with the module as top). Of the two jobs of ``make equiv`` only the first compares the netlist with the original RTL. The second compares it with the word-level view that synthesis wrote of the mutated module, so it checks synthesis alone, and the row rests on the first. A ``formal`` row proves the mutated module equal to the original in a miter (``dv/mutants/brd_det_bmu_miter.sv``) with SymbiYosys, from reset at the depth in the seed column, with the engine that the plusargs column names (``-`` for k-induction with ``smtbmc bitwuzla``, which both of the detector's rows use). The miter compares ``out_valid`` in every cycle and the branch metrics under ``out_valid``, because the recursions read them only then. A ``waived`` row carries its reason in the last column.

Results
~~~~~~~

Every row was run with ``scripts/mutants.py run --design det``, the command behind each ``make test`` item. With the default test (``brd_det_top_tb``, default configuration, ``+test=random``, seed 1) 24 rows were killed, 15 of them by a bound checker, 7 by the scoreboard and 2 by the watchdog. Row 21 (the default arm of the read decode in brd_det_regs made a hit) survived ``random``, which never reads an unmapped address, and is killed by ``regs`` with seed 8, the line of ``dv/tests/det_top.list`` that does. No new test was needed. The other five survivors change no behaviour.

==  ==============================================  ==========================================================================================
id  fault                                           outcome
==  ==============================================  ==========================================================================================
17  ``sum > METRIC_LIMIT`` made ``>=`` in the       proved equivalent. METRIC_LIMIT equals BM_MAX (255), so a sum of exactly 255 gives 255
    saturation of brd_det_bmu                       either way.
25  ``scaled > REL_MAX`` made ``>=`` in the         proved equivalent, for the same reason with REL_MAX (63).
    saturation of brd_det_soft
30  the distance limit of brd_det_bmu lowered by    proved equivalent by k-induction at depth 8. DMAX drops from 1,024 to 1,022, and every
    two (``root - 1`` for ``root + 1``)             distance from 1,022 up squares to at least 255 after the shift of 12, so the metric
                                                    saturates at BM_MAX with either limit. The equivalence checker gave no verdict on this
                                                    row within 15 minutes, where the distance and square registers change width.
11  reset value of ``last_pm`` in brd_det_bwd       waived. The flag reaches the engine only through the window-done pulse of brd_det_soft,
    made 1                                          which also needs the valid flag of the same stage, reset to 0, and it is loaded on the
                                                    first clock after reset. The checker found the two modules different, because
                                                    ``soft_last`` is a port of brd_det_bwd and reads 1 in reset.
26  reset value of ``sector_bank`` in brd_det_in    waived. The register is read only while a sector is active, and the first beat of a
    made 1                                          sector, the one that makes it active, loads it. The checker gave no verdict after
                                                    512 s, because it found no relation between the two registers.
==  ==============================================  ==========================================================================================

As a control, row 28 (``filter - mean`` made ``filter + mean`` in brd_det_bmu) was run through both proofs. The equivalence checker found it different, and the miter failed its base case at step 6. On a shared 8-core machine a simulation row takes 7 s to 15 s with its build, an equivalence row about 30 s and the k-induction of row 30 about 5 minutes. The rows were drawn from the RTL before the timing changes to brd_det_bmu, brd_det_slots and brd_det_soft, and every row was run again after them with the results above. Rows 17, 25 and 28 moved to new line numbers and were found by their text.

Faults added by hand
~~~~~~~~~~~~~~~~~~~~

Rows 31 to 34 were added to the table by hand, as deliberate faults in two places where no output of the model had changed in any test: the start of the forward acquisition and the distance limit DMAX of brd_det_bmu. They are not part of the draw, so the counts above cover rows 1 to 30 only. Each row was committed before it was run, and each states its test.

==  ===============================================  =============================  ==============================================================================
id  fault                                            test                           outcome
==  ===============================================  =============================  ==============================================================================
31  ``ACQUISITION_START`` of brd_det_fwd four        ``brd_det_engine_tb``,         killed in ``dropout`` by the alpha comparison at the first boundary of a
    samples later. The first step still takes the    default, ``+test=all``,        window, and then by the output. It survived the same run before the
    sample at the correct start, so the recursion    seed 2                         ``dropout`` test was added, with the metric comparison already on.
    skips the four samples after it
32  DMAX halved, to 512                              the same                       killed by the alpha comparison at the first symbol of ``short``. The output
                                                                                    comparison alone also kills it.
33  the limit removed, so a distance is cut to the   the same                       killed the same way.
    width of the squarer's input
34  DMAX doubled, with the squarer widened to        ``formal``, depth 8            proved equivalent by k-induction. Every distance of 1,024 or more gives
    match                                            (``brd_det_bmu_miter``)        at least 256 after the shift of 12, so the metric saturates at BM_MAX with
                                                                                    either limit.
==  ===============================================  =============================  ==============================================================================

The simulation rows took 31 s to 40 s each with their build, two at a time, and row 34 took 512 s. Row 34 is the RTL form of the change that had left the model's output alone, a limit above the distance at which the metric saturates, and it cannot change a metric.

Equalizer mutants
-----------------

The equalizer's table, ``dv/mutants/eq_mutants.tsv``, has the detector's columns and is drawn and run by the same script. ``scripts/mutants.py draw --design eq`` drew its 30 lines with shuf from the default seed ``brd``, and the table was committed in 2094ad8 with every row on the default test (``brd_eq_top_tb``, default configuration, ``+test=random``, seed 1) before any row was run. The same command on the RTL of that commit gives the same 30 rows again.

Candidate lines are chosen as for the detector. The equalizer adds its own words to the detector's control list, such as mark, credit, slot, window, mode, load, queue and sync. A file ``brd_eq_<unit>_<part>.sv`` belongs to its unit, so the interpolator's package counts for brd_eq_interp. The units differ in size even more than the detector's (one candidate data line in brd_eq_in, 104 control lines in brd_eq_nco), so the draw again gives each unit one line of each kind first and takes the other five rows of each kind from all units together. The candidate counts below are those of the RTL at the draw.

=======  =============  ==========  ============  =========  ======================
unit     control lines  data lines  control rows  data rows  rows
=======  =============  ==========  ============  =========  ======================
in       28             1           1             1          1, 16
nco      104            16          3             2          2, 13, 14, 17, 27
interp   3              4           1             1          3, 18
fir      2              7           1             1          4, 19
lms      26             24          1             2          5, 20, 28
ted      58             12          1             2          6, 21, 29
zps      33             12          2             2          7, 15, 22, 30
sync     30             9           1             1          8, 23
out      87             7           3             1          9, 11, 12, 24
regs     41             30          1             2          10, 25, 26
total    412            122         15            15         1 to 30
=======  =============  ==========  ============  =========  ======================

Rows run as the detector's do. ``scripts/mutants.py run --design eq`` applies a row to a copy of ``rtl/`` at the line nearest its recorded one that still holds the old text, and runs its test (bench, file list, seed and plusargs, as a line of ``dv/tests/eq_top.list`` gives them) with ``make unit``. A failing test kills the row. A wall-clock time-out is no kill, and neither is a mutant that does not build, so in both cases the row fails. ``make test`` and ``make ci`` run every row as an item of its own (``42-eq-mutant-<id>``, for the units in ``EQ_MUTANT_UNITS``), and ``make mutants`` runs all three tables. A line ``equalizer mutant <id>`` in ``dv/tests/known_issues.list`` marks the item of that row as a known issue, which runs as usual but counts apart.

An ``equivalence`` row is synthesized and checked as for the detector, but with every file of ``rtl/eq/brd_eq.f`` except brd_eq_top.sv and with the equalizer's constraints, because an equalizer unit can hold units of its own. A ``formal`` row names a miter in its list column, a file whose module has the file's base name and holds the original module beside the mutated copy, renamed ``<module>_mutant``. SymbiYosys reads the files of an ``equivalence`` row, the renamed copy and the miter, with the miter on top, flattens it and proves it in prove mode to the depth in the seed column, with the engine line in the plusargs column. A ``-`` there means ``smtbmc bitwuzla``, which does k-induction, and ``abc pdr`` can be given instead. The row passes only when the log holds ``DONE (PASS``. Rows 6 and 21 are ``formal`` rows with the miter ``dv/mutants/brd_eq_ted_miter.sv``, and row 31 is one with ``dv/mutants/brd_eq_nco_miter.sv``.

Both miters drive the two copies from the same free inputs, hold reset in the first cycle only and compare every output in every cycle after it, with no valid to qualify them. The data flops of brd_eq_nco and brd_eq_ted have no reset, so two unchanged copies started from two free power-up states already differ (in brd_eq_nco, for example, the taps of an end token come from window beats that were never written). Each miter therefore assumes, in the first cycle only, that the two copies start from one power-up state, which is what a mutant of one design means. Nothing else is assumed. The parameter inputs are free in every slot and every cycle, which covers more than the block, whose parameters are held for a read. To let induction close, each miter also asserts, and so proves, that every flop of the two copies stays equal, and states the facts that make the change harmless as assertions on the original:

* brd_eq_ted: an error is never -1024, a square stays below 2^20, a partial or least metric below 2^21, and a first difference fits in 21 signed bits, at each stage under its valid.
* brd_eq_nco: the jump terms of the three limit sums agree from the zero-phase start capture through L1 to L2 (``loop_step_l2`` is ``loop_step_low_l2 + FREQ_MIN`` and ``loop_step_high_l2`` is ``loop_step_low_l2 + FREQ_MIN - FREQ_MAX - 1``), so a zero ``from_min`` gives ``freq_sum = FREQ_MIN`` and a negative ``above_max``.

The miters name the registers of their module. A renamed register stops the build, and one that is missing from a list starts free in the two copies, so either way the proof fails rather than passes. Non-equivalent faults on copies showed that the miters can fail: in brd_eq_ted the cast of row 6 narrowed to METRIC_W - 4 bits and that of row 21 to METRIC_W - 5 bits each gave a counterexample (at steps 11 and 10, and at step 12 on ``ted_lms_sign`` with only the outputs compared), and in brd_eq_nco ``from_min <= 1`` gave one at step 9 and the clamp value made FREQ_MAX one at step 11 on the interpolator outputs. None of these faults is in the table.

Changes after the draw
~~~~~~~~~~~~~~~~~~~~~~

No line number of a row has been changed, although the RTL has moved since the draw (row 2 from line 674 to 745, for example). Every old text is still in its file, and the runner finds it by the rule above. Row 31 now lands in the integrator clamp as b62bba3 rewrote it, the same decision at line 613. The other changes are these:

=======  =======================  ==================================================================================
commit   rows                     change
=======  =======================  ==================================================================================
5fbee94  27                       removed, with no reason given. Its fault (``(INDEX_W + PHASE_W)'`` made
                                  ``(INDEX_W - PHASE_W)'`` in the lane position of brd_eq_nco) asks for a cast of
                                  width 4 - 5 = -1, which the simulator refuses, so the mutant does not build.
5fbee94  31                       added by a draw of one row (below), as an ``equivalence`` row: ``from_min < 0``
                                  made ``<= 0`` in the integrator clamp of brd_eq_nco
5fbee94  8, 16, 25                given other lines of ``dv/tests/eq_top.list``: ``reset_mid`` seed 14, ``events``
                                  seed 2 and ``regs`` seed 12
5fbee94  6, 18, 20, 21, 28, 29    made ``equivalence`` rows, each with its reason
43a9061  6, 21                    waived, because the equivalence checker leaves the registered metric free and so
                                  cannot show that the narrower cast keeps every reachable value
43a9061  31                       listed in ``dv/tests/known_issues.list`` as a survivor
=======  =======================  ==================================================================================

The commit does not record how row 31 was made, but we could draw it again. ``scripts/mutants.py draw --design eq --count 1`` on the table of 2094ad8 without row 27 gives exactly row 31 (id, unit, kind, line, old and new text), on the RTL of 2094ad8 and on that of the commit before 5fbee94. With one data row wanted, brd_eq_in is offered first, but its only candidate data line is already row 16, so the row goes to brd_eq_nco. With row 27 still in the table the same command draws line 251 of brd_eq_nco (``lms_outstanding <``), and with ``--count 2`` the first new row is a control row of brd_eq_in. So the row matches a draw made after row 27 had been taken out.

Commit 1f2c5e2 made rows 6, 21 and 31 ``formal`` rows, took row 31 off the known issues and added row 32 by hand. Row 32 brings back the fault of row 27 at its drawn line (606, now 666). The mutant still does not build, so the row can be neither killed nor proved. A row that does not build may leave the table, but we keep every drawn fault in it, so row 32 is waived with that reason, the only waiver of the table now that rows 6 and 21 are proved. With it the table holds 31 rows, 15 of control and 16 of data.

Results
~~~~~~~

The 23 rows with a test were run again on commit 4a80502 with ``scripts/mutants.py run --design eq``, one at a time, and each was killed by its test in 10 s to 17 s with its build. In the same runs rows 8, 16 and 25 survived the default test, so each needs the line it names. In the ``make ci`` run on a clean clone of commit 8d66188 every row passed its item, the proofs included, and the summary counted 23 killed, 4 proved by the equivalence checker, 3 proved by a miter, 1 waived and none survived or not run. Row 32 was run once as a test row, before it was waived, and stopped at the build.

==  ===============================================  ==============================================================================
id  fault                                            outcome
==  ===============================================  ==============================================================================
18  ``scaled < X_MIN`` made ``<=`` in the            proved equivalent. A sample equal to the lower limit saturates to that same
    saturation of brd_eq_interp                      limit.
20  ``tap < MAIN_TAP`` made ``<=`` in the tap index  proved equivalent. The function is never called with MAIN_TAP itself, only with
    function of brd_eq_lms                           its neighbours and the single taps.
28  the sign extension of a single-tap step in       proved equivalent. The step has DELTA_W = X_W + 8 bits, at most 19, so a sign
    brd_eq_lms to ACC_W - 1 bits, not ACC_W + 1      extension to 23 bits on the way changes nothing.
29  ``right < left`` made ``<=`` in the lesser-of    proved equivalent. The lesser of two equal values is the same value.
    function of brd_eq_ted
6   the cast of a registered metric difference in    proved equivalent by the miter, k-induction at depth 2 in 21 s to 54 s. The
    brd_eq_ted narrowed from METRIC_W + 1 to         difference is that of two squares, so its magnitude stays below 2^20 (196,608
    METRIC_W - 1 bits                                at most when every target is -128 and the sample is -128), and 21 signed bits
                                                     hold it.
21  the same cast of a registered least metric       proved equivalent by the same miter, 21 s to 54 s. The least metric is a sum of
                                                     two squares, so it stays below 2^21 (524,288 at most).
31  ``from_min < 0`` made ``<= 0`` in the            proved equivalent by the miter, k-induction at depth 1 in 32 s to 65 s. A sum
    integrator clamp of brd_eq_nco                   equal to the lower limit clamps to that same limit.
32  the fault of row 27                              waived. The mutant does not build.
==  ===============================================  ==============================================================================

Rows 6 and 21 were waived before, with the reason that each metric is a sum of three squares of errors of at most 512 and so at most 786,432. That figure was wrong, because a difference is of two squares and a least metric a sum of two, but the conclusion holds, and the miter now proves it. The equivalence checker gave no proof for any of the three rows, because it leaves registers free. It gave none either when it compared the two designs after two cycles of reset, which set only 129 of the 3,370 registers of brd_eq_nco and 19 of the 17,118 of brd_eq_ted, nor for row 31 when it also let the unset registers take chosen values after reset (``tools/logs/eq_mutants_equiv.txt``). So SymbiYosys stands in for it there. The miter rows of brd_eq_ted took 267 s and 406 s with ``abc pdr`` instead, and ``smtbmc yices`` took about two minutes. On brd_eq_nco, ``abc pdr`` and ``smtbmc yices`` found no answer in ten minutes.

Of the 31 rows, 23 are killed by their tests, 4 are proved equivalent by the equivalence checker and 3 by a miter (rows 6, 21 and 31), and row 32 is waived because it does not build. No row survives.

Equalizer coverage
------------------

``make coverage`` measures the equalizer in the same run and report as the decoder and the detector. Verilator builds ``brd_eq_top_tb`` at the shipped configuration and at a6_o6_t6_i4_n256, the smallest widths and taps, both with the bound checkers of ``dv/eq/checkers/checkers.f``. It also builds the three unit benches that build in Verilator, ``brd_eq_nco_tb`` (``dv/eq/unit/nco/tb.f``), ``brd_eq_core_tb`` (``dv/eq/unit/core/tb.f``) and ``brd_eq_back_tb`` (``dv/eq/unit/back/tb.f``). The runs are lines of ``dv/tests/eq_top.list`` and ``dv/tests/eq_units.list``, chosen by the ``+test=`` name of the line as for the detector:

================  ==============================================================================
build             runs
================  ==============================================================================
default           every line but ``perf`` (seeds 1 to 14)
a6_o6_t6_i4_n256  every line (seeds 21 to 28)
unit benches      every line of the three ``tb.f`` lists (nco seeds 1 to 4, core seeds 1, 2, 3
                  and 12, back seeds 1 and 2)
================  ==============================================================================

``EQ_COVERAGE_BENCHES`` lists the builds as bench and file list, and ``EQ_COVERAGE_TESTS_<list>`` the tests of each, where ``*`` takes every line. A run takes 1 s to 13 s, so the choice costs little, and the builds set the time. The other four small configurations, ``brd_eq_chain_tb`` and the unit benches at their other file lists are not run in Verilator, and no equalizer line runs in Verilator outside this target.

Every equalizer run starts from zero, not from a random state, and ``+start_random`` is dropped from its line. From a random state the output of brd_rst_sync can start low with no falling edge, so the flops of the block take their reset only at the first clock edge. The port checker (``m_axis_tvalid`` low in reset) and the output checker (no credit in reset) then fail at that edge. In one trial at the shipped size, 7 of the 14 lines stopped there. A low reset holds these flops cleared in silicon, so this is a matter of the simulation alone, and the simulator's runs of ``make test`` keep the random start.

Each equalizer module is a unit of its own in the report. brd_eq_top and brd_eq_core hold only instances and carry no points. The only package point is ``interp_set`` of brd_eq_interp_pkg. It only sets the TABLE_SET localparam of brd_eq_interp, yet Verilator counts it at every coefficient lookup (3,010,608 times in the runs below), and brd_eq_pkg has none.

Figures
~~~~~~~

The figures below are from ``make coverage COVERAGE_CFGS= COVERAGE_UNIT_LISTS= DET_COVERAGE_BENCHES= JOBS=2``, which runs the equalizer's part of the target alone, on commit c59ff55. All 32 runs passed. Each build's line gives its own runs, and the counts include brd_rst_sync.

=================  ==============================  ==============================  ====
build              before exclusions               after exclusions                runs
=================  ==============================  ==============================  ====
default            1,418 of 1,443 lines (98.3%)    1,418 of 1,439 lines (98.5%)    14
                   536 of 552 branches (97.1%)     536 of 550 branches (97.5%)
a6_o6_t6_i4_n256   1,408 of 1,437 lines (98.0%)    1,408 of 1,433 lines (98.3%)    8
                   532 of 550 branches (96.7%)     532 of 548 branches (97.1%)
nco bench          389 of 393 lines (99.0%)        389 of 389 lines (100%)         4
                   148 of 150 branches (98.7%)     148 of 148 branches (100%)
core bench         503 of 503 lines (100%)         503 of 503 lines (100%)         4
                   173 of 173 branches (100%)      173 of 173 branches (100%)
back bench         540 of 540 lines (100%)         540 of 540 lines (100%)         2
                   227 of 227 branches (100%)      227 of 227 branches (100%)
merged             1,439 of 1,443 lines (99.7%)    1,439 of 1,439 lines (100%)     32
                   550 of 552 branches (99.6%)     550 of 550 branches (100%)
=================  ==============================  ==============================  ====

=================  ======================  ======================  =================  =================
unit               lines before            branches before         lines after        branches after
=================  ======================  ======================  =================  =================
brd_eq_in          53 of 53                29 of 29                53 of 53           29 of 29
brd_eq_nco         305 of 305              112 of 112              305 of 305         112 of 112
brd_eq_window      8 of 8                  4 of 4                  8 of 8             4 of 4
brd_eq_interp      29 of 33 (87.9%)        7 of 9 (77.8%)          29 of 29           7 of 7
brd_eq_fir         60 of 60                22 of 22                60 of 60           22 of 22
brd_eq_lms         141 of 141              65 of 65                141 of 141         65 of 65
brd_eq_ted         294 of 294              82 of 82                294 of 294         82 of 82
brd_eq_zps         103 of 103              35 of 35                103 of 103         35 of 35
brd_eq_sync        121 of 121              45 of 45                121 of 121         45 of 45
brd_eq_out         128 of 128              55 of 55                128 of 128         55 of 55
brd_eq_out_fifo    28 of 28                19 of 19                28 of 28           19 of 19
brd_eq_regs        160 of 160              73 of 73                160 of 160         73 of 73
brd_eq_interp_pkg  2 of 2                  0 of 0                  2 of 2             0 of 0
shared             7 of 7                  2 of 2                  7 of 7             2 of 2
total              1,439 of 1,443 (99.7%)  550 of 552 (99.6%)      1,439 of 1,439     550 of 550
=================  ======================  ======================  =================  =================

The branch of brd_eq_zps for a frequency error of exactly half a turn (``delta == ANGLE_HALF``) is taken by the top-level runs at this commit but was missed in an earlier trial, so it rests on the seeds of the list. The clamp arm of the LMS accumulators in brd_eq_lms is taken by the core bench alone.

``dv/coverage/eq_exclusions.txt`` holds two rules, 2 points on 4 lines and 2 branches: the saturating arms of brd_eq_interp. The largest sum of coefficient magnitudes over the phases of the 4-, 6- and 8-tap tables is 166, 196 and 214 in units of 2\ :sup:`-7`, so an interpolated sample reaches at most 1.67 times the ADC's full scale, and X_W holds twice. The rules must be checked again when the tables change.

Run time
~~~~~~~~

In that run the five builds took 262 s, two at a time on two jobs each, at a load average of about 25 on the shared 8-core machine (162 s and 157 s for the two top-level builds, 52 s, 71 s and 47 s for the unit benches), and the 32 runs took 39 s on two jobs. Earlier at a load average near 38 the top-level builds took 375 s to 404 s each and the build phase 575 s. We estimate that the equalizer adds 4 to 6 minutes to ``make coverage``, and so to ``make ci``: half the sum of its build times, since its builds queue behind the others two at a time, and well under a minute of runs. In a whole ``make coverage JOBS=3`` on commit 2d66e0e, at a load average of 40 to 46, the equalizer's builds took 238 s and 210 s (top level) and 86 s, 122 s and 103 s (unit benches) of a build phase of 1,906 s for all thirteen builds. That run was stopped early in its run phase and gave no report. The estimate was not measured by running ``make ci`` or the whole ``make coverage`` with and without the equalizer. No build is shared with ``make test``, which runs the equalizer's benches in the simulator only.

Cover points
~~~~~~~~~~~~

The equalizer's test plan is covered by the cover statements of ``brd_eq_cover_checker``, bound into brd_eq_top, beside the statements of the unit checkers and the covergroups of ``brd_eq_tb_cover.svh``. The checker reads internal signals of the units by hierarchical name in its bind, so it counts only in the top-level builds. The counts are those of the 22 top-level runs above.

====================================  ==============================================================  =======
test plan                             cover statement                                                 count
====================================  ==============================================================  =======
ZPS mode                              ``c_mode_zps``, a beat of a ZPS window at the FIR output        5,724
ACQ mode                              ``c_mode_acq``, at the decision stage of brd_eq_ted             11,920
SYNC mode                             ``c_mode_sync``, the same                                       6,473
DATA mode                             ``c_mode_data``, the same                                       51,749
DRAIN mode                            ``c_mode_drain``, a beat after m_d, the same                    315
mark found                            ``c_mark_found``, a sector done with its mark                   155
sync miss by the SYNC beats           ``c_miss_by_sync_beats``, a miss of brd_eq_sync in a SYNC beat  8
sync miss by an early end             ``c_miss_by_early_end``, a miss at the end token                26
                                      ``c_miss_reported``, a sector done as a miss                    34
short read                            ``c_short_read``                                                100
length error                          ``c_length_error``, the pulse of brd_eq_in                      8
a mark at each of the eight offsets   ``c_mark_offset_0`` to ``c_mark_offset_7``                      15 to 24
an input hold at T < 1                ``c_input_hold_fast``, the input held while a beat issues       838
                                      with a head period below one bit
an output bubble at T > 1             ``c_output_bubble_slow``, an input beat taken while the head    4,451
                                      beat still lacks its last tap, at a period above one bit
the output queue at its credit limit  ``c_out_credit_limit``, every entry of brd_eq_out reserved      4,123
COEF_LOAD landing                     ``c_coef_load``, the load of brd_eq_lms                         31
each CORDIC quadrant                  ``c_cordic_first`` to ``c_cordic_fourth``, the signs of (I, Q)  86 to 99
                                      as a window's rotation starts
the loop integrator at its clamp      ``c_loop_clamp_high`` and ``c_loop_clamp_low``, F_MAX and       51 and
                                      F_MIN taken by the integrator's own clamp decision              186
an LMS accumulator at its clamp       ``c_lms_clamp_high`` and ``c_lms_clamp_low``, a single tap      0 and 0
                                      clamped by an update
====================================  ==============================================================  =======

The two LMS clamp statements were first never hit. No top-level test drives an accumulator to its limit: six reads at LMS_MU = 0 with every target at 127, and twelve reads with a wider pulse (PW50 = 3), left the single taps at an equilibrium inside the range, at most 395 in magnitude, because the sign-error update settles where the FIR meets its targets as well as its range allows. The two statements are now in the brd_eq_core checker, which the core bench binds as well as the top-level builds, and the core bench's lines with seeds 1, 3 and 12 hit them.

Of the 23 other points of that run that were not hit, the carried-state bins of the mark are now hit by six more seeds of the ``decision_state`` test. Eight points are waived in ``dv/coverage/eq_cover_waivers.txt`` with their reasons. No run can reach four of them: the NCO waiting for an LMS decision, and the three bins of the register cross that no access can fill (``unaligned_x_taken``, ``unmapped_x_taken`` and ``sync_pattern_x_refused``). The other four can be reached, but no test builds them yet: a first beat waiting for a free parameter slot, which needs four short reads in flight with the output held, and the ``low``, ``slow`` and ``high`` bins of FREQ_INIT, because the ``offsets`` test wrote FREQ_INIT only at the ends of its range and at 1.0. With these, a run of the equalizer's part of the target alone (41 runs) hit 242 of 242 points, 8 waived.

The four reachable points are now hit and their waivers are gone. ``back_to_back`` ends with six reads of three beats each against a held output, which made a first beat wait for a free slot 269 times, and ``offsets`` also writes FREQ_INIT = 1,000,000, 1,047,000 and 1,080,000 with the channel at the same period, which hit the ``low``, ``slow`` and ``high`` bins once each. The equalizer's part of the target alone then hit 246 of 246 points with 4 waived, and 100% of lines and branches after exclusions.

A whole ``make coverage`` (in the CI run of the commit before these changes) hit every equalizer point but missed two cover statements of the brd_det_top checker that came with the detector's bounded proofs: a sector's last beat leaving more than half the latency bound after its last input beat with the output never held, and a pending COMMIT that completes after waiting with the input stopped at a sector end. No coverage run kept the output always ready. ``commit_pending`` now ends with such a sector and commit, and the detector's part of the target alone hit both, once at each configuration, with 148 of 148 detector points.

Continuous integration
----------------------

CI runs ``bash .ci/run`` on a clean clone. It installs the Python packages that the scripts import and runs ``make ci``, which turns every check into an item and runs the items on ``JOBS`` jobs (the number of cores unless set). Every item has a time limit, and an item that reaches it fails like any other. The items fall into seven stages:

=============  ==========================================================================================
stage          items
=============  ==========================================================================================
static checks  tools-check, lint and elaboration of the three designs, the table checks and the C model's
               self-tests
builds         one simulator build for each configuration of ``dv/tests/top.list`` and each bench and file
               list of the unit lists, and the Verilator build of the engine bench at ``tb_s6_w64.f``
unit tests     every line of ``dv/tests/units.list`` and of the detector's and equalizer's lists, and the
               Verilator runs of the engine bench at ``tb_s6_w64.f``
top tests      every line of ``dv/tests/top.list``
coverage       the run list of ``make coverage``, one Verilator build for each of its benches, one item for
               each of its runs, and the report
proofs         every proof of ``make formal``, its cover and its deliberate test bug
mutants        every row of the three mutant tables
=============  ==========================================================================================

A line of ``dv/tests/known_issues.list`` marks the item of the same line (a top-level line, or a bench line of the unit lists) or the equalizer mutant it names. Such an item runs as usual but counts apart, and a known line that no list holds gets an item of its own. A coverage run is never marked known, so a known line that ``make coverage`` also runs fails its coverage item, and the report too when the run leaves no counts. No line of the list is run by coverage at present.

An item waits only for what it needs. A top-level test waits for the build of its configuration, a unit test for the build of its bench and file list, a coverage run for its Verilator build and the coverage report for every coverage run. The mutants build their own copies of the RTL and wait for nothing. Among the items that are ready, make starts them in the order that ``scripts/ci_order.py`` gives. It ranks each item by the longest chain of expected time that the item starts, which is its own time plus the longest chain among the items that wait for it. The expected times are in ``.ci/item_times.txt``, which ``make ci-times`` writes from the item lines of ``make ci`` logs (``build/ci.log`` of ``.ci/run`` unless ``CI_LOG`` names others), taking only items that passed or are known issues. An item that the file does not name gets a default for its stage, and a coverage run that it does not name gets twice the time of the same line in the simulator. The present file comes from runs on the loaded machine, so only the ratios of its times mean anything. So the decoder's coverage build at the shipped size starts first, because the longest coverage runs wait for it, and the detector mutants that a miter proves and the longest proofs follow. The file changes only the order, never a verdict.

The Verilator builds compile on four jobs each (``HEAVY_ITEM_JOBS``), and no more than three run at once (``HEAVY_LANES``). Each is put in one of three lanes and waits for the build before it in its lane, because a compile job of a decoder build takes up to 1 GB.

Coverage runs as ``make coverage`` does, with the same builds, runs and report, but every build and every run is an item of its own. A build does not wait for the others, and its runs start as soon as it is done. The run list is written once before any item starts. Besides its own checks, the report fails when a line of the list left no counts, so a failed coverage run fails its own item and, when it left no counts, the report too.

At the end ``make ci`` prints every failed item with the last lines of its log, then one line for each stage and one for the whole run, and then the closing line ``N passed, M failed``. A stage line gives the number of items, the wall time from the first start to the last end of the stage's items, the sum of their item times and the CPU time of the items and everything they ran. Stages overlap, so their wall times add up to more than the total, which runs from the start of ``make ci`` to the end of its last item.

Before the stage lines, ``make test`` and ``make ci`` print one line for each mutant table, counted from the result line in each row's item log, in the form ``equalizer mutants: R rows, K killed, E proved by the equivalence checker, M proved by a miter, W waived, S survived (N known), X not run``. ``make mutants`` ends the run of each table with the same split. Every failed row counts as survived, whatever the reason, and known rows count under their verdict, with their number in parentheses. A row with no log or no result line is named as not run, and when such a row has no failed item of its own, the count adds one failure to the closing line.

Run time
~~~~~~~~

The whole ``make ci`` in this order has not yet been timed on an idle machine. Its parts were run on the shared 8-core machine at a load average of 30 to 56, with ``JOBS=3``, where an item gets a small share of a core. The figures below are therefore CPU seconds of the items and everything they ran, which the load changes far less than their wall time.

=========================================================  ==========================
items                                                      CPU each
=========================================================  ==========================
top-level test at the shipped size                         44 to 74 s
top-level test at a smaller size                           17 to 33 s
unit test                                                  5 to 14 s
simulator build                                            4 to 6 s
mutant                                                     12 to 27 s, one 106 s
detector mutants 30 and 34, proved by a miter              324 s and 331 s
proof, cover or planted run                                2 to 205 s
Verilator build of the engine bench at ``tb_s6_w64.f``     117 s
equalizer's coverage (5 builds, 41 runs, report)           653 s in all
=========================================================  ==========================

The rows come from every ninth item of the stages other than coverage (43 items and the 18 builds they wait for, 1,224 CPU-seconds in all), from the equalizer's part of the coverage items, whose report passed with 242 of 242 cover points hit and 8 waived, and from a ``make ci`` run that was stopped after 35 minutes. In the sample the proof sched_contract reached its 300 s limit undecided, and in the stopped run the decoder's coverage build at the shipped size reached its limit of 1,800 s while it compiled on two jobs. Both count as failures, and both passed in earlier runs at a lower load. With the coverage figures of the decoder and the detector above and the number of items of each kind, we estimate 13,000 to 16,000 CPU-seconds for the whole run, which eight cores cannot finish in less than 27 to 34 minutes. The longest chain, the decoder's coverage build at the shipped size followed by its ``reset_mid`` run, takes about 11 minutes on an idle machine, so the run is bound by its total work and not by that chain. These are estimates from the parts named here, not a measurement of ``make ci``.
