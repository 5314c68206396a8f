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
APB master             read and write tasks with byte strobes, returning PRDATA and PSLVERR. Tests use them to set OFFSET, LIMIT, CTRL and the retry registers before traffic and to read ID, STATUS and the counters.
watchdog               fails the run with ``TEST FAILED: watchdog`` when the cycle count passes a budget. Every queued sector adds twice its load, its worst-case iterations at twice the edge count plus 400 cycles each, and its output, scaled for gaps and stalls.
reference model        ``dv/model`` in fixed-point mode. The testbench loads the code table of the configuration (``dv/cfg/code_z<Z>_c<NB_COLS>.txt``) and first checks that the model's coefficients equal ``edge_coef`` of the package for every block.
=====================  ======================================================================

Each sector record keeps the register values it is decoded with. Tests write the registers while no sector is in flight, or in ``reg_update`` at a point where the sampling rule of :doc:`interface` fixes which values each sector takes, so the model always decodes with the values the block sampled.

Beyond the scoreboard the testbench checks these rules of :doc:`interface` on every cycle:

* ``s_axis_tready``, ``m_axis_tvalid`` and ``apb_pready`` are low in every cycle in which the block is in reset.
* Outside reset ``m_axis_tvalid`` and ``s_axis_tready`` are never unknown, and a valid output beat has no unknown bit.
* An output beat held by back-pressure keeps its data, ``tlast`` and ``tuser`` until it is taken.
* Every APB access completes without wait states and its response has no unknown bit.
* At the end of a test SECTOR_COUNT, FAILURE_COUNT and LENGTH_ERROR_COUNT equal the status beats the scoreboard took since the last reset or clear.

Sector classes
--------------

A test asks for a sector of a class and an outcome. The testbench draws model seeds until the model, decoding with the test's register values, gives that outcome, and fails the run if 40 seeds do not. So each test keeps its purpose at every configuration and every seed. All channels are BPSK over AWGN with QSCALE = 2, as :doc:`algorithm` describes.

===============  =============================================================  =========================================
class            built as                                                        outcome asked for
===============  =============================================================  =========================================
awgn             random codeword at 4.5 dB                                       decoded and converged, first attempt
awgn_fail        random codeword at 2.0 dB                                       not converged
awgn_retry       random codeword at 4.5 dB, limit 1, retry enabled               converged in the retry
clean            random codeword at 12 dB                                        zero channel syndrome, not decoded
zero_sat         all-zero codeword, every reliability 63                         zero channel syndrome, not decoded
zero_sat_flip    zero_sat with 8 symbols given a wrong hard decision whose       any
                 true value has reliability 4 to 7
burst            random codeword at 5.5 dB with 64 consecutive erased symbols    any
tie              random codeword at 4.5 dB, four deviations tied across the      any
                 truncation boundary in every symbol
awgn_any         random codeword at 3.5 to 6.0 dB                                any
noise            random hard decisions and reliabilities, not a codeword         any
===============  =============================================================  =========================================

At the default code a converging sector at 4.5 dB takes two or three iterations, and at Z = 32 one to five.

Tests
-----

A test is chosen with ``+TEST=<name>``. Every test starts with a reset, programs its registers and reads them back, streams its sectors, waits for every status, checks the counters and prints ``TEST PASSED`` as its last line. The sector counts below are for the default code, with the counts for Z of 64 and below in parentheses.

============  ==================================================================================  ===============================  ==================
test          what it does                                                                        requirement or corner case       design review
============  ==================================================================================  ===============================  ==================
converge      2 (8) awgn sectors back to back, no idle cycles, 25% stalls                         decoding, output, bit-exactness  R1, R2, R3
allzero_sat   zero_sat, 1 (4) zero_sat_flip, zero_sat                                             all-zero codeword at saturation  R10
fail_limit    2 (6) awgn_fail sectors at a limit of 1 or 2, reported with converged low and the   termination, failed sectors      R5
              exact unsatisfied count
zero_syndrome 3 (8) clean sectors with 50% stalls                                                 stop before the first iteration  R12
mixed         two phases with different OFFSET and LIMIT, each a shuffled mix of the classes      all of the above, offset         R7, R9
              above, 20% idle and 30% stalls
retry         1 (4) awgn_retry, then awgn_fail and clean, retry offset 4 and retry limit 6 (10)   retry without reload             R5, R7
corners       burst, tie, awgn_fail then clean                                                    erasure burst, ties at the       R6
                                                                                                  boundary, never-converging
                                                                                                  sector followed by a clean one
framing       early tlast, missing tlast and a one-beat sector, each followed by a good sector    framing errors, length_error     R8, R10
reset_mid     three resets under traffic: while awgn_fail decodes with an awgn sector half        reset mid-decode with the next
              loaded, while a status beat is held by back-pressure, and with a first sector half  sector half loaded, access in
              loaded. After each, an APB read of ID in the first cycle out of reset, register     the first cycle after reset
              and counter reset values, no output for twice a sector's output time, then a clean
              and an awgn sector
reg_update    two awgn_fail sectors. New OFFSET and LIMIT are written once the first sector       register sampling per sector     R7
              is loaded and the second is half loaded, so the first keeps the old values and
              the second takes the new ones
regs          reset values, ID, unmapped and read-only accesses with PSLVERR, illegal values,     control registers
              byte strobes, CTRL fields, counters after traffic, CLEAR, and a CLEAR written in
              the cycle a status beat is accepted, which must leave SECTOR_COUNT at 1
random        2 (6) phases, each with random OFFSET, LIMIT (up to 31 at small sizes), retry      all of the above at random       R5, R7, R8
              enable, retry offset and retry limit, and one to two (four) sectors of random
              classes, one in ten with a framing error. Idle and stall percentages are random
============  ==================================================================================  ===============================  ==================

Configurations
--------------

``CFG=default`` builds the shipped configuration. The others are in ``dv/cfg``, each a ``brd_cfg_pkg`` and a generated code package listed in ``dv/cfg/<name>.f``. They all use NB_COLS = 30, N_M = 6 and W_M = 6.

=========  ===  ==  ======================================================  ==============
name       Z    P   why                                                     design review
=========  ===  ==  ======================================================  ==============
default    304  16  the shipped build                                       R1, R2
z32_p8     32   8   the layout build, and P below 16 at the channel buffer  R12
z32_p4     32   4   smallest P                                              R12
z48_p16    48   16  Z/P odd, Z not a multiple of 16                         R1
z24_p8     24   8   Z/P odd, Z not a multiple of 16                         R1
z16_p16    16   16  a layer of one group                                    R9
z8_p8      8    8   a layer of one group, K = 216 gives a half-filled beat  R9, R10
=========  ===  ==  ======================================================  ==============

Running a test
--------------

One test is run with ``make sim CFG=<cfg> TEST=<name> SEED=<n>``, and extra options go in ``PLUSARGS``. ``make test`` runs every line of ``dv/tests/top.list``, each as configuration, test, seed and optional plusargs. A run passes only when the simulator exits with status 0, no line starts with ``TEST FAILED`` and the log has a ``TEST PASSED`` line. Lines of ``dv/tests/known_issues.list`` are expected to fail and carry their reason.

================  ===========================================================================
plusarg           meaning
================  ===========================================================================
+TEST=name        test to run (``+test=`` is accepted as well), default converge
+SEED=n           seed of the testbench generator and of the model sectors (``+seed=`` as well). Without it the simulator's seed is used.
+IDLE_PCT=n       chance in percent of an idle cycle before an input beat, in place of the test's own
+STALL_PCT=n      chance in percent of ``m_axis_tready`` low in a cycle, in place of the test's own
+SECTORS=n        number of sectors of the main class of the test
+CODE_FILE=path   code table for the model, when the run does not start in the repository root
+CFG=name         configuration name for the reports
================  ===========================================================================

For example ``make sim CFG=z32_p8 TEST=mixed SEED=7 PLUSARGS=+STALL_PCT=80`` runs the mixed test under heavy back-pressure.

Failure reports
---------------

A difference is printed as one ``MISMATCH`` line with the configuration, test and seed, the sector number, tag, class and model seed, the beat index, the field (``data``, ``tlast``, ``tuser`` or a status field), the cycle, and the expected and seen values. At most four lines are printed per sector, followed by the number of differences in it. The run stops after three failing sectors. Other rule violations are printed as ``PROTOCOL`` lines. Either kind makes the run end with a ``TEST FAILED`` line and a non-zero exit.

Design review coverage
----------------------

The rows of the design review that need a simulation are covered as follows. Rows R4, R11, R13 and R14 are closed elsewhere: R4 by the bound checker of the APP memory and a performance run, R11 by the 200-sector performance run, R13 and R14 by synthesis. The brd_mem and CNU unit checks that R2 and R3 also ask for are unit tests, not part of this testbench.

====  ============================================================================
row   top-level tests
====  ============================================================================
R1    converge and mixed at default, z48_p16 and z24_p8
R2    the same runs
R3    every decoded sector of every test, compared bit-exactly
R5    fail_limit (unsatisfied counts), retry (a retry whose second attempt converges)
R6    corners (tie sector)
R7    reg_update, mixed (two offsets), retry (retry offset 4)
R8    framing
R9    mixed at z16_p16 and z8_p8
R10   framing and allzero_sat at z8_p8
R12   zero_syndrome and mixed at z32_p8 and z32_p4
====  ============================================================================

Status
------

Every test was run with the simulator at every configuration above on at least two seeds, from a random start value, with the bound checkers on, and also with 90% stalls and no idle cycles at z32_p8, z16_p16 and z8_p8. All outputs and status fields matched the model. The one fault found is that from some random start values ``m_axis_tvalid`` stays high after ``rst_n`` falls until the next rising clock edge. The runs of ``dv/tests/top.list`` that show it are listed in ``dv/tests/known_issues.list``. The testbench was also built in Verilator at the default configuration and at z32_p8, where the tests gave the same sector results cycle for cycle. The cycles-per-iteration and output-latency targets are not measured by these tests.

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

Both benches also build with Verilator (``--binary --timing --assert``) and give the same stimulus for a seed. The brd_cnu bench takes about four minutes to compile there at the shipped size, so ``make test`` runs the benches in the simulator only, and their line and branch coverage is not collected yet.

To see that the benches catch faults, one-line faults were drawn at random from the brd_cnu and brd_vnu sources and applied to copies of the RTL, each run at the shipped configuration with seed 1. Of 48 faults in three draws (``for`` lines left out), 41 were caught and 2 stopped the build at an elaboration check. The 5 survivors were strict compares made non-strict where the equal case cannot change the result (twice), an enable of a pipeline register widened to idle cycles (drawn twice) and the text of an elaboration message. We take these to change no behaviour, but none of them was proved equivalent.
